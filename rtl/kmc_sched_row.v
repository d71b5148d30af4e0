// Priority of the row slot among maintenance, refresh, entries and precharges.
`include "kmc_defs.vh"

module kmc_sched_row (
    // MAINTENANCE AND MR4 POLL
    input wire                   maint_go,
    input wire [ `KMC_CMD_W-1:0] maint_type,
    input wire [`KMC_RANK_W-1:0] maint_rank,
    input wire [`KMC_BANK_W-1:0] maint_bank,
    input wire [ `KMC_MRA_W-1:0] maint_mra,
    input wire [ `KMC_MRD_W-1:0] maint_mrd,
    input wire                   mrr_urgent,
    input wire                   mrr_go,
    input wire [`KMC_RANK_W-1:0] ref_mrr_rank,

    // REFRESH
    input wire [            `KMC_RANKS-1:0] urgent_any,
    input wire [            `KMC_RANKS-1:0] normal_any,
    input wire [            `KMC_RANKS-1:0] ref_do_prea,
    input wire [            `KMC_RANKS-1:0] ref_do_pre,
    input wire [ `KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    input wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_pre_bank,

    // ENTRIES AND PRECHARGES
    input wire                               entry_go,
    input wire                               entry_is_act,
    input wire [            `KMC_RANK_W-1:0] entry_rank,
    input wire [            `KMC_BANK_W-1:0] entry_bank,
    input wire [             `KMC_ROW_W-1:0] entry_row,
    input wire                               bypass_go,
    input wire [            `KMC_RANK_W-1:0] bypass_rank,
    input wire [            `KMC_BANK_W-1:0] bypass_bank,
    input wire [             `KMC_ROW_W-1:0] bypass_row,
    input wire                               miss_any,
    input wire [`KMC_RANK_W+`KMC_BANK_W-1:0] miss_index,
    input wire                               idle_any,
    input wire [`KMC_RANK_W+`KMC_BANK_W-1:0] idle_index,

    // ROW PICK
    output reg                   row_next_valid,
    output reg [ `KMC_CMD_W-1:0] row_next_type,
    output reg [`KMC_RANK_W-1:0] row_next_rank,
    output reg [`KMC_BANK_W-1:0] row_next_bank,
    output reg [ `KMC_ROW_W-1:0] row_next_row,
    output reg [ `KMC_MRA_W-1:0] row_next_mra,
    output reg [ `KMC_MRD_W-1:0] row_next_mrd,
    output reg [`KMC_CTAG_W-1:0] row_next_ctag,
    output reg                   maint_take,
    output reg [ `KMC_RANKS-1:0] ref_take,
    output reg                   mrr_take,
    output reg                   entry_take,
    output reg                   bypass_take
);

  localparam NR = `KMC_RANKS;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam CMD_W = `KMC_CMD_W;
  localparam MRA_W = `KMC_MRA_W;
  localparam MRD_W = `KMC_MRD_W;
  localparam PAIR_W = BANK_W - 1;

  localparam [MRA_W-1:0] MR4_ADDR = 8'd4;
  localparam OWNER_MAINT = 1'b0;
  localparam OWNER_REF = 1'b1;

  reg     ref_found;
  integer rank_loop;

  // Refresh of one rank, precharging its open target banks first
  task automatic take_refresh;
    input integer rank_number;
    begin
      row_next_valid = 1'b1;
      row_next_rank  = rank_number[RANK_W-1:0];
      if (ref_do_prea[rank_number]) begin
        row_next_type = `KMC_CMD_PREA;
      end else if (ref_do_pre[rank_number]) begin
        row_next_type = `KMC_CMD_PRE;
        row_next_bank = ref_pre_bank[rank_number*BANK_W+:BANK_W];
      end else begin
        row_next_type = ref_type[rank_number*CMD_W+:CMD_W];
        row_next_bank = (ref_type[rank_number*CMD_W+:CMD_W] == `KMC_CMD_REFP2B) ?
                    {1'b0, ref_bank[rank_number*BANK_W+:PAIR_W]} : ref_bank[rank_number*BANK_W+:BANK_W];
        ref_take[rank_number] = 1'b1;
      end
    end
  endtask

  always @* begin
    row_next_valid = 1'b0;
    row_next_type  = `KMC_CMD_NOP;
    row_next_rank  = {RANK_W{1'b0}};
    row_next_bank  = {BANK_W{1'b0}};
    row_next_row   = {ROW_W{1'b0}};
    row_next_mra   = {MRA_W{1'b0}};
    row_next_mrd   = {MRD_W{1'b0}};
    row_next_ctag  = {CTAG_W{1'b0}};
    maint_take     = 1'b0;
    ref_take       = {NR{1'b0}};
    mrr_take       = 1'b0;
    entry_take     = 1'b0;
    bypass_take    = 1'b0;
    ref_found      = 1'b0;

    if (maint_go) begin
      row_next_valid = 1'b1;
      row_next_type = maint_type;
      row_next_rank = maint_rank;
      row_next_bank = maint_bank;
      row_next_mra = maint_mra;
      row_next_mrd = maint_mrd;
      // A microcode MRR of MR4 is marked so that refresh takes its rate code
      row_next_ctag = {
        {(CTAG_W - RANK_W - 2) {1'b0}}, maint_mra == MR4_ADDR, maint_rank, OWNER_MAINT
      };
      maint_take = 1'b1;
    end else if (mrr_urgent & mrr_go) begin
      row_next_valid = 1'b1;
      row_next_type  = `KMC_CMD_MRR;
      row_next_rank  = ref_mrr_rank;
      row_next_mra   = MR4_ADDR;
      row_next_ctag  = {{(CTAG_W - RANK_W - 1) {1'b0}}, ref_mrr_rank, OWNER_REF};
      mrr_take       = 1'b1;
    end else if (|urgent_any) begin
      for (rank_loop = 0; rank_loop < NR; rank_loop = rank_loop + 1) begin
        if (urgent_any[rank_loop] && !ref_found) begin
          take_refresh(rank_loop);
          ref_found = 1'b1;
        end
      end
    end else if (entry_go) begin
      row_next_valid = 1'b1;
      row_next_type  = entry_is_act ? `KMC_CMD_ACT : `KMC_CMD_PRE;
      row_next_rank  = entry_rank;
      row_next_bank  = entry_bank;
      row_next_row   = entry_is_act ? entry_row : {ROW_W{1'b0}};
      entry_take     = 1'b1;
    end else if (bypass_go) begin
      row_next_valid = 1'b1;
      row_next_type  = `KMC_CMD_ACT;
      row_next_rank  = bypass_rank;
      row_next_bank  = bypass_bank;
      row_next_row   = bypass_row;
      bypass_take    = 1'b1;
    end else if (miss_any) begin
      row_next_valid = 1'b1;
      row_next_type = `KMC_CMD_PRE;
      {row_next_rank, row_next_bank} = miss_index;
    end else if (|normal_any) begin
      for (rank_loop = 0; rank_loop < NR; rank_loop = rank_loop + 1) begin
        if (normal_any[rank_loop] && !ref_found) begin
          take_refresh(rank_loop);
          ref_found = 1'b1;
        end
      end
    end else if (mrr_go) begin
      row_next_valid = 1'b1;
      row_next_type  = `KMC_CMD_MRR;
      row_next_rank  = ref_mrr_rank;
      row_next_mra   = MR4_ADDR;
      row_next_ctag  = {{(CTAG_W - RANK_W - 1) {1'b0}}, ref_mrr_rank, OWNER_REF};
      mrr_take       = 1'b1;
    end else if (idle_any) begin
      row_next_valid = 1'b1;
      row_next_type = `KMC_CMD_PRE;
      {row_next_rank, row_next_bank} = idle_index;
    end
  end

endmodule
