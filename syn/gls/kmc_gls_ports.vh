// Port order of the gate-level trace of the single build.
`ifndef KMC_GLS_PORTS_VH
`define KMC_GLS_PORTS_VH

`define KMC_GLS_INPUTS(p) { \
    p``rst_n, \
    p``s0_axi_awid, p``s0_axi_awaddr, p``s0_axi_awlen, p``s0_axi_awsize, p``s0_axi_awburst, \
    p``s0_axi_awlock, p``s0_axi_awcache, p``s0_axi_awprot, p``s0_axi_awqos, p``s0_axi_awurgent, \
    p``s0_axi_awvalid, p``s0_axi_wdata, p``s0_axi_wstrb, p``s0_axi_wlast, p``s0_axi_wvalid, \
    p``s0_axi_bready, p``s0_axi_arid, p``s0_axi_araddr, p``s0_axi_arlen, p``s0_axi_arsize, \
    p``s0_axi_arburst, p``s0_axi_arlock, p``s0_axi_arcache, p``s0_axi_arprot, p``s0_axi_arqos, \
    p``s0_axi_arurgent, p``s0_axi_arvalid, p``s0_axi_rready, \
    p``apb_psel, p``apb_penable, p``apb_pwrite, p``apb_paddr, p``apb_pwdata, p``apb_pstrb, \
    p``apb_pprot, \
    p``phy0_rd_valid, p``phy0_rd_data, p``phy0_train_ack, p``phy0_train_phy_req, \
    p``phy0_freq_ack, p``phy0_ready}

`define KMC_GLS_OUTPUTS(p) { \
    p``irq, \
    p``s0_axi_awready, p``s0_axi_wready, p``s0_axi_bid, p``s0_axi_bresp, p``s0_axi_bvalid, \
    p``s0_axi_arready, p``s0_axi_rid, p``s0_axi_rdata, p``s0_axi_rresp, p``s0_axi_rlast, \
    p``s0_axi_rvalid, \
    p``apb_prdata, p``apb_pready, p``apb_pslverr, \
    p``phy0_cmd_valid, p``phy0_cmd_type, p``phy0_cmd_rank, p``phy0_cmd_bank, p``phy0_cmd_row, \
    p``phy0_cmd_col, p``phy0_cmd_mra, p``phy0_cmd_mrd, p``phy0_wr_valid, p``phy0_wr_data, \
    p``phy0_wr_mask, p``phy0_train_req, p``phy0_train_step, p``phy0_freq_req, \
    p``phy0_freq_point, p``phy0_dram_reset_n}

`define KMC_GLS_DECLARE_INPUTS(p) \
    wire p``rst_n; \
    wire [`KMC_ID_W-1:0] p``s0_axi_awid; \
    wire [`KMC_ADDR_W-1:0] p``s0_axi_awaddr; \
    wire [`KMC_LEN_W-1:0] p``s0_axi_awlen; \
    wire [2:0] p``s0_axi_awsize; \
    wire [1:0] p``s0_axi_awburst; \
    wire p``s0_axi_awlock; \
    wire [3:0] p``s0_axi_awcache; \
    wire [2:0] p``s0_axi_awprot; \
    wire [`KMC_QOS_W-1:0] p``s0_axi_awqos; \
    wire p``s0_axi_awurgent; \
    wire p``s0_axi_awvalid; \
    wire [`KMC_DATA_W-1:0] p``s0_axi_wdata; \
    wire [`KMC_STRB_W-1:0] p``s0_axi_wstrb; \
    wire p``s0_axi_wlast; \
    wire p``s0_axi_wvalid; \
    wire p``s0_axi_bready; \
    wire [`KMC_ID_W-1:0] p``s0_axi_arid; \
    wire [`KMC_ADDR_W-1:0] p``s0_axi_araddr; \
    wire [`KMC_LEN_W-1:0] p``s0_axi_arlen; \
    wire [2:0] p``s0_axi_arsize; \
    wire [1:0] p``s0_axi_arburst; \
    wire p``s0_axi_arlock; \
    wire [3:0] p``s0_axi_arcache; \
    wire [2:0] p``s0_axi_arprot; \
    wire [`KMC_QOS_W-1:0] p``s0_axi_arqos; \
    wire p``s0_axi_arurgent; \
    wire p``s0_axi_arvalid; \
    wire p``s0_axi_rready; \
    wire p``apb_psel; \
    wire p``apb_penable; \
    wire p``apb_pwrite; \
    wire [`KMC_APB_ADDR_W-1:0] p``apb_paddr; \
    wire [31:0] p``apb_pwdata; \
    wire [3:0] p``apb_pstrb; \
    wire [2:0] p``apb_pprot; \
    wire p``phy0_rd_valid; \
    wire [`KMC_DATA_W-1:0] p``phy0_rd_data; \
    wire p``phy0_train_ack; \
    wire p``phy0_train_phy_req; \
    wire p``phy0_freq_ack; \
    wire p``phy0_ready;

`define KMC_GLS_DECLARE_OUTPUTS(p) \
    wire p``irq; \
    wire p``s0_axi_awready; \
    wire p``s0_axi_wready; \
    wire [`KMC_ID_W-1:0] p``s0_axi_bid; \
    wire [`KMC_RESP_W-1:0] p``s0_axi_bresp; \
    wire p``s0_axi_bvalid; \
    wire p``s0_axi_arready; \
    wire [`KMC_ID_W-1:0] p``s0_axi_rid; \
    wire [`KMC_DATA_W-1:0] p``s0_axi_rdata; \
    wire [`KMC_RESP_W-1:0] p``s0_axi_rresp; \
    wire p``s0_axi_rlast; \
    wire p``s0_axi_rvalid; \
    wire [31:0] p``apb_prdata; \
    wire p``apb_pready; \
    wire p``apb_pslverr; \
    wire [`KMC_SLOTS-1:0] p``phy0_cmd_valid; \
    wire [`KMC_SLOTS*`KMC_CMD_W-1:0] p``phy0_cmd_type; \
    wire [`KMC_SLOTS*`KMC_RANK_W-1:0] p``phy0_cmd_rank; \
    wire [`KMC_SLOTS*`KMC_BANK_W-1:0] p``phy0_cmd_bank; \
    wire [`KMC_SLOTS*`KMC_ROW_W-1:0] p``phy0_cmd_row; \
    wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] p``phy0_cmd_col; \
    wire [`KMC_SLOTS*`KMC_MRA_W-1:0] p``phy0_cmd_mra; \
    wire [`KMC_SLOTS*`KMC_MRD_W-1:0] p``phy0_cmd_mrd; \
    wire p``phy0_wr_valid; \
    wire [`KMC_DATA_W-1:0] p``phy0_wr_data; \
    wire [`KMC_STRB_W-1:0] p``phy0_wr_mask; \
    wire p``phy0_train_req; \
    wire [3:0] p``phy0_train_step; \
    wire p``phy0_freq_req; \
    wire [1:0] p``phy0_freq_point; \
    wire p``phy0_dram_reset_n;

`endif
