`include "kmc_defs.vh"

module kmc_arb_chk #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2,
    parameter TOKEN_W      = 24,
    parameter BURST_W      = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS*NUM_CHANNELS-1:0] rdreq_valid,
    input logic [NUM_PORTS*NUM_CHANNELS-1:0] rdreq_ready,
    input logic [NUM_PORTS*NUM_CHANNELS-1:0] wrreq_valid,
    input logic [NUM_PORTS*NUM_CHANNELS-1:0] wrreq_ready,
    input logic [NUM_CHANNELS*(`KMC_RDQ_IDX_W+1)-1:0] rd_free,
    input logic [NUM_CHANNELS*(`KMC_WRQ_IDX_W+1)-1:0] wr_free,
    input logic [NUM_CHANNELS-1:0] grant_valid,
    input logic [NUM_CHANNELS*`KMC_PORT_W-1:0] grant_port,
    input logic [NUM_CHANNELS*`KMC_REQ_W-1:0] grant_req,
    input logic [NUM_PORTS*2-1:0] cfg_mode,
    input logic [NUM_PORTS*BURST_W-1:0] cfg_burst,
    input logic [NUM_PORTS-1:0] bucket_ok_reg,
    input logic [NUM_PORTS*TOKEN_W-1:0] tokens_reg
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam RDF_W = `KMC_RDQ_IDX_W + 1;
  localparam WRF_W = `KMC_WRQ_IDX_W + 1;
  localparam TOKEN_FRAC = 10;

  // HISTORY
  logic [NC-1:0] granted_last;
  logic [NC*`KMC_PORT_W-1:0] port_last;
  logic [NC-1:0] write_last;
  logic [NP*BURST_W-1:0] burst_last;
  always_ff @(posedge clk) begin
    burst_last <= cfg_burst;
    for (int c = 0; c < NC; c++) begin
      granted_last[c] <= rst_n && (|ready_of(c));
      write_last[c] <= rst_n && (|(ready_of(c) >> NP));
      port_last[c*`KMC_PORT_W+:`KMC_PORT_W] <= winner_port(c);
    end
  end

  function automatic logic [2*NP-1:0] ready_of(int c);
    logic [2*NP-1:0] ready;
    for (int p = 0; p < NP; p++) begin
      ready[p] = rdreq_ready[p*NC+c];
      ready[NP+p] = wrreq_ready[p*NC+c];
    end
    return ready;
  endfunction

  function automatic logic [`KMC_PORT_W-1:0] winner_port(int c);
    for (int p = 0; p < NP; p++) begin
      if (rdreq_ready[p*NC+c] || wrreq_ready[p*NC+c]) return p[`KMC_PORT_W-1:0];
    end
    return '0;
  endfunction

  // PROPERTIES
  logic one_grant_per_channel;
  logic ready_with_valid;
  logic grant_registered;
  logic writes_spaced;
  logic credits_kept;
  logic throttle_kept;
  logic bucket_bounded;

  always_comb begin
    one_grant_per_channel = 1'b1;
    grant_registered = 1'b1;
    writes_spaced = 1'b1;
    credits_kept = 1'b1;
    for (int c = 0; c < NC; c++) begin
      logic gr;
      logic gw;
      logic [2*NP-1:0] ready;
      ready = ready_of(c);
      if ($countones(ready_of(c)) > 1) one_grant_per_channel = 1'b0;
      if (grant_valid[c] != granted_last[c] ||
                (granted_last[c] && (grant_port[c*`KMC_PORT_W+:`KMC_PORT_W] != port_last[c*`KMC_PORT_W+:`KMC_PORT_W] ||
                                     grant_req[c*`KMC_REQ_W+`KMC_REQ_WRITE] != write_last[c]))) begin
        grant_registered = 1'b0;
      end
      gw = grant_valid[c] && grant_req[c*`KMC_REQ_W+`KMC_REQ_WRITE];
      gr = grant_valid[c] && !grant_req[c*`KMC_REQ_W+`KMC_REQ_WRITE];
      if (gw && (|(ready_of(c) >> NP))) writes_spaced = 1'b0;
      if ((|ready[NP-1:0]) && rd_free[c*RDF_W+:RDF_W] <= (gr ? 1 : 0)) credits_kept = 1'b0;
      if ((|(ready_of(c) >> NP)) && wr_free[c*WRF_W+:WRF_W] == 0) credits_kept = 1'b0;
    end
    ready_with_valid = ((rdreq_ready & ~rdreq_valid) == '0) && ((wrreq_ready & ~wrreq_valid) == '0);
    throttle_kept = 1'b1;
    bucket_bounded = 1'b1;
    for (int p = 0; p < NP; p++) begin
      int tokens;
      int limit;
      tokens = int'($signed(tokens_reg[p*TOKEN_W+:TOKEN_W]));
      limit  = int'(burst_last[p*BURST_W+:BURST_W]) << TOKEN_FRAC;
      if (cfg_mode[p*2+:2] == `KMC_QOS_MODE_THROTTLE && !bucket_ok_reg[p]) begin
        for (int c = 0; c < NC; c++) begin
          if (rdreq_ready[p*NC+c] || wrreq_ready[p*NC+c]) throttle_kept = 1'b0;
        end
      end
      if (tokens > limit || tokens < -(NC << TOKEN_FRAC)) bucket_bounded = 1'b0;
      if (bucket_ok_reg[p] != (tokens >= (1 << TOKEN_FRAC))) bucket_bounded = 1'b0;
    end
  end

  // CONCURRENT FORM
  a_one_grant_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) one_grant_per_channel);
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ready_with_valid);
  a_grant_registered :
  assert property (@(posedge clk) disable iff (!rst_n) grant_registered);
  a_writes_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) writes_spaced);
  a_credits_kept :
  assert property (@(posedge clk) disable iff (!rst_n) credits_kept);
  a_throttle_kept :
  assert property (@(posedge clk) disable iff (!rst_n) throttle_kept);
  a_bucket_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) bucket_bounded);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> (rdreq_ready == '0 && wrreq_ready == '0));

  // IMMEDIATE FORM FOR SBY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_one_grant_per_channel : assert (one_grant_per_channel);
      f_ready_with_valid : assert (ready_with_valid);
      f_grant_registered : assert (grant_registered);
      f_writes_spaced : assert (writes_spaced);
      f_credits_kept : assert (credits_kept);
      f_throttle_kept : assert (throttle_kept);
      f_bucket_bounded : assert (bucket_bounded);
    end else begin
      f_no_ready_in_reset : assert (rdreq_ready == '0 && wrreq_ready == '0);
    end
  end

endmodule

bind kmc_arb kmc_arb_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .TOKEN_W     (TOKEN_W),
    .BURST_W     (BURST_W)
) u_kmc_arb_chk (.*);
