// Precharge picks for row misses and for banks left idle.
`include "kmc_defs.vh"

module kmc_sched_close (
    input wire clk,
    input wire rst_n,

    input wire [                     15:0] idle_close,
    input wire                             traffic_hold,
    input wire                             dir_write,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_busy,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_busy,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_busy,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] hit_pending,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_mask,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] mrr_block,

    output wire                               miss_any,
    output reg  [`KMC_RANK_W+`KMC_BANK_W-1:0] miss_index,
    output wire                               idle_any,
    output reg  [`KMC_RANK_W+`KMC_BANK_W-1:0] idle_index
);

  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam INDEX_W = `KMC_RANK_W + `KMC_BANK_W;
  localparam IDLE_W = 16;

  reg [NB*IDLE_W-1:0] idle_count_reg;

  // ROW MISSES AND IDLE BANKS
  wire [NB-1:0] miss_pre = bank_open & bank_busy & ~hit_pending & pre_ok & ~bank_mask & ~mrr_block &
        {NB{~traffic_hold}};
  wire [NB-1:0] idle_expired;
  wire [NB-1:0] idle_pre = idle_expired & pre_ok & ~bank_mask & ~mrr_block & {NB{~traffic_hold}};
  wire [IDLE_W-1:0] idle_count_next[0:NB-1];

  genvar b;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_idle
      wire idle_now = bank_open[b] & ~bank_busy[b];
      wire [IDLE_W-1:0] count = idle_count_reg[b*IDLE_W+:IDLE_W];
      assign idle_count_next[b] = ~idle_now ? idle_close :
                (count == {IDLE_W{1'b0}}) ? count : count - 1'b1;
      assign idle_expired[b] = idle_now & (count == {IDLE_W{1'b0}}) & (idle_close != {IDLE_W{1'b0}});
    end
  endgenerate

  // Misses of the current direction are closed first. Banks opened by ACTs
  // of the other direction would otherwise take every PRE slot by their
  // lower index.
  wire [NB-1:0] miss_pre_dir = miss_pre & (dir_write ? wr_busy : rd_busy);
  wire [NB-1:0] miss_pick = (|miss_pre_dir) ? miss_pre_dir : miss_pre;
  integer bank_loop;

  always @* begin
    miss_index = {INDEX_W{1'b0}};
    idle_index = {INDEX_W{1'b0}};
    for (bank_loop = NB - 1; bank_loop >= 0; bank_loop = bank_loop - 1) begin
      if (miss_pick[bank_loop]) miss_index = bank_loop[INDEX_W-1:0];
      if (idle_pre[bank_loop]) idle_index = bank_loop[INDEX_W-1:0];
    end
  end

  assign miss_any = |miss_pre;
  assign idle_any = |idle_pre;

  // IDLE COUNTERS
  integer idle_loop;
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_count_reg <= {(NB * IDLE_W) {1'b0}};
    end else begin
      for (idle_loop = 0; idle_loop < NB; idle_loop = idle_loop + 1) begin
        idle_count_reg[idle_loop*IDLE_W+:IDLE_W] <= idle_count_next[idle_loop];
      end
    end
  end

endmodule
