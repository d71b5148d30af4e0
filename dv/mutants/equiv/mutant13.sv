// Miter of kmc_cmdq against mutant 13, a reserved read index that defaults to the last entry.
`include "kmc_defs.vh"

module mutant13 #(
    parameter NUM_PORTS = 4,
    parameter ECC_PRESENT = 1
) (
    input wire clk,
    input wire rst_n,
    input wire grant_valid,
    input wire [`KMC_PORT_W-1:0] grant_port,
    input wire [`KMC_REQ_W-1:0] grant_req,
    input wire int_valid,
    input wire [`KMC_REQ_W-1:0] int_req,
    input wire [15:0] rd_age_cap,
    input wire [15:0] wr_age_cap,
    input wire col_pick_valid,
    input wire col_pick_write,
    input wire [`KMC_RDQ_IDX_W-1:0] col_pick_index,
    input wire row_cmd_valid,
    input wire [`KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [`KMC_ROW_W-1:0] row_cmd_row,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input wire [`KMC_RANKS*`KMC_BANKS*`KMC_ROW_W-1:0] bank_row,
    input wire merge_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] merge_done_slot,
    input wire wr_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    input wire fwd_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    input wire [`KMC_RDQ_IDX_W-1:0] fwd_done_entry,
    input wire ecc_on,
    input wire ecc_block,
    input wire ecc_wait,
    input wire [4:0] ecc_index,
    input wire ecc_fill_now,
    input wire [               1:0] int_kind,
    input wire int_wait,
    input wire [`KMC_WRQ_IDX_W-1:0] int_target,
    input wire rmw_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] rmw_done_slot,
    input wire rmw_done_poison,
    input wire int_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] int_done_slot
);

  // BOTH COPIES
  wire int_ready_a, int_ready_b;
  wire [`KMC_RDQ_IDX_W:0] rd_free_a, rd_free_b;
  wire [`KMC_WRQ_IDX_W:0] wr_free_a, wr_free_b;
  wire wdone_valid_a, wdone_valid_b;
  wire [`KMC_PORT_W-1:0] wdone_port_a, wdone_port_b;
  wire [`KMC_TAG_W-1:0] wdone_tag_a, wdone_tag_b;
  wire [`KMC_RESP_W-1:0] wdone_resp_a, wdone_resp_b;
  wire [`KMC_RDQ_DEPTH-1:0] rdq_valid_a, rdq_valid_b;
  wire [`KMC_RDQ_DEPTH-1:0] rdq_ready_a, rdq_ready_b;
  wire [`KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank_a, rdq_rank_b;
  wire [`KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank_a, rdq_bank_b;
  wire [`KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row_a, rdq_row_b;
  wire [`KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rdq_lcol_a, rdq_lcol_b;
  wire [`KMC_RDQ_DEPTH-1:0] rdq_hit_a, rdq_hit_b;
  wire [`KMC_RDQ_DEPTH-1:0] rdq_urgent_a, rdq_urgent_b;
  wire [`KMC_RDQ_DEPTH-1:0] rdq_capped_a, rdq_capped_b;
  wire [`KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rdq_ctag_a, rdq_ctag_b;
  wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older_a, rdq_older_b;
  wire [`KMC_WRQ_DEPTH-1:0] wrq_valid_a, wrq_valid_b;
  wire [`KMC_WRQ_DEPTH-1:0] wrq_ready_a, wrq_ready_b;
  wire [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank_a, wrq_rank_b;
  wire [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank_a, wrq_bank_b;
  wire [`KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row_a, wrq_row_b;
  wire [`KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wrq_lcol_a, wrq_lcol_b;
  wire [`KMC_WRQ_DEPTH-1:0] wrq_hit_a, wrq_hit_b;
  wire [`KMC_WRQ_DEPTH-1:0] wrq_urgent_a, wrq_urgent_b;
  wire [`KMC_WRQ_DEPTH-1:0] wrq_capped_a, wrq_capped_b;
  wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older_a, wrq_older_b;
  wire [`KMC_RDQ_IDX_W:0] rdq_count_a, rdq_count_b;
  wire [`KMC_WRQ_IDX_W:0] wrq_count_a, wrq_count_b;
  wire rd_wait_wr_a, rd_wait_wr_b;
  wire wr_wait_rd_a, wr_wait_rd_b;
  wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_busy_a, bank_busy_b;
  wire wbuf_valid_a, wbuf_valid_b;
  wire [`KMC_WRQ_IDX_W-1:0] wbuf_slot_a, wbuf_slot_b;
  wire wbuf_merge_a, wbuf_merge_b;
  wire fwd_valid_a, fwd_valid_b;
  wire [`KMC_WRQ_IDX_W-1:0] fwd_slot_a, fwd_slot_b;
  wire [`KMC_RDQ_IDX_W-1:0] fwd_entry_a, fwd_entry_b;
  wire [`KMC_CTAG_W-1:0] fwd_ctag_a, fwd_ctag_b;

  kmc_cmdq #(
      .NUM_PORTS(NUM_PORTS),
      .ECC_PRESENT(ECC_PRESENT)
  ) original (
      .clk(clk),
      .ecc_on(ecc_on),
      .ecc_block(ecc_block),
      .ecc_wait(ecc_wait),
      .ecc_index(ecc_index),
      .ecc_fill_now(ecc_fill_now),
      .int_kind(int_kind),
      .int_wait(int_wait),
      .int_target(int_target),
      .rmw_done_valid(rmw_done_valid),
      .rmw_done_slot(rmw_done_slot),
      .rmw_done_poison(rmw_done_poison),
      .int_done_valid(int_done_valid),
      .int_done_slot(int_done_slot),
      .rst_n(rst_n),
      .grant_valid(grant_valid),
      .grant_port(grant_port),
      .grant_req(grant_req),
      .int_valid(int_valid),
      .int_req(int_req),
      .int_ready(int_ready_a),
      .rd_free(rd_free_a),
      .wr_free(wr_free_a),
      .rd_age_cap(rd_age_cap),
      .wr_age_cap(wr_age_cap),
      .wdone_valid(wdone_valid_a),
      .wdone_port(wdone_port_a),
      .wdone_tag(wdone_tag_a),
      .wdone_resp(wdone_resp_a),
      .rdq_valid(rdq_valid_a),
      .rdq_ready(rdq_ready_a),
      .rdq_rank(rdq_rank_a),
      .rdq_bank(rdq_bank_a),
      .rdq_row(rdq_row_a),
      .rdq_lcol(rdq_lcol_a),
      .rdq_hit(rdq_hit_a),
      .rdq_urgent(rdq_urgent_a),
      .rdq_capped(rdq_capped_a),
      .rdq_ctag(rdq_ctag_a),
      .rdq_older(rdq_older_a),
      .wrq_valid(wrq_valid_a),
      .wrq_ready(wrq_ready_a),
      .wrq_rank(wrq_rank_a),
      .wrq_bank(wrq_bank_a),
      .wrq_row(wrq_row_a),
      .wrq_lcol(wrq_lcol_a),
      .wrq_hit(wrq_hit_a),
      .wrq_urgent(wrq_urgent_a),
      .wrq_capped(wrq_capped_a),
      .wrq_older(wrq_older_a),
      .rdq_count(rdq_count_a),
      .wrq_count(wrq_count_a),
      .rd_wait_wr(rd_wait_wr_a),
      .wr_wait_rd(wr_wait_rd_a),
      .bank_busy(bank_busy_a),
      .col_pick_valid(col_pick_valid),
      .col_pick_write(col_pick_write),
      .col_pick_index(col_pick_index),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type(row_cmd_type),
      .row_cmd_rank(row_cmd_rank),
      .row_cmd_bank(row_cmd_bank),
      .row_cmd_row(row_cmd_row),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .wbuf_valid(wbuf_valid_a),
      .wbuf_slot(wbuf_slot_a),
      .wbuf_merge(wbuf_merge_a),
      .merge_done_valid(merge_done_valid),
      .merge_done_slot(merge_done_slot),
      .wr_done_valid(wr_done_valid),
      .wr_done_slot(wr_done_slot),
      .fwd_valid(fwd_valid_a),
      .fwd_slot(fwd_slot_a),
      .fwd_entry(fwd_entry_a),
      .fwd_ctag(fwd_ctag_a),
      .fwd_done_valid(fwd_done_valid),
      .fwd_done_slot(fwd_done_slot),
      .fwd_done_entry(fwd_done_entry)
  );

  kmc_cmdq_mutant #(
      .NUM_PORTS(NUM_PORTS),
      .ECC_PRESENT(ECC_PRESENT)
  ) mutant (
      .clk(clk),
      .ecc_on(ecc_on),
      .ecc_block(ecc_block),
      .ecc_wait(ecc_wait),
      .ecc_index(ecc_index),
      .ecc_fill_now(ecc_fill_now),
      .int_kind(int_kind),
      .int_wait(int_wait),
      .int_target(int_target),
      .rmw_done_valid(rmw_done_valid),
      .rmw_done_slot(rmw_done_slot),
      .rmw_done_poison(rmw_done_poison),
      .int_done_valid(int_done_valid),
      .int_done_slot(int_done_slot),
      .rst_n(rst_n),
      .grant_valid(grant_valid),
      .grant_port(grant_port),
      .grant_req(grant_req),
      .int_valid(int_valid),
      .int_req(int_req),
      .int_ready(int_ready_b),
      .rd_free(rd_free_b),
      .wr_free(wr_free_b),
      .rd_age_cap(rd_age_cap),
      .wr_age_cap(wr_age_cap),
      .wdone_valid(wdone_valid_b),
      .wdone_port(wdone_port_b),
      .wdone_tag(wdone_tag_b),
      .wdone_resp(wdone_resp_b),
      .rdq_valid(rdq_valid_b),
      .rdq_ready(rdq_ready_b),
      .rdq_rank(rdq_rank_b),
      .rdq_bank(rdq_bank_b),
      .rdq_row(rdq_row_b),
      .rdq_lcol(rdq_lcol_b),
      .rdq_hit(rdq_hit_b),
      .rdq_urgent(rdq_urgent_b),
      .rdq_capped(rdq_capped_b),
      .rdq_ctag(rdq_ctag_b),
      .rdq_older(rdq_older_b),
      .wrq_valid(wrq_valid_b),
      .wrq_ready(wrq_ready_b),
      .wrq_rank(wrq_rank_b),
      .wrq_bank(wrq_bank_b),
      .wrq_row(wrq_row_b),
      .wrq_lcol(wrq_lcol_b),
      .wrq_hit(wrq_hit_b),
      .wrq_urgent(wrq_urgent_b),
      .wrq_capped(wrq_capped_b),
      .wrq_older(wrq_older_b),
      .rdq_count(rdq_count_b),
      .wrq_count(wrq_count_b),
      .rd_wait_wr(rd_wait_wr_b),
      .wr_wait_rd(wr_wait_rd_b),
      .bank_busy(bank_busy_b),
      .col_pick_valid(col_pick_valid),
      .col_pick_write(col_pick_write),
      .col_pick_index(col_pick_index),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type(row_cmd_type),
      .row_cmd_rank(row_cmd_rank),
      .row_cmd_bank(row_cmd_bank),
      .row_cmd_row(row_cmd_row),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .wbuf_valid(wbuf_valid_b),
      .wbuf_slot(wbuf_slot_b),
      .wbuf_merge(wbuf_merge_b),
      .merge_done_valid(merge_done_valid),
      .merge_done_slot(merge_done_slot),
      .wr_done_valid(wr_done_valid),
      .wr_done_slot(wr_done_slot),
      .fwd_valid(fwd_valid_b),
      .fwd_slot(fwd_slot_b),
      .fwd_entry(fwd_entry_b),
      .fwd_ctag(fwd_ctag_b),
      .fwd_done_valid(fwd_done_valid),
      .fwd_done_slot(fwd_done_slot),
      .fwd_done_entry(fwd_done_entry)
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

  // REDUCED QUEUES
  // The proof runs with 32 read and 16 write entries, four of each still
  // reserved. At 64 and 32 the induction step did not finish in 15 minutes.
  // size: KMC_RDQ_DEPTH 32
  // size: KMC_RDQ_IDX_W 5
  // size: KMC_WRQ_DEPTH 16
  // size: KMC_WRQ_IDX_W 4

  // STATE
  // own check: fwd_entry_reg
  // The reserved read index only reaches the forwarding entry register
  // when no read is inserted, and then no forward is sent.
  always @(*) begin
    if (original.fwd_valid_reg) assert (original.fwd_entry_reg == mutant.fwd_entry_reg);
  end
  always @(*) begin
`include "same_state.svh"
  end

  // OUTPUTS
  // fwd_entry names the read of a forward being sent and is compared only
  // with fwd_valid (Kamancheh-DMC units, Command queue).
  always @(*) begin
    if (fwd_valid_a) assert (fwd_entry_a == fwd_entry_b);
  end
  always @(*) begin
    assert (int_ready_a == int_ready_b);
    assert (rd_free_a == rd_free_b);
    assert (wr_free_a == wr_free_b);
    assert (wdone_valid_a == wdone_valid_b);
    assert (wdone_port_a == wdone_port_b);
    assert (wdone_tag_a == wdone_tag_b);
    assert (wdone_resp_a == wdone_resp_b);
    assert (rdq_valid_a == rdq_valid_b);
    assert (rdq_ready_a == rdq_ready_b);
    assert (rdq_rank_a == rdq_rank_b);
    assert (rdq_bank_a == rdq_bank_b);
    assert (rdq_row_a == rdq_row_b);
    assert (rdq_lcol_a == rdq_lcol_b);
    assert (rdq_hit_a == rdq_hit_b);
    assert (rdq_urgent_a == rdq_urgent_b);
    assert (rdq_capped_a == rdq_capped_b);
    assert (rdq_ctag_a == rdq_ctag_b);
    assert (rdq_older_a == rdq_older_b);
    assert (wrq_valid_a == wrq_valid_b);
    assert (wrq_ready_a == wrq_ready_b);
    assert (wrq_rank_a == wrq_rank_b);
    assert (wrq_bank_a == wrq_bank_b);
    assert (wrq_row_a == wrq_row_b);
    assert (wrq_lcol_a == wrq_lcol_b);
    assert (wrq_hit_a == wrq_hit_b);
    assert (wrq_urgent_a == wrq_urgent_b);
    assert (wrq_capped_a == wrq_capped_b);
    assert (wrq_older_a == wrq_older_b);
    assert (rdq_count_a == rdq_count_b);
    assert (wrq_count_a == wrq_count_b);
    assert (rd_wait_wr_a == rd_wait_wr_b);
    assert (wr_wait_rd_a == wr_wait_rd_b);
    assert (bank_busy_a == bank_busy_b);
    assert (wbuf_valid_a == wbuf_valid_b);
    assert (wbuf_slot_a == wbuf_slot_b);
    assert (wbuf_merge_a == wbuf_merge_b);
    assert (fwd_valid_a == fwd_valid_b);
    assert (fwd_slot_a == fwd_slot_b);
    assert (fwd_ctag_a == fwd_ctag_b);
  end

endmodule
