`include "kmc_defs.vh"

module kmc_dp_cover (
    input logic clk,
    input logic rst_n,
    input logic fwd_return,
    input logic fwd_poison,
    input logic rmw_done_valid,
    input logic rmw_done_poison
);

  // POISON SEEN AT THE PORTS
  read_forward_poisoned: cover property (@(posedge clk) rst_n && fwd_return && fwd_poison);
  partial_write_poisoned: cover property (@(posedge clk) rst_n && rmw_done_valid && rmw_done_poison);

endmodule

bind kmc_dp kmc_dp_cover u_kmc_dp_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .fwd_return     (u_read.ret_from_hold | u_read.ret_from_flight),
    .fwd_poison     (fwd_poison),
    .rmw_done_valid (rmw_done_valid),
    .rmw_done_poison(rmw_done_poison)
);
