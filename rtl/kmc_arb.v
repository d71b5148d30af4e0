// QoS arbiter from the ports' request FIFOs to the channel command queues.
`include "kmc_defs.vh"

module kmc_arb #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg,

    // REQUEST FIFO HEADS, INDEX p * NUM_CHANNELS + c
    input  wire [           NUM_PORTS*NUM_CHANNELS-1:0] rdreq_valid,
    input  wire [NUM_PORTS*NUM_CHANNELS*`KMC_REQ_W-1:0] rdreq_data,
    output wire [           NUM_PORTS*NUM_CHANNELS-1:0] rdreq_ready,
    input  wire [           NUM_PORTS*NUM_CHANNELS-1:0] wrreq_valid,
    input  wire [NUM_PORTS*NUM_CHANNELS*`KMC_REQ_W-1:0] wrreq_data,
    output wire [           NUM_PORTS*NUM_CHANNELS-1:0] wrreq_ready,

    // CHANNELS
    input  wire [NUM_CHANNELS*(`KMC_RDQ_IDX_W+1)-1:0] rd_free,
    input  wire [NUM_CHANNELS*(`KMC_WRQ_IDX_W+1)-1:0] wr_free,
    output wire [                   NUM_CHANNELS-1:0] grant_valid,
    output wire [       NUM_CHANNELS*`KMC_PORT_W-1:0] grant_port,
    output wire [        NUM_CHANNELS*`KMC_REQ_W-1:0] grant_req
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam NREQ = 2 * NP;  // reads of ports 0..NP-1, then writes
  localparam REQ_W = `KMC_REQ_W;
  localparam PORT_W = `KMC_PORT_W;
  localparam CFG_W = `KMC_QOSCFG_W;
  localparam RDF_W = `KMC_RDQ_IDX_W + 1;
  localparam WRF_W = `KMC_WRQ_IDX_W + 1;
  localparam LEVEL_W = 2;
  localparam LEVELS = 4;
  localparam LEVEL_URGENT = 2'd3;
  localparam AGE_W = 8;
  localparam MODE_W = 2;
  localparam TOKEN_FRAC = 10;  // tokens in 1/1024 line
  localparam BURST_W = 12;
  localparam RATE_W = 12;
  localparam TOKEN_W = BURST_W + TOKEN_FRAC + 2;  // two's complement, room for one cycle of debt
  localparam COST_W = $clog2(NC + 1);
  localparam TOKEN_FLOOR = NC << TOKEN_FRAC;  // debt limit when the bucket is ignored or demoted

  reg  [            NC-1:0] grant_valid_reg;
  reg  [     NC*PORT_W-1:0] grant_port_reg;
  reg  [      NC*REQ_W-1:0] grant_req_reg;
  reg  [NC*LEVELS*NREQ-1:0] rr_above_reg;  // requesters after the last grant, per level
  reg  [ NC*NREQ*AGE_W-1:0] wait_reg;
  reg  [    NP*TOKEN_W-1:0] tokens_reg;
  reg  [            NP-1:0] bucket_ok_reg;  // at least one line of tokens

  // QOS FIELDS PER PORT
  wire [ NP*`KMC_QOS_W-1:0] cfg_hi_min;
  wire [ NP*`KMC_QOS_W-1:0] cfg_mid_min;
  wire [      NP*AGE_W-1:0] cfg_age_limit;
  wire [     NP*MODE_W-1:0] cfg_mode;
  wire [            NP-1:0] cfg_urgent_en;
  wire [     NP*RATE_W-1:0] cfg_rate;
  wire [    NP*BURST_W-1:0] cfg_burst;
  genvar gc;
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_cfg
      // Reserved bits of the QoS words are not used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CFG_W-1:0] port_cfg = qos_cfg[gp*CFG_W+:CFG_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign cfg_hi_min[gp*`KMC_QOS_W+:`KMC_QOS_W]  = port_cfg[`KMC_QOS_HI_MIN];
      assign cfg_mid_min[gp*`KMC_QOS_W+:`KMC_QOS_W] = port_cfg[`KMC_QOS_MID_MIN];
      assign cfg_age_limit[gp*AGE_W+:AGE_W]         = port_cfg[`KMC_QOS_AGE_LIMIT];
      assign cfg_mode[gp*MODE_W+:MODE_W]            = port_cfg[`KMC_QOS_MODE];
      assign cfg_urgent_en[gp]                      = port_cfg[`KMC_QOS_URG_EN];
      assign cfg_rate[gp*RATE_W+:RATE_W]            = port_cfg[`KMC_QOS_RATE];
      assign cfg_burst[gp*BURST_W+:BURST_W]         = port_cfg[`KMC_QOS_BURST];
    end
  endgenerate

  // CREDITS
  reg [NC-1:0] rd_credit;
  reg [NC-1:0] wr_credit;
  always @(*) begin : b_credit
    integer c;
    for (c = 0; c < NC; c = c + 1) begin
      rd_credit[c] = rd_free[c*RDF_W+:RDF_W] >
                {{(RDF_W - 1) {1'b0}}, grant_valid_reg[c] & ~grant_req_reg[c*REQ_W+`KMC_REQ_WRITE]};
      // The write-data path of a channel is busy for two cycles per line
      wr_credit[c] = (|wr_free[c*WRF_W+:WRF_W]) &
                ~(grant_valid_reg[c] & grant_req_reg[c*REQ_W+`KMC_REQ_WRITE]);
    end
  end

  // REQUEST LEVELS
  reg [        NC*NREQ-1:0] req_valid;
  reg [        NC*NREQ-1:0] req_eligible;
  reg [NC*NREQ*LEVEL_W-1:0] req_level;
  reg [  NC*NREQ*REQ_W-1:0] req_data;
  always @(*) begin : b_levels
    integer c;
    integer w;
    integer p;
    integer r;
    reg [REQ_W-1:0] data;
    reg [MODE_W-1:0] mode;
    reg [AGE_W-1:0] age_limit;
    reg [LEVEL_W-1:0] qos_class;
    reg bucket_empty;
    for (c = 0; c < NC; c = c + 1) begin
      for (w = 0; w < 2; w = w + 1) begin
        for (p = 0; p < NP; p = p + 1) begin
          r = c * NREQ + w * NP + p;
          mode = cfg_mode[p*MODE_W+:MODE_W];
          age_limit = cfg_age_limit[p*AGE_W+:AGE_W];
          if (w == 1) begin
            req_valid[r] = wrreq_valid[p*NC+c];
            data = wrreq_data[(p*NC+c)*REQ_W+:REQ_W];
          end else begin
            req_valid[r] = rdreq_valid[p*NC+c];
            data = rdreq_data[(p*NC+c)*REQ_W+:REQ_W];
          end
          data[`KMC_REQ_WRITE] = (w == 1);
          data[`KMC_REQ_URGENT] = data[`KMC_REQ_URGENT] & cfg_urgent_en[p];
          req_data[r*REQ_W+:REQ_W] = data;

          if (data[`KMC_REQ_QOS] >= cfg_hi_min[p*`KMC_QOS_W+:`KMC_QOS_W])
            qos_class = `KMC_CLASS_HIGH;
          else if (data[`KMC_REQ_QOS] >= cfg_mid_min[p*`KMC_QOS_W+:`KMC_QOS_W])
            qos_class = `KMC_CLASS_MID;
          else qos_class = `KMC_CLASS_LOW;
          if ((|age_limit) && (wait_reg[r*AGE_W+:AGE_W] >= age_limit) &&
                        (qos_class != `KMC_CLASS_HIGH)) begin
            qos_class = qos_class + 1'b1;
          end

          bucket_empty = ~bucket_ok_reg[p];
          if (mode == `KMC_QOS_MODE_DEMOTE && bucket_empty) begin
            req_level[r*LEVEL_W+:LEVEL_W] = `KMC_CLASS_LOW;
          end else if (data[`KMC_REQ_URGENT]) begin
            req_level[r*LEVEL_W+:LEVEL_W] = LEVEL_URGENT;
          end else begin
            req_level[r*LEVEL_W+:LEVEL_W] = qos_class;
          end
          req_eligible[r] = rst_n & req_valid[r] & ((w == 1) ? wr_credit[c] : rd_credit[c]) &
                        ~(mode == `KMC_QOS_MODE_THROTTLE && bucket_empty);
        end
      end
    end
  end

  // ROUND ROBIN WITHIN THE TOP LEVEL
  reg [   NC*NREQ-1:0] grant_onehot;
  reg [NC*LEVEL_W-1:0] grant_level;
  always @(*) begin : b_pick
    integer c;
    integer r;
    integer level;
    reg [NREQ-1:0] level_mask;
    reg [NREQ-1:0] candidates;
    reg [NREQ-1:0] after_last;
    reg found;
    for (c = 0; c < NC; c = c + 1) begin
      candidates = {NREQ{1'b0}};
      grant_level[c*LEVEL_W+:LEVEL_W] = {LEVEL_W{1'b0}};
      for (level = 0; level < LEVELS; level = level + 1) begin
        for (r = 0; r < NREQ; r = r + 1) begin
          level_mask[r] = req_eligible[c*NREQ+r] &&
                        (req_level[(c*NREQ+r)*LEVEL_W+:LEVEL_W] == level[LEVEL_W-1:0]);
        end
        if (|level_mask) begin
          candidates = level_mask;
          grant_level[c*LEVEL_W+:LEVEL_W] = level[LEVEL_W-1:0];
        end
      end

      after_last = {NREQ{1'b0}};
      for (level = 0; level < LEVELS; level = level + 1) begin
        if (grant_level[c*LEVEL_W+:LEVEL_W] == level[LEVEL_W-1:0]) begin
          after_last = candidates & rr_above_reg[(c*LEVELS+level)*NREQ+:NREQ];
        end
      end
      if (|after_last) candidates = after_last;
      found = 1'b0;
      for (r = 0; r < NREQ; r = r + 1) begin
        grant_onehot[c*NREQ+r] = candidates[r] & ~found;
        found = found | candidates[r];
      end
    end
  end

  // READY TO THE WINNING FIFO
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_ready_channel
      for (gp = 0; gp < NP; gp = gp + 1) begin : g_ready_port
        assign rdreq_ready[gp*NC+gc] = grant_onehot[gc*NREQ+gp];
        assign wrreq_ready[gp*NC+gc] = grant_onehot[gc*NREQ+NP+gp];
      end
    end
  endgenerate

  // GRANT REGISTER
  reg [NC*PORT_W-1:0] grant_port_next;
  reg [NC*REQ_W-1:0] grant_req_next;
  reg [NC*LEVELS*NREQ-1:0] rr_above_next;
  always @(*) begin : b_grant
    integer c;
    integer r;
    integer w;
    integer p;
    integer level;
    reg [NREQ-1:0] above;
    rr_above_next = rr_above_reg;
    for (c = 0; c < NC; c = c + 1) begin
      grant_port_next[c*PORT_W+:PORT_W] = {PORT_W{1'b0}};
      grant_req_next[c*REQ_W+:REQ_W] = {REQ_W{1'b0}};
      above = {NREQ{1'b0}};
      for (w = 0; w < 2; w = w + 1) begin
        for (p = 0; p < NP; p = p + 1) begin
          r = w * NP + p;
          if (grant_onehot[c*NREQ+r]) begin
            grant_req_next[c*REQ_W+:REQ_W] = grant_req_next[c*REQ_W+:REQ_W] |
                            req_data[(c*NREQ+r)*REQ_W+:REQ_W];
            grant_port_next[c*PORT_W+:PORT_W] = grant_port_next[c*PORT_W+:PORT_W] | p[PORT_W-1:0];
          end
        end
      end
      for (r = 1; r < NREQ; r = r + 1) begin
        above[r] = above[r-1] | grant_onehot[c*NREQ+r-1];
      end
      for (level = 0; level < LEVELS; level = level + 1) begin
        if ((|grant_onehot[c*NREQ+:NREQ]) && (grant_level[c*LEVEL_W+:LEVEL_W] == level[LEVEL_W-1:0])) begin
          rr_above_next[(c*LEVELS+level)*NREQ+:NREQ] = above;
        end
      end
    end
  end

  // HEAD WAIT COUNTERS
  reg [NC*NREQ*AGE_W-1:0] wait_next;
  always @(*) begin : b_wait
    integer r;
    for (r = 0; r < NC * NREQ; r = r + 1) begin
      if (req_valid[r] && !grant_onehot[r]) begin
        wait_next[r*AGE_W+:AGE_W] = wait_reg[r*AGE_W+:AGE_W] + {{(AGE_W - 1) {1'b0}}, ~&wait_reg[r*AGE_W+:AGE_W]};
      end else begin
        wait_next[r*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end
    end
  end

  // TOKEN BUCKETS
  // Every candidate next value is computed beside the arbitration and the
  // grant count of the port only selects one, to keep the adder off the
  // grant path. Grants made with an empty bucket (modes off and demote)
  // still cost tokens, so the debt is floored at one cycle of grants.
  reg [NP*TOKEN_W-1:0] tokens_next;
  reg [        NP-1:0] bucket_ok_next;
  always @(*) begin : b_tokens
    integer p;
    integer c;
    integer k;
    reg [BURST_W-1:0] burst;
    reg [COST_W-1:0] cost;
    reg [TOKEN_W-1:0] limit;
    reg [TOKEN_W-1:0] refill;
    reg [TOKEN_W-1:0] headroom;
    reg [TOKEN_W-1:0] candidate;
    reg [TOKEN_W-1:0] above_floor;
    reg [TOKEN_W-1:0] line_cost;
    for (p = 0; p < NP; p = p + 1) begin
      burst = cfg_burst[p*BURST_W+:BURST_W];
      cost  = {COST_W{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        cost = cost + {{(COST_W - 1) {1'b0}}, grant_onehot[c*NREQ+p] | grant_onehot[c*NREQ+NP+p]};
      end
      limit = {{(TOKEN_W - BURST_W - TOKEN_FRAC) {1'b0}}, burst, {TOKEN_FRAC{1'b0}}};
      refill = {{(TOKEN_W - RATE_W) {1'b0}}, cfg_rate[p*RATE_W+:RATE_W]};
      headroom = tokens_reg[p*TOKEN_W+:TOKEN_W] + refill - limit;
      tokens_next[p*TOKEN_W+:TOKEN_W] = {TOKEN_W{1'b0}};
      bucket_ok_next[p] = 1'b0;
      for (k = 0; k <= NC; k = k + 1) begin
        line_cost   = {k[TOKEN_W-TOKEN_FRAC-1:0], {TOKEN_FRAC{1'b0}}};
        candidate   = {TOKEN_W{1'b0}};
        above_floor = {TOKEN_W{1'b0}};
        if (cost == k[COST_W-1:0]) begin
          if (!headroom[TOKEN_W-1]) begin
            candidate = limit - line_cost;
            bucket_ok_next[p] = burst > k[BURST_W-1:0];
          end else begin
            candidate = tokens_reg[p*TOKEN_W+:TOKEN_W] + refill - line_cost;
            above_floor = tokens_reg[p*TOKEN_W+:TOKEN_W] + refill +
                            (TOKEN_FLOOR[TOKEN_W-1:0] - line_cost);
            if (above_floor[TOKEN_W-1]) candidate = -TOKEN_FLOOR[TOKEN_W-1:0];
            bucket_ok_next[p] = ~candidate[TOKEN_W-1] & (|candidate[TOKEN_W-2:TOKEN_FRAC]);
          end
          tokens_next[p*TOKEN_W+:TOKEN_W] = candidate;
        end
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin : b_registers
    integer c;
    if (!rst_n) begin
      grant_valid_reg <= {NC{1'b0}};
      grant_req_reg   <= {(NC * REQ_W) {1'b0}};
      rr_above_reg    <= {(NC * LEVELS * NREQ) {1'b0}};
      wait_reg        <= {(NC * NREQ * AGE_W) {1'b0}};
      tokens_reg      <= {(NP * TOKEN_W) {1'b0}};
      bucket_ok_reg   <= {NP{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        grant_valid_reg[c] <= |grant_onehot[c*NREQ+:NREQ];
      end
      grant_req_reg <= grant_req_next;
      rr_above_reg  <= rr_above_next;
      wait_reg      <= wait_next;
      tokens_reg    <= tokens_next;
      bucket_ok_reg <= bucket_ok_next;
    end
    grant_port_reg <= grant_port_next;
  end

  assign grant_valid = grant_valid_reg;
  assign grant_port  = grant_port_reg;
  assign grant_req   = grant_req_reg;

endmodule
