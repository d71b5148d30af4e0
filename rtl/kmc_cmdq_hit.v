// Row-hit bits of a set of queue entries updated by one row command.
`include "kmc_defs.vh"

module kmc_cmdq_hit #(
    parameter DEPTH = 64
) (
    input  wire [            DEPTH-1:0] hit,
    input  wire [DEPTH*`KMC_RANK_W-1:0] rank,
    input  wire [DEPTH*`KMC_BANK_W-1:0] bank,
    input  wire [ DEPTH*`KMC_ROW_W-1:0] row,
    input  wire                         cmd_valid,
    input  wire [       `KMC_CMD_W-1:0] cmd_type,
    input  wire [      `KMC_RANK_W-1:0] cmd_rank,
    input  wire [      `KMC_BANK_W-1:0] cmd_bank,
    input  wire [       `KMC_ROW_W-1:0] cmd_row,
    output wire [            DEPTH-1:0] hit_next
);

  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam PAIR_W = BANK_W - 1;

  // COMMAND DECODE
  wire is_act = cmd_valid && cmd_type == `KMC_CMD_ACT;
  wire close_bank = cmd_valid && (cmd_type == `KMC_CMD_PRE || cmd_type == `KMC_CMD_REFPB);
  wire close_pair = cmd_valid && cmd_type == `KMC_CMD_REFP2B;
  wire close_rank = cmd_valid && (cmd_type == `KMC_CMD_PREA || cmd_type == `KMC_CMD_REFAB || cmd_type == `KMC_CMD_SRE);

  // PER ENTRY
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire [BANK_W-1:0] entry_bank = bank[entry*BANK_W+:BANK_W];
      wire same_rank = rank[entry*RANK_W+:RANK_W] == cmd_rank;
      wire same_bank = same_rank && entry_bank == cmd_bank;
      wire same_pair = same_rank && entry_bank[PAIR_W-1:0] == cmd_bank[PAIR_W-1:0];
      wire row_match = row[entry*ROW_W+:ROW_W] == cmd_row;

      assign hit_next[entry] = (is_act && same_bank) ? row_match :
          ((close_bank && same_bank) || (close_pair && same_pair) || (close_rank && same_rank)) ?
          1'b0 : hit[entry];
    end
  endgenerate

endmodule
