// Line hazards of one insert against the write CAM, with the merge and forward checks of G + 1.
`include "kmc_defs.vh"

module kmc_cmdq_hazard #(
    parameter CIDX_W = 5
) (
    input wire clk,
    input wire rst_n,

    // INSERT
    input wire                        ins_read,
    input wire                        ins_write,
    input wire                        ins_internal,
    input wire                        ins_port_write,
    input wire                        ins_rmw,
    input wire                        ins_is_rmw,
    input wire [     `KMC_RANK_W-1:0] ins_rank,
    input wire [     `KMC_BANK_W-1:0] ins_bank,
    input wire [      `KMC_ROW_W-1:0] ins_row,
    input wire [     `KMC_LCOL_W-1:0] ins_lcol,
    input wire [`KMC_LINE_MASK_W-1:0] ins_mask,
    input wire                        ins_urgent,
    input wire                        ins_bank_hit,
    input wire [     `KMC_CTAG_W-1:0] ins_ctag,
    input wire                        ecc_on,
    input wire [          CIDX_W-1:0] ecc_index,
    input wire [  `KMC_WRQ_IDX_W-1:0] wr_open_index,
    input wire [  `KMC_RDQ_IDX_W-1:0] rd_alloc_index,

    // ENTRY STATE
    input wire [`KMC_WRQ_DEPTH-1:0] wr_valid_reg,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_issued_reg,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_superseded_reg,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_internal_reg,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_full_reg,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_rmw_reg,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_match,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_match_fill,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_held,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_merging,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_merge_full,
    input wire [`KMC_RDQ_DEPTH-1:0] rd_valid_reg,
    input wire [`KMC_RDQ_DEPTH-1:0] rd_match,
    input wire [`KMC_RDQ_DEPTH-1:0] rd_fwd_live,
    input wire                      rmw_waw_reg,
    input wire [`KMC_WRQ_IDX_W-1:0] rmw_waw_slot,

    // PICKS, ROW COMMAND AND RETIRE
    input wire [`KMC_RDQ_DEPTH-1:0] rd_picked,
    input wire                      col_pick_valid,
    input wire                      col_pick_write,
    input wire [`KMC_RDQ_IDX_W-1:0] col_pick_index,
    input wire                      row_cmd_valid,
    input wire [    `KMC_CMD_W-1:0] row_cmd_type,
    input wire [   `KMC_RANK_W-1:0] row_cmd_rank,
    input wire [   `KMC_BANK_W-1:0] row_cmd_bank,
    input wire [    `KMC_ROW_W-1:0] row_cmd_row,
    input wire [`KMC_WRQ_DEPTH-1:0] wr_retire,
    input wire                      retire_now,
    input wire [`KMC_WRQ_IDX_W-1:0] retire_slot,

    // DECISIONS
    output wire                      ins_hit,
    output wire                      pm_hit_now,
    output wire [`KMC_WRQ_DEPTH-1:0] wr_cand,
    output reg  [`KMC_WRQ_IDX_W-1:0] cand_slot,
    output wire                      rd_do_fwd,
    output wire                      rd_wait_all,
    output wire [`KMC_WRQ_IDX_W-1:0] rd_wait_slot_all,
    output wire                      wr_do_merge,
    output wire                      wr_do_waw,
    output wire [`KMC_WRQ_DEPTH-1:0] wr_hold_add,
    output wire [`KMC_WRQ_DEPTH-1:0] wr_merge_add,
    output wire [`KMC_RDQ_DEPTH-1:0] war_new,
    output wire [`KMC_WRQ_DEPTH-1:0] fill_cand,
    output reg  [`KMC_WRQ_IDX_W-1:0] fill_cand_slot,

    // MERGE CHECK
    output reg                         pm_valid_reg,
    output reg  [  `KMC_WRQ_IDX_W-1:0] pm_target_reg,
    output reg  [  `KMC_WRQ_IDX_W-1:0] pm_new_reg,
    output reg  [     `KMC_RANK_W-1:0] pm_rank_reg,
    output reg  [     `KMC_BANK_W-1:0] pm_bank_reg,
    output reg  [      `KMC_ROW_W-1:0] pm_row_reg,
    output reg  [     `KMC_LCOL_W-1:0] pm_lcol_reg,
    output reg  [`KMC_LINE_MASK_W-1:0] pm_mask_reg,
    output reg                         pm_urgent_reg,
    output reg  [  `KMC_RDQ_DEPTH-1:0] pm_war_reg,
    output reg  [          CIDX_W-1:0] pm_cidx_reg,
    output wire                        race_lost,
    output wire                        pm_commit,

    // FORWARD CHECK
    output wire [`KMC_RDQ_DEPTH-1:0] rd_fwd_cancel,
    output wire [`KMC_WRQ_DEPTH-1:0] wr_hold_cancel,

    // BEATS AND FORWARDS TO KMC_DP
    output wire                      wbuf_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] wbuf_slot,
    output wire                      wbuf_merge,
    output wire                      wbuf_lost,
    output wire                      fwd_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] fwd_slot,
    output wire [`KMC_RDQ_IDX_W-1:0] fwd_entry,
    output wire [   `KMC_CTAG_W-1:0] fwd_ctag
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam RI = `KMC_RDQ_IDX_W;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam PAIR_W = BANK_W - 1;

  reg wb_first_reg;
  reg wbuf_valid_reg;
  reg [WI-1:0] wbuf_slot_reg;
  reg wbuf_merge_reg;
  reg wbuf_lost_reg;
  reg pm_hit_reg;
  reg fwd_pend_valid_reg;  // forward decided in G, checked in G + 1
  reg [WI-1:0] fwd_pend_slot_reg;
  reg [WRQ-1:0] fwd_pend_source_reg;  // the same source, one-hot
  reg [RI-1:0] fwd_pend_entry_reg;
  reg [CTAG_W-1:0] fwd_pend_ctag_reg;
  reg fwd_valid_reg;
  reg [WI-1:0] fwd_slot_reg;
  reg [RI-1:0] fwd_entry_reg;
  reg [CTAG_W-1:0] fwd_ctag_reg;

  integer j;

  // COLUMN PICK
  // The pick register of kmc_sched is decoded here rather than in kmc_cmdq,
  // because the merge and forward checks of G + 1 start from it.
  wire pick_write = col_pick_valid & col_pick_write;
  wire wr_pick_valid = pick_write & (col_pick_index[RI-1:WI] == {(RI - WI) {1'b0}});
  wire [WI-1:0] wr_pick_slot = col_pick_index[WI-1:0];
  wire [WRQ-1:0] wr_pick_select = {{(WRQ - 1) {1'b0}}, 1'b1} << wr_pick_slot;
  wire [WRQ-1:0] wr_picked = wr_pick_select & {WRQ{pick_write}};

  // ROW HIT OF THE INSERT AND OF THE PENDING MERGE
  // The row command placed now is overlaid on the bank state that the
  // insert saw, as kmc_cmdq_hit does for the entries. It is done here and
  // not by an instance of kmc_cmdq_hit, which then sees only the entry
  // registers at its inputs.
  wire is_act = row_cmd_valid && row_cmd_type == `KMC_CMD_ACT;
  wire close_bank = row_cmd_valid && (row_cmd_type == `KMC_CMD_PRE || row_cmd_type == `KMC_CMD_REFPB);
  wire close_pair = row_cmd_valid && row_cmd_type == `KMC_CMD_REFP2B;
  wire close_rank = row_cmd_valid && (row_cmd_type == `KMC_CMD_PREA || row_cmd_type == `KMC_CMD_REFAB ||
      row_cmd_type == `KMC_CMD_SRE);

  function hit_after;
    input hit;
    input [RANK_W-1:0] rank;
    input [BANK_W-1:0] bank;
    input [ROW_W-1:0] row;
    reg same_rank;
    reg same_bank;
    reg same_pair;
    begin
      same_rank = rank == row_cmd_rank;
      same_bank = same_rank && bank == row_cmd_bank;
      same_pair = same_rank && bank[PAIR_W-1:0] == row_cmd_bank[PAIR_W-1:0];
      hit_after = (is_act && same_bank) ? row == row_cmd_row :
          ((close_bank && same_bank) || (close_pair && same_pair) || (close_rank && same_rank)) ? 1'b0 : hit;
    end
  endfunction

  assign ins_hit = hit_after(ins_bank_hit, ins_rank, ins_bank, ins_row);
  assign pm_hit_now = hit_after(pm_hit_reg, pm_rank_reg, pm_bank_reg, pm_row_reg);

  // HAZARD COMPARE
  // At most one unissued write per line is not superseded. An entry whose
  // pick is in the pick register now counts as issued. Because there is at
  // most one candidate, what it allows is found per entry from registers
  // before the line compare, and the compare result only passes through one
  // OR across the CAM.
  wire [WRQ-1:0] wr_open_line = wr_valid_reg & ~wr_issued_reg & ~wr_superseded_reg;
  wire [WRQ-1:0] wr_fwd_source = wr_full_reg & ~wr_merging;
  wire [WRQ-1:0] wr_merge_target = ~wr_held & ~wr_internal_reg & ~wr_merge_full & ~({WRQ{ecc_on}} & wr_rmw_reg);
  assign wr_cand = wr_open_line & wr_match & ~wr_picked & ~wr_retire;
  wire cand_any = |wr_cand;
  wire cand_fwd = |(wr_cand & wr_fwd_source);
  wire cand_merge = |(wr_cand & wr_merge_target);
  // Kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire cand_full = |(wr_cand & wr_full_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    cand_slot = {WI{1'b0}};
    for (j = 0; j < WRQ; j = j + 1) begin
      if (wr_cand[j]) cand_slot = cand_slot | j[WI-1:0];
    end
  end

  // MERGE RESOLUTION
  // A merge decided in G is checked against the pick register in G + 1.
  // If the target was picked in G it has issued with its old bytes, so the
  // new write takes the entry set aside in G instead.
  assign race_lost = pm_valid_reg & wr_pick_valid & (wr_pick_slot == pm_target_reg);
  assign pm_commit = pm_valid_reg & ~race_lost;
  wire [WI-1:0] pm_slot = race_lost ? pm_new_reg : pm_target_reg;
  wire pm_line_match = pm_valid_reg && (pm_rank_reg == ins_rank) && (pm_bank_reg == ins_bank) &&
        (pm_row_reg == ins_row) && (pm_lcol_reg == ins_lcol);

  // FORWARD RESOLUTION
  // A forward decided in G is checked against the pick register in G + 1 in
  // the same way. A source picked in G reaches DRAM ahead of the read, so the
  // read is kept as a plain DRAM read, the hold is dropped and no fwd_valid
  // is sent. The survivor goes out in G + 2 from a register.
  wire fwd_cancel = fwd_pend_valid_reg & wr_pick_valid & (wr_pick_slot == fwd_pend_slot_reg);
  assign rd_fwd_cancel = fwd_cancel ? ({{(RDQ - 1) {1'b0}}, 1'b1} << fwd_pend_entry_reg) : {RDQ{1'b0}};
  assign wr_hold_cancel = fwd_pend_source_reg & wr_pick_select & {WRQ{wr_pick_valid}};

  // READ DECISION
  // A merge-pending source is not forwarded because its merged bytes may
  // not be in the buffer yet. The read waits for the pick instead.
  assign rd_do_fwd = ~pm_line_match & cand_fwd & ~(ins_internal & ecc_on);
  wire rd_do_wait = pm_line_match | (cand_any & ~rd_do_fwd);
  wire [WI-1:0] rd_wait_slot_new = pm_line_match ? pm_slot : cand_slot;

  // A read-modify-write read waits only for the older write its own entry
  // is ordered behind
  wire rmw_waw = rmw_waw_reg & ~(wr_pick_valid & (wr_pick_slot == rmw_waw_slot)) &
        ~(retire_now & (retire_slot == rmw_waw_slot));
  assign rd_wait_all = ins_is_rmw ? rmw_waw : rd_do_wait;
  assign rd_wait_slot_all = ins_is_rmw ? rmw_waw_slot : rd_wait_slot_new;

  // WRITE DECISION
  // Each entry finds its own hold or merge from its own flags, because at
  // most one entry is a candidate. This keeps the OR across the CAM out of
  // the ready bits.
  assign wr_do_merge = ~ins_internal & ~ins_rmw & cand_merge;
  assign wr_do_waw = cand_any & ~wr_do_merge;
  assign wr_hold_add = wr_cand & wr_fwd_source & {WRQ{ins_read & ~pm_line_match & ~(ins_internal & ecc_on)}};
  assign wr_merge_add = wr_cand & wr_merge_target & {WRQ{ins_write & ~ins_internal & ~ins_rmw}};
  assign war_new = rd_valid_reg & rd_match & ~rd_fwd_live & ~rd_picked;

  // CHECK-BYTE LINE OF A FILL
  // The fill beside a read still waits for an unissued write-back of its
  // check-byte line
  assign fill_cand = wr_valid_reg & wr_match_fill & ~wr_issued_reg & ~wr_picked & ~wr_superseded_reg & ~wr_retire;

  always @(*) begin
    fill_cand_slot = {WI{1'b0}};
    for (j = 0; j < WRQ; j = j + 1) begin
      if (fill_cand[j]) fill_cand_slot = fill_cand_slot | j[WI-1:0];
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      pm_valid_reg        <= 1'b0;
      wb_first_reg        <= 1'b0;
      wbuf_valid_reg      <= 1'b0;
      wbuf_lost_reg       <= 1'b0;
      fwd_pend_valid_reg  <= 1'b0;
      fwd_pend_source_reg <= {WRQ{1'b0}};
      fwd_valid_reg       <= 1'b0;
    end else begin
      pm_valid_reg <= ins_write & wr_do_merge;
      wb_first_reg <= ins_port_write;
      wbuf_valid_reg <= ins_port_write | wb_first_reg;
      wbuf_lost_reg <= race_lost;
      fwd_pend_valid_reg <= ins_read & rd_do_fwd;
      fwd_pend_source_reg <= ({{(WRQ - 1) {1'b0}}, 1'b1} << cand_slot) & {WRQ{ins_read & rd_do_fwd}};
      fwd_valid_reg <= fwd_pend_valid_reg & ~fwd_cancel;
    end
    pm_target_reg <= cand_slot;
    pm_new_reg <= wr_open_index;
    pm_rank_reg <= ins_rank;
    pm_bank_reg <= ins_bank;
    pm_row_reg <= ins_row;
    pm_lcol_reg <= ins_lcol;
    pm_mask_reg <= ins_mask;
    pm_urgent_reg <= ins_urgent;
    pm_hit_reg <= ins_hit;
    pm_war_reg <= war_new;
    pm_cidx_reg <= ecc_index;
    wbuf_slot_reg      <= ins_port_write ? (wr_do_merge ? cand_slot : wr_open_index) :
        race_lost ? pm_new_reg : wbuf_slot_reg;
    wbuf_merge_reg <= ins_port_write ? wr_do_merge : wbuf_merge_reg & ~race_lost;
    fwd_pend_slot_reg <= cand_slot;
    fwd_pend_entry_reg <= rd_alloc_index;
    fwd_pend_ctag_reg <= ins_ctag;
    fwd_slot_reg <= fwd_pend_slot_reg;
    fwd_entry_reg <= fwd_pend_entry_reg;
    fwd_ctag_reg <= fwd_pend_ctag_reg;
  end

  // OUTPUTS
  // The first beat goes out with the merge decided in G. When the pick
  // register of G + 1 takes the target, wbuf_lost in G + 2 moves that beat
  // to the slot of the second beat, unmerged.
  assign wbuf_valid = wbuf_valid_reg;
  assign wbuf_slot  = wbuf_slot_reg;
  assign wbuf_merge = wbuf_merge_reg;
  assign wbuf_lost  = wbuf_lost_reg;
  assign fwd_valid  = fwd_valid_reg;
  assign fwd_slot   = fwd_slot_reg;
  assign fwd_entry  = fwd_entry_reg;
  assign fwd_ctag   = fwd_ctag_reg;

endmodule
