// One DRAM channel: command queues, scheduler, bank timing, datapath and refresh.
`include "kmc_defs.vh"

module kmc_channel #(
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
    input wire [2*NUM_PORTS*(`KMC_RANK_W+`KMC_BANK_W+`KMC_ROW_W+`KMC_LCOL_W)-1:0] arb_head_line,

    // WRITE BEATS OF THE GRANTED PORT
    input wire                   wd_valid,
    input wire [`KMC_DATA_W-1:0] wd_data,
    input wire [`KMC_STRB_W-1:0] wd_strb,

    // RETURNS TO PORTS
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
    input wire [    `KMC_TSET_W-1:0] timing_set0,
    input wire [    `KMC_TSET_W-1:0] timing_set1,
    input wire [`KMC_SCHEDCFG_W-1:0] sched_cfg,
    input wire [  `KMC_REFCFG_W-1:0] ref_cfg,
    input wire                       ecc_enable,
    input wire [  `KMC_ECCCFG_W-1:0] ecc_cfg,

    // MAINTENANCE COMMANDS
    input  wire                   maint_valid,
    input  wire [ `KMC_CMD_W-1:0] maint_type,
    input  wire [`KMC_RANK_W-1:0] maint_rank,
    input  wire [`KMC_BANK_W-1:0] maint_bank,
    input  wire [ `KMC_MRA_W-1:0] maint_mra,
    input  wire [ `KMC_MRD_W-1:0] maint_mrd,
    output wire                   maint_ready,
    output wire                   mrr_valid,
    output wire [ `KMC_MRD_W-1:0] mrr_data,

    // SWITCH AND POWER HOOKS
    input  wire                   traffic_hold,
    input  wire                   init_done,
    input  wire [ `KMC_RANKS-1:0] ref_freeze,
    input  wire                   swap_req,
    output wire                   swap_done,
    output wire                   timing_sel,
    output wire [`KMC_TSET_W-1:0] timing_active,
    input  wire [ `KMC_RANKS-1:0] ref_pay,
    input  wire                   ref_step_target,
    input  wire                   ref_target_sel,
    output wire [ `KMC_RANKS-1:0] rank_pending,
    output wire [ `KMC_RANKS-1:0] rank_pd,
    output wire [ `KMC_RANKS-1:0] rank_sr,
    output wire [ `KMC_RANKS-1:0] rank_ready,
    output wire [ `KMC_RANKS-1:0] ref_owed,
    output wire [ `KMC_RANKS-1:0] ref_due,
    output wire [ `KMC_RANKS-1:0] ref_due_soon,
    output wire [ `KMC_RANKS-1:0] poll_waiting,
    output wire                   step_ready,
    output wire [ `KMC_RANKS-1:0] ev_ref_postponed,
    output wire                   ev_ref_pullin,
    output wire [ `KMC_RANKS-1:0] ev_ref_overrun,

    // EVENTS
    output wire                      ev_rd,
    output wire                      ev_wr,
    output wire                      ev_ref,
    output wire [               2:0] ev_ecc_corr,
    output wire [               2:0] ev_ecc_uncorr,
    output wire                      ev_ecc_poison,
    output wire                      ecc_log_valid,
    output wire [`KMC_ECC_LOG_W-1:0] ecc_log,
    output wire                      ev_scrub_corr,
    output wire                      ev_scrub_drop,

    // PHY
    output wire [            `KMC_SLOTS-1:0] phy_cmd_valid,
    output wire [ `KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    output wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    output wire [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank,
    output wire [ `KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row,
    output wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col,
    output wire [ `KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra,
    output wire [ `KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd,
    output wire                              phy_wr_valid,
    output wire [           `KMC_DATA_W-1:0] phy_wr_data,
    output wire [           `KMC_STRB_W-1:0] phy_wr_mask,
    input  wire                              phy_rd_valid,
    input  wire [           `KMC_DATA_W-1:0] phy_rd_data
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam NR = `KMC_RANKS;

  // QUEUE STATE TO SCHEDULER
  wire [            RDQ-1:0] rdq_valid;
  wire [            RDQ-1:0] rdq_ready;
  wire [RDQ*`KMC_RANK_W-1:0] rdq_rank;
  wire [RDQ*`KMC_BANK_W-1:0] rdq_bank;
  wire [ RDQ*`KMC_ROW_W-1:0] rdq_row;
  wire [RDQ*`KMC_LCOL_W-1:0] rdq_lcol;
  wire [            RDQ-1:0] rdq_hit;
  wire [            RDQ-1:0] rdq_urgent;
  wire [            RDQ-1:0] rdq_capped;
  wire [RDQ*`KMC_CTAG_W-1:0] rdq_ctag;
  wire [        RDQ*RDQ-1:0] rdq_older;
  wire [            WRQ-1:0] wrq_valid;
  wire [            WRQ-1:0] wrq_ready;
  wire [WRQ*`KMC_RANK_W-1:0] wrq_rank;
  wire [WRQ*`KMC_BANK_W-1:0] wrq_bank;
  wire [ WRQ*`KMC_ROW_W-1:0] wrq_row;
  wire [WRQ*`KMC_LCOL_W-1:0] wrq_lcol;
  wire [            WRQ-1:0] wrq_hit;
  wire [            WRQ-1:0] wrq_urgent;
  wire [            WRQ-1:0] wrq_capped;
  wire [        WRQ*WRQ-1:0] wrq_older;
  wire [   `KMC_RDQ_IDX_W:0] rdq_count;
  wire [   `KMC_WRQ_IDX_W:0] wrq_count;
  wire                       rd_wait_wr;
  wire                       wr_wait_rd;
  wire [             NB-1:0] bank_busy;

  // SCHEDULER PICKS
  wire                       row_cmd_valid;
  wire [     `KMC_CMD_W-1:0] row_cmd_type;
  wire [    `KMC_RANK_W-1:0] row_cmd_rank;
  wire [    `KMC_BANK_W-1:0] row_cmd_bank;
  wire [     `KMC_ROW_W-1:0] row_cmd_row;
  wire [     `KMC_MRA_W-1:0] row_cmd_mra;
  wire [     `KMC_MRD_W-1:0] row_cmd_mrd;
  wire [    `KMC_CTAG_W-1:0] row_cmd_ctag;
  wire                       col_cmd_valid;
  wire                       col_cmd_write;
  wire [    `KMC_RANK_W-1:0] col_cmd_rank;
  wire [    `KMC_BANK_W-1:0] col_cmd_bank;
  wire [    `KMC_LCOL_W-1:0] col_cmd_lcol;
  wire [    `KMC_CTAG_W-1:0] col_cmd_ctag;
  wire [ `KMC_RDQ_IDX_W-1:0] col_cmd_index;

  // BANK STATE TO SCHEDULER AND QUEUES
  wire [             NB-1:0] act_ok;
  wire [             NB-1:0] pre_ok;
  wire [             NB-1:0] rd_ok;
  wire [             NB-1:0] wr_ok;
  wire [             NB-1:0] refpb_ok;
  wire [             NR-1:0] prea_ok;
  wire [             NR-1:0] refab_ok;
  wire [             NR-1:0] mrw_ok;
  wire [             NR-1:0] mrr_ok;
  wire [             NR-1:0] pde_ok;
  wire [             NR-1:0] pdx_ok;
  wire [             NR-1:0] sre_ok;
  wire [             NR-1:0] srx_ok;
  wire [             NB-1:0] bank_open;
  wire [             NB-1:0] act_ok_next;
  wire [             NB-1:0] pre_ok_next;
  wire [             NB-1:0] rd_ok_next;
  wire [             NB-1:0] wr_ok_next;
  wire [  NB*`KMC_ROW_W-1:0] bank_row;

  // ISSUED COLUMN COMMANDS TO DATAPATH
  wire                       rd_issue_valid;
  wire                       rd_issue_mrr;
  wire [    `KMC_CTAG_W-1:0] rd_issue_ctag;
  wire                       wr_issue_valid;
  wire [ `KMC_WRQ_IDX_W-1:0] wr_issue_slot;

  // MRR RESULTS FROM DATAPATH
  wire                       dp_mrr_valid;
  wire [    `KMC_CTAG_W-1:0] dp_mrr_ctag;
  wire [     `KMC_MRD_W-1:0] dp_mrr_data;

  // REFRESH REQUESTS
  wire [             NR-1:0] ref_req;
  wire [             NR-1:0] ref_urgent;
  wire [  NR*`KMC_CMD_W-1:0] ref_type;
  wire [ NR*`KMC_BANK_W-1:0] ref_bank;
  wire [             NR-1:0] ref_grant;
  wire                       ref_mrr_req;
  wire [    `KMC_RANK_W-1:0] ref_mrr_rank;
  wire                       ref_mrr_grant;

  // QUEUES, DATAPATH AND CHECK-BYTE CACHE
  kmc_channel_queues #(
      .NUM_PORTS  (NUM_PORTS),
      .ECC_PRESENT(ECC_PRESENT)
  ) u_queues (
      .clk(clk),
      .rst_n(rst_n),
      .grant_valid(grant_valid),
      .grant_port(grant_port),
      .grant_req(grant_req),
      .arb_head_line(arb_head_line),
      .rd_free(rd_free),
      .wr_free(wr_free),
      .wd_valid(wd_valid),
      .wd_data(wd_data),
      .wd_strb(wd_strb),
      .ret_valid(ret_valid),
      .ret_port(ret_port),
      .ret_tag(ret_tag),
      .ret_beat(ret_beat),
      .ret_resp(ret_resp),
      .ret_data(ret_data),
      .wdone_valid(wdone_valid),
      .wdone_port(wdone_port),
      .wdone_tag(wdone_tag),
      .wdone_resp(wdone_resp),
      .timing_active(timing_active),
      .sched_cfg(sched_cfg),
      .ecc_cfg(ecc_cfg),
      .ecc_enable(ecc_enable),
      .rdq_valid(rdq_valid),
      .rdq_ready(rdq_ready),
      .rdq_rank(rdq_rank),
      .rdq_bank(rdq_bank),
      .rdq_row(rdq_row),
      .rdq_lcol(rdq_lcol),
      .rdq_hit(rdq_hit),
      .rdq_urgent(rdq_urgent),
      .rdq_capped(rdq_capped),
      .rdq_ctag(rdq_ctag),
      .rdq_older(rdq_older),
      .wrq_valid(wrq_valid),
      .wrq_ready(wrq_ready),
      .wrq_rank(wrq_rank),
      .wrq_bank(wrq_bank),
      .wrq_row(wrq_row),
      .wrq_lcol(wrq_lcol),
      .wrq_hit(wrq_hit),
      .wrq_urgent(wrq_urgent),
      .wrq_capped(wrq_capped),
      .wrq_older(wrq_older),
      .rdq_count(rdq_count),
      .wrq_count(wrq_count),
      .rd_wait_wr(rd_wait_wr),
      .wr_wait_rd(wr_wait_rd),
      .bank_busy(bank_busy),
      .col_cmd_valid(col_cmd_valid),
      .col_cmd_write(col_cmd_write),
      .col_cmd_index(col_cmd_index),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type(row_cmd_type),
      .row_cmd_rank(row_cmd_rank),
      .row_cmd_bank(row_cmd_bank),
      .row_cmd_row(row_cmd_row),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_mrr(rd_issue_mrr),
      .rd_issue_ctag(rd_issue_ctag),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot(wr_issue_slot),
      .dp_mrr_valid(dp_mrr_valid),
      .dp_mrr_ctag(dp_mrr_ctag),
      .dp_mrr_data(dp_mrr_data),
      .ev_ecc_corr(ev_ecc_corr),
      .ev_ecc_uncorr(ev_ecc_uncorr),
      .ev_ecc_poison(ev_ecc_poison),
      .ecc_log_valid(ecc_log_valid),
      .ecc_log(ecc_log),
      .ev_scrub_corr(ev_scrub_corr),
      .ev_scrub_drop(ev_scrub_drop),
      .phy_wr_valid(phy_wr_valid),
      .phy_wr_data(phy_wr_data),
      .phy_wr_mask(phy_wr_mask),
      .phy_rd_valid(phy_rd_valid),
      .phy_rd_data(phy_rd_data)
  );

  kmc_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .wm_high      (sched_cfg[`KMC_SCH_WM_HIGH]),
      .wm_low       (sched_cfg[`KMC_SCH_WM_LOW]),
      .idle_close   (sched_cfg[`KMC_SCH_IDLE_CLOSE]),
      .traffic_hold (traffic_hold),
      .rdq_valid    (rdq_valid),
      .rdq_ready    (rdq_ready),
      .rdq_rank     (rdq_rank),
      .rdq_bank     (rdq_bank),
      .rdq_row      (rdq_row),
      .rdq_lcol     (rdq_lcol),
      .rdq_hit      (rdq_hit),
      .rdq_urgent   (rdq_urgent),
      .rdq_capped   (rdq_capped),
      .rdq_ctag     (rdq_ctag),
      .rdq_older    (rdq_older),
      .wrq_valid    (wrq_valid),
      .wrq_ready    (wrq_ready),
      .wrq_rank     (wrq_rank),
      .wrq_bank     (wrq_bank),
      .wrq_row      (wrq_row),
      .wrq_lcol     (wrq_lcol),
      .wrq_hit      (wrq_hit),
      .wrq_urgent   (wrq_urgent),
      .wrq_capped   (wrq_capped),
      .wrq_older    (wrq_older),
      .rdq_count    (rdq_count),
      .wrq_count    (wrq_count),
      .rd_wait_wr   (rd_wait_wr),
      .wr_wait_rd   (wr_wait_rd),
      .bank_busy    (bank_busy),
      .act_ok       (act_ok),
      .pre_ok       (pre_ok),
      .rd_ok        (rd_ok),
      .wr_ok        (wr_ok),
      .refpb_ok     (refpb_ok),
      .prea_ok      (prea_ok),
      .refab_ok     (refab_ok),
      .mrw_ok       (mrw_ok),
      .mrr_ok       (mrr_ok),
      .pde_ok       (pde_ok),
      .pdx_ok       (pdx_ok),
      .sre_ok       (sre_ok),
      .srx_ok       (srx_ok),
      .bank_open    (bank_open),
      .act_ok_next  (act_ok_next),
      .pre_ok_next  (pre_ok_next),
      .rd_ok_next   (rd_ok_next),
      .wr_ok_next   (wr_ok_next),
      .ref_req      (ref_req),
      .ref_urgent   (ref_urgent),
      .ref_due      (ref_due),
      .ref_type     (ref_type),
      .ref_bank     (ref_bank),
      .ref_grant    (ref_grant),
      .ref_mrr_req  (ref_mrr_req),
      .ref_mrr_rank (ref_mrr_rank),
      .ref_mrr_grant(ref_mrr_grant),
      .maint_valid  (maint_valid),
      .maint_type   (maint_type),
      .maint_rank   (maint_rank),
      .maint_bank   (maint_bank),
      .maint_mra    (maint_mra),
      .maint_mrd    (maint_mrd),
      .maint_ready  (maint_ready),
      .row_cmd_valid(row_cmd_valid),
      .row_cmd_type (row_cmd_type),
      .row_cmd_rank (row_cmd_rank),
      .row_cmd_bank (row_cmd_bank),
      .row_cmd_row  (row_cmd_row),
      .row_cmd_mra  (row_cmd_mra),
      .row_cmd_mrd  (row_cmd_mrd),
      .row_cmd_ctag (row_cmd_ctag),
      .col_cmd_valid(col_cmd_valid),
      .col_cmd_write(col_cmd_write),
      .col_cmd_rank (col_cmd_rank),
      .col_cmd_bank (col_cmd_bank),
      .col_cmd_lcol (col_cmd_lcol),
      .col_cmd_ctag (col_cmd_ctag),
      .col_cmd_index(col_cmd_index)
  );

  kmc_bank u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_set0   (timing_set0),
      .timing_set1   (timing_set1),
      .swap_req      (swap_req),
      .swap_done     (swap_done),
      .timing_sel    (timing_sel),
      .timing_active (timing_active),
      .row_cmd_valid (row_cmd_valid),
      .row_cmd_type  (row_cmd_type),
      .row_cmd_rank  (row_cmd_rank),
      .row_cmd_bank  (row_cmd_bank),
      .row_cmd_row   (row_cmd_row),
      .row_cmd_mra   (row_cmd_mra),
      .row_cmd_mrd   (row_cmd_mrd),
      .row_cmd_ctag  (row_cmd_ctag),
      .col_cmd_valid (col_cmd_valid),
      .col_cmd_write (col_cmd_write),
      .col_cmd_rank  (col_cmd_rank),
      .col_cmd_bank  (col_cmd_bank),
      .col_cmd_lcol  (col_cmd_lcol),
      .col_cmd_ctag  (col_cmd_ctag),
      .act_ok        (act_ok),
      .pre_ok        (pre_ok),
      .rd_ok         (rd_ok),
      .wr_ok         (wr_ok),
      .refpb_ok      (refpb_ok),
      .prea_ok       (prea_ok),
      .refab_ok      (refab_ok),
      .mrw_ok        (mrw_ok),
      .mrr_ok        (mrr_ok),
      .pde_ok        (pde_ok),
      .pdx_ok        (pdx_ok),
      .sre_ok        (sre_ok),
      .srx_ok        (srx_ok),
      .act_ok_next   (act_ok_next),
      .pre_ok_next   (pre_ok_next),
      .rd_ok_next    (rd_ok_next),
      .wr_ok_next    (wr_ok_next),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .rank_pd       (rank_pd),
      .rank_sr       (rank_sr),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_mrr  (rd_issue_mrr),
      .rd_issue_ctag (rd_issue_ctag),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot (wr_issue_slot),
      .ev_ref        (ev_ref),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_type  (phy_cmd_type),
      .phy_cmd_rank  (phy_cmd_rank),
      .phy_cmd_bank  (phy_cmd_bank),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrd   (phy_cmd_mrd)
  );

  kmc_ref u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .timing_active(timing_active),
      .ref_cfg      (ref_cfg),
      .init_done    (init_done),
      .freeze       (ref_freeze),
      .bank_busy    (bank_busy),
      .timing_target(ref_target_sel ? timing_set1 : timing_set0),
      .step_target  (ref_step_target),
      .swap_done    (swap_done),
      .pay          (ref_pay),
      .step_ready   (step_ready),
      .ref_owed     (ref_owed),
      .ref_due      (ref_due),
      .ref_due_soon (ref_due_soon),
      .poll_waiting (poll_waiting),
      .ev_postponed (ev_ref_postponed),
      .ev_pullin    (ev_ref_pullin),
      .ev_overrun   (ev_ref_overrun),
      .ref_req      (ref_req),
      .ref_urgent   (ref_urgent),
      .ref_type     (ref_type),
      .ref_bank     (ref_bank),
      .ref_grant    (ref_grant),
      .mrr_req      (ref_mrr_req),
      .mrr_rank     (ref_mrr_rank),
      .mrr_grant    (ref_mrr_grant),
      .mrr_valid    (dp_mrr_valid),
      .mrr_ctag     (dp_mrr_ctag),
      .mrr_data     (dp_mrr_data)
  );

  // MRR results owned by the maintenance port
  assign mrr_valid = dp_mrr_valid & ~dp_mrr_ctag[0];
  assign mrr_data  = dp_mrr_data;

  // Power state inputs of kmc_pwr
  genvar r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_rank_state
      assign rank_pending[r] = |bank_busy[r*`KMC_BANKS+:`KMC_BANKS];
    end
  endgenerate

  assign rank_ready = prea_ok;

  assign ev_rd = rd_issue_valid & ~rd_issue_mrr;
  assign ev_wr = wr_issue_valid;

endmodule
