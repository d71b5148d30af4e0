`include "kmc_defs.vh"

module kmc_ref_cover (
    input logic clk,
    input logic rst_n,
    input logic gran_ab,
    input logic gran_pb,
    input logic gran_p2b,
    input logic [3:0] postpone,
    input logic [3:0] pullin,
    input logic [`KMC_RANKS-1:0] ref_grant,
    input logic signed [5:0] debt0,
    input logic signed [5:0] debt1
);

  wire signed [5:0] limit_p = $signed({2'b00, postpone});
  wire signed [5:0] limit_l = -$signed({2'b00, pullin});

  // A refresh granted with the rank's debt at the given value
  function automatic logic granted_at(input logic signed [5:0] value);
    granted_at = (ref_grant[0] && debt0 == value) || (ref_grant[1] && debt1 == value);
  endfunction

  // Pull-in reached its limit on a rank
  wire at_pullin_limit = pullin != 0 && (debt0 == limit_l || debt1 == limit_l);

  // ALL-BANK
  ab_debt_zero: cover property (@(posedge clk) rst_n && gran_ab && granted_at(6'sd0));
  ab_debt_p_minus_1: cover property (@(posedge clk) rst_n && gran_ab && postpone != 0 && granted_at(limit_p - 6'sd1));
  ab_debt_p: cover property (@(posedge clk) rst_n && gran_ab && granted_at(limit_p));
  ab_pullin_limit: cover property (@(posedge clk) rst_n && gran_ab && at_pullin_limit);

  // PER-BANK
  pb_debt_zero: cover property (@(posedge clk) rst_n && gran_pb && granted_at(6'sd0));
  pb_debt_p_minus_1: cover property (@(posedge clk) rst_n && gran_pb && postpone != 0 && granted_at(limit_p - 6'sd1));
  pb_debt_p: cover property (@(posedge clk) rst_n && gran_pb && granted_at(limit_p));
  pb_pullin_limit: cover property (@(posedge clk) rst_n && gran_pb && at_pullin_limit);

  // PER-2-BANK
  p2b_debt_zero: cover property (@(posedge clk) rst_n && gran_p2b && granted_at(6'sd0));
  p2b_debt_p_minus_1: cover property (@(posedge clk) rst_n && gran_p2b && postpone != 0 && granted_at(limit_p - 6'sd1));
  p2b_debt_p: cover property (@(posedge clk) rst_n && gran_p2b && granted_at(limit_p));
  p2b_pullin_limit: cover property (@(posedge clk) rst_n && gran_p2b && at_pullin_limit);

endmodule

bind kmc_ref kmc_ref_cover u_kmc_ref_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .gran_ab  (gran_ab),
    .gran_pb  (gran_pb),
    .gran_p2b (gran_p2b),
    .postpone (postpone),
    .pullin   (pullin),
    .ref_grant(ref_grant),
    .debt0    (g_rank[0].debt_reg),
    .debt1    (g_rank[1].debt_reg)
);
