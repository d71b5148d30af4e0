// AXI4 slave port: burst split, address map, request FIFOs, write buffer and read reorder.
`include "kmc_defs.vh"

module kmc_axi_port #(
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     accept_enable,
    input wire [`KMC_MAPCFG_W-1:0] map_cfg,
    input wire                     ecc_enable,

    // AXI WRITE ADDRESS
    input  wire [  `KMC_ID_W-1:0] s_axi_awid,
    input  wire [`KMC_ADDR_W-1:0] s_axi_awaddr,
    input  wire [ `KMC_LEN_W-1:0] s_axi_awlen,
    input  wire [            2:0] s_axi_awsize,
    input  wire [            1:0] s_axi_awburst,
    // Exclusive accesses are served as normal ones, cache and protection are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_axi_awlock,
    input  wire [            3:0] s_axi_awcache,
    input  wire [            2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `KMC_QOS_W-1:0] s_axi_awqos,
    input  wire                   s_axi_awurgent,
    input  wire                   s_axi_awvalid,
    output wire                   s_axi_awready,

    // AXI WRITE DATA
    input  wire [`KMC_DATA_W-1:0] s_axi_wdata,
    input  wire [`KMC_STRB_W-1:0] s_axi_wstrb,
    // Beats are counted from AWLEN, WLAST is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_axi_wvalid,
    output wire                   s_axi_wready,

    // AXI WRITE RESPONSE
    output wire [  `KMC_ID_W-1:0] s_axi_bid,
    output wire [`KMC_RESP_W-1:0] s_axi_bresp,
    output wire                   s_axi_bvalid,
    input  wire                   s_axi_bready,

    // AXI READ ADDRESS
    input  wire [  `KMC_ID_W-1:0] s_axi_arid,
    input  wire [`KMC_ADDR_W-1:0] s_axi_araddr,
    input  wire [ `KMC_LEN_W-1:0] s_axi_arlen,
    input  wire [            2:0] s_axi_arsize,
    input  wire [            1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_axi_arlock,
    input  wire [            3:0] s_axi_arcache,
    input  wire [            2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `KMC_QOS_W-1:0] s_axi_arqos,
    input  wire                   s_axi_arurgent,
    input  wire                   s_axi_arvalid,
    output wire                   s_axi_arready,

    // AXI READ DATA
    output wire [  `KMC_ID_W-1:0] s_axi_rid,
    output wire [`KMC_DATA_W-1:0] s_axi_rdata,
    output wire [`KMC_RESP_W-1:0] s_axi_rresp,
    output wire                   s_axi_rlast,
    output wire                   s_axi_rvalid,
    input  wire                   s_axi_rready,

    // LINE REQUESTS PER CHANNEL
    output wire [           NUM_CHANNELS-1:0] rdreq_valid,
    output wire [NUM_CHANNELS*`KMC_REQ_W-1:0] rdreq_data,
    input  wire [           NUM_CHANNELS-1:0] rdreq_ready,
    output wire [           NUM_CHANNELS-1:0] wrreq_valid,
    output wire [NUM_CHANNELS*`KMC_REQ_W-1:0] wrreq_data,
    input  wire [           NUM_CHANNELS-1:0] wrreq_ready,

    // WRITE BEATS PER CHANNEL
    output wire [            NUM_CHANNELS-1:0] wd_valid,
    output wire [NUM_CHANNELS*`KMC_DATA_W-1:0] wd_data,
    output wire [NUM_CHANNELS*`KMC_STRB_W-1:0] wd_strb,

    // RETURNS PER CHANNEL
    input wire [            NUM_CHANNELS-1:0] ret_valid,
    input wire [ NUM_CHANNELS*`KMC_TAG_W-1:0] ret_tag,
    input wire [            NUM_CHANNELS-1:0] ret_beat,
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] ret_resp,
    input wire [NUM_CHANNELS*`KMC_DATA_W-1:0] ret_data,
    input wire [            NUM_CHANNELS-1:0] wdone_valid,
    // The write line index fits in the low tag bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ NUM_CHANNELS*`KMC_TAG_W-1:0] wdone_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] wdone_resp,

    // HINTS AND EVENTS
    output wire wake,
    output wire [`KMC_DECERR_EV_W-1:0] ev_decerr
);

  localparam TAG_W = `KMC_TAG_W;
  localparam LINE_W = `KMC_LINE_ADDR_W;
  localparam OFFSET_W = 6;
  localparam ENTRY_W = 3;
  localparam REQ_BODY_ADDR_W = 2;
  localparam [REQ_BODY_ADDR_W:0] REQ_CAPACITY = (1 << REQ_BODY_ADDR_W) + 1;

  genvar g;
  integer                  c;

  // READ SPLIT
  wire                     rd_run_valid;
  wire    [    LINE_W-1:0] rd_run_line;
  wire    [  OFFSET_W-1:0] rd_run_offset;
  wire    [           2:0] rd_run_size;
  wire    [  OFFSET_W-1:0] rd_run_last_beat;
  wire                     rd_run_burst_end;
  wire                     rd_run_keep;
  wire                     rd_run_repeat;
  wire    [ `KMC_ID_W-1:0] rd_run_id;
  wire    [`KMC_QOS_W-1:0] rd_run_qos;
  wire                     rd_run_urgent;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     rd_run_user;  // reads carry no user field
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     rd_run_take;

  kmc_axi_port_split #(
      .USER_W(1)
  ) u_rd_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_enable (accept_enable),
      .accept_hold   (1'b0),
      .s_axi_axid    (s_axi_arid),
      .s_axi_axaddr  (s_axi_araddr),
      .s_axi_axlen   (s_axi_arlen),
      .s_axi_axsize  (s_axi_arsize),
      .s_axi_axburst (s_axi_arburst),
      .s_axi_axqos   (s_axi_arqos),
      .s_axi_axurgent(s_axi_arurgent),
      .s_axi_axuser  (1'b0),
      .s_axi_axvalid (s_axi_arvalid),
      .s_axi_axready (s_axi_arready),
      .run_valid     (rd_run_valid),
      .run_line      (rd_run_line),
      .run_offset    (rd_run_offset),
      .run_size      (rd_run_size),
      .run_last_beat (rd_run_last_beat),
      .run_burst_end (rd_run_burst_end),
      .run_keep      (rd_run_keep),
      .run_repeat    (rd_run_repeat),
      .run_id        (rd_run_id),
      .run_qos       (rd_run_qos),
      .run_urgent    (rd_run_urgent),
      .run_user      (rd_run_user),
      .run_take      (rd_run_take)
  );

  // READ MAP
  wire                   rd_channel;
  wire [`KMC_RANK_W-1:0] rd_rank;
  wire [`KMC_BANK_W-1:0] rd_bank;
  wire [ `KMC_ROW_W-1:0] rd_row;
  wire [`KMC_LCOL_W-1:0] rd_lcol;
  wire                   rd_decerr;

  kmc_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_rd_map (
      .addr      ({rd_run_line, {OFFSET_W{1'b0}}}),
      .map_cfg   (map_cfg),
      .ecc_enable(ecc_enable),
      .channel   (rd_channel),
      .rank      (rd_rank),
      .bank      (rd_bank),
      .row       (rd_row),
      .lcol      (rd_lcol),
      .decerr    (rd_decerr)
  );

  wire [NUM_CHANNELS-1:0] rob_slot_available;
  wire [NUM_CHANNELS*TAG_W-1:0] rob_slot_pick;
  wire [REQ_BODY_ADDR_W:0] rd_fifo_count[0:NUM_CHANNELS-1];
  reg rd_space;
  reg rd_slot_ok;
  reg [TAG_W-1:0] rd_slot;

  always @(*) begin
    rd_space   = 1'b0;
    rd_slot_ok = 1'b0;
    rd_slot    = {TAG_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (rd_channel == c[0]) begin
        rd_space   = (rd_fifo_count[c] != REQ_CAPACITY);
        rd_slot_ok = rob_slot_available[c];
        rd_slot    = rob_slot_pick[c*TAG_W+:TAG_W];
      end
    end
  end

  // Runs pass from the split through the map straight into the FIFO, with no
  // register between, to keep an idle read at six cycles from AR to ACT.
  wire rd_push = rd_run_valid & rd_slot_ok & (rd_decerr | rd_space);
  assign rd_run_take = rd_push;

  // A repeat run reads the line of its burst's first run from the reorder
  // buffer and makes no request. It still waits for FIFO space, to keep the
  // take path as it is.
  wire rd_line_push = rd_push & ~rd_decerr & ~rd_run_repeat;
  wire rd_line_decerr = rd_push & rd_decerr & ~rd_run_repeat;

  reg [`KMC_REQ_W-1:0] rd_request;
  always @(*) begin
    rd_request = {`KMC_REQ_W{1'b0}};
    rd_request[`KMC_REQ_WRITE] = 1'b0;
    rd_request[`KMC_REQ_RANK] = rd_rank;
    rd_request[`KMC_REQ_BANK] = rd_bank;
    rd_request[`KMC_REQ_ROW] = rd_row;
    rd_request[`KMC_REQ_LCOL] = rd_lcol;
    rd_request[`KMC_REQ_TAG] = rd_slot;
    rd_request[`KMC_REQ_QOS] = rd_run_qos;
    rd_request[`KMC_REQ_URGENT] = rd_run_urgent;
    rd_request[`KMC_REQ_MASK] = {`KMC_LINE_MASK_W{1'b1}};
  end

  // READ REORDER BUFFER
  kmc_axi_port_rob #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_available (rob_slot_available),
      .slot_pick      (rob_slot_pick),
      .alloc_valid    (rd_push),
      .alloc_slot     (rd_slot),
      .alloc_decerr   (rd_decerr),
      .alloc_offset   (rd_run_offset),
      .alloc_size     (rd_run_size),
      .alloc_last_beat(rd_run_last_beat),
      .alloc_burst_end(rd_run_burst_end),
      .alloc_keep     (rd_run_keep),
      .alloc_repeat   (rd_run_repeat),
      .alloc_id       (rd_run_id),
      .ret_valid      (ret_valid),
      .ret_tag        (ret_tag),
      .ret_beat       (ret_beat),
      .ret_resp       (ret_resp),
      .ret_data       (ret_data),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready)
  );

  // WRITE SPLIT
  wire                  burst_available;
  wire [           2:0] burst_pick;
  wire                  wr_run_valid;
  wire [    LINE_W-1:0] wr_run_line;
  wire [  OFFSET_W-1:0] wr_run_offset;
  wire [           2:0] wr_run_size;
  wire [  OFFSET_W-1:0] wr_run_last_beat;
  wire                  wr_run_burst_end;
  wire                  wr_run_keep;
  wire                  wr_run_repeat;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `KMC_ID_W-1:0] wr_run_id;  // B takes the ID from the burst table
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KMC_QOS_W-1:0] wr_run_qos;
  wire                  wr_run_urgent;
  wire [           2:0] wr_run_burst;
  wire                  wr_run_take;

  kmc_axi_port_split #(
      .USER_W(3)
  ) u_wr_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_enable (accept_enable),
      .accept_hold   (~burst_available),
      .s_axi_axid    (s_axi_awid),
      .s_axi_axaddr  (s_axi_awaddr),
      .s_axi_axlen   (s_axi_awlen),
      .s_axi_axsize  (s_axi_awsize),
      .s_axi_axburst (s_axi_awburst),
      .s_axi_axqos   (s_axi_awqos),
      .s_axi_axurgent(s_axi_awurgent),
      .s_axi_axuser  (burst_pick),
      .s_axi_axvalid (s_axi_awvalid),
      .s_axi_axready (s_axi_awready),
      .run_valid     (wr_run_valid),
      .run_line      (wr_run_line),
      .run_offset    (wr_run_offset),
      .run_size      (wr_run_size),
      .run_last_beat (wr_run_last_beat),
      .run_burst_end (wr_run_burst_end),
      .run_keep      (wr_run_keep),
      .run_repeat    (wr_run_repeat),
      .run_id        (wr_run_id),
      .run_qos       (wr_run_qos),
      .run_urgent    (wr_run_urgent),
      .run_user      (wr_run_burst),
      .run_take      (wr_run_take)
  );

  // WRITE BUFFER
  wire                            line_valid;
  wire [              LINE_W-1:0] line_addr;
  wire [             ENTRY_W-1:0] line_entry;
  wire [          `KMC_QOS_W-1:0] line_qos;
  wire                            line_urgent;
  wire [    `KMC_LINE_MASK_W-1:0] line_mask;
  wire                            line_take;
  wire                            wr_decerr;
  wire [        NUM_CHANNELS-1:0] wr_grant;
  wire [NUM_CHANNELS*ENTRY_W-1:0] wr_grant_entry;

  kmc_axi_port_wbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept_enable  (accept_enable),
      .aw_fire        (s_axi_awvalid & s_axi_awready),
      .aw_id          (s_axi_awid),
      .burst_available(burst_available),
      .burst_pick     (burst_pick),
      .run_valid      (wr_run_valid),
      .run_line       (wr_run_line),
      .run_offset     (wr_run_offset),
      .run_size       (wr_run_size),
      .run_last_beat  (wr_run_last_beat),
      .run_burst_end  (wr_run_burst_end),
      .run_keep       (wr_run_keep),
      .run_repeat     (wr_run_repeat),
      .run_qos        (wr_run_qos),
      .run_urgent     (wr_run_urgent),
      .run_burst      (wr_run_burst),
      .run_take       (wr_run_take),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .line_valid     (line_valid),
      .line_addr      (line_addr),
      .line_entry     (line_entry),
      .line_qos       (line_qos),
      .line_urgent    (line_urgent),
      .line_mask      (line_mask),
      .line_take      (line_take),
      .line_decerr    (wr_decerr),
      .grant_valid    (wr_grant),
      .grant_entry    (wr_grant_entry),
      .wd_valid       (wd_valid),
      .wd_data        (wd_data),
      .wd_strb        (wd_strb),
      .wdone_valid    (wdone_valid),
      .wdone_tag      (wdone_tag),
      .wdone_resp     (wdone_resp),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready)
  );

  // WRITE MAP STAGE
  wire                   wr_channel;
  wire [`KMC_RANK_W-1:0] wr_rank;
  wire [`KMC_BANK_W-1:0] wr_bank;
  wire [ `KMC_ROW_W-1:0] wr_row;
  wire [`KMC_LCOL_W-1:0] wr_lcol;

  kmc_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_wr_map (
      .addr      ({line_addr, {OFFSET_W{1'b0}}}),
      .map_cfg   (map_cfg),
      .ecc_enable(ecc_enable),
      .channel   (wr_channel),
      .rank      (wr_rank),
      .bank      (wr_bank),
      .row       (wr_row),
      .lcol      (wr_lcol),
      .decerr    (wr_decerr)
  );

  wire [REQ_BODY_ADDR_W:0] wr_fifo_count[0:NUM_CHANNELS-1];
  reg wr_space;

  always @(*) begin
    wr_space = 1'b0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (wr_channel == c[0]) begin
        wr_space = (wr_fifo_count[c] != REQ_CAPACITY);
      end
    end
  end

  assign line_take = line_valid & (wr_decerr | wr_space);

  reg [`KMC_REQ_W-1:0] wr_request;
  always @(*) begin
    wr_request = {`KMC_REQ_W{1'b0}};
    wr_request[`KMC_REQ_WRITE] = 1'b1;
    wr_request[`KMC_REQ_RANK] = wr_rank;
    wr_request[`KMC_REQ_BANK] = wr_bank;
    wr_request[`KMC_REQ_ROW] = wr_row;
    wr_request[`KMC_REQ_LCOL] = wr_lcol;
    wr_request[`KMC_REQ_TAG] = {{(TAG_W - ENTRY_W) {1'b0}}, line_entry};
    wr_request[`KMC_REQ_QOS] = line_qos;
    wr_request[`KMC_REQ_URGENT] = line_urgent;
    wr_request[`KMC_REQ_MASK] = line_mask;
  end

  // REQUEST FIFOS PER CHANNEL
  generate
    for (g = 0; g < NUM_CHANNELS; g = g + 1) begin : g_channel
      wire [`KMC_REQ_W-1:0] rd_head;
      wire [`KMC_REQ_W-1:0] wr_head;
      // Write tags name a line buffer entry, so only the low bits are set
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TAG_W-1:0] wr_head_tag = wr_head[`KMC_REQ_TAG];
      /* verilator lint_on UNUSEDSIGNAL */

      kmc_axi_port_fifo #(
          .WIDTH      (`KMC_REQ_W),
          .BODY_ADDR_W(REQ_BODY_ADDR_W)
      ) u_rd_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (rd_line_push & (rd_channel == g)),
          .push_data (rd_request),
          .pop       (rdreq_valid[g] & rdreq_ready[g]),
          .head_valid(rdreq_valid[g]),
          .head_data (rd_head),
          .count     (rd_fifo_count[g])
      );

      kmc_axi_port_fifo #(
          .WIDTH      (`KMC_REQ_W),
          .BODY_ADDR_W(REQ_BODY_ADDR_W)
      ) u_wr_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (line_take & ~wr_decerr & (wr_channel == g)),
          .push_data (wr_request),
          .pop       (wrreq_valid[g] & wrreq_ready[g]),
          .head_valid(wrreq_valid[g]),
          .head_data (wr_head),
          .count     (wr_fifo_count[g])
      );

      assign rdreq_data[g*`KMC_REQ_W+:`KMC_REQ_W] = rd_head;
      assign wrreq_data[g*`KMC_REQ_W+:`KMC_REQ_W] = wr_head;
      assign wr_grant[g] = wrreq_valid[g] & wrreq_ready[g];
      assign wr_grant_entry[g*ENTRY_W+:ENTRY_W] = wr_head_tag[ENTRY_W-1:0];
    end
  endgenerate

  // DECODE ERROR EVENTS
  // A read line and a write line can fail in the same cycle, so the count
  // of both goes to the counter block.
  reg [`KMC_DECERR_EV_W-1:0] ev_decerr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_decerr_reg <= {`KMC_DECERR_EV_W{1'b0}};
    end else begin
      ev_decerr_reg <= {1'b0, rd_line_decerr} + {1'b0, line_take & wr_decerr};
    end
  end

  assign ev_decerr = ev_decerr_reg;
  assign wake = s_axi_arvalid | s_axi_awvalid;

endmodule
