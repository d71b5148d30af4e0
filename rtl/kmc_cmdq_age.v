// Age matrix and age-cap flags of one command queue CAM.
`include "kmc_defs.vh"

module kmc_cmdq_age #(
    parameter DEPTH     = 64,
    parameter CAP_CNT_W = 13
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      DEPTH-1:0] alloc,
    input  wire                   alloc_capped,
    input  wire [      DEPTH-1:0] extra,
    input  wire [      DEPTH-1:0] valid,
    input  wire [      DEPTH-1:0] live_next,
    input  wire                   tick,
    input  wire                   cap_enable,
    input  wire [  CAP_CNT_W-1:0] cap_threshold,
    output wire [DEPTH*DEPTH-1:0] older,
    output wire [      DEPTH-1:0] capped
);

  reg  [    DEPTH*DEPTH-1:0] older_reg;
  reg  [DEPTH*CAP_CNT_W-1:0] wait_reg;  // one counter per entry
  reg  [          DEPTH-1:0] capped_reg;
  reg  [          DEPTH-1:0] forced_reg;  // capped from its insert on

  wire [          DEPTH-1:0] insert = alloc | extra;

  // AGE MATRIX
  // A new entry is younger than every valid entry, so its row copies the
  // valid vector and its column is cleared. An extra entry inserted in the
  // same cycle ranks just ahead of the main one.
  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      wire [DEPTH-1:0] self = {{(DEPTH - 1) {1'b0}}, 1'b1} << row;
      wire [DEPTH-1:0] row_new = (valid | (extra & {DEPTH{alloc[row]}})) & ~self;

      always @(posedge clk) begin
        if (insert[row]) begin
          older_reg[row*DEPTH+:DEPTH] <= row_new;
        end else begin
          older_reg[row*DEPTH+:DEPTH] <= older_reg[row*DEPTH+:DEPTH] & ~insert;
        end
      end
    end
  endgenerate

  // AGE CAP
  // The wait counters tick every 16 cycles and saturate, so an entry is
  // capped between cap and cap + 33 cycles after its insert. The counters
  // are one vector, because synthesis lays an array of them out as a memory
  // with the reset under the write enable, which leaves some bits unknown
  // after reset in the gate-level replay.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_cap
      wire [CAP_CNT_W-1:0] count = wait_reg[entry*CAP_CNT_W+:CAP_CNT_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg[entry*CAP_CNT_W+:CAP_CNT_W] <= {CAP_CNT_W{1'b0}};
          capped_reg[entry] <= 1'b0;
          forced_reg[entry] <= 1'b0;
        end else if (insert[entry]) begin
          wait_reg[entry*CAP_CNT_W+:CAP_CNT_W] <= {CAP_CNT_W{1'b0}};
          capped_reg[entry] <= alloc[entry] & alloc_capped;
          forced_reg[entry] <= alloc[entry] & alloc_capped;
        end else begin
          if (tick && !(&count)) begin
            wait_reg[entry*CAP_CNT_W+:CAP_CNT_W] <= count + 1'b1;
          end
          capped_reg[entry] <= live_next[entry] &
              (forced_reg[entry] | (cap_enable & (count >= cap_threshold)));
        end
      end
    end
  endgenerate

  assign older  = older_reg;
  assign capped = capped_reg;

endmodule
