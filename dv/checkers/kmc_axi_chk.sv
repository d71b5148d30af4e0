module kmc_axi_chk #(
    parameter int ID_W = 8,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int MAX_OUTSTANDING = 64,  // per ID, a limit of the checker
    parameter bit FATAL = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic [         3:0] awqos,
    input  logic                awvalid,
    input  logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    input  logic                wready,
    input  logic [    ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic [         3:0] arqos,
    input  logic                arvalid,
    input  logic                arready,
    input  logic [    ID_W-1:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    input  logic                rready,
    output logic [        31:0] writes_pending,  // AW accepted and not answered
    output logic [        31:0] reads_pending    // AR accepted and not finished
);

  localparam int IDS = 1 << ID_W;
  localparam int COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int POINTER_W = (MAX_OUTSTANDING > 1) ? $clog2(MAX_OUTSTANDING) : 1;

  localparam int AW_PAYLOAD_W = ID_W + ADDR_W + 8 + 3 + 2 + 4;
  localparam int W_PAYLOAD_W = DATA_W + DATA_W / 8 + 1;
  localparam int B_PAYLOAD_W = ID_W + 2;
  localparam int R_PAYLOAD_W = ID_W + DATA_W + 2 + 1;

  // HANDSHAKES
  logic aw_fire, w_fire, b_fire, ar_fire, r_fire;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  logic [AW_PAYLOAD_W-1:0] aw_payload, ar_payload;
  logic [W_PAYLOAD_W-1:0] w_payload;
  logic [B_PAYLOAD_W-1:0] b_payload;
  logic [R_PAYLOAD_W-1:0] r_payload;
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awqos};
  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arqos};
  assign w_payload  = {wdata, wstrb, wlast};
  assign b_payload  = {bid, bresp};
  assign r_payload  = {rid, rdata, rresp, rlast};

  // STALLED CHANNELS
  logic aw_stall_reg, w_stall_reg, b_stall_reg, ar_stall_reg, r_stall_reg;
  logic [AW_PAYLOAD_W-1:0] aw_payload_reg, ar_payload_reg;
  logic [W_PAYLOAD_W-1:0] w_payload_reg;
  logic [B_PAYLOAD_W-1:0] b_payload_reg;
  logic [R_PAYLOAD_W-1:0] r_payload_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_stall_reg <= 1'b0;
      w_stall_reg  <= 1'b0;
      b_stall_reg  <= 1'b0;
      ar_stall_reg <= 1'b0;
      r_stall_reg  <= 1'b0;
    end else begin
      aw_stall_reg <= awvalid && !awready;
      w_stall_reg  <= wvalid && !wready;
      b_stall_reg  <= bvalid && !bready;
      ar_stall_reg <= arvalid && !arready;
      r_stall_reg  <= rvalid && !rready;
    end
    aw_payload_reg <= aw_payload;
    ar_payload_reg <= ar_payload;
    w_payload_reg  <= w_payload;
    b_payload_reg  <= b_payload;
    r_payload_reg  <= r_payload;
  end

  // The reset check starts at the second reset edge, when the design has seen reset once.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) reset_seen_reg <= !rst_n;

  // OUTSTANDING TRANSACTIONS
  logic [COUNT_W-1:0] aw_count[IDS];
  logic [COUNT_W-1:0] ar_count[IDS];
  logic [7:0] ar_length[IDS][MAX_OUTSTANDING];
  logic [POINTER_W-1:0] ar_head[IDS];
  logic [POINTER_W-1:0] ar_tail[IDS];
  logic [8:0] r_beat[IDS];
  logic signed [31:0] w_bursts_ahead;  // W bursts completed minus B responses

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        aw_count[i] <= '0;
        ar_count[i] <= '0;
        ar_head[i]  <= '0;
        ar_tail[i]  <= '0;
        r_beat[i]   <= '0;
      end
      w_bursts_ahead <= '0;
      writes_pending <= '0;
      reads_pending  <= '0;
    end else begin
      if (aw_fire && !(b_fire && bid == awid)) aw_count[awid] <= aw_count[awid] + 1'b1;
      if (b_fire && !(aw_fire && bid == awid) && aw_count[bid] != 0)
        aw_count[bid] <= aw_count[bid] - 1'b1;
      w_bursts_ahead <= w_bursts_ahead + ((w_fire && wlast) ? 1 : 0) - (b_fire ? 1 : 0);
      writes_pending <= writes_pending + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);

      if (ar_fire) begin
        ar_length[arid][ar_tail[arid]] <= arlen;
        ar_tail[arid] <= ar_tail[arid] + 1'b1;
      end
      if (r_fire && ar_count[rid] != 0) begin
        if (rlast) begin
          ar_head[rid] <= ar_head[rid] + 1'b1;
          r_beat[rid]  <= '0;
        end else begin
          r_beat[rid] <= r_beat[rid] + 1'b1;
        end
      end
      if (ar_fire && !(r_fire && rlast && rid == arid)) ar_count[arid] <= ar_count[arid] + 1'b1;
      if (r_fire && rlast && !(ar_fire && rid == arid) && ar_count[rid] != 0)
        ar_count[rid] <= ar_count[rid] - 1'b1;
      reads_pending <= reads_pending + (ar_fire ? 1 : 0) - ((r_fire && rlast) ? 1 : 0);
    end
  end

  // RULES
  localparam int I_AW_HELD = 0;
  localparam int I_AW_STABLE = 1;
  localparam int I_W_HELD = 2;
  localparam int I_W_STABLE = 3;
  localparam int I_B_HELD = 4;
  localparam int I_B_STABLE = 5;
  localparam int I_AR_HELD = 6;
  localparam int I_AR_STABLE = 7;
  localparam int I_R_HELD = 8;
  localparam int I_R_STABLE = 9;
  localparam int I_R_LAST = 10;
  localparam int I_R_UNSOLICITED = 11;
  localparam int I_B_UNSOLICITED = 12;
  localparam int I_B_BEFORE_DATA = 13;
  localparam int I_NO_READY_IN_RESET = 14;
  localparam int I_TRACKER_FULL = 15;
  localparam int RULES = 16;

  logic [RULES-1:0] broken;
  logic [8:0] r_last_beat;
  assign r_last_beat = {1'b0, ar_length[rid][ar_head[rid]]};

  always_comb begin
    broken = '0;
    broken[I_AW_HELD] = aw_stall_reg && !awvalid;
    broken[I_AW_STABLE] = aw_stall_reg && aw_payload != aw_payload_reg;
    broken[I_W_HELD] = w_stall_reg && !wvalid;
    broken[I_W_STABLE] = w_stall_reg && w_payload != w_payload_reg;
    broken[I_B_HELD] = b_stall_reg && !bvalid;
    broken[I_B_STABLE] = b_stall_reg && b_payload != b_payload_reg;
    broken[I_AR_HELD] = ar_stall_reg && !arvalid;
    broken[I_AR_STABLE] = ar_stall_reg && ar_payload != ar_payload_reg;
    broken[I_R_HELD] = r_stall_reg && !rvalid;
    broken[I_R_STABLE] = r_stall_reg && r_payload != r_payload_reg;
    broken[I_R_UNSOLICITED] = rvalid && ar_count[rid] == 0;
    broken[I_R_LAST] = rvalid && ar_count[rid] != 0 && (rlast != (r_beat[rid] == r_last_beat));
    broken[I_B_UNSOLICITED] = bvalid && aw_count[bid] == 0;
    broken[I_B_BEFORE_DATA] = bvalid && w_bursts_ahead <= 0;
    broken[I_TRACKER_FULL] = (aw_fire && int'(aw_count[awid]) == MAX_OUTSTANDING) ||
        (ar_fire && int'(ar_count[arid]) == MAX_OUTSTANDING);
    broken[I_NO_READY_IN_RESET] = !rst_n && reset_seen_reg && (awready || wready || arready);
  end

  localparam string RULE_KIND = "AXI";
  localparam string RULE_NAMES[RULES] = '{
      "aw_held",
      "aw_stable",
      "w_held",
      "w_stable",
      "b_held",
      "b_stable",
      "ar_held",
      "ar_stable",
      "r_held",
      "r_stable",
      "r_last",
      "r_unsolicited",
      "b_unsolicited",
      "b_before_data",
      "no_ready_in_reset",
      "tracker_full"
  };
  localparam bit [RULES-1:0] CHECKED_IN_RESET = RULES'(1) << I_NO_READY_IN_RESET;

`include "kmc_rule_report.svh"

endmodule

bind kmc_axi_master kmc_axi_chk u_kmc_axi_chk (
    .writes_pending(),
    .reads_pending (),
    .*
);
