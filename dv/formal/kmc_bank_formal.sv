`include "kmc_defs.vh"

module kmc_bank_formal (
    input wire                   clk,
    input wire [`KMC_TSET_W-1:0] timing_set0,
    input wire [`KMC_TSET_W-1:0] timing_set1,
    input wire                   swap_req,
    input wire                   row_cmd_valid,
    input wire [ `KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank_free,
    input wire                   row_cmd_bank_low,
    input wire [ `KMC_ROW_W-1:0] row_cmd_row,
    input wire                   col_cmd_valid,
    input wire                   col_cmd_write,
    input wire [`KMC_RANK_W-1:0] col_cmd_rank_free,
    input wire                   col_cmd_bank_low,
    input wire [`KMC_LCOL_W-1:0] col_cmd_lcol,
    input wire [`KMC_CTAG_W-1:0] col_cmd_ctag
);

  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam NR = `KMC_RANKS;
  localparam BANK_W = `KMC_BANK_W;

  // RESET
  // Reset is held for two cycles, because the active set is loaded through
  // the select flop, which is itself unknown before the first reset cycle.
  reg [1:0] reset_count = 2'd0;
  always @(posedge clk) if (reset_count != 2'd2) reset_count <= reset_count + 2'd1;
  wire rst_n = reset_count == 2'd2;

  // REDUCED SIZE
  // Rank 0 and banks 0 and 4 only, so the other banks never hold a token.
  // The two banks sit in bank groups 0 and 1, which gives the column
  // relations a same-group and an other-group case. The rank proof takes
  // bank 0 of both ranks instead, for the rank-to-rank relations, because
  // both ranks with two banks each take several times as long.
`ifdef KMC_RANK_PROOF
  localparam RANKS_USED = 2;
  localparam BANKS_USED = 1;
  localparam [NB-1:0] TRACKED = 'h0001_0001;
`else
  localparam RANKS_USED = 1;
  localparam BANKS_USED = 2;
  localparam [NB-1:0] TRACKED = 'h11;
`endif
  localparam BANK_STRIDE = 4;
  wire [`KMC_RANK_W-1:0] row_cmd_rank = RANKS_USED > 1 ? row_cmd_rank_free : {`KMC_RANK_W{1'b0}};
  wire [`KMC_RANK_W-1:0] col_cmd_rank = RANKS_USED > 1 ? col_cmd_rank_free : {`KMC_RANK_W{1'b0}};
  wire row_bank_bit = BANKS_USED > 1 ? row_cmd_bank_low : 1'b0;
  wire col_bank_bit = BANKS_USED > 1 ? col_cmd_bank_low : 1'b0;
  wire [BANK_W-1:0] row_cmd_bank = BANK_STRIDE * row_bank_bit;
  wire [BANK_W-1:0] col_cmd_bank = BANK_STRIDE * col_bank_bit;

`include "kmc_bank_outputs.svh"

  kmc_bank dut (
      .row_cmd_mra ({`KMC_MRA_W{1'b0}}),
      .row_cmd_mrd ({`KMC_MRD_W{1'b0}}),
      .row_cmd_ctag({`KMC_CTAG_W{1'b0}}),
      .*
  );

  kmc_bank_prop #(
      .NUM_RANKS  (RANKS_USED),
      .NUM_BANKS  (BANKS_USED),
      .AGE_W      (6),
      .BANK_STRIDE(BANK_STRIDE)
  ) prop (.*);

  // INDUCTION HELPERS
  // Banks outside the reduced set stay closed, and so does every bank of a
  // rank in power-down or self-refresh.
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((bank_open & ~TRACKED) == {NB{1'b0}});
      assert (!(rank_pd[0] || rank_sr[0]) || bank_open[`KMC_BANKS-1:0] == {`KMC_BANKS{1'b0}});
      assert (!(rank_pd[1] || rank_sr[1]) || bank_open[NB-1:`KMC_BANKS] == {`KMC_BANKS{1'b0}});
    end
  end

  // SWAP HELD FOR AN OPEN BANK
  reg swap_asked_open;

  always @(posedge clk) begin
    if (!rst_n || swap_done) swap_asked_open <= 1'b0;
    else if (swap_req && bank_open != {NB{1'b0}}) swap_asked_open <= 1'b1;
  end

  always @(posedge clk) if (rst_n) f_swap_held: cover (swap_done && swap_asked_open);

`include "kmc_bank_pick_flags.svh"

  // PICK RULES OF THE SCHEDULER
  // REFP2B to bank 0 or 4 also covers bank 8 or 12, so its scope meets
  // another pick's exactly when the low bank bits match.
  wire row_act = row_cmd_type == `KMC_CMD_ACT;
  wire row_refbank = row_cmd_type == `KMC_CMD_REFPB || row_cmd_type == `KMC_CMD_REFP2B;
  wire row_bankop = row_act || row_refbank || row_cmd_type == `KMC_CMD_PRE;
  wire row_actlike = row_act || row_refbank;
  wire row_rankwide = row_cmd_type == `KMC_CMD_PREA || row_cmd_type == `KMC_CMD_REFAB ||
      row_cmd_type == `KMC_CMD_PDE || row_cmd_type == `KMC_CMD_PDX || row_cmd_type == `KMC_CMD_SRE ||
      row_cmd_type == `KMC_CMD_SRX || row_cmd_type == `KMC_CMD_MRW || row_cmd_type == `KMC_CMD_MRR;
  wire prev_rankwide = prev_row_type == `KMC_CMD_PREA || prev_row_type == `KMC_CMD_REFAB ||
      prev_row_type == `KMC_CMD_PDE || prev_row_type == `KMC_CMD_PDX || prev_row_type == `KMC_CMD_SRE ||
      prev_row_type == `KMC_CMD_SRX || prev_row_type == `KMC_CMD_MRW || prev_row_type == `KMC_CMD_MRR;
  wire prev_actlike = prev_row_type == `KMC_CMD_ACT || prev_row_type == `KMC_CMD_REFPB ||
      prev_row_type == `KMC_CMD_REFP2B;
  wire prev_bankop = prev_actlike || prev_row_type == `KMC_CMD_PRE;

  // The flags of the previous cycle cannot see the pick placed then, so a
  // pick also keeps clear of it, as the scheduler masks do. The masks are
  // per rank, except that an MRR and a column pick never follow or share a
  // cycle with each other, because both use the data bus.
  wire row_mrr = row_cmd_type == `KMC_CMD_MRR;
  wire prev_mrr = prev_row_valid && prev_row_type == `KMC_CMD_MRR;
  wire row_clash = prev_row_valid && prev_row_rank == row_cmd_rank &&
      (prev_rankwide || row_rankwide || (prev_actlike && row_actlike) ||
       (prev_bankop && prev_row_bank == row_cmd_bank));
  wire row_after_col = prev_col_valid && prev_col_rank == row_cmd_rank &&
      (row_rankwide || prev_col_bank == row_cmd_bank);
  wire mrr_clash = row_mrr && (prev_col_valid || prev_mrr);
  wire col_clash = prev_col_valid || prev_mrr ||
      (prev_row_valid && prev_row_rank == col_cmd_rank &&
       (prev_rankwide || (prev_bankop && prev_row_bank == col_cmd_bank)));
  wire pair_clash = row_cmd_valid && col_cmd_valid && (row_act || row_mrr ||
      (row_cmd_rank == col_cmd_rank && (row_rankwide || (row_bankop && row_bank_bit == col_bank_bit))));

  always @(posedge clk) begin
    if (rst_n) begin
      // A row pick is placed only under its ready flag, outside the mask
      assume (!row_cmd_valid || (row_flag && !row_clash && !row_after_col && !mrr_clash));
      // A column pick likewise, and never in the cycle after another
      assume (!col_cmd_valid || (col_flag && !col_clash));
      // ACT fills both ticks, and a row pick never shares its bank or rank
      assume (!pair_clash);
    end else begin
      // Nothing is picked during reset
      assume (!row_cmd_valid && !col_cmd_valid);
    end
  end

  localparam bit SHORT_COLUMNS = 1'b1;
`include "kmc_timing_rules.svh"

endmodule
