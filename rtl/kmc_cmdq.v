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
  function [RDQ-1:0] lowest_rd;
    input [RDQ-1:0] bits;
    reg [RDQ-1:0] below;
    integer step;
    begin
      below = bits;
      for (step = 1; step < RDQ; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_rd = bits & ~(below << 1);
    end
  endfunction

  function [WRQ-1:0] lowest_wr;
    input [WRQ-1:0] bits;
    reg [WRQ-1:0] below;
    integer step;
    begin
      below = bits;
      for (step = 1; step < WRQ; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_wr = bits & ~(below << 1);
    end
  endfunction

  // READ CAM STATE
  wire [RDQ-1:0] rd_valid_reg;
  wire [RDQ-1:0] rd_ready_reg;
  wire [RDQ-1:0] rd_match;
  wire [RDQ-1:0] rd_fwd_live;
  wire [RDQ-1:0] rd_valid_next;
  wire rd_wait_any;
  wire [NB-1:0] rd_bank_live;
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
  wire [WRQ-1:0] wr_valid_next;
  wire wr_war_any;
  wire [NB-1:0] wr_bank_live;
  wire wr_pick_ecc;
  wire [CIDX_W-1:0] wr_pick_cidx;
  wire [2:0] wr_pick_sub;
  wire [`KMC_PORT_W-1:0] bsend_port;
  wire [`KMC_TAG_W-1:0] bsend_tag;
  wire bsend_poison;
  wire rmw_waw_reg;
  wire [WI-1:0] rmw_waw_slot;

  // MERGE AWAITING THE PICK CHECK OF G + 1
  reg pm_valid_reg;
  reg [WI-1:0] pm_target_reg;
  reg [WI-1:0] pm_new_reg;
  reg [RANK_W-1:0] pm_rank_reg;
  reg [BANK_W-1:0] pm_bank_reg;
  reg [ROW_W-1:0] pm_row_reg;
  reg [LCOL_W-1:0] pm_lcol_reg;
  reg [MASK_W-1:0] pm_mask_reg;
  reg pm_urgent_reg;
  reg pm_hit_reg;
  reg [RDQ-1:0] pm_war_reg;
  reg [CIDX_W-1:0] pm_cidx_reg;

  // OUTPUT REGISTERS
  reg wb_first_reg;
  reg wbuf_valid_reg;
  reg [WI-1:0] wbuf_slot_reg;
  reg wbuf_merge_reg;
  reg wbuf_lost_reg;
  reg wdone_valid_reg;
  reg [`KMC_PORT_W-1:0] wdone_port_reg;
  reg [`KMC_TAG_W-1:0] wdone_tag_reg;
  reg fwd_pend_valid_reg;  // forward decided in G, checked in G + 1
  reg [WI-1:0] fwd_pend_slot_reg;
  reg [RI-1:0] fwd_pend_entry_reg;
  reg [CTAG_W-1:0] fwd_pend_ctag_reg;
  reg fwd_valid_reg;
  reg [WI-1:0] fwd_slot_reg;
  reg [RI-1:0] fwd_entry_reg;
  reg [CTAG_W-1:0] fwd_ctag_reg;
  reg fill_pick_valid_reg;
  reg [CIDX_W-1:0] fill_pick_index_reg;
  wire [RI:0] rd_free_reg;
  wire [WI:0] wr_free_reg;
  wire [RI:0] rd_count_reg;
  wire [WI:0] wr_count_reg;
  reg rd_wait_wr_reg;
  reg wr_wait_rd_reg;
  reg [NB-1:0] bank_busy_reg;
  reg [CAP_STEP_W-1:0] cap_prescale_reg;
  reg [CAP_CNT_W-1:0] rd_cap_threshold_reg;
  reg [CAP_CNT_W-1:0] wr_cap_threshold_reg;
  reg rd_cap_enable_reg;
  reg wr_cap_enable_reg;
  reg pin_wr_valid_reg;
  reg [CIDX_W-1:0] pin_wr_index_reg;
  reg pin_drop_valid_reg;
  reg [CIDX_W-1:0] pin_drop_index_reg;
  reg [1:0] iss_rd_kind_reg;
  reg [CIDX_W-1:0] iss_rd_index_reg;
  reg [RANK_W-1:0] iss_rd_rank_reg;
  reg [BANK_W-1:0] iss_rd_bank_reg;
  reg [ROW_W-1:0] iss_rd_row_reg;
  reg [LCOL_W-1:0] iss_rd_lcol_reg;
  reg iss_wr_ecc_reg;
  reg [CIDX_W-1:0] iss_wr_index_reg;
  reg [2:0] iss_wr_sub_reg;
  reg [WI-1:0] iss_rd_target_reg;
  reg rmw_req_valid_reg;
  reg [WI-1:0] rmw_req_slot_reg;
  reg [CIDX_W-1:0] rmw_req_index_reg;
  reg [RANK_W-1:0] rmw_req_rank_reg;
  reg [BANK_W-1:0] rmw_req_bank_reg;
  reg [ROW_W-1:0] rmw_req_row_reg;
  reg [LCOL_W-1:0] rmw_req_lcol_reg;
  reg [`KMC_RESP_W-1:0] wdone_resp_reg;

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
  wire [WRQ-1:0] int_target_select = {{(WRQ - 1) {1'b0}}, 1'b1} << int_target;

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
  wire fill_picked_last = fill_pick_valid_reg && fill_pick_index_reg == ins_cidx;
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

  // B RESPONSES
  // A plain write is done in G + 1. The B of a read-modify-write write goes
  // once its merge is done, in a cycle without a plain one, lowest entry
  // first. With none pending, entry 0 is selected.
  wire wdone_now = ins_port_write & ~ins_rmw;
  wire [WRQ-1:0] bsend_first = lowest_wr(wr_bsend_reg);
  wire [WRQ-1:0] bsend_select = {bsend_first[WRQ-1:1], bsend_first[0] | ~|wr_bsend_reg};
  wire bsend_fire = ~wdone_now & |wr_bsend_reg;

  // HAZARD COMPARE
  // At most one unissued write per line is not superseded. An entry whose
  // pick is in the pick register now counts as issued. Because there is at
  // most one candidate, what it allows is found per entry from registers
  // before the line compare, and the compare result only passes through one
  // OR across the CAM.
  wire [WRQ-1:0] wr_open_line = wr_valid_reg & ~wr_issued_reg & ~wr_superseded_reg;
  wire [WRQ-1:0] wr_cand = wr_open_line & wr_match & ~wr_picked & ~wr_retire;
  wire [WRQ-1:0] wr_fwd_source = wr_full_reg & ~wr_merging;
  wire [WRQ-1:0] wr_merge_target = ~wr_held & ~wr_internal_reg & ~wr_merge_full & ~({WRQ{ecc_on}} & wr_rmw_reg);
  wire cand_any = |wr_cand;
  wire cand_fwd = |(wr_cand & wr_fwd_source);
  wire cand_merge = |(wr_cand & wr_merge_target);
  // Kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire cand_full = |(wr_cand & wr_full_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WI-1:0] cand_slot;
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
  wire race_lost = pm_valid_reg & wr_pick_valid & (col_pick_index[WI-1:0] == pm_target_reg);
  wire pm_commit = pm_valid_reg & ~race_lost;
  wire [WI-1:0] pm_slot = race_lost ? pm_new_reg : pm_target_reg;
  wire pm_line_match = pm_valid_reg && (pm_rank_reg == ins_rank) && (pm_bank_reg == ins_bank) &&
        (pm_row_reg == ins_row) && (pm_lcol_reg == ins_lcol);

  // FORWARD RESOLUTION
  // A forward decided in G is checked against the pick register in G + 1 in
  // the same way. A source picked in G reaches DRAM ahead of the read, so the
  // read is kept as a plain DRAM read, the hold is dropped and no fwd_valid
  // is sent. The survivor goes out in G + 2 from a register.
  wire fwd_cancel = fwd_pend_valid_reg & wr_pick_valid & (col_pick_index[WI-1:0] == fwd_pend_slot_reg);
  wire [RDQ-1:0] rd_fwd_cancel = fwd_cancel ? ({{(RDQ - 1) {1'b0}}, 1'b1} << fwd_pend_entry_reg) : {RDQ{1'b0}};
  wire [WRQ-1:0] wr_hold_cancel = fwd_cancel ? wr_picked : {WRQ{1'b0}};

  // READ DECISION
  // A merge-pending source is not forwarded because its merged bytes may
  // not be in the buffer yet. The read waits for the pick instead.
  wire rd_do_fwd = ~pm_line_match & cand_fwd & ~(ins_internal & ecc_on);
  wire rd_do_wait = pm_line_match | (cand_any & ~rd_do_fwd);
  wire [WI-1:0] rd_wait_slot_new = pm_line_match ? pm_slot : cand_slot;

  // A read-modify-write read waits only for the older write its own entry
  // is ordered behind
  wire rmw_waw = rmw_waw_reg & ~(wr_pick_valid & (col_pick_index[WI-1:0] == rmw_waw_slot)) &
        ~(retire_now & (rmw_done_slot == rmw_waw_slot));
  wire rd_wait_all = ins_is_rmw ? rmw_waw : rd_do_wait;
  wire [WI-1:0] rd_wait_slot_all = ins_is_rmw ? rmw_waw_slot : rd_wait_slot_new;

  // WRITE DECISION
  wire wr_do_merge = ~ins_internal & ~ins_rmw & cand_merge;
  wire wr_do_waw = cand_any & ~wr_do_merge;
  // Each entry finds its own hold or merge from its own flags, because at
  // most one entry is a candidate. This keeps the OR across the CAM out of
  // the ready bits.
  wire [WRQ-1:0] wr_hold_add = wr_cand & wr_fwd_source &
      {WRQ{ins_read & ~pm_line_match & ~(ins_internal & ecc_on)}};
  wire [WRQ-1:0] wr_merge_add = wr_cand & wr_merge_target & {WRQ{ins_write & ~ins_internal & ~ins_rmw}};
  wire [RDQ-1:0] war_new = rd_valid_reg & rd_match & ~rd_fwd_live & ~rd_picked;

  // FREE ENTRY SELECT
  // The lowest free entry of each range comes from a prefix OR, a few gate
  // levels deep, instead of a priority chain across the CAM. With no entry
  // free, entry 0 is selected as before.
  wire [RDQ-1:0] rd_open_first = lowest_rd(~rd_valid_reg & RD_OPEN_MASK);
  wire [RDQ-1:0] rd_res_first = lowest_rd(~rd_valid_reg & ~RD_OPEN_MASK);
  wire [WRQ-1:0] wr_open_first = lowest_wr(~wr_valid_reg & WR_OPEN_MASK);
  wire [WRQ-1:0] wr_res_first = lowest_wr(~wr_valid_reg & ~WR_OPEN_MASK);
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
  // The fill still waits for an unissued write-back of its check-byte line.
  wire [LCOL_W-1:0] fill_lcol = {3'b111, ins_lcol[LCOL_W-1:3]};
  wire [WRQ-1:0] fill_cand = wr_valid_reg & wr_match_fill & ~wr_issued_reg & ~wr_picked & ~wr_superseded_reg &
        ~wr_retire;
  reg [WI-1:0] fill_cand_slot;
  always @(*) begin
    fill_cand_slot = {WI{1'b0}};
    for (j = 0; j < WRQ; j = j + 1) begin
      if (fill_cand[j]) fill_cand_slot = fill_cand_slot | j[WI-1:0];
    end
  end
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
  // bank_open covers the commands placed before this cycle, and the row
  // pick register is overlaid for the one placed now.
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

  kmc_cmdq_hit #(
      .DEPTH(2)
  ) u_ins_hit (
      .hit      ({pm_hit_reg, ins_bank_hit}),
      .rank     ({pm_rank_reg, ins_rank}),
      .bank     ({pm_bank_reg, ins_bank}),
      .row      ({pm_row_reg, ins_row}),
      .cmd_valid(row_cmd_valid),
      .cmd_type (row_cmd_type),
      .cmd_rank (row_cmd_rank),
      .cmd_bank (row_cmd_bank),
      .cmd_row  (row_cmd_row),
      .hit_next ({pm_hit_now, ins_hit})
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
      .rd_wait_any    (rd_wait_any),
      .bank_live      (rd_bank_live),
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
      .hold_drop        (wr_hold_drop | wr_hold_cancel),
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
      .bsend_take       (bsend_select & {WRQ{bsend_fire}}),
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
      .wr_valid_next    (wr_valid_next),
      .wr_war_any       (wr_war_any),
      .bank_live        (wr_bank_live),
      .pick_select      (wr_pick_select),
      .pick_ecc         (wr_pick_ecc),
      .pick_cidx        (wr_pick_cidx),
      .pick_sub         (wr_pick_sub),
      .bsend_select     (bsend_select),
      .bsend_port       (bsend_port),
      .bsend_tag        (bsend_tag),
      .bsend_poison     (bsend_poison),
      .target_select    (int_target_select),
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

  // BANK BUSY
  wire [NB-1:0] bank_busy_next = rd_bank_live | wr_bank_live | (ins_rb_select & {NB{ins_valid}}) |
        (({{(NB - 1) {1'b0}}, 1'b1} << {pm_rank_reg, pm_bank_reg}) & {NB{race_lost}});

  // MERGE AND OUTPUT REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      pm_valid_reg        <= 1'b0;
      wb_first_reg        <= 1'b0;
      wbuf_valid_reg      <= 1'b0;
      wbuf_lost_reg       <= 1'b0;
      wdone_valid_reg     <= 1'b0;
      fwd_pend_valid_reg  <= 1'b0;
      fwd_valid_reg       <= 1'b0;
      fill_pick_valid_reg <= 1'b0;
      rd_wait_wr_reg      <= 1'b0;
      wr_wait_rd_reg      <= 1'b0;
      bank_busy_reg       <= {NB{1'b0}};
      pin_wr_valid_reg    <= 1'b0;
      pin_drop_valid_reg  <= 1'b0;
      rmw_req_valid_reg   <= 1'b0;
      iss_rd_kind_reg     <= KIND_PLAIN;
      iss_wr_ecc_reg      <= 1'b0;
    end else begin
      pin_wr_valid_reg <= ecc_on & ins_port_write;
      pin_drop_valid_reg <= pin_wr_valid_reg & pm_commit;
      iss_rd_kind_reg <= pick_read ? rd_pick_kind : KIND_PLAIN;
      iss_wr_ecc_reg <= pick_write & wr_pick_ecc;
      pm_valid_reg <= ins_write & wr_do_merge;
      wb_first_reg <= ins_port_write;
      wbuf_valid_reg <= ins_port_write | wb_first_reg;
      wbuf_lost_reg <= race_lost;
      wdone_valid_reg <= wdone_now | bsend_fire;
      rmw_req_valid_reg <= ins_rmw;
      fwd_pend_valid_reg <= ins_read & rd_do_fwd;
      fwd_valid_reg <= fwd_pend_valid_reg & ~fwd_cancel;
      fill_pick_valid_reg <= fill_pick_now;
      rd_wait_wr_reg <= rd_wait_any | (ins_read & rd_wait_all) | (fill_companion & |fill_cand);
      wr_wait_rd_reg      <= wr_war_any | (wr_ins_alloc & (|war_new)) | (race_lost & (|(pm_war_reg & ~rd_picked)));
      bank_busy_reg <= bank_busy_next;
    end
    pm_target_reg <= cand_slot;
    pm_new_reg <= wr_open_index;
    pm_rank_reg <= ins_rank;
    pm_bank_reg <= ins_bank;
    pm_row_reg <= ins_row;
    pm_lcol_reg <= ins_lcol;
    pm_mask_reg <= ins_mask;
    pm_urgent_reg <= ins_req[`KMC_REQ_URGENT];
    pm_hit_reg <= ins_hit;
    pm_war_reg <= war_new;
    pm_cidx_reg <= ecc_index;
    wbuf_slot_reg       <= ins_port_write ? (wr_do_merge ? cand_slot : wr_open_index) :
        race_lost ? pm_new_reg : wbuf_slot_reg;
    wbuf_merge_reg <= ins_port_write ? wr_do_merge : wbuf_merge_reg & ~race_lost;
    wdone_port_reg <= wdone_now ? ins_port : bsend_port;
    wdone_tag_reg <= wdone_now ? ins_req[`KMC_REQ_TAG] : bsend_tag;
    wdone_resp_reg <= (~wdone_now & bsend_poison) ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
    rmw_req_slot_reg <= wr_open_index;
    rmw_req_index_reg <= ecc_index;
    rmw_req_rank_reg <= ins_rank;
    rmw_req_bank_reg <= ins_bank;
    rmw_req_row_reg <= ins_row;
    rmw_req_lcol_reg <= ins_lcol;
    fwd_pend_slot_reg <= cand_slot;
    fwd_pend_entry_reg <= rd_alloc_index;
    fwd_pend_ctag_reg <= ins_ctag;
    fwd_slot_reg <= fwd_pend_slot_reg;
    fwd_entry_reg <= fwd_pend_entry_reg;
    fwd_ctag_reg <= fwd_pend_ctag_reg;
    fill_pick_index_reg <= rd_pick_cidx;
    pin_wr_index_reg <= ecc_index;
    pin_drop_index_reg <= pin_wr_index_reg;
    iss_rd_index_reg <= rd_pick_cidx;
    iss_rd_rank_reg <= rd_pick_rank;
    iss_rd_bank_reg <= rd_pick_bank;
    iss_rd_row_reg <= rd_pick_row;
    iss_rd_lcol_reg <= rd_pick_lcol;
    iss_wr_index_reg <= wr_pick_cidx;
    iss_wr_sub_reg <= wr_pick_sub;
    iss_rd_target_reg <= rd_pick_target;
  end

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
      .live_next    (wr_valid_next),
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
  assign wdone_valid = wdone_valid_reg;
  assign wdone_port = wdone_port_reg;
  assign wdone_tag = wdone_tag_reg;
  assign wdone_resp = wdone_resp_reg;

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

  // The first beat goes out with the merge decided in G. When the pick
  // register of G + 1 takes the target, wbuf_lost in G + 2 moves that beat
  // to the slot of the second beat, unmerged.
  assign wbuf_valid = wbuf_valid_reg;
  assign wbuf_slot = wbuf_slot_reg;
  assign wbuf_merge = wbuf_merge_reg;
  assign wbuf_lost = wbuf_lost_reg;

  assign fwd_valid = fwd_valid_reg;
  assign fwd_slot = fwd_slot_reg;
  assign fwd_entry = fwd_entry_reg;
  assign fwd_ctag = fwd_ctag_reg;

  // ECC SIDE INFORMATION
  assign int_slot = int_alloc_index;
  assign ecc_fill_taken = fill_companion;
  assign fill_pick_valid = fill_pick_valid_reg;
  assign fill_pick_index = fill_pick_index_reg;
  // Every port write pins its check-byte line in G + 1, a merging one too,
  // because the merge may still lose the race and need its own entry. The
  // spare pin of a merge that commits is given back in G + 2. The pins then
  // come from registers only, and a write that lost its merge holds its line
  // from the same cycle as any other write.
  assign pin_wr_valid = pin_wr_valid_reg;
  assign pin_wr_index = pin_wr_index_reg;
  assign pin_drop_valid = pin_drop_valid_reg;
  assign pin_drop_index = pin_drop_index_reg;
  assign unpin_fwd_valid = rd_fwd_free & (fwd_done_kind == KIND_DATA);
  assign unpin_fwd_index = fwd_done_cidx;
  assign rd_issue_kind = iss_rd_kind_reg;
  assign rd_issue_index = iss_rd_index_reg;
  assign rd_issue_rank = iss_rd_rank_reg;
  assign rd_issue_bank = iss_rd_bank_reg;
  assign rd_issue_row = iss_rd_row_reg;
  assign rd_issue_lcol = iss_rd_lcol_reg;
  assign wr_issue_ecc = iss_wr_ecc_reg;
  assign wr_issue_index = iss_wr_index_reg;
  assign wr_issue_sub = iss_wr_sub_reg;
  assign rd_issue_target = iss_rd_target_reg;
  assign rmw_req_valid = rmw_req_valid_reg;
  assign rmw_req_slot = rmw_req_slot_reg;
  assign rmw_req_index = rmw_req_index_reg;
  assign rmw_req_rank = rmw_req_rank_reg;
  assign rmw_req_bank = rmw_req_bank_reg;
  assign rmw_req_row = rmw_req_row_reg;
  assign rmw_req_lcol = rmw_req_lcol_reg;

endmodule
