`include "kmc_defs.vh"

module kmc_cmdq_cover (
    input logic clk,
    input logic rst_n,
    input logic [`KMC_RDQ_IDX_W:0] rdq_count,
    input logic [`KMC_WRQ_IDX_W:0] wrq_count,
    input logic [`KMC_RDQ_IDX_W:0] rd_free,
    input logic [`KMC_WRQ_IDX_W:0] wr_free,
    input logic wbuf_lost
);

  // Every entry taken, reserved entries included
  read_cam_full: cover property (@(posedge clk) rst_n && rdq_count == `KMC_RDQ_DEPTH);
  write_cam_full: cover property (@(posedge clk) rst_n && wrq_count == `KMC_WRQ_DEPTH);

  // No entry left for the arbiter
  read_cam_closed: cover property (@(posedge clk) rst_n && rd_free == 0);
  write_cam_closed: cover property (@(posedge clk) rst_n && wr_free == 0);

  // A merge whose target was picked in G + 1
  merge_race_lost: cover property (@(posedge clk) rst_n && wbuf_lost);

endmodule

bind kmc_cmdq kmc_cmdq_cover u_kmc_cmdq_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .rdq_count(rdq_count),
    .wrq_count(wrq_count),
    .rd_free  (rd_free),
    .wr_free  (wr_free),
    .wbuf_lost(wbuf_lost)
);
