// Storage and port logic of the register file models, included inside a
// module that declares the macro's pins and defines DEPTH and WIDTH.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the word being written returns the old word, and the output
  // holds while no read is enabled.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
