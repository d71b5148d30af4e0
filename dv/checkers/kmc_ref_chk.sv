`include "kmc_defs.vh"

module kmc_ref_chk (
    input logic clk,
    input logic rst_n,
    input logic [`KMC_REFCFG_W-1:0] ref_cfg,
    input logic [`KMC_TSET_W-1:0] timing_active,
    input logic [`KMC_RANKS-1:0] freeze,
    input logic [`KMC_RANKS-1:0] ref_req,
    input logic [`KMC_RANKS-1:0] ref_urgent,
    input logic [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    input logic [`KMC_RANKS-1:0] ref_grant,
    input logic mrr_req,
    input logic mrr_grant,
    input logic signed [5:0] debt0,
    input logic signed [5:0] debt1
);

  // Grants come within a few cycles of urgency, far less than an interval
  localparam DEBT_SLACK = 4;

  wire [3:0] postpone = ref_cfg[`KMC_REF_POSTPONE];
  wire [3:0] pullin = ref_cfg[`KMC_REF_PULLIN];
  wire p2b = timing_active[`KMC_T_REFGRAN] == `KMC_REFGRAN_P2B;

  logic [`KMC_RANKS-1:0] req_last;
  logic [`KMC_RANKS-1:0] grant_last;
  logic mrr_req_last;
  logic [3:0] pullin_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_last <= '0;
      grant_last <= '0;
      mrr_req_last <= 1'b0;
    end else begin
      req_last <= ref_req;
      grant_last <= ref_grant;
      mrr_req_last <= mrr_req;
    end
    pullin_last <= pullin;
  end

  // PROPERTIES
  wire grant_requested = (ref_grant & ~req_last) == '0;
  wire grant_spaced = (ref_grant & grant_last) == '0;
  wire grant_not_frozen = (ref_grant & freeze) == '0;
  wire quiet_after_grant = (grant_last & ref_req) == '0;
  wire urgent_requested = (ref_urgent & ~ref_req) == '0;
  wire mrr_grant_requested = !mrr_grant || mrr_req_last;
  wire pair_in_range = !p2b || ((ref_req[0] == 1'b0 || ref_bank[3] == 1'b0) &&
        (ref_req[1] == 1'b0 || ref_bank[7] == 1'b0));
  // The floor may be crossed only right after L was lowered
  wire debt_floor = pullin != pullin_last || ($signed(
      {debt0[5], debt0}
  ) >= -$signed(
      {3'b000, pullin}
  ) && $signed(
      {debt1[5], debt1}
  ) >= -$signed(
      {3'b000, pullin}
  ));
  wire debt_ceiling = $signed(
      {debt0[5], debt0}
  ) <= $signed(
      {3'b000, postpone}
  ) + DEBT_SLACK && $signed(
      {debt1[5], debt1}
  ) <= $signed(
      {3'b000, postpone}
  ) + DEBT_SLACK;

  // Concurrent form
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_requested);
  a_grant_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) grant_spaced);
  a_grant_not_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) grant_not_frozen);
  a_urgent_requested :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_requested);
  a_mrr_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) mrr_grant_requested);
  a_pair_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pair_in_range);
  a_debt_floor :
  assert property (@(posedge clk) disable iff (!rst_n) debt_floor);
  a_debt_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) debt_ceiling);
  a_quiet_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_after_grant);

  // Immediate form for formal
  always @(posedge clk) begin
    if (rst_n) begin
      f_grant_requested : assert (grant_requested);
      f_grant_spaced : assert (grant_spaced);
      f_grant_not_frozen : assert (grant_not_frozen);
      f_urgent_requested : assert (urgent_requested);
      f_mrr_grant_requested : assert (mrr_grant_requested);
      f_pair_in_range : assert (pair_in_range);
      f_debt_floor : assert (debt_floor);
      f_debt_ceiling : assert (debt_ceiling);
      f_quiet_after_grant : assert (quiet_after_grant);
    end
  end

endmodule

bind kmc_ref kmc_ref_chk u_kmc_ref_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ref_cfg      (ref_cfg),
    .timing_active(timing_active),
    .freeze       (freeze),
    .ref_req      (ref_req),
    .ref_urgent   (ref_urgent),
    .ref_bank     (ref_bank),
    .ref_grant    (ref_grant),
    .mrr_req      (mrr_req),
    .mrr_grant    (mrr_grant),
    .debt0        (g_rank[0].debt_reg),
    .debt1        (g_rank[1].debt_reg)
);
