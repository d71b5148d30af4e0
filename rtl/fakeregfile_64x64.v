// Simulation model of the platform's 64x64 one-read one-write register file.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam DEPTH = 64;
  localparam WIDTH = 64;

  `include "fakeregfile_model.vh"

endmodule
