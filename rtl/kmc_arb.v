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
  localparam AT_URGENT = 3;  // bit of a requester's one-hot level
  localparam AT_HIGH = 2;
  localparam AT_MID = 1;
  localparam AT_LOW = 0;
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
  reg  [       NC*NREQ-1:0] aged_reg;  // head has waited the age limit of the previous cycle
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
  // The free counts are only compared with zero and one, so each credit is
  // a small OR tree beside the level decode.
  reg [NC-1:0] rd_credit;
  reg [NC-1:0] wr_credit;
  always @(*) begin : b_credit
    integer c;
    reg read_in_flight;
    for (c = 0; c < NC; c = c + 1) begin
      read_in_flight = grant_valid_reg[c] & ~grant_req_reg[c*REQ_W+`KMC_REQ_WRITE];
      rd_credit[c] = read_in_flight ? (|rd_free[c*RDF_W+1+:RDF_W-1]) : (|rd_free[c*RDF_W+:RDF_W]);
      // The write-data path of a channel is busy for two cycles per line
      wr_credit[c] = (|wr_free[c*WRF_W+:WRF_W]) &
                ~(grant_valid_reg[c] & grant_req_reg[c*REQ_W+`KMC_REQ_WRITE]);
    end
  end

  // REQUEST LEVELS
  // Each requester gets a one-hot level, so the four levels are searched side
  // by side rather than one after the other.
  reg [NC*NREQ-1:0] req_valid;
  reg [NC*NREQ-1:0] req_eligible;
  reg [NC*NREQ*LEVELS-1:0] req_at_level;  // bit (r * LEVELS + level)
  reg [NC*NREQ*REQ_W-1:0] req_data;
  always @(*) begin : b_levels
    integer c;
    integer w;
    integer p;
    integer r;
    reg [REQ_W-1:0] data;
    reg [MODE_W-1:0] mode;
    reg is_hi;
    reg is_mid;
    reg aged;
    reg demoted;
    reg urgent;
    for (c = 0; c < NC; c = c + 1) begin
      for (w = 0; w < 2; w = w + 1) begin
        for (p = 0; p < NP; p = p + 1) begin
          r = c * NREQ + w * NP + p;
          mode = cfg_mode[p*MODE_W+:MODE_W];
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

          is_hi = data[`KMC_REQ_QOS] >= cfg_hi_min[p*`KMC_QOS_W+:`KMC_QOS_W];
          is_mid = data[`KMC_REQ_QOS] >= cfg_mid_min[p*`KMC_QOS_W+:`KMC_QOS_W];
          aged = aged_reg[r];
          demoted = (mode == `KMC_QOS_MODE_DEMOTE) & ~bucket_ok_reg[p];
          urgent = data[`KMC_REQ_URGENT];

          // An aged request moves up one class, but never above high
          req_at_level[r*LEVELS+AT_URGENT] = ~demoted & urgent;
          req_at_level[r*LEVELS+AT_HIGH] = ~demoted & ~urgent & (is_hi | (is_mid & aged));
          req_at_level[r*LEVELS+AT_MID] = ~demoted & ~urgent & ~is_hi & (is_mid ^ aged);
          req_at_level[r*LEVELS+AT_LOW] = demoted | (~urgent & ~is_mid & ~aged);

          req_eligible[r] = rst_n & req_valid[r] & ~((mode == `KMC_QOS_MODE_THROTTLE) & ~bucket_ok_reg[p]);
        end
      end
    end
  end

  // ROUND ROBIN WITHIN THE TOP LEVEL
  // Every level makes its own round-robin pick, and the highest level with
  // an eligible requester selects one of them. The pick is made for reads
  // and writes together, reads alone and writes alone, and the channel's
  // credits choose among the three at the end, to keep the free counts off
  // the long path to the ready outputs.
  localparam VARIANTS = 3;
  localparam BOTH_KINDS = 0;
  localparam READS_ONLY = 1;
  localparam WRITES_ONLY = 2;

  reg [   NC*NREQ-1:0] grant_onehot;
  reg [NC*LEVEL_W-1:0] grant_level;
  always @(*) begin : b_pick
    integer c;
    integer r;
    integer level;
    integer variant;
    reg [NREQ-1:0] at_level;
    reg [NREQ-1:0] after_last;
    reg [NREQ-1:0] lower_after;
    reg [NREQ-1:0] lower_any;
    reg [NREQ-1:0] below;
    reg [NREQ-1:0] kind_mask;
    reg [NREQ-1:0] level_pick[0:LEVELS-1];
    reg [LEVELS-1:0] level_any;
    reg [LEVELS-1:0] level_top;
    reg [NREQ-1:0] variant_pick[0:VARIANTS-1];
    reg [LEVEL_W-1:0] variant_level[0:VARIANTS-1];
    for (c = 0; c < NC; c = c + 1) begin
      for (variant = 0; variant < VARIANTS; variant = variant + 1) begin
        kind_mask = {{NP{variant != READS_ONLY}}, {NP{variant != WRITES_ONLY}}};
        for (level = 0; level < LEVELS; level = level + 1) begin
          for (r = 0; r < NREQ; r = r + 1) begin
            at_level[r] = req_eligible[c*NREQ+r] & kind_mask[r] & req_at_level[(c*NREQ+r)*LEVELS+level];
          end
          after_last  = at_level & rr_above_reg[(c*LEVELS+level)*NREQ+:NREQ];
          lower_after = {NREQ{1'b0}};
          lower_any   = {NREQ{1'b0}};
          for (r = 1; r < NREQ; r = r + 1) begin
            below = ({{(NREQ - 1) {1'b0}}, 1'b1} << r) - 1'b1;
            lower_after[r] = |(after_last & below);
            lower_any[r] = |(at_level & below);
          end
          level_pick[level] = (|after_last) ? (after_last & ~lower_after) : (at_level & ~lower_any);
          level_any[level] = |at_level;
        end

        for (level = 0; level < LEVELS; level = level + 1) begin
          level_top[level] = level_any[level];
          for (r = level + 1; r < LEVELS; r = r + 1) begin
            level_top[level] = level_top[level] & ~level_any[r];
          end
        end

        variant_pick[variant]  = {NREQ{1'b0}};
        variant_level[variant] = {LEVEL_W{1'b0}};
        for (level = 0; level < LEVELS; level = level + 1) begin
          variant_pick[variant] = variant_pick[variant] | ({NREQ{level_top[level]}} & level_pick[level]);
          variant_level[variant] = variant_level[variant] | ({LEVEL_W{level_top[level]}} & level[LEVEL_W-1:0]);
        end
      end

      if (rd_credit[c] && wr_credit[c]) begin
        grant_onehot[c*NREQ+:NREQ] = variant_pick[BOTH_KINDS];
        grant_level[c*LEVEL_W+:LEVEL_W] = variant_level[BOTH_KINDS];
      end else if (rd_credit[c]) begin
        grant_onehot[c*NREQ+:NREQ] = variant_pick[READS_ONLY];
        grant_level[c*LEVEL_W+:LEVEL_W] = variant_level[READS_ONLY];
      end else if (wr_credit[c]) begin
        grant_onehot[c*NREQ+:NREQ] = variant_pick[WRITES_ONLY];
        grant_level[c*LEVEL_W+:LEVEL_W] = variant_level[WRITES_ONLY];
      end else begin
        grant_onehot[c*NREQ+:NREQ] = {NREQ{1'b0}};
        grant_level[c*LEVEL_W+:LEVEL_W] = {LEVEL_W{1'b0}};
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
  // The age compare is registered, so a head counts as aged against the
  // limit of the previous cycle. This keeps the limit and the counter off
  // the path from the FIFO heads to the ready outputs.
  reg [NC*NREQ*AGE_W-1:0] wait_next;
  reg [      NC*NREQ-1:0] aged_next;
  always @(*) begin : b_wait
    integer r;
    reg [AGE_W-1:0] counted;
    reg [AGE_W-1:0] age_limit;
    for (r = 0; r < NC * NREQ; r = r + 1) begin
      counted   = wait_reg[r*AGE_W+:AGE_W] + {{(AGE_W - 1) {1'b0}}, ~&wait_reg[r*AGE_W+:AGE_W]};
      age_limit = cfg_age_limit[(r%NREQ%NP)*AGE_W+:AGE_W];
      if (req_valid[r] && !grant_onehot[r]) begin
        wait_next[r*AGE_W+:AGE_W] = counted;
        aged_next[r] = (|age_limit) & (counted >= age_limit);
      end else begin
        wait_next[r*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        aged_next[r] = 1'b0;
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
      aged_reg        <= {(NC * NREQ) {1'b0}};
      tokens_reg      <= {(NP * TOKEN_W) {1'b0}};
      bucket_ok_reg   <= {NP{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        grant_valid_reg[c] <= |grant_onehot[c*NREQ+:NREQ];
      end
      grant_req_reg <= grant_req_next;
      rr_above_reg  <= rr_above_next;
      wait_reg      <= wait_next;
      aged_reg      <= aged_next;
      tokens_reg    <= tokens_next;
      bucket_ok_reg <= bucket_ok_next;
    end
    grant_port_reg <= grant_port_next;
  end

  assign grant_valid = grant_valid_reg;
  assign grant_port  = grant_port_reg;
  assign grant_req   = grant_req_reg;

endmodule
