// Age matrix and age-cap flags of one command queue CAM.
`include "kmc_defs.vh"

module kmc_cmdq_age #(
    parameter DEPTH     = 64,
    parameter IDX_W     = 6,
    parameter CAP_CNT_W = 13
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   alloc_valid,
    input  wire [      IDX_W-1:0] alloc_index,
    input  wire                   alloc_capped,
    input  wire                   extra_valid,
    input  wire [      IDX_W-1:0] extra_index,
    input  wire [      DEPTH-1:0] valid,
    input  wire [      DEPTH-1:0] live_next,
    input  wire                   tick,
    input  wire                   cap_enable,
    input  wire [  CAP_CNT_W-1:0] cap_threshold,
    output wire [DEPTH*DEPTH-1:0] older,
    output wire [      DEPTH-1:0] capped
);

  reg     [DEPTH*DEPTH-1:0] older_reg;
  reg     [  CAP_CNT_W-1:0] wait_reg   [0:DEPTH-1];
  reg     [      DEPTH-1:0] capped_reg;
  reg     [      DEPTH-1:0] forced_reg;  // capped from its insert on
  integer                   i;

  // AGE MATRIX
  // A new entry is younger than every valid entry, so its row copies the
  // valid vector and its column is cleared. An extra entry inserted in the
  // same cycle ranks just ahead of the main one.
  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      always @(posedge clk) begin : b_row
        integer column;
        for (column = 0; column < DEPTH; column = column + 1) begin
          if (alloc_valid && alloc_index == row) begin
            older_reg[row*DEPTH+column] <= (valid[column] ||
                (extra_valid && extra_index == column[IDX_W-1:0])) && (column != row);
          end else if (extra_valid && extra_index == row) begin
            older_reg[row*DEPTH+column] <= valid[column] && (column != row);
          end else if ((alloc_valid && alloc_index == column[IDX_W-1:0]) ||
                       (extra_valid && extra_index == column[IDX_W-1:0])) begin
            older_reg[row*DEPTH+column] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // AGE CAP
  // The wait counters tick every 16 cycles and saturate, so an entry is
  // capped between cap and cap + 33 cycles after its insert.
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!rst_n) begin
        wait_reg[i]   <= {CAP_CNT_W{1'b0}};
        capped_reg[i] <= 1'b0;
        forced_reg[i] <= 1'b0;
      end else if ((alloc_valid && alloc_index == i[IDX_W-1:0]) ||
                   (extra_valid && extra_index == i[IDX_W-1:0])) begin
        wait_reg[i]   <= {CAP_CNT_W{1'b0}};
        capped_reg[i] <= alloc_valid && alloc_index == i[IDX_W-1:0] && alloc_capped;
        forced_reg[i] <= alloc_valid && alloc_index == i[IDX_W-1:0] && alloc_capped;
      end else begin
        if (tick && !(&wait_reg[i])) begin
          wait_reg[i] <= wait_reg[i] + 1'b1;
        end
        capped_reg[i] <= live_next[i] & (forced_reg[i] | (cap_enable & (wait_reg[i] >= cap_threshold)));
      end
    end
  end

  assign older  = older_reg;
  assign capped = capped_reg;

endmodule
