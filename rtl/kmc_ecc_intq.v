// Internal request and read-modify-write queues of the check-byte cache.
`include "kmc_defs.vh"

module kmc_ecc_intq #(
    parameter CIDX_W     = 5,
    parameter INTQ_PTR_W = 3,
    parameter RMWQ_PTR_W = 2,
    parameter WBQ_PTR_W  = 2
) (
    input wire clk,
    input wire rst_n,
    input wire ecc_on,

    // LOOKUP OF THE GRANT OR THE SCRUBBER
    input wire                      fill_new,
    input wire                      fill_taken,
    input wire                      grant_read,
    input wire [`KMC_ECC_TAG_W-1:0] req_tag,
    input wire [        CIDX_W-1:0] use_index,

    // READ-MODIFY-WRITE REQUESTS
    input  wire                      rmw_req_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] rmw_req_slot,
    input  wire [        CIDX_W-1:0] rmw_req_index,
    input  wire [   `KMC_LINE_W-1:0] rmw_req_line,
    input  wire                      rmw_done_valid,
    output wire [        CIDX_W-1:0] rmw_cidx,
    output wire [`KMC_ECC_SUB_W-1:0] rmw_sub,
    input  wire                      rmw_need_fill,
    output wire                      rmw_fill_push,
    output wire                      rmw_push,

    // SCRUBBER
    input  wire                      scrub_wb_valid,
    input  wire [   `KMC_LINE_W-1:0] scrub_wb_line,
    input  wire [        CIDX_W-1:0] scrub_wb_index,
    output wire                      scrub_wb_push,
    input  wire                      scrub_read_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] scrub_read_slot,
    input  wire [        CIDX_W-1:0] scrub_read_index,
    input  wire [   `KMC_LINE_W-1:0] scrub_read_line,

    // WRITE-BACK LAUNCH
    input  wire                      clean_valid,
    input  wire [        CIDX_W-1:0] clean_index,
    input  wire [`KMC_ECC_TAG_W-1:0] clean_tag,
    input  wire                      clean_touched,
    input  wire                      wb_read_done,
    output wire                      wb_launch,

    // QUEUE HEAD
    input  wire [    (1<<CIDX_W)-1:0] fill_queued,
    output wire                       int_valid,
    output wire [     `KMC_REQ_W-1:0] int_req,
    output wire [`KMC_INT_KIND_W-1:0] int_kind,
    output wire                       int_wait,
    output wire [ `KMC_WRQ_IDX_W-1:0] int_target,
    input  wire                       int_ready,
    output wire                       head_pop_wb,
    output wire                       head_pop_scrub_wb,
    output wire                       head_pop_rmw,
    output wire [         CIDX_W-1:0] head_cidx,
    output wire [ `KMC_WRQ_IDX_W-1:0] head_slot,

    // OCCUPANCY
    output wire [INTQ_PTR_W:0] intq_count,
    output wire [RMWQ_PTR_W:0] rmwq_count
);

  localparam LINE_W = `KMC_LINE_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam GROUP_W = `KMC_ECC_GROUP_W;
  localparam TAG_W = `KMC_ECC_TAG_W;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam KIND_W = `KMC_INT_KIND_W;
  localparam INTQ_DEPTH = 1 << INTQ_PTR_W;
  localparam INTQ_W = KIND_W + LINE_W + CIDX_W + SLOT_W;
  localparam RMWQ_DEPTH = 1 << RMWQ_PTR_W;
  localparam RMWQ_W = SLOT_W + CIDX_W + LINE_W;
  localparam RMW_LIMIT = 4;  // read-modify-writes between queue and merge
  localparam RMW_FLIGHT_W = 3;
  localparam WB_LIMIT = 1 << WBQ_PTR_W;  // write-backs between launch and their last RAM read
  localparam WB_COUNT_W = WBQ_PTR_W + 1;
  localparam [KIND_W-1:0] KIND_WRITE_BACK = 2'd0;
  localparam [KIND_W-1:0] KIND_SCRUB_WB = 2'd1;  // write entry filled by a scrub read
  localparam [KIND_W-1:0] KIND_FILL = 2'd2;
  localparam [KIND_W-1:0] KIND_RMW = 2'd3;

  // A check-byte line sits at line column {CHECK_LCOL_HIGH, group}
  localparam [LCOL_W-1:0] CHECK_LCOL = `KMC_ECC_LCOL_FIRST;
  localparam [LCOL_W-GROUP_W-1:0] CHECK_LCOL_HIGH = CHECK_LCOL[LCOL_W-1:GROUP_W];

  // CHECK-BYTE LINE ENTRY
  function [INTQ_W-1:0] check_entry;
    input [KIND_W-1:0] kind;
    input [TAG_W-1:0] tag;
    input [CIDX_W-1:0] index;
    begin
      check_entry = {
        kind, tag[TAG_W-1:GROUP_W], CHECK_LCOL_HIGH, tag[GROUP_W-1:0], index, {SLOT_W{1'b0}}
      };
    end
  endfunction

  // A fill the queue did not take beside its read goes through the queue
  wire fill_push = fill_new & ~fill_taken;

  // INTERNAL REQUEST QUEUE
  // Fills and write-backs leave in the order they were made, so a fill of
  // a line never passes the write-back of the same line.
  reg [INTQ_W-1:0] intq_reg[0:INTQ_DEPTH-1];  // masked by intq_empty
  wire [INTQ_PTR_W-1:0] intq_wr_addr;
  wire [INTQ_PTR_W-1:0] intq_rd_addr;
  wire intq_empty;
  wire [INTQ_W-1:0] intq_head = intq_reg[intq_rd_addr];
  wire [KIND_W-1:0] head_kind = intq_head[INTQ_W-1-:KIND_W];
  wire head_write = (head_kind == KIND_WRITE_BACK) | (head_kind == KIND_SCRUB_WB);
  wire head_clean = head_kind == KIND_WRITE_BACK;
  wire [LINE_W-1:0] head_line = intq_head[CIDX_W+SLOT_W+:LINE_W];
  wire intq_pop = int_valid & int_ready;

  assign head_cidx = intq_head[SLOT_W+:CIDX_W];
  assign head_slot = intq_head[SLOT_W-1:0];

  // READ-MODIFY-WRITE QUEUE
  // The write holds its cache entry, so the line is there. A fill goes
  // first when its check bytes are neither valid nor on their way.
  reg [RMWQ_W-1:0] rmwq_reg[0:RMWQ_DEPTH-1];  // masked by rmwq_empty
  wire [RMWQ_PTR_W-1:0] rmwq_wr_addr;
  wire [RMWQ_PTR_W-1:0] rmwq_rd_addr;
  wire rmwq_empty;
  reg [RMW_FLIGHT_W-1:0] rmw_flight_reg;
  wire [RMWQ_W-1:0] rmwq_head = rmwq_reg[rmwq_rd_addr];

  // A ready scrub read goes ahead of the queued partial writes, so it waits
  // for at most one merge of the reads already in flight
  wire [RMWQ_W-1:0] rmw_head = scrub_read_valid ? {scrub_read_slot, scrub_read_index, scrub_read_line} : rmwq_head;
  wire [SLOT_W-1:0] rmw_slot = rmw_head[RMWQ_W-1-:SLOT_W];
  wire [LINE_W-1:0] rmw_line = rmw_head[LINE_W-1:0];
  wire rmw_ready = (scrub_read_valid | ~rmwq_empty) & (rmw_flight_reg < RMW_LIMIT[RMW_FLIGHT_W-1:0]);

  assign rmw_cidx = rmw_head[LINE_W+:CIDX_W];
  assign rmw_sub  = rmw_line[`KMC_ECC_SUB];

  // PUSH ORDER
  // A grant read may make a fill of the same entry in this cycle, which
  // the fill flags do not show yet, so a read-modify-write fill waits for a
  // cycle without one.
  reg [WB_COUNT_W-1:0] wb_count_reg;  // launched and not read out of the RAM

  wire intq_room = intq_count < INTQ_DEPTH[INTQ_PTR_W:0];
  assign rmw_fill_push = rmw_ready & rmw_need_fill & ~grant_read & intq_room;
  assign rmw_push = rmw_ready & ~rmw_need_fill & ~fill_push & intq_room;
  assign scrub_wb_push = scrub_wb_valid & ~fill_push & ~rmw_fill_push & ~rmw_push & intq_room;

  // The candidate was chosen before the last cycle's lookup, so an entry a
  // grant used then is skipped. A write pins its entry only from G + 1.
  assign wb_launch = ecc_on & clean_valid & (wb_count_reg < WB_LIMIT[WB_COUNT_W-1:0]) & ~clean_touched &
      ~fill_push & ~rmw_fill_push & ~rmw_push & ~scrub_wb_push & intq_room;

  wire intq_push = fill_push | rmw_fill_push | rmw_push | scrub_wb_push | wb_launch;

  /* verilator lint_off UNUSEDSIGNAL */
  // Room is judged from the counts
  wire intq_full;
  wire rmwq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  kmc_fifo_ptr #(
      .ADDR_W(INTQ_PTR_W)
  ) u_intq_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .push(intq_push),
      .pop(intq_pop),
      .wr_addr(intq_wr_addr),
      .rd_addr(intq_rd_addr),
      .empty(intq_empty),
      .full(intq_full),
      .count(intq_count)
  );

  always @(posedge clk) begin
    if (fill_push) begin
      intq_reg[intq_wr_addr] <= check_entry(KIND_FILL, req_tag, use_index);
    end else if (rmw_fill_push) begin
      intq_reg[intq_wr_addr] <=
          check_entry(KIND_FILL, {rmw_line[LINE_W-1:LCOL_W], rmw_line[`KMC_ECC_GROUP]}, rmw_cidx);
    end else if (rmw_push) begin
      intq_reg[intq_wr_addr] <= {KIND_RMW, rmw_line, rmw_cidx, rmw_slot};
    end else if (scrub_wb_push) begin
      intq_reg[intq_wr_addr] <= {KIND_SCRUB_WB, scrub_wb_line, scrub_wb_index, {SLOT_W{1'b0}}};
    end else if (wb_launch) begin
      intq_reg[intq_wr_addr] <= check_entry(KIND_WRITE_BACK, clean_tag, clean_index);
    end
  end

  kmc_fifo_ptr #(
      .ADDR_W(RMWQ_PTR_W)
  ) u_rmwq_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .push(rmw_req_valid),
      .pop(rmw_push & ~scrub_read_valid),
      .wr_addr(rmwq_wr_addr),
      .rd_addr(rmwq_rd_addr),
      .empty(rmwq_empty),
      .full(rmwq_full),
      .count(rmwq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_flight_reg <= {RMW_FLIGHT_W{1'b0}};
      wb_count_reg   <= {WB_COUNT_W{1'b0}};
    end else begin
      rmw_flight_reg <= rmw_flight_reg + {{(RMW_FLIGHT_W - 1) {1'b0}}, rmw_push} -
          {{(RMW_FLIGHT_W - 1) {1'b0}}, rmw_done_valid};
      wb_count_reg <= wb_count_reg + {{(WB_COUNT_W - 1) {1'b0}}, wb_launch} -
          {{(WB_COUNT_W - 1) {1'b0}}, wb_read_done};
    end
    if (rmw_req_valid) rmwq_reg[rmwq_wr_addr] <= {rmw_req_slot, rmw_req_index, rmw_req_line};
  end

  // QUEUE HEAD
  assign int_valid = ~intq_empty;
  assign int_kind = head_kind;
  assign int_wait = (head_kind == KIND_RMW) & fill_queued[head_cidx];
  assign int_target = head_slot;
  assign int_req[`KMC_REQ_WRITE] = head_write;
  assign int_req[`KMC_REQ_RANK] = head_line[`KMC_LINE_RANK];
  assign int_req[`KMC_REQ_BANK] = head_line[`KMC_LINE_BANK];
  assign int_req[`KMC_REQ_ROW] = head_line[`KMC_LINE_ROW];
  assign int_req[`KMC_REQ_LCOL] = head_line[`KMC_LINE_LCOL];
  assign int_req[`KMC_REQ_TAG] = head_cidx;
  assign int_req[`KMC_REQ_QOS] = {`KMC_QOS_W{1'b0}};
  assign int_req[`KMC_REQ_URGENT] = 1'b0;
  // The byte mask of a write-back travels with its data beats
  assign int_req[`KMC_REQ_MASK] = {`KMC_LINE_MASK_W{head_clean}};

  assign head_pop_wb = intq_pop & head_clean;
  assign head_pop_scrub_wb = intq_pop & (head_kind == KIND_SCRUB_WB);
  assign head_pop_rmw = intq_pop & (head_kind == KIND_RMW);

endmodule
