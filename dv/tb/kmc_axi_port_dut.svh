  logic                      accept_enable;
  logic [ `KMC_MAPCFG_W-1:0] map_cfg;
  logic                      ecc_enable;
  logic [     `KMC_ID_W-1:0] awid;
  logic [   `KMC_ADDR_W-1:0] awaddr;
  logic [    `KMC_LEN_W-1:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      awlock;
  logic [    `KMC_QOS_W-1:0] awqos;
  logic                      awurgent;
  logic                      awvalid;
  logic                      awready;
  logic [   `KMC_DATA_W-1:0] wdata;
  logic [   `KMC_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic [     `KMC_ID_W-1:0] bid;
  logic [   `KMC_RESP_W-1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic [     `KMC_ID_W-1:0] arid;
  logic [   `KMC_ADDR_W-1:0] araddr;
  logic [    `KMC_LEN_W-1:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      arlock;
  logic [    `KMC_QOS_W-1:0] arqos;
  logic                      arurgent;
  logic                      arvalid;
  logic                      arready;
  logic [     `KMC_ID_W-1:0] rid;
  logic [   `KMC_DATA_W-1:0] rdata;
  logic [   `KMC_RESP_W-1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;
  logic [            NC-1:0] rdreq_valid;
  logic [      NC*REQ_W-1:0] rdreq_data;
  logic [            NC-1:0] rdreq_ready;
  logic [            NC-1:0] wrreq_valid;
  logic [      NC*REQ_W-1:0] wrreq_data;
  logic [            NC-1:0] wrreq_ready;
  logic [            NC-1:0] wd_valid;
  logic [NC*`KMC_DATA_W-1:0] wd_data;
  logic [NC*`KMC_STRB_W-1:0] wd_strb;
  logic [            NC-1:0] ret_valid;
  logic [ NC*`KMC_TAG_W-1:0] ret_tag;
  logic [            NC-1:0] ret_beat;
  logic [NC*`KMC_RESP_W-1:0] ret_resp;
  logic [NC*`KMC_DATA_W-1:0] ret_data;
  logic [            NC-1:0] wdone_valid;
  logic [ NC*`KMC_TAG_W-1:0] wdone_tag;
  logic [NC*`KMC_RESP_W-1:0] wdone_resp;
  logic                      wake;
  logic [`KMC_DECERR_EV_W-1:0] ev_decerr;

  kmc_axi_port #(
      .NUM_CHANNELS(NC),
      .ECC_PRESENT (ECC_PRESENT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_enable (accept_enable),
      .map_cfg       (map_cfg),
      .ecc_enable    (ecc_enable),
      .s_axi_awid    (awid),
      .s_axi_awaddr  (awaddr),
      .s_axi_awlen   (awlen),
      .s_axi_awsize  (awsize),
      .s_axi_awburst (awburst),
      .s_axi_awlock  (awlock),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (awqos),
      .s_axi_awurgent(awurgent),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (awready),
      .s_axi_wdata   (wdata),
      .s_axi_wstrb   (wstrb),
      .s_axi_wlast   (wlast),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (wready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_arid    (arid),
      .s_axi_araddr  (araddr),
      .s_axi_arlen   (arlen),
      .s_axi_arsize  (arsize),
      .s_axi_arburst (arburst),
      .s_axi_arlock  (arlock),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (arqos),
      .s_axi_arurgent(arurgent),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (arready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (rready),
      .rdreq_valid   (rdreq_valid),
      .rdreq_data    (rdreq_data),
      .rdreq_ready   (rdreq_ready),
      .wrreq_valid   (wrreq_valid),
      .wrreq_data    (wrreq_data),
      .wrreq_ready   (wrreq_ready),
      .wd_valid      (wd_valid),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .ret_valid     (ret_valid),
      .ret_tag       (ret_tag),
      .ret_beat      (ret_beat),
      .ret_resp      (ret_resp),
      .ret_data      (ret_data),
      .wdone_valid   (wdone_valid),
      .wdone_tag     (wdone_tag),
      .wdone_resp    (wdone_resp),
      .wake          (wake),
      .ev_decerr     (ev_decerr)
  );
