// Occupancy counts and arbiter credits of one command queue.
`include "kmc_defs.vh"

module kmc_cmdq_count #(
    parameter ECC_PRESENT = 1
) (
    input wire clk,
    input wire rst_n,

    // READ EVENTS
    input wire                      rd_insert,
    input wire                      rd_insert_port,
    input wire                      rd_insert_fill,
    input wire                      rd_pick_free,
    input wire [`KMC_RDQ_IDX_W-1:0] rd_pick_index,
    input wire                      rd_fwd_free,
    input wire [`KMC_RDQ_IDX_W-1:0] rd_fwd_index,

    // WRITE EVENTS
    input wire                      wr_grant,
    input wire                      wr_merge_commit,
    input wire                      wr_int_open,
    input wire                      wr_alloc,
    input wire                      wr_retire,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_retire_slot,
    input wire                      wr_done_free,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    input wire                      wr_hold_free,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_hold_slot,

    // COUNTS
    output reg [`KMC_RDQ_IDX_W:0] rd_free_reg,
    output reg [`KMC_WRQ_IDX_W:0] wr_free_reg,
    output reg [`KMC_RDQ_IDX_W:0] rd_count_reg,
    output reg [`KMC_WRQ_IDX_W:0] wr_count_reg
);

  localparam RI = `KMC_RDQ_IDX_W;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam RESERVED = (ECC_PRESENT != 0) ? `KMC_ECC_RESERVED : 0;
  localparam RD_OPEN = `KMC_RDQ_DEPTH - RESERVED;
  localparam WR_OPEN = `KMC_WRQ_DEPTH - RESERVED;

  // OPEN ENTRIES
  wire rd_pick_open = {1'b0, rd_pick_index} < RD_OPEN[RI:0];
  wire rd_fwd_open = {1'b0, rd_fwd_index} < RD_OPEN[RI:0];
  wire wr_done_open = {1'b0, wr_done_slot} < WR_OPEN[WI:0];
  wire wr_retire_open = {1'b0, wr_retire_slot} < WR_OPEN[WI:0];
  wire wr_hold_open = {1'b0, wr_hold_slot} < WR_OPEN[WI:0];

  // READ COUNTS
  wire [RI:0] rd_free_next = rd_free_reg - {{RI{1'b0}}, rd_insert_port} +
      {{RI{1'b0}}, rd_pick_free & rd_pick_open} + {{RI{1'b0}}, rd_fwd_free & rd_fwd_open};
  wire [RI:0] rd_count_next = rd_count_reg + {{RI{1'b0}}, rd_insert} + {{RI{1'b0}}, rd_insert_fill} -
      {{RI{1'b0}}, rd_pick_free} - {{RI{1'b0}}, rd_fwd_free};

  // WRITE COUNTS
  // A granted write holds a credit from G even when it merges, and gives it
  // back once the merge is confirmed in G + 1.
  wire [WI:0] wr_free_next = wr_free_reg - {{WI{1'b0}}, wr_grant} + {{WI{1'b0}}, wr_merge_commit} -
      {{WI{1'b0}}, wr_int_open} + {{WI{1'b0}}, wr_retire & wr_retire_open} +
      {{WI{1'b0}}, wr_done_free & wr_done_open} + {{WI{1'b0}}, wr_hold_free & wr_hold_open};

  // The write allocation is settled by the line compare of the insert, late
  // in the cycle, so both counts are formed first and it only selects one.
  wire [WI:0] wr_count_left = wr_count_reg - {{WI{1'b0}}, wr_done_free} - {{WI{1'b0}}, wr_hold_free} -
      {{WI{1'b0}}, wr_retire};
  wire [WI:0] wr_count_more = wr_count_left + {{WI{1'b0}}, 1'b1};
  wire [WI:0] wr_count_next = wr_alloc ? wr_count_more : wr_count_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_free_reg  <= RD_OPEN[RI:0];
      wr_free_reg  <= WR_OPEN[WI:0];
      rd_count_reg <= {(RI + 1) {1'b0}};
      wr_count_reg <= {(WI + 1) {1'b0}};
    end else begin
      rd_free_reg  <= rd_free_next;
      wr_free_reg  <= wr_free_next;
      rd_count_reg <= rd_count_next;
      wr_count_reg <= wr_count_next;
    end
  end

endmodule
