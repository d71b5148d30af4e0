// ECC side of the channel datapath: read decode, check bytes of the write slots and their cache updates.
`include "kmc_defs.vh"

module kmc_dp_ecc #(
    parameter CIDX_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire ecc_on,

    // READS IN ISSUE ORDER, BESIDE THE TAG FIFO
    input wire                      rd_issue_valid,
    input wire                      rd_issue_mrr,
    input wire [               1:0] rd_issue_kind,
    input wire [        CIDX_W-1:0] rd_issue_index,
    input wire [   `KMC_RANK_W-1:0] rd_issue_rank,
    input wire [   `KMC_BANK_W-1:0] rd_issue_bank,
    input wire [    `KMC_ROW_W-1:0] rd_issue_row,
    input wire [   `KMC_LCOL_W-1:0] rd_issue_lcol,
    input wire [`KMC_WRQ_IDX_W-1:0] rd_issue_target,
    input wire                      tag_push,
    input wire                      tag_pop,
    input wire                      rd_beat,

    // PHY BEAT REGISTER
    input wire                   beat_valid,
    input wire                   beat_second,
    input wire                   beat_mrr,
    input wire [`KMC_CTAG_W-1:0] beat_ctag,
    input wire [`KMC_DATA_W-1:0] beat_data,

    // DECODED BEATS, TWO CYCLES LATER
    output wire                   dec_valid,
    output wire                   dec_second,
    output wire [`KMC_CTAG_W-1:0] dec_ctag,
    output wire [`KMC_DATA_W-1:0] dec_data,
    output wire [`KMC_RESP_W-1:0] dec_resp,

    // CORRECTED BEATS OF READ-MODIFY-WRITE READS
    output wire                      rmw_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] rmw_slot,
    output wire                      rmw_half,
    output wire [   `KMC_DATA_W-1:0] rmw_data,
    output wire [               3:0] rmw_bad,

    // SCRUB READ BEATS
    input  wire                      scrub_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] scrub_slot,
    output wire                      scrub_beat_valid,
    output wire                      scrub_beat_bad,
    output wire                      scrub_beat_fixed,

    // WRITE SLOTS
    input  wire [                                   1:0] buf_wr_en,
    input  wire [`KMC_BEATS_PER_LINE*`KMC_WRQ_IDX_W-1:0] buf_wr_addr,
    input  wire [   `KMC_BEATS_PER_LINE*`KMC_DATA_W-1:0] buf_wr_data,
    input  wire                                          wr_issue_valid,
    input  wire [                    `KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    input  wire                                          wr_issue_ecc,
    input  wire [                            CIDX_W-1:0] wr_issue_index,
    input  wire [                                   2:0] wr_issue_sub,
    input  wire                                          wr_out_valid,
    input  wire [                    `KMC_WRQ_IDX_W-1:0] wr_out_slot,
    output wire                                          wr_done_valid,
    output wire [                    `KMC_WRQ_IDX_W-1:0] wr_done_slot,
    output wire [                    `KMC_WRQ_IDX_W-1:0] upd_slot,
    input  wire [                  `KMC_LINE_MASK_W-1:0] upd_mask,
    input  wire [                                   7:0] upd_poison,

    // CHECK-BYTE CACHE
    output wire                   look_valid,
    output wire [     CIDX_W-1:0] look_index,
    output wire [            2:0] look_sub,
    input  wire [           63:0] look_check,
    output wire                   fill_valid,
    output wire [     CIDX_W-1:0] fill_index,
    output wire                   fill_half,
    output wire [`KMC_DATA_W-1:0] fill_data,
    output wire                   upd_valid,
    output wire [     CIDX_W-1:0] upd_index,
    output wire [            2:0] upd_sub,
    output wire [           63:0] upd_check,
    output wire [            7:0] upd_words,
    input  wire                   upd_ready,

    // EVENTS
    output wire [               2:0] ev_corr,
    output wire [               2:0] ev_uncorr,
    output wire                      log_valid,
    output wire [`KMC_ECC_LOG_W-1:0] log_entry
);

  localparam WORDS = 4;  // 64-bit words in a beat
  localparam WORD_W = 64;
  localparam WORD_BYTES = WORD_W / 8;
  localparam WORD_IDX_W = 2;
  localparam CHECK_W = 8;  // check bits of one word
  localparam BEAT_CHECK_W = WORDS * CHECK_W;
  localparam LINE_WORDS = 2 * WORDS;
  localparam LINE_CHECK_W = LINE_WORDS * CHECK_W;
  localparam EVENT_W = 3;
  localparam BEAT_W = `KMC_DATA_W;
  localparam SLOTS = `KMC_WRQ_DEPTH;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam TAGQ_DEPTH = 128;
  localparam TAGQ_PTR_W = 7;
  localparam SEQ_W = 9;  // more than twice the reads that can be in flight

  // Read kinds, as kmc_cmdq encodes rd_issue_kind
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PLAIN = 2'd0;
  localparam [KIND_W-1:0] KIND_DATA = 2'd1;
  localparam [KIND_W-1:0] KIND_FILL = 2'd2;
  localparam [KIND_W-1:0] KIND_RMW = 2'd3;

  // Line address fields, column lowest
  localparam LINE_LCOL_LSB = 0;
  localparam LINE_ROW_LSB = LINE_LCOL_LSB + `KMC_LCOL_W;
  localparam LINE_BANK_LSB = LINE_ROW_LSB + `KMC_ROW_W;
  localparam LINE_RANK_LSB = LINE_BANK_LSB + `KMC_BANK_W;
  localparam LINE_W = LINE_RANK_LSB + `KMC_RANK_W;
  localparam SUB_W = 3;  // eighth of the check-byte line, the low column bits

  // Side FIFO fields, line lowest
  localparam SIDE_TARGET_LSB = LINE_W;
  localparam SIDE_CIDX_LSB = SIDE_TARGET_LSB + SLOT_W;
  localparam SIDE_KIND_LSB = SIDE_CIDX_LSB + CIDX_W;
  localparam SIDE_W = SIDE_KIND_LSB + KIND_W;

  // A poisoned word is written with the two low bits of its check byte inverted
  localparam [CHECK_W-1:0] POISON_FLIP = 8'h03;

  integer i;

  // =====================================================================
  // SIDE FIFO
  // =====================================================================

  // Kind, cache entry and line of every RD, kept in step with the tag FIFO
  wire [TAGQ_PTR_W-1:0] side_wr_addr;
  wire [TAGQ_PTR_W-1:0] side_rd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire side_empty;  // the tag FIFO flags serve both
  wire side_full;
  wire [TAGQ_PTR_W:0] side_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SIDE_W-1:0] side_wr_data = {
    rd_issue_mrr ? KIND_PLAIN : rd_issue_kind,
    rd_issue_index,
    rd_issue_target,
    rd_issue_rank,
    rd_issue_bank,
    rd_issue_row,
    rd_issue_lcol
  };

  kmc_fifo_ptr #(
      .ADDR_W(TAGQ_PTR_W)
  ) u_side_ptr (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (tag_push),
      .pop    (tag_pop),
      .wr_addr(side_wr_addr),
      .rd_addr(side_rd_addr),
      .empty  (side_empty),
      .full   (side_full),
      .count  (side_count)
  );

  // Side fields of the beat in the PHY beat register. The entry is read at
  // the first beat only and held for the second, because a push into a full
  // queue writes the head entry in the cycle of its second beat.
  wire side_read = rd_beat & ~tag_pop;
  wire [SIDE_W-1:0] beat_side;

  kmc_ram_1r1w #(
      .DEPTH (TAGQ_DEPTH),
      .WIDTH (SIDE_W),
      .ADDR_W(TAGQ_PTR_W)
  ) u_side_ram (
      .clk           (clk),
      .wr_enable     (tag_push),
      .wr_addr       (side_wr_addr),
      .wr_data       (side_wr_data),
      .wr_byte_enable({((SIDE_W + 7) / 8) {1'b1}}),
      .rd_enable     (side_read),
      .rd_addr       (side_rd_addr),
      .rd_data       (beat_side)
  );

  wire [KIND_W-1:0] beat_kind = beat_side[SIDE_KIND_LSB+:KIND_W];
  wire [CIDX_W-1:0] beat_cidx = beat_side[SIDE_CIDX_LSB+:CIDX_W];
  wire [SLOT_W-1:0] beat_target = beat_side[SIDE_TARGET_LSB+:SLOT_W];
  wire [LINE_W-1:0] beat_line = beat_side[LINE_W-1:0];
  wire [SUB_W-1:0] beat_sub = beat_line[LINE_LCOL_LSB+:SUB_W];
  wire beat_data_read = ecc_on & beat_valid & ~beat_mrr & (beat_kind == KIND_DATA);
  wire beat_rmw = ecc_on & beat_valid & ~beat_mrr & (beat_kind == KIND_RMW);
  wire beat_fill = ecc_on & beat_valid & ~beat_mrr & (beat_kind == KIND_FILL);

  // =====================================================================
  // READ DECODE
  // =====================================================================

  // Lookup at the first beat, the eight check bytes serve both beats
  assign look_valid = (beat_data_read | beat_rmw) & ~beat_second;
  assign look_index = beat_cidx;
  assign look_sub   = beat_sub;
  assign fill_valid = beat_fill;
  assign fill_index = beat_cidx;
  assign fill_half  = beat_second;
  assign fill_data  = beat_data;

  // Check-byte stage
  reg s2_valid_reg;
  reg s2_rmw_reg;
  reg [SLOT_W-1:0] s2_target_reg;  // masked by s2_valid_reg
  reg s2_second_reg;
  reg [CTAG_W-1:0] s2_ctag_reg;  // masked by s2_valid_reg
  reg [LINE_W-1:0] s2_line_reg;  // masked by s2_valid_reg
  reg [BEAT_W-1:0] s2_data_reg;  // masked by s2_valid_reg
  reg [BEAT_CHECK_W-1:0] check_hold_reg;  // masked by s2_valid_reg

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg  <= 1'b0;
      s2_rmw_reg    <= 1'b0;
      s2_second_reg <= 1'b0;
    end else begin
      s2_valid_reg  <= beat_data_read | beat_rmw;
      s2_rmw_reg    <= beat_rmw;
      s2_second_reg <= beat_second;
    end
    s2_target_reg <= beat_target;
    s2_ctag_reg   <= beat_ctag;
    s2_line_reg   <= beat_line;
    s2_data_reg   <= beat_data;
    if (s2_valid_reg && !s2_second_reg) check_hold_reg <= look_check[BEAT_CHECK_W+:BEAT_CHECK_W];
  end

  wire [BEAT_CHECK_W-1:0] s2_check = s2_second_reg ? check_hold_reg : look_check[BEAT_CHECK_W-1:0];

  // Syndrome stage inside the decoder
  reg s3_valid_reg;
  reg s3_rmw_reg;
  reg [SLOT_W-1:0] s3_target_reg;  // masked by s3_valid_reg
  reg s3_second_reg;
  reg [CTAG_W-1:0] s3_ctag_reg;  // masked by s3_valid_reg
  reg [LINE_W-1:0] s3_line_reg;  // masked by s3_valid_reg
  wire [WORDS-1:0] corrected;
  wire [WORDS-1:0] uncorrectable;

  kmc_ecc_dec #(
      .WORDS(WORDS)
  ) u_dec (
      .clk          (clk),
      .data         (s2_data_reg),
      .check        (s2_check),
      .fixed_data   (dec_data),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg  <= 1'b0;
      s3_rmw_reg    <= 1'b0;
      s3_second_reg <= 1'b0;
    end else begin
      s3_valid_reg  <= s2_valid_reg;
      s3_rmw_reg    <= s2_rmw_reg;
      s3_second_reg <= s2_second_reg;
    end
    s3_target_reg <= s2_target_reg;
    s3_ctag_reg   <= s2_ctag_reg;
    s3_line_reg   <= s2_line_reg;
  end

  assign dec_valid = s3_valid_reg & ~s3_rmw_reg;
  assign rmw_valid = s3_valid_reg & s3_rmw_reg;
  assign rmw_slot  = s3_target_reg;
  assign rmw_half  = s3_second_reg;
  assign rmw_data  = dec_data;
  assign rmw_bad   = uncorrectable;

  // A read-modify-write read into the scrub slot is the scrub read
  wire s3_scrub = s3_rmw_reg & scrub_valid & (s3_target_reg == scrub_slot);
  assign scrub_beat_valid = s3_valid_reg & s3_scrub;
  assign scrub_beat_bad = |uncorrectable;
  assign scrub_beat_fixed = |corrected;
  assign dec_second = s3_second_reg;
  assign dec_ctag = s3_ctag_reg;
  assign dec_resp = |uncorrectable ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;

  // Error events and log
  reg [EVENT_W-1:0] corr_count;
  reg [EVENT_W-1:0] uncorr_count;
  reg [WORD_IDX_W-1:0] first_bad;
  always @(*) begin
    corr_count = {EVENT_W{1'b0}};
    uncorr_count = {EVENT_W{1'b0}};
    first_bad = {WORD_IDX_W{1'b0}};
    for (i = WORDS - 1; i >= 0; i = i - 1) begin
      corr_count   = corr_count + {{(EVENT_W - 1) {1'b0}}, corrected[i]};
      uncorr_count = uncorr_count + {{(EVENT_W - 1) {1'b0}}, uncorrectable[i]};
      if (uncorrectable[i]) first_bad = i[WORD_IDX_W-1:0];
    end
  end

  reg [EVENT_W-1:0] ev_corr_reg;
  reg [EVENT_W-1:0] ev_uncorr_reg;
  reg log_valid_reg;
  reg [`KMC_ECC_LOG_W-1:0] log_entry_reg;  // masked by log_valid_reg

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_corr_reg   <= {EVENT_W{1'b0}};
      ev_uncorr_reg <= {EVENT_W{1'b0}};
      log_valid_reg <= 1'b0;
    end else begin
      ev_corr_reg   <= s3_valid_reg ? corr_count : {EVENT_W{1'b0}};
      ev_uncorr_reg <= s3_valid_reg ? uncorr_count : {EVENT_W{1'b0}};
      log_valid_reg <= s3_valid_reg & |uncorrectable;
    end
    log_entry_reg[`KMC_ECC_LOG_LCOL] <= s3_line_reg[LINE_LCOL_LSB+:`KMC_LCOL_W];
    log_entry_reg[`KMC_ECC_LOG_ROW] <= s3_line_reg[LINE_ROW_LSB+:`KMC_ROW_W];
    log_entry_reg[`KMC_ECC_LOG_BANK] <= s3_line_reg[LINE_BANK_LSB+:`KMC_BANK_W];
    log_entry_reg[`KMC_ECC_LOG_RANK] <= s3_line_reg[LINE_RANK_LSB+:`KMC_RANK_W];
    log_entry_reg[`KMC_ECC_LOG_WORD] <= {s3_second_reg, first_bad};
    log_entry_reg[`KMC_ECC_LOG_KIND] <= s3_scrub ? `KMC_ECC_KIND_SCRUB :
        s3_rmw_reg ? `KMC_ECC_KIND_RMW : `KMC_ECC_KIND_READ;
    log_entry_reg[`KMC_ECC_LOG_MORE] <= uncorr_count > {{(EVENT_W - 1) {1'b0}}, 1'b1};
  end

  assign ev_corr   = ev_corr_reg;
  assign ev_uncorr = ev_uncorr_reg;
  assign log_valid = log_valid_reg;
  assign log_entry = log_entry_reg;

  // =====================================================================
  // CHECK BYTES OF THE WRITE SLOTS
  // =====================================================================

  // Every buffer write is encoded, so a slot always holds the check bytes
  // of its current data
  reg [LINE_CHECK_W-1:0] slot_check_reg[0:SLOTS-1];  // masked by upd_valid

  genvar half;
  genvar word;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_enc_half
      wire [BEAT_CHECK_W-1:0] check;
      for (word = 0; word < WORDS; word = word + 1) begin : g_enc_word
        kmc_ecc_enc u_enc (
            .data (buf_wr_data[half*BEAT_W+word*WORD_W+:WORD_W]),
            .check(check[word*CHECK_W+:CHECK_W])
        );
      end
      always @(posedge clk) begin
        if (buf_wr_en[half]) begin
          slot_check_reg[buf_wr_addr[half*SLOT_W+:SLOT_W]][half*BEAT_CHECK_W+:BEAT_CHECK_W] <= check;
        end
      end
    end
  endgenerate

  // =====================================================================
  // CACHE UPDATES
  // =====================================================================

  // A write's check bytes enter the cache only after every read issued
  // before it has looked up its check bytes, and before any read issued
  // after it does. Reads count in issue order, lookups in return order.
  reg [SEQ_W-1:0] rd_seq_reg;
  reg [SEQ_W-1:0] look_seq_reg;

  reg [SLOT_W-1:0] updq_slot_reg[0:SLOTS-1];  // masked by updq_empty
  reg [SEQ_W-1:0] updq_after_reg[0:SLOTS-1];  // masked by updq_empty
  reg [CIDX_W-1:0] updq_cidx_reg[0:SLOTS-1];  // masked by updq_empty
  reg [SUB_W-1:0] updq_sub_reg[0:SLOTS-1];  // masked by updq_empty
  wire [SLOT_W-1:0] updq_wr_addr;
  wire [SLOT_W-1:0] head;
  wire updq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire updq_full;  // one place per write slot
  wire [SLOT_W:0] updq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SEQ_W-1:0] head_lag = look_seq_reg - updq_after_reg[head];
  wire head_eligible = ~updq_empty & ~head_lag[SEQ_W-1];
  wire upd_fire = upd_valid & upd_ready;

  assign upd_slot  = updq_slot_reg[head];
  assign upd_valid = head_eligible;
  assign upd_index = updq_cidx_reg[head];
  assign upd_sub   = updq_sub_reg[head];
  reg [LINE_CHECK_W-1:0] poison_flip;
  always @(*) begin
    for (i = 0; i < LINE_WORDS; i = i + 1) begin
      poison_flip[i*CHECK_W+:CHECK_W] = upd_poison[i] ? POISON_FLIP : {CHECK_W{1'b0}};
    end
  end
  assign upd_check = slot_check_reg[upd_slot] ^ poison_flip;

  // Only whole words carry new check bytes
  genvar byte_word;
  generate
    for (byte_word = 0; byte_word < LINE_WORDS; byte_word = byte_word + 1) begin : g_words
      assign upd_words[byte_word] = &upd_mask[byte_word*WORD_BYTES+:WORD_BYTES];
    end
  endgenerate

  wire wr_push = ecc_on & wr_issue_valid & wr_issue_ecc;
  wire data_issue = rd_issue_valid & ~rd_issue_mrr & ((rd_issue_kind == KIND_DATA) | (rd_issue_kind == KIND_RMW));

  kmc_fifo_ptr #(
      .ADDR_W(SLOT_W)
  ) u_updq_ptr (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (wr_push),
      .pop    (upd_fire),
      .wr_addr(updq_wr_addr),
      .rd_addr(head),
      .empty  (updq_empty),
      .full   (updq_full),
      .count  (updq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_seq_reg   <= {SEQ_W{1'b0}};
      look_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (data_issue) rd_seq_reg <= rd_seq_reg + 1'b1;
      if (look_valid) look_seq_reg <= look_seq_reg + 1'b1;
    end
    if (wr_push) begin
      updq_slot_reg[updq_wr_addr]  <= wr_issue_slot;
      updq_after_reg[updq_wr_addr] <= rd_seq_reg;
      updq_cidx_reg[updq_wr_addr]  <= wr_issue_index;
      updq_sub_reg[updq_wr_addr]   <= wr_issue_sub;
    end
  end

  // SLOT RELEASE
  // A slot is given back once its data has gone to the PHY and its check
  // bytes are in the cache, one slot a cycle.
  reg [SLOTS-1:0] upd_pending_reg;
  reg [SLOTS-1:0] out_done_reg;
  reg wr_done_valid_reg;
  reg [SLOT_W-1:0] wr_done_slot_reg;  // masked by wr_done_valid_reg

  wire [SLOTS-1:0] free_ready = out_done_reg & ~upd_pending_reg;
  reg [SLOT_W-1:0] free_slot;
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (free_ready[i]) free_slot = i[SLOT_W-1:0];
    end
  end
  wire free_fire = |free_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_pending_reg   <= {SLOTS{1'b0}};
      out_done_reg      <= {SLOTS{1'b0}};
      wr_done_valid_reg <= 1'b0;
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (wr_push && wr_issue_slot == i[SLOT_W-1:0]) upd_pending_reg[i] <= 1'b1;
        else if (upd_fire && upd_slot == i[SLOT_W-1:0]) upd_pending_reg[i] <= 1'b0;
        if (wr_out_valid && wr_out_slot == i[SLOT_W-1:0]) out_done_reg[i] <= 1'b1;
        else if (free_fire && free_slot == i[SLOT_W-1:0]) out_done_reg[i] <= 1'b0;
      end
      wr_done_valid_reg <= free_fire;
    end
    wr_done_slot_reg <= free_slot;
  end

  assign wr_done_valid = wr_done_valid_reg;
  assign wr_done_slot  = wr_done_slot_reg;

endmodule
