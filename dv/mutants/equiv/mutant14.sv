// Miter of kmc_arb against mutant 14, a grant request register that resets to ones.
`include "kmc_defs.vh"

module mutant14 #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2
) (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire [              NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg,
    input wire [               NUM_PORTS*NUM_CHANNELS-1:0] rdreq_valid,
    input wire [    NUM_PORTS*NUM_CHANNELS*`KMC_REQ_W-1:0] rdreq_data,
    input wire [               NUM_PORTS*NUM_CHANNELS-1:0] wrreq_valid,
    input wire [    NUM_PORTS*NUM_CHANNELS*`KMC_REQ_W-1:0] wrreq_data,
    input wire [NUM_CHANNELS*(`KMC_RDQ_IDX_W+1)-1:0]       rd_free,
    input wire [NUM_CHANNELS*(`KMC_WRQ_IDX_W+1)-1:0]       wr_free
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam REQ_W = `KMC_REQ_W;

  // BOTH COPIES
  wire [NP*NC-1:0] rdreq_ready_a, rdreq_ready_b;
  wire [NP*NC-1:0] wrreq_ready_a, wrreq_ready_b;
  wire [NC-1:0] grant_valid_a, grant_valid_b;
  wire [NC*`KMC_PORT_W-1:0] grant_port_a, grant_port_b;
  wire [NC*REQ_W-1:0] grant_req_a, grant_req_b;

  kmc_arb #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC)
  ) original (
      .clk        (clk),
      .rst_n      (rst_n),
      .qos_cfg    (qos_cfg),
      .rdreq_valid(rdreq_valid),
      .rdreq_data (rdreq_data),
      .rdreq_ready(rdreq_ready_a),
      .wrreq_valid(wrreq_valid),
      .wrreq_data (wrreq_data),
      .wrreq_ready(wrreq_ready_a),
      .rd_free    (rd_free),
      .wr_free    (wr_free),
      .grant_valid(grant_valid_a),
      .grant_port (grant_port_a),
      .grant_req  (grant_req_a)
  );

  kmc_arb_mutant #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC)
  ) mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .qos_cfg    (qos_cfg),
      .rdreq_valid(rdreq_valid),
      .rdreq_data (rdreq_data),
      .rdreq_ready(rdreq_ready_b),
      .wrreq_valid(wrreq_valid),
      .wrreq_data (wrreq_data),
      .wrreq_ready(wrreq_ready_b),
      .rd_free    (rd_free),
      .wr_free    (wr_free),
      .grant_valid(grant_valid_b),
      .grant_port (grant_port_b),
      .grant_req  (grant_req_b)
  );

  // POWER-UP AND RESET
  reg started = 1'b0;
  reg after_reset = 1'b0;
  always @(posedge clk) begin
    started     <= 1'b1;
    after_reset <= ~rst_n;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
`include "power_up.svh"
    end
  end

  // STATE
  // own check: grant_req_reg
  // The mutated register may differ only in the cycle after a reset edge,
  // and the grant valid register is low in that cycle.
  integer c;
  always @(*) begin
`include "same_state.svh"
    if (!after_reset) assert (original.grant_req_reg == mutant.grant_req_reg);
    if (after_reset) assert (original.grant_valid_reg == {NC{1'b0}});
  end

  // OUTPUTS
  // grant_req is compared only in a channel whose grant_valid is high,
  // because kmc_cmdq takes grant_req only with grant_valid.
  always @(*) begin
    assert (rdreq_ready_a == rdreq_ready_b);
    assert (wrreq_ready_a == wrreq_ready_b);
    assert (grant_valid_a == grant_valid_b);
    assert (grant_port_a == grant_port_b);
    for (c = 0; c < NC; c = c + 1) begin
      if (grant_valid_a[c]) assert (grant_req_a[c*REQ_W+:REQ_W] == grant_req_b[c*REQ_W+:REQ_W]);
    end
  end

endmodule
