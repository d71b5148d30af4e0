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
    input  wire                      wbuf_lost,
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
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam CTAG_W = `KMC_CTAG_W;

  // BUFFER PORTS PER HALF
  wire [HALVES*BEAT_W-1:0] ram_rd_data;
  wire [HALVES-1:0] wo_read;
  wire [HALVES-1:0] merge_read;
  wire [HALVES-1:0] fwd_want;
  wire [SLOT_W-1:0] fwd_head_slot;
  wire [HALVES-1:0] rmw_read;
  wire [HALVES-1:0] rmw_write;
  wire [SLOT_W-1:0] rmw_slot;
  wire [BEAT_W-1:0] rmw_data;
  wire [BEAT_BYTES-1:0] rmw_mask;
  wire fwd_poison;
  wire [SLOT_W-1:0] upd_slot;

  // Read only by the ECC side, which a build without ECC leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALVES-1:0] ram_wr_en;
  wire [HALVES*SLOT_W-1:0] ram_wr_addr;
  wire [HALVES*BEAT_W-1:0] ram_wr_data;
  wire [HALVES-1:0] port_write;
  wire [HALVES-1:0] ib_write;
  wire [HALVES*BEAT_BYTES-1:0] slot_mask_of_rmw;
  wire [HALVES*SLOT_W-1:0] port_slot;
  wire [HALVES-1:0] port_merge;
  wire [HALVES*BEAT_BYTES-1:0] port_strb;
  wire [HALVES*BEAT_BYTES-1:0] slot_mask_of_upd;
  wire ret_fwd_second;
  wire [SLOT_W-1:0] ret_fwd_slot;
  wire tagq_push;
  wire tagq_pop;
  wire rd_beat;
  wire phy_beat_valid;
  wire phy_beat_second;
  wire phy_beat_mrr;
  wire [CTAG_W-1:0] phy_beat_ctag;
  wire [BEAT_W-1:0] phy_beat_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE COMPLETION
  wire wr_out_valid;
  wire [SLOT_W-1:0] wr_out_slot;
  wire ecc_wr_done_valid;
  wire [SLOT_W-1:0] ecc_wr_done_slot;

  assign wr_done_valid = ecc_on ? ecc_wr_done_valid : wr_out_valid;
  assign wr_done_slot  = ecc_on ? ecc_wr_done_slot : wr_out_slot;

  // =====================================================================
  // WRITE BUFFER
  // =====================================================================

  kmc_dp_write #(
      .LAT_W(LAT_W)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_latency   (write_latency),
      .wd_valid        (wd_valid),
      .wd_data         (wd_data),
      .wd_strb         (wd_strb),
      .wbuf_valid      (wbuf_valid),
      .wbuf_slot       (wbuf_slot),
      .wbuf_merge      (wbuf_merge),
      .wbuf_lost       (wbuf_lost),
      .merge_done_valid(merge_done_valid),
      .merge_done_slot (merge_done_slot),
      .wr_issue_valid  (wr_issue_valid),
      .wr_issue_slot   (wr_issue_slot),
      .wr_out_valid    (wr_out_valid),
      .wr_out_slot     (wr_out_slot),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_data     (phy_wr_data),
      .phy_wr_mask     (phy_wr_mask),
      .ib_valid        (ib_valid),
      .ib_half         (ib_half),
      .ib_slot         (ib_slot),
      .ib_data         (ib_data),
      .ib_mask         (ib_mask),
      .ib_ready        (ib_ready),
      .int_done_valid  (int_done_valid),
      .int_done_slot   (int_done_slot),
      .rmw_read        (rmw_read),
      .rmw_write       (rmw_write),
      .rmw_slot        (rmw_slot),
      .rmw_data        (rmw_data),
      .rmw_mask        (rmw_mask),
      .fwd_want        (fwd_want),
      .fwd_head_slot   (fwd_head_slot),
      .upd_slot        (upd_slot),
      .wo_read         (wo_read),
      .merge_read      (merge_read),
      .port_write      (port_write),
      .ib_write        (ib_write),
      .port_slot       (port_slot),
      .port_merge      (port_merge),
      .port_strb       (port_strb),
      .slot_mask_of_upd(slot_mask_of_upd),
      .slot_mask_of_rmw(slot_mask_of_rmw),
      .ram_rd_data     (ram_rd_data),
      .ram_wr_en       (ram_wr_en),
      .ram_wr_addr     (ram_wr_addr),
      .ram_wr_data     (ram_wr_data)
  );

  // =====================================================================
  // READ RETURN
  // =====================================================================

  // With ECC on, PHY beats reach the return register through the two
  // decode stages of kmc_dp_ecc, and check-byte fills never do
  wire dec_valid;
  wire dec_second;
  wire [CTAG_W-1:0] dec_ctag;
  wire [BEAT_W-1:0] dec_data;
  wire [`KMC_RESP_W-1:0] dec_resp;

  kmc_dp_read #(
      .NUM_PORTS(NUM_PORTS)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .ecc_on        (ecc_on),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_mrr  (rd_issue_mrr),
      .rd_issue_ctag (rd_issue_ctag),
      .phy_rd_valid  (phy_rd_valid),
      .phy_rd_data   (phy_rd_data),
      .tagq_push     (tagq_push),
      .tagq_pop      (tagq_pop),
      .rd_beat       (rd_beat),
      .beat_valid    (phy_beat_valid),
      .beat_second   (phy_beat_second),
      .beat_mrr      (phy_beat_mrr),
      .beat_ctag     (phy_beat_ctag),
      .beat_data     (phy_beat_data),
      .dec_valid     (dec_valid),
      .dec_second    (dec_second),
      .dec_ctag      (dec_ctag),
      .dec_data      (dec_data),
      .dec_resp      (dec_resp),
      .fwd_valid     (fwd_valid),
      .fwd_slot      (fwd_slot),
      .fwd_entry     (fwd_entry),
      .fwd_ctag      (fwd_ctag),
      .fwd_done_valid(fwd_done_valid),
      .fwd_done_slot (fwd_done_slot),
      .fwd_done_entry(fwd_done_entry),
      .port_busy     (wo_read | merge_read | rmw_read),
      .ram_rd_data   (ram_rd_data),
      .fwd_want      (fwd_want),
      .fwd_head_slot (fwd_head_slot),
      .ret_fwd_second(ret_fwd_second),
      .ret_fwd_slot  (ret_fwd_slot),
      .fwd_poison    (fwd_poison),
      .ret_valid     (ret_valid),
      .ret_port      (ret_port),
      .ret_tag       (ret_tag),
      .ret_beat      (ret_beat),
      .ret_resp      (ret_resp),
      .ret_data      (ret_data),
      .mrr_valid     (mrr_valid),
      .mrr_ctag      (mrr_ctag),
      .mrr_data      (mrr_data)
  );

  // =====================================================================
  // ECC DECODE AND READ-MODIFY-WRITE
  // =====================================================================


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
          .clk             (clk),
          .rst_n           (rst_n),
          .ecc_on          (ecc_on),
          .rd_issue_valid  (rd_issue_valid),
          .rd_issue_mrr    (rd_issue_mrr),
          .rd_issue_kind   (rd_issue_kind),
          .rd_issue_index  (rd_issue_index),
          .rd_issue_rank   (rd_issue_rank),
          .rd_issue_bank   (rd_issue_bank),
          .rd_issue_row    (rd_issue_row),
          .rd_issue_lcol   (rd_issue_lcol),
          .rd_issue_target (rd_issue_target),
          .tag_push        (tagq_push),
          .tag_pop         (tagq_pop),
          .rd_beat         (rd_beat),
          .beat_valid      (phy_beat_valid),
          .beat_second     (phy_beat_second),
          .beat_mrr        (phy_beat_mrr),
          .beat_ctag       (phy_beat_ctag),
          .beat_data       (phy_beat_data),
          .dec_valid       (dec_valid),
          .dec_second      (dec_second),
          .dec_ctag        (dec_ctag),
          .dec_data        (dec_data),
          .dec_resp        (dec_resp),
          .rmw_valid       (rmw_beat_valid),
          .rmw_slot        (rmw_beat_slot),
          .rmw_half        (rmw_beat_half),
          .rmw_data        (rmw_beat_data),
          .rmw_bad         (rmw_beat_bad),
          .scrub_valid     (scrub_valid),
          .scrub_slot      (scrub_slot),
          .scrub_beat_valid(scrub_beat_valid),
          .scrub_beat_bad  (scrub_beat_bad),
          .scrub_beat_fixed(scrub_beat_fixed),
          .buf_wr_en       (ram_wr_en),
          .buf_wr_addr     (ram_wr_addr),
          .buf_wr_data     (ram_wr_data),
          .wr_issue_valid  (wr_issue_valid),
          .wr_issue_slot   (wr_issue_slot),
          .wr_issue_ecc    (wr_issue_ecc),
          .wr_issue_index  (wr_issue_index),
          .wr_issue_sub    (wr_issue_sub),
          .wr_out_valid    (wr_out_valid),
          .wr_out_slot     (wr_out_slot),
          .wr_done_valid   (ecc_wr_done_valid),
          .wr_done_slot    (ecc_wr_done_slot),
          .upd_slot        (upd_slot),
          .upd_mask        (slot_mask_of_upd),
          .upd_poison      (upd_poison),
          .look_valid      (look_valid),
          .look_index      (look_index),
          .look_sub        (look_sub),
          .look_check      (look_check),
          .fill_valid      (fill_valid),
          .fill_index      (fill_index),
          .fill_half       (fill_half),
          .fill_data       (fill_data),
          .upd_valid       (upd_valid),
          .upd_index       (upd_index),
          .upd_sub         (upd_sub),
          .upd_check       (upd_check),
          .upd_words       (upd_words),
          .upd_ready       (upd_ready),
          .ev_corr         (ev_ecc_corr),
          .ev_uncorr       (ev_ecc_uncorr),
          .log_valid       (ecc_log_valid),
          .log_entry       (ecc_log)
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
          .fwd_slot       (ret_fwd_slot),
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

endmodule
