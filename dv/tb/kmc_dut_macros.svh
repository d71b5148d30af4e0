// Connection macros from flat testbench vectors to a build wrapper.
`define KMC_DUT_AXI(p) \
        .s``p``_axi_awid    (s_axi_awid[p*`KMC_ID_W +: `KMC_ID_W]), \
        .s``p``_axi_awaddr  (s_axi_awaddr[p*`KMC_ADDR_W +: `KMC_ADDR_W]), \
        .s``p``_axi_awlen   (s_axi_awlen[p*`KMC_LEN_W +: `KMC_LEN_W]), \
        .s``p``_axi_awsize  (s_axi_awsize[p*3 +: 3]), \
        .s``p``_axi_awburst (s_axi_awburst[p*2 +: 2]), \
        .s``p``_axi_awlock  (s_axi_awlock[p]), \
        .s``p``_axi_awcache (s_axi_awcache[p*4 +: 4]), \
        .s``p``_axi_awprot  (s_axi_awprot[p*3 +: 3]), \
        .s``p``_axi_awqos   (s_axi_awqos[p*`KMC_QOS_W +: `KMC_QOS_W]), \
        .s``p``_axi_awurgent(s_axi_awurgent[p]), \
        .s``p``_axi_awvalid (s_axi_awvalid[p]), \
        .s``p``_axi_awready (s_axi_awready[p]), \
        .s``p``_axi_wdata   (s_axi_wdata[p*`KMC_DATA_W +: `KMC_DATA_W]), \
        .s``p``_axi_wstrb   (s_axi_wstrb[p*`KMC_STRB_W +: `KMC_STRB_W]), \
        .s``p``_axi_wlast   (s_axi_wlast[p]), \
        .s``p``_axi_wvalid  (s_axi_wvalid[p]), \
        .s``p``_axi_wready  (s_axi_wready[p]), \
        .s``p``_axi_bid     (s_axi_bid[p*`KMC_ID_W +: `KMC_ID_W]), \
        .s``p``_axi_bresp   (s_axi_bresp[p*2 +: 2]), \
        .s``p``_axi_bvalid  (s_axi_bvalid[p]), \
        .s``p``_axi_bready  (s_axi_bready[p]), \
        .s``p``_axi_arid    (s_axi_arid[p*`KMC_ID_W +: `KMC_ID_W]), \
        .s``p``_axi_araddr  (s_axi_araddr[p*`KMC_ADDR_W +: `KMC_ADDR_W]), \
        .s``p``_axi_arlen   (s_axi_arlen[p*`KMC_LEN_W +: `KMC_LEN_W]), \
        .s``p``_axi_arsize  (s_axi_arsize[p*3 +: 3]), \
        .s``p``_axi_arburst (s_axi_arburst[p*2 +: 2]), \
        .s``p``_axi_arlock  (s_axi_arlock[p]), \
        .s``p``_axi_arcache (s_axi_arcache[p*4 +: 4]), \
        .s``p``_axi_arprot  (s_axi_arprot[p*3 +: 3]), \
        .s``p``_axi_arqos   (s_axi_arqos[p*`KMC_QOS_W +: `KMC_QOS_W]), \
        .s``p``_axi_arurgent(s_axi_arurgent[p]), \
        .s``p``_axi_arvalid (s_axi_arvalid[p]), \
        .s``p``_axi_arready (s_axi_arready[p]), \
        .s``p``_axi_rid     (s_axi_rid[p*`KMC_ID_W +: `KMC_ID_W]), \
        .s``p``_axi_rdata   (s_axi_rdata[p*`KMC_DATA_W +: `KMC_DATA_W]), \
        .s``p``_axi_rresp   (s_axi_rresp[p*2 +: 2]), \
        .s``p``_axi_rlast   (s_axi_rlast[p]), \
        .s``p``_axi_rvalid  (s_axi_rvalid[p]), \
        .s``p``_axi_rready  (s_axi_rready[p]),

`define KMC_DUT_PHY(c) \
        .phy``c``_cmd_valid    (phy_cmd_valid[c*2 +: 2]), \
        .phy``c``_cmd_type     (phy_cmd_type[c*8 +: 8]), \
        .phy``c``_cmd_rank     (phy_cmd_rank[c*2 +: 2]), \
        .phy``c``_cmd_bank     (phy_cmd_bank[c*8 +: 8]), \
        .phy``c``_cmd_row      (phy_cmd_row[c*36 +: 36]), \
        .phy``c``_cmd_col      (phy_cmd_col[c*10 +: 10]), \
        .phy``c``_cmd_mra      (phy_cmd_mra[c*16 +: 16]), \
        .phy``c``_cmd_mrd      (phy_cmd_mrd[c*16 +: 16]), \
        .phy``c``_wr_valid     (phy_wr_valid[c]), \
        .phy``c``_wr_data      (phy_wr_data[c*`KMC_DATA_W +: `KMC_DATA_W]), \
        .phy``c``_wr_mask      (phy_wr_mask[c*`KMC_STRB_W +: `KMC_STRB_W]), \
        .phy``c``_rd_valid     (phy_rd_valid[c]), \
        .phy``c``_rd_data      (phy_rd_data[c*`KMC_DATA_W +: `KMC_DATA_W]), \
        .phy``c``_train_req    (phy_train_req[c]), \
        .phy``c``_train_step   (phy_train_step[c*4 +: 4]), \
        .phy``c``_train_ack    (phy_train_ack[c]), \
        .phy``c``_train_phy_req(phy_train_phy_req[c]), \
        .phy``c``_freq_req     (phy_freq_req[c]), \
        .phy``c``_freq_point   (phy_freq_point[c*2 +: 2]), \
        .phy``c``_freq_ack     (phy_freq_ack[c]), \
        .phy``c``_dram_reset_n (phy_dram_reset_n[c]), \
        .phy``c``_ready        (phy_ready[c])
