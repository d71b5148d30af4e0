// Miter of kmc_bank against mutant 6, a PHY MR address register that resets to ones.
`include "kmc_defs.vh"

module mutant6 (
    input wire clk,
    input wire rst_n,
    input wire [`KMC_TSET_W-1:0] timing_set0,
    input wire [`KMC_TSET_W-1:0] timing_set1,
    input wire swap_req,
    input wire row_cmd_valid,
    input wire [`KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [`KMC_ROW_W-1:0] row_cmd_row,
    input wire [`KMC_MRA_W-1:0] row_cmd_mra,
    input wire [`KMC_MRD_W-1:0] row_cmd_mrd,
    input wire [`KMC_CTAG_W-1:0] row_cmd_ctag,
    input wire col_cmd_valid,
    input wire col_cmd_write,
    input wire [`KMC_RANK_W-1:0] col_cmd_rank,
    input wire [`KMC_BANK_W-1:0] col_cmd_bank,
    input wire [`KMC_LCOL_W-1:0] col_cmd_lcol,
    input wire [`KMC_CTAG_W-1:0] col_cmd_ctag
);

  localparam MRA_W = `KMC_MRA_W;
  localparam CMD_W = `KMC_CMD_W;

  // BOTH COPIES
  wire  swap_done_a, swap_done_b;
  wire  timing_sel_a, timing_sel_b;
  wire [`KMC_TSET_W-1:0] timing_active_a, timing_active_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] act_ok_a, act_ok_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok_a, pre_ok_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok_a, rd_ok_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok_a, wr_ok_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] refpb_ok_a, refpb_ok_b;
  wire [`KMC_RANKS-1:0] prea_ok_a, prea_ok_b;
  wire [`KMC_RANKS-1:0] refab_ok_a, refab_ok_b;
  wire [`KMC_RANKS-1:0] mrw_ok_a, mrw_ok_b;
  wire [`KMC_RANKS-1:0] mrr_ok_a, mrr_ok_b;
  wire [`KMC_RANKS-1:0] pde_ok_a, pde_ok_b;
  wire [`KMC_RANKS-1:0] pdx_ok_a, pdx_ok_b;
  wire [`KMC_RANKS-1:0] sre_ok_a, sre_ok_b;
  wire [`KMC_RANKS-1:0] srx_ok_a, srx_ok_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open_a, bank_open_b;
  wire [`KMC_RANKS*`KMC_BANKS*`KMC_ROW_W-1:0] bank_row_a, bank_row_b;
  wire  rd_issue_valid_a, rd_issue_valid_b;
  wire  rd_issue_mrr_a, rd_issue_mrr_b;
  wire [`KMC_CTAG_W-1:0] rd_issue_ctag_a, rd_issue_ctag_b;
  wire  wr_issue_valid_a, wr_issue_valid_b;
  wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot_a, wr_issue_slot_b;
  wire  ev_ref_a, ev_ref_b;
  wire [`KMC_SLOTS-1:0] phy_cmd_valid_a, phy_cmd_valid_b;
  wire [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type_a, phy_cmd_type_b;
  wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank_a, phy_cmd_rank_b;
  wire [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank_a, phy_cmd_bank_b;
  wire [`KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row_a, phy_cmd_row_b;
  wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col_a, phy_cmd_col_b;
  wire [`KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra_a, phy_cmd_mra_b;
  wire [`KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd_a, phy_cmd_mrd_b;

  kmc_bank original (
      .clk(clk),
      .rst_n(rst_n),
      .timing_set0(timing_set0),
      .timing_set1(timing_set1),
      .swap_req(swap_req),
      .swap_done(swap_done_a),
      .timing_sel(timing_sel_a),
      .timing_active(timing_active_a),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type(row_cmd_type),
      .row_cmd_rank(row_cmd_rank),
      .row_cmd_bank(row_cmd_bank),
      .row_cmd_row(row_cmd_row),
      .row_cmd_mra(row_cmd_mra),
      .row_cmd_mrd(row_cmd_mrd),
      .row_cmd_ctag(row_cmd_ctag),
      .col_cmd_valid(col_cmd_valid),
      .col_cmd_write(col_cmd_write),
      .col_cmd_rank(col_cmd_rank),
      .col_cmd_bank(col_cmd_bank),
      .col_cmd_lcol(col_cmd_lcol),
      .col_cmd_ctag(col_cmd_ctag),
      .act_ok(act_ok_a),
      .pre_ok(pre_ok_a),
      .rd_ok(rd_ok_a),
      .wr_ok(wr_ok_a),
      .refpb_ok(refpb_ok_a),
      .prea_ok(prea_ok_a),
      .refab_ok(refab_ok_a),
      .mrw_ok(mrw_ok_a),
      .mrr_ok(mrr_ok_a),
      .pde_ok(pde_ok_a),
      .pdx_ok(pdx_ok_a),
      .sre_ok(sre_ok_a),
      .srx_ok(srx_ok_a),
      .bank_open(bank_open_a),
      .bank_row(bank_row_a),
      .rd_issue_valid(rd_issue_valid_a),
      .rd_issue_mrr(rd_issue_mrr_a),
      .rd_issue_ctag(rd_issue_ctag_a),
      .wr_issue_valid(wr_issue_valid_a),
      .wr_issue_slot(wr_issue_slot_a),
      .ev_ref(ev_ref_a),
      .phy_cmd_valid(phy_cmd_valid_a),
      .phy_cmd_type(phy_cmd_type_a),
      .phy_cmd_rank(phy_cmd_rank_a),
      .phy_cmd_bank(phy_cmd_bank_a),
      .phy_cmd_row(phy_cmd_row_a),
      .phy_cmd_col(phy_cmd_col_a),
      .phy_cmd_mra(phy_cmd_mra_a),
      .phy_cmd_mrd(phy_cmd_mrd_a)
  );

  kmc_bank_mutant mutant (
      .clk(clk),
      .rst_n(rst_n),
      .timing_set0(timing_set0),
      .timing_set1(timing_set1),
      .swap_req(swap_req),
      .swap_done(swap_done_b),
      .timing_sel(timing_sel_b),
      .timing_active(timing_active_b),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type(row_cmd_type),
      .row_cmd_rank(row_cmd_rank),
      .row_cmd_bank(row_cmd_bank),
      .row_cmd_row(row_cmd_row),
      .row_cmd_mra(row_cmd_mra),
      .row_cmd_mrd(row_cmd_mrd),
      .row_cmd_ctag(row_cmd_ctag),
      .col_cmd_valid(col_cmd_valid),
      .col_cmd_write(col_cmd_write),
      .col_cmd_rank(col_cmd_rank),
      .col_cmd_bank(col_cmd_bank),
      .col_cmd_lcol(col_cmd_lcol),
      .col_cmd_ctag(col_cmd_ctag),
      .act_ok(act_ok_b),
      .pre_ok(pre_ok_b),
      .rd_ok(rd_ok_b),
      .wr_ok(wr_ok_b),
      .refpb_ok(refpb_ok_b),
      .prea_ok(prea_ok_b),
      .refab_ok(refab_ok_b),
      .mrw_ok(mrw_ok_b),
      .mrr_ok(mrr_ok_b),
      .pde_ok(pde_ok_b),
      .pdx_ok(pdx_ok_b),
      .sre_ok(sre_ok_b),
      .srx_ok(srx_ok_b),
      .bank_open(bank_open_b),
      .bank_row(bank_row_b),
      .rd_issue_valid(rd_issue_valid_b),
      .rd_issue_mrr(rd_issue_mrr_b),
      .rd_issue_ctag(rd_issue_ctag_b),
      .wr_issue_valid(wr_issue_valid_b),
      .wr_issue_slot(wr_issue_slot_b),
      .ev_ref(ev_ref_b),
      .phy_cmd_valid(phy_cmd_valid_b),
      .phy_cmd_type(phy_cmd_type_b),
      .phy_cmd_rank(phy_cmd_rank_b),
      .phy_cmd_bank(phy_cmd_bank_b),
      .phy_cmd_row(phy_cmd_row_b),
      .phy_cmd_col(phy_cmd_col_b),
      .phy_cmd_mra(phy_cmd_mra_b),
      .phy_cmd_mrd(phy_cmd_mrd_b)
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
  // own check: phy_mra_reg
  // Both slots reload the MR address register in every cycle out of reset,
  // so the copies differ there only in the cycle after a reset edge, when
  // both slots are empty.
  always @(*) begin
`include "same_state.svh"
    if (!after_reset) assert (original.phy_mra_reg == mutant.phy_mra_reg);
    if (after_reset) assert (original.phy_valid_reg == {`KMC_SLOTS{1'b0}});
  end

  // OUTPUTS
  // The MR address of a slot is used only by MRW and MRR in that slot
  // (Kamancheh-DMC interface, PHY interface, command encodings), so it is
  // compared only there.
  integer slot;
  always @(*) begin
    assert (swap_done_a == swap_done_b);
    assert (timing_sel_a == timing_sel_b);
    assert (timing_active_a == timing_active_b);
    assert (act_ok_a == act_ok_b);
    assert (pre_ok_a == pre_ok_b);
    assert (rd_ok_a == rd_ok_b);
    assert (wr_ok_a == wr_ok_b);
    assert (refpb_ok_a == refpb_ok_b);
    assert (prea_ok_a == prea_ok_b);
    assert (refab_ok_a == refab_ok_b);
    assert (mrw_ok_a == mrw_ok_b);
    assert (mrr_ok_a == mrr_ok_b);
    assert (pde_ok_a == pde_ok_b);
    assert (pdx_ok_a == pdx_ok_b);
    assert (sre_ok_a == sre_ok_b);
    assert (srx_ok_a == srx_ok_b);
    assert (bank_open_a == bank_open_b);
    assert (bank_row_a == bank_row_b);
    assert (rd_issue_valid_a == rd_issue_valid_b);
    assert (rd_issue_mrr_a == rd_issue_mrr_b);
    assert (rd_issue_ctag_a == rd_issue_ctag_b);
    assert (wr_issue_valid_a == wr_issue_valid_b);
    assert (wr_issue_slot_a == wr_issue_slot_b);
    assert (ev_ref_a == ev_ref_b);
    assert (phy_cmd_valid_a == phy_cmd_valid_b);
    assert (phy_cmd_type_a == phy_cmd_type_b);
    assert (phy_cmd_rank_a == phy_cmd_rank_b);
    assert (phy_cmd_bank_a == phy_cmd_bank_b);
    assert (phy_cmd_row_a == phy_cmd_row_b);
    assert (phy_cmd_col_a == phy_cmd_col_b);
    assert (phy_cmd_mrd_a == phy_cmd_mrd_b);
    for (slot = 0; slot < `KMC_SLOTS; slot = slot + 1) begin
      if (phy_cmd_valid_a[slot] && (phy_cmd_type_a[slot*CMD_W+:CMD_W] == `KMC_CMD_MRW ||
                                    phy_cmd_type_a[slot*CMD_W+:CMD_W] == `KMC_CMD_MRR))
        assert (phy_cmd_mra_a[slot*MRA_W+:MRA_W] == phy_cmd_mra_b[slot*MRA_W+:MRA_W]);
    end
  end

endmodule
