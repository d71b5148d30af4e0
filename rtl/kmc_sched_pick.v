// Candidate of one queue pick that no other candidate beats.
module kmc_sched_pick #(
    parameter DEPTH = 64
) (
    input  wire [      DEPTH-1:0] candidate,
    input  wire [DEPTH*DEPTH-1:0] beats,
    output wire [      DEPTH-1:0] winner
);

  // The order between entries is known before the candidates, so the
  // candidates enter only the final AND-OR of each entry.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [DEPTH-1:0] SELF = {{(DEPTH - 1) {1'b0}}, 1'b1} << entry;
      assign winner[entry] = candidate[entry] & ~|(candidate & beats[entry*DEPTH+:DEPTH] & ~SELF);
    end
  endgenerate

endmodule
