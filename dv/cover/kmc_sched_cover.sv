`include "kmc_defs.vh"

module kmc_sched_cover (
    input logic clk,
    input logic rst_n,
    input logic [5:0] wm_high,
    input logic [5:0] wm_low,
    input logic [`KMC_WRQ_IDX_W:0] wrq_count,
    input logic dir_write,
    input logic write_first
);

  logic [`KMC_WRQ_IDX_W:0] count_prev = '0;
  logic dir_prev = 1'b0;
  logic first_prev = 1'b0;
  logic rst_prev = 1'b0;

  always @(posedge clk) begin
    count_prev <= wrq_count;
    dir_prev   <= dir_write;
    first_prev <= write_first;
    rst_prev   <= rst_n;
  end

  wire live = rst_n && rst_prev;

  // WATERMARK CROSSINGS
  high_rising: cover property (@(posedge clk) live && count_prev < wm_high && wrq_count >= wm_high);
  high_falling: cover property (@(posedge clk) live && count_prev >= wm_high && wrq_count < wm_high);
  low_rising: cover property (@(posedge clk) live && count_prev <= wm_low && wrq_count > wm_low);
  low_falling: cover property (@(posedge clk) live && count_prev > wm_low && wrq_count <= wm_low);

  // DIRECTION CHANGES
  turn_to_write: cover property (@(posedge clk) live && !dir_prev && dir_write);
  turn_to_read: cover property (@(posedge clk) live && dir_prev && !dir_write);

  // ORDER OF CAPPED ENTRIES
  writes_first: cover property (@(posedge clk) live && !first_prev && write_first);
  reads_first: cover property (@(posedge clk) live && first_prev && !write_first);

endmodule

bind kmc_sched kmc_sched_cover u_kmc_sched_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .wm_high    (wm_high),
    .wm_low     (wm_low),
    .wrq_count  (wrq_count),
    .dir_write  (dir_write),
    .write_first(write_first)
);
