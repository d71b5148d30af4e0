// First-ready, oldest-first row and column picks of one channel.
`include "kmc_defs.vh"

module kmc_sched (
    input wire clk,
    input wire rst_n,

    // SETTINGS
    input wire [ 5:0] wm_high,
    input wire [ 5:0] wm_low,
    input wire [15:0] idle_close,
    input wire        traffic_hold,

    // READ QUEUE
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_valid,
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_ready,
    input wire [   `KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank,
    input wire [   `KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank,
    input wire [    `KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row,
    input wire [   `KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rdq_lcol,
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_hit,
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_urgent,
    input wire [               `KMC_RDQ_DEPTH-1:0] rdq_capped,
    input wire [   `KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rdq_ctag,
    input wire [`KMC_RDQ_DEPTH*`KMC_RDQ_DEPTH-1:0] rdq_older,

    // WRITE QUEUE
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_valid,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_ready,
    input wire [   `KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank,
    input wire [   `KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank,
    input wire [    `KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row,
    input wire [   `KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wrq_lcol,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_hit,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_urgent,
    input wire [               `KMC_WRQ_DEPTH-1:0] wrq_capped,
    input wire [`KMC_WRQ_DEPTH*`KMC_WRQ_DEPTH-1:0] wrq_older,

    // QUEUE SUMMARY
    // The direction reads the ready flags, not the read count
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `KMC_RDQ_IDX_W:0] rdq_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [         `KMC_WRQ_IDX_W:0] wrq_count,
    input wire                             rd_wait_wr,
    input wire                             wr_wait_rd,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_busy,

    // READY FLAGS
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] act_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] refpb_ok,
    input wire [           `KMC_RANKS-1:0] prea_ok,
    input wire [           `KMC_RANKS-1:0] refab_ok,
    input wire [           `KMC_RANKS-1:0] mrw_ok,
    input wire [           `KMC_RANKS-1:0] mrr_ok,
    input wire [           `KMC_RANKS-1:0] pde_ok,
    input wire [           `KMC_RANKS-1:0] pdx_ok,
    input wire [           `KMC_RANKS-1:0] sre_ok,
    input wire [           `KMC_RANKS-1:0] srx_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,

    // REFRESH REQUESTS
    input  wire [            `KMC_RANKS-1:0] ref_req,
    input  wire [            `KMC_RANKS-1:0] ref_urgent,
    input  wire [ `KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input  wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    output wire [            `KMC_RANKS-1:0] ref_grant,
    input  wire                              ref_mrr_req,
    input  wire [           `KMC_RANK_W-1:0] ref_mrr_rank,
    output wire                              ref_mrr_grant,

    // MAINTENANCE COMMANDS
    input  wire                   maint_valid,
    input  wire [ `KMC_CMD_W-1:0] maint_type,
    input  wire [`KMC_RANK_W-1:0] maint_rank,
    input  wire [`KMC_BANK_W-1:0] maint_bank,
    input  wire [ `KMC_MRA_W-1:0] maint_mra,
    input  wire [ `KMC_MRD_W-1:0] maint_mrd,
    output wire                   maint_ready,

    // PICK REGISTERS
    output wire                      row_cmd_valid,
    output wire [    `KMC_CMD_W-1:0] row_cmd_type,
    output wire [   `KMC_RANK_W-1:0] row_cmd_rank,
    output wire [   `KMC_BANK_W-1:0] row_cmd_bank,
    output wire [    `KMC_ROW_W-1:0] row_cmd_row,
    output wire [    `KMC_MRA_W-1:0] row_cmd_mra,
    output wire [    `KMC_MRD_W-1:0] row_cmd_mrd,
    output wire [   `KMC_CTAG_W-1:0] row_cmd_ctag,
    output wire                      col_cmd_valid,
    output wire                      col_cmd_write,
    output wire [   `KMC_RANK_W-1:0] col_cmd_rank,
    output wire [   `KMC_BANK_W-1:0] col_cmd_bank,
    output wire [   `KMC_LCOL_W-1:0] col_cmd_lcol,
    output wire [   `KMC_CTAG_W-1:0] col_cmd_ctag,
    output wire [`KMC_RDQ_IDX_W-1:0] col_cmd_index
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam RI = `KMC_RDQ_IDX_W;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam NR = `KMC_RANKS;
  localparam NBR = `KMC_BANKS;
  localparam NB = NR * NBR;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam INDEX_W = RANK_W + BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam CMD_W = `KMC_CMD_W;
  localparam MRA_W = `KMC_MRA_W;
  localparam MRD_W = `KMC_MRD_W;
  localparam IDLE_W = 16;
  localparam PAIR_W = BANK_W - 1;
  localparam MRR_WAIT_W = 6;
  localparam [MRR_WAIT_W-1:0] MRR_URGENT_WAIT = 6'd32;

  localparam [MRA_W-1:0] MR4_ADDR = 8'd4;
  localparam OWNER_MAINT = 1'b0;
  localparam OWNER_REF = 1'b1;

  // PICK REGISTERS
  reg row_valid_reg;
  reg [CMD_W-1:0] row_type_reg;
  reg [RANK_W-1:0] row_rank_reg;
  reg [BANK_W-1:0] row_bank_reg;
  reg [ROW_W-1:0] row_row_reg;
  reg [MRA_W-1:0] row_mra_reg;
  reg [MRD_W-1:0] row_mrd_reg;
  reg [CTAG_W-1:0] row_ctag_reg;
  reg col_valid_reg;
  reg col_write_reg;
  reg [RANK_W-1:0] col_rank_reg;
  reg [BANK_W-1:0] col_bank_reg;
  reg [LCOL_W-1:0] col_lcol_reg;
  reg [CTAG_W-1:0] col_ctag_reg;
  reg [RI-1:0] col_index_reg;
  reg maint_ready_reg;
  reg [NR-1:0] ref_grant_reg;
  reg ref_mrr_grant_reg;
  reg dir_write_reg;
  reg cap_turn_reg;  // queue preferred when both have capped row picks
  reg [NB*IDLE_W-1:0] idle_count_reg;
  reg [MRR_WAIT_W-1:0] mrr_wait_reg;  // cycles the MR4 poll has waited

  // MASKS FOR THE PICK BEING PLACED
  // Derive them from the pick registers, because the ready flags of this
  // cycle do not include the command placed now.
  wire prev_rankwide = row_valid_reg & ((row_type_reg == `KMC_CMD_PREA) | (row_type_reg == `KMC_CMD_REFAB) |
        (row_type_reg == `KMC_CMD_PDE) | (row_type_reg == `KMC_CMD_PDX) | (row_type_reg == `KMC_CMD_SRE) |
        (row_type_reg == `KMC_CMD_SRX) | (row_type_reg == `KMC_CMD_MRW) | (row_type_reg == `KMC_CMD_MRR));
  wire prev_refbank = row_valid_reg & ((row_type_reg == `KMC_CMD_REFPB) | (row_type_reg == `KMC_CMD_REFP2B));
  wire prev_actref = prev_refbank | (row_valid_reg & (row_type_reg == `KMC_CMD_ACT));
  wire prev_pair = row_valid_reg & (row_type_reg == `KMC_CMD_REFP2B);
  wire prev_bankop = prev_actref | (row_valid_reg & (row_type_reg == `KMC_CMD_PRE));
  wire col_mask = col_valid_reg | (row_valid_reg & (row_type_reg == `KMC_CMD_MRR));

  wire [NB-1:0] bank_mask;
  wire [NR-1:0] rank_mask;
  wire [NR-1:0] actref_mask;

  genvar b, r, i;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank_mask
      localparam [INDEX_W-1:0] INDEX = b;
      wire row_same_rank = (row_rank_reg == INDEX[INDEX_W-1:BANK_W]);
      wire row_scope = prev_pair ? (row_bank_reg[PAIR_W-1:0] == INDEX[PAIR_W-1:0]) :
                (row_bank_reg == INDEX[BANK_W-1:0]);
      assign bank_mask[b] = (row_same_rank & ((prev_bankop & row_scope) | prev_rankwide)) |
                (col_valid_reg & ({col_rank_reg, col_bank_reg} == INDEX));
    end
    for (r = 0; r < NR; r = r + 1) begin : g_rank_mask
      localparam [RANK_W-1:0] RANK = r;
      assign rank_mask[r] = (row_valid_reg & (row_rank_reg == RANK)) |
                (col_valid_reg & (col_rank_reg == RANK));
      assign actref_mask[r] = prev_actref & (row_rank_reg == RANK);
    end
  endgenerate

  // QUEUE SUMMARY PER BANK
  wire [RDQ*INDEX_W-1:0] rd_index;
  wire [WRQ*INDEX_W-1:0] wr_index;
  reg  [         NB-1:0] rd_hits;
  reg  [         NB-1:0] wr_hits;
  reg  [         NB-1:0] capped_miss;
  reg  [         NB-1:0] capped_hit;
  reg  [         NB-1:0] rd_busy;
  reg  [         NB-1:0] wr_busy;

  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_rd_index
      assign rd_index[i*INDEX_W+:INDEX_W] = {
        rdq_rank[i*RANK_W+:RANK_W], rdq_bank[i*BANK_W+:BANK_W]
      };
    end
    for (i = 0; i < WRQ; i = i + 1) begin : g_wr_index
      assign wr_index[i*INDEX_W+:INDEX_W] = {
        wrq_rank[i*RANK_W+:RANK_W], wrq_bank[i*BANK_W+:BANK_W]
      };
    end
  endgenerate

  integer bank_loop;
  integer entry_loop;
  localparam [NB-1:0] ONE_BANK = 1;

  always @* begin
    rd_hits = {NB{1'b0}};
    wr_hits = {NB{1'b0}};
    capped_miss = {NB{1'b0}};
    capped_hit = {NB{1'b0}};
    rd_busy = {NB{1'b0}};
    wr_busy = {NB{1'b0}};
    for (entry_loop = 0; entry_loop < RDQ; entry_loop = entry_loop + 1) begin
      rd_busy = rd_busy | ({NB{rdq_valid[entry_loop]}} & (ONE_BANK << rd_index[entry_loop*INDEX_W+:INDEX_W]));
      rd_hits = rd_hits | ({NB{rdq_valid[entry_loop] & rdq_hit[entry_loop]}} &
                (ONE_BANK << rd_index[entry_loop*INDEX_W+:INDEX_W]));
      capped_miss = capped_miss | ({NB{rdq_valid[entry_loop] & rdq_ready[entry_loop] &
                rdq_capped[entry_loop] & ~rdq_hit[entry_loop]}} & (ONE_BANK << rd_index[entry_loop*INDEX_W+:INDEX_W]));
      capped_hit = capped_hit | ({NB{rdq_valid[entry_loop] & rdq_ready[entry_loop] &
                rdq_capped[entry_loop] & rdq_hit[entry_loop]}} & (ONE_BANK << rd_index[entry_loop*INDEX_W+:INDEX_W]));
    end
    for (entry_loop = 0; entry_loop < WRQ; entry_loop = entry_loop + 1) begin
      wr_busy = wr_busy | ({NB{wrq_valid[entry_loop]}} & (ONE_BANK << wr_index[entry_loop*INDEX_W+:INDEX_W]));
      wr_hits = wr_hits | ({NB{wrq_valid[entry_loop] & wrq_hit[entry_loop]}} &
                (ONE_BANK << wr_index[entry_loop*INDEX_W+:INDEX_W]));
      capped_miss = capped_miss | ({NB{wrq_valid[entry_loop] & wrq_ready[entry_loop] &
                wrq_capped[entry_loop] & ~wrq_hit[entry_loop]}} & (ONE_BANK << wr_index[entry_loop*INDEX_W+:INDEX_W]));
      capped_hit = capped_hit | ({NB{wrq_valid[entry_loop] & wrq_ready[entry_loop] &
                wrq_capped[entry_loop] & wrq_hit[entry_loop]}} & (ONE_BANK << wr_index[entry_loop*INDEX_W+:INDEX_W]));
    end
  end

  // A capped entry that needs another row stops row hits to its bank, once
  // no capped row hit is left there.
  wire [NB-1:0] cap_block = capped_miss & ~capped_hit;

  // Only hits that can be picked in the current direction keep a page open.
  // Hits of the other direction would otherwise hold a page against misses
  // of this one while the watermarks keep the direction.
  wire [NB-1:0] hit_pending = (dir_write_reg ? wr_hits : rd_hits) | capped_hit;

  // REFRESH TARGETS
  wire [NB-1:0] ref_target;
  wire [NB-1:0] urgent_block;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_ref_target
      localparam integer RANK = b >> BANK_W;
      localparam [INDEX_W-1:0] INDEX = b;
      localparam [BANK_W-1:0] BANK = INDEX[BANK_W-1:0];
      wire [ CMD_W-1:0] rtype = ref_type[RANK*CMD_W+:CMD_W];
      wire [BANK_W-1:0] rbank = ref_bank[RANK*BANK_W+:BANK_W];
      assign ref_target[b] = (rtype == `KMC_CMD_REFAB) | ((rtype == `KMC_CMD_REFPB) & (rbank == BANK)) |
                ((rtype == `KMC_CMD_REFP2B) & (rbank[PAIR_W-1:0] == BANK[PAIR_W-1:0]));
      assign urgent_block[b] = ref_req[RANK] & ref_urgent[RANK] & ref_target[b];
    end
  endgenerate

  // MAINTENANCE
  wire maint_rankwide = (maint_type == `KMC_CMD_PREA) | (maint_type == `KMC_CMD_REFAB) |
        (maint_type == `KMC_CMD_PDE) | (maint_type == `KMC_CMD_PDX) | (maint_type == `KMC_CMD_SRE) |
        (maint_type == `KMC_CMD_SRX) | (maint_type == `KMC_CMD_MRW) | (maint_type == `KMC_CMD_MRR);
  wire [INDEX_W-1:0] maint_index = {maint_rank, maint_bank};
  wire [INDEX_W-1:0] maint_pair_low = {maint_rank, 1'b0, maint_bank[PAIR_W-1:0]};
  wire [INDEX_W-1:0] maint_pair_high = {maint_rank, 1'b1, maint_bank[PAIR_W-1:0]};
  wire maint_mrr_block = maint_valid & (maint_type == `KMC_CMD_MRR);
  reg maint_flag;

  always @* begin
    case (maint_type)
      `KMC_CMD_PRE: maint_flag = pre_ok[maint_index] & ~bank_mask[maint_index];
      `KMC_CMD_PREA: maint_flag = prea_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_REFAB: maint_flag = refab_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_REFPB:
      maint_flag = refpb_ok[maint_index] & ~bank_mask[maint_index] & ~actref_mask[maint_rank];
      `KMC_CMD_REFP2B:
      maint_flag = refpb_ok[maint_pair_low] & refpb_ok[maint_pair_high] & ~bank_mask[maint_pair_low] &
                ~bank_mask[maint_pair_high] & ~actref_mask[maint_rank];
      `KMC_CMD_PDE: maint_flag = pde_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_PDX: maint_flag = pdx_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_SRE: maint_flag = sre_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_SRX: maint_flag = srx_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_MRW: maint_flag = mrw_ok[maint_rank] & ~rank_mask[maint_rank];
      `KMC_CMD_MRR: maint_flag = mrr_ok[maint_rank] & ~rank_mask[maint_rank] & ~col_mask;
      default: maint_flag = 1'b0;
    endcase
  end

  // Skip the maintenance request while its command is in the pick register,
  // because maint_valid drops only in the cycle after maint_ready.
  wire maint_go = maint_valid & ~maint_ready_reg & maint_flag;

  // A rank-wide maintenance command keeps ACTs and column picks off its
  // rank until it is placed, so closed banks stay closed for it.
  wire [NB-1:0] maint_block;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_maint_block
      localparam [INDEX_W-1:0] INDEX = b;
      assign maint_block[b] = maint_valid & ((maint_rankwide & (maint_rank == INDEX[INDEX_W-1:BANK_W])) |
                ((maint_type == `KMC_CMD_PRE) & (maint_index == INDEX)));
    end
  endgenerate

  // MR4 POLL
  // A poll that has waited MRR_URGENT_WAIT cycles stops every column pick,
  // because the MRR needs the data bus, and keeps row picks off its rank so
  // that no new rank mask can push it back.
  wire mrr_urgent = ref_mrr_req & (mrr_wait_reg == MRR_URGENT_WAIT);
  wire mrr_go = ref_mrr_req & mrr_ok[ref_mrr_rank] & ~rank_mask[ref_mrr_rank] & ~col_mask & ~traffic_hold;
  wire [MRR_WAIT_W-1:0] mrr_wait_next = (~ref_mrr_req | ref_mrr_grant_reg) ? {MRR_WAIT_W{1'b0}} :
        mrr_urgent ? mrr_wait_reg : mrr_wait_reg + 1'b1;
  wire [NB-1:0] mrr_block;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_mrr_block
      localparam [INDEX_W-1:0] INDEX = b;
      assign mrr_block[b] = mrr_urgent & (ref_mrr_rank == INDEX[INDEX_W-1:BANK_W]);
    end
  endgenerate

  // PER-BANK GO VECTORS
  wire col_free = ~col_mask & ~traffic_hold & ~mrr_go & ~mrr_urgent & ~maint_mrr_block;
  wire [NB-1:0] col_block = bank_mask | urgent_block | cap_block | maint_block;
  wire [NB-1:0] act_go;
  wire [NB-1:0] rd_go = rd_ok & ~col_block & {NB{col_free}};
  wire [NB-1:0] wr_go = wr_ok & ~col_block & {NB{col_free}};
  wire [NB-1:0] pre_cap_go = pre_ok & ~bank_mask & cap_block & ~mrr_block & {NB{~traffic_hold}};

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_act_go
      localparam integer RANK = b >> BANK_W;
      assign act_go[b] = act_ok[b] & ~bank_mask[b] & ~actref_mask[RANK] & ~urgent_block[b] &
                ~maint_block[b] & ~mrr_block[b] & ~traffic_hold;
    end
  endgenerate

  // ENTRY CANDIDATES
  wire [RDQ-1:0] rd_col_cand;
  wire [RDQ-1:0] rd_act_cand;
  wire [RDQ-1:0] rd_row_cand;
  wire [WRQ-1:0] wr_col_cand;
  wire [WRQ-1:0] wr_act_cand;
  wire [WRQ-1:0] wr_row_cand;

  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_rd_cand
      wire [INDEX_W-1:0] index = rd_index[i*INDEX_W+:INDEX_W];
      wire live = rdq_valid[i] & rdq_ready[i];
      assign rd_col_cand[i] = live & rdq_hit[i] & rd_go[index] & (~dir_write_reg | rdq_capped[i]);
      assign rd_act_cand[i] = live & act_go[index] & (~cap_block[index] | rdq_capped[i]);
      assign rd_row_cand[i] = rd_act_cand[i] | (live & rdq_capped[i] & ~rdq_hit[i] & pre_cap_go[index]);
    end
    for (i = 0; i < WRQ; i = i + 1) begin : g_wr_cand
      wire [INDEX_W-1:0] index = wr_index[i*INDEX_W+:INDEX_W];
      wire live = wrq_valid[i] & wrq_ready[i];
      assign wr_col_cand[i] = live & wrq_hit[i] & wr_go[index] & (dir_write_reg | wrq_capped[i]);
      assign wr_act_cand[i] = live & act_go[index] & (~cap_block[index] | wrq_capped[i]);
      assign wr_row_cand[i] = wr_act_cand[i] | (live & wrq_capped[i] & ~wrq_hit[i] & pre_cap_go[index]);
    end
  endgenerate

  // AGE ORDER
  // Entry j beats entry i when it ranks higher as {capped, urgent}, or
  // ranks the same and is older. This order is fixed within a cycle.
  wire [RDQ-1:0] rd_col_win;
  wire [RDQ-1:0] rd_row_win;
  wire [WRQ-1:0] wr_col_win;
  wire [WRQ-1:0] wr_row_win;

  kmc_sched_pick #(
      .DEPTH(RDQ)
  ) u_rd_col_pick (
      .candidate(rd_col_cand),
      .capped   (rdq_capped),
      .urgent   (rdq_urgent),
      .older    (rdq_older),
      .winner   (rd_col_win)
  );

  kmc_sched_pick #(
      .DEPTH(RDQ)
  ) u_rd_row_pick (
      .candidate(rd_row_cand),
      .capped   (rdq_capped),
      .urgent   (rdq_urgent),
      .older    (rdq_older),
      .winner   (rd_row_win)
  );

  kmc_sched_pick #(
      .DEPTH(WRQ)
  ) u_wr_col_pick (
      .candidate(wr_col_cand),
      .capped   (wrq_capped),
      .urgent   (wrq_urgent),
      .older    (wrq_older),
      .winner   (wr_col_win)
  );

  kmc_sched_pick #(
      .DEPTH(WRQ)
  ) u_wr_row_pick (
      .candidate(wr_row_cand),
      .capped   (wrq_capped),
      .urgent   (wrq_urgent),
      .older    (wrq_older),
      .winner   (wr_row_win)
  );

  // WINNER FIELDS
  reg [    RI-1:0] rd_col_index;
  reg [RANK_W-1:0] rd_col_rank;
  reg [BANK_W-1:0] rd_col_bank;
  reg [LCOL_W-1:0] rd_col_lcol;
  reg [CTAG_W-1:0] rd_col_ctag;
  reg [    WI-1:0] wr_col_index;
  reg [RANK_W-1:0] wr_col_rank;
  reg [BANK_W-1:0] wr_col_bank;
  reg [LCOL_W-1:0] wr_col_lcol;
  reg [RANK_W-1:0] rd_row_rank;
  reg [BANK_W-1:0] rd_row_bank;
  reg [ ROW_W-1:0] rd_row_row;
  reg [RANK_W-1:0] wr_row_rank;
  reg [BANK_W-1:0] wr_row_bank;
  reg [ ROW_W-1:0] wr_row_row;

  always @* begin
    rd_col_index = {RI{1'b0}};
    rd_col_rank  = {RANK_W{1'b0}};
    rd_col_bank  = {BANK_W{1'b0}};
    rd_col_lcol  = {LCOL_W{1'b0}};
    rd_col_ctag  = {CTAG_W{1'b0}};
    rd_row_rank  = {RANK_W{1'b0}};
    rd_row_bank  = {BANK_W{1'b0}};
    rd_row_row   = {ROW_W{1'b0}};
    for (entry_loop = 0; entry_loop < RDQ; entry_loop = entry_loop + 1) begin
      rd_col_index = rd_col_index | ({RI{rd_col_win[entry_loop]}} & entry_loop[RI-1:0]);
      rd_col_rank = rd_col_rank | ({RANK_W{rd_col_win[entry_loop]}} & rdq_rank[entry_loop*RANK_W+:RANK_W]);
      rd_col_bank = rd_col_bank | ({BANK_W{rd_col_win[entry_loop]}} & rdq_bank[entry_loop*BANK_W+:BANK_W]);
      rd_col_lcol = rd_col_lcol | ({LCOL_W{rd_col_win[entry_loop]}} & rdq_lcol[entry_loop*LCOL_W+:LCOL_W]);
      rd_col_ctag = rd_col_ctag | ({CTAG_W{rd_col_win[entry_loop]}} & rdq_ctag[entry_loop*CTAG_W+:CTAG_W]);
      rd_row_rank = rd_row_rank | ({RANK_W{rd_row_win[entry_loop]}} & rdq_rank[entry_loop*RANK_W+:RANK_W]);
      rd_row_bank = rd_row_bank | ({BANK_W{rd_row_win[entry_loop]}} & rdq_bank[entry_loop*BANK_W+:BANK_W]);
      rd_row_row = rd_row_row | ({ROW_W{rd_row_win[entry_loop]}} & rdq_row[entry_loop*ROW_W+:ROW_W]);
    end
  end

  always @* begin
    wr_col_index = {WI{1'b0}};
    wr_col_rank  = {RANK_W{1'b0}};
    wr_col_bank  = {BANK_W{1'b0}};
    wr_col_lcol  = {LCOL_W{1'b0}};
    wr_row_rank  = {RANK_W{1'b0}};
    wr_row_bank  = {BANK_W{1'b0}};
    wr_row_row   = {ROW_W{1'b0}};
    for (entry_loop = 0; entry_loop < WRQ; entry_loop = entry_loop + 1) begin
      wr_col_index = wr_col_index | ({WI{wr_col_win[entry_loop]}} & entry_loop[WI-1:0]);
      wr_col_rank = wr_col_rank | ({RANK_W{wr_col_win[entry_loop]}} & wrq_rank[entry_loop*RANK_W+:RANK_W]);
      wr_col_bank = wr_col_bank | ({BANK_W{wr_col_win[entry_loop]}} & wrq_bank[entry_loop*BANK_W+:BANK_W]);
      wr_col_lcol = wr_col_lcol | ({LCOL_W{wr_col_win[entry_loop]}} & wrq_lcol[entry_loop*LCOL_W+:LCOL_W]);
      wr_row_rank = wr_row_rank | ({RANK_W{wr_row_win[entry_loop]}} & wrq_rank[entry_loop*RANK_W+:RANK_W]);
      wr_row_bank = wr_row_bank | ({BANK_W{wr_row_win[entry_loop]}} & wrq_bank[entry_loop*BANK_W+:BANK_W]);
      wr_row_row = wr_row_row | ({ROW_W{wr_row_win[entry_loop]}} & wrq_row[entry_loop*ROW_W+:ROW_W]);
    end
  end

  // COLUMN PICK
  wire rd_col_any = |rd_col_cand;
  wire wr_col_any = |wr_col_cand;
  wire rd_col_capped = |(rd_col_cand & rdq_capped);
  wire wr_col_capped = |(wr_col_cand & wrq_capped);
  wire col_next_valid = rd_col_any | wr_col_any;
  wire col_next_write = wr_col_any & (~rd_col_any |
        ((wr_col_capped == rd_col_capped) ? dir_write_reg : wr_col_capped));

  // ENTRY ROW PICK
  wire rd_row_any = |rd_row_cand;
  wire wr_row_any = |wr_row_cand;
  wire rd_row_capped = |(rd_row_cand & rdq_capped);
  wire wr_row_capped = |(wr_row_cand & wrq_capped);
  wire both_capped = rd_row_capped & wr_row_capped;
  wire entry_from_write = wr_row_any & (~rd_row_any | ((wr_row_capped == rd_row_capped) ?
        (both_capped ? cap_turn_reg : dir_write_reg) : wr_row_capped));
  wire entry_is_act = entry_from_write ? |(wr_row_win & wr_act_cand) : |(rd_row_win & rd_act_cand);
  wire [RANK_W-1:0] entry_rank = entry_from_write ? wr_row_rank : rd_row_rank;
  wire [BANK_W-1:0] entry_bank = entry_from_write ? wr_row_bank : rd_row_bank;
  wire [ROW_W-1:0] entry_row = entry_from_write ? wr_row_row : rd_row_row;

  // An ACT fills both slots, so it gives way to a column pick. The column
  // mask leaves the next cycle free for it.
  wire entry_go = (rd_row_any | wr_row_any) & ~(entry_is_act & col_next_valid);

  // PRECHARGE FOR ROW MISSES AND IDLE CLOSE
  wire [NB-1:0] miss_pre = bank_open & bank_busy & ~hit_pending & pre_ok & ~bank_mask & ~mrr_block &
        {NB{~traffic_hold}};
  wire [NB-1:0] idle_expired;
  wire [NB-1:0] idle_pre = idle_expired & pre_ok & ~bank_mask & ~mrr_block & {NB{~traffic_hold}};
  wire [IDLE_W-1:0] idle_count_next[0:NB-1];

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_idle
      wire idle_now = bank_open[b] & ~bank_busy[b];
      wire [IDLE_W-1:0] count = idle_count_reg[b*IDLE_W+:IDLE_W];
      assign idle_count_next[b] = ~idle_now ? idle_close :
                (count == {IDLE_W{1'b0}}) ? count : count - 1'b1;
      assign idle_expired[b] = idle_now & (count == {IDLE_W{1'b0}}) & (idle_close != {IDLE_W{1'b0}});
    end
  endgenerate

  // Misses of the current direction are closed first. Banks opened by ACTs
  // of the other direction would otherwise take every PRE slot by their
  // lower index.
  wire [NB-1:0] miss_pre_dir = miss_pre & (dir_write_reg ? wr_busy : rd_busy);
  wire [NB-1:0] miss_pick = (|miss_pre_dir) ? miss_pre_dir : miss_pre;
  reg [INDEX_W-1:0] miss_index;
  reg [INDEX_W-1:0] idle_index;

  always @* begin
    miss_index = {INDEX_W{1'b0}};
    idle_index = {INDEX_W{1'b0}};
    for (bank_loop = NB - 1; bank_loop >= 0; bank_loop = bank_loop - 1) begin
      if (miss_pick[bank_loop]) miss_index = bank_loop[INDEX_W-1:0];
      if (idle_pre[bank_loop]) idle_index = bank_loop[INDEX_W-1:0];
    end
  end

  // REFRESH ACTIONS PER RANK
  wire [NR-1:0] ref_do_prea;
  wire [NR-1:0] ref_do_pre;
  wire [NR-1:0] ref_do_ref;
  wire [NR*BANK_W-1:0] ref_pre_bank;

  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ref
      localparam [RANK_W-1:0] RANK = r;
      wire [CMD_W-1:0] rtype = ref_type[r*CMD_W+:CMD_W];
      wire [BANK_W-1:0] rbank = ref_bank[r*BANK_W+:BANK_W];
      wire [INDEX_W-1:0] single = {RANK, rbank};
      wire [INDEX_W-1:0] pair_low = {RANK, 1'b0, rbank[PAIR_W-1:0]};
      wire [INDEX_W-1:0] pair_high = {RANK, 1'b1, rbank[PAIR_W-1:0]};
      wire [NBR-1:0] open_target = bank_open[r*NBR+:NBR] & ref_target[r*NBR+:NBR];
      wire [NBR-1:0] pre_target = open_target & pre_ok[r*NBR+:NBR] & ~bank_mask[r*NBR+:NBR];
      wire has_open = |open_target;
      wire hits = |(open_target & hit_pending[r*NBR+:NBR]);
      wire allowed = ref_req[r] & (ref_urgent[r] | ~traffic_hold);
      wire pre_allowed = allowed & has_open & (ref_urgent[r] | ~hits);
      wire is_ab = (rtype == `KMC_CMD_REFAB);
      wire is_p2b = (rtype == `KMC_CMD_REFP2B);
      wire ref_flag = is_ab ? (refab_ok[r] & ~rank_mask[r]) :
                is_p2b ? (refpb_ok[pair_low] & refpb_ok[pair_high] & ~bank_mask[pair_low] &
                          ~bank_mask[pair_high] & ~actref_mask[r]) :
                (refpb_ok[single] & ~bank_mask[single] & ~actref_mask[r]);
      reg [BANK_W-1:0] first_open;
      integer k;

      always @* begin
        first_open = {BANK_W{1'b0}};
        for (k = NBR - 1; k >= 0; k = k - 1) begin
          if (pre_target[k]) first_open = k[BANK_W-1:0];
        end
      end

      assign ref_do_prea[r] = pre_allowed & is_ab & prea_ok[r] & ~rank_mask[r];
      assign ref_do_pre[r] = pre_allowed & ~is_ab & (|pre_target);
      assign ref_do_ref[r] = allowed & ~has_open & ref_flag;
      assign ref_pre_bank[r*BANK_W+:BANK_W] = first_open;
    end
  endgenerate

  wire [NR-1:0] ref_any = ref_do_prea | ref_do_pre | ref_do_ref;
  wire [NR-1:0] urgent_any = ref_any & ref_urgent;
  wire [NR-1:0] mrr_rank_hold;
  wire [NR-1:0] normal_any = ref_any & ~ref_urgent & ~mrr_rank_hold;

  generate
    for (r = 0; r < NR; r = r + 1) begin : g_mrr_rank_hold
      localparam [RANK_W-1:0] RANK = r;
      assign mrr_rank_hold[r] = mrr_urgent & (ref_mrr_rank == RANK);
    end
  endgenerate

  // ROW PICK PRIORITY
  reg                  row_next_valid;
  reg     [ CMD_W-1:0] row_next_type;
  reg     [RANK_W-1:0] row_next_rank;
  reg     [BANK_W-1:0] row_next_bank;
  reg     [ ROW_W-1:0] row_next_row;
  reg     [ MRA_W-1:0] row_next_mra;
  reg     [ MRD_W-1:0] row_next_mrd;
  reg     [CTAG_W-1:0] row_next_ctag;
  reg                  maint_take;
  reg     [    NR-1:0] ref_take;
  reg                  mrr_take;
  reg                  entry_take;
  reg                  ref_found;
  integer              rank_loop;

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
    end else if (|miss_pre) begin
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
    end else if (|idle_pre) begin
      row_next_valid = 1'b1;
      row_next_type = `KMC_CMD_PRE;
      {row_next_rank, row_next_bank} = idle_index;
    end
  end

  // READ/WRITE DIRECTION
  // A queue with no ready entry gives the direction up, and only a capped
  // entry that is ready presses for it. Read-modify-write reads, and reads
  // that a write waits for, are never capped with rd_age_cap at 0, so a
  // direction held for writes that wait on them would never turn.
  wire rd_live = |(rdq_valid & rdq_ready);
  wire wr_live = |(wrq_valid & wrq_ready);
  wire read_pressing = (|(rdq_valid & rdq_ready & rdq_capped)) | wr_wait_rd;
  wire write_pressing = (|(wrq_valid & wrq_ready & wrq_capped)) | rd_wait_wr;
  wire to_write = wr_live & (~rd_live | (~read_pressing & ((wrq_count >= wm_high) | write_pressing)));
  wire to_read = rd_live & (~wr_live | (~write_pressing & ((wrq_count <= wm_low) | read_pressing)));
  wire dir_write_next = dir_write_reg ? ~to_read : to_write;

  // REGISTERS
  integer idle_loop;
  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg     <= 1'b0;
      row_type_reg      <= `KMC_CMD_NOP;
      row_rank_reg      <= {RANK_W{1'b0}};
      row_bank_reg      <= {BANK_W{1'b0}};
      row_row_reg       <= {ROW_W{1'b0}};
      row_mra_reg       <= {MRA_W{1'b0}};
      row_mrd_reg       <= {MRD_W{1'b0}};
      row_ctag_reg      <= {CTAG_W{1'b0}};
      col_valid_reg     <= 1'b0;
      col_write_reg     <= 1'b0;
      col_rank_reg      <= {RANK_W{1'b0}};
      col_bank_reg      <= {BANK_W{1'b0}};
      col_lcol_reg      <= {LCOL_W{1'b0}};
      col_ctag_reg      <= {CTAG_W{1'b0}};
      col_index_reg     <= {RI{1'b0}};
      maint_ready_reg   <= 1'b0;
      ref_grant_reg     <= {NR{1'b0}};
      ref_mrr_grant_reg <= 1'b0;
      dir_write_reg     <= 1'b0;
      cap_turn_reg      <= 1'b0;
      idle_count_reg    <= {(NB * IDLE_W) {1'b0}};
      mrr_wait_reg      <= {MRR_WAIT_W{1'b0}};
    end else begin
      row_valid_reg     <= row_next_valid;
      row_type_reg      <= row_next_type;
      row_rank_reg      <= row_next_rank;
      row_bank_reg      <= row_next_bank;
      row_row_reg       <= row_next_row;
      row_mra_reg       <= row_next_mra;
      row_mrd_reg       <= row_next_mrd;
      row_ctag_reg      <= row_next_ctag;
      col_valid_reg     <= col_next_valid;
      col_write_reg     <= col_next_write;
      col_rank_reg      <= col_next_write ? wr_col_rank : rd_col_rank;
      col_bank_reg      <= col_next_write ? wr_col_bank : rd_col_bank;
      col_lcol_reg      <= col_next_write ? wr_col_lcol : rd_col_lcol;
      col_ctag_reg      <= col_next_write ? {{(CTAG_W - WI) {1'b0}}, wr_col_index} : rd_col_ctag;
      col_index_reg     <= col_next_write ? {{(RI - WI) {1'b0}}, wr_col_index} : rd_col_index;
      maint_ready_reg   <= maint_take;
      ref_grant_reg     <= ref_take;
      ref_mrr_grant_reg <= mrr_take;
      dir_write_reg     <= dir_write_next;
      mrr_wait_reg      <= mrr_wait_next;
      if (entry_take && both_capped) begin
        cap_turn_reg <= ~entry_from_write;
      end
      for (idle_loop = 0; idle_loop < NB; idle_loop = idle_loop + 1) begin
        idle_count_reg[idle_loop*IDLE_W+:IDLE_W] <= idle_count_next[idle_loop];
      end
    end
  end

  assign row_cmd_valid = row_valid_reg;
  assign row_cmd_type  = row_type_reg;
  assign row_cmd_rank  = row_rank_reg;
  assign row_cmd_bank  = row_bank_reg;
  assign row_cmd_row   = row_row_reg;
  assign row_cmd_mra   = row_mra_reg;
  assign row_cmd_mrd   = row_mrd_reg;
  assign row_cmd_ctag  = row_ctag_reg;
  assign col_cmd_valid = col_valid_reg;
  assign col_cmd_write = col_write_reg;
  assign col_cmd_rank  = col_rank_reg;
  assign col_cmd_bank  = col_bank_reg;
  assign col_cmd_lcol  = col_lcol_reg;
  assign col_cmd_ctag  = col_ctag_reg;
  assign col_cmd_index = col_index_reg;
  assign maint_ready   = maint_ready_reg;
  assign ref_grant     = ref_grant_reg;
  assign ref_mrr_grant = ref_mrr_grant_reg;

endmodule
