`include "kmc_defs.vh"

module kmc_top_cover #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic [NUM_PORTS-1:0] arvalid,
    input logic [NUM_PORTS-1:0] awvalid,
    input logic [NUM_PORTS-1:0] wvalid,
    input logic [NUM_PORTS-1:0] rvalid,
    input logic [NUM_PORTS-1:0] bvalid,
    input logic [NUM_CHANNELS*`KMC_RANKS-1:0] rank_pending,
    input logic [NUM_CHANNELS*`KMC_RANKS-1:0] rank_sr,
    input logic switch_busy
);

  // State in the last cycle before each reset, kept until the next one.
  // These registers are never reset, because they must see across rst_n.
  logic rst_prev = 1'b0;
  logic traffic_prev = 1'b0;
  logic switch_prev = 1'b0;
  logic sr_prev = 1'b0;
  logic from_traffic = 1'b0;
  logic from_switch = 1'b0;
  logic from_sr = 1'b0;

  wire traffic = |rank_pending || |arvalid || |awvalid || |wvalid || |rvalid || |bvalid;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (rst_n) begin
      traffic_prev <= traffic;
      switch_prev  <= switch_busy;
      sr_prev      <= |rank_sr;
    end
    if (rst_prev && !rst_n) begin
      from_traffic <= traffic_prev;
      from_switch  <= switch_prev;
      from_sr      <= sr_prev;
    end
  end

  wire first_cycle = rst_n && !rst_prev;
  wire access = apb_psel || |arvalid || |awvalid;

  // RESETS FOLLOWED BY AN ACCESS IN THEIR FIRST CYCLE
  reset_in_traffic: cover property (@(posedge clk) first_cycle && from_traffic && access);
  reset_in_switch: cover property (@(posedge clk) first_cycle && from_switch && access);
  reset_in_self_refresh: cover property (@(posedge clk) first_cycle && from_sr && access);

endmodule

bind kmc_top kmc_top_cover #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_kmc_top_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .arvalid     (s_axi_arvalid),
    .awvalid     (s_axi_awvalid),
    .wvalid      (s_axi_wvalid),
    .rvalid      (s_axi_rvalid),
    .bvalid      (s_axi_bvalid),
    .rank_pending(rank_pending),
    .rank_sr     (rank_sr),
    .switch_busy (switch_busy)
);
