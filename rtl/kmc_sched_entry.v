// Per-entry candidate bits of one queue, looked up one cycle ahead of the pick.
`include "kmc_defs.vh"

module kmc_sched_entry #(
    parameter DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES
    input wire [            DEPTH-1:0] valid,
    input wire [            DEPTH-1:0] ready,
    input wire [            DEPTH-1:0] hit,
    input wire [            DEPTH-1:0] capped,
    input wire [DEPTH*`KMC_RANK_W-1:0] rank,
    input wire [DEPTH*`KMC_BANK_W-1:0] bank,

    // FLAGS FOR THE NEXT CYCLE
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] col_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] act_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] cap_block,

    // PICK BEING PLACED
    input wire                   row_valid,
    input wire [ `KMC_CMD_W-1:0] row_type,
    input wire [`KMC_RANK_W-1:0] row_rank,
    input wire [`KMC_BANK_W-1:0] row_bank,
    input wire                   col_valid,
    input wire [`KMC_RANK_W-1:0] col_rank,
    input wire [`KMC_BANK_W-1:0] col_bank,

    // BLOCKS OF THIS CYCLE
    input wire [            `KMC_RANKS-1:0] urgent_live,
    input wire [ `KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    input wire                              maint_valid,
    input wire [            `KMC_CMD_W-1:0] maint_type,
    input wire [           `KMC_RANK_W-1:0] maint_rank,
    input wire [           `KMC_BANK_W-1:0] maint_bank,
    input wire                              mrr_urgent,
    input wire [           `KMC_RANK_W-1:0] mrr_rank,
    input wire                              dir_match,

    // CANDIDATES
    output wire [DEPTH-1:0] col_cand,
    output wire [DEPTH-1:0] act_cand,
    output wire [DEPTH-1:0] row_cand,
    output wire [DEPTH-1:0] fresh
);

  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam INDEX_W = RANK_W + BANK_W;
  localparam CMD_W = `KMC_CMD_W;
  localparam PAIR_W = BANK_W - 1;

  // PREVIOUS PICK SCOPE
  wire prev_rankwide = row_valid & ((row_type == `KMC_CMD_PREA) | (row_type == `KMC_CMD_REFAB) |
        (row_type == `KMC_CMD_PDE) | (row_type == `KMC_CMD_PDX) | (row_type == `KMC_CMD_SRE) |
        (row_type == `KMC_CMD_SRX) | (row_type == `KMC_CMD_MRW) | (row_type == `KMC_CMD_MRR));
  wire prev_refbank = row_valid & ((row_type == `KMC_CMD_REFPB) | (row_type == `KMC_CMD_REFP2B));
  wire prev_actref = prev_refbank | (row_valid & (row_type == `KMC_CMD_ACT));
  wire prev_pair = row_valid & (row_type == `KMC_CMD_REFP2B);
  wire prev_bankop = prev_actref | (row_valid & (row_type == `KMC_CMD_PRE));

  wire maint_rankwide = (maint_type == `KMC_CMD_PREA) | (maint_type == `KMC_CMD_REFAB) |
        (maint_type == `KMC_CMD_PDE) | (maint_type == `KMC_CMD_PDX) | (maint_type == `KMC_CMD_SRE) |
        (maint_type == `KMC_CMD_SRX) | (maint_type == `KMC_CMD_MRW) | (maint_type == `KMC_CMD_MRR);
  wire maint_pre = maint_type == `KMC_CMD_PRE;

  // URGENT REFRESH PER RANK
  wire [`KMC_RANKS-1:0] urgent_all;
  wire [`KMC_RANKS-1:0] urgent_single;
  wire [`KMC_RANKS-1:0] urgent_pair;

  genvar r;
  generate
    for (r = 0; r < `KMC_RANKS; r = r + 1) begin : g_rank
      wire [CMD_W-1:0] kind = ref_type[r*CMD_W+:CMD_W];
      assign urgent_all[r] = urgent_live[r] & (kind == `KMC_CMD_REFAB);
      assign urgent_single[r] = urgent_live[r] & (kind == `KMC_CMD_REFPB);
      assign urgent_pair[r] = urgent_live[r] & (kind == `KMC_CMD_REFP2B);
    end
  endgenerate

  // LOOKUP REGISTERS
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*INDEX_W-1:0] index_reg;
  reg [DEPTH-1:0] col_ok_reg;  // column flag, no cap block
  reg [DEPTH-1:0] act_ok_reg;
  reg [DEPTH-1:0] act_free_reg;  // ACT flag, no cap block
  reg [DEPTH-1:0] pre_cap_reg;  // PRE flag under a cap block

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      wire [RANK_W-1:0] entry_rank = rank[i*RANK_W+:RANK_W];
      wire [BANK_W-1:0] entry_bank = bank[i*BANK_W+:BANK_W];
      wire [INDEX_W-1:0] index = {entry_rank, entry_bank};

      // The ACT being placed changes the row hits of its bank only in the
      // next cycle, so the cap block of that bank is stale. Drop it for one
      // cycle, because a capped PRE here would close the row just opened
      // for the capped entry before its column pick.
      wire act_placed = row_valid & (row_type == `KMC_CMD_ACT) & (row_rank == entry_rank) &
                (row_bank == entry_bank);
      wire blocked_next = cap_block[index] & ~act_placed;

      // Lookup for the next cycle
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[i] <= 1'b0;
          index_reg[i*INDEX_W+:INDEX_W] <= {INDEX_W{1'b0}};
          col_ok_reg[i] <= 1'b0;
          act_ok_reg[i] <= 1'b0;
          act_free_reg[i] <= 1'b0;
          pre_cap_reg[i] <= 1'b0;
        end else begin
          valid_reg[i] <= valid[i];
          index_reg[i*INDEX_W+:INDEX_W] <= index;
          col_ok_reg[i] <= col_ok_next[index] & ~blocked_next;
          act_ok_reg[i] <= act_ok_next[index];
          act_free_reg[i] <= act_ok_next[index] & ~blocked_next;
          pre_cap_reg[i] <= pre_ok_next[index] & blocked_next;
        end
      end

      // An entry whose bank changed since the lookup waits one cycle.
      wire settled = valid_reg[i] & (index_reg[i*INDEX_W+:INDEX_W] == index);

      // Blocks of this cycle
      // They compare with the rank and bank of the lookup, not with the
      // queue inputs, to keep the input ports off the pick path. Both are
      // equal whenever the entry is settled, and an entry that is not
      // settled is no candidate.
      wire [RANK_W-1:0] seen_rank = index_reg[i*INDEX_W+BANK_W+:RANK_W];
      wire [BANK_W-1:0] seen_bank = index_reg[i*INDEX_W+:BANK_W];
      wire row_same_rank = row_rank == seen_rank;
      wire row_scope = prev_pair ? (row_bank[PAIR_W-1:0] == seen_bank[PAIR_W-1:0]) : (row_bank == seen_bank);
      wire bank_mask = (row_same_rank & ((prev_bankop & row_scope) | prev_rankwide)) |
                (col_valid & (col_rank == seen_rank) & (col_bank == seen_bank));
      wire actref_mask = prev_actref & row_same_rank;
      wire [BANK_W-1:0] rbank = ref_bank[seen_rank*BANK_W+:BANK_W];
      wire urgent_block = urgent_all[seen_rank] | (urgent_single[seen_rank] & (rbank == seen_bank)) |
                (urgent_pair[seen_rank] & (rbank[PAIR_W-1:0] == seen_bank[PAIR_W-1:0]));
      wire maint_block = maint_valid & (maint_rank == seen_rank) &
                (maint_rankwide | (maint_pre & (maint_bank == seen_bank)));
      wire mrr_block = mrr_urgent & (mrr_rank == seen_rank);
      wire col_block = bank_mask | urgent_block | maint_block;
      wire act_block = bank_mask | actref_mask | urgent_block | maint_block | mrr_block;
      wire pre_block = bank_mask | mrr_block;

      // Candidates
      wire live = valid[i] & ready[i] & settled;
      assign col_cand[i] = live & hit[i] & col_ok_reg[i] & ~col_block & (dir_match | capped[i]);
      assign act_cand[i] = live & (capped[i] ? act_ok_reg[i] : act_free_reg[i]) & ~act_block;
      assign row_cand[i] = act_cand[i] | (live & capped[i] & ~hit[i] & pre_cap_reg[i] & ~pre_block);
      assign fresh[i] = valid[i] & ready[i] & ~settled;
    end
  endgenerate

endmodule
