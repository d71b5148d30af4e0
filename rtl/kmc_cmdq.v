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
  localparam HOLD_W = RI + 1;  // one hold per read entry at most
  localparam MERGE_W = 2;
  localparam CAP_CNT_W = 13;
  localparam CAP_STEP_W = 4;  // age-cap counters tick every 16 cycles
  localparam CAP_OFFSET = 2;
  localparam PAIR_W = BANK_W - 1;

  // Read kinds, also the encoding of rd_issue_kind
  localparam [1:0] KIND_PLAIN = 2'd0;
  localparam [1:0] KIND_DATA = 2'd1;  // port read decoded with ECC
  localparam [1:0] KIND_FILL = 2'd2;  // check-byte line read
  localparam [1:0] KIND_RMW = 2'd3;  // data read merged under its own write entry
  localparam [1:0] KIND_WRITE_BACK = 2'd0;  // internal write of check bytes
  localparam [1:0] KIND_SCRUB_WB = 2'd1;  // internal write filled by a scrub read

  // ROW-HIT UPDATE BY ONE ROW PICK
  function row_hit_update;
    input hit;
    input [RANK_W-1:0] rank;
    input [BANK_W-1:0] bank;
    input [ROW_W-1:0] row;
    input cmd_valid;
    input [`KMC_CMD_W-1:0] cmd_type;
    input [RANK_W-1:0] cmd_rank;
    input [BANK_W-1:0] cmd_bank;
    input [ROW_W-1:0] cmd_row;
    reg same_rank;
    reg same_bank;
    reg same_pair;
    begin
      same_rank = cmd_rank == rank;
      same_bank = same_rank && (cmd_bank == bank);
      same_pair = same_rank && (cmd_bank[PAIR_W-1:0] == bank[PAIR_W-1:0]);
      row_hit_update = hit;
      if (cmd_valid) begin
        case (cmd_type)
          `KMC_CMD_ACT: if (same_bank) row_hit_update = cmd_row == row;
          `KMC_CMD_PRE, `KMC_CMD_REFPB: if (same_bank) row_hit_update = 1'b0;
          `KMC_CMD_REFP2B: if (same_pair) row_hit_update = 1'b0;
          `KMC_CMD_PREA, `KMC_CMD_REFAB, `KMC_CMD_SRE: if (same_rank) row_hit_update = 1'b0;
          default: row_hit_update = hit;
        endcase
      end
    end
  endfunction

  // READ CAM
  reg     [        RDQ-1:0] rd_valid_reg;
  reg     [        RDQ-1:0] rd_ready_reg;
  reg     [        RDQ-1:0] rd_fwd_reg;  // served from a write entry, never ready
  reg     [        RDQ-1:0] rd_wait_reg;  // waits until a write entry is picked
  reg     [     RDQ*WI-1:0] rd_wait_slot_reg;
  reg     [        RDQ-1:0] rd_hit_reg;
  reg     [        RDQ-1:0] rd_urgent_reg;
  reg     [ RDQ*RANK_W-1:0] rd_rank_reg;
  reg     [ RDQ*BANK_W-1:0] rd_bank_reg;
  reg     [  RDQ*ROW_W-1:0] rd_row_reg;
  reg     [ RDQ*LCOL_W-1:0] rd_lcol_reg;
  reg     [ RDQ*CTAG_W-1:0] rd_ctag_reg;
  reg     [      RDQ*2-1:0] rd_kind_reg;
  reg     [        RDQ-1:0] rd_fill_wait_reg;  // waits for the pick of its check-byte fill
  reg     [ RDQ*CIDX_W-1:0] rd_cidx_reg;
  reg     [     RDQ*WI-1:0] rd_target_reg;

  // WRITE CAM
  reg     [        WRQ-1:0] wr_valid_reg;
  reg     [        WRQ-1:0] wr_ready_reg;
  reg     [        WRQ-1:0] wr_issued_reg;
  reg     [        WRQ-1:0] wr_written_reg;  // data read for the PHY
  reg     [        WRQ-1:0] wr_superseded_reg;  // a newer write to the line took its own entry
  reg     [        WRQ-1:0] wr_internal_reg;
  reg     [        WRQ-1:0] wr_waw_reg;
  reg     [     WRQ*WI-1:0] wr_waw_slot_reg;
  reg     [WRQ*MERGE_W-1:0] wr_merges_reg;
  reg     [ WRQ*HOLD_W-1:0] wr_holds_reg;
  reg     [    WRQ*RDQ-1:0] wr_war_reg;  // older reads of the line still queued
  reg     [ WRQ*MASK_W-1:0] wr_mask_reg;
  reg     [        WRQ-1:0] wr_full_reg;
  reg     [        WRQ-1:0] wr_hit_reg;
  reg     [        WRQ-1:0] wr_urgent_reg;
  reg     [ WRQ*RANK_W-1:0] wr_rank_reg;
  reg     [ WRQ*BANK_W-1:0] wr_bank_reg;
  reg     [  WRQ*ROW_W-1:0] wr_row_reg;
  reg     [ WRQ*LCOL_W-1:0] wr_lcol_reg;
  reg     [        WRQ-1:0] wr_ecc_reg;  // new check bytes go to the cache at issue
  reg     [        WRQ-1:0] wr_nodata_reg;  // internal write data not yet in its slot
  reg     [ WRQ*CIDX_W-1:0] wr_cidx_reg;
  reg     [        WRQ-1:0] wr_rmw_reg;  // read-modify-write data not merged yet
  reg     [        WRQ-1:0] wr_bsend_reg;  // B of a read-modify-write write still to send
  reg     [        WRQ-1:0] wr_bpoison_reg;
  reg     [ WRQ*`KMC_PORT_W-1:0] wr_port_reg;
  reg     [ WRQ*`KMC_TAG_W-1:0] wr_tag_reg;

  // MERGE AWAITING THE PICK CHECK OF G + 1
  reg                       pm_valid_reg;
  reg     [         WI-1:0] pm_target_reg;
  reg     [         WI-1:0] pm_new_reg;
  reg     [     RANK_W-1:0] pm_rank_reg;
  reg     [     BANK_W-1:0] pm_bank_reg;
  reg     [      ROW_W-1:0] pm_row_reg;
  reg     [     LCOL_W-1:0] pm_lcol_reg;
  reg     [     MASK_W-1:0] pm_mask_reg;
  reg                       pm_urgent_reg;
  reg                       pm_hit_reg;
  reg     [        RDQ-1:0] pm_war_reg;
  reg     [     CIDX_W-1:0] pm_cidx_reg;

  // OUTPUT REGISTERS
  reg                       wb_first_valid_reg;
  reg     [         WI-1:0] wb_first_slot_reg;
  reg                       wb_first_merge_reg;
  reg                       wb_second_valid_reg;
  reg     [         WI-1:0] wb_second_slot_reg;
  reg                       wb_second_merge_reg;
  reg                       wdone_valid_reg;
  reg     [`KMC_PORT_W-1:0] wdone_port_reg;
  reg     [ `KMC_TAG_W-1:0] wdone_tag_reg;
  reg                       fwd_valid_reg;
  reg     [         WI-1:0] fwd_slot_reg;
  reg     [         RI-1:0] fwd_entry_reg;
  reg     [     CTAG_W-1:0] fwd_ctag_reg;
  reg     [           RI:0] rd_free_reg;
  reg     [           WI:0] wr_free_reg;
  reg     [           RI:0] rd_count_reg;
  reg     [           WI:0] wr_count_reg;
  reg                       rd_wait_wr_reg;
  reg                       wr_wait_rd_reg;
  reg     [         NB-1:0] bank_busy_reg;
  reg     [ CAP_STEP_W-1:0] cap_prescale_reg;
  reg     [  CAP_CNT_W-1:0] rd_cap_threshold_reg;
  reg     [  CAP_CNT_W-1:0] wr_cap_threshold_reg;
  reg                       rd_cap_enable_reg;
  reg                       wr_cap_enable_reg;
  reg                       pin_wr_valid_reg;
  reg     [     CIDX_W-1:0] pin_wr_index_reg;
  reg     [            1:0] iss_rd_kind_reg;
  reg     [     CIDX_W-1:0] iss_rd_index_reg;
  reg     [     RANK_W-1:0] iss_rd_rank_reg;
  reg     [     BANK_W-1:0] iss_rd_bank_reg;
  reg     [      ROW_W-1:0] iss_rd_row_reg;
  reg     [     LCOL_W-1:0] iss_rd_lcol_reg;
  reg                       iss_wr_ecc_reg;
  reg     [     CIDX_W-1:0] iss_wr_index_reg;
  reg     [            2:0] iss_wr_sub_reg;
  reg     [         WI-1:0] iss_rd_target_reg;
  reg                       rmw_req_valid_reg;
  reg     [         WI-1:0] rmw_req_slot_reg;
  reg     [     CIDX_W-1:0] rmw_req_index_reg;
  reg     [     RANK_W-1:0] rmw_req_rank_reg;
  reg     [     BANK_W-1:0] rmw_req_bank_reg;
  reg     [      ROW_W-1:0] rmw_req_row_reg;
  reg     [     LCOL_W-1:0] rmw_req_lcol_reg;
  reg     [`KMC_RESP_W-1:0] wdone_resp_reg;

  integer                   i;
  integer                   j;

  // INSERT SELECT
  // The arbiter's grant goes first. The internal port inserts only in a
  // cycle without a grant, and an internal write also waits out a merge
  // still being resolved.
  wire                      rd_res_avail;
  wire                      wr_res_avail;
  wire                      int_is_write = int_req[`KMC_REQ_WRITE];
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
  wire pick_read = col_pick_valid & ~col_pick_write;
  wire pick_write = col_pick_valid & col_pick_write;
  wire [RDQ-1:0] rd_picked = pick_read ? ({{(RDQ - 1) {1'b0}}, 1'b1} << col_pick_index) : {RDQ{1'b0}};
  wire [WRQ-1:0] wr_picked = pick_write ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << col_pick_index[WI-1:0]) : {WRQ{1'b0}};
  wire [RDQ-1:0] rd_fwd_done = fwd_done_valid ?
        ({{(RDQ - 1) {1'b0}}, 1'b1} << fwd_done_entry) : {RDQ{1'b0}};
  wire [WRQ-1:0] wr_hold_drop = fwd_done_valid ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << fwd_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_merge_done = merge_done_valid ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << merge_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_data_done = wr_done_valid ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << wr_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_int_done = int_done_valid ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << int_done_slot) : {WRQ{1'b0}};
  wire [WRQ-1:0] wr_rmw_done = rmw_done_valid ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << rmw_done_slot) : {WRQ{1'b0}};

  // RETIRE
  // An internal write whose read-modify-write ends with poison set is a
  // scrub write-back that must not be written. It leaves the queue in that
  // cycle without a command, and whatever waited for its pick stops waiting.
  wire retire_now = rmw_done_valid & rmw_done_poison & wr_internal_reg[rmw_done_slot] &
        wr_valid_reg[rmw_done_slot];
  wire [WRQ-1:0] wr_retire = retire_now ? wr_rmw_done : {WRQ{1'b0}};


  // FILL PICK
  // Reads that wait on a check-byte fill may go once the fill is picked,
  // because the PHY returns data in command order.
  wire fill_pick_now = pick_read & (rd_kind_reg[col_pick_index*2+:2] == KIND_FILL);
  wire [CIDX_W-1:0] fill_pick_cidx = rd_cidx_reg[col_pick_index*CIDX_W+:CIDX_W];
  wire ins_fill_wait = ecc_on & (ins_internal ? int_wait : ecc_wait) &
        ~(fill_pick_now && fill_pick_cidx == ins_cidx);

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
  // once its merge is done, in a cycle without a plain one.
  wire wdone_now = ins_port_write & ~ins_rmw;
  reg [WI-1:0] bsend_slot;
  always @(*) begin
    bsend_slot = {WI{1'b0}};
    for (j = WRQ - 1; j >= 0; j = j - 1) begin
      if (wr_bsend_reg[j]) bsend_slot = j[WI-1:0];
    end
  end
  wire bsend_fire = ~wdone_now & |wr_bsend_reg;

  // A read-modify-write completes the words the write touched, and words
  // it never wrote stay unwritten
  reg [MASK_W-1:0] rmw_mask;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      rmw_mask[i*8+:8] = {8{|wr_mask_reg[rmw_done_slot*MASK_W+i*8+:8]}};
    end
  end


  // HAZARD COMPARE
  reg [RDQ-1:0] rd_match;
  reg [WRQ-1:0] wr_match;
  reg [WRQ-1:0] wr_held;
  reg [WRQ-1:0] wr_merging;
  reg [WRQ-1:0] wr_merge_full;
  always @(*) begin
    for (i = 0; i < RDQ; i = i + 1) begin
      rd_match[i] = (rd_rank_reg[i*RANK_W+:RANK_W] == ins_rank) &&
                (rd_bank_reg[i*BANK_W+:BANK_W] == ins_bank) &&
                (rd_row_reg[i*ROW_W+:ROW_W] == ins_row) &&
                (rd_lcol_reg[i*LCOL_W+:LCOL_W] == ins_lcol);
    end
    for (j = 0; j < WRQ; j = j + 1) begin
      wr_match[j] = (wr_rank_reg[j*RANK_W+:RANK_W] == ins_rank) &&
                (wr_bank_reg[j*BANK_W+:BANK_W] == ins_bank) &&
                (wr_row_reg[j*ROW_W+:ROW_W] == ins_row) &&
                (wr_lcol_reg[j*LCOL_W+:LCOL_W] == ins_lcol);
      wr_held[j] = |wr_holds_reg[j*HOLD_W+:HOLD_W];
      wr_merging[j] = |wr_merges_reg[j*MERGE_W+:MERGE_W];
      wr_merge_full[j] = &wr_merges_reg[j*MERGE_W+:MERGE_W];
    end
  end

  // At most one unissued write per line is not superseded. An entry whose
  // pick is in the pick register now counts as issued.
  wire [WRQ-1:0] wr_cand = wr_valid_reg & wr_match & ~wr_issued_reg & ~wr_picked & ~wr_superseded_reg &
        ~wr_retire;
  wire cand_any = |wr_cand;
  wire cand_full = |(wr_cand & wr_full_reg);
  wire cand_merging = |(wr_cand & wr_merging);
  wire cand_held = |(wr_cand & wr_held);
  wire cand_internal = |(wr_cand & wr_internal_reg);
  wire cand_merge_full = |(wr_cand & wr_merge_full);
  wire cand_rmw = |(wr_cand & wr_rmw_reg);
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
  wire race_lost = pm_valid_reg & pick_write & (col_pick_index == {{(RI - WI) {1'b0}}, pm_target_reg});
  wire pm_commit = pm_valid_reg & ~race_lost;
  wire [WI-1:0] pm_slot = race_lost ? pm_new_reg : pm_target_reg;
  wire pm_line_match = pm_valid_reg && (pm_rank_reg == ins_rank) && (pm_bank_reg == ins_bank) &&
        (pm_row_reg == ins_row) && (pm_lcol_reg == ins_lcol);

  // FORWARD RESOLUTION
  // A forward decided in G is checked against the pick register in G + 1 in
  // the same way. A source picked in G reaches DRAM ahead of the read, so the
  // read is kept as a plain DRAM read, the hold is dropped and no fwd_valid
  // is sent.
  wire fwd_cancel = fwd_valid_reg & pick_write &
        (col_pick_index == {{(RI - WI) {1'b0}}, fwd_slot_reg});
  wire [RDQ-1:0] rd_fwd_cancel = fwd_cancel ?
        ({{(RDQ - 1) {1'b0}}, 1'b1} << fwd_entry_reg) : {RDQ{1'b0}};
  wire [WRQ-1:0] wr_hold_cancel = fwd_cancel ? wr_picked : {WRQ{1'b0}};
  wire [RDQ-1:0] rd_fwd_live = rd_fwd_reg & ~rd_fwd_cancel;

  // READ DECISION
  // A merge-pending source is not forwarded because its merged bytes may
  // not be in the buffer yet. The read waits for the pick instead.
  wire rd_do_fwd = ~pm_line_match & cand_any & cand_full & ~cand_merging & ~(ins_internal & ecc_on);
  wire rd_do_wait = pm_line_match | (cand_any & ~rd_do_fwd);
  wire [WI-1:0] rd_wait_slot_new = pm_line_match ? pm_slot : cand_slot;

  // A read-modify-write read waits only for the older write its own entry
  // is ordered behind
  wire [WI-1:0] rmw_waw_slot = wr_waw_slot_reg[int_target*WI+:WI];
  wire rmw_waw = wr_waw_reg[int_target] & ~(pick_write & (col_pick_index == {{(RI - WI) {1'b0}}, rmw_waw_slot})) &
        ~(retire_now & (rmw_done_slot == rmw_waw_slot));
  wire rd_wait_all = ins_is_rmw ? rmw_waw : rd_do_wait;
  wire [WI-1:0] rd_wait_slot_all = ins_is_rmw ? rmw_waw_slot : rd_wait_slot_new;

  // WRITE DECISION
  wire wr_do_merge = ~ins_internal & cand_any & ~cand_held & ~cand_internal & ~cand_merge_full &
        ~ins_rmw & ~(ecc_on & cand_rmw);
  wire wr_do_waw = cand_any & ~wr_do_merge;
  wire [RDQ-1:0] war_new = rd_valid_reg & rd_match & ~rd_fwd_live & ~rd_picked;

  // FREE ENTRY SELECT
  reg [RI-1:0] rd_open_index;
  reg [RI-1:0] rd_res_index;
  reg [WI-1:0] wr_open_index;
  reg [WI-1:0] wr_res_index;
  always @(*) begin
    rd_open_index = {RI{1'b0}};
    rd_res_index  = {RI{1'b0}};
    wr_open_index = {WI{1'b0}};
    wr_res_index  = {WI{1'b0}};
    for (i = RDQ - 1; i >= 0; i = i - 1) begin
      if (!rd_valid_reg[i]) begin
        if (i < RD_OPEN) rd_open_index = i[RI-1:0];
        else rd_res_index = i[RI-1:0];
      end
    end
    for (j = WRQ - 1; j >= 0; j = j - 1) begin
      if (!wr_valid_reg[j]) begin
        if (j < WR_OPEN) wr_open_index = j[WI-1:0];
        else wr_res_index = j[WI-1:0];
      end
    end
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
  reg [WRQ-1:0] wr_match_fill;
  always @(*) begin
    for (j = 0; j < WRQ; j = j + 1) begin
      wr_match_fill[j] = (wr_rank_reg[j*RANK_W+:RANK_W] == ins_rank) &&
                (wr_bank_reg[j*BANK_W+:BANK_W] == ins_bank) &&
                (wr_row_reg[j*ROW_W+:ROW_W] == ins_row) &&
                (wr_lcol_reg[j*LCOL_W+:LCOL_W] == fill_lcol);
    end
  end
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
  wire [RDQ-1:0] rd_extra = fill_companion ? ({{(RDQ - 1) {1'b0}}, 1'b1} << rd_res_index) : {RDQ{1'b0}};
  wire [RDQ-1:0] rd_alloc = ins_read ? ({{(RDQ - 1) {1'b0}}, 1'b1} << rd_alloc_index) : {RDQ{1'b0}};
  wire wr_ins_alloc = ins_write & ~wr_do_merge;
  wire [WI-1:0] int_alloc_index = int_use_open ? wr_open_index : wr_res_index;
  wire [WI-1:0] wr_alloc_index = race_lost ? pm_new_reg : ins_internal ? int_alloc_index : wr_open_index;
  wire [WRQ-1:0] wr_alloc = (wr_ins_alloc | race_lost) ?
        ({{(WRQ - 1) {1'b0}}, 1'b1} << wr_alloc_index) : {WRQ{1'b0}};

  // ROW HIT AT INSERT
  // bank_open covers the commands placed before this cycle, and the row
  // pick register is overlaid for the one placed now.
  wire ins_bank_hit = bank_open[ins_rb] && (bank_row[ins_rb*ROW_W+:ROW_W] == ins_row);
  wire ins_hit = row_hit_update(
      ins_bank_hit,
      ins_rank,
      ins_bank,
      ins_row,
      row_cmd_valid,
      row_cmd_type,
      row_cmd_rank,
      row_cmd_bank,
      row_cmd_row
  );
  wire pm_hit_now = row_hit_update(
      pm_hit_reg,
      pm_rank_reg,
      pm_bank_reg,
      pm_row_reg,
      row_cmd_valid,
      row_cmd_type,
      row_cmd_rank,
      row_cmd_bank,
      row_cmd_row
  );

  // READ NEXT STATE
  reg [RDQ-1:0] rd_release;
  reg [RDQ-1:0] rd_valid_next;
  reg [RDQ-1:0] rd_wait_next;
  reg [RDQ-1:0] rd_wait_kept;
  reg [RDQ-1:0] rd_fwd_next;
  reg [RDQ-1:0] rd_ready_next;
  reg [RDQ-1:0] rd_hit_next;
  reg [RDQ-1:0] rd_fill_wait_next;
  always @(*) begin
    for (i = 0; i < RDQ; i = i + 1) begin
      rd_release[i] = rd_valid_reg[i] & (rd_picked[i] | rd_fwd_done[i]);
      rd_wait_kept[i] = rd_valid_reg[i] & ~rd_release[i] & rd_wait_reg[i] &
          ~(pick_write & (col_pick_index == {{(RI - WI) {1'b0}}, rd_wait_slot_reg[i*WI+:WI]})) &
          ~(retire_now & (rmw_done_slot == rd_wait_slot_reg[i*WI+:WI]));
      if (rd_alloc[i]) begin
        rd_valid_next[i] = 1'b1;
        rd_wait_next[i]  = rd_wait_all;
        rd_fwd_next[i]   = rd_do_fwd;
        rd_hit_next[i]   = ins_hit;
        rd_fill_wait_next[i] = ins_fill_wait;
      end else if (rd_extra[i]) begin
        rd_valid_next[i] = 1'b1;
        rd_wait_next[i]  = |fill_cand;
        rd_fwd_next[i]   = 1'b0;
        rd_hit_next[i]   = ins_hit;
        rd_fill_wait_next[i] = 1'b0;
      end else begin
        rd_fill_wait_next[i] = rd_fill_wait_reg[i] &
            ~(fill_pick_now && rd_cidx_reg[i*CIDX_W+:CIDX_W] == fill_pick_cidx);
        rd_valid_next[i] = rd_valid_reg[i] & ~rd_release[i];
        rd_wait_next[i] = rd_wait_kept[i];
        rd_fwd_next[i] = rd_fwd_live[i];
        rd_hit_next[i] = row_hit_update(
          rd_hit_reg[i],
          rd_rank_reg[i*RANK_W+:RANK_W],
          rd_bank_reg[i*BANK_W+:BANK_W],
          rd_row_reg[i*ROW_W+:ROW_W],
          row_cmd_valid,
          row_cmd_type,
          row_cmd_rank,
          row_cmd_bank,
          row_cmd_row
        );
      end
      rd_ready_next[i] = rd_valid_next[i] & ~rd_wait_next[i] & ~rd_fwd_next[i] & ~rd_fill_wait_next[i];
    end
  end

  // WRITE NEXT STATE
  reg [        WRQ-1:0] wr_hold_add;
  reg [        WRQ-1:0] wr_merge_add;
  reg [ WRQ*HOLD_W-1:0] wr_holds_next;
  reg [        WRQ-1:0] wr_written_next;
  reg [        WRQ-1:0] wr_release;
  reg [        WRQ-1:0] wr_valid_next;
  reg [        WRQ-1:0] wr_issued_next;
  reg [WRQ*MERGE_W-1:0] wr_merges_next;
  reg [        WRQ-1:0] wr_waw_next;
  reg [    WRQ*RDQ-1:0] wr_war_next;
  reg [        WRQ-1:0] wr_ready_next;
  reg [        WRQ-1:0] wr_hit_next;
  reg [        WRQ-1:0] wr_war_any_next;
  reg [        WRQ-1:0] wr_war_kept;
  reg [        WRQ-1:0] wr_nodata_next;
  reg [        WRQ-1:0] wr_rmw_next;
  reg [        WRQ-1:0] wr_bsend_next;
  reg [     HOLD_W-1:0] holds_tmp;
  reg [    MERGE_W-1:0] merges_tmp;
  always @(*) begin
    for (j = 0; j < WRQ; j = j + 1) begin
      wr_hold_add[j] = ins_read & rd_do_fwd & wr_cand[j];
      wr_merge_add[j] = ins_write & wr_do_merge & wr_cand[j];
      holds_tmp = wr_holds_reg[j*HOLD_W+:HOLD_W] + {{(HOLD_W - 1) {1'b0}}, wr_hold_add[j]} -
                {{(HOLD_W - 1) {1'b0}}, wr_hold_drop[j] | wr_hold_cancel[j]};
      merges_tmp = wr_merges_reg[j*MERGE_W+:MERGE_W] + {{(MERGE_W - 1) {1'b0}}, wr_merge_add[j]} -
                {{(MERGE_W - 1) {1'b0}}, wr_merge_done[j]} -
                {{(MERGE_W - 1) {1'b0}}, (race_lost && (pm_target_reg == j[WI-1:0]))};
      wr_written_next[j] = wr_written_reg[j] | wr_data_done[j];
      wr_release[j] = wr_valid_reg[j] & ((wr_written_next[j] & ~|holds_tmp & ~wr_bsend_reg[j]) | wr_retire[j]);
      if (wr_alloc[j]) begin
        wr_valid_next[j] = 1'b1;
        wr_issued_next[j] = 1'b0;
        wr_waw_next[j] = ~race_lost & wr_do_waw;
        wr_war_next[j*RDQ+:RDQ] = race_lost ? (pm_war_reg & ~rd_picked) : war_new;
        wr_hit_next[j] = race_lost ? pm_hit_now : ins_hit;
        wr_holds_next[j*HOLD_W+:HOLD_W] = {HOLD_W{1'b0}};
        wr_merges_next[j*MERGE_W+:MERGE_W] = {MERGE_W{1'b0}};
        wr_nodata_next[j] = ~race_lost & ins_internal & ecc_on & ~ins_scrub_wb;
        wr_rmw_next[j] = ~race_lost & (ins_rmw | ins_scrub_wb);
        wr_bsend_next[j] = 1'b0;
      end else begin
        wr_nodata_next[j] = wr_nodata_reg[j] & ~wr_int_done[j];
        wr_rmw_next[j] = wr_rmw_reg[j] & ~wr_rmw_done[j];
        wr_bsend_next[j] = (wr_bsend_reg[j] & ~(bsend_fire && bsend_slot == j[WI-1:0])) |
            (wr_rmw_done[j] & ~wr_internal_reg[j]);
        wr_valid_next[j] = wr_valid_reg[j] & ~wr_release[j];
        wr_issued_next[j] = wr_issued_reg[j] | wr_picked[j];
        wr_waw_next[j] = wr_waw_reg[j] &
                    ~(pick_write & (col_pick_index == {{(RI - WI) {1'b0}}, wr_waw_slot_reg[j*WI+:WI]})) &
                    ~(retire_now & (rmw_done_slot == wr_waw_slot_reg[j*WI+:WI]));
        wr_war_next[j*RDQ+:RDQ] = wr_war_reg[j*RDQ+:RDQ] & ~rd_picked;
        wr_hit_next[j] = row_hit_update(
          wr_hit_reg[j],
          wr_rank_reg[j*RANK_W+:RANK_W],
          wr_bank_reg[j*BANK_W+:BANK_W],
          wr_row_reg[j*ROW_W+:ROW_W],
          row_cmd_valid,
          row_cmd_type,
          row_cmd_rank,
          row_cmd_bank,
          row_cmd_row
        );
        wr_holds_next[j*HOLD_W+:HOLD_W] = holds_tmp;
        wr_merges_next[j*MERGE_W+:MERGE_W] = merges_tmp;
      end
      wr_war_any_next[j] = |wr_war_next[j*RDQ+:RDQ];
      wr_war_kept[j] = wr_valid_reg[j] & ~wr_release[j] & ~wr_issued_next[j] &
          (|(wr_war_reg[j*RDQ+:RDQ] & ~rd_picked));
      wr_ready_next[j] = wr_valid_next[j] & ~wr_issued_next[j] & ~wr_waw_next[j] &
                ~wr_war_any_next[j] & ~|wr_merges_next[j*MERGE_W+:MERGE_W] &
                ~|wr_holds_next[j*HOLD_W+:HOLD_W] & ~wr_nodata_next[j] & ~wr_rmw_next[j];
    end
  end

  // OCCUPANCY
  wire rd_pick_free = pick_read & rd_valid_reg[col_pick_index];
  wire rd_fwd_free = fwd_done_valid & rd_valid_reg[fwd_done_entry];
  wire wr_done_free = wr_done_valid & wr_release[wr_done_slot];
  wire wr_hold_free = fwd_done_valid & wr_release[fwd_done_slot] &
        ~(wr_done_valid & (wr_done_slot == fwd_done_slot));
  wire rd_pick_open = {1'b0, col_pick_index} < RD_OPEN[RI:0];
  wire rd_fwd_open = {1'b0, fwd_done_entry} < RD_OPEN[RI:0];
  wire wr_done_open = {1'b0, wr_done_slot} < WR_OPEN[WI:0];
  wire retire_open = {1'b0, rmw_done_slot} < WR_OPEN[WI:0];
  wire wr_hold_open = {1'b0, fwd_done_slot} < WR_OPEN[WI:0];

  // A granted write holds a credit from G even when it merges, and gives
  // it back once the merge is confirmed in G + 1.
  wire [RI:0] rd_free_next = rd_free_reg - {{RI{1'b0}}, ins_read & ~ins_internal} +
        {{RI{1'b0}}, rd_pick_free & rd_pick_open} + {{RI{1'b0}}, rd_fwd_free & rd_fwd_open};
  wire [WI:0] wr_free_next = wr_free_reg - {{WI{1'b0}}, ins_port_write} + {{WI{1'b0}}, pm_commit} -
        {{WI{1'b0}}, int_fire & int_use_open} + {{WI{1'b0}}, retire_now & retire_open} +
        {{WI{1'b0}}, wr_done_free & wr_done_open} + {{WI{1'b0}}, wr_hold_free & wr_hold_open};
  wire [RI:0] rd_count_next = rd_count_reg + {{RI{1'b0}}, ins_read} + {{RI{1'b0}}, fill_companion} -
        {{RI{1'b0}}, rd_pick_free} -
        {{RI{1'b0}}, rd_fwd_free};
  wire [WI:0] wr_count_next = wr_count_reg + {{WI{1'b0}}, |wr_alloc} - {{WI{1'b0}}, wr_done_free} -
        {{WI{1'b0}}, wr_hold_free} - {{WI{1'b0}}, retire_now};

  // BANK BUSY
  reg [NB-1:0] bank_busy_next;
  always @(*) begin
    bank_busy_next = {NB{1'b0}};
    for (i = 0; i < RDQ; i = i + 1) begin
      if (rd_valid_reg[i] && !rd_release[i]) begin
        bank_busy_next[{rd_rank_reg[i*RANK_W+:RANK_W], rd_bank_reg[i*BANK_W+:BANK_W]}] = 1'b1;
      end
    end
    for (j = 0; j < WRQ; j = j + 1) begin
      if (wr_valid_reg[j] && !wr_release[j]) begin
        bank_busy_next[{wr_rank_reg[j*RANK_W+:RANK_W], wr_bank_reg[j*BANK_W+:BANK_W]}] = 1'b1;
      end
    end
    if (ins_valid) bank_busy_next[ins_rb] = 1'b1;
    if (race_lost) bank_busy_next[{pm_rank_reg, pm_bank_reg}] = 1'b1;
  end

  // READ CAM UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {RDQ{1'b0}};
      rd_ready_reg <= {RDQ{1'b0}};
      rd_fwd_reg   <= {RDQ{1'b0}};
      rd_wait_reg  <= {RDQ{1'b0}};
      rd_fill_wait_reg <= {RDQ{1'b0}};
    end else begin
      rd_valid_reg <= rd_valid_next;
      rd_ready_reg <= rd_ready_next;
      rd_fwd_reg   <= rd_fwd_next;
      rd_wait_reg  <= rd_wait_next;
      rd_fill_wait_reg <= rd_fill_wait_next;
    end
    rd_hit_reg <= rd_hit_next;
    for (i = 0; i < RDQ; i = i + 1) begin
      if (rd_alloc[i]) begin
        rd_wait_slot_reg[i*WI+:WI]    <= rd_wait_slot_all;
        rd_target_reg[i*WI+:WI]       <= int_target;
        rd_urgent_reg[i]              <= ins_req[`KMC_REQ_URGENT];
        rd_rank_reg[i*RANK_W+:RANK_W] <= ins_rank;
        rd_bank_reg[i*BANK_W+:BANK_W] <= ins_bank;
        rd_row_reg[i*ROW_W+:ROW_W]    <= ins_row;
        rd_lcol_reg[i*LCOL_W+:LCOL_W] <= ins_lcol;
        rd_ctag_reg[i*CTAG_W+:CTAG_W] <= ins_ctag;
        rd_kind_reg[i*2+:2]           <= ins_kind;
        rd_cidx_reg[i*CIDX_W+:CIDX_W] <= ins_cidx;
      end else if (rd_extra[i]) begin
        rd_wait_slot_reg[i*WI+:WI]    <= fill_cand_slot;
        rd_urgent_reg[i]              <= ins_req[`KMC_REQ_URGENT];
        rd_rank_reg[i*RANK_W+:RANK_W] <= ins_rank;
        rd_bank_reg[i*BANK_W+:BANK_W] <= ins_bank;
        rd_row_reg[i*ROW_W+:ROW_W]    <= ins_row;
        rd_lcol_reg[i*LCOL_W+:LCOL_W] <= fill_lcol;
        rd_ctag_reg[i*CTAG_W+:CTAG_W] <= {{(CTAG_W - CIDX_W) {1'b0}}, ecc_index};
        rd_kind_reg[i*2+:2]           <= KIND_FILL;
        rd_cidx_reg[i*CIDX_W+:CIDX_W] <= ecc_index;
      end
    end
  end

  // WRITE CAM UPDATE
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
      wr_nodata_reg <= wr_nodata_next;
      wr_rmw_reg    <= wr_rmw_next;
      wr_bsend_reg  <= wr_bsend_next;
      wr_valid_reg  <= wr_valid_next;
      wr_ready_reg  <= wr_ready_next;
      wr_issued_reg <= wr_issued_next;
      wr_waw_reg    <= wr_waw_next;
      wr_merges_reg <= wr_merges_next;
      wr_holds_reg  <= wr_holds_next;
      wr_war_reg    <= wr_war_next;
      for (j = 0; j < WRQ; j = j + 1) begin
        if (wr_alloc[j]) begin
          wr_written_reg[j]    <= 1'b0;
          wr_superseded_reg[j] <= 1'b0;
          wr_internal_reg[j]   <= ~race_lost & ins_internal;
        end else begin
          wr_written_reg[j]    <= wr_written_next[j];
          wr_superseded_reg[j] <= wr_superseded_reg[j] | (ins_write & wr_do_waw & wr_cand[j]);
        end
      end
    end
    wr_hit_reg <= wr_hit_next;
    for (j = 0; j < WRQ; j = j + 1) begin
      if (wr_alloc[j] && race_lost) begin
        wr_waw_slot_reg[j*WI+:WI]     <= {WI{1'b0}};
        wr_mask_reg[j*MASK_W+:MASK_W] <= pm_mask_reg;
        wr_full_reg[j]                <= &pm_mask_reg;
        wr_urgent_reg[j]              <= pm_urgent_reg;
        wr_rank_reg[j*RANK_W+:RANK_W] <= pm_rank_reg;
        wr_bank_reg[j*BANK_W+:BANK_W] <= pm_bank_reg;
        wr_row_reg[j*ROW_W+:ROW_W]    <= pm_row_reg;
        wr_lcol_reg[j*LCOL_W+:LCOL_W] <= pm_lcol_reg;
        wr_ecc_reg[j]                 <= ecc_on;
        wr_cidx_reg[j*CIDX_W+:CIDX_W] <= pm_cidx_reg;
      end else if (wr_alloc[j]) begin
        wr_waw_slot_reg[j*WI+:WI]     <= cand_slot;
        wr_mask_reg[j*MASK_W+:MASK_W] <= ins_mask;
        wr_full_reg[j]                <= &ins_mask;
        wr_urgent_reg[j]              <= ins_req[`KMC_REQ_URGENT];
        wr_rank_reg[j*RANK_W+:RANK_W] <= ins_rank;
        wr_bank_reg[j*BANK_W+:BANK_W] <= ins_bank;
        wr_row_reg[j*ROW_W+:ROW_W]    <= ins_row;
        wr_lcol_reg[j*LCOL_W+:LCOL_W] <= ins_lcol;
        wr_ecc_reg[j]                 <= ecc_on & (~ins_internal | ins_scrub_wb);
        wr_cidx_reg[j*CIDX_W+:CIDX_W] <= ins_cidx;
        wr_port_reg[j*`KMC_PORT_W+:`KMC_PORT_W] <= ins_port;
        wr_tag_reg[j*`KMC_TAG_W+:`KMC_TAG_W] <= ins_req[`KMC_REQ_TAG];
      end else if (wr_rmw_done[j] && wr_internal_reg[j]) begin
        wr_mask_reg[j*MASK_W+:MASK_W] <= {MASK_W{~rmw_done_poison}};
        wr_full_reg[j]                <= ~rmw_done_poison;
        wr_bpoison_reg[j]             <= 1'b0;
      end else if (wr_rmw_done[j]) begin
        wr_mask_reg[j*MASK_W+:MASK_W] <= rmw_mask;
        wr_full_reg[j]                <= &rmw_mask;
        wr_bpoison_reg[j]             <= rmw_done_poison;
      end else if (pm_commit && (pm_target_reg == j[WI-1:0])) begin
        wr_mask_reg[j*MASK_W+:MASK_W] <= wr_mask_reg[j*MASK_W+:MASK_W] | pm_mask_reg;
        wr_full_reg[j]                <= &(wr_mask_reg[j*MASK_W+:MASK_W] | pm_mask_reg);
        wr_urgent_reg[j]              <= wr_urgent_reg[j] | pm_urgent_reg;
      end
    end
  end

  // MERGE AND OUTPUT REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      pm_valid_reg        <= 1'b0;
      wb_first_valid_reg  <= 1'b0;
      wb_second_valid_reg <= 1'b0;
      wdone_valid_reg     <= 1'b0;
      fwd_valid_reg       <= 1'b0;
      rd_free_reg         <= RD_OPEN[RI:0];
      wr_free_reg         <= WR_OPEN[WI:0];
      rd_count_reg        <= {(RI + 1) {1'b0}};
      wr_count_reg        <= {(WI + 1) {1'b0}};
      rd_wait_wr_reg      <= 1'b0;
      wr_wait_rd_reg      <= 1'b0;
      bank_busy_reg       <= {NB{1'b0}};
      pin_wr_valid_reg    <= 1'b0;
      rmw_req_valid_reg   <= 1'b0;
      iss_rd_kind_reg     <= KIND_PLAIN;
      iss_wr_ecc_reg      <= 1'b0;
    end else begin
      pin_wr_valid_reg <= ecc_on & ((wr_ins_alloc & ~ins_internal) | race_lost);
      iss_rd_kind_reg <= pick_read ? rd_kind_reg[col_pick_index*2+:2] : KIND_PLAIN;
      iss_wr_ecc_reg <= pick_write & wr_ecc_reg[col_pick_index[WI-1:0]];
      pm_valid_reg <= ins_write & wr_do_merge;
      wb_first_valid_reg <= ins_port_write;
      wb_second_valid_reg <= wb_first_valid_reg;
      wdone_valid_reg <= wdone_now | bsend_fire;
      rmw_req_valid_reg <= ins_rmw;
      fwd_valid_reg <= ins_read & rd_do_fwd;
      rd_free_reg <= rd_free_next;
      wr_free_reg <= wr_free_next;
      rd_count_reg <= rd_count_next;
      wr_count_reg <= wr_count_next;
      rd_wait_wr_reg <= (|rd_wait_kept) | (ins_read & rd_wait_all) | (fill_companion & |fill_cand);
      wr_wait_rd_reg      <= (|wr_war_kept) | (wr_ins_alloc & (|war_new)) | (race_lost & (|(pm_war_reg & ~rd_picked)));
      bank_busy_reg <= bank_busy_next;
    end
    pm_target_reg       <= cand_slot;
    pm_new_reg          <= wr_open_index;
    pm_rank_reg         <= ins_rank;
    pm_bank_reg         <= ins_bank;
    pm_row_reg          <= ins_row;
    pm_lcol_reg         <= ins_lcol;
    pm_mask_reg         <= ins_mask;
    pm_urgent_reg       <= ins_req[`KMC_REQ_URGENT];
    pm_hit_reg          <= ins_hit;
    pm_war_reg          <= war_new;
    pm_cidx_reg         <= ecc_index;
    wb_first_slot_reg   <= wr_do_merge ? cand_slot : wr_open_index;
    wb_first_merge_reg  <= wr_do_merge;
    wb_second_slot_reg  <= wbuf_slot;
    wb_second_merge_reg <= wbuf_merge;
    wdone_port_reg      <= wdone_now ? ins_port : wr_port_reg[bsend_slot*`KMC_PORT_W+:`KMC_PORT_W];
    wdone_tag_reg       <= wdone_now ? ins_req[`KMC_REQ_TAG] : wr_tag_reg[bsend_slot*`KMC_TAG_W+:`KMC_TAG_W];
    wdone_resp_reg      <= (~wdone_now & wr_bpoison_reg[bsend_slot]) ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
    rmw_req_slot_reg    <= wr_open_index;
    rmw_req_index_reg   <= ecc_index;
    rmw_req_rank_reg    <= ins_rank;
    rmw_req_bank_reg    <= ins_bank;
    rmw_req_row_reg     <= ins_row;
    rmw_req_lcol_reg    <= ins_lcol;
    fwd_slot_reg        <= cand_slot;
    fwd_entry_reg       <= rd_alloc_index;
    fwd_ctag_reg        <= ins_ctag;
    pin_wr_index_reg    <= race_lost ? pm_cidx_reg : ecc_index;
    iss_rd_index_reg    <= rd_cidx_reg[col_pick_index*CIDX_W+:CIDX_W];
    iss_rd_rank_reg     <= rd_rank_reg[col_pick_index*RANK_W+:RANK_W];
    iss_rd_bank_reg     <= rd_bank_reg[col_pick_index*BANK_W+:BANK_W];
    iss_rd_row_reg      <= rd_row_reg[col_pick_index*ROW_W+:ROW_W];
    iss_rd_lcol_reg     <= rd_lcol_reg[col_pick_index*LCOL_W+:LCOL_W];
    iss_wr_index_reg    <= wr_cidx_reg[col_pick_index[WI-1:0]*CIDX_W+:CIDX_W];
    iss_wr_sub_reg      <= wr_lcol_reg[col_pick_index[WI-1:0]*LCOL_W+:3];
    iss_rd_target_reg   <= rd_target_reg[col_pick_index*WI+:WI];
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
      .IDX_W    (RI),
      .CAP_CNT_W(CAP_CNT_W)
  ) u_rd_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (ins_read),
      .alloc_index  (rd_alloc_index),
      .alloc_capped (1'b0),
      .extra_valid  (fill_companion),
      .extra_index  (rd_res_index),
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
      .IDX_W    (WI),
      .CAP_CNT_W(CAP_CNT_W)
  ) u_wr_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (|wr_alloc),
      .alloc_index  (wr_alloc_index),
      .alloc_capped (ins_internal & ~race_lost & ecc_on & ~int_check_wb),
      .extra_valid  (1'b0),
      .extra_index  ({WI{1'b0}}),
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
  assign rdq_rank = rd_rank_reg;
  assign rdq_bank = rd_bank_reg;
  assign rdq_row = rd_row_reg;
  assign rdq_lcol = rd_lcol_reg;
  assign rdq_hit = rd_hit_reg;
  assign rdq_urgent = rd_urgent_reg;
  assign rdq_ctag = rd_ctag_reg;
  assign wrq_valid = wr_valid_reg;
  assign wrq_ready = wr_ready_reg;
  assign wrq_rank = wr_rank_reg;
  assign wrq_bank = wr_bank_reg;
  assign wrq_row = wr_row_reg;
  assign wrq_lcol = wr_lcol_reg;
  assign wrq_hit = wr_hit_reg;
  assign wrq_urgent = wr_urgent_reg;
  assign rdq_count = rd_count_reg;
  assign wrq_count = wr_count_reg;
  assign rd_wait_wr = rd_wait_wr_reg;
  assign wr_wait_rd = wr_wait_rd_reg;
  assign bank_busy = bank_busy_reg;

  // The slot of the first beat is settled by the pick register in G + 1
  assign wbuf_valid = wb_first_valid_reg | wb_second_valid_reg;
  assign wbuf_slot   = wb_first_valid_reg ? (race_lost ? pm_new_reg : wb_first_slot_reg) : wb_second_slot_reg;
  assign wbuf_merge = wb_first_valid_reg ? (wb_first_merge_reg & ~race_lost) : wb_second_merge_reg;

  assign fwd_valid = fwd_valid_reg & ~fwd_cancel;
  assign fwd_slot = fwd_slot_reg;
  assign fwd_entry = fwd_entry_reg;
  assign fwd_ctag = fwd_ctag_reg;

  // ECC SIDE INFORMATION
  assign int_slot = int_alloc_index;
  assign ecc_fill_taken = fill_companion;
  assign fill_pick_valid = fill_pick_now;
  assign fill_pick_index = fill_pick_cidx;
  assign pin_wr_valid = pin_wr_valid_reg;
  assign pin_wr_index = pin_wr_index_reg;
  assign unpin_fwd_valid = rd_fwd_free & (rd_kind_reg[fwd_done_entry*2+:2] == KIND_DATA);
  assign unpin_fwd_index = rd_cidx_reg[fwd_done_entry*CIDX_W+:CIDX_W];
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
