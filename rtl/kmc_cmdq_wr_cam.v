// Entries of the write CAM of one command queue.
`include "kmc_defs.vh"

module kmc_cmdq_wr_cam #(
    parameter CIDX_W = 5
) (
    input wire clk,
    input wire rst_n,

    // INSERT
    input wire [  `KMC_WRQ_DEPTH-1:0] alloc,
    input wire [  `KMC_WRQ_DEPTH-1:0] claim,
    input wire                        race_lost,
    input wire [     `KMC_RANK_W-1:0] ins_rank,
    input wire [     `KMC_BANK_W-1:0] ins_bank,
    input wire [      `KMC_ROW_W-1:0] ins_row,
    input wire [     `KMC_LCOL_W-1:0] ins_lcol,
    input wire [     `KMC_LCOL_W-1:0] fill_lcol,
    input wire [`KMC_LINE_MASK_W-1:0] ins_mask,
    input wire                        ins_urgent,
    input wire [     `KMC_PORT_W-1:0] ins_port,
    input wire [      `KMC_TAG_W-1:0] ins_tag,
    input wire [          CIDX_W-1:0] ins_cidx,
    input wire                        ins_hit,
    input wire                        ins_internal,
    input wire                        ins_scrub_wb,
    input wire                        ins_rmw,
    input wire                        ins_alloc,
    input wire                        ins_waw,
    input wire [  `KMC_WRQ_IDX_W-1:0] ins_waw_slot,
    input wire [  `KMC_RDQ_DEPTH-1:0] ins_war,
    input wire                        ecc_on,
    input wire [     `KMC_RANK_W-1:0] pm_rank,
    input wire [     `KMC_BANK_W-1:0] pm_bank,
    input wire [      `KMC_ROW_W-1:0] pm_row,
    input wire [     `KMC_LCOL_W-1:0] pm_lcol,
    input wire [`KMC_LINE_MASK_W-1:0] pm_mask,
    input wire                        pm_urgent,
    input wire [          CIDX_W-1:0] pm_cidx,
    input wire                        pm_hit,
    input wire [  `KMC_RDQ_DEPTH-1:0] pm_war,

    // EVENTS ON EXISTING ENTRIES
    input wire [`KMC_WRQ_DEPTH-1:0] hold_add,
    input wire                      fwd_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    input wire [`KMC_WRQ_DEPTH-1:0] hold_cancel,
    input wire [`KMC_WRQ_DEPTH-1:0] merge_add,
    input wire [`KMC_WRQ_DEPTH-1:0] merge_done,
    input wire [`KMC_WRQ_DEPTH-1:0] merge_commit,
    input wire [`KMC_WRQ_DEPTH-1:0] merge_lost,
    input wire [`KMC_WRQ_DEPTH-1:0] supersede,
    input wire [`KMC_WRQ_DEPTH-1:0] picked,
    input wire [`KMC_WRQ_DEPTH-1:0] data_done,
    input wire [`KMC_WRQ_DEPTH-1:0] int_done,
    input wire [`KMC_WRQ_DEPTH-1:0] rmw_done,
    input wire                      rmw_done_poison,
    input wire [`KMC_WRQ_DEPTH-1:0] retire,
    input wire                      bsend_fire,
    input wire [`KMC_RDQ_DEPTH-1:0] rd_picked,
    input wire                      wr_pick_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_pick_slot,
    input wire                      retire_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] retire_slot,

    // ROW COMMAND
    input wire                   row_cmd_valid,
    input wire [ `KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [ `KMC_ROW_W-1:0] row_cmd_row,

    // ENTRY STATE
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_valid_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_ready_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_issued_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_superseded_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_internal_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_full_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_hit_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_urgent_reg,
    output reg  [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wr_rank_reg,
    output reg  [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wr_bank_reg,
    output reg  [ `KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wr_row_reg,
    output reg  [`KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wr_lcol_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_rmw_reg,
    output reg  [            `KMC_WRQ_DEPTH-1:0] wr_bsend_reg,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_match,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_match_fill,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_held,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_merging,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_merge_full,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_release,
    output wire [            `KMC_WRQ_DEPTH-1:0] wr_valid_kept,
    output reg                                   wr_wait_rd_reg,

    // SELECTED ENTRIES
    input  wire [`KMC_WRQ_DEPTH-1:0] pick_select,
    output wire                      pick_ecc,
    output wire [        CIDX_W-1:0] pick_cidx,
    output wire [               2:0] pick_sub,
    output wire [   `KMC_PORT_W-1:0] bsend_port,
    output wire [    `KMC_TAG_W-1:0] bsend_tag,
    output wire                      bsend_poison,
    input  wire [`KMC_WRQ_IDX_W-1:0] target_slot,
    output wire                      target_waw,
    output wire [`KMC_WRQ_IDX_W-1:0] target_waw_slot
);

  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam MASK_W = `KMC_LINE_MASK_W;
  localparam PORT_W = `KMC_PORT_W;
  localparam TAG_W = `KMC_TAG_W;
  localparam RB_W = RANK_W + BANK_W;
  localparam HOLD_W = `KMC_RDQ_IDX_W + 1;  // one hold per read entry at most
  localparam MERGE_W = 2;
  localparam SELECT_W = 1 + CIDX_W + 3 + PORT_W + TAG_W + 1 + 1 + WI;

  reg [`KMC_WRQ_DEPTH*(`KMC_RDQ_IDX_W+1)-1:0] wr_holds_reg;
  reg [`KMC_WRQ_DEPTH*2-1:0] wr_merges_reg;
  reg [`KMC_WRQ_DEPTH*`KMC_WRQ_IDX_W-1:0] wr_waw_slot_reg;
  reg [`KMC_WRQ_DEPTH-1:0] wr_waw_reg;
  reg [`KMC_WRQ_DEPTH-1:0] wr_written_reg;
  reg [WRQ*RDQ-1:0] wr_war_reg;  // older reads of the line still queued
  reg [WRQ*MASK_W-1:0] wr_mask_reg;
  reg [WRQ-1:0] wr_ecc_reg;  // new check bytes go to the cache at issue
  reg [WRQ-1:0] wr_nodata_reg;  // internal write data not yet in its slot
  reg [WRQ*CIDX_W-1:0] wr_cidx_reg;
  reg [WRQ-1:0] wr_bpoison_reg;
  reg [WRQ*PORT_W-1:0] wr_port_reg;
  reg [WRQ*TAG_W-1:0] wr_tag_reg;

  // Insert strobes, one source per entry and cycle. A free entry named by
  // the insert select is claimed before the merge decision is known and
  // takes the fields and control state of the insert either way. Only its
  // valid bit waits for alloc, because the merge decision comes late from
  // the line compare and the claimed entry is free.
  wire [WRQ-1:0] take_pm = claim & {WRQ{race_lost}};
  wire [WRQ-1:0] take_ins = claim & {WRQ{~race_lost}};
  wire [WRQ-1:0] rmw_internal = ~claim & rmw_done & wr_internal_reg;
  wire [WRQ-1:0] rmw_port = ~claim & rmw_done & ~wr_internal_reg;
  wire [WRQ-1:0] merge_in = ~claim & ~rmw_done & merge_commit;

  wire [WRQ-1:0] hold_drop = (fwd_done_valid ? ({{(WRQ - 1) {1'b0}}, 1'b1} << fwd_done_slot) : {WRQ{1'b0}}) |
      hold_cancel;
  wire [WRQ-1:0] bsend_take;
  wire [WRQ-1:0] hit_kept;
  wire [WRQ-1:0] holds_clear;
  wire [WRQ-1:0] ready_next;
  wire [WRQ-1:0] war_kept;
  wire [WRQ-1:0] war_left_any;
  wire [WRQ-1:0] written_next = wr_written_reg | data_done;
  wire [WRQ-1:0] issued_next = ~claim & (wr_issued_reg | picked);
  wire [        WRQ-1:0] nodata_next = (take_ins & {WRQ{ins_internal & ecc_on & ~ins_scrub_wb}}) |
      (~claim & wr_nodata_reg & ~int_done);
  wire [WRQ-1:0] rmw_next = (take_ins & {WRQ{ins_rmw | ins_scrub_wb}}) | (~claim & wr_rmw_reg & ~rmw_done);
  wire [WRQ-1:0] bsend_next = ~claim & ((wr_bsend_reg & ~bsend_take) | (rmw_done & ~wr_internal_reg));
  reg [WRQ*HOLD_W-1:0] wr_holds_next;
  reg [WRQ*MERGE_W-1:0] merges_next;
  reg [WRQ*RDQ-1:0] war_next;
  reg [WRQ-1:0] waw_next;

  // ROW HITS
  kmc_cmdq_hit #(
      .DEPTH(WRQ)
  ) u_hit (
      .hit      (wr_hit_reg),
      .rank     (wr_rank_reg),
      .bank     (wr_bank_reg),
      .row      (wr_row_reg),
      .cmd_valid(row_cmd_valid),
      .cmd_type (row_cmd_type),
      .cmd_rank (row_cmd_rank),
      .cmd_bank (row_cmd_bank),
      .cmd_row  (row_cmd_row),
      .hit_next (hit_kept)
  );

  // COUNTERS AND WAITS
  // The hold and merge added by an insert come late from its line compare,
  // so each count is formed without them first and the add only selects
  // the incremented copy. An entry takes a hold only while unissued, which
  // lets release look at the holds after the drops alone.
  reg [WRQ*HOLD_W-1:0] holds_kept;
  reg [WRQ*MERGE_W-1:0] merges_kept;
  reg [HOLD_W-1:0] holds_left;
  reg [MERGE_W-1:0] merges_left;
  integer j;
  always @(*) begin
    for (j = 0; j < WRQ; j = j + 1) begin
      holds_kept[j*HOLD_W+:HOLD_W] = wr_holds_reg[j*HOLD_W+:HOLD_W] - {{(HOLD_W - 1) {1'b0}}, hold_drop[j]};
      merges_kept[j*MERGE_W+:MERGE_W] = wr_merges_reg[j*MERGE_W+:MERGE_W] -
          {{(MERGE_W - 1) {1'b0}}, merge_done[j]} - {{(MERGE_W - 1) {1'b0}}, merge_lost[j]};
      holds_left = holds_kept[j*HOLD_W+:HOLD_W] + {{(HOLD_W - 1) {1'b0}}, 1'b1};
      merges_left = merges_kept[j*MERGE_W+:MERGE_W] + {{(MERGE_W - 1) {1'b0}}, 1'b1};
      if (claim[j]) begin
        wr_holds_next[j*HOLD_W+:HOLD_W] = {HOLD_W{1'b0}};
        merges_next[j*MERGE_W+:MERGE_W] = {MERGE_W{1'b0}};
        waw_next[j] = ~race_lost & ins_waw;
        war_next[j*RDQ+:RDQ] = race_lost ? (pm_war & ~rd_picked) : ins_war;
      end else begin
        wr_holds_next[j*HOLD_W+:HOLD_W] = hold_add[j] ? holds_left : holds_kept[j*HOLD_W+:HOLD_W];
        merges_next[j*MERGE_W+:MERGE_W] = merge_add[j] ? merges_left : merges_kept[j*MERGE_W+:MERGE_W];
        waw_next[j] = wr_waw_reg[j] &
            ~(wr_pick_valid & (wr_pick_slot == wr_waw_slot_reg[j*WI+:WI])) &
            ~(retire_valid & (retire_slot == wr_waw_slot_reg[j*WI+:WI]));
        war_next[j*RDQ+:RDQ] = wr_war_reg[j*RDQ+:RDQ] & ~rd_picked;
      end
    end
  end

  // PER ENTRY
  genvar i;
  genvar w;
  generate
    for (i = 0; i < WRQ; i = i + 1) begin : g_entry
      wire [RB_W-1:0] entry_rb = {wr_rank_reg[i*RANK_W+:RANK_W], wr_bank_reg[i*BANK_W+:BANK_W]};
      wire [RB_W+ROW_W-1:0] entry_row = {entry_rb, wr_row_reg[i*ROW_W+:ROW_W]};
      wire [LCOL_W-1:0] entry_lcol = wr_lcol_reg[i*LCOL_W+:LCOL_W];

      assign wr_match[i] = entry_row == {ins_rank, ins_bank, ins_row} && entry_lcol == ins_lcol;
      assign wr_match_fill[i] = entry_row == {ins_rank, ins_bank, ins_row} && entry_lcol == fill_lcol;
      assign wr_held[i] = |wr_holds_reg[i*HOLD_W+:HOLD_W];
      assign wr_merging[i] = |wr_merges_reg[i*MERGE_W+:MERGE_W];
      assign wr_merge_full[i] = &wr_merges_reg[i*MERGE_W+:MERGE_W];
      // The zero test of the kept holds is formed from the register before
      // the drop arrives, because release and ready wait on it.
      wire [HOLD_W-1:0] holds = wr_holds_reg[i*HOLD_W+:HOLD_W];
      assign holds_clear[i] = ((holds == {HOLD_W{1'b0}}) & ~hold_drop[i]) |
          ((holds == {{(HOLD_W - 1) {1'b0}}, 1'b1}) & hold_drop[i]);
      assign wr_release[i] = wr_valid_reg[i] & ((written_next[i] & holds_clear[i] & ~wr_bsend_reg[i]) | retire[i]);
      assign war_left_any[i] = |(wr_war_reg[i*RDQ+:RDQ] & ~rd_picked);
      assign war_kept[i] = wr_valid_reg[i] & ~wr_release[i] & ~issued_next[i] & war_left_any[i];

      // Ready is formed from the one-bit summary of each wait. A count never
      // wraps, so a hold or merge added in this cycle is enough to keep the
      // entry waiting. A claimed entry is first ready in G + 2, from its own
      // registers, because the line compare and the merge decision are too
      // late in G to reach its ready bit.
      wire ready_kept = wr_valid_reg[i] & ~wr_release[i] & ~issued_next[i] & ~waw_next[i] & ~war_left_any[i] &
          ~|merges_kept[i*MERGE_W+:MERGE_W] & holds_clear[i] & ~nodata_next[i] & ~rmw_next[i];
      assign ready_next[i] = ~claim[i] & ready_kept & ~merge_add[i] & ~hold_add[i];
    end
  endgenerate

  // Entries kept past this cycle, without the insert. The age unit reads
  // them only for entries it does not insert, so the late allocation is
  // left out of its cap path.
  assign wr_valid_kept = wr_valid_reg & ~wr_release;
  wire [WRQ-1:0] wr_valid_next = alloc | wr_valid_kept;

  // WAIT ON OLDER READS
  // The flag is registered here rather than in kmc_cmdq, because the
  // release of a write entry settles too late to leave the CAM in the same
  // cycle.
  wire wr_wait_rd_next = |war_kept | (ins_alloc & |ins_war) | (race_lost & |(pm_war & ~rd_picked));

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_wait_rd_reg <= 1'b0;
    end else begin
      wr_wait_rd_reg <= wr_wait_rd_next;
    end
  end

  // CONTROL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg      <= {WRQ{1'b0}};
      wr_ready_reg      <= {WRQ{1'b0}};
      wr_issued_reg     <= {WRQ{1'b0}};
      wr_written_reg    <= {WRQ{1'b0}};
      wr_superseded_reg <= {WRQ{1'b0}};
      wr_internal_reg   <= {WRQ{1'b0}};
      wr_waw_reg        <= {WRQ{1'b0}};
      wr_merges_reg     <= {(WRQ * MERGE_W) {1'b0}};
      wr_holds_reg      <= {(WRQ * HOLD_W) {1'b0}};
      wr_war_reg        <= {(WRQ * RDQ) {1'b0}};
      wr_nodata_reg     <= {WRQ{1'b0}};
      wr_rmw_reg        <= {WRQ{1'b0}};
      wr_bsend_reg      <= {WRQ{1'b0}};
    end else begin
      wr_valid_reg      <= wr_valid_next;
      wr_ready_reg      <= ready_next;
      wr_issued_reg     <= issued_next;
      wr_written_reg    <= ~claim & written_next;
      wr_superseded_reg <= ~claim & (wr_superseded_reg | supersede);
      wr_internal_reg   <= (take_ins & {WRQ{ins_internal}}) | (~claim & wr_internal_reg);
      wr_waw_reg        <= waw_next;
      wr_merges_reg     <= merges_next;
      wr_holds_reg      <= wr_holds_next;
      wr_war_reg        <= war_next;
      wr_nodata_reg     <= nodata_next;
      wr_rmw_reg        <= rmw_next;
      wr_bsend_reg      <= bsend_next;
    end
    wr_hit_reg <= (claim & {WRQ{race_lost ? pm_hit : ins_hit}}) | (~claim & hit_kept);
  end

  // ENTRY FIELDS
  // A read-modify-write completes the words the write touched, and words it
  // never wrote stay unwritten. Poison drops an internal write.
  generate
    for (i = 0; i < WRQ; i = i + 1) begin : g_fields
      wire [MASK_W-1:0] mask = wr_mask_reg[i*MASK_W+:MASK_W];
      wire [MASK_W-1:0] merged_mask = mask | pm_mask;
      wire [MASK_W-1:0] words_mask;
      for (w = 0; w < MASK_W / 8; w = w + 1) begin : g_word
        assign words_mask[w*8+:8] = {8{|mask[w*8+:8]}};
      end

      always @(posedge clk) begin
        if (take_pm[i]) begin
          wr_waw_slot_reg[i*WI+:WI]     <= {WI{1'b0}};
          wr_mask_reg[i*MASK_W+:MASK_W] <= pm_mask;
          wr_full_reg[i]                <= &pm_mask;
          wr_urgent_reg[i]              <= pm_urgent;
          wr_rank_reg[i*RANK_W+:RANK_W] <= pm_rank;
          wr_bank_reg[i*BANK_W+:BANK_W] <= pm_bank;
          wr_row_reg[i*ROW_W+:ROW_W]    <= pm_row;
          wr_lcol_reg[i*LCOL_W+:LCOL_W] <= pm_lcol;
          wr_ecc_reg[i]                 <= ecc_on;
          wr_cidx_reg[i*CIDX_W+:CIDX_W] <= pm_cidx;
        end else if (take_ins[i]) begin
          wr_waw_slot_reg[i*WI+:WI]     <= ins_waw_slot;
          wr_mask_reg[i*MASK_W+:MASK_W] <= ins_mask;
          wr_full_reg[i]                <= &ins_mask;
          wr_urgent_reg[i]              <= ins_urgent;
          wr_rank_reg[i*RANK_W+:RANK_W] <= ins_rank;
          wr_bank_reg[i*BANK_W+:BANK_W] <= ins_bank;
          wr_row_reg[i*ROW_W+:ROW_W]    <= ins_row;
          wr_lcol_reg[i*LCOL_W+:LCOL_W] <= ins_lcol;
          wr_ecc_reg[i]                 <= ecc_on & (~ins_internal | ins_scrub_wb);
          wr_cidx_reg[i*CIDX_W+:CIDX_W] <= ins_cidx;
          wr_port_reg[i*PORT_W+:PORT_W] <= ins_port;
          wr_tag_reg[i*TAG_W+:TAG_W]    <= ins_tag;
        end else if (rmw_internal[i]) begin
          wr_mask_reg[i*MASK_W+:MASK_W] <= {MASK_W{~rmw_done_poison}};
          wr_full_reg[i]                <= ~rmw_done_poison;
          wr_bpoison_reg[i]             <= 1'b0;
        end else if (rmw_port[i]) begin
          wr_mask_reg[i*MASK_W+:MASK_W] <= words_mask;
          wr_full_reg[i]                <= &words_mask;
          wr_bpoison_reg[i]             <= rmw_done_poison;
        end else if (merge_in[i]) begin
          wr_mask_reg[i*MASK_W+:MASK_W] <= merged_mask;
          wr_full_reg[i]                <= &merged_mask;
          wr_urgent_reg[i]              <= wr_urgent_reg[i] | pm_urgent;
        end
      end
    end
  endgenerate

  // SELECTED ENTRIES
  // The lowest pending B (entry 0 with none pending) is found here from the
  // bsend flags and the internal target is decoded here, so that neither
  // select crosses the boundary before its fields are read.
  reg [WRQ-1:0] bsend_below;
  integer step;
  always @(*) begin
    bsend_below = wr_bsend_reg;
    for (step = 1; step < WRQ; step = step * 2) begin
      bsend_below = bsend_below | (bsend_below << step);
    end
  end
  wire [WRQ-1:0] bsend_first = wr_bsend_reg & ~(bsend_below << 1);
  wire [WRQ-1:0] bsend_select = {bsend_first[WRQ-1:1], bsend_first[0] | ~|wr_bsend_reg};
  wire [WRQ-1:0] target_select = {{(WRQ - 1) {1'b0}}, 1'b1} << target_slot;
  assign bsend_take = bsend_select & {WRQ{bsend_fire}};

  reg [SELECT_W-1:0] selected;
  integer k;
  always @(*) begin
    selected = {SELECT_W{1'b0}};
    for (k = 0; k < WRQ; k = k + 1) begin
      selected = selected | ({SELECT_W{pick_select[k]}} & {wr_ecc_reg[k], wr_cidx_reg[k*CIDX_W+:CIDX_W],
          wr_lcol_reg[k*LCOL_W+:3], {(PORT_W + TAG_W + 2 + WI) {1'b0}}});
      selected = selected | ({SELECT_W{bsend_select[k]}} & {{(1 + CIDX_W + 3) {1'b0}},
          wr_port_reg[k*PORT_W+:PORT_W], wr_tag_reg[k*TAG_W+:TAG_W], wr_bpoison_reg[k], {(1 + WI) {1'b0}}});
      selected = selected | ({SELECT_W{target_select[k]}} & {{(1 + CIDX_W + 3 + PORT_W + TAG_W + 1) {1'b0}},
          wr_waw_reg[k], wr_waw_slot_reg[k*WI+:WI]});
    end
  end

  assign {pick_ecc, pick_cidx, pick_sub, bsend_port, bsend_tag, bsend_poison, target_waw, target_waw_slot} = selected;

endmodule
