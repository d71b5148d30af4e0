// Command queues, write and read datapath and check-byte cache of one channel.
`include "kmc_defs.vh"

module kmc_channel_queues #(
    parameter NUM_PORTS   = 4,
    parameter ECC_PRESENT = 1
) (
    input wire clk,
    input wire rst_n,

    // GRANT FROM ARBITER
    input  wire                    grant_valid,
    input  wire [ `KMC_PORT_W-1:0] grant_port,
    input  wire [  `KMC_REQ_W-1:0] grant_req,
    output wire [`KMC_RDQ_IDX_W:0] rd_free,
    output wire [`KMC_WRQ_IDX_W:0] wr_free,

    // LINES AT THE HEADS OF THE REQUEST FIFOS
    // Only the check-byte cache looks them up
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*NUM_PORTS*(`KMC_RANK_W+`KMC_BANK_W+`KMC_ROW_W+`KMC_LCOL_W)-1:0] arb_head_line,
    /* verilator lint_on UNUSEDSIGNAL */

    // WRITE BEATS AND RETURNS
    input  wire                   wd_valid,
    input  wire [`KMC_DATA_W-1:0] wd_data,
    input  wire [`KMC_STRB_W-1:0] wd_strb,
    output wire                   ret_valid,
    output wire [`KMC_PORT_W-1:0] ret_port,
    output wire [ `KMC_TAG_W-1:0] ret_tag,
    output wire                   ret_beat,
    output wire [`KMC_RESP_W-1:0] ret_resp,
    output wire [`KMC_DATA_W-1:0] ret_data,
    output wire                   wdone_valid,
    output wire [`KMC_PORT_W-1:0] wdone_port,
    output wire [ `KMC_TAG_W-1:0] wdone_tag,
    output wire [`KMC_RESP_W-1:0] wdone_resp,

    // CONFIGURATION
    // Only the WL field, the age caps and the scrub fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `KMC_TSET_W-1:0] timing_active,
    input wire [`KMC_SCHEDCFG_W-1:0] sched_cfg,
    input wire [  `KMC_ECCCFG_W-1:0] ecc_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       ecc_enable,

    // QUEUE STATE TO SCHEDULER
    output wire [`KMC_RDQ_DEPTH-1:0] rdq_valid,
    output wire [`KMC_RDQ_DEPTH-1:0] rdq_ready,
    output wire [`KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank,
    output wire [`KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank,
    output wire [`KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row,
    output wire [`KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rdq_lcol,
    output wire [`KMC_RDQ_DEPTH-1:0] rdq_hit,
    output wire [`KMC_RDQ_DEPTH-1:0] rdq_urgent,
    output wire [`KMC_RDQ_DEPTH-1:0] rdq_capped,
    output wire [`KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rdq_ctag,
    output wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older,
    output wire [`KMC_WRQ_DEPTH-1:0] wrq_valid,
    output wire [`KMC_WRQ_DEPTH-1:0] wrq_ready,
    output wire [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank,
    output wire [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank,
    output wire [`KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row,
    output wire [`KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wrq_lcol,
    output wire [`KMC_WRQ_DEPTH-1:0] wrq_hit,
    output wire [`KMC_WRQ_DEPTH-1:0] wrq_urgent,
    output wire [`KMC_WRQ_DEPTH-1:0] wrq_capped,
    output wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older,
    output wire [`KMC_RDQ_IDX_W:0] rdq_count,
    output wire [`KMC_WRQ_IDX_W:0] wrq_count,
    output wire rd_wait_wr,
    output wire wr_wait_rd,
    output wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_busy,

    // PICKS AND BANK STATE
    input wire col_cmd_valid,
    input wire col_cmd_write,
    input wire [`KMC_RDQ_IDX_W-1:0] col_cmd_index,
    input wire row_cmd_valid,
    input wire [`KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [`KMC_ROW_W-1:0] row_cmd_row,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input wire [`KMC_RANKS*`KMC_BANKS*`KMC_ROW_W-1:0] bank_row,

    // ISSUED COLUMN COMMANDS
    input wire rd_issue_valid,
    input wire rd_issue_mrr,
    input wire [`KMC_CTAG_W-1:0] rd_issue_ctag,
    input wire wr_issue_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    output wire dp_mrr_valid,
    output wire [`KMC_CTAG_W-1:0] dp_mrr_ctag,
    output wire [`KMC_MRD_W-1:0] dp_mrr_data,

    // EVENTS
    output wire [2:0] ev_ecc_corr,
    output wire [2:0] ev_ecc_uncorr,
    output wire ev_ecc_poison,
    output wire ecc_log_valid,
    output wire [`KMC_ECC_LOG_W-1:0] ecc_log,
    output wire ev_scrub_corr,
    output wire ev_scrub_drop,

    // PHY DATA
    output wire                   phy_wr_valid,
    output wire [`KMC_DATA_W-1:0] phy_wr_data,
    output wire [`KMC_STRB_W-1:0] phy_wr_mask,
    input  wire                   phy_rd_valid,
    input  wire [`KMC_DATA_W-1:0] phy_rd_data
);

  // QUEUE AND DATAPATH HANDSHAKES
  wire                      wbuf_valid;
  wire [`KMC_WRQ_IDX_W-1:0] wbuf_slot;
  wire                      wbuf_merge;
  wire                      wbuf_lost;
  wire                      merge_done_valid;
  wire [`KMC_WRQ_IDX_W-1:0] merge_done_slot;
  wire                      wr_done_valid;
  wire [`KMC_WRQ_IDX_W-1:0] wr_done_slot;
  wire                      fwd_valid;
  wire [`KMC_WRQ_IDX_W-1:0] fwd_slot;
  wire [`KMC_RDQ_IDX_W-1:0] fwd_entry;
  wire [   `KMC_CTAG_W-1:0] fwd_ctag;
  wire                      fwd_done_valid;
  wire [`KMC_WRQ_IDX_W-1:0] fwd_done_slot;
  wire [`KMC_RDQ_IDX_W-1:0] fwd_done_entry;

  // INLINE ECC
  // A build without ECC has no check-byte cache to read these
  /* verilator lint_off UNUSEDSIGNAL */
  localparam CIDX_W = 5;
  wire                      ecc_on = ecc_enable & (ECC_PRESENT != 0);
  wire                      int_valid;
  wire [    `KMC_REQ_W-1:0] int_req;
  wire [               1:0] int_kind;
  wire                      int_wait;
  wire [`KMC_WRQ_IDX_W-1:0] int_target;
  wire                      rmw_req_valid;
  wire [`KMC_WRQ_IDX_W-1:0] rmw_req_slot;
  wire [        CIDX_W-1:0] rmw_req_index;
  wire [   `KMC_RANK_W-1:0] rmw_req_rank;
  wire [   `KMC_BANK_W-1:0] rmw_req_bank;
  wire [    `KMC_ROW_W-1:0] rmw_req_row;
  wire [   `KMC_LCOL_W-1:0] rmw_req_lcol;
  wire                      rmw_done_valid;
  wire [`KMC_WRQ_IDX_W-1:0] rmw_done_slot;
  wire                      rmw_done_poison;
  wire                      scrub_valid;
  wire [`KMC_WRQ_IDX_W-1:0] scrub_slot;
  wire                      scrub_keep;
  wire                      scrub_beat_valid;
  wire                      scrub_beat_bad;
  wire                      scrub_beat_fixed;

  // The merge of a scrub write-back reports a drop as poison
  wire                      scrub_merge = scrub_valid & (rmw_done_slot == scrub_slot);
  wire                      cmdq_rmw_poison = scrub_merge ? ~scrub_keep : rmw_done_poison;
  wire [`KMC_WRQ_IDX_W-1:0] rd_issue_target;
  wire                      int_ready;
  wire [`KMC_WRQ_IDX_W-1:0] int_slot;
  wire                      int_done_valid;
  wire [`KMC_WRQ_IDX_W-1:0] int_done_slot;
  wire                      ecc_block;
  wire                      ecc_wait;
  wire [        CIDX_W-1:0] ecc_index;
  wire                      ecc_fill_now;
  wire                      ecc_fill_taken;
  wire                      fill_pick_valid;
  wire [        CIDX_W-1:0] fill_pick_index;
  wire                      pin_wr_valid;
  wire [        CIDX_W-1:0] pin_wr_index;
  wire                      unpin_fwd_valid;
  wire [        CIDX_W-1:0] unpin_fwd_index;
  wire                      pin_drop_valid;
  wire [        CIDX_W-1:0] pin_drop_index;
  wire [               1:0] rd_issue_kind;
  wire [        CIDX_W-1:0] rd_issue_index;
  wire [   `KMC_RANK_W-1:0] rd_issue_rank;
  wire [   `KMC_BANK_W-1:0] rd_issue_bank;
  wire [    `KMC_ROW_W-1:0] rd_issue_row;
  wire [   `KMC_LCOL_W-1:0] rd_issue_lcol;
  wire                      wr_issue_ecc;
  wire [        CIDX_W-1:0] wr_issue_index;
  wire [               2:0] wr_issue_sub;
  wire                      ib_valid;
  wire                      ib_half;
  wire [`KMC_WRQ_IDX_W-1:0] ib_slot;
  wire [   `KMC_DATA_W-1:0] ib_data;
  wire [   `KMC_STRB_W-1:0] ib_mask;
  wire                      ib_ready;
  wire                      look_valid;
  wire [        CIDX_W-1:0] look_index;
  wire [               2:0] look_sub;
  wire [              63:0] look_check;
  wire                      fill_valid;
  wire [        CIDX_W-1:0] fill_index;
  wire                      fill_half;
  wire [   `KMC_DATA_W-1:0] fill_data;
  wire                      upd_valid;
  wire [        CIDX_W-1:0] upd_index;
  wire [               2:0] upd_sub;
  wire [              63:0] upd_check;
  wire [               7:0] upd_words;
  wire                      upd_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  kmc_cmdq #(
      .NUM_PORTS  (NUM_PORTS),
      .ECC_PRESENT(ECC_PRESENT)
  ) u_cmdq (
      .clk             (clk),
      .rst_n           (rst_n),
      .grant_valid     (grant_valid),
      .grant_port      (grant_port),
      .grant_req       (grant_req),
      .int_valid       (int_valid),
      .int_req         (int_req),
      .int_ready       (int_ready),
      .rd_free         (rd_free),
      .wr_free         (wr_free),
      .rd_age_cap      (sched_cfg[`KMC_SCH_RD_CAP]),
      .wr_age_cap      (sched_cfg[`KMC_SCH_WR_CAP]),
      .wdone_valid     (wdone_valid),
      .wdone_port      (wdone_port),
      .wdone_tag       (wdone_tag),
      .wdone_resp      (wdone_resp),
      .rdq_valid       (rdq_valid),
      .rdq_ready       (rdq_ready),
      .rdq_rank        (rdq_rank),
      .rdq_bank        (rdq_bank),
      .rdq_row         (rdq_row),
      .rdq_lcol        (rdq_lcol),
      .rdq_hit         (rdq_hit),
      .rdq_urgent      (rdq_urgent),
      .rdq_capped      (rdq_capped),
      .rdq_ctag        (rdq_ctag),
      .rdq_older       (rdq_older),
      .wrq_valid       (wrq_valid),
      .wrq_ready       (wrq_ready),
      .wrq_rank        (wrq_rank),
      .wrq_bank        (wrq_bank),
      .wrq_row         (wrq_row),
      .wrq_lcol        (wrq_lcol),
      .wrq_hit         (wrq_hit),
      .wrq_urgent      (wrq_urgent),
      .wrq_capped      (wrq_capped),
      .wrq_older       (wrq_older),
      .rdq_count       (rdq_count),
      .wrq_count       (wrq_count),
      .rd_wait_wr      (rd_wait_wr),
      .wr_wait_rd      (wr_wait_rd),
      .bank_busy       (bank_busy),
      .col_pick_valid  (col_cmd_valid),
      .col_pick_write  (col_cmd_write),
      .col_pick_index  (col_cmd_index),
      .row_cmd_valid   (row_cmd_valid),
      .row_cmd_type    (row_cmd_type),
      .row_cmd_rank    (row_cmd_rank),
      .row_cmd_bank    (row_cmd_bank),
      .row_cmd_row     (row_cmd_row),
      .bank_open       (bank_open),
      .bank_row        (bank_row),
      .wbuf_valid      (wbuf_valid),
      .wbuf_slot       (wbuf_slot),
      .wbuf_merge      (wbuf_merge),
      .wbuf_lost       (wbuf_lost),
      .merge_done_valid(merge_done_valid),
      .merge_done_slot (merge_done_slot),
      .wr_done_valid   (wr_done_valid),
      .wr_done_slot    (wr_done_slot),
      .fwd_valid       (fwd_valid),
      .fwd_slot        (fwd_slot),
      .fwd_entry       (fwd_entry),
      .fwd_ctag        (fwd_ctag),
      .fwd_done_valid  (fwd_done_valid),
      .fwd_done_slot   (fwd_done_slot),
      .fwd_done_entry  (fwd_done_entry),
      .ecc_on          (ecc_on),
      .ecc_block       (ecc_block),
      .ecc_wait        (ecc_wait),
      .ecc_index       (ecc_index),
      .ecc_fill_now    (ecc_fill_now),
      .ecc_fill_taken  (ecc_fill_taken),
      .int_kind        (int_kind),
      .int_wait        (int_wait),
      .int_target      (int_target),
      .rmw_req_valid   (rmw_req_valid),
      .rmw_req_slot    (rmw_req_slot),
      .rmw_req_index   (rmw_req_index),
      .rmw_req_rank    (rmw_req_rank),
      .rmw_req_bank    (rmw_req_bank),
      .rmw_req_row     (rmw_req_row),
      .rmw_req_lcol    (rmw_req_lcol),
      .rmw_done_valid  (rmw_done_valid),
      .rmw_done_slot   (rmw_done_slot),
      .rmw_done_poison (cmdq_rmw_poison),
      .int_slot        (int_slot),
      .int_done_valid  (int_done_valid),
      .int_done_slot   (int_done_slot),
      .fill_pick_valid (fill_pick_valid),
      .fill_pick_index (fill_pick_index),
      .pin_wr_valid    (pin_wr_valid),
      .pin_wr_index    (pin_wr_index),
      .unpin_fwd_valid (unpin_fwd_valid),
      .unpin_fwd_index (unpin_fwd_index),
      .pin_drop_valid  (pin_drop_valid),
      .pin_drop_index  (pin_drop_index),
      .rd_issue_kind   (rd_issue_kind),
      .rd_issue_index  (rd_issue_index),
      .rd_issue_rank   (rd_issue_rank),
      .rd_issue_bank   (rd_issue_bank),
      .rd_issue_row    (rd_issue_row),
      .rd_issue_lcol   (rd_issue_lcol),
      .rd_issue_target (rd_issue_target),
      .wr_issue_ecc    (wr_issue_ecc),
      .wr_issue_index  (wr_issue_index),
      .wr_issue_sub    (wr_issue_sub)
  );


  kmc_dp #(
      .NUM_PORTS  (NUM_PORTS),
      .ECC_PRESENT(ECC_PRESENT)
  ) u_dp (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_latency   (timing_active[`KMC_T_WL]),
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
      .wr_done_valid   (wr_done_valid),
      .wr_done_slot    (wr_done_slot),
      .rd_issue_valid  (rd_issue_valid),
      .rd_issue_mrr    (rd_issue_mrr),
      .rd_issue_ctag   (rd_issue_ctag),
      .fwd_valid       (fwd_valid),
      .fwd_slot        (fwd_slot),
      .fwd_entry       (fwd_entry),
      .fwd_ctag        (fwd_ctag),
      .fwd_done_valid  (fwd_done_valid),
      .fwd_done_slot   (fwd_done_slot),
      .fwd_done_entry  (fwd_done_entry),
      .ret_valid       (ret_valid),
      .ret_port        (ret_port),
      .ret_tag         (ret_tag),
      .ret_beat        (ret_beat),
      .ret_resp        (ret_resp),
      .ret_data        (ret_data),
      .mrr_valid       (dp_mrr_valid),
      .mrr_ctag        (dp_mrr_ctag),
      .mrr_data        (dp_mrr_data),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_data     (phy_wr_data),
      .phy_wr_mask     (phy_wr_mask),
      .phy_rd_valid    (phy_rd_valid),
      .phy_rd_data     (phy_rd_data),
      .ecc_on          (ecc_on),
      .rd_issue_kind   (rd_issue_kind),
      .rd_issue_index  (rd_issue_index),
      .rd_issue_rank   (rd_issue_rank),
      .rd_issue_bank   (rd_issue_bank),
      .rd_issue_row    (rd_issue_row),
      .rd_issue_lcol   (rd_issue_lcol),
      .rd_issue_target (rd_issue_target),
      .wr_issue_ecc    (wr_issue_ecc),
      .wr_issue_index  (wr_issue_index),
      .wr_issue_sub    (wr_issue_sub),
      .ib_valid        (ib_valid),
      .ib_half         (ib_half),
      .ib_slot         (ib_slot),
      .ib_data         (ib_data),
      .ib_mask         (ib_mask),
      .ib_ready        (ib_ready),
      .int_done_valid  (int_done_valid),
      .int_done_slot   (int_done_slot),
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
      .ev_ecc_corr     (ev_ecc_corr),
      .ev_ecc_uncorr   (ev_ecc_uncorr),
      .ev_ecc_poison   (ev_ecc_poison),
      .rmw_done_valid  (rmw_done_valid),
      .rmw_done_slot   (rmw_done_slot),
      .rmw_done_poison (rmw_done_poison),
      .ecc_log_valid   (ecc_log_valid),
      .scrub_valid     (scrub_valid),
      .scrub_slot      (scrub_slot),
      .scrub_beat_valid(scrub_beat_valid),
      .scrub_beat_bad  (scrub_beat_bad),
      .scrub_beat_fixed(scrub_beat_fixed),
      .ecc_log         (ecc_log)
  );

  // CHECK-BYTE CACHE
  generate
    if (ECC_PRESENT != 0) begin : g_ecc
      kmc_ecc #(
          .NUM_PORTS(NUM_PORTS),
          .CIDX_W   (CIDX_W)
      ) u_ecc (
          .clk             (clk),
          .rst_n           (rst_n),
          .ecc_on          (ecc_on),
          .scrub_enable    (ecc_cfg[`KMC_ECC_SCRUB_EN]),
          .scrub_interval  (ecc_cfg[`KMC_ECC_SCRUB_INT]),
          .scrub_first_row (ecc_cfg[`KMC_ECC_ROW_FIRST]),
          .scrub_last_row  (ecc_cfg[`KMC_ECC_ROW_LAST]),
          .ev_scrub_corr   (ev_scrub_corr),
          .ev_scrub_drop   (ev_scrub_drop),
          .arb_head_line   (arb_head_line),
          .grant_valid     (grant_valid),
          .grant_port      (grant_port),
          .grant_req       (grant_req),
          .ecc_wait        (ecc_wait),
          .ecc_index       (ecc_index),
          .ecc_block       (ecc_block),
          .ecc_fill_now    (ecc_fill_now),
          .ecc_fill_taken  (ecc_fill_taken),
          .pin_wr_valid    (pin_wr_valid),
          .pin_wr_index    (pin_wr_index),
          .unpin_fwd_valid (unpin_fwd_valid),
          .unpin_fwd_index (unpin_fwd_index),
          .pin_drop_valid  (pin_drop_valid),
          .pin_drop_index  (pin_drop_index),
          .fill_pick_valid (fill_pick_valid),
          .fill_pick_index (fill_pick_index),
          .int_valid       (int_valid),
          .int_req         (int_req),
          .int_kind        (int_kind),
          .int_wait        (int_wait),
          .int_target      (int_target),
          .int_ready       (int_ready),
          .int_slot        (int_slot),
          .rmw_req_valid   (rmw_req_valid),
          .rmw_req_slot    (rmw_req_slot),
          .rmw_req_index   (rmw_req_index),
          .rmw_req_rank    (rmw_req_rank),
          .rmw_req_bank    (rmw_req_bank),
          .rmw_req_row     (rmw_req_row),
          .rmw_req_lcol    (rmw_req_lcol),
          .rmw_done_valid  (rmw_done_valid),
          .rmw_done_slot   (rmw_done_slot),
          .scrub_valid     (scrub_valid),
          .scrub_slot      (scrub_slot),
          .scrub_keep      (scrub_keep),
          .scrub_beat_valid(scrub_beat_valid),
          .scrub_beat_bad  (scrub_beat_bad),
          .scrub_beat_fixed(scrub_beat_fixed),
          .ib_valid        (ib_valid),
          .ib_half         (ib_half),
          .ib_slot         (ib_slot),
          .ib_data         (ib_data),
          .ib_mask         (ib_mask),
          .ib_ready        (ib_ready),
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
          .upd_ready       (upd_ready)
      );
    end else begin : g_no_ecc
      assign ecc_wait   = 1'b0;
      assign ecc_index  = {CIDX_W{1'b0}};
      assign ecc_block  = 1'b0;
      assign ecc_fill_now = 1'b0;
      assign int_valid  = 1'b0;
      assign int_req    = {`KMC_REQ_W{1'b0}};
      assign int_kind   = 2'd0;
      assign int_wait   = 1'b0;
      assign int_target = {`KMC_WRQ_IDX_W{1'b0}};
      assign ib_valid   = 1'b0;
      assign ib_half    = 1'b0;
      assign ib_slot    = {`KMC_WRQ_IDX_W{1'b0}};
      assign ib_data    = {`KMC_DATA_W{1'b0}};
      assign ib_mask    = {`KMC_STRB_W{1'b0}};
      assign look_check = 64'd0;
      assign upd_ready  = 1'b1;
      assign scrub_valid = 1'b0;
      assign scrub_slot = {`KMC_WRQ_IDX_W{1'b0}};
      assign scrub_keep = 1'b0;
      assign ev_scrub_corr = 1'b0;
      assign ev_scrub_drop = 1'b0;
    end
  endgenerate

endmodule
