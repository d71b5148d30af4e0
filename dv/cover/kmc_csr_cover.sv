`include "kmc_defs.vh"

module kmc_csr_cover (
    input logic clk,
    input logic rst_n,
    input logic access,
    input logic write,
    input logic listed,
    input logic read_only,
    input logic locked,
    input logic in_map,
    input logic in_timing_set,
    input logic in_store
);

  wire refused_write = rst_n && access && write && listed && locked;

  // PSLVERR CASES
  unlisted_offset: cover property (@(posedge clk) rst_n && access && !listed);
  read_only_write: cover property (@(posedge clk) rst_n && access && write && listed && read_only);
  active_timing_set_write: cover property (@(posedge clk) refused_write && in_timing_set);
  map_write_after_init: cover property (@(posedge clk) refused_write && in_map);
  store_write_while_busy: cover property (@(posedge clk) refused_write && in_store);

endmodule

bind kmc_csr_apb kmc_csr_cover u_kmc_csr_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .access       (access_reg),
    .write        (write_reg),
    .listed       (reg_listed),
    .read_only    (reg_read_only),
    .locked       (reg_locked),
    .in_map       (in_map_block),
    .in_timing_set(in_tset_block),
    .in_store     (in_store_block)
);
