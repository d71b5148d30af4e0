`include "kmc_defs.vh"

module kmc_cmdq_chk #(
    parameter ECC_PRESENT = 1
) (
    input logic clk,
    input logic rst_n,
    input logic grant_valid,
    input logic [`KMC_REQ_W-1:0] grant_req,
    input logic int_valid,
    input logic int_ready,
    input logic col_pick_valid,
    input logic col_pick_write,
    input logic [`KMC_RDQ_IDX_W-1:0] col_pick_index,
    input logic merge_done_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] merge_done_slot,
    input logic wr_done_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    input logic fwd_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] fwd_slot,
    input logic fwd_done_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    input logic [`KMC_RDQ_IDX_W-1:0] fwd_done_entry,
    input logic [`KMC_RDQ_DEPTH-1:0] rd_valid_reg,
    input logic [`KMC_RDQ_DEPTH-1:0] rd_ready_reg,
    input logic [`KMC_RDQ_DEPTH-1:0] rd_fwd_reg,
    input logic [`KMC_RDQ_DEPTH-1:0] rd_wait_reg,
    input logic [`KMC_RDQ_DEPTH*`KMC_WRQ_IDX_W-1:0] rd_wait_slot_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_valid_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_ready_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_issued_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_written_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_superseded_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_waw_reg,
    input logic [`KMC_WRQ_DEPTH*`KMC_WRQ_IDX_W-1:0] wr_waw_slot_reg,
    input logic [`KMC_WRQ_DEPTH*2-1:0] wr_merges_reg,
    input logic [`KMC_WRQ_DEPTH*(`KMC_RDQ_IDX_W+1)-1:0] wr_holds_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_full_reg,
    input logic [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wr_rank_reg,
    input logic [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wr_bank_reg,
    input logic [`KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wr_row_reg,
    input logic [`KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wr_lcol_reg,
    input logic pm_valid_reg,
    input logic [`KMC_WRQ_IDX_W-1:0] pm_target_reg,
    input logic pm_commit,
    input logic race_lost,
    input logic fwd_cancel,
    input logic ins_valid,
    input logic ins_read,
    input logic ins_write,
    input logic ins_internal,
    input logic rd_do_fwd,
    input logic wr_do_merge,
    input logic cand_full,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_cand,
    input logic [`KMC_RDQ_IDX_W-1:0] rd_alloc_index,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_alloc,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_claim,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_hold_add,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_data_done,
    input logic [`KMC_WRQ_IDX_W-1:0] wr_alloc_index,
    input logic [`KMC_RDQ_IDX_W:0] rd_free_reg,
    input logic [`KMC_WRQ_IDX_W:0] wr_free_reg,
    input logic [`KMC_RDQ_IDX_W:0] rd_count_reg,
    input logic [`KMC_WRQ_IDX_W:0] wr_count_reg,
    input logic ecc_on,
    input logic fill_companion,
    input logic [`KMC_RDQ_IDX_W-1:0] rd_res_index,
    input logic [`KMC_RDQ_DEPTH*2-1:0] rd_kind_reg,
    input logic int_use_open,
    input logic retire_now,
    input logic [`KMC_WRQ_IDX_W-1:0] rmw_done_slot,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_rmw_reg,
    input logic [`KMC_WRQ_DEPTH-1:0] wr_internal_reg
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam HOLD_W = `KMC_RDQ_IDX_W + 1;
  localparam RESERVED = (ECC_PRESENT != 0) ? `KMC_ECC_RESERVED : 0;
  localparam RD_OPEN = RDQ - RESERVED;
  localparam WR_OPEN = WRQ - RESERVED;

  // HISTORY
  logic [RDQ-1:0] rd_ready_last;
  logic [WRQ-1:0] wr_ready_last;
  logic grant_write_last;
  logic pick_write_last;
  logic [`KMC_RDQ_IDX_W-1:0] pick_index_last;
  logic pick_valid_last;
  logic [WRQ-1:0] wr_claim_last;
  always_ff @(posedge clk) begin
    wr_claim_last <= rst_n ? wr_claim : '0;
    rd_ready_last <= rst_n ? rd_ready_reg : '0;
    wr_ready_last <= rst_n ? wr_ready_reg : '0;
    grant_write_last <= rst_n & grant_valid & grant_req[`KMC_REQ_WRITE];
    pick_valid_last <= rst_n & col_pick_valid;
    pick_write_last <= col_pick_write;
    pick_index_last <= col_pick_index;
  end

  localparam LINE_W = `KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + `KMC_LCOL_W;

  function automatic logic [LINE_W-1:0] wr_line(int j);
    return {
      wr_rank_reg[j*`KMC_RANK_W+:`KMC_RANK_W],
      wr_bank_reg[j*`KMC_BANK_W+:`KMC_BANK_W],
      wr_row_reg[j*`KMC_ROW_W+:`KMC_ROW_W],
      wr_lcol_reg[j*`KMC_LCOL_W+:`KMC_LCOL_W]
    };
  endfunction

  // PROPERTIES
  logic no_double_alloc;
  logic reserved_kept;
  logic counts_consistent;
  logic picked_was_ready;
  logic no_repick;
  logic no_merge_into_issued;
  logic merge_keeps_age;
  logic one_unissued_write;
  logic forward_source_full;
  logic forward_source_unissued;
  logic picked_not_held;
  logic waits_on_queued;
  logic handshakes_owed;
  logic grant_credit;
  logic writes_spaced;
  logic internal_handshake;
  logic companion_reserved;
  logic last_entry_fills;
  logic retire_unissued;
  logic claim_free;
  logic no_hold_when_written;
  logic claimed_not_ready;

  always_comb begin
    int open_rd_free;
    int open_wr_free;
    no_double_alloc = !(ins_read && rd_valid_reg[rd_alloc_index]) && !((|wr_alloc) && wr_valid_reg[wr_alloc_index]);
    reserved_kept = !(ins_read && !ins_internal && int'(rd_alloc_index) >= RD_OPEN) &&
            !((|wr_alloc) && !ins_internal && !race_lost && int'(wr_alloc_index) >= WR_OPEN) &&
            !(ins_valid && ins_internal && ((ins_read && int'(rd_alloc_index) < RD_OPEN) ||
                                             (ins_write && !int_use_open && int'(wr_alloc_index) < WR_OPEN)));
    // A fill beside its read takes a free reserved entry, and the last
    // reserved read entry only ever holds check-byte fills
    companion_reserved = !fill_companion ||
        (int'(rd_res_index) >= RD_OPEN && !rd_valid_reg[rd_res_index] && ins_read && !ins_internal);
    last_entry_fills = RESERVED == 0 || !ecc_on || !rd_valid_reg[RDQ-1] || rd_kind_reg[2*RDQ-1-:2] == 2'd2;
    open_rd_free = RD_OPEN - $countones(rd_valid_reg[RD_OPEN-1:0]);
    open_wr_free = WR_OPEN - $countones(wr_valid_reg[WR_OPEN-1:0]);
    counts_consistent = rd_count_reg == $countones(rd_valid_reg) &&
        wr_count_reg == $countones(wr_valid_reg) && int'(rd_free_reg) == open_rd_free &&
        int'(wr_free_reg) == open_wr_free - (pm_valid_reg ? 1 : 0);
    picked_was_ready = !col_pick_valid ||
            (col_pick_write ? wr_ready_last[col_pick_index[WI-1:0]] && wr_valid_reg[col_pick_index[WI-1:0]] :
                              rd_ready_last[col_pick_index] && rd_valid_reg[col_pick_index]);
    no_repick = !(col_pick_valid && pick_valid_last && col_pick_write == pick_write_last &&
                      col_pick_index == pick_index_last);
    no_merge_into_issued = !(pm_commit && wr_issued_reg[pm_target_reg]) &&
            !(ins_write && wr_do_merge && ins_internal);
    merge_keeps_age = !(pm_commit && wr_alloc[pm_target_reg]);
    one_unissued_write = 1'b1;
    for (int j = 0; j < WRQ; j++) begin
      for (int k = j + 1; k < WRQ; k++) begin
        if (wr_valid_reg[j] && wr_valid_reg[k] && !wr_issued_reg[j] && !wr_issued_reg[k] &&
                    !wr_superseded_reg[j] && !wr_superseded_reg[k] && wr_line(
                j
            ) == wr_line(
                k
            )) begin
          one_unissued_write = 1'b0;
        end
      end
    end
    forward_source_full = !(ins_read && rd_do_fwd && !cand_full) && !(fwd_valid && !wr_full_reg[fwd_slot]);
    forward_source_unissued = !(fwd_valid && (wr_issued_reg[fwd_slot] ||
        (col_pick_valid && col_pick_write && col_pick_index[WI-1:0] == fwd_slot)));
    // The hold set in G by a forward whose source was picked in G is still
    // in the register in G + 1 and is dropped by the cancel of that cycle.
    picked_not_held = !(col_pick_valid && col_pick_write &&
        wr_holds_reg[col_pick_index[WI-1:0]*HOLD_W+:HOLD_W] != HOLD_W'(fwd_cancel));
    for (int j = 0; j < WRQ; j++) begin
      if (wr_valid_reg[j] && wr_issued_reg[j] && wr_holds_reg[j*HOLD_W+:HOLD_W] != 0) begin
        picked_not_held = 1'b0;
      end
    end
    waits_on_queued = 1'b1;
    for (int i = 0; i < RDQ; i++) begin
      if (rd_valid_reg[i] && rd_wait_reg[i]) begin
        if (!wr_valid_reg[rd_wait_slot_reg[i*WI+:WI]] || wr_issued_reg[rd_wait_slot_reg[i*WI+:WI]]) begin
          waits_on_queued = 1'b0;
        end
      end
    end
    for (int j = 0; j < WRQ; j++) begin
      if (wr_valid_reg[j] && wr_waw_reg[j]) begin
        if (!wr_valid_reg[wr_waw_slot_reg[j*WI+:WI]] || wr_issued_reg[wr_waw_slot_reg[j*WI+:WI]]) begin
          waits_on_queued = 1'b0;
        end
      end
    end
    handshakes_owed = !(merge_done_valid && wr_merges_reg[merge_done_slot*2+:2] == 0) &&
            !(wr_done_valid && !(wr_valid_reg[wr_done_slot] && wr_issued_reg[wr_done_slot] &&
                                 !wr_written_reg[wr_done_slot])) &&
            !(fwd_done_valid && !(rd_valid_reg[fwd_done_entry] && rd_fwd_reg[fwd_done_entry] &&
                                  wr_holds_reg[fwd_done_slot*HOLD_W+:HOLD_W] != 0));
    grant_credit = !(grant_valid && !grant_req[`KMC_REQ_WRITE] && rd_free_reg == 0) &&
            !(grant_valid && grant_req[`KMC_REQ_WRITE] && wr_free_reg == 0);
    writes_spaced = !(grant_write_last && grant_valid && grant_req[`KMC_REQ_WRITE]) &&
            !(pm_valid_reg && ins_write);
    internal_handshake = !(int_ready && grant_valid);
    // Only an internal write still waiting for its read-modify-write data
    // can be retired, so it has never been picked
    retire_unissued = !retire_now || (wr_internal_reg[rmw_done_slot] && wr_rmw_reg[rmw_done_slot] &&
        !wr_issued_reg[rmw_done_slot] && !(col_pick_valid && col_pick_write &&
        col_pick_index[WI-1:0] == rmw_done_slot));
    // A claimed entry takes the insert fields before the merge decision, and
    // release ignores the holds added in its cycle
    claim_free = !(|(wr_claim & wr_valid_reg)) && ((wr_alloc & ~wr_claim) == '0);
    no_hold_when_written = !(|(wr_hold_add & (wr_written_reg | wr_data_done)));
    // A write entry claimed in G is not ready before G + 2
    claimed_not_ready = !(|(wr_claim_last & wr_ready_reg));
  end

  // CONCURRENT FORM
  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) no_double_alloc);
  a_reserved_kept :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_kept);
  a_counts_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) counts_consistent);
  a_picked_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n) picked_was_ready);
  a_no_repick :
  assert property (@(posedge clk) disable iff (!rst_n) no_repick);
  a_no_merge_into_issued :
  assert property (@(posedge clk) disable iff (!rst_n) no_merge_into_issued);
  a_merge_keeps_age :
  assert property (@(posedge clk) disable iff (!rst_n) merge_keeps_age);
  a_one_unissued_write :
  assert property (@(posedge clk) disable iff (!rst_n) one_unissued_write);
  a_forward_source_full :
  assert property (@(posedge clk) disable iff (!rst_n) forward_source_full);
  a_forward_source_unissued :
  assert property (@(posedge clk) disable iff (!rst_n) forward_source_unissued);
  a_picked_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) picked_not_held);
  a_waits_on_queued :
  assert property (@(posedge clk) disable iff (!rst_n) waits_on_queued);
  a_handshakes_owed :
  assert property (@(posedge clk) disable iff (!rst_n) handshakes_owed);
  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant_credit);
  a_writes_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) writes_spaced);
  a_internal_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) internal_handshake);
  a_companion_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) companion_reserved);
  a_last_entry_fills :
  assert property (@(posedge clk) disable iff (!rst_n) last_entry_fills);
  a_retire_unissued :
  assert property (@(posedge clk) disable iff (!rst_n) retire_unissued);
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_free);
  a_no_hold_when_written :
  assert property (@(posedge clk) disable iff (!rst_n) no_hold_when_written);
  a_claimed_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) claimed_not_ready);
  a_int_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !int_ready);

  // Holds and merges are found per entry, which needs a single candidate
  wire one_candidate = $onehot0(wr_cand);
  a_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) one_candidate);

  // IMMEDIATE FORM FOR SBY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_no_double_alloc : assert (no_double_alloc);
      f_reserved_kept : assert (reserved_kept);
      f_counts_consistent : assert (counts_consistent);
      f_picked_was_ready : assert (picked_was_ready);
      f_no_repick : assert (no_repick);
      f_no_merge_into_issued : assert (no_merge_into_issued);
      f_merge_keeps_age : assert (merge_keeps_age);
      f_one_unissued_write : assert (one_unissued_write);
      f_forward_source_full : assert (forward_source_full);
      f_forward_source_unissued : assert (forward_source_unissued);
      f_picked_not_held : assert (picked_not_held);
      f_waits_on_queued : assert (waits_on_queued);
      f_handshakes_owed : assert (handshakes_owed);
      f_grant_credit : assert (grant_credit);
      f_writes_spaced : assert (writes_spaced);
      f_internal_handshake : assert (internal_handshake);
      f_companion_reserved : assert (companion_reserved);
      f_last_entry_fills : assert (last_entry_fills);
      f_retire_unissued : assert (retire_unissued);
      f_claim_free : assert (claim_free);
      f_no_hold_when_written : assert (no_hold_when_written);
      f_claimed_not_ready : assert (claimed_not_ready);
      f_one_candidate : assert (one_candidate);
    end else begin
      f_int_ready_reset : assert (!int_ready);
    end
  end

endmodule

// Entry state that only the CAMs use is reached inside them
bind kmc_cmdq kmc_cmdq_chk #(
    .ECC_PRESENT(ECC_PRESENT)
) u_kmc_cmdq_chk (
    .*,
    .rd_fwd_reg      (u_rd_cam.rd_fwd_reg),
    .rd_wait_reg     (u_rd_cam.rd_wait_reg),
    .rd_wait_slot_reg(u_rd_cam.rd_wait_slot_reg),
    .rd_kind_reg     (u_rd_cam.rd_kind_reg),
    .wr_written_reg  (u_wr_cam.wr_written_reg),
    .wr_waw_reg      (u_wr_cam.wr_waw_reg),
    .wr_waw_slot_reg (u_wr_cam.wr_waw_slot_reg),
    .wr_merges_reg   (u_wr_cam.wr_merges_reg),
    .wr_holds_reg    (u_wr_cam.wr_holds_reg),
    .cand_full       (u_hazard.cand_full),
    .fwd_cancel      (u_hazard.fwd_cancel)
);
