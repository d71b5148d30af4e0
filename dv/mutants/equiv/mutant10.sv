// Miter of kmc_sched against mutant 10, an MR data pick register that resets to ones.
`include "kmc_defs.vh"

module mutant10 (
    input wire clk,
    input wire rst_n,
    input wire [5:0] wm_high,
    input wire [5:0] wm_low,
    input wire [15:0] idle_close,
    input wire traffic_hold,
    input wire [`KMC_RDQ_DEPTH-1:0] rdq_valid,
    input wire [`KMC_RDQ_DEPTH-1:0] rdq_ready,
    input wire [`KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank,
    input wire [`KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank,
    input wire [`KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row,
    input wire [`KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rdq_lcol,
    input wire [`KMC_RDQ_DEPTH-1:0] rdq_hit,
    input wire [`KMC_RDQ_DEPTH-1:0] rdq_urgent,
    input wire [`KMC_RDQ_DEPTH-1:0] rdq_capped,
    input wire [`KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rdq_ctag,
    input wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older,
    input wire [`KMC_WRQ_DEPTH-1:0] wrq_valid,
    input wire [`KMC_WRQ_DEPTH-1:0] wrq_ready,
    input wire [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank,
    input wire [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank,
    input wire [`KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row,
    input wire [`KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wrq_lcol,
    input wire [`KMC_WRQ_DEPTH-1:0] wrq_hit,
    input wire [`KMC_WRQ_DEPTH-1:0] wrq_urgent,
    input wire [`KMC_WRQ_DEPTH-1:0] wrq_capped,
    input wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older,
    input wire [`KMC_RDQ_IDX_W:0] rdq_count,
    input wire [`KMC_WRQ_IDX_W:0] wrq_count,
    input wire rd_wait_wr,
    input wire wr_wait_rd,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_busy,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] act_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] refpb_ok,
    input wire [`KMC_RANKS-1:0] prea_ok,
    input wire [`KMC_RANKS-1:0] refab_ok,
    input wire [`KMC_RANKS-1:0] mrw_ok,
    input wire [`KMC_RANKS-1:0] mrr_ok,
    input wire [`KMC_RANKS-1:0] pde_ok,
    input wire [`KMC_RANKS-1:0] pdx_ok,
    input wire [`KMC_RANKS-1:0] sre_ok,
    input wire [`KMC_RANKS-1:0] srx_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] act_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok_next,
    input wire [`KMC_RANKS-1:0] ref_req,
    input wire [`KMC_RANKS-1:0] ref_urgent,
    input wire [`KMC_RANKS-1:0] ref_due,
    input wire [`KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    input wire ref_mrr_req,
    input wire [`KMC_RANK_W-1:0] ref_mrr_rank,
    input wire maint_valid,
    input wire [`KMC_CMD_W-1:0] maint_type,
    input wire [`KMC_RANK_W-1:0] maint_rank,
    input wire [`KMC_BANK_W-1:0] maint_bank,
    input wire [`KMC_MRA_W-1:0] maint_mra,
    input wire [`KMC_MRD_W-1:0] maint_mrd
);

  // BOTH COPIES
  wire [`KMC_RANKS-1:0] ref_grant_a, ref_grant_b;
  wire ref_mrr_grant_a, ref_mrr_grant_b;
  wire maint_ready_a, maint_ready_b;
  wire row_cmd_valid_a, row_cmd_valid_b;
  wire [`KMC_CMD_W-1:0] row_cmd_type_a, row_cmd_type_b;
  wire [`KMC_RANK_W-1:0] row_cmd_rank_a, row_cmd_rank_b;
  wire [`KMC_BANK_W-1:0] row_cmd_bank_a, row_cmd_bank_b;
  wire [`KMC_ROW_W-1:0] row_cmd_row_a, row_cmd_row_b;
  wire [`KMC_MRA_W-1:0] row_cmd_mra_a, row_cmd_mra_b;
  wire [`KMC_MRD_W-1:0] row_cmd_mrd_a, row_cmd_mrd_b;
  wire [`KMC_CTAG_W-1:0] row_cmd_ctag_a, row_cmd_ctag_b;
  wire col_cmd_valid_a, col_cmd_valid_b;
  wire col_cmd_write_a, col_cmd_write_b;
  wire [`KMC_RANK_W-1:0] col_cmd_rank_a, col_cmd_rank_b;
  wire [`KMC_BANK_W-1:0] col_cmd_bank_a, col_cmd_bank_b;
  wire [`KMC_LCOL_W-1:0] col_cmd_lcol_a, col_cmd_lcol_b;
  wire [`KMC_CTAG_W-1:0] col_cmd_ctag_a, col_cmd_ctag_b;
  wire [`KMC_RDQ_IDX_W-1:0] col_cmd_index_a, col_cmd_index_b;

  kmc_sched original (
      .clk(clk),
      .rst_n(rst_n),
      .wm_high(wm_high),
      .wm_low(wm_low),
      .idle_close(idle_close),
      .traffic_hold(traffic_hold),
      .rdq_valid(rdq_valid),
      .rdq_ready(rdq_ready),
      .rdq_rank(rdq_rank),
      .rdq_bank(rdq_bank),
      .rdq_row(rdq_row),
      .rdq_lcol(rdq_lcol),
      .rdq_hit(rdq_hit),
      .rdq_urgent(rdq_urgent),
      .rdq_capped(rdq_capped),
      .rdq_ctag(rdq_ctag),
      .rdq_older(rdq_older),
      .wrq_valid(wrq_valid),
      .wrq_ready(wrq_ready),
      .wrq_rank(wrq_rank),
      .wrq_bank(wrq_bank),
      .wrq_row(wrq_row),
      .wrq_lcol(wrq_lcol),
      .wrq_hit(wrq_hit),
      .wrq_urgent(wrq_urgent),
      .wrq_capped(wrq_capped),
      .wrq_older(wrq_older),
      .rdq_count(rdq_count),
      .wrq_count(wrq_count),
      .rd_wait_wr(rd_wait_wr),
      .wr_wait_rd(wr_wait_rd),
      .bank_busy(bank_busy),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .refpb_ok(refpb_ok),
      .prea_ok(prea_ok),
      .refab_ok(refab_ok),
      .mrw_ok(mrw_ok),
      .mrr_ok(mrr_ok),
      .pde_ok(pde_ok),
      .pdx_ok(pdx_ok),
      .sre_ok(sre_ok),
      .srx_ok(srx_ok),
      .bank_open(bank_open),
      .act_ok_next(act_ok_next),
      .pre_ok_next(pre_ok_next),
      .rd_ok_next(rd_ok_next),
      .wr_ok_next(wr_ok_next),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_due(ref_due),
      .ref_type(ref_type),
      .ref_bank(ref_bank),
      .ref_grant(ref_grant_a),
      .ref_mrr_req(ref_mrr_req),
      .ref_mrr_rank(ref_mrr_rank),
      .ref_mrr_grant(ref_mrr_grant_a),
      .maint_valid(maint_valid),
      .maint_type(maint_type),
      .maint_rank(maint_rank),
      .maint_bank(maint_bank),
      .maint_mra(maint_mra),
      .maint_mrd(maint_mrd),
      .maint_ready(maint_ready_a),
      .row_cmd_valid(row_cmd_valid_a),
      .row_cmd_type(row_cmd_type_a),
      .row_cmd_rank(row_cmd_rank_a),
      .row_cmd_bank(row_cmd_bank_a),
      .row_cmd_row(row_cmd_row_a),
      .row_cmd_mra(row_cmd_mra_a),
      .row_cmd_mrd(row_cmd_mrd_a),
      .row_cmd_ctag(row_cmd_ctag_a),
      .col_cmd_valid(col_cmd_valid_a),
      .col_cmd_write(col_cmd_write_a),
      .col_cmd_rank(col_cmd_rank_a),
      .col_cmd_bank(col_cmd_bank_a),
      .col_cmd_lcol(col_cmd_lcol_a),
      .col_cmd_ctag(col_cmd_ctag_a),
      .col_cmd_index(col_cmd_index_a)
  );

  kmc_sched_mutant mutant (
      .clk(clk),
      .rst_n(rst_n),
      .wm_high(wm_high),
      .wm_low(wm_low),
      .idle_close(idle_close),
      .traffic_hold(traffic_hold),
      .rdq_valid(rdq_valid),
      .rdq_ready(rdq_ready),
      .rdq_rank(rdq_rank),
      .rdq_bank(rdq_bank),
      .rdq_row(rdq_row),
      .rdq_lcol(rdq_lcol),
      .rdq_hit(rdq_hit),
      .rdq_urgent(rdq_urgent),
      .rdq_capped(rdq_capped),
      .rdq_ctag(rdq_ctag),
      .rdq_older(rdq_older),
      .wrq_valid(wrq_valid),
      .wrq_ready(wrq_ready),
      .wrq_rank(wrq_rank),
      .wrq_bank(wrq_bank),
      .wrq_row(wrq_row),
      .wrq_lcol(wrq_lcol),
      .wrq_hit(wrq_hit),
      .wrq_urgent(wrq_urgent),
      .wrq_capped(wrq_capped),
      .wrq_older(wrq_older),
      .rdq_count(rdq_count),
      .wrq_count(wrq_count),
      .rd_wait_wr(rd_wait_wr),
      .wr_wait_rd(wr_wait_rd),
      .bank_busy(bank_busy),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .refpb_ok(refpb_ok),
      .prea_ok(prea_ok),
      .refab_ok(refab_ok),
      .mrw_ok(mrw_ok),
      .mrr_ok(mrr_ok),
      .pde_ok(pde_ok),
      .pdx_ok(pdx_ok),
      .sre_ok(sre_ok),
      .srx_ok(srx_ok),
      .bank_open(bank_open),
      .act_ok_next(act_ok_next),
      .pre_ok_next(pre_ok_next),
      .rd_ok_next(rd_ok_next),
      .wr_ok_next(wr_ok_next),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_due(ref_due),
      .ref_type(ref_type),
      .ref_bank(ref_bank),
      .ref_grant(ref_grant_b),
      .ref_mrr_req(ref_mrr_req),
      .ref_mrr_rank(ref_mrr_rank),
      .ref_mrr_grant(ref_mrr_grant_b),
      .maint_valid(maint_valid),
      .maint_type(maint_type),
      .maint_rank(maint_rank),
      .maint_bank(maint_bank),
      .maint_mra(maint_mra),
      .maint_mrd(maint_mrd),
      .maint_ready(maint_ready_b),
      .row_cmd_valid(row_cmd_valid_b),
      .row_cmd_type(row_cmd_type_b),
      .row_cmd_rank(row_cmd_rank_b),
      .row_cmd_bank(row_cmd_bank_b),
      .row_cmd_row(row_cmd_row_b),
      .row_cmd_mra(row_cmd_mra_b),
      .row_cmd_mrd(row_cmd_mrd_b),
      .row_cmd_ctag(row_cmd_ctag_b),
      .col_cmd_valid(col_cmd_valid_b),
      .col_cmd_write(col_cmd_write_b),
      .col_cmd_rank(col_cmd_rank_b),
      .col_cmd_bank(col_cmd_bank_b),
      .col_cmd_lcol(col_cmd_lcol_b),
      .col_cmd_ctag(col_cmd_ctag_b),
      .col_cmd_index(col_cmd_index_b)
  );

  // POWER-UP AND RESET
  reg started = 1'b0;
  reg after_reset = 1'b0;
  always @(posedge clk) begin
    started     <= 1'b1;
    after_reset <= ~rst_n;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
`include "power_up.svh"
    end
  end

  // STATE
  // own check: row_mrd_reg
  // The pick register reloads its MR data in every cycle out of reset, so
  // the copies differ there only in the cycle after a reset edge, when no
  // row pick is valid.
  always @(*) begin
    if (!after_reset) assert (original.row_mrd_reg == mutant.row_mrd_reg);
    if (after_reset) assert (!original.row_valid_reg);
  end
  always @(*) begin
`include "same_state.svh"
  end

  // OUTPUTS
  // The MR data of the row pick is compared only with a valid MRW pick.
  // kmc_bank copies it to PHY slot 0, where only an MRW uses it
  // (Kamancheh-DMC interface, PHY interface, command encodings).
  always @(*) begin
    if (row_cmd_valid_a && row_cmd_type_a == `KMC_CMD_MRW) assert (row_cmd_mrd_a == row_cmd_mrd_b);
  end
  always @(*) begin
    assert (ref_grant_a == ref_grant_b);
    assert (ref_mrr_grant_a == ref_mrr_grant_b);
    assert (maint_ready_a == maint_ready_b);
    assert (row_cmd_valid_a == row_cmd_valid_b);
    assert (row_cmd_type_a == row_cmd_type_b);
    assert (row_cmd_rank_a == row_cmd_rank_b);
    assert (row_cmd_bank_a == row_cmd_bank_b);
    assert (row_cmd_row_a == row_cmd_row_b);
    assert (row_cmd_mra_a == row_cmd_mra_b);
    assert (row_cmd_ctag_a == row_cmd_ctag_b);
    assert (col_cmd_valid_a == col_cmd_valid_b);
    assert (col_cmd_write_a == col_cmd_write_b);
    assert (col_cmd_rank_a == col_cmd_rank_b);
    assert (col_cmd_bank_a == col_cmd_bank_b);
    assert (col_cmd_lcol_a == col_cmd_lcol_b);
    assert (col_cmd_ctag_a == col_cmd_ctag_b);
    assert (col_cmd_index_a == col_cmd_index_b);
  end

endmodule
