// Programmable address map from a byte address to DRAM coordinates.
`include "kmc_defs.vh"

module kmc_map #(
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input  wire [  `KMC_ADDR_W-1:0] addr,
    // Reserved bits of the map image are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KMC_MAPCFG_W-1:0] map_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     ecc_enable,
    output wire                     channel,
    output wire [  `KMC_RANK_W-1:0] rank,
    output wire [  `KMC_BANK_W-1:0] bank,
    output wire [   `KMC_ROW_W-1:0] row,
    output wire [  `KMC_LCOL_W-1:0] lcol,
    output wire                     decerr
);

  localparam POS_W = 6;
  localparam HASH_LSB = 8;
  localparam HASH_W = `KMC_ADDR_W - HASH_LSB;
  localparam SELECT_W = 1 << POS_W;
  localparam ROW_BITS_W = 5;
  localparam [`KMC_LCOL_W-1:0] ECC_HOLE_FIRST = `KMC_ECC_LCOL_FIRST;

  // Positions past the address width select zero
  wire [SELECT_W-1:0] addr_wide = {{(SELECT_W - `KMC_ADDR_W) {1'b0}}, addr};
  wire [HASH_W-1:0] hash_bits = addr[`KMC_ADDR_W-1:HASH_LSB];

  // FIELD SELECTION
  wire [POS_W-1:0] channel_pos = map_cfg[`KMC_MAP_CH_POS];
  wire [POS_W-1:0] rank_pos = map_cfg[`KMC_MAP_RANK_POS];
  wire [POS_W-1:0] bg0_pos = map_cfg[`KMC_MAP_BG0_POS];
  wire [POS_W-1:0] bg1_pos = map_cfg[`KMC_MAP_BG1_POS];
  wire [POS_W-1:0] ba0_pos = map_cfg[`KMC_MAP_BA0_POS];
  wire [POS_W-1:0] ba1_pos = map_cfg[`KMC_MAP_BA1_POS];
  wire [POS_W-1:0] row_pos = map_cfg[`KMC_MAP_ROW_POS];
  wire [POS_W-1:0] lcol_pos = map_cfg[`KMC_MAP_LCOL_POS];
  wire [ROW_BITS_W-1:0] row_bits = map_cfg[`KMC_MAP_ROW_BITS];
  wire [POS_W-1:0] cap_log2 = map_cfg[`KMC_MAP_CAP_LOG2];

  // HASHED BITS
  wire channel_bit = addr_wide[channel_pos] ^ (^(hash_bits & map_cfg[`KMC_MAP_HASH_CH]));
  wire bg0_bit = addr_wide[bg0_pos] ^ (^(hash_bits & map_cfg[`KMC_MAP_HASH_BG0]));
  wire bg1_bit = addr_wide[bg1_pos] ^ (^(hash_bits & map_cfg[`KMC_MAP_HASH_BG1]));
  wire ba0_bit = addr_wide[ba0_pos] ^ (^(hash_bits & map_cfg[`KMC_MAP_HASH_BA0]));
  wire ba1_bit = addr_wide[ba1_pos] ^ (^(hash_bits & map_cfg[`KMC_MAP_HASH_BA1]));

  assign channel = (NUM_CHANNELS > 1) ? channel_bit : 1'b0;
  assign rank = addr_wide[rank_pos];
  assign bank = {bg1_bit, bg0_bit, ba1_bit, ba0_bit};

  // ROW AND LINE COLUMN
  // Only the low bits of each shift are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W-1:0] row_shifted = addr_wide >> row_pos;
  wire [SELECT_W-1:0] lcol_shifted = addr_wide >> lcol_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`KMC_ROW_W-1:0] row_mask;
  integer i;

  always @(*) begin
    for (i = 0; i < `KMC_ROW_W; i = i + 1) begin
      row_mask[i] = (i < row_bits);
    end
  end

  assign row  = row_shifted[`KMC_ROW_W-1:0] & row_mask;
  assign lcol = lcol_shifted[`KMC_LCOL_W-1:0];

  // DECODE ERRORS
  reg [`KMC_ADDR_W-1:0] above_cap;
  integer j;

  always @(*) begin
    for (j = 0; j < `KMC_ADDR_W; j = j + 1) begin
      above_cap[j] = (j >= cap_log2);
    end
  end

  wire beyond_capacity = |(addr & above_cap);
  wire ecc_hole = (ECC_PRESENT != 0) && ecc_enable && (lcol >= ECC_HOLE_FIRST);

  assign decerr = beyond_capacity | ecc_hole;

endmodule
