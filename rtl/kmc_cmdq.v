// Channel command queue, the read and write CAMs where requests to one line are ordered.
`include "kmc_defs.vh"

module kmc_cmdq #(
    parameter NUM_PORTS   = 4,
    parameter ECC_PRESENT = 1,
    parameter CIDX_W      = 5   // check-byte cache index
) (
    input wire clk,
    input wire rst_n,

    // INSERT
    input  wire                    grant_valid,
    input  wire [ `KMC_PORT_W-1:0] grant_port,
    input  wire [  `KMC_REQ_W-1:0] grant_req,
    input  wire                    int_valid,
    input  wire [  `KMC_REQ_W-1:0] int_req,
    output wire                    int_ready,
    output wire [`KMC_RDQ_IDX_W:0] rd_free,
    output wire [`KMC_WRQ_IDX_W:0] wr_free,
    input  wire [            15:0] rd_age_cap,
    input  wire [            15:0] wr_age_cap,
    output wire                    wdone_valid,
    output wire [ `KMC_PORT_W-1:0] wdone_port,
    output wire [  `KMC_TAG_W-1:0] wdone_tag,
    output wire [ `KMC_RESP_W-1:0] wdone_resp,

    // QUEUE STATE TO SCHEDULER
    output wire [               `KMC_RDQ_DEPTH-1:0] rdq_valid,
    output wire [               `KMC_RDQ_DEPTH-1:0] rdq_ready,
    output wire [   `KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank,
    output wire [   `KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank,
    output wire [    `KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row,
    output wire [   `KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rdq_lcol,
    output wire [               `KMC_RDQ_DEPTH-1:0] rdq_hit,
    output wire [               `KMC_RDQ_DEPTH-1:0] rdq_urgent,
    output wire [               `KMC_RDQ_DEPTH-1:0] rdq_capped,
    output wire [   `KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rdq_ctag,
    output wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older,
    output wire [               `KMC_WRQ_DEPTH-1:0] wrq_valid,
    output wire [               `KMC_WRQ_DEPTH-1:0] wrq_ready,
    output wire [   `KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank,
    output wire [   `KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank,
    output wire [    `KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row,
    output wire [   `KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wrq_lcol,
    output wire [               `KMC_WRQ_DEPTH-1:0] wrq_hit,
    output wire [               `KMC_WRQ_DEPTH-1:0] wrq_urgent,
    output wire [               `KMC_WRQ_DEPTH-1:0] wrq_capped,
    output wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older,
    output wire [                 `KMC_RDQ_IDX_W:0] rdq_count,
    output wire [                 `KMC_WRQ_IDX_W:0] wrq_count,
    output wire                                     rd_wait_wr,
    output wire                                     wr_wait_rd,
    output wire [        `KMC_RANKS*`KMC_BANKS-1:0] bank_busy,

    // SCHEDULER PICK REGISTERS
    input wire                      col_pick_valid,
    input wire                      col_pick_write,
    input wire [`KMC_RDQ_IDX_W-1:0] col_pick_index,
    input wire                      row_cmd_valid,
    input wire [    `KMC_CMD_W-1:0] row_cmd_type,
    input wire [   `KMC_RANK_W-1:0] row_cmd_rank,
    input wire [   `KMC_BANK_W-1:0] row_cmd_bank,
    input wire [    `KMC_ROW_W-1:0] row_cmd_row,

    // BANK STATE
    input wire [           `KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input wire [`KMC_RANKS*`KMC_BANKS*`KMC_ROW_W-1:0] bank_row,

    // DATAPATH HANDSHAKES
    output wire                      wbuf_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] wbuf_slot,
    output wire                      wbuf_merge,
    output wire                      wbuf_lost,
    input  wire                      merge_done_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] merge_done_slot,
    input  wire                      wr_done_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    output wire                      fwd_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] fwd_slot,
    output wire [`KMC_RDQ_IDX_W-1:0] fwd_entry,
    output wire [   `KMC_CTAG_W-1:0] fwd_ctag,
    input  wire                      fwd_done_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    input  wire [`KMC_RDQ_IDX_W-1:0] fwd_done_entry,

    // INLINE ECC
    input  wire                      ecc_on,
    input  wire                      ecc_block,
    input  wire                      ecc_wait,
    input  wire [        CIDX_W-1:0] ecc_index,
    input  wire                      ecc_fill_now,
    output wire                      ecc_fill_taken,
    input  wire [               1:0] int_kind,
    input  wire                      int_wait,
    input  wire [`KMC_WRQ_IDX_W-1:0] int_target,
    output wire                      rmw_req_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] rmw_req_slot,
    output wire [        CIDX_W-1:0] rmw_req_index,
    output wire [   `KMC_RANK_W-1:0] rmw_req_rank,
    output wire [   `KMC_BANK_W-1:0] rmw_req_bank,
    output wire [    `KMC_ROW_W-1:0] rmw_req_row,
    output wire [   `KMC_LCOL_W-1:0] rmw_req_lcol,
    input  wire                      rmw_done_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] rmw_done_slot,
    input  wire                      rmw_done_poison,
    output wire [`KMC_WRQ_IDX_W-1:0] int_slot,
    input  wire                      int_done_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] int_done_slot,
    output wire                      fill_pick_valid,
    output wire [        CIDX_W-1:0] fill_pick_index,
    output wire                      pin_wr_valid,
    output wire [        CIDX_W-1:0] pin_wr_index,
    output wire                      pin_drop_valid,
    output wire [        CIDX_W-1:0] pin_drop_index,
    output wire                      unpin_fwd_valid,
    output wire [        CIDX_W-1:0] unpin_fwd_index,
    output wire [               1:0] rd_issue_kind,
    output wire [        CIDX_W-1:0] rd_issue_index,
    output wire [   `KMC_RANK_W-1:0] rd_issue_rank,
    output wire [   `KMC_BANK_W-1:0] rd_issue_bank,
    output wire [    `KMC_ROW_W-1:0] rd_issue_row,
    output wire [   `KMC_LCOL_W-1:0] rd_issue_lcol,
    output wire [`KMC_WRQ_IDX_W-1:0] rd_issue_target,
    output wire                      wr_issue_ecc,
    output wire [        CIDX_W-1:0] wr_issue_index,
    output wire [               2:0] wr_issue_sub
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam RI = `KMC_RDQ_IDX_W;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam MASK_W = `KMC_LINE_MASK_W;
  localparam RB_W = RANK_W + BANK_W;
  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam RESERVED = (ECC_PRESENT != 0) ? `KMC_ECC_RESERVED : 0;
  localparam RD_OPEN = RDQ - RESERVED;
  localparam WR_OPEN = WRQ - RESERVED;
  localparam CAP_CNT_W = 13;
  localparam CAP_STEP_W = 4;  // age-cap counters tick every 16 cycles
  localparam CAP_OFFSET = 2;

  // Read kinds, also the encoding of rd_issue_kind
  localparam [1:0] KIND_PLAIN = 2'd0;
  localparam [1:0] KIND_DATA = 2'd1;  // port read decoded with ECC
  localparam [1:0] KIND_FILL = 2'd2;  // check-byte line read
  localparam [1:0] KIND_RMW = 2'd3;  // data read merged under its own write entry
  localparam [1:0] KIND_WRITE_BACK = 2'd0;  // internal write of check bytes
  localparam [1:0] KIND_SCRUB_WB = 2'd1;  // internal write filled by a scrub read
  localparam [RDQ-1:0] RD_OPEN_MASK = {RDQ{1'b1}} >> RESERVED;
  localparam [WRQ-1:0] WR_OPEN_MASK = {WRQ{1'b1}} >> RESERVED;

  // LOWEST SET BIT
  function [RDQ-1:0] lowest;
    input [RDQ-1:0] bits;
    reg [RDQ-1:0] below;
    integer step;
    begin
      below = bits;
      for (step = 1; step < RDQ; step = step * 2) begin
        below = below | (below << step);
      end
      lowest = bits & ~(below << 1);
    end
  endfunction

  // READ CAM STATE
  wire [RDQ-1:0] rd_valid_reg;
  wire [RDQ-1:0] rd_ready_reg;
  wire [RDQ-1:0] rd_match;
  wire [RDQ-1:0] rd_fwd_live;
  wire [RDQ-1:0] rd_valid_next;
  wire [NB-1:0] bank_busy_reg;
  wire rd_wait_wr_reg;
  wire [1:0] rd_pick_kind;
  wire [CIDX_W-1:0] rd_pick_cidx;
  wire [RANK_W-1:0] rd_pick_rank;
  wire [BANK_W-1:0] rd_pick_bank;
  wire [ROW_W-1:0] rd_pick_row;
  wire [LCOL_W-1:0] rd_pick_lcol;
  wire [WI-1:0] rd_pick_target;
  wire [1:0] fwd_done_kind;
  wire [CIDX_W-1:0] fwd_done_cidx;

  // WRITE CAM STATE
  wire [WRQ-1:0] wr_valid_reg;
  wire [WRQ-1:0] wr_ready_reg;
  wire [WRQ-1:0] wr_issued_reg;
  wire [WRQ-1:0] wr_superseded_reg;
  wire [WRQ-1:0] wr_internal_reg;
  wire [WRQ-1:0] wr_full_reg;
  wire [WRQ*RANK_W-1:0] wr_rank_reg;
  wire [WRQ*BANK_W-1:0] wr_bank_reg;
  wire [WRQ*ROW_W-1:0] wr_row_reg;
  wire [WRQ*LCOL_W-1:0] wr_lcol_reg;
  wire [WRQ-1:0] wr_rmw_reg;
  wire [WRQ-1:0] wr_bsend_reg;
  wire [WRQ-1:0] wr_match;
  wire [WRQ-1:0] wr_match_fill;
  wire [WRQ-1:0] wr_held;
  wire [WRQ-1:0] wr_merging;
  wire [WRQ-1:0] wr_merge_full;
  wire [WRQ-1:0] wr_release;
  wire [WRQ-1:0] wr_valid_kept;
  wire wr_wait_rd_reg;
  wire wr_pick_ecc;
  wire [CIDX_W-1:0] wr_pick_cidx;
  wire [2:0] wr_pick_sub;
  wire [`KMC_PORT_W-1:0] bsend_port;
  wire [`KMC_TAG_W-1:0] bsend_tag;
  wire bsend_poison;
  wire rmw_waw_reg;
  wire [WI-1:0] rmw_waw_slot;

  // B SELECT
  wire bsend_fire;

  // HAZARD DECISIONS AND THE MERGE AWAITING ITS CHECK IN G + 1
  wire [WRQ-1:0] wr_cand;
  wire [WI-1:0] cand_slot;
  wire rd_do_fwd;
  wire rd_wait_all;
  wire [WI-1:0] rd_wait_slot_all;
  wire wr_do_merge;
  wire wr_do_waw;
  wire [WRQ-1:0] wr_hold_add;
  wire [WRQ-1:0] wr_merge_add;
  wire [RDQ-1:0] war_new;
  wire [WRQ-1:0] fill_cand;
  wire [WI-1:0] fill_cand_slot;
  wire pm_valid_reg;
  wire [WI-1:0] pm_target_reg;
  wire [WI-1:0] pm_new_reg;
  wire [RANK_W-1:0] pm_rank_reg;
  wire [BANK_W-1:0] pm_bank_reg;
  wire [ROW_W-1:0] pm_row_reg;
  wire [LCOL_W-1:0] pm_lcol_reg;
  wire [MASK_W-1:0] pm_mask_reg;
  wire pm_urgent_reg;
  wire [RDQ-1:0] pm_war_reg;
  wire [CIDX_W-1:0] pm_cidx_reg;
  wire race_lost;
  wire pm_commit;
  wire [RDQ-1:0] rd_fwd_cancel;
  wire [WRQ-1:0] wr_hold_cancel;

  // COUNTS AND CAPS
  wire [RI:0] rd_free_reg;
  wire [WI:0] wr_free_reg;
  wire [RI:0] rd_count_reg;
  wire [WI:0] wr_count_reg;
  reg [CAP_STEP_W-1:0] cap_prescale_reg;
  reg [CAP_CNT_W-1:0] rd_cap_threshold_reg;
  reg [CAP_CNT_W-1:0] wr_cap_threshold_reg;
  reg rd_cap_enable_reg;
  reg wr_cap_enable_reg;

  integer i;
  integer j;

  // INSERT SELECT
  // The arbiter's grant goes first. The internal port inserts only in a
  // cycle without a grant, and an internal write also waits out a merge
  // still being resolved.
  wire rd_res_avail;
  wire wr_res_avail;
  wire int_is_write = int_req[`KMC_REQ_WRITE];
  // The last reserved read entry is kept for check-byte fills, and the last
  // reserved write entry for check-byte write-backs
  wire rd_res_shared;
  wire wr_res_shared;
  wire int_scrub_wb = int_is_write & (int_kind == KIND_SCRUB_WB);
  wire int_check_wb = int_is_write & (int_kind == KIND_WRITE_BACK);
  // A check-byte write-back takes an open write entry while two are free,
  // because the arbiter may be granting a write on the last one in this
  // cycle. Otherwise it falls back to a reserved entry.
  wire int_use_open = ecc_on & int_check_wb & (wr_free_reg > {{(WI - 1) {1'b0}}, 2'd1});
  assign int_ready = rst_n & ~grant_valid &
        (int_is_write ? ((int_scrub_wb ? wr_res_shared : (int_use_open | wr_res_avail)) & ~pm_valid_reg) :
         (int_kind == KIND_FILL) ? rd_res_avail : rd_res_shared);

  wire int_fire = int_valid & int_ready;
  wire ins_valid = grant_valid | int_fire;
  wire ins_internal = ~grant_valid;
  // The QoS field is spent in the arbiter
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KMC_REQ_W-1:0] ins_req = grant_valid ? grant_req : int_req;
  /* verilator lint_on UNUSEDSIGNAL */
  // A single-port build stores port 0, so the port bits fold away
  wire [`KMC_PORT_W-1:0] ins_port = (grant_valid && NUM_PORTS > 1) ? grant_port : {`KMC_PORT_W{1'b0}};
  wire ins_read = ins_valid & ~ins_req[`KMC_REQ_WRITE];
  wire ins_write = ins_valid & ins_req[`KMC_REQ_WRITE];
  wire ins_port_write = ins_write & ~ins_internal;
  wire ins_scrub_wb = ins_write & ins_internal & int_scrub_wb;
  wire [RANK_W-1:0] ins_rank = ins_req[`KMC_REQ_RANK];
  wire [BANK_W-1:0] ins_bank = ins_req[`KMC_REQ_BANK];
  wire [ROW_W-1:0] ins_row = ins_req[`KMC_REQ_ROW];
  wire [LCOL_W-1:0] ins_lcol = ins_req[`KMC_REQ_LCOL];
  wire [MASK_W-1:0] ins_mask = ins_req[`KMC_REQ_MASK];
  wire [CTAG_W-1:0] ins_ctag = {ins_port, ins_req[`KMC_REQ_TAG]};
  wire [1:0] ins_kind = ins_internal ? int_kind : ecc_on ? KIND_DATA : KIND_PLAIN;
  wire [CIDX_W-1:0] ins_cidx = ins_internal ? ins_req[`KMC_REQ_TAG] : ecc_index;
  wire [RB_W-1:0] ins_rb = {ins_rank, ins_bank};

  // PICK AND HANDSHAKE DECODE
  // Every index is decoded to a one-hot strobe here, once. A write pick
  // with the top index bit set names no write entry.
  wire pick_read = col_pick_valid & ~col_pick_write;
  wire pick_write = col_pick_valid & col_pick_write;
  wire wr_pick_valid = pick_write & (col_pick_index[RI-1:WI] == {(RI - WI) {1'b0}});
  wire [RDQ-1:0] rd_pick_select = {{(RDQ - 1) {1'b0}}, 1'b1} << col_pick_index;
  wire [WRQ-1:0] wr_pick_select = {{(WRQ - 1) {1'b0}}, 1'b1} << col_pick_index[WI-1:0];
  wire [RDQ-1:0] rd_picked = rd_pick_select & {RDQ{pick_read}};
  wire [WRQ-1:0] wr_picked = wr_pick_select & {WRQ{pick_write}};
  wire [RDQ-1:0] fwd_done_select = {{(RDQ - 1) {1'b0}}, 1'b1} << fwd_done_entry;
  wire [RDQ-1:0] rd_fwd_done = fwd_done_select & {RDQ{fwd_done_valid}};
  wire [WRQ-1:0] wr_hold_drop = fwd_done_valid ? ({{(WRQ - 1) {1'b0}}, 1'b1} << fwd_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_merge_done = merge_done_valid ? ({{(WRQ - 1) {1'b0}}, 1'b1} << merge_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_data_done = wr_done_valid ? ({{(WRQ - 1) {1'b0}}, 1'b1} << wr_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_int_done = int_done_valid ? ({{(WRQ - 1) {1'b0}}, 1'b1} << int_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_rmw_done = rmw_done_valid ? ({{(WRQ - 1) {1'b0}}, 1'b1} << rmw_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] pm_target_select = {{(WRQ - 1) {1'b0}}, 1'b1} << pm_target_reg;

  // RETIRE
  // An internal write whose read-modify-write ends with poison set is a
  // scrub write-back that must not be written. It leaves the queue in that
  // cycle without a command, and whatever waited for its pick stops waiting.
  wire retire_now = rmw_done_poison & |(wr_rmw_done & wr_internal_reg & wr_valid_reg);
  wire [WRQ-1:0] wr_retire = retire_now ? wr_rmw_done : {WRQ{1'b0}};

  // FILL PICK
  // Reads that wait on a check-byte fill may go once the fill is picked,
  // because the PHY returns data in command order.
  // kmc_ecc learns of a fill pick one cycle late from fill_pick_valid, so
  // its wait flags of that cycle still show the fill queued and are masked
  // here as well.
  wire fill_pick_now = pick_read & (rd_pick_kind == KIND_FILL);
  wire fill_picked_last = fill_pick_valid && fill_pick_index == ins_cidx;
  wire ins_fill_wait = ecc_on & (ins_internal ? int_wait : ecc_wait) & ~(fill_pick_now && rd_pick_cidx == ins_cidx) &
      ~fill_picked_last;

  // PARTIAL WORDS
  // With ECC a write with a partly written word never merges. It takes its
  // own entry and waits for a read-modify-write of the line, and no write
  // merges into it until that is done.
  reg [7:0] ins_word_any;
  reg [7:0] ins_word_full;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      ins_word_any[i]  = |ins_mask[i*8+:8];
      ins_word_full[i] = &ins_mask[i*8+:8];
    end
  end
  wire ins_rmw = ecc_on & ins_port_write & |(ins_word_any & ~ins_word_full);
  wire ins_is_rmw = ins_internal & ins_read & (int_kind == KIND_RMW);

  // FREE ENTRY SELECT
  // The lowest free entry of each range comes from a prefix OR, a few gate
  // levels deep, instead of a priority chain across the CAM. With no entry
  // free, entry 0 is selected as before.
  wire [RDQ-1:0] rd_open_first = lowest(~rd_valid_reg & RD_OPEN_MASK);
  wire [RDQ-1:0] rd_res_first = lowest(~rd_valid_reg & ~RD_OPEN_MASK);
  // Write searches run at read width, so only the low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDQ-1:0] wr_open_lowest = lowest({{(RDQ - WRQ) {1'b0}}, ~wr_valid_reg & WR_OPEN_MASK});
  wire [RDQ-1:0] wr_res_lowest = lowest({{(RDQ - WRQ) {1'b0}}, ~wr_valid_reg & ~WR_OPEN_MASK});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WRQ-1:0] wr_open_first = wr_open_lowest[WRQ-1:0];
  wire [WRQ-1:0] wr_res_first = wr_res_lowest[WRQ-1:0];
  wire [RDQ-1:0] rd_open_select = {rd_open_first[RDQ-1:1], ~|rd_open_first[RDQ-1:1]};
  wire [RDQ-1:0] rd_res_select = {rd_res_first[RDQ-1:1], ~|rd_res_first[RDQ-1:1]};
  wire [WRQ-1:0] wr_open_select = {wr_open_first[WRQ-1:1], ~|wr_open_first[WRQ-1:1]};
  wire [WRQ-1:0] wr_res_select = {wr_res_first[WRQ-1:1], ~|wr_res_first[WRQ-1:1]};

  reg [RI-1:0] rd_open_found;
  reg [RI-1:0] rd_res_found;
  reg [WI-1:0] wr_open_found;
  reg [WI-1:0] wr_res_found;
  reg [RI-1:0] rd_open_index;
  reg [RI-1:0] rd_res_index;
  reg [WI-1:0] wr_open_index;
  reg [WI-1:0] wr_res_index;
  always @(*) begin
    rd_open_found = {RI{1'b0}};
    rd_res_found  = {RI{1'b0}};
    wr_open_found = {WI{1'b0}};
    wr_res_found  = {WI{1'b0}};
    for (i = 0; i < RDQ; i = i + 1) begin
      if (rd_open_first[i]) rd_open_found = rd_open_found | i[RI-1:0];
      if (rd_res_first[i]) rd_res_found = rd_res_found | i[RI-1:0];
    end
    for (j = 0; j < WRQ; j = j + 1) begin
      if (wr_open_first[j]) wr_open_found = wr_open_found | j[WI-1:0];
      if (wr_res_first[j]) wr_res_found = wr_res_found | j[WI-1:0];
    end

    rd_open_index = {RI{1'b0}};
    rd_res_index  = {RI{1'b0}};
    wr_open_index = {WI{1'b0}};
    wr_res_index  = {WI{1'b0}};
    if (|rd_open_first) rd_open_index = rd_open_found;
    if (rd_res_avail) rd_res_index = rd_res_found;
    if (|wr_open_first) wr_open_index = wr_open_found;
    if (wr_res_avail) wr_res_index = wr_res_found;
  end

  generate
    if (RESERVED > 0) begin : g_reserved
      assign rd_res_avail = ~&rd_valid_reg[RDQ-1:RD_OPEN];
      assign wr_res_avail = ~&wr_valid_reg[WRQ-1:WR_OPEN];
    end else begin : g_no_reserved
      assign rd_res_avail = 1'b0;
      assign wr_res_avail = 1'b0;
    end
  endgenerate

  assign rd_res_shared = rd_res_avail & (rd_res_index != RDQ[RI-1:0] - 1'b1);
  assign wr_res_shared = wr_res_avail & (wr_res_index != WRQ[WI-1:0] - 1'b1);
  wire [RI-1:0] rd_alloc_index = ins_internal ? rd_res_index : rd_open_index;

  // FILL BESIDE ITS READ
  // A read that misses the check-byte cache brings its fill in the same
  // cycle, on a reserved entry, so the ACT of an idle bank is not delayed.
  wire [LCOL_W-1:0] fill_lcol = {3'b111, ins_lcol[LCOL_W-1:3]};
  wire fill_companion = ins_read & ~ins_internal & ecc_on & ecc_fill_now & rd_res_avail;
  wire [RDQ-1:0] rd_extra = fill_companion ? rd_res_select : {RDQ{1'b0}};
  wire [RDQ-1:0] rd_alloc = ins_read ? (ins_internal ? rd_res_select : rd_open_select) : {RDQ{1'b0}};
  wire wr_ins_alloc = ins_write & ~wr_do_merge;
  wire [WI-1:0] int_alloc_index = int_use_open ? wr_open_index : wr_res_index;
  // The binary write index is kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WI-1:0] wr_alloc_index = race_lost ? pm_new_reg : ins_internal ? int_alloc_index : wr_open_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WRQ-1:0] pm_new_select = {{(WRQ - 1) {1'b0}}, 1'b1} << pm_new_reg;
  wire [WRQ-1:0] int_alloc_select = int_use_open ? wr_open_select : wr_res_select;
  wire wr_alloc_any = wr_ins_alloc | race_lost;
  // The free entry that an insert may take is claimed from early signals,
  // and only the late merge decision turns the claim into an allocation
  wire [WRQ-1:0] wr_claim = {WRQ{race_lost | ins_write}} &
      (race_lost ? pm_new_select : ins_internal ? int_alloc_select : wr_open_select);
  wire [WRQ-1:0] wr_alloc = wr_claim & {WRQ{wr_alloc_any}};

  // ROW HIT AT INSERT
  // bank_open covers the commands placed before this cycle. The hazard unit
  // overlays the row command placed now.
  wire [NB-1:0] ins_rb_select = {{(NB - 1) {1'b0}}, 1'b1} << ins_rb;
  reg [ROW_W-1:0] ins_bank_row;
  always @(*) begin
    ins_bank_row = {ROW_W{1'b0}};
    for (i = 0; i < NB; i = i + 1) begin
      ins_bank_row = ins_bank_row | ({ROW_W{ins_rb_select[i]}} & bank_row[i*ROW_W+:ROW_W]);
    end
  end
  wire ins_bank_hit = |(bank_open & ins_rb_select) && (ins_bank_row == ins_row);
  wire ins_hit;
  wire pm_hit_now;

  // BANK BUSY
  // The read CAM keeps the register, and the insert is added here
  wire [NB-1:0] busy_add = (ins_rb_select & {NB{ins_valid}}) |
        (({{(NB - 1) {1'b0}}, 1'b1} << {pm_rank_reg, pm_bank_reg}) & {NB{race_lost}});

  // HAZARDS
  kmc_cmdq_hazard #(
      .CIDX_W(CIDX_W)
  ) u_hazard (
      .clk              (clk),
      .rst_n            (rst_n),
      .ins_read         (ins_read),
      .ins_write        (ins_write),
      .ins_internal     (ins_internal),
      .ins_port_write   (ins_port_write),
      .ins_rmw          (ins_rmw),
      .ins_is_rmw       (ins_is_rmw),
      .ins_rank         (ins_rank),
      .ins_bank         (ins_bank),
      .ins_row          (ins_row),
      .ins_lcol         (ins_lcol),
      .ins_mask         (ins_mask),
      .ins_urgent       (ins_req[`KMC_REQ_URGENT]),
      .ins_bank_hit     (ins_bank_hit),
      .ins_ctag         (ins_ctag),
      .ecc_on           (ecc_on),
      .ecc_index        (ecc_index),
      .wr_open_index    (wr_open_index),
      .rd_alloc_index   (rd_alloc_index),
      .wr_valid_reg     (wr_valid_reg),
      .wr_issued_reg    (wr_issued_reg),
      .wr_superseded_reg(wr_superseded_reg),
      .wr_internal_reg  (wr_internal_reg),
      .wr_full_reg      (wr_full_reg),
      .wr_rmw_reg       (wr_rmw_reg),
      .wr_match         (wr_match),
      .wr_match_fill    (wr_match_fill),
      .wr_held          (wr_held),
      .wr_merging       (wr_merging),
      .wr_merge_full    (wr_merge_full),
      .rd_valid_reg     (rd_valid_reg),
      .rd_match         (rd_match),
      .rd_fwd_live      (rd_fwd_live),
      .rmw_waw_reg      (rmw_waw_reg),
      .rmw_waw_slot     (rmw_waw_slot),
      .rd_picked        (rd_picked),
      .col_pick_valid   (col_pick_valid),
      .col_pick_write   (col_pick_write),
      .col_pick_index   (col_pick_index),
      .row_cmd_valid    (row_cmd_valid),
      .row_cmd_type     (row_cmd_type),
      .row_cmd_rank     (row_cmd_rank),
      .row_cmd_bank     (row_cmd_bank),
      .row_cmd_row      (row_cmd_row),
      .wr_retire        (wr_retire),
      .retire_now       (retire_now),
      .retire_slot      (rmw_done_slot),
      .ins_hit          (ins_hit),
      .pm_hit_now       (pm_hit_now),
      .wr_cand          (wr_cand),
      .cand_slot        (cand_slot),
      .rd_do_fwd        (rd_do_fwd),
      .rd_wait_all      (rd_wait_all),
      .rd_wait_slot_all (rd_wait_slot_all),
      .wr_do_merge      (wr_do_merge),
      .wr_do_waw        (wr_do_waw),
      .wr_hold_add      (wr_hold_add),
      .wr_merge_add     (wr_merge_add),
      .war_new          (war_new),
      .fill_cand        (fill_cand),
      .fill_cand_slot   (fill_cand_slot),
      .pm_valid_reg     (pm_valid_reg),
      .pm_target_reg    (pm_target_reg),
      .pm_new_reg       (pm_new_reg),
      .pm_rank_reg      (pm_rank_reg),
      .pm_bank_reg      (pm_bank_reg),
      .pm_row_reg       (pm_row_reg),
      .pm_lcol_reg      (pm_lcol_reg),
      .pm_mask_reg      (pm_mask_reg),
      .pm_urgent_reg    (pm_urgent_reg),
      .pm_war_reg       (pm_war_reg),
      .pm_cidx_reg      (pm_cidx_reg),
      .race_lost        (race_lost),
      .pm_commit        (pm_commit),
      .rd_fwd_cancel    (rd_fwd_cancel),
      .wr_hold_cancel   (wr_hold_cancel),
      .wbuf_valid       (wbuf_valid),
      .wbuf_slot        (wbuf_slot),
      .wbuf_merge       (wbuf_merge),
      .wbuf_lost        (wbuf_lost),
      .fwd_valid        (fwd_valid),
      .fwd_slot         (fwd_slot),
      .fwd_entry        (fwd_entry),
      .fwd_ctag         (fwd_ctag)
  );

  // READ CAM
  kmc_cmdq_rd_cam #(
      .CIDX_W(CIDX_W)
  ) u_rd_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (rd_alloc),
      .extra          (rd_extra),
      .ins_rank       (ins_rank),
      .ins_bank       (ins_bank),
      .ins_row        (ins_row),
      .ins_lcol       (ins_lcol),
      .ins_urgent     (ins_req[`KMC_REQ_URGENT]),
      .ins_ctag       (ins_ctag),
      .ins_kind       (ins_kind),
      .ins_cidx       (ins_cidx),
      .ins_hit        (ins_hit),
      .ins_wait       (rd_wait_all),
      .ins_wait_slot  (rd_wait_slot_all),
      .ins_fwd        (rd_do_fwd),
      .ins_fill_wait  (ins_fill_wait),
      .ins_target     (int_target),
      .extra_wait     (|fill_cand),
      .extra_wait_slot(fill_cand_slot),
      .extra_lcol     (fill_lcol),
      .extra_cidx     (ecc_index),
      .picked         (rd_picked),
      .fwd_done       (rd_fwd_done),
      .fwd_cancel     (rd_fwd_cancel),
      .wr_pick_valid  (wr_pick_valid),
      .wr_pick_slot   (col_pick_index[WI-1:0]),
      .retire_valid   (retire_now),
      .retire_slot    (rmw_done_slot),
      .fill_pick_valid(fill_pick_now),
      .fill_pick_cidx (rd_pick_cidx),
      .row_cmd_valid  (row_cmd_valid),
      .row_cmd_type   (row_cmd_type),
      .row_cmd_rank   (row_cmd_rank),
      .row_cmd_bank   (row_cmd_bank),
      .row_cmd_row    (row_cmd_row),
      .rd_valid_reg   (rd_valid_reg),
      .rd_ready_reg   (rd_ready_reg),
      .rd_hit_reg     (rdq_hit),
      .rd_urgent_reg  (rdq_urgent),
      .rd_rank_reg    (rdq_rank),
      .rd_bank_reg    (rdq_bank),
      .rd_row_reg     (rdq_row),
      .rd_lcol_reg    (rdq_lcol),
      .rd_ctag_reg    (rdq_ctag),
      .rd_match       (rd_match),
      .rd_fwd_live    (rd_fwd_live),
      .rd_valid_next  (rd_valid_next),
      .wr_valid_kept  (wr_valid_kept),
      .wr_rank        (wr_rank_reg),
      .wr_bank        (wr_bank_reg),
      .busy_add       (busy_add),
      .bank_busy_reg  (bank_busy_reg),
      .rd_wait_wr_reg (rd_wait_wr_reg),
      .pick_select    (rd_pick_select),
      .pick_kind      (rd_pick_kind),
      .pick_cidx      (rd_pick_cidx),
      .pick_rank      (rd_pick_rank),
      .pick_bank      (rd_pick_bank),
      .pick_row       (rd_pick_row),
      .pick_lcol      (rd_pick_lcol),
      .pick_target    (rd_pick_target),
      .fwd_done_select(fwd_done_select),
      .fwd_done_kind  (fwd_done_kind),
      .fwd_done_cidx  (fwd_done_cidx)
  );

  // WRITE CAM
  kmc_cmdq_wr_cam #(
      .CIDX_W(CIDX_W)
  ) u_wr_cam (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc            (wr_alloc),
      .claim            (wr_claim),
      .race_lost        (race_lost),
      .ins_rank         (ins_rank),
      .ins_bank         (ins_bank),
      .ins_row          (ins_row),
      .ins_lcol         (ins_lcol),
      .fill_lcol        (fill_lcol),
      .ins_mask         (ins_mask),
      .ins_urgent       (ins_req[`KMC_REQ_URGENT]),
      .ins_port         (ins_port),
      .ins_tag          (ins_req[`KMC_REQ_TAG]),
      .ins_cidx         (ins_cidx),
      .ins_hit          (ins_hit),
      .ins_internal     (ins_internal),
      .ins_scrub_wb     (ins_scrub_wb),
      .ins_rmw          (ins_rmw),
      .ins_alloc        (wr_ins_alloc),
      .ins_waw          (wr_do_waw),
      .ins_waw_slot     (cand_slot),
      .ins_war          (war_new),
      .ecc_on           (ecc_on),
      .pm_rank          (pm_rank_reg),
      .pm_bank          (pm_bank_reg),
      .pm_row           (pm_row_reg),
      .pm_lcol          (pm_lcol_reg),
      .pm_mask          (pm_mask_reg),
      .pm_urgent        (pm_urgent_reg),
      .pm_cidx          (pm_cidx_reg),
      .pm_hit           (pm_hit_now),
      .pm_war           (pm_war_reg),
      .hold_add         (wr_hold_add),
      .fwd_done_valid   (fwd_done_valid),
      .fwd_done_slot    (fwd_done_slot),
      .hold_cancel      (wr_hold_cancel),
      .merge_add        (wr_merge_add),
      .merge_done       (wr_merge_done),
      .merge_commit     (pm_target_select & {WRQ{pm_commit}}),
      .merge_lost       (pm_target_select & {WRQ{race_lost}}),
      .supersede        (wr_cand & {WRQ{ins_write & wr_do_waw}}),
      .picked           (wr_picked),
      .data_done        (wr_data_done),
      .int_done         (wr_int_done),
      .rmw_done         (wr_rmw_done),
      .rmw_done_poison  (rmw_done_poison),
      .retire           (wr_retire),
      .bsend_fire       (bsend_fire),
      .rd_picked        (rd_picked),
      .wr_pick_valid    (wr_pick_valid),
      .wr_pick_slot     (col_pick_index[WI-1:0]),
      .retire_valid     (retire_now),
      .retire_slot      (rmw_done_slot),
      .row_cmd_valid    (row_cmd_valid),
      .row_cmd_type     (row_cmd_type),
      .row_cmd_rank     (row_cmd_rank),
      .row_cmd_bank     (row_cmd_bank),
      .row_cmd_row      (row_cmd_row),
      .wr_valid_reg     (wr_valid_reg),
      .wr_ready_reg     (wr_ready_reg),
      .wr_issued_reg    (wr_issued_reg),
      .wr_superseded_reg(wr_superseded_reg),
      .wr_internal_reg  (wr_internal_reg),
      .wr_full_reg      (wr_full_reg),
      .wr_hit_reg       (wrq_hit),
      .wr_urgent_reg    (wrq_urgent),
      .wr_rank_reg      (wr_rank_reg),
      .wr_bank_reg      (wr_bank_reg),
      .wr_row_reg       (wr_row_reg),
      .wr_lcol_reg      (wr_lcol_reg),
      .wr_rmw_reg       (wr_rmw_reg),
      .wr_bsend_reg     (wr_bsend_reg),
      .wr_match         (wr_match),
      .wr_match_fill    (wr_match_fill),
      .wr_held          (wr_held),
      .wr_merging       (wr_merging),
      .wr_merge_full    (wr_merge_full),
      .wr_release       (wr_release),
      .wr_valid_kept    (wr_valid_kept),
      .wr_wait_rd_reg   (wr_wait_rd_reg),
      .pick_select      (wr_pick_select),
      .pick_ecc         (wr_pick_ecc),
      .pick_cidx        (wr_pick_cidx),
      .pick_sub         (wr_pick_sub),
      .bsend_port       (bsend_port),
      .bsend_tag        (bsend_tag),
      .bsend_poison     (bsend_poison),
      .target_slot      (int_target),
      .target_waw       (rmw_waw_reg),
      .target_waw_slot  (rmw_waw_slot)
  );

  // OCCUPANCY
  wire rd_pick_free = |(rd_picked & rd_valid_reg);
  wire rd_fwd_free = |(rd_fwd_done & rd_valid_reg);
  wire wr_done_free = |(wr_data_done & wr_release);
  wire wr_hold_free = |(wr_hold_drop & wr_release) & ~(wr_done_valid & (wr_done_slot == fwd_done_slot));

  kmc_cmdq_count #(
      .ECC_PRESENT(ECC_PRESENT)
  ) u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_insert      (ins_read),
      .rd_insert_port (ins_read & ~ins_internal),
      .rd_insert_fill (fill_companion),
      .rd_pick_free   (rd_pick_free),
      .rd_pick_index  (col_pick_index),
      .rd_fwd_free    (rd_fwd_free),
      .rd_fwd_index   (fwd_done_entry),
      .wr_grant       (ins_port_write),
      .wr_merge_commit(pm_commit),
      .wr_int_open    (int_fire & int_use_open),
      .wr_alloc       (wr_alloc_any),
      .wr_retire      (retire_now),
      .wr_retire_slot (rmw_done_slot),
      .wr_done_free   (wr_done_free),
      .wr_done_slot   (wr_done_slot),
      .wr_hold_free   (wr_hold_free),
      .wr_hold_slot   (fwd_done_slot),
      .rd_free_reg    (rd_free_reg),
      .wr_free_reg    (wr_free_reg),
      .rd_count_reg   (rd_count_reg),
      .wr_count_reg   (wr_count_reg)
  );

  // ISSUE AND ECC SIDE OUTPUTS
  kmc_cmdq_issue #(
      .CIDX_W(CIDX_W)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .ins_port_write (ins_port_write),
      .ins_rmw        (ins_rmw),
      .ins_port       (ins_port),
      .ins_tag        (ins_req[`KMC_REQ_TAG]),
      .ins_rank       (ins_rank),
      .ins_bank       (ins_bank),
      .ins_row        (ins_row),
      .ins_lcol       (ins_lcol),
      .wr_open_index  (wr_open_index),
      .ecc_on         (ecc_on),
      .ecc_index      (ecc_index),
      .pm_commit      (pm_commit),
      .pick_read      (pick_read),
      .pick_write     (pick_write),
      .fill_pick_now  (fill_pick_now),
      .rd_pick_kind   (rd_pick_kind),
      .rd_pick_cidx   (rd_pick_cidx),
      .rd_pick_rank   (rd_pick_rank),
      .rd_pick_bank   (rd_pick_bank),
      .rd_pick_row    (rd_pick_row),
      .rd_pick_lcol   (rd_pick_lcol),
      .rd_pick_target (rd_pick_target),
      .wr_pick_ecc    (wr_pick_ecc),
      .wr_pick_cidx   (wr_pick_cidx),
      .wr_pick_sub    (wr_pick_sub),
      .wr_bsend_reg   (wr_bsend_reg),
      .bsend_fire     (bsend_fire),
      .bsend_port     (bsend_port),
      .bsend_tag      (bsend_tag),
      .bsend_poison   (bsend_poison),
      .wdone_valid    (wdone_valid),
      .wdone_port     (wdone_port),
      .wdone_tag      (wdone_tag),
      .wdone_resp     (wdone_resp),
      .pin_wr_valid   (pin_wr_valid),
      .pin_wr_index   (pin_wr_index),
      .pin_drop_valid (pin_drop_valid),
      .pin_drop_index (pin_drop_index),
      .fill_pick_valid(fill_pick_valid),
      .fill_pick_index(fill_pick_index),
      .rmw_req_valid  (rmw_req_valid),
      .rmw_req_slot   (rmw_req_slot),
      .rmw_req_index  (rmw_req_index),
      .rmw_req_rank   (rmw_req_rank),
      .rmw_req_bank   (rmw_req_bank),
      .rmw_req_row    (rmw_req_row),
      .rmw_req_lcol   (rmw_req_lcol),
      .rd_issue_kind  (rd_issue_kind),
      .rd_issue_index (rd_issue_index),
      .rd_issue_rank  (rd_issue_rank),
      .rd_issue_bank  (rd_issue_bank),
      .rd_issue_row   (rd_issue_row),
      .rd_issue_lcol  (rd_issue_lcol),
      .rd_issue_target(rd_issue_target),
      .wr_issue_ecc   (wr_issue_ecc),
      .wr_issue_index (wr_issue_index),
      .wr_issue_sub   (wr_issue_sub)
  );

  // AGE MATRICES AND CAPS
  always @(posedge clk) begin
    if (!rst_n) begin
      cap_prescale_reg     <= {CAP_STEP_W{1'b0}};
      rd_cap_enable_reg    <= 1'b0;
      wr_cap_enable_reg    <= 1'b0;
      rd_cap_threshold_reg <= {CAP_CNT_W{1'b0}};
      wr_cap_threshold_reg <= {CAP_CNT_W{1'b0}};
    end else begin
      cap_prescale_reg     <= cap_prescale_reg + 1'b1;
      rd_cap_enable_reg    <= |rd_age_cap;
      wr_cap_enable_reg    <= |wr_age_cap;
      rd_cap_threshold_reg <= {1'b0, rd_age_cap[15:CAP_STEP_W]} + CAP_OFFSET[CAP_CNT_W-1:0];
      wr_cap_threshold_reg <= {1'b0, wr_age_cap[15:CAP_STEP_W]} + CAP_OFFSET[CAP_CNT_W-1:0];
    end
  end

  wire cap_tick = &cap_prescale_reg;

  kmc_cmdq_age #(
      .DEPTH    (RDQ),
      .CAP_CNT_W(CAP_CNT_W)
  ) u_rd_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (rd_alloc),
      .alloc_capped (1'b0),
      .extra        (rd_extra),
      .valid        (rd_valid_reg),
      .live_next    (rd_valid_next),
      .tick         (cap_tick),
      .cap_enable   (rd_cap_enable_reg),
      .cap_threshold(rd_cap_threshold_reg),
      .older        (rdq_older),
      .capped       (rdq_capped)
  );

  kmc_cmdq_age #(
      .DEPTH    (WRQ),
      .CAP_CNT_W(CAP_CNT_W)
  ) u_wr_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (wr_claim),
      .alloc_capped (ins_internal & ~race_lost & ecc_on & ~int_check_wb),
      .extra        ({WRQ{1'b0}}),
      .valid        (wr_valid_reg),
      .live_next    (wr_valid_kept),
      .tick         (cap_tick),
      .cap_enable   (wr_cap_enable_reg),
      .cap_threshold(wr_cap_threshold_reg),
      .older        (wrq_older),
      .capped       (wrq_capped)
  );

  // OUTPUTS
  // A blocked check-byte cache stops the arbiter, never the counters
  assign rd_free = ecc_block ? {(RI + 1) {1'b0}} : rd_free_reg;
  assign wr_free = ecc_block ? {(WI + 1) {1'b0}} : wr_free_reg;

  assign rdq_valid = rd_valid_reg;
  assign rdq_ready = rd_ready_reg;
  assign wrq_valid = wr_valid_reg;
  assign wrq_ready = wr_ready_reg;
  assign wrq_rank = wr_rank_reg;
  assign wrq_bank = wr_bank_reg;
  assign wrq_row = wr_row_reg;
  assign wrq_lcol = wr_lcol_reg;
  assign rdq_count = rd_count_reg;
  assign wrq_count = wr_count_reg;
  assign rd_wait_wr = rd_wait_wr_reg;
  assign wr_wait_rd = wr_wait_rd_reg;
  assign bank_busy = bank_busy_reg;

  // ECC SIDE INFORMATION
  assign int_slot = int_alloc_index;
  assign ecc_fill_taken = fill_companion;
  assign unpin_fwd_valid = rd_fwd_free & (fwd_done_kind == KIND_DATA);
  assign unpin_fwd_index = fwd_done_cidx;

endmodule
