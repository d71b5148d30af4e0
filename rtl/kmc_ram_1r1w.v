// One-read one-write RAM wrapper with registered read and byte write enables.
module kmc_ram_1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 256,
    parameter ADDR_W = 5
) (
    input  wire                   clk,
    input  wire                   wr_enable,
    input  wire [     ADDR_W-1:0] wr_addr,
    input  wire [      WIDTH-1:0] wr_data,
    input  wire [(WIDTH+7)/8-1:0] wr_byte_enable,  // byte b covers bits 8b to 8b+7
    input  wire                   rd_enable,
    input  wire [     ADDR_W-1:0] rd_addr,
    output wire [      WIDTH-1:0] rd_data
);

  // MACRO SELECTION
  // Arrays up to the synthesis memory limit stay in flops. Larger ones are
  // tiled across the width from the platform's register files, the shallowest
  // that holds the depth, so every tile sees the same address.
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam MACRO_ADDR_W = (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : 7;
  localparam TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = TILES * MACRO_WIDTH;

  // BIT MASK
  // A byte enable covers its eight bits, and the bits of a partial top byte
  wire [WIDTH-1:0] bit_enable;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit_enable
      assign bit_enable[bit_index] = wr_byte_enable[bit_index/8];
    end
  endgenerate

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // A read of the address being written returns the old word
      always @(posedge clk) begin
        if (wr_enable) begin
          mem[wr_addr] <= (mem[wr_addr] & ~bit_enable) | (wr_data & bit_enable);
        end
        if (rd_enable) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else if (DEPTH > 128) begin : g_unsupported
      // No register file of the platform is deeper than 128 words
      kmc_ram_1r1w_depth_not_supported u_unsupported ();
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [PAD_W-1:0] pad_wr_data;
      wire [PAD_W-1:0] pad_wr_mask;
      /* verilator lint_off UNUSEDSIGNAL */
      // The top tile is wider than the word, and its spare bits are never read
      wire [PAD_W-1:0] pad_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      genvar tile;

      // ZERO EXTENSION
      assign macro_wr_addr[ADDR_W-1:0] = wr_addr;
      assign macro_rd_addr[ADDR_W-1:0] = rd_addr;
      assign pad_wr_data[WIDTH-1:0] = wr_data;
      assign pad_wr_mask[WIDTH-1:0] = bit_enable;
      if (MACRO_ADDR_W > ADDR_W) begin : g_addr_pad
        assign macro_wr_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
        assign macro_rd_addr[MACRO_ADDR_W-1:ADDR_W] = {(MACRO_ADDR_W - ADDR_W) {1'b0}};
      end
      if (PAD_W > WIDTH) begin : g_data_pad
        assign pad_wr_data[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
        assign pad_wr_mask[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (MACRO_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_enable),
              .raddr_in (macro_rd_addr),
              .rdata_out(pad_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_enable),
              .waddr_in (macro_wr_addr),
              .wdata_in (pad_wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (pad_wr_mask[tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_enable),
              .raddr_in (macro_rd_addr),
              .rdata_out(pad_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_enable),
              .waddr_in (macro_wr_addr),
              .wdata_in (pad_wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (pad_wr_mask[tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_enable),
              .raddr_in (macro_rd_addr),
              .rdata_out(pad_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wr_enable),
              .waddr_in (macro_wr_addr),
              .wdata_in (pad_wr_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (pad_wr_mask[tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rd_data = pad_rd_data[WIDTH-1:0];
    end
  endgenerate

endmodule
