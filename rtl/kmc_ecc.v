// Check-byte cache of one channel, with its fills and write-backs.
`include "kmc_defs.vh"

module kmc_ecc #(
    parameter NUM_PORTS = 4,
    parameter CIDX_W    = 5
) (
    input wire clk,
    input wire rst_n,
    input wire ecc_on,

    // SCRUB SETTINGS AND EVENTS
    input  wire                           scrub_enable,
    input  wire [`KMC_ECC_INTERVAL_W-1:0] scrub_interval,
    input  wire [         `KMC_ROW_W-1:0] scrub_first_row,
    input  wire [         `KMC_ROW_W-1:0] scrub_last_row,
    output wire                           ev_scrub_corr,
    output wire                           ev_scrub_drop,

    // LINES AT THE HEADS OF THE ARBITER'S REQUEST FIFOS
    // Reads of ports 0 to NUM_PORTS - 1 and then writes, each as
    // {rank, bank, row, line column}
    input wire [2*NUM_PORTS*`KMC_LINE_W-1:0] arb_head_line,

    // GRANT LOOKUP
    input  wire                   grant_valid,
    input  wire [`KMC_PORT_W-1:0] grant_port,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the kind and the line take part in the lookup
    input  wire [ `KMC_REQ_W-1:0] grant_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   ecc_wait,
    output wire [     CIDX_W-1:0] ecc_index,
    output wire                   ecc_block,
    output wire                   ecc_fill_now,
    input  wire                   ecc_fill_taken,

    // QUEUE EVENTS
    input wire              pin_wr_valid,
    input wire [CIDX_W-1:0] pin_wr_index,
    input wire              unpin_fwd_valid,
    input wire [CIDX_W-1:0] unpin_fwd_index,
    input wire              pin_drop_valid,
    input wire [CIDX_W-1:0] pin_drop_index,
    input wire              fill_pick_valid,
    input wire [CIDX_W-1:0] fill_pick_index,

    // INTERNAL REQUESTS
    output wire                       int_valid,
    output wire [     `KMC_REQ_W-1:0] int_req,
    output wire [`KMC_INT_KIND_W-1:0] int_kind,
    output wire                       int_wait,
    output wire [ `KMC_WRQ_IDX_W-1:0] int_target,
    input  wire                       int_ready,
    input  wire [ `KMC_WRQ_IDX_W-1:0] int_slot,

    // READ-MODIFY-WRITE REQUESTS
    input wire                      rmw_req_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] rmw_req_slot,
    input wire [        CIDX_W-1:0] rmw_req_index,
    input wire [   `KMC_RANK_W-1:0] rmw_req_rank,
    input wire [   `KMC_BANK_W-1:0] rmw_req_bank,
    input wire [    `KMC_ROW_W-1:0] rmw_req_row,
    input wire [   `KMC_LCOL_W-1:0] rmw_req_lcol,
    input wire                      rmw_done_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] rmw_done_slot,

    // SCRUB MERGE
    output wire                      scrub_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] scrub_slot,
    output wire                      scrub_keep,
    input  wire                      scrub_beat_valid,
    input  wire                      scrub_beat_bad,
    input  wire                      scrub_beat_fixed,

    // WRITE-BACK BEATS INTO THE WRITE BUFFER
    output wire                      ib_valid,
    output wire                      ib_half,
    output wire [`KMC_WRQ_IDX_W-1:0] ib_slot,
    output wire [   `KMC_DATA_W-1:0] ib_data,
    output wire [   `KMC_STRB_W-1:0] ib_mask,
    input  wire                      ib_ready,

    // RETURN PATH
    input  wire                        look_valid,
    input  wire [          CIDX_W-1:0] look_index,
    input  wire [  `KMC_ECC_SUB_W-1:0] look_sub,
    output wire [`KMC_ECC_CHECK_W-1:0] look_check,
    input  wire                        fill_valid,
    input  wire [          CIDX_W-1:0] fill_index,
    input  wire                        fill_half,
    input  wire [     `KMC_DATA_W-1:0] fill_data,
    input  wire                        upd_valid,
    input  wire [          CIDX_W-1:0] upd_index,
    input  wire [  `KMC_ECC_SUB_W-1:0] upd_sub,
    input  wire [`KMC_ECC_CHECK_W-1:0] upd_check,
    input  wire [  `KMC_ECC_WORDS-1:0] upd_words,
    output wire                        upd_ready
);

  localparam ENTRIES = 1 << CIDX_W;
  localparam LINE_BYTES = `KMC_LINE_BYTES;
  localparam HALF_BYTES = `KMC_STRB_W;
  localparam LINE_W = `KMC_LINE_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam SUB_W = `KMC_ECC_SUB_W;
  localparam GROUP_W = `KMC_ECC_GROUP_W;
  localparam WORDS = `KMC_ECC_WORDS;  // check bytes of one data line
  localparam SUBS = 1 << SUB_W;  // data lines of one check-byte line
  localparam TAG_W = `KMC_ECC_TAG_W;
  localparam PIN_W = 7;  // 64 reads and 32 writes at most
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam INTQ_DEPTH = 8;
  localparam INTQ_PTR_W = 3;
  localparam RMWQ_DEPTH = 4;
  localparam RMWQ_PTR_W = 2;
  localparam WBQ_PTR_W = 2;  // write-backs between launch and their last RAM read

  // Grants stop while fewer entries than this are free to allocate, which
  // covers the grant in the register and the one being decided
  localparam BLOCK_FREE = 4;

  integer                          k;

  // ENTRY STATE
  reg     [           ENTRIES-1:0] tag_valid_reg;
  reg     [     ENTRIES*TAG_W-1:0] tag_reg;  // masked by tag_valid_reg
  reg     [ENTRIES*LINE_BYTES-1:0] valid_reg;  // one bit per check byte
  reg     [ENTRIES*LINE_BYTES-1:0] dirty_reg;
  reg     [     ENTRIES*PIN_W-1:0] pin_reg;
  reg     [           ENTRIES-1:0] fill_queued_reg;
  reg     [           ENTRIES-1:0] fill_flight_reg;
  reg     [           ENTRIES-1:0] touched_reg;  // hit or allocated in the last two cycles
  reg     [           ENTRIES-1:0] touched_old_reg;
  reg     [           ENTRIES-1:0] wb_pending_reg;  // write-back launched, RAM not read yet
  reg     [            CIDX_W-1:0] victim_reg;
  reg                              block_reg;

  // GRANT LOOKUP
  // Every request that the arbiter may grant in the next cycle, and the
  // scrubber's line, is looked up one cycle ahead against the cache state
  // of that cycle, so the grant only selects the result of its candidate.
  // The scrubber takes the lookup in a cycle without a grant. It looks up
  // as a write, so it brings no fill and pins the entry for its write-back.
  localparam CANDIDATES = 2 * NUM_PORTS + 1;  // port reads, port writes, scrubber
  localparam SCRUB_CAND = 2 * NUM_PORTS;

  reg [CANDIDATES-1:0] cand_hit_reg;
  reg [CANDIDATES*CIDX_W-1:0] cand_index_reg;
  reg [CANDIDATES-1:0] cand_wait_reg;
  reg [CANDIDATES-1:0] cand_fill_reg;
  reg scrub_held_reg;  // scrub line unchanged since the last cycle

  wire scrub_look_req;
  wire [LINE_W-1:0] scrub_look_line;
  wire scrub_look = ecc_on & scrub_look_req & scrub_held_reg & ~grant_valid & ~block_reg;
  wire [LINE_W-1:0] grant_line = {
    grant_req[`KMC_REQ_RANK],
    grant_req[`KMC_REQ_BANK],
    grant_req[`KMC_REQ_ROW],
    grant_req[`KMC_REQ_LCOL]
  };
  wire req_write = grant_valid ? grant_req[`KMC_REQ_WRITE] : 1'b1;
  wire [TAG_W-1:0] grant_tag = {grant_line[LINE_W-1:LCOL_W], grant_line[`KMC_ECC_GROUP]};
  wire [TAG_W-1:0] scrub_tag = {scrub_look_line[LINE_W-1:LCOL_W], scrub_look_line[`KMC_ECC_GROUP]};
  wire [TAG_W-1:0] req_tag = grant_valid ? grant_tag : scrub_tag;
  wire lookup = ecc_on & (grant_valid | scrub_look);

  reg [CANDIDATES-1:0] cand_select;
  reg hit;
  reg [CIDX_W-1:0] hit_index;
  reg wait_fill;
  reg fill_need;
  always @(*) begin
    hit = 1'b0;
    hit_index = {CIDX_W{1'b0}};
    wait_fill = 1'b0;
    fill_need = 1'b0;
    for (k = 0; k < CANDIDATES; k = k + 1) begin
      if (k == SCRUB_CAND) cand_select[k] = ~grant_valid;
      else if (k < NUM_PORTS)
        cand_select[k] = grant_valid & ~req_write & (grant_port == k[`KMC_PORT_W-1:0]);
      else
        cand_select[k] = grant_valid & req_write & (grant_port == k[`KMC_PORT_W-1:0] - NUM_PORTS[`KMC_PORT_W-1:0]);
      hit = hit | (cand_select[k] & cand_hit_reg[k]);
      hit_index = hit_index | ({CIDX_W{cand_select[k]}} & cand_index_reg[k*CIDX_W+:CIDX_W]);
      wait_fill = wait_fill | (cand_select[k] & cand_wait_reg[k]);
      fill_need = fill_need | (cand_select[k] & cand_fill_reg[k]);
    end
  end

  wire fill_new = lookup & fill_need;
  wire alloc = lookup & ~hit;
  wire [CIDX_W-1:0] use_index = hit ? hit_index : victim_reg;
  wire [ENTRIES-1:0] use_vec = lookup ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << use_index) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] alloc_vec = alloc ? use_vec : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] fill_new_vec = fill_new ? use_vec : {ENTRIES{1'b0}};

  assign ecc_wait = wait_fill;
  assign ecc_index = use_index;
  assign ecc_block = block_reg;
  assign ecc_fill_now = fill_new;

  // SCRUBBER
  wire scrub_wb_valid;
  wire [LINE_W-1:0] scrub_wb_line;
  wire [CIDX_W-1:0] scrub_wb_index;
  wire scrub_wb_push;
  wire scrub_read_valid;
  wire [SLOT_W-1:0] scrub_read_slot;
  wire [CIDX_W-1:0] scrub_read_index;
  wire [LINE_W-1:0] scrub_read_line;
  wire scrub_unpin_valid;
  wire [CIDX_W-1:0] scrub_unpin_index;
  wire rmw_push;
  wire head_pop_wb;
  wire head_pop_scrub_wb;
  wire head_pop_rmw;
  wire [CIDX_W-1:0] head_cidx;
  wire [SLOT_W-1:0] head_slot;

  kmc_ecc_scrub #(
      .CIDX_W(CIDX_W),
      .LINE_W(LINE_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .ecc_on(ecc_on),
      .scrub_enable(scrub_enable),
      .scrub_interval(scrub_interval),
      .first_row(scrub_first_row),
      .last_row(scrub_last_row),
      .look_req(scrub_look_req),
      .look_line(scrub_look_line),
      .look_taken(scrub_look),
      .look_index(use_index),
      .wb_req_valid(scrub_wb_valid),
      .wb_req_line(scrub_wb_line),
      .wb_req_index(scrub_wb_index),
      .wb_req_taken(scrub_wb_push),
      .wb_slot_valid(head_pop_scrub_wb),
      .wb_slot(int_slot),
      .read_req_valid(scrub_read_valid),
      .read_req_slot(scrub_read_slot),
      .read_req_index(scrub_read_index),
      .read_req_line(scrub_read_line),
      .read_req_taken(scrub_read_valid & rmw_push),
      .read_inserted(head_pop_rmw & scrub_valid & (head_slot == scrub_slot)),
      .write_ins_valid(grant_valid & grant_req[`KMC_REQ_WRITE]),
      .write_ins_line(grant_line),
      .beat_valid(scrub_beat_valid),
      .beat_bad(scrub_beat_bad),
      .beat_fixed(scrub_beat_fixed),
      .merge_done_valid(rmw_done_valid),
      .merge_done_slot(rmw_done_slot),
      .scrub_slot_valid(scrub_valid),
      .scrub_slot(scrub_slot),
      .scrub_keep(scrub_keep),
      .unpin_valid(scrub_unpin_valid),
      .unpin_index(scrub_unpin_index),
      .ev_scrub_corr(ev_scrub_corr),
      .ev_scrub_drop(ev_scrub_drop)
  );

  // INTERNAL REQUESTS
  // Every dirty entry that no queued request uses is written back, several
  // at a time. The write-back takes its write entry first and reads the
  // RAM after, so a later fill of the line finds it in the write CAM.
  reg [CIDX_W-1:0] clean_cand_reg;
  reg clean_cand_valid_reg;

  wire [CIDX_W-1:0] rmw_cidx;
  wire [SUB_W-1:0] rmw_sub;
  wire rmw_fill_push;
  wire wb_launch;
  wire wb_read_done;
  wire [INTQ_PTR_W:0] intq_count;
  wire [RMWQ_PTR_W:0] rmwq_count;
  wire [LINE_BYTES-1:0] rmw_valid_bytes = valid_reg[rmw_cidx*LINE_BYTES+:LINE_BYTES];
  wire rmw_need_fill = ~&rmw_valid_bytes[rmw_sub*WORDS+:WORDS] & ~fill_queued_reg[rmw_cidx] & ~fill_flight_reg[rmw_cidx];
  wire [ENTRIES-1:0] rmw_fill_vec = rmw_fill_push ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << rmw_cidx) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] rmw_pin_vec = rmw_push ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << rmw_cidx) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] wb_launch_vec = wb_launch ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << clean_cand_reg) : {ENTRIES{1'b0}};

  kmc_ecc_intq #(
      .CIDX_W(CIDX_W),
      .INTQ_PTR_W(INTQ_PTR_W),
      .RMWQ_PTR_W(RMWQ_PTR_W),
      .WBQ_PTR_W(WBQ_PTR_W)
  ) u_intq (
      .clk(clk),
      .rst_n(rst_n),
      .ecc_on(ecc_on),
      .fill_new(fill_new),
      .fill_taken(ecc_fill_taken),
      .grant_read(grant_valid & ~grant_req[`KMC_REQ_WRITE]),
      .req_tag(req_tag),
      .use_index(use_index),
      .rmw_req_valid(rmw_req_valid),
      .rmw_req_slot(rmw_req_slot),
      .rmw_req_index(rmw_req_index),
      .rmw_req_line({rmw_req_rank, rmw_req_bank, rmw_req_row, rmw_req_lcol}),
      .rmw_done_valid(rmw_done_valid),
      .rmw_cidx(rmw_cidx),
      .rmw_sub(rmw_sub),
      .rmw_need_fill(rmw_need_fill),
      .rmw_fill_push(rmw_fill_push),
      .rmw_push(rmw_push),
      .scrub_wb_valid(scrub_wb_valid),
      .scrub_wb_line(scrub_wb_line),
      .scrub_wb_index(scrub_wb_index),
      .scrub_wb_push(scrub_wb_push),
      .scrub_read_valid(scrub_read_valid),
      .scrub_read_slot(scrub_read_slot),
      .scrub_read_index(scrub_read_index),
      .scrub_read_line(scrub_read_line),
      .clean_valid(clean_cand_valid_reg),
      .clean_index(clean_cand_reg),
      .clean_tag(tag_reg[clean_cand_reg*TAG_W+:TAG_W]),
      .clean_touched(touched_reg[clean_cand_reg]),
      .wb_read_done(wb_read_done),
      .wb_launch(wb_launch),
      .fill_queued(fill_queued_reg),
      .int_valid(int_valid),
      .int_req(int_req),
      .int_kind(int_kind),
      .int_wait(int_wait),
      .int_target(int_target),
      .int_ready(int_ready),
      .head_pop_wb(head_pop_wb),
      .head_pop_scrub_wb(head_pop_scrub_wb),
      .head_pop_rmw(head_pop_rmw),
      .head_cidx(head_cidx),
      .head_slot(head_slot),
      .intq_count(intq_count),
      .rmwq_count(rmwq_count)
  );

  // CHECK-BYTE RAM
  wire snap_read;
  wire snap_half;
  wire [CIDX_W-1:0] snap_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire [HALF_BYTES-1:0] wr_lanes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_BYTES-1:0] fill_valid_bytes = valid_reg[fill_index*LINE_BYTES+:LINE_BYTES];
  wire upd_apply = upd_valid & upd_ready;

  kmc_ecc_store #(
      .CIDX_W(CIDX_W),
      .WBQ_PTR_W(WBQ_PTR_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .wb_push(head_pop_wb),
      .wb_index(head_cidx),
      .wb_slot(int_slot),
      .snap_read(snap_read),
      .snap_half(snap_half),
      .snap_index(snap_index),
      .snap_dirty(dirty_reg[snap_index*LINE_BYTES+snap_half*HALF_BYTES+:HALF_BYTES]),
      .wb_read_done(wb_read_done),
      .ib_valid(ib_valid),
      .ib_half(ib_half),
      .ib_slot(ib_slot),
      .ib_data(ib_data),
      .ib_mask(ib_mask),
      .ib_ready(ib_ready),
      .look_valid(look_valid),
      .look_index(look_index),
      .look_sub(look_sub),
      .look_check(look_check),
      .fill_valid(fill_valid),
      .fill_index(fill_index),
      .fill_half(fill_half),
      .fill_data(fill_data),
      .fill_lanes(~fill_valid_bytes[fill_half*HALF_BYTES+:HALF_BYTES]),
      .upd_valid(upd_valid),
      .upd_index(upd_index),
      .upd_sub(upd_sub),
      .upd_check(upd_check),
      .upd_words(upd_words),
      .upd_ready(upd_ready),
      .wr_lanes(wr_lanes)
  );

  // VALID, DIRTY AND PINS
  wire [ENTRIES-1:0] fill_vec = fill_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << fill_index) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] upd_vec = upd_apply ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << upd_index) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] snap_vec = snap_read ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << snap_index) : {ENTRIES{1'b0}};
  wire [LINE_BYTES-1:0] fill_bytes = {{HALF_BYTES{fill_half}}, {HALF_BYTES{~fill_half}}};
  wire [LINE_BYTES-1:0] upd_bytes = {{(LINE_BYTES - WORDS) {1'b0}}, upd_words} << (upd_sub * WORDS);
  wire [LINE_BYTES-1:0] snap_bytes = {{HALF_BYTES{snap_half}}, {HALF_BYTES{~snap_half}}};

  reg [ENTRIES*LINE_BYTES-1:0] valid_kept;  // without an allocation
  reg [ENTRIES*LINE_BYTES-1:0] valid_next;
  reg [ENTRIES*LINE_BYTES-1:0] dirty_next;
  reg [ENTRIES*PIN_W-1:0] pin_next;
  reg [ENTRIES-1:0] evictable;
  reg [ENTRIES-1:0] cleanable;
  always @(*) begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      valid_kept[k*LINE_BYTES+:LINE_BYTES] = valid_reg[k*LINE_BYTES+:LINE_BYTES] |
          ({LINE_BYTES{fill_vec[k]}} & fill_bytes) | ({LINE_BYTES{upd_vec[k]}} & upd_bytes);
      valid_next[k*LINE_BYTES+:LINE_BYTES] = alloc_vec[k] ? {LINE_BYTES{1'b0}} : valid_kept[k*LINE_BYTES+:LINE_BYTES];
      dirty_next[k*LINE_BYTES+:LINE_BYTES] = alloc_vec[k] ? {LINE_BYTES{1'b0}} :
          (dirty_reg[k*LINE_BYTES+:LINE_BYTES] & ~({LINE_BYTES{snap_vec[k]}} & snap_bytes)) |
          ({LINE_BYTES{upd_vec[k]}} & upd_bytes);
      pin_next[k*PIN_W+:PIN_W] = pin_reg[k*PIN_W+:PIN_W] +
          {{(PIN_W - 1) {1'b0}}, use_vec[k] & (~req_write | scrub_look)} +
          {{(PIN_W - 1) {1'b0}}, rmw_pin_vec[k]} +
          {{(PIN_W - 1) {1'b0}}, pin_wr_valid && pin_wr_index == k[CIDX_W-1:0]} -
          {{(PIN_W - 1) {1'b0}}, look_valid && look_index == k[CIDX_W-1:0]} -
          {{(PIN_W - 1) {1'b0}}, unpin_fwd_valid && unpin_fwd_index == k[CIDX_W-1:0]} -
          {{(PIN_W - 1) {1'b0}}, pin_drop_valid && pin_drop_index == k[CIDX_W-1:0]} -
          {{(PIN_W - 1) {1'b0}}, upd_vec[k]} -
          {{(PIN_W - 1) {1'b0}}, scrub_unpin_valid && scrub_unpin_index == k[CIDX_W-1:0]};

      // An entry may be taken when nothing queued, in flight or dirty uses it
      evictable[k] = ~touched_reg[k] & ~touched_old_reg[k] & ~use_vec[k] &
          (~tag_valid_reg[k] | (~|pin_reg[k*PIN_W+:PIN_W] & ~fill_queued_reg[k] & ~fill_flight_reg[k] &
           ~|dirty_reg[k*LINE_BYTES+:LINE_BYTES] & ~wb_pending_reg[k]));
      cleanable[k] = tag_valid_reg[k] & |dirty_reg[k*LINE_BYTES+:LINE_BYTES] & ~wb_pending_reg[k] &
          ~wb_launch_vec[k] & ~|pin_reg[k*PIN_W+:PIN_W] & ~touched_reg[k] & ~touched_old_reg[k];
    end
  end

  wire [ENTRIES-1:0] fill_pick_vec = fill_pick_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << fill_pick_index) :
        {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] fill_queued_next = (fill_queued_reg | fill_new_vec | rmw_fill_vec) & ~fill_pick_vec;
  wire [ENTRIES-1:0] fill_flight_next = (fill_flight_reg | fill_pick_vec) & ~(fill_half ? fill_vec : {ENTRIES{1'b0}});

  // LOOKUP OF THE NEXT CYCLE
  // An entry allocated now holds the new tag in the next cycle, and every
  // state bit is taken as it will be registered now. A fill already picked
  // reaches the cache before the read's data, and fills every byte still
  // invalid when it arrives, so the read neither waits nor fills.
  //
  // The lookup of this cycle settles late and changes two entries at most:
  // the victim, which it allocates on a miss, and the entry whose fill it
  // queues. Every candidate is therefore matched against the other entries
  // first, the victim is taken both as it is and as allocated, and the
  // grant only picks among the results at the end.
  wire [CANDIDATES*LINE_W-1:0] cand_line = {scrub_look_line, arb_head_line};
  wire [ENTRIES-1:0] victim_vec = {{(ENTRIES - 1) {1'b0}}, 1'b1} << victim_reg;
  wire [ENTRIES-1:0] queued_kept = (fill_queued_reg | rmw_fill_vec) & ~fill_pick_vec;
  wire victim_queued = queued_kept[victim_reg];
  wire victim_flight = fill_flight_next[victim_reg];
  wire victim_fill = fill_new & ~fill_pick_vec[victim_reg];
  reg [ENTRIES*SUBS-1:0] sub_valid_kept;  // all check bytes of one data line
  reg [CANDIDATES-1:0] cand_hit_next;
  reg [CANDIDATES*CIDX_W-1:0] cand_index_next;
  reg [CANDIDATES-1:0] cand_wait_next;
  reg [CANDIDATES-1:0] cand_fill_next;
  always @(*) begin : b_candidates
    integer cand;
    integer entry;
    integer other;
    reg [TAG_W-1:0] cand_tag;
    reg [SUB_W-1:0] cand_sub;
    reg [ENTRIES-1:0] match;  // against the tags of this cycle
    reg new_match;  // against the tag of this cycle's lookup
    reg victim_match;
    reg rest_hit;  // every entry but the victim
    reg [CIDX_W-1:0] rest_index;
    reg rest_sub;
    reg rest_queued;
    reg rest_flight;
    reg hit_fill;  // fill that a hit queues on a matching entry
    reg kept_sub;
    reg kept_queued;
    reg kept_flight;
    reg kept_wait;
    reg kept_fill;
    reg new_queued;
    reg new_flight;
    reg new_wait;
    reg new_fill;
    reg rest_wait;
    reg rest_fill;
    for (entry = 0; entry < ENTRIES * SUBS; entry = entry + 1) begin
      sub_valid_kept[entry] = &valid_kept[entry*WORDS+:WORDS];
    end
    for (cand = 0; cand < CANDIDATES; cand = cand + 1) begin
      cand_tag = {
        cand_line[cand*LINE_W+LCOL_W+:LINE_W-LCOL_W], cand_line[cand*LINE_W+SUB_W+:GROUP_W]
      };
      cand_sub = cand_line[cand*LINE_W+:SUB_W];
      new_match = cand_tag == req_tag;

      // Entries as they are
      rest_hit = 1'b0;
      rest_index = {CIDX_W{1'b0}};
      rest_sub = 1'b0;
      rest_queued = 1'b0;
      rest_flight = 1'b0;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        match[entry] = tag_valid_reg[entry] & (tag_reg[entry*TAG_W+:TAG_W] == cand_tag);
        if (match[entry] && !victim_vec[entry]) begin
          rest_hit = 1'b1;
          rest_index = rest_index | entry[CIDX_W-1:0];
          rest_sub = rest_sub | sub_valid_kept[{entry[CIDX_W-1:0], cand_sub}];
          rest_queued = rest_queued | queued_kept[entry];
          rest_flight = rest_flight | fill_flight_next[entry];
        end
      end
      victim_match = match[victim_reg];

      // A hit queues a fill at the entry of its own candidate
      hit_fill = 1'b0;
      for (other = 0; other < CANDIDATES; other = other + 1) begin
        hit_fill = hit_fill | (cand_select[other] & cand_fill_reg[other] &
            match[cand_index_reg[other*CIDX_W+:CIDX_W]] &
            ~fill_pick_vec[cand_index_reg[other*CIDX_W+:CIDX_W]]);
      end

      // Victim kept
      kept_sub = rest_sub | (victim_match & sub_valid_kept[{victim_reg, cand_sub}]);
      kept_queued = rest_queued | (victim_match & victim_queued) | (lookup & hit_fill);
      kept_flight = rest_flight | (victim_match & victim_flight);
      kept_wait = ~(rest_hit | victim_match) | kept_queued | (~kept_sub & ~kept_flight);
      kept_fill = ~(rest_hit | victim_match) | (~kept_sub & ~kept_queued & ~kept_flight);

      // Victim allocated with the candidate's own tag
      new_queued = rest_queued | victim_queued | victim_fill;
      new_flight = rest_flight | victim_flight;
      new_wait = new_queued | (~rest_sub & ~new_flight);
      new_fill = ~rest_sub & ~new_queued & ~new_flight;

      // Victim allocated with another tag
      rest_wait = ~rest_hit | rest_queued | (~rest_sub & ~rest_flight);
      rest_fill = ~rest_hit | (~rest_sub & ~rest_queued & ~rest_flight);

      // Final pick by the lookup of this cycle
      cand_hit_next[cand] = rest_hit | (alloc ? new_match : victim_match);
      cand_index_next[cand*CIDX_W+:CIDX_W] = rest_index |
          ({CIDX_W{alloc ? new_match : victim_match}} & victim_reg);
      cand_wait_next[cand] = (cand < NUM_PORTS) & (alloc ? (new_match ? new_wait : rest_wait) : kept_wait);
      cand_fill_next[cand] = (cand < NUM_PORTS) & (alloc ? (new_match ? new_fill : rest_fill) : kept_fill);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_hit_reg   <= {CANDIDATES{1'b0}};
      cand_wait_reg  <= {CANDIDATES{1'b0}};
      cand_fill_reg  <= {CANDIDATES{1'b0}};
      scrub_held_reg <= 1'b0;
      cand_index_reg <= {(CANDIDATES * CIDX_W) {1'b0}};
    end else begin
      cand_hit_reg   <= cand_hit_next;
      cand_wait_reg  <= cand_wait_next;
      cand_fill_reg  <= cand_fill_next;
      scrub_held_reg <= scrub_look_req;
      cand_index_reg <= cand_index_next;
    end
  end

  // Free entries are taken first, then the lowest clean idle one. Dirty
  // entries are never taken, so they wait for their write-back.
  reg [CIDX_W-1:0] victim_next;
  reg [  CIDX_W:0] free_count_next;
  reg [CIDX_W-1:0] clean_cand_next;
  always @(*) begin
    victim_next = {CIDX_W{1'b0}};
    free_count_next = {(CIDX_W + 1) {1'b0}};
    clean_cand_next = {CIDX_W{1'b0}};
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (evictable[k] && tag_valid_reg[k]) victim_next = k[CIDX_W-1:0];
      if (cleanable[k]) clean_cand_next = k[CIDX_W-1:0];
      free_count_next = free_count_next + {{CIDX_W{1'b0}}, evictable[k]};
    end
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (evictable[k] && !tag_valid_reg[k]) victim_next = k[CIDX_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg        <= {ENTRIES{1'b0}};
      valid_reg            <= {(ENTRIES * LINE_BYTES) {1'b0}};
      dirty_reg            <= {(ENTRIES * LINE_BYTES) {1'b0}};
      pin_reg              <= {(ENTRIES * PIN_W) {1'b0}};
      fill_queued_reg      <= {ENTRIES{1'b0}};
      fill_flight_reg      <= {ENTRIES{1'b0}};
      touched_reg          <= {ENTRIES{1'b0}};
      touched_old_reg      <= {ENTRIES{1'b0}};
      wb_pending_reg       <= {ENTRIES{1'b0}};
      victim_reg           <= {CIDX_W{1'b0}};
      block_reg            <= 1'b0;
      clean_cand_valid_reg <= 1'b0;
      clean_cand_reg       <= {CIDX_W{1'b0}};
    end else begin
      tag_valid_reg <= tag_valid_reg | alloc_vec;
      valid_reg <= valid_next;
      dirty_reg <= dirty_next;
      pin_reg <= pin_next;
      fill_queued_reg <= fill_queued_next;
      fill_flight_reg <= fill_flight_next;
      touched_reg <= use_vec;
      touched_old_reg <= touched_reg;
      wb_pending_reg <= (wb_pending_reg | wb_launch_vec) & ~(snap_half ? snap_vec : {ENTRIES{1'b0}});
      victim_reg <= victim_next;
      block_reg <= ecc_on & ((free_count_next < BLOCK_FREE[CIDX_W:0]) |
          (intq_count > INTQ_DEPTH[INTQ_PTR_W:0] - BLOCK_FREE[INTQ_PTR_W:0]) |
          (rmwq_count >= (RMWQ_DEPTH[RMWQ_PTR_W:0] >> 1)));
      clean_cand_valid_reg <= |cleanable;
      clean_cand_reg <= clean_cand_next;
    end
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (alloc_vec[k]) tag_reg[k*TAG_W+:TAG_W] <= req_tag;
    end
  end

endmodule
