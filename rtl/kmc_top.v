// Kamancheh-DMC top level, AXI ports to PHY channels.
`include "kmc_defs.vh"

module kmc_top #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input  wire clk,
    input  wire rst_n,
    output wire irq,

    // AXI PORTS, PORT p IN FIELD p
    input  wire [  NUM_PORTS*`KMC_ID_W-1:0] s_axi_awid,
    input  wire [NUM_PORTS*`KMC_ADDR_W-1:0] s_axi_awaddr,
    input  wire [ NUM_PORTS*`KMC_LEN_W-1:0] s_axi_awlen,
    input  wire [          NUM_PORTS*3-1:0] s_axi_awsize,
    input  wire [          NUM_PORTS*2-1:0] s_axi_awburst,
    input  wire [            NUM_PORTS-1:0] s_axi_awlock,
    input  wire [          NUM_PORTS*4-1:0] s_axi_awcache,
    input  wire [          NUM_PORTS*3-1:0] s_axi_awprot,
    input  wire [ NUM_PORTS*`KMC_QOS_W-1:0] s_axi_awqos,
    input  wire [            NUM_PORTS-1:0] s_axi_awurgent,
    input  wire [            NUM_PORTS-1:0] s_axi_awvalid,
    output wire [            NUM_PORTS-1:0] s_axi_awready,
    input  wire [NUM_PORTS*`KMC_DATA_W-1:0] s_axi_wdata,
    input  wire [NUM_PORTS*`KMC_STRB_W-1:0] s_axi_wstrb,
    input  wire [            NUM_PORTS-1:0] s_axi_wlast,
    input  wire [            NUM_PORTS-1:0] s_axi_wvalid,
    output wire [            NUM_PORTS-1:0] s_axi_wready,
    output wire [  NUM_PORTS*`KMC_ID_W-1:0] s_axi_bid,
    output wire [NUM_PORTS*`KMC_RESP_W-1:0] s_axi_bresp,
    output wire [            NUM_PORTS-1:0] s_axi_bvalid,
    input  wire [            NUM_PORTS-1:0] s_axi_bready,
    input  wire [  NUM_PORTS*`KMC_ID_W-1:0] s_axi_arid,
    input  wire [NUM_PORTS*`KMC_ADDR_W-1:0] s_axi_araddr,
    input  wire [ NUM_PORTS*`KMC_LEN_W-1:0] s_axi_arlen,
    input  wire [          NUM_PORTS*3-1:0] s_axi_arsize,
    input  wire [          NUM_PORTS*2-1:0] s_axi_arburst,
    input  wire [            NUM_PORTS-1:0] s_axi_arlock,
    input  wire [          NUM_PORTS*4-1:0] s_axi_arcache,
    input  wire [          NUM_PORTS*3-1:0] s_axi_arprot,
    input  wire [ NUM_PORTS*`KMC_QOS_W-1:0] s_axi_arqos,
    input  wire [            NUM_PORTS-1:0] s_axi_arurgent,
    input  wire [            NUM_PORTS-1:0] s_axi_arvalid,
    output wire [            NUM_PORTS-1:0] s_axi_arready,
    output wire [  NUM_PORTS*`KMC_ID_W-1:0] s_axi_rid,
    output wire [NUM_PORTS*`KMC_DATA_W-1:0] s_axi_rdata,
    output wire [NUM_PORTS*`KMC_RESP_W-1:0] s_axi_rresp,
    output wire [            NUM_PORTS-1:0] s_axi_rlast,
    output wire [            NUM_PORTS-1:0] s_axi_rvalid,
    input  wire [            NUM_PORTS-1:0] s_axi_rready,

    // APB
    input  wire                       apb_psel,
    input  wire                       apb_penable,
    input  wire                       apb_pwrite,
    input  wire [`KMC_APB_ADDR_W-1:0] apb_paddr,
    input  wire [               31:0] apb_pwdata,
    input  wire [                3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored by specification
    input  wire [                2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [               31:0] apb_prdata,
    output wire                       apb_pready,
    output wire                       apb_pslverr,

    // PHY CHANNELS, CHANNEL c IN FIELD c
    output wire [            NUM_CHANNELS*`KMC_SLOTS-1:0] phy_cmd_valid,
    output wire [ NUM_CHANNELS*`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank,
    output wire [ NUM_CHANNELS*`KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col,
    output wire [ NUM_CHANNELS*`KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra,
    output wire [ NUM_CHANNELS*`KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd,
    output wire [                       NUM_CHANNELS-1:0] phy_wr_valid,
    output wire [           NUM_CHANNELS*`KMC_DATA_W-1:0] phy_wr_data,
    output wire [           NUM_CHANNELS*`KMC_STRB_W-1:0] phy_wr_mask,
    input  wire [                       NUM_CHANNELS-1:0] phy_rd_valid,
    input  wire [           NUM_CHANNELS*`KMC_DATA_W-1:0] phy_rd_data,
    output wire [                       NUM_CHANNELS-1:0] phy_train_req,
    output wire [                     NUM_CHANNELS*4-1:0] phy_train_step,
    input  wire [                       NUM_CHANNELS-1:0] phy_train_ack,
    input  wire [                       NUM_CHANNELS-1:0] phy_train_phy_req,
    output wire [                       NUM_CHANNELS-1:0] phy_freq_req,
    output wire [                     NUM_CHANNELS*2-1:0] phy_freq_point,
    input  wire [                       NUM_CHANNELS-1:0] phy_freq_ack,
    output wire [                       NUM_CHANNELS-1:0] phy_dram_reset_n,
    input  wire [                       NUM_CHANNELS-1:0] phy_ready
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam NPC = NUM_PORTS * NUM_CHANNELS;
  localparam HEADS_W = NC * 2 * NP * (`KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + `KMC_LCOL_W);

  // CONFIGURATION FROM CSR
  wire [        `KMC_MAPCFG_W-1:0] map_cfg;
  wire                             ecc_enable;
  wire [     NP*`KMC_QOSCFG_W-1:0] qos_cfg;
  wire [      `KMC_SCHEDCFG_W-1:0] sched_cfg;
  wire [        `KMC_REFCFG_W-1:0] ref_cfg;
  wire [        `KMC_ECCCFG_W-1:0] ecc_cfg;
  wire [          `KMC_TSET_W-1:0] timing_set0;
  wire [          `KMC_TSET_W-1:0] timing_set1;
  wire                             init_start;
  wire [                     31:0] uc_entry;
  wire [                     23:0] train_timeout;
  wire                             store_wr_valid;
  wire                             store_wr_table;
  wire [         `KMC_UC_ADDR_W:0] store_index;
  wire [                     31:0] store_wr_data;
  wire [                     31:0] store_rd_data;
  wire                             init_busy;
  wire                             init_done;
  wire                             init_error;
  wire                             ev_train_timeout;
  wire [                     15:0] mrr_result;

  // PORT WRITE BEATS, INDEX p * NC + c
  wire [                  NPC-1:0] port_wd_valid;
  wire [      NPC*`KMC_DATA_W-1:0] port_wd_data;
  wire [      NPC*`KMC_STRB_W-1:0] port_wd_strb;
  wire [                   NP-1:0] port_wake;
  wire [  NP*`KMC_DECERR_EV_W-1:0] ev_decerr;

  // ARBITER TO CHANNELS
  wire [                   NC-1:0] grant_valid;
  wire [       NC*`KMC_PORT_W-1:0] grant_port;
  wire [        NC*`KMC_REQ_W-1:0] grant_req;
  wire [NC*(`KMC_RDQ_IDX_W+1)-1:0] rd_free;
  wire [NC*(`KMC_WRQ_IDX_W+1)-1:0] wr_free;

  // CHANNEL RETURNS
  wire [                   NC-1:0] ch_ret_valid;
  wire [       NC*`KMC_PORT_W-1:0] ch_ret_port;
  wire [        NC*`KMC_TAG_W-1:0] ch_ret_tag;
  wire [                   NC-1:0] ch_ret_beat;
  wire [       NC*`KMC_RESP_W-1:0] ch_ret_resp;
  wire [       NC*`KMC_DATA_W-1:0] ch_ret_data;
  wire [                   NC-1:0] ch_wdone_valid;
  wire [       NC*`KMC_PORT_W-1:0] ch_wdone_port;
  wire [        NC*`KMC_TAG_W-1:0] ch_wdone_tag;
  wire [       NC*`KMC_RESP_W-1:0] ch_wdone_resp;

  // Refresh, MR4 polling and the scrubber start once initialization has
  // ended, because the DRAM is held in reset or is being set up before that
  wire [        `KMC_REFCFG_W-1:0] ref_cfg_run;
  wire [        `KMC_ECCCFG_W-1:0] ecc_cfg_run;

  assign ref_cfg_run[`KMC_REF_ENABLE] = ref_cfg[`KMC_REF_ENABLE] & init_done;
  assign ref_cfg_run[`KMC_REF_MR4_EN] = ref_cfg[`KMC_REF_MR4_EN] & init_done;
  assign ref_cfg_run[`KMC_REF_MR4_EN-1:`KMC_REF_ENABLE+1] = ref_cfg[`KMC_REF_MR4_EN-1:`KMC_REF_ENABLE+1];
  assign ref_cfg_run[`KMC_REFCFG_W-1:`KMC_REF_MR4_EN+1] = ref_cfg[`KMC_REFCFG_W-1:`KMC_REF_MR4_EN+1];
  assign ecc_cfg_run[`KMC_ECC_SCRUB_EN] = ecc_cfg[`KMC_ECC_SCRUB_EN] & init_done;
  assign ecc_cfg_run[`KMC_ECCCFG_W-1:`KMC_ECC_SCRUB_EN+1] = ecc_cfg[`KMC_ECCCFG_W-1:`KMC_ECC_SCRUB_EN+1];

  // MAINTENANCE AND STATUS
  // kmc_pwr owns the channels' maintenance ports and passes the
  // microcode engine's commands through
  wire [               NC-1:0] init_maint_valid;
  wire [       `KMC_CMD_W-1:0] init_maint_type;
  wire [      `KMC_RANK_W-1:0] init_maint_rank;
  wire [      `KMC_BANK_W-1:0] init_maint_bank;
  wire [       `KMC_MRA_W-1:0] init_maint_mra;
  wire [       `KMC_MRD_W-1:0] init_maint_mrd;
  wire [               NC-1:0] init_maint_ready;
  wire [               NC-1:0] maint_valid;
  wire [    NC*`KMC_CMD_W-1:0] maint_type;
  wire [   NC*`KMC_RANK_W-1:0] maint_rank;
  wire [   NC*`KMC_BANK_W-1:0] maint_bank;
  wire [    NC*`KMC_MRA_W-1:0] maint_mra;
  wire [    NC*`KMC_MRD_W-1:0] maint_mrd;
  wire [               NC-1:0] maint_ready;
  wire [               NC-1:0] ch_mrr_valid;
  wire [    NC*`KMC_MRD_W-1:0] ch_mrr_data;
  wire [               NC-1:0] ch_swap_done;

  // POWER AND SWITCH
  wire [               NC-1:0] traffic_hold;
  wire [    NC*`KMC_RANKS-1:0] ref_pay;
  wire [    NC*`KMC_RANKS-1:0] ref_freeze;
  wire                         ref_step_target;
  wire                         ref_target_sel;
  wire [               NC-1:0] swap_req;
  wire [    NC*`KMC_RANKS-1:0] rank_pending;
  wire [    NC*`KMC_RANKS-1:0] rank_pd;
  wire [    NC*`KMC_RANKS-1:0] rank_sr;
  wire [    NC*`KMC_RANKS-1:0] rank_ready;
  wire [    NC*`KMC_RANKS-1:0] ref_owed;
  wire [    NC*`KMC_RANKS-1:0] ref_due;
  wire [    NC*`KMC_RANKS-1:0] ref_due_soon;
  wire [    NC*`KMC_RANKS-1:0] poll_waiting;
  wire [               NC-1:0] step_ready;
  wire                         run_req;
  wire [   `KMC_UC_ADDR_W-1:0] run_entry;
  wire [               NC-1:0] run_channels;
  wire [                  1:0] uc_point;

  /* verilator lint_off UNUSEDSIGNAL */
  // Channels swap in lockstep, so channel 0 speaks for all
  wire [               NC-1:0] ch_timing_sel;
  wire [   NC*`KMC_TSET_W-1:0] ch_timing_active;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               NC-1:0] ev_rd;
  wire [               NC-1:0] ev_wr;
  wire [               NC-1:0] ev_ref;
  wire [               NC-1:0] slot0_valid;
  wire [    NC*`KMC_CMD_W-1:0] slot0_type;
  wire [               NC-1:0] grant_write;
  wire [               NC-1:0] train_req;
  wire [                  3:0] train_step;
  wire                         dram_reset_n;

  // POWER, SWITCH AND ECC REGISTERS
  wire [    `KMC_PWRCFG_W-1:0] pwr_cfg;
  wire                         switch_start;
  wire                         switch_busy;
  wire                         switch_done;
  wire                         switch_refused;
  wire [                 15:0] switch_cost;
  wire [             NC*3-1:0] ev_ecc_corr;
  wire [             NC*3-1:0] ev_ecc_uncorr;
  wire [               NC-1:0] ev_ecc_poison;
  wire [               NC-1:0] ev_scrub_corr;
  wire [               NC-1:0] ev_scrub_drop;
  wire [               NC-1:0] ecc_log_valid;
  wire [NC*`KMC_ECC_LOG_W-1:0] ecc_log;
  wire [    NC*`KMC_RANKS-1:0] ev_ref_postponed;
  wire [               NC-1:0] ev_ref_pullin;
  wire [    NC*`KMC_RANKS-1:0] ev_ref_overrun;

  // Lines at the heads of the request FIFOs, for the check-byte caches
  wire [          HEADS_W-1:0] arb_head_line;

  // AXI PORTS AND ARBITER
  kmc_top_ports #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_ports (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awurgent(s_axi_awurgent),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arqos   (s_axi_arqos),
      .s_axi_arurgent(s_axi_arurgent),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .init_done     (init_done),
      .map_cfg       (map_cfg),
      .ecc_enable    (ecc_enable),
      .qos_cfg       (qos_cfg),
      .grant_valid   (grant_valid),
      .grant_port    (grant_port),
      .grant_req     (grant_req),
      .arb_head_line (arb_head_line),
      .rd_free       (rd_free),
      .wr_free       (wr_free),
      .port_wd_valid (port_wd_valid),
      .port_wd_data  (port_wd_data),
      .port_wd_strb  (port_wd_strb),
      .ch_ret_valid  (ch_ret_valid),
      .ch_ret_port   (ch_ret_port),
      .ch_ret_tag    (ch_ret_tag),
      .ch_ret_beat   (ch_ret_beat),
      .ch_ret_resp   (ch_ret_resp),
      .ch_ret_data   (ch_ret_data),
      .ch_wdone_valid(ch_wdone_valid),
      .ch_wdone_port (ch_wdone_port),
      .ch_wdone_tag  (ch_wdone_tag),
      .ch_wdone_resp (ch_wdone_resp),
      .port_wake     (port_wake),
      .ev_decerr     (ev_decerr)
  );

  // CHANNELS
  kmc_top_channels #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_channels (
      .clk             (clk),
      .rst_n           (rst_n),
      .grant_valid     (grant_valid),
      .grant_port      (grant_port),
      .grant_req       (grant_req),
      .arb_head_line   (arb_head_line),
      .rd_free         (rd_free),
      .wr_free         (wr_free),
      .port_wd_valid   (port_wd_valid),
      .port_wd_data    (port_wd_data),
      .port_wd_strb    (port_wd_strb),
      .ch_ret_valid    (ch_ret_valid),
      .ch_ret_port     (ch_ret_port),
      .ch_ret_tag      (ch_ret_tag),
      .ch_ret_beat     (ch_ret_beat),
      .ch_ret_resp     (ch_ret_resp),
      .ch_ret_data     (ch_ret_data),
      .ch_wdone_valid  (ch_wdone_valid),
      .ch_wdone_port   (ch_wdone_port),
      .ch_wdone_tag    (ch_wdone_tag),
      .ch_wdone_resp   (ch_wdone_resp),
      .timing_set0     (timing_set0),
      .timing_set1     (timing_set1),
      .sched_cfg       (sched_cfg),
      .ref_cfg         (ref_cfg_run),
      .ecc_enable      (ecc_enable),
      .ecc_cfg         (ecc_cfg_run),
      .maint_valid     (maint_valid),
      .maint_type      (maint_type),
      .maint_rank      (maint_rank),
      .maint_bank      (maint_bank),
      .maint_mra       (maint_mra),
      .maint_mrd       (maint_mrd),
      .maint_ready     (maint_ready),
      .ch_mrr_valid    (ch_mrr_valid),
      .ch_mrr_data     (ch_mrr_data),
      .traffic_hold    (traffic_hold),
      .init_done       (init_done),
      .ref_freeze      (ref_freeze),
      .swap_req        (swap_req),
      .ch_swap_done    (ch_swap_done),
      .ch_timing_sel   (ch_timing_sel),
      .ch_timing_active(ch_timing_active),
      .ref_pay         (ref_pay),
      .ref_step_target (ref_step_target),
      .ref_target_sel  (ref_target_sel),
      .rank_pending    (rank_pending),
      .rank_pd         (rank_pd),
      .rank_sr         (rank_sr),
      .rank_ready      (rank_ready),
      .ref_owed        (ref_owed),
      .ref_due         (ref_due),
      .ref_due_soon    (ref_due_soon),
      .poll_waiting    (poll_waiting),
      .step_ready      (step_ready),
      .ev_ref_postponed(ev_ref_postponed),
      .ev_ref_pullin   (ev_ref_pullin),
      .ev_ref_overrun  (ev_ref_overrun),
      .ev_rd           (ev_rd),
      .ev_wr           (ev_wr),
      .ev_ref          (ev_ref),
      .ev_ecc_corr     (ev_ecc_corr),
      .ev_ecc_uncorr   (ev_ecc_uncorr),
      .ev_ecc_poison   (ev_ecc_poison),
      .ecc_log_valid   (ecc_log_valid),
      .ecc_log         (ecc_log),
      .ev_scrub_corr   (ev_scrub_corr),
      .ev_scrub_drop   (ev_scrub_drop),
      .slot0_valid     (slot0_valid),
      .slot0_type      (slot0_type),
      .grant_write     (grant_write),
      .train_req       (train_req),
      .train_step      (train_step),
      .dram_reset_n    (dram_reset_n),
      .phy_cmd_valid   (phy_cmd_valid),
      .phy_cmd_type    (phy_cmd_type),
      .phy_cmd_rank    (phy_cmd_rank),
      .phy_cmd_bank    (phy_cmd_bank),
      .phy_cmd_row     (phy_cmd_row),
      .phy_cmd_col     (phy_cmd_col),
      .phy_cmd_mra     (phy_cmd_mra),
      .phy_cmd_mrd     (phy_cmd_mrd),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_data     (phy_wr_data),
      .phy_wr_mask     (phy_wr_mask),
      .phy_rd_valid    (phy_rd_valid),
      .phy_rd_data     (phy_rd_data),
      .phy_train_req   (phy_train_req),
      .phy_train_step  (phy_train_step),
      .phy_dram_reset_n(phy_dram_reset_n)
  );

  // INITIALIZATION MICROCODE
  kmc_init #(
      .NUM_CHANNELS(NC)
  ) u_init (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (init_start),
      .uc_entry        (uc_entry),
      .train_timeout   (train_timeout),
      .point           (uc_point),
      .run_req         (run_req),
      .run_entry       (run_entry),
      .run_channels    (run_channels),
      .store_wr_valid  (store_wr_valid),
      .store_wr_table  (store_wr_table),
      .store_index     (store_index),
      .store_wr_data   (store_wr_data),
      .store_rd_data   (store_rd_data),
      .maint_valid     (init_maint_valid),
      .maint_type      (init_maint_type),
      .maint_rank      (init_maint_rank),
      .maint_bank      (init_maint_bank),
      .maint_mra       (init_maint_mra),
      .maint_mrd       (init_maint_mrd),
      .maint_ready     (init_maint_ready),
      .mrr_valid       (ch_mrr_valid),
      .mrr_data        (ch_mrr_data),
      .train_req       (train_req),
      .train_step      (train_step),
      .train_ack       (phy_train_ack),
      .phy_ready       (phy_ready),
      .dram_reset_n    (dram_reset_n),
      .busy            (init_busy),
      .done            (init_done),
      .error           (init_error),
      .ev_train_timeout(ev_train_timeout),
      .mrr_result      (mrr_result)
  );

  // POWER MODES, TRAINING AND FREQUENCY SWITCH
  kmc_pwr #(
      .NUM_CHANNELS(NC)
  ) u_pwr (
      .clk              (clk),
      .rst_n            (rst_n),
      .pwr_cfg          (pwr_cfg),
      .uc_entry         (uc_entry),
      .init_done        (init_done),
      .timing_sel       (ch_timing_sel[0]),
      .active_point     (ch_timing_active[`KMC_T_POINT]),
      .point0           (timing_set0[`KMC_T_POINT]),
      .point1           (timing_set1[`KMC_T_POINT]),
      .xsr0             (timing_set0[`KMC_T_XSR]),
      .xsr1             (timing_set1[`KMC_T_XSR]),
      .switch_start     (switch_start),
      .switch_busy      (switch_busy),
      .switch_done      (switch_done),
      .switch_refused   (switch_refused),
      .switch_cost      (switch_cost),
      .wake             (|port_wake),
      .rank_pending     (rank_pending),
      .rank_pd          (rank_pd),
      .rank_sr          (rank_sr),
      .rank_ready       (rank_ready),
      .ref_owed         (ref_owed),
      .ref_due          (ref_due),
      .ref_due_soon     (ref_due_soon),
      .poll_waiting     (poll_waiting),
      .step_ready       (step_ready),
      .swap_done        (ch_swap_done),
      .traffic_hold     (traffic_hold),
      .ref_pay          (ref_pay),
      .ref_freeze       (ref_freeze),
      .ref_step_target  (ref_step_target),
      .target_sel       (ref_target_sel),
      .swap_req         (swap_req),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd_type     (phy_cmd_type),
      .phy_rd_valid     (phy_rd_valid),
      .phy_wr_valid     (phy_wr_valid),
      .phy_train_phy_req(phy_train_phy_req),
      .phy_freq_req     (phy_freq_req),
      .phy_freq_point   (phy_freq_point),
      .phy_freq_ack     (phy_freq_ack),
      .init_busy        (init_busy),
      .run_req          (run_req),
      .run_entry        (run_entry),
      .run_channels     (run_channels),
      .uc_point         (uc_point),
      .init_maint_valid (init_maint_valid),
      .init_maint_type  (init_maint_type),
      .init_maint_rank  (init_maint_rank),
      .init_maint_bank  (init_maint_bank),
      .init_maint_mra   (init_maint_mra),
      .init_maint_mrd   (init_maint_mrd),
      .init_maint_ready (init_maint_ready),
      .maint_valid      (maint_valid),
      .maint_type       (maint_type),
      .maint_rank       (maint_rank),
      .maint_bank       (maint_bank),
      .maint_mra        (maint_mra),
      .maint_mrd        (maint_mrd),
      .maint_ready      (maint_ready)
  );

  // REGISTERS
  kmc_csr #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq),
      .map_cfg         (map_cfg),
      .ecc_enable      (ecc_enable),
      .qos_cfg         (qos_cfg),
      .sched_cfg       (sched_cfg),
      .ref_cfg         (ref_cfg),
      .timing_set0     (timing_set0),
      .timing_set1     (timing_set1),
      .timing_sel      (ch_timing_sel[0]),
      .init_start      (init_start),
      .uc_entry        (uc_entry),
      .train_timeout   (train_timeout),
      .store_wr_valid  (store_wr_valid),
      .store_wr_table  (store_wr_table),
      .store_index     (store_index),
      .store_wr_data   (store_wr_data),
      .store_rd_data   (store_rd_data),
      .init_busy       (init_busy),
      .init_done       (init_done),
      .init_error      (init_error),
      .ev_train_timeout(ev_train_timeout),
      .mrr_result      (mrr_result),
      .ev_rd           (ev_rd),
      .ev_wr           (ev_wr),
      .ev_ref          (ev_ref),
      .ev_decerr       (ev_decerr),
      .pwr_cfg         (pwr_cfg),
      .switch_start    (switch_start),
      .switch_busy     (switch_busy),
      .switch_done     (switch_done),
      .switch_refused  (switch_refused),
      .switch_cost     (switch_cost),
      .ecc_cfg         (ecc_cfg),
      .ev_ecc_corr     (ev_ecc_corr),
      .ev_ecc_uncorr   (ev_ecc_uncorr),
      .ev_ecc_poison   (ev_ecc_poison),
      .ev_scrub_corr   (ev_scrub_corr),
      .ev_scrub_drop   (ev_scrub_drop),
      .ecc_log_valid   (ecc_log_valid),
      .ecc_log         (ecc_log),
      .ev_ref_postponed(ev_ref_postponed),
      .ev_ref_pullin   (ev_ref_pullin),
      .ev_ref_overrun  (ev_ref_overrun),
      .slot0_valid     (slot0_valid),
      .slot0_type      (slot0_type),
      .grant_valid     (grant_valid),
      .grant_port      (grant_port),
      .grant_write     (grant_write)
  );

endmodule
