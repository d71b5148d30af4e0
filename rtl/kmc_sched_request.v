// Registered refresh, maintenance and MR4 poll requests of the scheduler.
`include "kmc_defs.vh"

module kmc_sched_request (
    input wire clk,
    input wire rst_n,
    input wire traffic_hold,

    // REFRESH REQUESTS
    input wire [            `KMC_RANKS-1:0] ref_req,
    input wire [            `KMC_RANKS-1:0] ref_urgent,
    input wire [ `KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    input wire                              ref_mrr_req,
    input wire [           `KMC_RANK_W-1:0] ref_mrr_rank,
    input wire                              mrr_urgent_now,
    input wire                              mrr_granted,
    input wire [ `KMC_RANKS*`KMC_BANKS-1:0] hit_pending,

    // MAINTENANCE COMMANDS
    input wire                   maint_valid,
    input wire [ `KMC_CMD_W-1:0] maint_type,
    input wire [`KMC_RANK_W-1:0] maint_rank,
    input wire [`KMC_BANK_W-1:0] maint_bank,
    input wire [ `KMC_MRA_W-1:0] maint_mra,
    input wire [ `KMC_MRD_W-1:0] maint_mrd,
    input wire                   maint_taken,

    // READY FLAGS AND MASKS
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] refpb_ok,
    input wire [           `KMC_RANKS-1:0] prea_ok,
    input wire [           `KMC_RANKS-1:0] refab_ok,
    input wire [           `KMC_RANKS-1:0] mrw_ok,
    input wire [           `KMC_RANKS-1:0] mrr_ok,
    input wire [           `KMC_RANKS-1:0] pde_ok,
    input wire [           `KMC_RANKS-1:0] pdx_ok,
    input wire [           `KMC_RANKS-1:0] sre_ok,
    input wire [           `KMC_RANKS-1:0] srx_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_mask,
    input wire [           `KMC_RANKS-1:0] rank_mask,
    input wire [           `KMC_RANKS-1:0] actref_mask,
    input wire                             col_mask,

    // REFRESH REQUESTS SEEN
    output wire [            `KMC_RANKS-1:0] seen_ref_req,
    output wire [            `KMC_RANKS-1:0] seen_ref_urgent,
    output wire [ `KMC_RANKS*`KMC_CMD_W-1:0] seen_ref_type,
    output wire [`KMC_RANKS*`KMC_BANK_W-1:0] seen_ref_bank,
    output wire [ `KMC_RANKS*`KMC_BANKS-1:0] seen_hit_pending,
    output wire [            `KMC_RANKS-1:0] ref_still,

    // MAINTENANCE SEEN
    output wire                             seen_maint_valid,
    output wire [           `KMC_CMD_W-1:0] seen_maint_type,
    output wire [          `KMC_RANK_W-1:0] seen_maint_rank,
    output wire [          `KMC_BANK_W-1:0] seen_maint_bank,
    output wire [           `KMC_MRA_W-1:0] seen_maint_mra,
    output wire [           `KMC_MRD_W-1:0] seen_maint_mrd,
    output wire                             maint_go,
    output wire                             maint_mrr_block,
    output wire [`KMC_RANKS*`KMC_BANKS-1:0] maint_block,

    // MR4 POLL SEEN
    output wire                             mrr_urgent,
    output wire [          `KMC_RANK_W-1:0] mrr_rank,
    output wire                             mrr_go,
    output wire [`KMC_RANKS*`KMC_BANKS-1:0] mrr_block,
    output wire [           `KMC_RANKS-1:0] mrr_rank_hold
);

  localparam NR = `KMC_RANKS;
  localparam NBR = `KMC_BANKS;
  localparam NB = NR * NBR;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam INDEX_W = RANK_W + BANK_W;
  localparam CMD_W = `KMC_CMD_W;
  localparam MRA_W = `KMC_MRA_W;
  localparam MRD_W = `KMC_MRD_W;
  localparam PAIR_W = BANK_W - 1;

  // REQUEST REGISTERS
  reg [NR-1:0] ref_req_reg;
  reg [NR-1:0] ref_urgent_reg;
  reg [NR*CMD_W-1:0] ref_type_reg;
  reg [NR*BANK_W-1:0] ref_bank_reg;
  reg [NB-1:0] hit_pending_reg;
  reg mrr_req_reg;
  reg [RANK_W-1:0] mrr_rank_reg;
  reg mrr_urgent_reg;
  reg maint_valid_reg;
  reg [CMD_W-1:0] maint_type_reg;
  reg [RANK_W-1:0] maint_rank_reg;
  reg [BANK_W-1:0] maint_bank_reg;
  reg [MRA_W-1:0] maint_mra_reg;
  reg [MRD_W-1:0] maint_mrd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_req_reg     <= {NR{1'b0}};
      ref_urgent_reg  <= {NR{1'b0}};
      ref_type_reg    <= {(NR * CMD_W) {1'b0}};
      ref_bank_reg    <= {(NR * BANK_W) {1'b0}};
      hit_pending_reg <= {NB{1'b0}};
      mrr_req_reg     <= 1'b0;
      mrr_rank_reg    <= {RANK_W{1'b0}};
      mrr_urgent_reg  <= 1'b0;
      maint_valid_reg <= 1'b0;
      maint_type_reg  <= `KMC_CMD_NOP;
      maint_rank_reg  <= {RANK_W{1'b0}};
      maint_bank_reg  <= {BANK_W{1'b0}};
      maint_mra_reg   <= {MRA_W{1'b0}};
      maint_mrd_reg   <= {MRD_W{1'b0}};
    end else begin
      ref_req_reg     <= ref_req;
      ref_urgent_reg  <= ref_urgent;
      ref_type_reg    <= ref_type;
      ref_bank_reg    <= ref_bank;
      hit_pending_reg <= hit_pending;
      mrr_req_reg     <= ref_mrr_req;
      mrr_rank_reg    <= ref_mrr_rank;
      // The poll granted now is no longer urgent in the next cycle, because
      // its request is still high in the grant cycle.
      mrr_urgent_reg  <= mrr_urgent_now & ~mrr_granted;
      maint_valid_reg <= maint_valid;
      maint_type_reg  <= maint_type;
      maint_rank_reg  <= maint_rank;
      maint_bank_reg  <= maint_bank;
      maint_mra_reg   <= maint_mra;
      maint_mrd_reg   <= maint_mrd;
    end
  end

  // STILL PRESENTED
  // A request is served only while the input still shows the command that
  // was registered. The compare is the only path from these inputs to the
  // picks, and it stops a grant for a request that was dropped or changed.
  genvar b, r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ref_still
      assign ref_still[r] = ref_req[r] & ref_req_reg[r] &
                (ref_type[r*CMD_W+:CMD_W] == ref_type_reg[r*CMD_W+:CMD_W]) &
                (ref_bank[r*BANK_W+:BANK_W] == ref_bank_reg[r*BANK_W+:BANK_W]);
    end
  endgenerate

  wire maint_still = maint_valid & maint_valid_reg & (maint_type == maint_type_reg) &
        (maint_rank == maint_rank_reg) & (maint_bank == maint_bank_reg) & (maint_mra == maint_mra_reg) &
        (maint_mrd == maint_mrd_reg);
  wire mrr_still = ref_mrr_req & mrr_req_reg & (ref_mrr_rank == mrr_rank_reg);

  // MAINTENANCE
  wire maint_rankwide = (maint_type_reg == `KMC_CMD_PREA) | (maint_type_reg == `KMC_CMD_REFAB) |
        (maint_type_reg == `KMC_CMD_PDE) | (maint_type_reg == `KMC_CMD_PDX) |
        (maint_type_reg == `KMC_CMD_SRE) | (maint_type_reg == `KMC_CMD_SRX) |
        (maint_type_reg == `KMC_CMD_MRW) | (maint_type_reg == `KMC_CMD_MRR);
  wire [INDEX_W-1:0] maint_index = {maint_rank_reg, maint_bank_reg};
  wire [INDEX_W-1:0] maint_pair_low = {maint_rank_reg, 1'b0, maint_bank_reg[PAIR_W-1:0]};
  wire [INDEX_W-1:0] maint_pair_high = {maint_rank_reg, 1'b1, maint_bank_reg[PAIR_W-1:0]};
  reg maint_flag;

  always @* begin
    case (maint_type_reg)
      `KMC_CMD_PRE: maint_flag = pre_ok[maint_index] & ~bank_mask[maint_index];
      `KMC_CMD_PREA: maint_flag = prea_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_REFAB: maint_flag = refab_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_REFPB:
      maint_flag = refpb_ok[maint_index] & ~bank_mask[maint_index] & ~actref_mask[maint_rank_reg];
      `KMC_CMD_REFP2B:
      maint_flag = refpb_ok[maint_pair_low] & refpb_ok[maint_pair_high] & ~bank_mask[maint_pair_low] &
                ~bank_mask[maint_pair_high] & ~actref_mask[maint_rank_reg];
      `KMC_CMD_PDE: maint_flag = pde_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_PDX: maint_flag = pdx_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_SRE: maint_flag = sre_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_SRX: maint_flag = srx_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_MRW: maint_flag = mrw_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg];
      `KMC_CMD_MRR: maint_flag = mrr_ok[maint_rank_reg] & ~rank_mask[maint_rank_reg] & ~col_mask;
      default: maint_flag = 1'b0;
    endcase
  end

  // Skip the maintenance request while its command is in the pick register,
  // because maint_valid drops only in the cycle after maint_ready.
  assign maint_go = maint_still & ~maint_taken & maint_flag;
  assign maint_mrr_block = maint_valid_reg & (maint_type_reg == `KMC_CMD_MRR);

  // A rank-wide maintenance command keeps ACTs and column picks off its
  // rank until it is placed, so closed banks stay closed for it.
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_maint_block
      localparam [INDEX_W-1:0] INDEX = b;
      assign maint_block[b] = maint_valid_reg & ((maint_rankwide & (maint_rank_reg == INDEX[INDEX_W-1:BANK_W])) |
                ((maint_type_reg == `KMC_CMD_PRE) & (maint_index == INDEX)));
    end
  endgenerate

  // MR4 POLL
  assign mrr_go = mrr_still & mrr_ok[mrr_rank_reg] & ~rank_mask[mrr_rank_reg] & ~col_mask & ~traffic_hold;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_mrr_block
      localparam [INDEX_W-1:0] INDEX = b;
      assign mrr_block[b] = mrr_urgent_reg & (mrr_rank_reg == INDEX[INDEX_W-1:BANK_W]);
    end
    for (r = 0; r < NR; r = r + 1) begin : g_mrr_rank_hold
      localparam [RANK_W-1:0] RANK = r;
      assign mrr_rank_hold[r] = mrr_urgent_reg & (mrr_rank_reg == RANK);
    end
  endgenerate

  assign seen_ref_req     = ref_req_reg;
  assign seen_ref_urgent  = ref_urgent_reg;
  assign seen_ref_type    = ref_type_reg;
  assign seen_ref_bank    = ref_bank_reg;
  assign seen_hit_pending = hit_pending_reg;
  assign seen_maint_valid = maint_valid_reg;
  assign seen_maint_type  = maint_type_reg;
  assign seen_maint_rank  = maint_rank_reg;
  assign seen_maint_bank  = maint_bank_reg;
  assign seen_maint_mra   = maint_mra_reg;
  assign seen_maint_mrd   = maint_mrd_reg;
  assign mrr_urgent       = mrr_urgent_reg;
  assign mrr_rank         = mrr_rank_reg;

endmodule
