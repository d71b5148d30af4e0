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

  // SOURCES AHEAD OF THE ENTRIES
  // Resolved apart from the entry pick, which arrives last, so that the
  // entry and bypass selects sit at the end of the row pick.
  reg              high_valid;
  reg [ CMD_W-1:0] high_type;
  reg [RANK_W-1:0] high_rank;
  reg [BANK_W-1:0] high_bank;
  reg [ MRA_W-1:0] high_mra;
  reg [ MRD_W-1:0] high_mrd;
  reg [CTAG_W-1:0] high_ctag;
  reg              high_maint;
  reg              high_mrr;
  reg [    NR-1:0] high_ref;

  always @* begin
    high_valid = 1'b0;
    high_type  = `KMC_CMD_NOP;
    high_rank  = {RANK_W{1'b0}};
    high_bank  = {BANK_W{1'b0}};
    high_mra   = {MRA_W{1'b0}};
    high_mrd   = {MRD_W{1'b0}};
    high_ctag  = {CTAG_W{1'b0}};
    high_maint = 1'b0;
    high_mrr   = 1'b0;
    high_ref   = {NR{1'b0}};
    if (maint_go) begin
      high_valid = 1'b1;
      high_type  = maint_type;
      high_rank  = maint_rank;
      high_bank  = maint_bank;
      high_mra   = maint_mra;
      high_mrd   = maint_mrd;
      // A microcode MRR of MR4 is marked so that refresh takes its rate code
      high_ctag  = {{(CTAG_W - RANK_W - 2) {1'b0}}, maint_mra == MR4_ADDR, maint_rank, OWNER_MAINT};
      high_maint = 1'b1;
    end else if (mrr_urgent & mrr_go) begin
      high_valid = 1'b1;
      high_type  = `KMC_CMD_MRR;
      high_rank  = ref_mrr_rank;
      high_mra   = MR4_ADDR;
      high_ctag  = {{(CTAG_W - RANK_W - 1) {1'b0}}, ref_mrr_rank, OWNER_REF};
      high_mrr   = 1'b1;
    end else if (|urgent_any) begin
      high_valid = 1'b1;
      {high_type, high_bank} = urgent_step[STEP_W-2:0];
      high_rank = urgent_rank;
      high_ref[urgent_rank] = urgent_step[STEP_W-1];
    end
  end

  // SOURCES BEHIND THE ENTRIES
  reg              low_valid;
  reg [ CMD_W-1:0] low_type;
  reg [RANK_W-1:0] low_rank;
  reg [BANK_W-1:0] low_bank;
  reg [ MRA_W-1:0] low_mra;
  reg [CTAG_W-1:0] low_ctag;
  reg              low_mrr;
  reg [    NR-1:0] low_ref;

  always @* begin
    low_valid = 1'b0;
    low_type  = `KMC_CMD_NOP;
    low_rank  = {RANK_W{1'b0}};
    low_bank  = {BANK_W{1'b0}};
    low_mra   = {MRA_W{1'b0}};
    low_ctag  = {CTAG_W{1'b0}};
    low_mrr   = 1'b0;
    low_ref   = {NR{1'b0}};
    if (miss_any) begin
      low_valid = 1'b1;
      low_type = `KMC_CMD_PRE;
      {low_rank, low_bank} = miss_index;
    end else if (|normal_any) begin
      low_valid = 1'b1;
      {low_type, low_bank} = normal_step[STEP_W-2:0];
      low_rank = normal_rank;
      low_ref[normal_rank] = normal_step[STEP_W-1];
    end else if (mrr_go) begin
      low_valid = 1'b1;
      low_type  = `KMC_CMD_MRR;
      low_rank  = ref_mrr_rank;
      low_mra   = MR4_ADDR;
      low_ctag  = {{(CTAG_W - RANK_W - 1) {1'b0}}, ref_mrr_rank, OWNER_REF};
      low_mrr   = 1'b1;
    end else if (idle_any) begin
      low_valid = 1'b1;
      low_type = `KMC_CMD_PRE;
      {low_rank, low_bank} = idle_index;
    end
  end

  // FINAL SELECT
  always @* begin
    row_next_valid = low_valid;
    row_next_type  = low_type;
    row_next_rank  = low_rank;
    row_next_bank  = low_bank;
    row_next_row   = {ROW_W{1'b0}};
    row_next_mra   = low_mra;
    row_next_mrd   = {MRD_W{1'b0}};
    row_next_ctag  = low_ctag;
    maint_take     = 1'b0;
    ref_take       = low_ref;
    mrr_take       = low_mrr;
    bypass_take    = 1'b0;
    if (high_valid) begin
      row_next_valid = 1'b1;
      row_next_type  = high_type;
      row_next_rank  = high_rank;
      row_next_bank  = high_bank;
      row_next_mra   = high_mra;
      row_next_mrd   = high_mrd;
      row_next_ctag  = high_ctag;
      maint_take     = high_maint;
      ref_take       = high_ref;
      mrr_take       = high_mrr;
    end else if (entry_go) begin
      row_next_valid = 1'b1;
      row_next_type  = entry_is_act ? `KMC_CMD_ACT : `KMC_CMD_PRE;
      row_next_rank  = entry_rank;
      row_next_bank  = entry_bank;
      row_next_row   = entry_is_act ? entry_row : {ROW_W{1'b0}};
      row_next_mra   = {MRA_W{1'b0}};
      row_next_ctag  = {CTAG_W{1'b0}};
      ref_take       = {NR{1'b0}};
      mrr_take       = 1'b0;
    end else if (bypass_go) begin
      row_next_valid = 1'b1;
      row_next_type  = `KMC_CMD_ACT;
      row_next_rank  = bypass_rank;
      row_next_bank  = bypass_bank;
      row_next_row   = bypass_row;
      row_next_mra   = {MRA_W{1'b0}};
      row_next_ctag  = {CTAG_W{1'b0}};
      ref_take       = {NR{1'b0}};
      mrr_take       = 1'b0;
      bypass_take    = 1'b1;
    end
  end

endmodule
