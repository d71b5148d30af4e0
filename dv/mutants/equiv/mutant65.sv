// Miter of kmc_cmdq_count against mutant 65, a read count whose reset value is five zero bits.
`include "kmc_defs.vh"

module mutant65 #(
    parameter ECC_PRESENT = 1
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      rd_insert,
    input wire                      rd_insert_port,
    input wire                      rd_insert_fill,
    input wire                      rd_pick_free,
    input wire [`KMC_RDQ_IDX_W-1:0] rd_pick_index,
    input wire                      rd_fwd_free,
    input wire [`KMC_RDQ_IDX_W-1:0] rd_fwd_index,
    input wire                      wr_grant,
    input wire                      wr_merge_commit,
    input wire                      wr_int_open,
    input wire                      wr_alloc,
    input wire                      wr_retire,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_retire_slot,
    input wire                      wr_done_free,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    input wire                      wr_hold_free,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_hold_slot
);

  // BOTH COPIES
  wire [`KMC_RDQ_IDX_W:0] rd_free_a, rd_free_b;
  wire [`KMC_WRQ_IDX_W:0] wr_free_a, wr_free_b;
  wire [`KMC_RDQ_IDX_W:0] rd_count_a, rd_count_b;
  wire [`KMC_WRQ_IDX_W:0] wr_count_a, wr_count_b;

  kmc_cmdq_count #(
      .ECC_PRESENT(ECC_PRESENT)
  ) original (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_insert      (rd_insert),
      .rd_insert_port (rd_insert_port),
      .rd_insert_fill (rd_insert_fill),
      .rd_pick_free   (rd_pick_free),
      .rd_pick_index  (rd_pick_index),
      .rd_fwd_free    (rd_fwd_free),
      .rd_fwd_index   (rd_fwd_index),
      .wr_grant       (wr_grant),
      .wr_merge_commit(wr_merge_commit),
      .wr_int_open    (wr_int_open),
      .wr_alloc       (wr_alloc),
      .wr_retire      (wr_retire),
      .wr_retire_slot (wr_retire_slot),
      .wr_done_free   (wr_done_free),
      .wr_done_slot   (wr_done_slot),
      .wr_hold_free   (wr_hold_free),
      .wr_hold_slot   (wr_hold_slot),
      .rd_free_reg    (rd_free_a),
      .wr_free_reg    (wr_free_a),
      .rd_count_reg   (rd_count_a),
      .wr_count_reg   (wr_count_a)
  );

  kmc_cmdq_count_mutant #(
      .ECC_PRESENT(ECC_PRESENT)
  ) mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_insert      (rd_insert),
      .rd_insert_port (rd_insert_port),
      .rd_insert_fill (rd_insert_fill),
      .rd_pick_free   (rd_pick_free),
      .rd_pick_index  (rd_pick_index),
      .rd_fwd_free    (rd_fwd_free),
      .rd_fwd_index   (rd_fwd_index),
      .wr_grant       (wr_grant),
      .wr_merge_commit(wr_merge_commit),
      .wr_int_open    (wr_int_open),
      .wr_alloc       (wr_alloc),
      .wr_retire      (wr_retire),
      .wr_retire_slot (wr_retire_slot),
      .wr_done_free   (wr_done_free),
      .wr_done_slot   (wr_done_slot),
      .wr_hold_free   (wr_hold_free),
      .wr_hold_slot   (wr_hold_slot),
      .rd_free_reg    (rd_free_b),
      .wr_free_reg    (wr_free_b),
      .rd_count_reg   (rd_count_b),
      .wr_count_reg   (wr_count_b)
  );

  // POWER-UP
  reg started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
`include "power_up.svh"
    end
  end

  // STATE
  // The shorter zero of the mutant is extended to the full width, so the
  // read count resets to zero in both copies and every register is equal.
  always @(*) begin
`include "same_state.svh"
  end

  // OUTPUTS
  always @(*) begin
    assert (rd_free_a == rd_free_b);
    assert (wr_free_a == wr_free_b);
    assert (rd_count_a == rd_count_b);
    assert (wr_count_a == wr_count_b);
  end

endmodule
