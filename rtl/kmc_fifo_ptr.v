// Read and write pointers, occupancy and flags of a FIFO whose storage is kept by the user.
module kmc_fifo_ptr #(
    parameter ADDR_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire              pop,
    output wire [ADDR_W-1:0] wr_addr,
    output wire [ADDR_W-1:0] rd_addr,
    output wire              empty,
    output wire              full,
    output wire [  ADDR_W:0] count
);

  // The pointers carry one wrap bit, so full and empty differ with equal addresses.
  reg [ADDR_W:0] wr_ptr_reg;
  reg [ADDR_W:0] rd_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  assign wr_addr = wr_ptr_reg[ADDR_W-1:0];
  assign rd_addr = rd_ptr_reg[ADDR_W-1:0];
  assign empty   = wr_ptr_reg == rd_ptr_reg;
  assign full    = (wr_addr == rd_addr) & (wr_ptr_reg[ADDR_W] != rd_ptr_reg[ADDR_W]);
  assign count   = wr_ptr_reg - rd_ptr_reg;

endmodule
