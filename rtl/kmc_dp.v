// Write data buffer, write beats to the PHY and read return of one channel.
`include "kmc_defs.vh"

module kmc_dp #(
    parameter NUM_PORTS = 4,
    parameter ECC_PRESENT = 1,
    parameter CIDX_W = 5,
    parameter LAT_W = 8  // width of the WL field of a timing set
) (
    input wire clk,
    input wire rst_n,
    input wire [LAT_W-1:0] write_latency,

    // WRITE BEATS
    input  wire                      wd_valid,
    input  wire [   `KMC_DATA_W-1:0] wd_data,
    input  wire [   `KMC_STRB_W-1:0] wd_strb,
    input  wire                      wbuf_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] wbuf_slot,
    input  wire                      wbuf_merge,
    output wire                      merge_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] merge_done_slot,

    // ISSUED COMMANDS
    input  wire                      wr_issue_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    output wire                      wr_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    input  wire                      rd_issue_valid,
    input  wire                      rd_issue_mrr,
    input  wire [   `KMC_CTAG_W-1:0] rd_issue_ctag,

    // FORWARDED READS
    input  wire                      fwd_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] fwd_slot,
    input  wire [`KMC_RDQ_IDX_W-1:0] fwd_entry,
    input  wire [   `KMC_CTAG_W-1:0] fwd_ctag,
    output wire                      fwd_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    output wire [`KMC_RDQ_IDX_W-1:0] fwd_done_entry,

    // RETURNS
    output wire                   ret_valid,
    output wire [`KMC_PORT_W-1:0] ret_port,
    output wire [ `KMC_TAG_W-1:0] ret_tag,
    output wire                   ret_beat,
    output wire [`KMC_RESP_W-1:0] ret_resp,
    output wire [`KMC_DATA_W-1:0] ret_data,
    output wire                   mrr_valid,
    output wire [`KMC_CTAG_W-1:0] mrr_ctag,
    output wire [ `KMC_MRD_W-1:0] mrr_data,

    // PHY DATA
    output wire                   phy_wr_valid,
    output wire [`KMC_DATA_W-1:0] phy_wr_data,
    output wire [`KMC_STRB_W-1:0] phy_wr_mask,
    input  wire                   phy_rd_valid,
    input  wire [`KMC_DATA_W-1:0] phy_rd_data,

    // INLINE ECC
    // Read only by the ECC side, which a build without ECC leaves out
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      ecc_on,
    input  wire [               1:0] rd_issue_kind,
    input  wire [        CIDX_W-1:0] rd_issue_index,
    input  wire [   `KMC_RANK_W-1:0] rd_issue_rank,
    input  wire [   `KMC_BANK_W-1:0] rd_issue_bank,
    input  wire [    `KMC_ROW_W-1:0] rd_issue_row,
    input  wire [   `KMC_LCOL_W-1:0] rd_issue_lcol,
    input  wire [`KMC_WRQ_IDX_W-1:0] rd_issue_target,
    input  wire                      wr_issue_ecc,
    input  wire [        CIDX_W-1:0] wr_issue_index,
    input  wire [               2:0] wr_issue_sub,
    input  wire                      ib_valid,
    input  wire                      ib_half,
    input  wire [`KMC_WRQ_IDX_W-1:0] ib_slot,
    input  wire [   `KMC_DATA_W-1:0] ib_data,
    input  wire [   `KMC_STRB_W-1:0] ib_mask,
    output wire                      ib_ready,
    output wire                      int_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] int_done_slot,
    output wire                      look_valid,
    output wire [        CIDX_W-1:0] look_index,
    output wire [               2:0] look_sub,
    input  wire [              63:0] look_check,
    output wire                      fill_valid,
    output wire [        CIDX_W-1:0] fill_index,
    output wire                      fill_half,
    output wire [   `KMC_DATA_W-1:0] fill_data,
    output wire                      upd_valid,
    output wire [        CIDX_W-1:0] upd_index,
    output wire [               2:0] upd_sub,
    output wire [              63:0] upd_check,
    output wire [               7:0] upd_words,
    input  wire                      upd_ready,
    output wire [               2:0] ev_ecc_corr,
    output wire [               2:0] ev_ecc_uncorr,
    output wire                      ev_ecc_poison,
    output wire                      rmw_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] rmw_done_slot,
    output wire                      rmw_done_poison,
    output wire                      ecc_log_valid,
    input  wire                      scrub_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] scrub_slot,
    output wire                      scrub_beat_valid,
    output wire                      scrub_beat_bad,
    output wire                      scrub_beat_fixed,
    output wire [`KMC_ECC_LOG_W-1:0] ecc_log
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam BEAT_W = `KMC_DATA_W;
  localparam BEAT_BYTES = `KMC_STRB_W;
  localparam HALVES = `KMC_BEATS_PER_LINE;
  localparam SLOTS = `KMC_WRQ_DEPTH;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam ENTRY_W = `KMC_RDQ_IDX_W;

  // Write latency range in cycles. The first half of a line is read from
  // the buffer WL - 2 cycles after its WR, so 2 is the shortest WL.
  localparam WL_MIN = 2;
  localparam WL_MAX = 63;
  localparam WO_DEPTH = WL_MAX - WL_MIN;
  localparam [LAT_W-1:0] WL_MIN_LAT = WL_MIN;

  // Reads in flight at RL 63 and one read per two cycles, rounded up
  localparam TAGQ_DEPTH = 64;
  localparam TAGQ_PTR_W = 6;

  // Every read entry can be a forward
  localparam FWDQ_DEPTH = `KMC_RDQ_DEPTH;
  localparam FWDQ_PTR_W = `KMC_RDQ_IDX_W;
  localparam FWDQ_W = SLOT_W + ENTRY_W + CTAG_W;

  // BUFFER PORTS PER HALF
  wire [HALVES-1:0] ram_rd_en;
  wire [HALVES*SLOT_W-1:0] ram_rd_addr;
  wire [HALVES*BEAT_W-1:0] ram_rd_data;
  wire [HALVES-1:0] ram_wr_en;
  wire [HALVES*SLOT_W-1:0] ram_wr_addr;
  wire [HALVES*BEAT_W-1:0] ram_wr_data;
  wire [HALVES-1:0] wo_read;
  wire [HALVES*SLOT_W-1:0] wo_read_slot;
  wire [HALVES-1:0] merge_read;
  wire [HALVES-1:0] fwd_read;
  wire [HALVES*BEAT_BYTES-1:0] wo_mask;
  wire [HALVES-1:0] merge_write;
  wire [SLOT_W-1:0] fwd_head_slot;
  wire [HALVES-1:0] ib_write;
  wire [HALVES-1:0] port_write;
  wire [HALVES-1:0] rmw_read;
  wire [HALVES-1:0] rmw_write;
  wire [SLOT_W-1:0] rmw_slot;
  wire [BEAT_W-1:0] rmw_data;
  wire [BEAT_BYTES-1:0] rmw_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALVES*BEAT_BYTES-1:0] slot_mask_of_rmw;
  wire [HALVES*SLOT_W-1:0] port_slot;
  wire [HALVES-1:0] port_merge;
  wire [HALVES*BEAT_BYTES-1:0] port_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fwd_poison;
  wire ret_fwd_second;
  wire [FWDQ_W-1:0] ret_fwd_info;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALVES*BEAT_BYTES-1:0] slot_mask_of_upd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] upd_slot;

  // =====================================================================
  // WRITE-OUT SCHEDULE
  // =====================================================================

  // Delay line of WRs waiting for the read of their first half. Stage 0
  // is read in the current cycle. A WR is inserted at stage WL - 3, or is
  // read at once when WL is 2.
  wire [LAT_W-1:0] wo_delay = write_latency - WL_MIN_LAT;
  wire [WO_DEPTH:0] wo_insert = {{WO_DEPTH{1'b0}}, wr_issue_valid} << wo_delay;

  reg [WO_DEPTH-1:0] wo_wait_valid_reg;
  reg [SLOT_W-1:0] wo_wait_slot_reg[0:WO_DEPTH-1];

  genvar stage;
  generate
    for (stage = 0; stage < WO_DEPTH; stage = stage + 1) begin : g_wo_wait
      wire shift_valid;
      wire [SLOT_W-1:0] shift_slot;

      if (stage == WO_DEPTH - 1) begin : g_top
        assign shift_valid = 1'b0;
        assign shift_slot  = wr_issue_slot;
      end else begin : g_mid
        assign shift_valid = wo_wait_valid_reg[stage+1];
        assign shift_slot  = wo_wait_slot_reg[stage+1];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          wo_wait_valid_reg[stage] <= 1'b0;
        end else begin
          wo_wait_valid_reg[stage] <= wo_insert[stage+1] | shift_valid;
        end
        wo_wait_slot_reg[stage] <= wo_insert[stage+1] ? wr_issue_slot : shift_slot;
      end
    end
  endgenerate

  // Half 0 is read in the cycle a WR leaves the delay line, half 1 one
  // cycle later
  wire wo_first = wo_insert[0] | wo_wait_valid_reg[0];
  wire [SLOT_W-1:0] wo_first_slot = wo_wait_valid_reg[0] ? wo_wait_slot_reg[0] : wr_issue_slot;
  reg wo_second_reg;
  reg [SLOT_W-1:0] wo_second_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wo_second_reg <= 1'b0;
    end else begin
      wo_second_reg <= wo_first;
    end
    wo_second_slot_reg <= wo_first_slot;
  end

  assign wo_read = {wo_second_reg, wo_first};
  assign wo_read_slot = {wo_second_slot_reg, wo_first_slot};

  // Buffer output stage
  reg wo_out_valid_reg;
  reg wo_out_half_reg;
  reg [SLOT_W-1:0] wo_out_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wo_out_valid_reg <= 1'b0;
    end else begin
      wo_out_valid_reg <= wo_first | wo_second_reg;
    end
    wo_out_half_reg <= wo_second_reg;
    wo_out_slot_reg <= wo_second_reg ? wo_second_slot_reg : wo_first_slot;
  end

  // PHY write registers
  reg phy_wr_valid_reg;
  reg [BEAT_W-1:0] phy_wr_data_reg;
  reg [BEAT_BYTES-1:0] phy_wr_mask_reg;
  reg wr_done_valid_reg;
  reg [SLOT_W-1:0] wr_done_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_wr_valid_reg  <= 1'b0;
      wr_done_valid_reg <= 1'b0;
    end else begin
      phy_wr_valid_reg  <= wo_out_valid_reg;
      wr_done_valid_reg <= wo_out_valid_reg & wo_out_half_reg;
    end
    phy_wr_data_reg  <= ram_rd_data[wo_out_half_reg*BEAT_W+:BEAT_W];
    phy_wr_mask_reg  <= ~wo_mask[wo_out_half_reg*BEAT_BYTES+:BEAT_BYTES];
    wr_done_slot_reg <= wo_out_slot_reg;
  end

  assign phy_wr_valid  = phy_wr_valid_reg;
  assign phy_wr_data   = phy_wr_data_reg;
  assign phy_wr_mask   = phy_wr_mask_reg;
  wire ecc_wr_done_valid;
  wire [SLOT_W-1:0] ecc_wr_done_slot;
  assign wr_done_valid = ecc_on ? ecc_wr_done_valid : wr_done_valid_reg;
  assign wr_done_slot  = ecc_on ? ecc_wr_done_slot : wr_done_slot_reg;

  // =====================================================================
  // WRITE-IN AND MERGE
  // =====================================================================

  // Beats come in pairs, so the second is the one after a first
  wire beat_in = wbuf_valid & wd_valid;
  reg  in_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_second_reg <= 1'b0;
    end else begin
      in_second_reg <= beat_in & ~in_second_reg;
    end
  end

  reg merge_done_valid_reg;
  reg [SLOT_W-1:0] merge_done_slot_reg;

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half

      // Byte mask of every slot for this half
      reg [BEAT_BYTES-1:0] slot_mask_reg[0:SLOTS-1];

      // Beat waiting for its buffer write. A merge beat whose read
      // collides with a write-out read waits one more cycle. The next
      // cycle is always free because write-outs and beats of one half
      // are at least two cycles apart.
      reg beat_valid_reg;
      reg beat_wait_reg;
      reg beat_merge_reg;
      reg [SLOT_W-1:0] beat_slot_reg;
      reg [BEAT_W-1:0] beat_data_reg;
      reg [BEAT_BYTES-1:0] beat_strb_reg;

      // Bypass of a buffer write to the slot being read for a merge
      reg bypass_valid_reg;
      reg [BEAT_W-1:0] bypass_data_reg;

      wire arrive = beat_in & (in_second_reg == half);
      wire read_now = arrive & wbuf_merge & ~wo_read[half];
      wire read_late = beat_valid_reg & beat_wait_reg;
      wire [SLOT_W-1:0] merge_slot = read_late ? beat_slot_reg : wbuf_slot;
      wire write = beat_valid_reg & ~beat_wait_reg;
      wire [BEAT_W-1:0] old_data = bypass_valid_reg ? bypass_data_reg :
                ram_rd_data[half*BEAT_W+:BEAT_W];
      reg [BEAT_W-1:0] merged;
      integer byte_index;

      always @(*) begin
        for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
          merged[byte_index*8+:8] = beat_strb_reg[byte_index] ?
                        beat_data_reg[byte_index*8+:8] : old_data[byte_index*8+:8];
        end
      end

      assign merge_read[half] = read_now | read_late;
      assign merge_write[half] = write & beat_merge_reg;

      // Read port, write-out first
      assign ram_rd_en[half] = wo_read[half] | merge_read[half] | rmw_read[half] | fwd_read[half];
      assign ram_rd_addr[half*SLOT_W+:SLOT_W] = wo_read[half] ?
                wo_read_slot[half*SLOT_W+:SLOT_W] : merge_read[half] ? merge_slot :
                rmw_read[half] ? rmw_slot : fwd_head_slot;

      // Write-back beats of the ECC unit take the write port when beats of
      // the ports leave it free
      assign port_write[half] = write;
      assign port_slot[half*SLOT_W+:SLOT_W] = beat_slot_reg;
      assign port_merge[half] = beat_merge_reg;
      assign port_strb[half*BEAT_BYTES+:BEAT_BYTES] = beat_strb_reg;
      assign ib_write[half] = ib_valid & (ib_half == half) & ~write & ~rmw_write[half];
      assign ram_wr_en[half] = write | rmw_write[half] | ib_write[half];
      assign ram_wr_addr[half*SLOT_W+:SLOT_W] = write ? beat_slot_reg : rmw_write[half] ? rmw_slot : ib_slot;
      assign ram_wr_data[half*BEAT_W+:BEAT_W] = write ? (beat_merge_reg ? merged : beat_data_reg) :
                rmw_write[half] ? rmw_data : ib_data;

      always @(posedge clk) begin
        if (!rst_n) begin
          beat_valid_reg   <= 1'b0;
          beat_wait_reg    <= 1'b0;
          bypass_valid_reg <= 1'b0;
        end else begin
          beat_valid_reg   <= arrive | read_late;
          beat_wait_reg    <= arrive & wbuf_merge & wo_read[half];
          bypass_valid_reg <= merge_read[half] & write & (beat_slot_reg == merge_slot);
        end
        if (arrive) begin
          beat_merge_reg <= wbuf_merge;
          beat_slot_reg  <= wbuf_slot;
          beat_data_reg  <= wd_data;
          beat_strb_reg  <= wd_strb;
        end
        bypass_data_reg <= ram_wr_data[half*BEAT_W+:BEAT_W];
      end

      always @(posedge clk) begin
        if (write) begin
          slot_mask_reg[beat_slot_reg] <= beat_merge_reg ?
                        (slot_mask_reg[beat_slot_reg] | beat_strb_reg) : beat_strb_reg;
        end else if (rmw_write[half]) begin
          slot_mask_reg[rmw_slot] <= rmw_mask;
        end else if (ib_write[half]) begin
          slot_mask_reg[ib_slot] <= ib_mask;
        end
      end

      assign wo_mask[half*BEAT_BYTES+:BEAT_BYTES] = slot_mask_reg[wo_out_slot_reg];
      assign slot_mask_of_upd[half*BEAT_BYTES+:BEAT_BYTES] = slot_mask_reg[upd_slot];
      assign slot_mask_of_rmw[half*BEAT_BYTES+:BEAT_BYTES] = slot_mask_reg[rmw_slot];

      kmc_ram_1r1w #(
          .DEPTH (SLOTS),
          .WIDTH (BEAT_W),
          .ADDR_W(SLOT_W)
      ) u_ram (
          .clk      (clk),
          .wr_enable(ram_wr_en[half]),
          .wr_addr  (ram_wr_addr[half*SLOT_W+:SLOT_W]),
          .wr_data  (ram_wr_data[half*BEAT_W+:BEAT_W]),
          .rd_enable(ram_rd_en[half]),
          .rd_addr  (ram_rd_addr[half*SLOT_W+:SLOT_W]),
          .rd_data  (ram_rd_data[half*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // A merge is done once its second half is written
  always @(posedge clk) begin
    if (!rst_n) begin
      merge_done_valid_reg <= 1'b0;
    end else begin
      merge_done_valid_reg <= merge_write[HALVES-1];
    end
    merge_done_slot_reg <= ram_wr_addr[(HALVES-1)*SLOT_W+:SLOT_W];
  end

  assign merge_done_valid = merge_done_valid_reg;
  assign merge_done_slot  = merge_done_slot_reg;

  // Internal write data is in its slot once the second half is written
  reg int_done_valid_reg;
  reg [SLOT_W-1:0] int_done_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_done_valid_reg <= 1'b0;
    end else begin
      int_done_valid_reg <= ib_write[HALVES-1];
    end
    int_done_slot_reg <= ib_slot;
  end

  assign ib_ready = ~port_write[ib_half] & ~rmw_write[ib_half];
  assign int_done_valid = int_done_valid_reg;
  assign int_done_slot = int_done_slot_reg;

  // =====================================================================
  // READ TAG FIFO
  // =====================================================================

  reg [CTAG_W-1:0] tagq_ctag_reg[0:TAGQ_DEPTH-1];
  reg [TAGQ_DEPTH-1:0] tagq_mrr_reg;
  reg [TAGQ_PTR_W:0] tagq_wr_ptr_reg;
  reg [TAGQ_PTR_W:0] tagq_rd_ptr_reg;
  reg rd_second_reg;

  wire tagq_empty = tagq_wr_ptr_reg == tagq_rd_ptr_reg;
  wire tagq_full = (tagq_wr_ptr_reg[TAGQ_PTR_W-1:0] == tagq_rd_ptr_reg[TAGQ_PTR_W-1:0]) &
        (tagq_wr_ptr_reg[TAGQ_PTR_W] != tagq_rd_ptr_reg[TAGQ_PTR_W]);
  wire tagq_push = rd_issue_valid & ~tagq_full;

  // A PHY beat without a tag is dropped
  wire rd_beat = phy_rd_valid & ~tagq_empty;
  wire tagq_pop = rd_beat & rd_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tagq_wr_ptr_reg <= {(TAGQ_PTR_W + 1) {1'b0}};
      tagq_rd_ptr_reg <= {(TAGQ_PTR_W + 1) {1'b0}};
      rd_second_reg   <= 1'b0;
    end else begin
      if (tagq_push) begin
        tagq_wr_ptr_reg <= tagq_wr_ptr_reg + 1'b1;
      end
      if (tagq_pop) begin
        tagq_rd_ptr_reg <= tagq_rd_ptr_reg + 1'b1;
      end
      if (rd_beat) begin
        rd_second_reg <= ~rd_second_reg;
      end
    end
    if (tagq_push) begin
      tagq_ctag_reg[tagq_wr_ptr_reg[TAGQ_PTR_W-1:0]] <= rd_issue_ctag;
      tagq_mrr_reg[tagq_wr_ptr_reg[TAGQ_PTR_W-1:0]]  <= rd_issue_mrr;
    end
  end

  // PHY data register
  reg phy_beat_valid_reg;
  reg phy_beat_second_reg;
  reg phy_beat_mrr_reg;
  reg [CTAG_W-1:0] phy_beat_ctag_reg;
  reg [BEAT_W-1:0] phy_beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_beat_valid_reg <= 1'b0;
    end else begin
      phy_beat_valid_reg <= rd_beat;
    end
    phy_beat_second_reg <= rd_second_reg;
    phy_beat_mrr_reg    <= tagq_mrr_reg[tagq_rd_ptr_reg[TAGQ_PTR_W-1:0]];
    phy_beat_ctag_reg   <= tagq_ctag_reg[tagq_rd_ptr_reg[TAGQ_PTR_W-1:0]];
    phy_beat_data_reg   <= phy_rd_data;
  end

  // =====================================================================
  // ECC DECODE
  // =====================================================================

  // With ECC on, PHY beats reach the return register through two more
  // stages, and check-byte fills never do
  wire dec_valid;
  wire dec_second;
  wire [CTAG_W-1:0] dec_ctag;
  wire [BEAT_W-1:0] dec_data;
  wire [`KMC_RESP_W-1:0] dec_resp;

  generate
    if (ECC_PRESENT != 0) begin : g_ecc
      wire rmw_beat_valid;
      wire [SLOT_W-1:0] rmw_beat_slot;
      wire rmw_beat_half;
      wire [BEAT_W-1:0] rmw_beat_data;
      wire [3:0] rmw_beat_bad;
      wire [7:0] upd_poison;

      kmc_dp_ecc #(
          .CIDX_W(CIDX_W)
      ) u_ecc (
          .clk           (clk),
          .rst_n         (rst_n),
          .ecc_on        (ecc_on),
          .rd_issue_valid(rd_issue_valid),
          .rd_issue_mrr  (rd_issue_mrr),
          .rd_issue_kind (rd_issue_kind),
          .rd_issue_index(rd_issue_index),
          .rd_issue_rank (rd_issue_rank),
          .rd_issue_bank (rd_issue_bank),
          .rd_issue_row  (rd_issue_row),
          .rd_issue_lcol (rd_issue_lcol),
          .rd_issue_target(rd_issue_target),
          .tag_push      (tagq_push),
          .tag_pop       (tagq_pop),
          .rd_beat       (rd_beat),
          .beat_valid    (phy_beat_valid_reg),
          .beat_second   (phy_beat_second_reg),
          .beat_mrr      (phy_beat_mrr_reg),
          .beat_ctag     (phy_beat_ctag_reg),
          .beat_data     (phy_beat_data_reg),
          .dec_valid     (dec_valid),
          .dec_second    (dec_second),
          .dec_ctag      (dec_ctag),
          .dec_data      (dec_data),
          .dec_resp      (dec_resp),
          .rmw_valid     (rmw_beat_valid),
          .rmw_slot      (rmw_beat_slot),
          .rmw_half      (rmw_beat_half),
          .rmw_data      (rmw_beat_data),
          .rmw_bad       (rmw_beat_bad),
          .scrub_valid   (scrub_valid),
          .scrub_slot    (scrub_slot),
          .scrub_beat_valid(scrub_beat_valid),
          .scrub_beat_bad(scrub_beat_bad),
          .scrub_beat_fixed(scrub_beat_fixed),
          .buf_wr_en     (ram_wr_en),
          .buf_wr_addr   (ram_wr_addr),
          .buf_wr_data   (ram_wr_data),
          .wr_issue_valid(wr_issue_valid),
          .wr_issue_slot (wr_issue_slot),
          .wr_issue_ecc  (wr_issue_ecc),
          .wr_issue_index(wr_issue_index),
          .wr_issue_sub  (wr_issue_sub),
          .wr_out_valid  (wr_done_valid_reg),
          .wr_out_slot   (wr_done_slot_reg),
          .wr_done_valid (ecc_wr_done_valid),
          .wr_done_slot  (ecc_wr_done_slot),
          .upd_slot      (upd_slot),
          .upd_mask      (slot_mask_of_upd),
          .upd_poison    (upd_poison),
          .look_valid    (look_valid),
          .look_index    (look_index),
          .look_sub      (look_sub),
          .look_check    (look_check),
          .fill_valid    (fill_valid),
          .fill_index    (fill_index),
          .fill_half     (fill_half),
          .fill_data     (fill_data),
          .upd_valid     (upd_valid),
          .upd_index     (upd_index),
          .upd_sub       (upd_sub),
          .upd_check     (upd_check),
          .upd_words     (upd_words),
          .upd_ready     (upd_ready),
          .ev_corr       (ev_ecc_corr),
          .ev_uncorr     (ev_ecc_uncorr),
          .log_valid     (ecc_log_valid),
          .log_entry     (ecc_log)
      );

      kmc_dp_rmw u_rmw (
          .clk            (clk),
          .rst_n          (rst_n),
          .beat_valid     (rmw_beat_valid),
          .beat_slot      (rmw_beat_slot),
          .beat_half      (rmw_beat_half),
          .beat_data      (rmw_beat_data),
          .beat_bad       (rmw_beat_bad),
          .scrub_valid    (scrub_valid),
          .scrub_slot     (scrub_slot),
          .read_busy      (wo_read | merge_read),
          .write_busy     (port_write),
          .ram_rd_data    (ram_rd_data),
          .slot_mask      (slot_mask_of_rmw),
          .rmw_read       (rmw_read),
          .rmw_write      (rmw_write),
          .rmw_slot       (rmw_slot),
          .rmw_data       (rmw_data),
          .rmw_mask       (rmw_mask),
          .rmw_done_valid (rmw_done_valid),
          .rmw_done_slot  (rmw_done_slot),
          .rmw_done_poison(rmw_done_poison),
          .port_write     (port_write),
          .port_slot      (port_slot),
          .port_merge     (port_merge),
          .port_strb      (port_strb),
          .ib_write       (ib_write),
          .ib_slot        (ib_slot),
          .upd_slot       (upd_slot),
          .upd_poison     (upd_poison),
          .fwd_slot       (ret_fwd_info[FWDQ_W-1-:SLOT_W]),
          .fwd_half       (ret_fwd_second),
          .fwd_poison     (fwd_poison)
      );

      assign ev_ecc_poison = rmw_done_valid & rmw_done_poison;
    end else begin : g_no_ecc
      assign dec_valid = 1'b0;
      assign dec_second = 1'b0;
      assign dec_ctag = {CTAG_W{1'b0}};
      assign dec_data = {BEAT_W{1'b0}};
      assign dec_resp = `KMC_RESP_OKAY;
      assign ecc_wr_done_valid = 1'b0;
      assign ecc_wr_done_slot = {SLOT_W{1'b0}};
      assign upd_slot = {SLOT_W{1'b0}};
      assign look_valid = 1'b0;
      assign look_index = {CIDX_W{1'b0}};
      assign look_sub = 3'd0;
      assign fill_valid = 1'b0;
      assign fill_index = {CIDX_W{1'b0}};
      assign fill_half = 1'b0;
      assign fill_data = {BEAT_W{1'b0}};
      assign upd_valid = 1'b0;
      assign upd_index = {CIDX_W{1'b0}};
      assign upd_sub = 3'd0;
      assign upd_check = 64'd0;
      assign upd_words = 8'd0;
      assign ev_ecc_corr = 3'd0;
      assign ev_ecc_uncorr = 3'd0;
      assign ecc_log_valid = 1'b0;
      assign ecc_log = {`KMC_ECC_LOG_W{1'b0}};
      assign rmw_read = {HALVES{1'b0}};
      assign rmw_write = {HALVES{1'b0}};
      assign rmw_slot = {SLOT_W{1'b0}};
      assign rmw_data = {BEAT_W{1'b0}};
      assign rmw_mask = {BEAT_BYTES{1'b0}};
      assign rmw_done_valid = 1'b0;
      assign rmw_done_slot = {SLOT_W{1'b0}};
      assign rmw_done_poison = 1'b0;
      assign scrub_beat_valid = 1'b0;
      assign scrub_beat_bad = 1'b0;
      assign scrub_beat_fixed = 1'b0;
      assign ev_ecc_poison = 1'b0;
      assign fwd_poison = 1'b0;
    end
  endgenerate

  // Beat that takes the return register from the PHY side
  wire phy_takes_ret = ecc_on ? dec_valid : phy_beat_valid_reg & ~phy_beat_mrr_reg;
  wire ret_phy_second = ecc_on ? dec_second : phy_beat_second_reg;
  wire [CTAG_W-1:0] ret_phy_ctag = ecc_on ? dec_ctag : phy_beat_ctag_reg;
  wire [BEAT_W-1:0] ret_phy_data = ecc_on ? dec_data : phy_beat_data_reg;
  wire [`KMC_RESP_W-1:0] ret_phy_resp = ecc_on ? dec_resp : `KMC_RESP_OKAY;

  // =====================================================================
  // FORWARDED READS
  // =====================================================================

  reg [FWDQ_W-1:0] fwdq_reg[0:FWDQ_DEPTH-1];
  reg [FWDQ_PTR_W:0] fwdq_wr_ptr_reg;
  reg [FWDQ_PTR_W:0] fwdq_rd_ptr_reg;
  reg fwd_head_second_reg;

  wire fwdq_empty = fwdq_wr_ptr_reg == fwdq_rd_ptr_reg;
  wire [FWDQ_W-1:0] fwdq_head = fwdq_reg[fwdq_rd_ptr_reg[FWDQ_PTR_W-1:0]];
  assign fwd_head_slot = fwdq_head[FWDQ_W-1-:SLOT_W];

  // In flight from the buffer, and a holding register for a beat that
  // lost the return register to PHY data
  reg fwd_flight_valid_reg;
  reg fwd_flight_second_reg;
  reg [FWDQ_W-1:0] fwd_flight_info_reg;
  reg fwd_hold_valid_reg;
  reg fwd_hold_second_reg;
  reg [FWDQ_W-1:0] fwd_hold_info_reg;
  reg [BEAT_W-1:0] fwd_hold_data_reg;

  wire [BEAT_W-1:0] fwd_flight_data = ram_rd_data[fwd_flight_second_reg*BEAT_W+:BEAT_W];

  // Read a forwarded beat only if it is sure to find room, even when PHY
  // data takes the return register in each of the next cycles
  wire fwd_room = (~fwd_hold_valid_reg & ~fwd_flight_valid_reg) |
        (~phy_takes_ret & ~(fwd_hold_valid_reg & fwd_flight_valid_reg));
  wire [HALVES-1:0] port_busy = wo_read | merge_read | rmw_read;
  wire fwd_issue = ~fwdq_empty & fwd_room & ~port_busy[fwd_head_second_reg];
  wire fwdq_pop = fwd_issue & fwd_head_second_reg;

  assign fwd_read = {fwd_issue & fwd_head_second_reg, fwd_issue & ~fwd_head_second_reg};

  wire fwd_hold_load = fwd_flight_valid_reg & (phy_takes_ret | fwd_hold_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fwdq_wr_ptr_reg      <= {(FWDQ_PTR_W + 1) {1'b0}};
      fwdq_rd_ptr_reg      <= {(FWDQ_PTR_W + 1) {1'b0}};
      fwd_head_second_reg  <= 1'b0;
      fwd_flight_valid_reg <= 1'b0;
      fwd_hold_valid_reg   <= 1'b0;
    end else begin
      if (fwd_valid) begin
        fwdq_wr_ptr_reg <= fwdq_wr_ptr_reg + 1'b1;
      end
      if (fwdq_pop) begin
        fwdq_rd_ptr_reg <= fwdq_rd_ptr_reg + 1'b1;
      end
      if (fwd_issue) begin
        fwd_head_second_reg <= ~fwd_head_second_reg;
      end
      fwd_flight_valid_reg <= fwd_issue;
      fwd_hold_valid_reg   <= fwd_hold_load | (fwd_hold_valid_reg & phy_takes_ret);
    end
    if (fwd_valid) begin
      fwdq_reg[fwdq_wr_ptr_reg[FWDQ_PTR_W-1:0]] <= {fwd_slot, fwd_entry, fwd_ctag};
    end
    fwd_flight_second_reg <= fwd_head_second_reg;
    fwd_flight_info_reg   <= fwdq_head;
    if (fwd_hold_load) begin
      fwd_hold_second_reg <= fwd_flight_second_reg;
      fwd_hold_info_reg   <= fwd_flight_info_reg;
      fwd_hold_data_reg   <= fwd_flight_data;
    end
  end

  // =====================================================================
  // RETURN REGISTERS
  // =====================================================================

  // PHY data first, then the held beat, then the beat just read. A
  // forward is done in the cycle after its second beat was returned.
  reg ret_valid_reg;
  reg ret_beat_reg;
  reg [`KMC_RESP_W-1:0] ret_resp_reg;
  reg [CTAG_W-1:0] ret_ctag_reg;
  reg [BEAT_W-1:0] ret_data_reg;
  reg ret_fwd_last_reg;
  reg [SLOT_W-1:0] ret_fwd_slot_reg;
  reg [ENTRY_W-1:0] ret_fwd_entry_reg;
  reg fwd_done_valid_reg;
  reg [SLOT_W-1:0] fwd_done_slot_reg;
  reg [ENTRY_W-1:0] fwd_done_entry_reg;
  reg mrr_valid_reg;
  reg [CTAG_W-1:0] mrr_ctag_reg;
  reg [`KMC_MRD_W-1:0] mrr_data_reg;

  wire ret_from_hold = ~phy_takes_ret & fwd_hold_valid_reg;
  wire ret_from_flight = ~phy_takes_ret & ~fwd_hold_valid_reg & fwd_flight_valid_reg;
  assign ret_fwd_second = fwd_hold_valid_reg ? fwd_hold_second_reg : fwd_flight_second_reg;
  assign ret_fwd_info = fwd_hold_valid_reg ? fwd_hold_info_reg : fwd_flight_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg      <= 1'b0;
      ret_fwd_last_reg   <= 1'b0;
      fwd_done_valid_reg <= 1'b0;
      mrr_valid_reg      <= 1'b0;
    end else begin
      ret_valid_reg      <= phy_takes_ret | ret_from_hold | ret_from_flight;
      ret_fwd_last_reg   <= (ret_from_hold | ret_from_flight) & ret_fwd_second;
      fwd_done_valid_reg <= ret_fwd_last_reg;
      mrr_valid_reg      <= phy_beat_valid_reg & phy_beat_mrr_reg & ~phy_beat_second_reg;
    end
    if (phy_takes_ret) begin
      ret_beat_reg <= ret_phy_second;
      ret_ctag_reg <= ret_phy_ctag;
      ret_data_reg <= ret_phy_data;
      ret_resp_reg <= ret_phy_resp;
    end else begin
      ret_resp_reg <= fwd_poison ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
      ret_beat_reg <= ret_fwd_second;
      ret_ctag_reg <= ret_fwd_info[CTAG_W-1:0];
      ret_data_reg <= fwd_hold_valid_reg ? fwd_hold_data_reg : fwd_flight_data;
    end
    ret_fwd_slot_reg   <= ret_fwd_info[FWDQ_W-1-:SLOT_W];
    ret_fwd_entry_reg  <= ret_fwd_info[CTAG_W+:ENTRY_W];
    fwd_done_slot_reg  <= ret_fwd_slot_reg;
    fwd_done_entry_reg <= ret_fwd_entry_reg;
    mrr_ctag_reg       <= phy_beat_ctag_reg;
    mrr_data_reg       <= phy_beat_data_reg[`KMC_MRD_W-1:0];
  end

  assign ret_valid = ret_valid_reg;
  // The port field is always zero in a one-port build
  assign ret_port = NUM_PORTS > 1 ? ret_ctag_reg[CTAG_W-1-:`KMC_PORT_W] : {`KMC_PORT_W{1'b0}};
  assign ret_tag = ret_ctag_reg[`KMC_TAG_W-1:0];
  assign ret_beat = ret_beat_reg;
  assign ret_resp = ret_resp_reg;
  assign ret_data = ret_data_reg;
  assign fwd_done_valid = fwd_done_valid_reg;
  assign fwd_done_slot = fwd_done_slot_reg;
  assign fwd_done_entry = fwd_done_entry_reg;
  assign mrr_valid = mrr_valid_reg;
  assign mrr_ctag = mrr_ctag_reg;
  assign mrr_data = mrr_data_reg;

endmodule
