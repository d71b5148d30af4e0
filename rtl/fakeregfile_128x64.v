// Simulation model of the platform's 128x64 one-read one-write register file.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam DEPTH = 128;
  localparam WIDTH = 64;

  `include "fakeregfile_model.vh"

endmodule
