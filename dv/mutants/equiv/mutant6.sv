// Miter of kmc_bank_slots against mutant 6, a PHY MR address register that resets to ones.
`include "kmc_defs.vh"

module mutant6 (
    input wire clk,
    input wire rst_n,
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
    input wire [`KMC_CTAG_W-1:0] col_cmd_ctag,
    input wire col_rd,
    input wire col_wr,
    input wire row_mrr,
    input wire row_refab,
    input wire row_refbank
);

  localparam MRA_W = `KMC_MRA_W;
  localparam CMD_W = `KMC_CMD_W;

  // BOTH COPIES
  wire rd_issue_valid_a, rd_issue_valid_b;
  wire rd_issue_mrr_a, rd_issue_mrr_b;
  wire [`KMC_CTAG_W-1:0] rd_issue_ctag_a, rd_issue_ctag_b;
  wire wr_issue_valid_a, wr_issue_valid_b;
  wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot_a, wr_issue_slot_b;
  wire ev_ref_a, ev_ref_b;
  wire [`KMC_SLOTS-1:0] phy_cmd_valid_a, phy_cmd_valid_b;
  wire [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type_a, phy_cmd_type_b;
  wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank_a, phy_cmd_rank_b;
  wire [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank_a, phy_cmd_bank_b;
  wire [`KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row_a, phy_cmd_row_b;
  wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col_a, phy_cmd_col_b;
  wire [`KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra_a, phy_cmd_mra_b;
  wire [`KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd_a, phy_cmd_mrd_b;

  kmc_bank_slots original (
      .clk(clk),
      .rst_n(rst_n),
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
      .col_rd(col_rd),
      .col_wr(col_wr),
      .row_mrr(row_mrr),
      .row_refab(row_refab),
      .row_refbank(row_refbank),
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

  kmc_bank_slots_mutant mutant (
      .clk(clk),
      .rst_n(rst_n),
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
      .col_rd(col_rd),
      .col_wr(col_wr),
      .row_mrr(row_mrr),
      .row_refab(row_refab),
      .row_refbank(row_refbank),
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
