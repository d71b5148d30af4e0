// One-read one-write RAM wrapper with registered read.
module kmc_ram_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 256,
    parameter ADDR_W = 5
) (
    input  wire              clk,
    input  wire              wr_enable,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_enable,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [WIDTH-1:0]  rd_data
);

    // SIMULATION MODEL
    reg [WIDTH-1:0] mem [0:DEPTH-1];

    // A read of the address being written returns the old word
    always @(posedge clk) begin
        if (wr_enable) begin
            mem[wr_addr] <= wr_data;
        end
        if (rd_enable) begin
            rd_data <= mem[rd_addr];
        end
    end

endmodule
