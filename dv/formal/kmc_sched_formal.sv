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
  localparam [7:0] SHORT_MAX = 8'd12;
  localparam [7:0] FAW_MAX = 8'd24;
  localparam [11:0] REF_MAX = 12'd16;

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
  wire [NR*`KMC_CMD_W-1:0] ref_type = {{((NR - 1) * `KMC_CMD_W) {1'b0}}, ref_type_in};
  wire [NR*BANK_W-1:0] ref_bank = {{(NR * BANK_W - 1) {1'b0}}, ref_bank_low};

  // LOOP BETWEEN SCHEDULER AND BANK
  wire swap_done;
  wire timing_sel;
  wire [`KMC_TSET_W-1:0] timing_active;
  wire [NB-1:0] act_ok;
  wire [NB-1:0] pre_ok;
  wire [NB-1:0] rd_ok;
  wire [NB-1:0] wr_ok;
  wire [NB-1:0] refpb_ok;
  wire [NR-1:0] prea_ok;
  wire [NR-1:0] refab_ok;
  wire [NR-1:0] mrw_ok;
  wire [NR-1:0] mrr_ok;
  wire [NR-1:0] pde_ok;
  wire [NR-1:0] pdx_ok;
  wire [NR-1:0] sre_ok;
  wire [NR-1:0] srx_ok;
  wire [NB-1:0] bank_open;
  wire [NB-1:0] act_ok_next;
  wire [NB-1:0] pre_ok_next;
  wire [NB-1:0] rd_ok_next;
  wire [NB-1:0] wr_ok_next;
  wire [NB*ROW_W-1:0] bank_row;
  wire [NR-1:0] rank_pd;
  wire [NR-1:0] rank_sr;
  wire [NR-1:0] ref_grant;
  wire ref_mrr_grant;
  wire maint_ready;
  wire row_cmd_valid;
  wire [`KMC_CMD_W-1:0] row_cmd_type;
  wire [`KMC_RANK_W-1:0] row_cmd_rank;
  wire [BANK_W-1:0] row_cmd_bank;
  wire [ROW_W-1:0] row_cmd_row;
  wire [`KMC_MRA_W-1:0] row_cmd_mra;
  wire [`KMC_MRD_W-1:0] row_cmd_mrd;
  wire [`KMC_CTAG_W-1:0] row_cmd_ctag;
  wire col_cmd_valid;
  wire col_cmd_write;
  wire [`KMC_RANK_W-1:0] col_cmd_rank;
  wire [BANK_W-1:0] col_cmd_bank;
  wire [`KMC_LCOL_W-1:0] col_cmd_lcol;
  wire [`KMC_CTAG_W-1:0] col_cmd_ctag;
  wire [`KMC_RDQ_IDX_W-1:0] col_cmd_index;
  wire rd_issue_valid;
  wire rd_issue_mrr;
  wire [`KMC_CTAG_W-1:0] rd_issue_ctag;
  wire wr_issue_valid;
  wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot;
  wire ev_ref;
  wire [`KMC_SLOTS-1:0] phy_cmd_valid;
  wire [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type;
  wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank;
  wire [`KMC_SLOTS*BANK_W-1:0] phy_cmd_bank;
  wire [`KMC_SLOTS*ROW_W-1:0] phy_cmd_row;
  wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col;
  wire [`KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra;
  wire [`KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd;

  kmc_sched sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .wm_high      (wm_high),
      .wm_low       (wm_low),
      .idle_close   (idle_close),
      .traffic_hold (traffic_hold),
      .rdq_valid    (rdq_valid),
      .rdq_ready    (rdq_ready),
      .rdq_rank     (rdq_rank),
      .rdq_bank     (rdq_bank),
      .rdq_row      (rdq_row),
      .rdq_lcol     (rdq_lcol),
      .rdq_hit      (rdq_hit),
      .rdq_urgent   (rdq_urgent),
      .rdq_capped   (rdq_capped),
      .rdq_ctag     (rdq_ctag),
      .rdq_older    (rdq_older),
      .wrq_valid    (wrq_valid),
      .wrq_ready    (wrq_ready),
      .wrq_rank     (wrq_rank),
      .wrq_bank     (wrq_bank),
      .wrq_row      (wrq_row),
      .wrq_lcol     (wrq_lcol),
      .wrq_hit      (wrq_hit),
      .wrq_urgent   (wrq_urgent),
      .wrq_capped   (wrq_capped),
      .wrq_older    (wrq_older),
      .rdq_count    (rdq_count),
      .wrq_count    (wrq_count),
      .rd_wait_wr   (rd_wait_wr),
      .wr_wait_rd   (wr_wait_rd),
      .bank_busy    (bank_busy),
      .act_ok       (act_ok),
      .pre_ok       (pre_ok),
      .rd_ok        (rd_ok),
      .wr_ok        (wr_ok),
      .refpb_ok     (refpb_ok),
      .prea_ok      (prea_ok),
      .refab_ok     (refab_ok),
      .mrw_ok       (mrw_ok),
      .mrr_ok       (mrr_ok),
      .pde_ok       (pde_ok),
      .pdx_ok       (pdx_ok),
      .sre_ok       (sre_ok),
      .srx_ok       (srx_ok),
      .bank_open    (bank_open),
      .act_ok_next  (act_ok_next),
      .pre_ok_next  (pre_ok_next),
      .rd_ok_next  (rd_ok_next),
      .wr_ok_next  (wr_ok_next),
      .ref_req      (ref_req),
      .ref_urgent   (ref_urgent),
      .ref_type     (ref_type),
      .ref_bank     (ref_bank),
      .ref_grant    (ref_grant),
      .ref_mrr_req  (ref_mrr_req),
      .ref_mrr_rank ({`KMC_RANK_W{1'b0}}),
      .ref_mrr_grant(ref_mrr_grant),
      .maint_valid  (maint_valid),
      .maint_type   (maint_type),
      .maint_rank   ({`KMC_RANK_W{1'b0}}),
      .maint_bank   ({BANK_W{1'b0}}),
      .maint_mra    ({`KMC_MRA_W{1'b0}}),
      .maint_mrd    ({`KMC_MRD_W{1'b0}}),
      .maint_ready  (maint_ready),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type (row_cmd_type),
      .row_cmd_rank (row_cmd_rank),
      .row_cmd_bank (row_cmd_bank),
      .row_cmd_row  (row_cmd_row),
      .row_cmd_mra  (row_cmd_mra),
      .row_cmd_mrd  (row_cmd_mrd),
      .row_cmd_ctag (row_cmd_ctag),
      .col_cmd_valid(col_cmd_valid),
      .col_cmd_write(col_cmd_write),
      .col_cmd_rank (col_cmd_rank),
      .col_cmd_bank (col_cmd_bank),
      .col_cmd_lcol (col_cmd_lcol),
      .col_cmd_ctag (col_cmd_ctag),
      .col_cmd_index(col_cmd_index)
  );

  kmc_bank bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_set0   (timing_set0),
      .timing_set1   (timing_set1),
      .swap_req      (swap_req),
      .swap_done     (swap_done),
      .timing_sel    (timing_sel),
      .timing_active (timing_active),
      .row_cmd_valid (row_cmd_valid),
      .row_cmd_type  (row_cmd_type),
      .row_cmd_rank  (row_cmd_rank),
      .row_cmd_bank  (row_cmd_bank),
      .row_cmd_row   (row_cmd_row),
      .row_cmd_mra   (row_cmd_mra),
      .row_cmd_mrd   (row_cmd_mrd),
      .row_cmd_ctag  (row_cmd_ctag),
      .col_cmd_valid (col_cmd_valid),
      .col_cmd_write (col_cmd_write),
      .col_cmd_rank  (col_cmd_rank),
      .col_cmd_bank  (col_cmd_bank),
      .col_cmd_lcol  (col_cmd_lcol),
      .col_cmd_ctag  (col_cmd_ctag),
      .act_ok        (act_ok),
      .pre_ok        (pre_ok),
      .rd_ok         (rd_ok),
      .wr_ok         (wr_ok),
      .refpb_ok      (refpb_ok),
      .prea_ok       (prea_ok),
      .refab_ok      (refab_ok),
      .mrw_ok        (mrw_ok),
      .mrr_ok        (mrr_ok),
      .pde_ok        (pde_ok),
      .pdx_ok        (pdx_ok),
      .sre_ok        (sre_ok),
      .srx_ok        (srx_ok),
      .act_ok_next  (act_ok_next),
      .pre_ok_next  (pre_ok_next),
      .rd_ok_next  (rd_ok_next),
      .wr_ok_next  (wr_ok_next),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .rank_pd       (rank_pd),
      .rank_sr       (rank_sr),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_mrr  (rd_issue_mrr),
      .rd_issue_ctag (rd_issue_ctag),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot (wr_issue_slot),
      .ev_ref        (ev_ref),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_type  (phy_cmd_type),
      .phy_cmd_rank  (phy_cmd_rank),
      .phy_cmd_bank  (phy_cmd_bank),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrd   (phy_cmd_mrd)
  );

  // PROPERTIES
  kmc_sched_prop sched_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic_hold (traffic_hold),
      .act_ok       (act_ok),
      .pre_ok       (pre_ok),
      .rd_ok        (rd_ok),
      .wr_ok        (wr_ok),
      .prea_ok      (prea_ok),
      .pde_ok       (pde_ok),
      .pdx_ok       (pdx_ok),
      .sre_ok       (sre_ok),
      .srx_ok       (srx_ok),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type (row_cmd_type),
      .row_cmd_rank (row_cmd_rank),
      .row_cmd_bank (row_cmd_bank),
      .col_cmd_valid(col_cmd_valid),
      .col_cmd_write(col_cmd_write),
      .col_cmd_rank (col_cmd_rank),
      .col_cmd_bank (col_cmd_bank)
  );

  kmc_bank_prop #(
      .NUM_RANKS(1),
      .NUM_BANKS(2),
      .AGE_W    (6)
  ) bank_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .swap_done    (swap_done),
      .bank_open    (bank_open),
      .rank_pd      (rank_pd),
      .rank_sr      (rank_sr),
      .timing_active(timing_active),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd_type (phy_cmd_type),
      .phy_cmd_rank (phy_cmd_rank),
      .phy_cmd_bank (phy_cmd_bank)
  );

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
  reg [`KMC_TSET_W-1:0] prev_set0;
  reg [`KMC_TSET_W-1:0] prev_set1;

  always @(posedge clk) begin
    prev_set0 <= timing_set0;
    prev_set1 <= timing_set1;
  end

  always @(posedge clk) begin
    // The maintenance path carries row commands only
    assume (!maint_valid || (maint_type != `KMC_CMD_NOP && maint_type != `KMC_CMD_ACT &&
            maint_type != `KMC_CMD_RD && maint_type != `KMC_CMD_WR && maint_type <= `KMC_CMD_MRR));
    // Short timings keep every interval within the induction depth
    assume (timing_set0[`KMC_T_RCD] <= SHORT_MAX && timing_set1[`KMC_T_RCD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RPPB] <= SHORT_MAX && timing_set1[`KMC_T_RPPB] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RPAB] <= SHORT_MAX && timing_set1[`KMC_T_RPAB] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RAS] <= SHORT_MAX && timing_set1[`KMC_T_RAS] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RC] <= SHORT_MAX && timing_set1[`KMC_T_RC] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RRD] <= SHORT_MAX && timing_set1[`KMC_T_RRD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_FAW] <= FAW_MAX && timing_set1[`KMC_T_FAW] <= FAW_MAX);
    assume (timing_set0[`KMC_T_RTP] <= SHORT_MAX && timing_set1[`KMC_T_RTP] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_WR] <= SHORT_MAX && timing_set1[`KMC_T_WR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_CKE] <= SHORT_MAX && timing_set1[`KMC_T_CKE] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_XP] <= SHORT_MAX && timing_set1[`KMC_T_XP] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_SR] <= {4'd0, SHORT_MAX} && timing_set1[`KMC_T_SR] <= {4'd0, SHORT_MAX});
    assume (timing_set0[`KMC_T_XSR] <= {4'd0, SHORT_MAX} && timing_set1[`KMC_T_XSR] <= {4'd0, SHORT_MAX});
    assume (timing_set0[`KMC_T_RFCAB] <= REF_MAX && timing_set1[`KMC_T_RFCAB] <= REF_MAX);
    assume (timing_set0[`KMC_T_RFCPB] <= REF_MAX && timing_set1[`KMC_T_RFCPB] <= REF_MAX);
    assume (timing_set0[`KMC_T_PBR2ACT] <= SHORT_MAX && timing_set1[`KMC_T_PBR2ACT] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_PBR2PBR] <= SHORT_MAX && timing_set1[`KMC_T_PBR2PBR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRD] <= SHORT_MAX && timing_set1[`KMC_T_MRD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRW] <= SHORT_MAX && timing_set1[`KMC_T_MRW] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRR] <= SHORT_MAX && timing_set1[`KMC_T_MRR] <= SHORT_MAX);
    // kmc_ref asks for one of the three refresh commands. Request, type,
    // bank and urgency are otherwise free in every cycle, which covers a
    // type changed at a swap and a request dropped when refresh stops.
    assume (ref_type_in == `KMC_CMD_REFAB || ref_type_in == `KMC_CMD_REFPB || ref_type_in == `KMC_CMD_REFP2B);
    if (rst_n) begin
      // Only the inactive set is written, and never while a swap is asked
      assume (timing_sel || timing_set0 == prev_set0);
      assume (!timing_sel || timing_set1 == prev_set1);
      assume (!swap_req || (timing_set0 == prev_set0 && timing_set1 == prev_set1));
    end
  end

endmodule
