// One-port RAM wrapper with registered read and no write mask.
module kmc_ram_1p #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  // MACRO SELECTION
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam MACRO_WIDTH = 256;
  localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 8;
  localparam TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = TILES * MACRO_WIDTH;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (enable) begin
          if (write) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data_reg <= mem[addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end else if (DEPTH > 256) begin : g_unsupported
      // No one-port macro of the platform with a 256-bit word is deeper
      kmc_ram_1p_depth_not_supported u_unsupported ();
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [PAD_W-1:0] pad_wr_data;
      /* verilator lint_off UNUSEDSIGNAL */
      // The top tile is wider than the word, and its spare bits are never read
      wire [PAD_W-1:0] pad_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      genvar tile;

      // ZERO EXTENSION
      assign macro_addr[ADDR_W-1:0] = addr;
      assign pad_wr_data[WIDTH-1:0] = wr_data;
      if (MACRO_ADDR_W > ADDR_W) begin : g_addr_pad
        assign macro_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
      end
      if (PAD_W > WIDTH) begin : g_data_pad
        assign pad_wr_data[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (MACRO_DEPTH == 64) begin : g_ram64
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (pad_wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (pad_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_ram256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (pad_wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (pad_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rd_data = pad_rd_data[WIDTH-1:0];
    end
  endgenerate

endmodule
