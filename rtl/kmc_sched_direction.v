// Column direction of the scheduler and the order of capped entries.
`include "kmc_defs.vh"

module kmc_sched_direction (
    input wire clk,
    input wire rst_n,

    // SETTINGS
    input wire [5:0] wm_high,
    input wire [5:0] wm_low,

    // QUEUES, MASKED WITH VALID
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_ready,
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_capped,
    input wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_ready,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_capped,
    input wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older,
    input wire [                 `KMC_WRQ_IDX_W:0] wrq_count,
    input wire                                     rd_wait_wr,
    input wire                                     wr_wait_rd,

    // DIRECTION AND ORDER
    output wire dir_write,
    output wire write_first
);

  reg dir_write_reg;

  // When both queues hold ready capped entries, the queue whose oldest one
  // was capped first takes the direction. Without this order a direction
  // held by a stream of capped entries would starve the other queue.
  kmc_sched_order u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .rdq_ready  (rdq_ready),
      .rdq_capped (rdq_capped),
      .rdq_older  (rdq_older),
      .wrq_ready  (wrq_ready),
      .wrq_capped (wrq_capped),
      .wrq_older  (wrq_older),
      .write_first(write_first)
  );

  // TURNS
  // A queue with no ready entry gives the direction up, and only a capped
  // entry that is ready presses for it. Read-modify-write reads, and reads
  // that a write waits for, are never capped with rd_age_cap at 0, so a
  // direction held for writes that wait on them would never turn.
  wire rd_live = |rdq_ready;
  wire wr_live = |wrq_ready;
  wire rd_capped_live = |(rdq_ready & rdq_capped);
  wire wr_capped_live = |(wrq_ready & wrq_capped);
  wire read_pressing = rd_capped_live | wr_wait_rd;
  wire write_pressing = wr_capped_live | rd_wait_wr;
  wire both_pressing = rd_capped_live & wr_capped_live;
  wire to_write = wr_live & (~rd_live | (both_pressing ? write_first :
        (~read_pressing & ((wrq_count >= wm_high) | write_pressing))));
  wire to_read = rd_live & (~wr_live | (both_pressing ? ~write_first :
        (~write_pressing & ((wrq_count <= wm_low) | read_pressing))));

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_write_reg <= 1'b0;
    end else begin
      dir_write_reg <= dir_write_reg ? ~to_read : to_write;
    end
  end

  assign dir_write = dir_write_reg;

endmodule
