`include "kmc_defs.vh"

module kmc_sched_formal (
    input wire                   clk,
    input wire [`KMC_TSET_W-1:0] timing_set0,
    input wire [`KMC_TSET_W-1:0] timing_set1,
    input wire                   swap_req,
    input wire [            5:0] wm_high,
    input wire [            5:0] wm_low,
    input wire [           15:0] idle_close,
    input wire                   traffic_hold,
    input wire [            1:0] rd_valid,
    input wire [            1:0] rd_ready,
    input wire [            1:0] rd_bank,
    input wire [            1:0] rd_hit,
    input wire [            1:0] rd_urgent,
    input wire [            1:0] rd_capped,
    input wire                   rd_first_older,
    input wire [            1:0] wr_valid,
    input wire [            1:0] wr_ready,
    input wire [            1:0] wr_bank,
    input wire [            1:0] wr_hit,
    input wire [            1:0] wr_urgent,
    input wire [            1:0] wr_capped,
    input wire                   wr_first_older,
    input wire                   rd_wait_wr,
    input wire                   wr_wait_rd,
    input wire [            1:0] busy,
    input wire                   maint_valid,
    input wire [ `KMC_CMD_W-1:0] maint_type,
    input wire                   ref_req_in,
    input wire                   ref_urgent_in,
    input wire                   ref_due_in,
    input wire [ `KMC_CMD_W-1:0] ref_type_in,
    input wire                   ref_bank_low,
    input wire                   ref_mrr_req
);

  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam NR = `KMC_RANKS;
  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;

  // RESET
  // Reset is held for two cycles, because the active set is loaded through
  // the select flop, which is itself unknown before the first reset cycle.
  reg [1:0] reset_count = 2'd0;
  always @(posedge clk) if (reset_count != 2'd2) reset_count <= reset_count + 2'd1;
  wire rst_n = reset_count == 2'd2;

  // REDUCED QUEUES
  // Entries 0 and 1 of each queue, rank 0, banks 0 and 1, two rows. The
  // other entries are tied off so that the pick logic folds away.
  wire [RDQ-1:0] rdq_valid = {{(RDQ - 2) {1'b0}}, rd_valid};
  wire [RDQ-1:0] rdq_ready = {{(RDQ - 2) {1'b0}}, rd_ready};
  wire [RDQ*`KMC_RANK_W-1:0] rdq_rank = {(RDQ * `KMC_RANK_W) {1'b0}};
  wire [RDQ*BANK_W-1:0] rdq_bank = {{((RDQ - 1) * BANK_W - 1) {1'b0}}, rd_bank[1], {(BANK_W - 1) {1'b0}}, rd_bank[0]};
  wire [RDQ*ROW_W-1:0] rdq_row = {{((RDQ - 1) * ROW_W - 1) {1'b0}}, 1'b1, {ROW_W{1'b0}}};
  wire [RDQ*`KMC_LCOL_W-1:0] rdq_lcol = {(RDQ * `KMC_LCOL_W) {1'b0}};
  wire [RDQ-1:0] rdq_hit = {{(RDQ - 2) {1'b0}}, rd_hit};
  wire [RDQ-1:0] rdq_urgent = {{(RDQ - 2) {1'b0}}, rd_urgent};
  wire [RDQ-1:0] rdq_capped = {{(RDQ - 2) {1'b0}}, rd_capped};
  wire [RDQ*`KMC_CTAG_W-1:0] rdq_ctag = {(RDQ * `KMC_CTAG_W) {1'b0}};
  wire [RDQ*RDQ-1:0] rdq_older = {{(RDQ * RDQ - RDQ - 1) {1'b0}}, ~rd_first_older, {(RDQ - 2) {1'b0}}, rd_first_older, 1'b0};
  wire [WRQ-1:0] wrq_valid = {{(WRQ - 2) {1'b0}}, wr_valid};
  wire [WRQ-1:0] wrq_ready = {{(WRQ - 2) {1'b0}}, wr_ready};
  wire [WRQ*`KMC_RANK_W-1:0] wrq_rank = {(WRQ * `KMC_RANK_W) {1'b0}};
  wire [WRQ*BANK_W-1:0] wrq_bank = {{((WRQ - 1) * BANK_W - 1) {1'b0}}, wr_bank[1], {(BANK_W - 1) {1'b0}}, wr_bank[0]};
  wire [WRQ*ROW_W-1:0] wrq_row = {{((WRQ - 1) * ROW_W - 1) {1'b0}}, 1'b1, {ROW_W{1'b0}}};
  wire [WRQ*`KMC_LCOL_W-1:0] wrq_lcol = {(WRQ * `KMC_LCOL_W) {1'b0}};
  wire [WRQ-1:0] wrq_hit = {{(WRQ - 2) {1'b0}}, wr_hit};
  wire [WRQ-1:0] wrq_urgent = {{(WRQ - 2) {1'b0}}, wr_urgent};
  wire [WRQ-1:0] wrq_capped = {{(WRQ - 2) {1'b0}}, wr_capped};
  wire [WRQ*WRQ-1:0] wrq_older = {{(WRQ * WRQ - WRQ - 1) {1'b0}}, ~wr_first_older, {(WRQ - 2) {1'b0}}, wr_first_older, 1'b0};
  wire [`KMC_RDQ_IDX_W:0] rdq_count = {{(`KMC_RDQ_IDX_W - 1) {1'b0}}, rd_valid[1] & rd_valid[0], rd_valid[1] ^ rd_valid[0]};
  wire [`KMC_WRQ_IDX_W:0] wrq_count = {{(`KMC_WRQ_IDX_W - 1) {1'b0}}, wr_valid[1] & wr_valid[0], wr_valid[1] ^ wr_valid[0]};
  wire [NB-1:0] bank_busy = {{(NB - 2) {1'b0}}, busy};

  // REFRESH REQUESTS OF RANK 0
  wire [NR-1:0] ref_req = {{(NR - 1) {1'b0}}, ref_req_in};
  wire [NR-1:0] ref_urgent = {{(NR - 1) {1'b0}}, ref_urgent_in};
  wire [NR-1:0] ref_due = {{(NR - 1) {1'b0}}, ref_due_in};
  wire [NR*`KMC_CMD_W-1:0] ref_type = {{((NR - 1) * `KMC_CMD_W) {1'b0}}, ref_type_in};
  wire [NR*BANK_W-1:0] ref_bank = {{(NR * BANK_W - 1) {1'b0}}, ref_bank_low};

  // LOOP BETWEEN SCHEDULER AND BANK
`include "kmc_sched_outputs.svh"
`include "kmc_bank_outputs.svh"

  kmc_sched sched (
      .ref_mrr_rank({`KMC_RANK_W{1'b0}}),
      .maint_rank  ({`KMC_RANK_W{1'b0}}),
      .maint_bank  ({BANK_W{1'b0}}),
      .maint_mra   ({`KMC_MRA_W{1'b0}}),
      .maint_mrd   ({`KMC_MRD_W{1'b0}}),
      .*
  );

  kmc_bank bank (.*);

  // PROPERTIES
  kmc_sched_prop sched_prop (.*);

  kmc_bank_prop #(
      .NUM_RANKS(1),
      .NUM_BANKS(2),
      .AGE_W    (6)
  ) bank_prop (.*);

  // INDUCTION HELPERS
  // Banks outside the reduced set stay closed, and so does every bank of a
  // rank in power-down or self-refresh.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (bank_open[NB-1:2] == {(NB - 2) {1'b0}});
      assert (!(rank_pd[0] || rank_sr[0]) || bank_open[1:0] == 2'b00);
    end
  end

  // INTERFACE RULES
  localparam bit SHORT_COLUMNS = 1'b0;
`include "kmc_timing_rules.svh"

  always @(posedge clk) begin
    // The maintenance path carries row commands only
    assume (!maint_valid || (maint_type != `KMC_CMD_NOP && maint_type != `KMC_CMD_ACT &&
            maint_type != `KMC_CMD_RD && maint_type != `KMC_CMD_WR && maint_type <= `KMC_CMD_MRR));
    // kmc_ref asks for one of the three refresh commands. Request, type,
    // bank and urgency are otherwise free in every cycle, which covers a
    // type changed at a swap and a request dropped when refresh stops.
    assume (ref_type_in == `KMC_CMD_REFAB || ref_type_in == `KMC_CMD_REFPB || ref_type_in == `KMC_CMD_REFP2B);
  end

endmodule
