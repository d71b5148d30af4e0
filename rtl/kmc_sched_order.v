// Capped-since stamps and the order of the oldest capped entries of both queues.
`include "kmc_defs.vh"

module kmc_sched_order #(
    parameter STAMP_W = 16
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES, MASKED WITH VALID
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_ready,
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_capped,
    input wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_ready,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_capped,
    input wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older,

    // ORDER
    output wire write_first
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;

  // STAMP CLOCK
  reg [STAMP_W-1:0] clock_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clock_reg <= {STAMP_W{1'b0}};
    end else begin
      clock_reg <= clock_reg + 1'b1;
    end
  end

  // CAPPED-SINCE STAMPS
  // An entry takes the clock in the cycle its capped bit is first seen.
  reg [RDQ-1:0] rd_seen_reg;
  reg [WRQ-1:0] wr_seen_reg;
  reg [RDQ*STAMP_W-1:0] rd_stamp_reg;
  reg [WRQ*STAMP_W-1:0] wr_stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_seen_reg <= {RDQ{1'b0}};
      wr_seen_reg <= {WRQ{1'b0}};
    end else begin
      rd_seen_reg <= rdq_capped;
      wr_seen_reg <= wrq_capped;
    end
  end

  genvar i;
  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_rd_stamp
      always @(posedge clk) begin
        if (!rst_n) begin
          rd_stamp_reg[i*STAMP_W+:STAMP_W] <= {STAMP_W{1'b0}};
        end else if (rdq_capped[i] && !rd_seen_reg[i]) begin
          rd_stamp_reg[i*STAMP_W+:STAMP_W] <= clock_reg;
        end
      end
    end
    for (i = 0; i < WRQ; i = i + 1) begin : g_wr_stamp
      always @(posedge clk) begin
        if (!rst_n) begin
          wr_stamp_reg[i*STAMP_W+:STAMP_W] <= {STAMP_W{1'b0}};
        end else if (wrq_capped[i] && !wr_seen_reg[i]) begin
          wr_stamp_reg[i*STAMP_W+:STAMP_W] <= clock_reg;
        end
      end
    end
  endgenerate

  // OLDEST READY CAPPED ENTRY OF EACH QUEUE
  // Only entries capped since the cycle before take part, because the stamp
  // of an entry capped now is written at the end of this cycle.
  wire [RDQ-1:0] rd_stamped = rdq_ready & rdq_capped & rd_seen_reg;
  wire [WRQ-1:0] wr_stamped = wrq_ready & wrq_capped & wr_seen_reg;
  wire [RDQ-1:0] rd_oldest;
  wire [WRQ-1:0] wr_oldest;
  wire [STAMP_W-1:0] rd_oldest_stamp;
  wire [STAMP_W-1:0] wr_oldest_stamp;

  kmc_sched_pick #(
      .DEPTH(RDQ)
  ) u_rd_pick (
      .candidate(rd_stamped),
      .beats    (rdq_older),
      .winner   (rd_oldest)
  );

  kmc_sched_pick #(
      .DEPTH(WRQ)
  ) u_wr_pick (
      .candidate(wr_stamped),
      .beats    (wrq_older),
      .winner   (wr_oldest)
  );

  kmc_sched_select #(
      .DEPTH(RDQ),
      .WIDTH(STAMP_W)
  ) u_rd_select (
      .winner  (rd_oldest),
      .field   (rd_stamp_reg),
      .selected(rd_oldest_stamp)
  );

  kmc_sched_select #(
      .DEPTH(WRQ),
      .WIDTH(STAMP_W)
  ) u_wr_select (
      .winner  (wr_oldest),
      .field   (wr_stamp_reg),
      .selected(wr_oldest_stamp)
  );

  // COMPARE
  // The stamps are registered before the compare, and the order reaches the
  // picks two cycles after the entries it reflects.
  reg rd_any_reg;
  reg wr_any_reg;
  reg [STAMP_W-1:0] rd_oldest_reg;
  reg [STAMP_W-1:0] wr_oldest_reg;
  reg write_first_reg;

  // Stamps are compared modulo the clock, so a capped entry is ordered
  // correctly while it has waited less than half the clock period.
  wire [STAMP_W-1:0] stamp_gap = wr_oldest_reg - rd_oldest_reg;
  wire write_older = stamp_gap[STAMP_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_any_reg      <= 1'b0;
      wr_any_reg      <= 1'b0;
      rd_oldest_reg   <= {STAMP_W{1'b0}};
      wr_oldest_reg   <= {STAMP_W{1'b0}};
      write_first_reg <= 1'b0;
    end else begin
      rd_any_reg      <= |rd_stamped;
      wr_any_reg      <= |wr_stamped;
      rd_oldest_reg   <= rd_oldest_stamp;
      wr_oldest_reg   <= wr_oldest_stamp;
      write_first_reg <= wr_any_reg & (~rd_any_reg | write_older);
    end
  end

  assign write_first = write_first_reg;

endmodule
