`include "kmc_defs.vh"

module tb_axi_port_decerr_count;

  localparam NC = 2;
  localparam REQ_W = `KMC_REQ_W;
  localparam CAP_LOG2 = 20;
  localparam [`KMC_ADDR_W-1:0] BAD_ADDR = 40'h00_1000_0000;  // beyond the 1 MB capacity
  localparam BEATS = 16;  // FIXED bursts, one line per beat
  localparam TRAFFIC_CYCLES = 3000;
  localparam DRAIN_CYCLES = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [ `KMC_MAPCFG_W-1:0] map_cfg;
  logic                      awvalid;
  logic                      awready;
  logic                      wvalid;
  logic                      wready;
  logic                      wlast;
  logic [     `KMC_ID_W-1:0] bid;
  logic [   `KMC_RESP_W-1:0] bresp;
  logic                      bvalid;
  logic                      arvalid;
  logic                      arready;
  logic [     `KMC_ID_W-1:0] rid;
  logic [   `KMC_DATA_W-1:0] rdata;
  logic [   `KMC_RESP_W-1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic [            NC-1:0] rdreq_valid;
  logic [      NC*REQ_W-1:0] rdreq_data;
  logic [            NC-1:0] wrreq_valid;
  logic [      NC*REQ_W-1:0] wrreq_data;
  logic [            NC-1:0] wd_valid;
  logic [NC*`KMC_DATA_W-1:0] wd_data;
  logic [NC*`KMC_STRB_W-1:0] wd_strb;
  logic                      wake;
  logic [`KMC_DECERR_EV_W-1:0] ev_decerr;

  always_comb begin
    map_cfg = '0;
    map_cfg[`KMC_MAP_CAP_LOG2] = 6'(CAP_LOG2);
  end

  kmc_axi_port #(
      .NUM_CHANNELS(NC),
      .ECC_PRESENT (1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_enable (1'b1),
      .map_cfg       (map_cfg),
      .ecc_enable    (1'b0),
      .s_axi_awid    (8'd1),
      .s_axi_awaddr  (BAD_ADDR),
      .s_axi_awlen   (8'(BEATS - 1)),
      .s_axi_awsize  (3'd5),
      .s_axi_awburst (`KMC_BURST_FIXED),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (4'd0),
      .s_axi_awurgent(1'b0),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (awready),
      .s_axi_wdata   ('0),
      .s_axi_wstrb   ('1),
      .s_axi_wlast   (wlast),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (wready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (1'b1),
      .s_axi_arid    (8'd2),
      .s_axi_araddr  (BAD_ADDR),
      .s_axi_arlen   (8'(BEATS - 1)),
      .s_axi_arsize  (3'd5),
      .s_axi_arburst (`KMC_BURST_FIXED),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (4'd0),
      .s_axi_arurgent(1'b0),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (arready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (1'b1),
      .rdreq_valid   (rdreq_valid),
      .rdreq_data    (rdreq_data),
      .rdreq_ready   ('1),
      .wrreq_valid   (wrreq_valid),
      .wrreq_data    (wrreq_data),
      .wrreq_ready   ('1),
      .wd_valid      (wd_valid),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .ret_valid     ('0),
      .ret_tag       ('0),
      .ret_beat      ('0),
      .ret_resp      ('0),
      .ret_data      ('0),
      .wdone_valid   ('0),
      .wdone_tag     ('0),
      .wdone_resp    ('0),
      .wake          (wake),
      .ev_decerr     (ev_decerr)
  );

  // TRAFFIC
  // Every line of both directions is a decode error. FIXED bursts make one
  // line per beat, so reads and writes each fail about one line a cycle.
  longint cycle = 0;
  int ar_count = 0;
  int aw_count = 0;
  int w_sent = 0;
  int r_beats = 0;
  int r_decerr = 0;
  int b_count = 0;
  int b_decerr = 0;
  int events = 0;
  bit traffic_on = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      wlast   <= 1'b0;
    end else begin
      if (arvalid && arready) ar_count++;
      if (awvalid && awready) aw_count++;
      if (wvalid && wready) w_sent++;
      if (rvalid) begin
        r_beats++;
        if (rresp == `KMC_RESP_DECERR) r_decerr++;
      end
      if (bvalid) begin
        b_count++;
        if (bresp == `KMC_RESP_DECERR) b_decerr++;
      end
      events += ev_decerr;

      arvalid <= traffic_on | (arvalid & ~arready);
      awvalid <= traffic_on | (awvalid & ~awready);
      wvalid  <= w_sent < aw_count * BEATS;
      wlast   <= (w_sent % BEATS) == BEATS - 1;
    end
  end

  initial begin
    int expected;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    traffic_on = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    traffic_on = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    // Every failed line owes exactly one decode-error event
    expected = (ar_count + aw_count) * BEATS;
    $display("AR %0d, AW %0d, R beats %0d (DECERR %0d), B %0d (DECERR %0d)", ar_count, aw_count,
             r_beats, r_decerr, b_count, b_decerr);
    $display("%0d failed lines, %0d decode-error events", expected, events);
    if (ar_count > 0 && aw_count > 0 && r_beats == ar_count * BEATS && r_decerr == r_beats &&
        b_count == aw_count && b_decerr == b_count && w_sent == aw_count * BEATS &&
        events == expected) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
