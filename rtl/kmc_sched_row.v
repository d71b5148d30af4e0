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

  localparam STEP_W = 1 + CMD_W + BANK_W;

  // Refresh step of one rank, precharging its open target banks first. The
  // top bit is set when the step is the refresh itself.
  function automatic [STEP_W-1:0] refresh_step;
    input integer rank_number;
    reg [CMD_W-1:0] kind;
    begin
      kind = ref_type[rank_number*CMD_W+:CMD_W];
      if (ref_do_prea[rank_number]) begin
        refresh_step = {1'b0, `KMC_CMD_PREA, {BANK_W{1'b0}}};
      end else if (ref_do_pre[rank_number]) begin
        refresh_step = {1'b0, `KMC_CMD_PRE, ref_pre_bank[rank_number*BANK_W+:BANK_W]};
      end else begin
        refresh_step = {
          1'b1,
          kind,
          (kind == `KMC_CMD_REFP2B) ? {1'b0, ref_bank[rank_number*BANK_W+:PAIR_W]} :
              ref_bank[rank_number*BANK_W+:BANK_W]
        };
      end
    end
  endfunction

  // REFRESH OF THE FIRST RANK ASKING
  reg     [STEP_W-1:0] urgent_step;
  reg     [RANK_W-1:0] urgent_rank;
  reg     [STEP_W-1:0] normal_step;
  reg     [RANK_W-1:0] normal_rank;
  integer              rank_loop;

  always @* begin
    urgent_step = {STEP_W{1'b0}};
    urgent_rank = {RANK_W{1'b0}};
    normal_step = {STEP_W{1'b0}};
    normal_rank = {RANK_W{1'b0}};
    for (rank_loop = NR - 1; rank_loop >= 0; rank_loop = rank_loop - 1) begin
      if (urgent_any[rank_loop]) begin
        urgent_step = refresh_step(rank_loop);
        urgent_rank = rank_loop[RANK_W-1:0];
      end
      if (normal_any[rank_loop]) begin
        normal_step = refresh_step(rank_loop);
        normal_rank = rank_loop[RANK_W-1:0];
      end
    end
  end

  // ROW SOURCES
  // Every source is packed as valid, type, rank, bank, MR address, tag, MR4
  // poll take and refresh take, so that one select serves them all.
  localparam SOURCE_W = 1 + CMD_W + RANK_W + BANK_W + MRA_W + CTAG_W + 1 + NR;
  localparam [SOURCE_W-1:0] NO_SOURCE = {1'b0, `KMC_CMD_NOP, {(SOURCE_W - 1 - CMD_W) {1'b0}}};

  function automatic [SOURCE_W-1:0] command_source;
    input [CMD_W-1:0] kind;
    input [RANK_W-1:0] rank;
    input [BANK_W-1:0] bank;
    begin
      command_source = {1'b1, kind, rank, bank, {MRA_W{1'b0}}, {CTAG_W{1'b0}}, 1'b0, {NR{1'b0}}};
    end
  endfunction

  function automatic [SOURCE_W-1:0] refresh_source;
    input [STEP_W-1:0] step;
    input [RANK_W-1:0] rank;
    reg [NR-1:0] take;
    begin
      take = {NR{1'b0}};
      take[rank] = step[STEP_W-1];
      refresh_source = {
        1'b1,
        step[STEP_W-2:BANK_W],
        rank,
        step[BANK_W-1:0],
        {MRA_W{1'b0}},
        {CTAG_W{1'b0}},
        1'b0,
        take
      };
    end
  endfunction

  function automatic [SOURCE_W-1:0] poll_source;
    input [RANK_W-1:0] rank;
    begin
      poll_source = {
        1'b1,
        `KMC_CMD_MRR,
        rank,
        {BANK_W{1'b0}},
        MR4_ADDR,
        {{(CTAG_W - RANK_W - 1) {1'b0}}, rank, OWNER_REF},
        1'b1,
        {NR{1'b0}}
      };
    end
  endfunction

  // SOURCES AHEAD OF THE ENTRIES
  // Resolved apart from the entry pick, which arrives last, so that the
  // entry and bypass selects sit at the end of the row pick.
  reg [SOURCE_W-1:0] high_source;
  reg [   MRD_W-1:0] high_mrd;
  reg                high_maint;

  always @* begin
    high_source = NO_SOURCE;
    high_mrd    = {MRD_W{1'b0}};
    high_maint  = 1'b0;
    if (maint_go) begin
      // A microcode MRR of MR4 is marked so that refresh takes its rate code
      high_source = {
        1'b1,
        maint_type,
        maint_rank,
        maint_bank,
        maint_mra,
        {{(CTAG_W - RANK_W - 2) {1'b0}}, maint_mra == MR4_ADDR, maint_rank, OWNER_MAINT},
        1'b0,
        {NR{1'b0}}
      };
      high_mrd = maint_mrd;
      high_maint = 1'b1;
    end else if (mrr_urgent & mrr_go) begin
      high_source = poll_source(ref_mrr_rank);
    end else if (|urgent_any) begin
      high_source = refresh_source(urgent_step, urgent_rank);
    end
  end

  // SOURCES BEHIND THE ENTRIES
  reg [SOURCE_W-1:0] low_source;

  always @* begin
    low_source = NO_SOURCE;
    if (miss_any) begin
      low_source = command_source(`KMC_CMD_PRE, miss_index[BANK_W+:RANK_W], miss_index[BANK_W-1:0]);
    end else if (|normal_any) begin
      low_source = refresh_source(normal_step, normal_rank);
    end else if (mrr_go) begin
      low_source = poll_source(ref_mrr_rank);
    end else if (idle_any) begin
      low_source = command_source(`KMC_CMD_PRE, idle_index[BANK_W+:RANK_W], idle_index[BANK_W-1:0]);
    end
  end

  // FINAL SELECT
  // The source is an AND-OR of one-hot takes, because the entry and bypass
  // picks arrive last and a priority chain would put them at its far end.
  wire high_take = high_source[SOURCE_W-1];
  wire entry_take = ~high_take & entry_go;
  wire bypass_won = ~high_take & ~entry_go & bypass_go;
  wire low_take = ~high_take & ~entry_go & ~bypass_go;
  wire [SOURCE_W-1:0] entry_source = command_source(
      entry_is_act ? `KMC_CMD_ACT : `KMC_CMD_PRE, entry_rank, entry_bank
  );
  wire [SOURCE_W-1:0] bypass_source = command_source(`KMC_CMD_ACT, bypass_rank, bypass_bank);
  wire [SOURCE_W-1:0] row_source = ({SOURCE_W{high_take}} & high_source) |
      ({SOURCE_W{entry_take}} & entry_source) | ({SOURCE_W{bypass_won}} & bypass_source) |
      ({SOURCE_W{low_take}} & low_source);

  always @* begin
    row_next_row = {ROW_W{1'b0}};
    row_next_mrd = {MRD_W{1'b0}};
    maint_take   = 1'b0;
    bypass_take  = 1'b0;
    if (high_take) begin
      row_next_mrd = high_mrd;
      maint_take   = high_maint;
    end else if (entry_go) begin
      row_next_row = entry_is_act ? entry_row : {ROW_W{1'b0}};
    end else if (bypass_go) begin
      row_next_row = bypass_row;
      bypass_take  = 1'b1;
    end
    {row_next_valid, row_next_type, row_next_rank, row_next_bank, row_next_mra, row_next_ctag, mrr_take,
     ref_take} = row_source;
  end

endmodule
