// Shadowed settings with their committed copies, address map and timing sets.
`include "kmc_defs.vh"

module kmc_csr_shadow #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // WRITE ACCESS
    input wire [           31:0] wdata,
    input wire [           31:0] byte_mask,
    input wire [            2:0] map_index,
    input wire [`KMC_PORT_W-1:0] qos_port,
    input wire                   qos_word,
    input wire                   tset_index,
    input wire [            3:0] tset_word,
    input wire                   write_map,
    input wire                   write_qos,
    input wire                   write_tset,
    input wire                   write_sched0,
    input wire                   write_sched1,
    input wire                   write_ref0,
    input wire                   write_ref1,
    input wire                   write_pwr0,
    input wire                   write_pwr1,
    input wire                   write_ecc_ctrl,
    input wire                   write_ecc_scrub0,
    input wire                   write_ecc_scrub1,
    input wire                   commit,

    // SHADOW VALUES
    output wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_shadow,
    output wire [        `KMC_SCHEDCFG_W-1:0] sched_shadow,
    output wire [          `KMC_REFCFG_W-1:0] ref_shadow,
    output wire [                       63:0] pwr_shadow,
    output wire [                       31:0] ecc_ctrl_shadow,
    output wire [                       31:0] ecc_scrub0_shadow,
    output wire [                       31:0] ecc_scrub1_shadow,

    // CONFIGURATION
    output wire [          `KMC_MAPCFG_W-1:0] map_cfg,
    output wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg,
    output wire [        `KMC_SCHEDCFG_W-1:0] sched_cfg,
    output wire [          `KMC_REFCFG_W-1:0] ref_cfg,
    output wire [          `KMC_PWRCFG_W-1:0] pwr_cfg,
    output wire [          `KMC_ECCCFG_W-1:0] ecc_cfg,
    output wire [            `KMC_TSET_W-1:0] timing_set0,
    output wire [            `KMC_TSET_W-1:0] timing_set1
);

  localparam NP = NUM_PORTS;
  localparam WORD_W = 32;
  localparam MAP_WORDS = `KMC_MAPCFG_W / WORD_W;

  // WRITABLE BITS
  localparam [WORD_W-1:0] ECC_CTRL_MASK = 32'hFFFF_FF01;
  localparam [WORD_W-1:0] ECC_SCRUB_MASK = 32'h0003_FFFF;
  localparam [`KMC_MAPCFG_W-1:0] MAP_MASK = {
    {5{32'hFFFF_FFFF}}, 32'h0000_3F1F, 32'h3F3F_3F3F, 32'h3F3F_3F3F
  };
  localparam [`KMC_QOSCFG_W-1:0] QOS_MASK = {32'h0FFF_0FFF, 32'h0013_FFFF};
  localparam [`KMC_SCHEDCFG_W-1:0] SCHED_MASK = {32'hFFFF_FFFF, 32'hFFFF_3F3F};
  localparam [`KMC_REFCFG_W-1:0] REF_MASK = {32'hFFFF_FFFF, 32'h0000_1FF1};
  localparam [2*WORD_W-1:0] PWR_MASK = {32'h0000_0007, 32'hFFFF_FFFF};
  localparam [`KMC_TSET_W-1:0] TSET_MASK = {
    {5{32'h0000_0000}},
    32'h0000_0003,
    32'h0003_FFFF,
    {2{32'hFFFF_FFFF}},
    {2{32'h0FFF_0FFF}},
    {5{32'hFFFF_FFFF}}
  };

  `include "kmc_csr_merge.vh"

  // REGISTER STATE
  reg [`KMC_MAPCFG_W-1:0] map_reg;
  reg [NP*`KMC_QOSCFG_W-1:0] qos_shadow_reg;
  reg [NP*`KMC_QOSCFG_W-1:0] qos_active_reg;
  reg [`KMC_SCHEDCFG_W-1:0] sched_shadow_reg;
  reg [`KMC_SCHEDCFG_W-1:0] sched_active_reg;
  reg [`KMC_REFCFG_W-1:0] ref_shadow_reg;
  reg [`KMC_REFCFG_W-1:0] ref_active_reg;
  reg [2*WORD_W-1:0] pwr_shadow_reg;
  reg [WORD_W-1:0] ecc_ctrl_shadow_reg;
  reg [`KMC_TSET_W-1:0] tset0_reg;
  reg [`KMC_TSET_W-1:0] tset1_reg;

  reg [2*WORD_W-1:0] pwr_active_reg;
  reg [WORD_W-1:0] ecc_ctrl_active_reg;
  reg [WORD_W-1:0] ecc_scrub0_shadow_reg;
  reg [WORD_W-1:0] ecc_scrub1_shadow_reg;
  reg [WORD_W-1:0] ecc_scrub0_active_reg;
  reg [WORD_W-1:0] ecc_scrub1_active_reg;

  // ADDRESS MAP
  genvar w;
  generate
    for (w = 0; w < MAP_WORDS; w = w + 1) begin : g_map
      always @(posedge clk) begin
        if (!rst_n) begin
          map_reg[w*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (write_map & (map_index == w)) begin
          map_reg[w*WORD_W+:WORD_W] <= merge_word(map_reg[w*WORD_W+:WORD_W], wdata, byte_mask) &
              MAP_MASK[w*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  // TIMING SETS
  generate
    for (w = 0; w < `KMC_TSET_WORDS; w = w + 1) begin : g_tset
      always @(posedge clk) begin
        if (!rst_n) begin
          tset0_reg[w*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          tset1_reg[w*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (write_tset & (tset_word == w)) begin
          if (tset_index) begin
            tset1_reg[w*WORD_W+:WORD_W] <= merge_word(tset1_reg[w*WORD_W+:WORD_W], wdata,
                                                      byte_mask) & TSET_MASK[w*WORD_W+:WORD_W];
          end else begin
            tset0_reg[w*WORD_W+:WORD_W] <= merge_word(tset0_reg[w*WORD_W+:WORD_W], wdata,
                                                      byte_mask) & TSET_MASK[w*WORD_W+:WORD_W];
          end
        end
      end
    end
  endgenerate

  // QOS SHADOWS AND ACTIVE COPIES
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_qos
      for (w = 0; w < 2; w = w + 1) begin : g_word
        localparam LSB = p * `KMC_QOSCFG_W + w * WORD_W;

        always @(posedge clk) begin
          if (!rst_n) begin
            qos_shadow_reg[LSB+:WORD_W] <= {WORD_W{1'b0}};
            qos_active_reg[LSB+:WORD_W] <= {WORD_W{1'b0}};
          end else begin
            if (write_qos & (qos_port == p) & (qos_word == w)) begin
              qos_shadow_reg[LSB+:WORD_W] <= merge_word(qos_shadow_reg[LSB+:WORD_W], wdata,
                                                        byte_mask) & QOS_MASK[w*WORD_W+:WORD_W];
            end
            if (commit) begin
              qos_active_reg[LSB+:WORD_W] <= qos_shadow_reg[LSB+:WORD_W];
            end
          end
        end
      end
    end
  endgenerate

  // OTHER SHADOWS AND ACTIVE COPIES
  wire [1:0] write_sched = {write_sched1, write_sched0};
  wire [1:0] write_ref = {write_ref1, write_ref0};
  wire [1:0] write_pwr = {write_pwr1, write_pwr0};
  integer word;

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_shadow_reg      <= {`KMC_SCHEDCFG_W{1'b0}};
      ref_shadow_reg        <= {`KMC_REFCFG_W{1'b0}};
      pwr_shadow_reg        <= {2 * WORD_W{1'b0}};
      ecc_ctrl_shadow_reg   <= {WORD_W{1'b0}};
      ecc_scrub0_shadow_reg <= {WORD_W{1'b0}};
      ecc_scrub1_shadow_reg <= {WORD_W{1'b0}};
      sched_active_reg      <= {`KMC_SCHEDCFG_W{1'b0}};
      ref_active_reg        <= {`KMC_REFCFG_W{1'b0}};
      pwr_active_reg        <= {2 * WORD_W{1'b0}};
      ecc_ctrl_active_reg   <= {WORD_W{1'b0}};
      ecc_scrub0_active_reg <= {WORD_W{1'b0}};
      ecc_scrub1_active_reg <= {WORD_W{1'b0}};
    end else begin
      for (word = 0; word < 2; word = word + 1) begin
        if (write_sched[word]) begin
          sched_shadow_reg[word*WORD_W+:WORD_W] <=
              merge_word(sched_shadow_reg[word*WORD_W+:WORD_W], wdata, byte_mask) &
              SCHED_MASK[word*WORD_W+:WORD_W];
        end
        if (write_ref[word]) begin
          ref_shadow_reg[word*WORD_W+:WORD_W] <=
              merge_word(ref_shadow_reg[word*WORD_W+:WORD_W], wdata, byte_mask) &
              REF_MASK[word*WORD_W+:WORD_W];
        end
        if (write_pwr[word]) begin
          pwr_shadow_reg[word*WORD_W+:WORD_W] <=
              merge_word(pwr_shadow_reg[word*WORD_W+:WORD_W], wdata, byte_mask) &
              PWR_MASK[word*WORD_W+:WORD_W];
        end
      end
      if (write_ecc_ctrl) begin
        ecc_ctrl_shadow_reg <= merge_word(ecc_ctrl_shadow_reg, wdata, byte_mask) & ECC_CTRL_MASK;
      end
      if (write_ecc_scrub0) begin
        ecc_scrub0_shadow_reg <= merge_word(ecc_scrub0_shadow_reg, wdata, byte_mask) &
            ECC_SCRUB_MASK;
      end
      if (write_ecc_scrub1) begin
        ecc_scrub1_shadow_reg <= merge_word(ecc_scrub1_shadow_reg, wdata, byte_mask) &
            ECC_SCRUB_MASK;
      end

      if (commit) begin
        sched_active_reg      <= sched_shadow_reg;
        ref_active_reg        <= ref_shadow_reg;
        pwr_active_reg        <= pwr_shadow_reg;
        ecc_ctrl_active_reg   <= ecc_ctrl_shadow_reg;
        ecc_scrub0_active_reg <= ecc_scrub0_shadow_reg;
        ecc_scrub1_active_reg <= ecc_scrub1_shadow_reg;
      end
    end
  end

  // OUTPUTS
  assign qos_shadow        = qos_shadow_reg;
  assign sched_shadow      = sched_shadow_reg;
  assign ref_shadow        = ref_shadow_reg;
  assign pwr_shadow        = pwr_shadow_reg;
  assign ecc_ctrl_shadow   = ecc_ctrl_shadow_reg;
  assign ecc_scrub0_shadow = ecc_scrub0_shadow_reg;
  assign ecc_scrub1_shadow = ecc_scrub1_shadow_reg;
  assign map_cfg           = map_reg;
  assign qos_cfg           = qos_active_reg;
  assign sched_cfg         = sched_active_reg;
  assign ref_cfg           = ref_active_reg;
  assign pwr_cfg           = pwr_active_reg;
  assign ecc_cfg           = {ecc_scrub1_active_reg, ecc_scrub0_active_reg, ecc_ctrl_active_reg};
  assign timing_set0       = tset0_reg;
  assign timing_set1       = tset1_reg;

endmodule
