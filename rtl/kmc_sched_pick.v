// Oldest candidate of the highest {capped, urgent} class of one queue.
module kmc_sched_pick #(
    parameter DEPTH = 64
) (
    input  wire [      DEPTH-1:0] candidate,
    input  wire [      DEPTH-1:0] capped,
    input  wire [      DEPTH-1:0] urgent,
    input  wire [DEPTH*DEPTH-1:0] older,
    output wire [      DEPTH-1:0] winner
);

  // CLASS FILTER
  // Only candidates of the highest class present take part in the age
  // compare, so the class never enters the DEPTH x DEPTH matrix.
  wire [DEPTH-1:0] capped_urgent = candidate & capped & urgent;
  wire [DEPTH-1:0] capped_only = candidate & capped & ~urgent;
  wire [DEPTH-1:0] urgent_only = candidate & ~capped & urgent;
  wire [DEPTH-1:0] plain = candidate & ~capped & ~urgent;
  wire [DEPTH-1:0] top = (|capped_urgent) ? capped_urgent :
                         (|capped_only) ? capped_only :
                         (|urgent_only) ? urgent_only : plain;

  // AGE ORDER
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [DEPTH-1:0] SELF = {{(DEPTH - 1) {1'b0}}, 1'b1} << entry;
      assign winner[entry] = top[entry] & ~|(top & older[entry*DEPTH+:DEPTH] & ~SELF);
    end
  endgenerate

endmodule
