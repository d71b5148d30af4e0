// One-port RAM wrapper with registered read and no write mask.
module kmc_ram_1p #(
    parameter DEPTH = 64,
    parameter WIDTH = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wr_data,
    output reg  [WIDTH-1:0]  rd_data
);

    // SIMULATION MODEL
    reg [WIDTH-1:0] mem [0:DEPTH-1];

    always @(posedge clk) begin
        if (enable) begin
            if (write) begin
                mem[addr] <= wr_data;
            end else begin
                rd_data <= mem[addr];
            end
        end
    end

endmodule
