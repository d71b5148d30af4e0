// AXI port array and QoS arbiter of the top level.
`include "kmc_defs.vh"

module kmc_top_ports #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input wire clk,
    input wire rst_n,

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

    // CONFIGURATION
    input wire                               init_done,
    input wire [          `KMC_MAPCFG_W-1:0] map_cfg,
    input wire                               ecc_enable,
    input wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg,

    // GRANTS TO CHANNELS
    output wire [NUM_CHANNELS-1:0] grant_valid,
    output wire [NUM_CHANNELS*`KMC_PORT_W-1:0] grant_port,
    output wire [NUM_CHANNELS*`KMC_REQ_W-1:0] grant_req,
    output wire [NUM_CHANNELS*2*NUM_PORTS*(`KMC_RANK_W+`KMC_BANK_W+`KMC_ROW_W+`KMC_LCOL_W)-1:0] arb_head_line,
    input wire [NUM_CHANNELS*(`KMC_RDQ_IDX_W+1)-1:0] rd_free,
    input wire [NUM_CHANNELS*(`KMC_WRQ_IDX_W+1)-1:0] wr_free,

    // WRITE BEATS, INDEX p * NC + c
    output wire [            NUM_PORTS*NUM_CHANNELS-1:0] port_wd_valid,
    output wire [NUM_PORTS*NUM_CHANNELS*`KMC_DATA_W-1:0] port_wd_data,
    output wire [NUM_PORTS*NUM_CHANNELS*`KMC_STRB_W-1:0] port_wd_strb,

    // CHANNEL RETURNS
    input wire [            NUM_CHANNELS-1:0] ch_ret_valid,
    input wire [NUM_CHANNELS*`KMC_PORT_W-1:0] ch_ret_port,
    input wire [ NUM_CHANNELS*`KMC_TAG_W-1:0] ch_ret_tag,
    input wire [            NUM_CHANNELS-1:0] ch_ret_beat,
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] ch_ret_resp,
    input wire [NUM_CHANNELS*`KMC_DATA_W-1:0] ch_ret_data,
    input wire [            NUM_CHANNELS-1:0] ch_wdone_valid,
    input wire [NUM_CHANNELS*`KMC_PORT_W-1:0] ch_wdone_port,
    input wire [ NUM_CHANNELS*`KMC_TAG_W-1:0] ch_wdone_tag,
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] ch_wdone_resp,

    // EVENTS
    output wire [NUM_PORTS-1:0] port_wake,
    output wire [NUM_PORTS*`KMC_DECERR_EV_W-1:0] ev_decerr
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam NPC = NUM_PORTS * NUM_CHANNELS;

  // PORT TO ARBITER, INDEX p * NC + c
  wire [           NPC-1:0] rdreq_valid;
  wire [NPC*`KMC_REQ_W-1:0] rdreq_data;
  wire [           NPC-1:0] rdreq_ready;
  wire [           NPC-1:0] wrreq_valid;
  wire [NPC*`KMC_REQ_W-1:0] wrreq_data;
  wire [           NPC-1:0] wrreq_ready;

  genvar p;
  genvar c;

  // AXI PORTS
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      wire [NC-1:0] ret_valid;
      wire [NC-1:0] wdone_valid;

      for (c = 0; c < NC; c = c + 1) begin : g_route
        assign ret_valid[c] = ch_ret_valid[c] & (ch_ret_port[c*`KMC_PORT_W+:`KMC_PORT_W] == p);
        assign wdone_valid[c] = ch_wdone_valid[c] &
                                        (ch_wdone_port[c*`KMC_PORT_W +: `KMC_PORT_W] == p);
      end

      kmc_axi_port #(
          .NUM_CHANNELS(NC),
          .ECC_PRESENT (ECC_PRESENT)
      ) u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .accept_enable (init_done),
          .map_cfg       (map_cfg),
          .ecc_enable    (ecc_enable),
          .s_axi_awid    (s_axi_awid[p*`KMC_ID_W+:`KMC_ID_W]),
          .s_axi_awaddr  (s_axi_awaddr[p*`KMC_ADDR_W+:`KMC_ADDR_W]),
          .s_axi_awlen   (s_axi_awlen[p*`KMC_LEN_W+:`KMC_LEN_W]),
          .s_axi_awsize  (s_axi_awsize[p*3+:3]),
          .s_axi_awburst (s_axi_awburst[p*2+:2]),
          .s_axi_awlock  (s_axi_awlock[p]),
          .s_axi_awcache (s_axi_awcache[p*4+:4]),
          .s_axi_awprot  (s_axi_awprot[p*3+:3]),
          .s_axi_awqos   (s_axi_awqos[p*`KMC_QOS_W+:`KMC_QOS_W]),
          .s_axi_awurgent(s_axi_awurgent[p]),
          .s_axi_awvalid (s_axi_awvalid[p]),
          .s_axi_awready (s_axi_awready[p]),
          .s_axi_wdata   (s_axi_wdata[p*`KMC_DATA_W+:`KMC_DATA_W]),
          .s_axi_wstrb   (s_axi_wstrb[p*`KMC_STRB_W+:`KMC_STRB_W]),
          .s_axi_wlast   (s_axi_wlast[p]),
          .s_axi_wvalid  (s_axi_wvalid[p]),
          .s_axi_wready  (s_axi_wready[p]),
          .s_axi_bid     (s_axi_bid[p*`KMC_ID_W+:`KMC_ID_W]),
          .s_axi_bresp   (s_axi_bresp[p*`KMC_RESP_W+:`KMC_RESP_W]),
          .s_axi_bvalid  (s_axi_bvalid[p]),
          .s_axi_bready  (s_axi_bready[p]),
          .s_axi_arid    (s_axi_arid[p*`KMC_ID_W+:`KMC_ID_W]),
          .s_axi_araddr  (s_axi_araddr[p*`KMC_ADDR_W+:`KMC_ADDR_W]),
          .s_axi_arlen   (s_axi_arlen[p*`KMC_LEN_W+:`KMC_LEN_W]),
          .s_axi_arsize  (s_axi_arsize[p*3+:3]),
          .s_axi_arburst (s_axi_arburst[p*2+:2]),
          .s_axi_arlock  (s_axi_arlock[p]),
          .s_axi_arcache (s_axi_arcache[p*4+:4]),
          .s_axi_arprot  (s_axi_arprot[p*3+:3]),
          .s_axi_arqos   (s_axi_arqos[p*`KMC_QOS_W+:`KMC_QOS_W]),
          .s_axi_arurgent(s_axi_arurgent[p]),
          .s_axi_arvalid (s_axi_arvalid[p]),
          .s_axi_arready (s_axi_arready[p]),
          .s_axi_rid     (s_axi_rid[p*`KMC_ID_W+:`KMC_ID_W]),
          .s_axi_rdata   (s_axi_rdata[p*`KMC_DATA_W+:`KMC_DATA_W]),
          .s_axi_rresp   (s_axi_rresp[p*`KMC_RESP_W+:`KMC_RESP_W]),
          .s_axi_rlast   (s_axi_rlast[p]),
          .s_axi_rvalid  (s_axi_rvalid[p]),
          .s_axi_rready  (s_axi_rready[p]),
          .rdreq_valid   (rdreq_valid[p*NC+:NC]),
          .rdreq_data    (rdreq_data[p*NC*`KMC_REQ_W+:NC*`KMC_REQ_W]),
          .rdreq_ready   (rdreq_ready[p*NC+:NC]),
          .wrreq_valid   (wrreq_valid[p*NC+:NC]),
          .wrreq_data    (wrreq_data[p*NC*`KMC_REQ_W+:NC*`KMC_REQ_W]),
          .wrreq_ready   (wrreq_ready[p*NC+:NC]),
          .wd_valid      (port_wd_valid[p*NC+:NC]),
          .wd_data       (port_wd_data[p*NC*`KMC_DATA_W+:NC*`KMC_DATA_W]),
          .wd_strb       (port_wd_strb[p*NC*`KMC_STRB_W+:NC*`KMC_STRB_W]),
          .ret_valid     (ret_valid),
          .ret_tag       (ch_ret_tag),
          .ret_beat      (ch_ret_beat),
          .ret_resp      (ch_ret_resp),
          .ret_data      (ch_ret_data),
          .wdone_valid   (wdone_valid),
          .wdone_tag     (ch_wdone_tag),
          .wdone_resp    (ch_wdone_resp),
          .wake          (port_wake[p]),
          .ev_decerr     (ev_decerr[p*`KMC_DECERR_EV_W+:`KMC_DECERR_EV_W])
      );
    end
  endgenerate

  // REQUEST HEADS FOR THE CHECK-BYTE CACHE
  // Channel c gets the lines of its read heads, port 0 first, then of its
  // write heads, each as {rank, bank, row, line column}
  localparam HEAD_LINE_W = `KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + `KMC_LCOL_W;
  genvar hc;
  genvar hp;
  generate
    for (hc = 0; hc < NC; hc = hc + 1) begin : g_head_channel
      for (hp = 0; hp < NP; hp = hp + 1) begin : g_head_port
        // Only the line fields are looked up
        /* verilator lint_off UNUSEDSIGNAL */
        wire [`KMC_REQ_W-1:0] rd_head = rdreq_data[(hp*NC+hc)*`KMC_REQ_W+:`KMC_REQ_W];
        wire [`KMC_REQ_W-1:0] wr_head = wrreq_data[(hp*NC+hc)*`KMC_REQ_W+:`KMC_REQ_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign arb_head_line[(hc*2*NP+hp)*HEAD_LINE_W+:HEAD_LINE_W] = {
          rd_head[`KMC_REQ_RANK],
          rd_head[`KMC_REQ_BANK],
          rd_head[`KMC_REQ_ROW],
          rd_head[`KMC_REQ_LCOL]
        };
        assign arb_head_line[(hc*2*NP+NP+hp)*HEAD_LINE_W+:HEAD_LINE_W] = {
          wr_head[`KMC_REQ_RANK],
          wr_head[`KMC_REQ_BANK],
          wr_head[`KMC_REQ_ROW],
          wr_head[`KMC_REQ_LCOL]
        };
      end
    end
  endgenerate

  // ARBITER
  kmc_arb #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .qos_cfg    (qos_cfg),
      .rdreq_valid(rdreq_valid),
      .rdreq_data (rdreq_data),
      .rdreq_ready(rdreq_ready),
      .wrreq_valid(wrreq_valid),
      .wrreq_data (wrreq_data),
      .wrreq_ready(wrreq_ready),
      .rd_free    (rd_free),
      .wr_free    (wr_free),
      .grant_valid(grant_valid),
      .grant_port (grant_port),
      .grant_req  (grant_req)
  );

endmodule
