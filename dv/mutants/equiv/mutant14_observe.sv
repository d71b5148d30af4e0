// Granted request of each channel as the command queue takes it, zero without a grant.
`include "kmc_defs.vh"

module mutant14_observe #(
    parameter NUM_CHANNELS = 2
) (
    input  wire [           NUM_CHANNELS-1:0] valid,
    input  wire [NUM_CHANNELS*`KMC_REQ_W-1:0] request,
    output wire [NUM_CHANNELS*`KMC_REQ_W-1:0] request_seen
);

  localparam REQ_W = `KMC_REQ_W;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      assign request_seen[channel*REQ_W+:REQ_W] = valid[channel] ? request[channel*REQ_W+:REQ_W] : {REQ_W{1'b0}};
    end
  endgenerate

endmodule

bind kmc_arb mutant14_observe #(
    .NUM_CHANNELS(NUM_CHANNELS)
) observe (
    .valid       (grant_valid),
    .request     (grant_req),
    .request_seen()
);
