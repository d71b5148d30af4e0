// Simulation model of the platform's 32x46 one-read one-write register file.
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  localparam DEPTH = 32;
  localparam WIDTH = 46;

  `include "fakeregfile_model.vh"

endmodule
