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
    // The column flags of this cycle are read only by the bound checker,
    // because the picks use the lookups made one cycle ahead.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // READY FLAGS FOR THE NEXT CYCLE
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] act_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok_next,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok_next,

    // REFRESH REQUESTS
    input  wire [            `KMC_RANKS-1:0] ref_req,
    input  wire [            `KMC_RANKS-1:0] ref_urgent,
    input  wire [            `KMC_RANKS-1:0] ref_due,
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
  localparam PAIR_W = BANK_W - 1;
  localparam MRR_WAIT_W = 6;
  localparam [MRR_WAIT_W-1:0] MRR_URGENT_WAIT = 6'd32;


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
  reg [MRR_WAIT_W-1:0] mrr_wait_reg;  // cycles the MR4 poll has waited
  wire dir_write;
  wire write_first;  // capped entries of the write queue go first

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

  genvar b, r;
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

  // ENTRY FIELDS
  // Both queues side by side, the read queue in the low part. The write
  // queue picks with read-width indexes, so its top index bit is always 0.
  // Every field is masked with its valid, because the fields of empty
  // entries are unknown and synthesis may fold the valid of a pick into
  // the select of a field.
  localparam ENTRIES = RDQ + WRQ;

  wire [ENTRIES-1:0] queue_valid = {wrq_valid, rdq_valid};
  wire [ENTRIES-1:0] queue_ready;
  wire [ENTRIES-1:0] queue_hit;
  wire [ENTRIES-1:0] queue_capped;
  wire [ENTRIES-1:0] queue_urgent;
  wire [ENTRIES*RANK_W-1:0] queue_rank;
  wire [ENTRIES*BANK_W-1:0] queue_bank;
  wire [ENTRIES*ROW_W-1:0] queue_row;
  wire [ENTRIES*LCOL_W-1:0] queue_lcol;
  wire [RDQ*CTAG_W-1:0] rd_ctag;

  wire [ENTRIES-1:0] raw_ready = {wrq_ready, rdq_ready};
  wire [ENTRIES-1:0] raw_hit = {wrq_hit, rdq_hit};
  wire [ENTRIES-1:0] raw_capped = {wrq_capped, rdq_capped};
  wire [ENTRIES-1:0] raw_urgent = {wrq_urgent, rdq_urgent};
  wire [ENTRIES*RANK_W-1:0] raw_rank = {wrq_rank, rdq_rank};
  wire [ENTRIES*BANK_W-1:0] raw_bank = {wrq_bank, rdq_bank};
  wire [ENTRIES*ROW_W-1:0] raw_row = {wrq_row, rdq_row};
  wire [ENTRIES*LCOL_W-1:0] raw_lcol = {wrq_lcol, rdq_lcol};

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_field_mask
      wire known = queue_valid[e];
      assign queue_ready[e] = known & raw_ready[e];
      assign queue_hit[e] = known & raw_hit[e];
      assign queue_capped[e] = known & raw_capped[e];
      assign queue_urgent[e] = known & raw_urgent[e];
      assign queue_rank[e*RANK_W+:RANK_W] = {RANK_W{known}} & raw_rank[e*RANK_W+:RANK_W];
      assign queue_bank[e*BANK_W+:BANK_W] = {BANK_W{known}} & raw_bank[e*BANK_W+:BANK_W];
      assign queue_row[e*ROW_W+:ROW_W] = {ROW_W{known}} & raw_row[e*ROW_W+:ROW_W];
      assign queue_lcol[e*LCOL_W+:LCOL_W] = {LCOL_W{known}} & raw_lcol[e*LCOL_W+:LCOL_W];
    end
    for (e = 0; e < RDQ; e = e + 1) begin : g_ctag_mask
      assign rd_ctag[e*CTAG_W+:CTAG_W] = {CTAG_W{rdq_valid[e]}} & rdq_ctag[e*CTAG_W+:CTAG_W];
    end
  endgenerate

  // QUEUE SUMMARY PER BANK
  wire [NB-1:0] rd_hits;
  wire [NB-1:0] wr_hits;
  wire [NB-1:0] capped_hit;
  wire [NB-1:0] rd_busy;
  wire [NB-1:0] wr_busy;
  wire [NB-1:0] ready_busy;
  wire [NB-1:0] cap_block;

  kmc_sched_summary u_summary (
      .rdq_valid (queue_valid[0+:RDQ]),
      .rdq_ready (queue_ready[0+:RDQ]),
      .rdq_rank  (queue_rank[0+:RDQ*RANK_W]),
      .rdq_bank  (queue_bank[0+:RDQ*BANK_W]),
      .rdq_hit   (queue_hit[0+:RDQ]),
      .rdq_capped(queue_capped[0+:RDQ]),
      .wrq_valid (queue_valid[RDQ+:WRQ]),
      .wrq_ready (queue_ready[RDQ+:WRQ]),
      .wrq_rank  (queue_rank[RDQ*RANK_W+:WRQ*RANK_W]),
      .wrq_bank  (queue_bank[RDQ*BANK_W+:WRQ*BANK_W]),
      .wrq_hit   (queue_hit[RDQ+:WRQ]),
      .wrq_capped(queue_capped[RDQ+:WRQ]),
      .rd_hits   (rd_hits),
      .wr_hits   (wr_hits),
      .capped_hit(capped_hit),
      .rd_busy   (rd_busy),
      .wr_busy   (wr_busy),
      .ready_busy(ready_busy),
      .cap_block (cap_block)
  );

  // Only ready hits that can be picked in the current direction keep a page
  // open. A hit that waits, such as a partial write behind its own
  // read-modify-write read, would otherwise hold the page against a ready
  // miss while that read waits for the direction the miss holds.
  wire [NB-1:0] hit_pending = (dir_write ? wr_hits : rd_hits) | capped_hit;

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
  // A maintenance command also waits while a refresh of its rank is urgent
  // or due. MRW to MRW of a rank is shorter than MRW to REF, so a routine
  // would otherwise hold off the refresh for as long as it runs. ref_due
  // is a level that stays high in the cycle after a grant, when the request
  // is down, so no command slips in between two refreshes of the rank.
  // PDX and SRX go ahead, because the refresh needs its rank awake.
  // kmc_pwr withdraws a command of its own that waits here.
  wire [NR-1:0] urgent_live = ref_req & ref_urgent;
  wire [NR-1:0] refresh_first = urgent_live | ref_due;
  wire maint_wakes = (maint_type == `KMC_CMD_PDX) | (maint_type == `KMC_CMD_SRX);
  wire maint_yields = refresh_first[maint_rank] & ~maint_wakes;
  wire maint_go = maint_valid & ~maint_ready_reg & maint_flag & ~maint_yields;

  // A rank-wide maintenance command keeps ACTs and column picks off its
  // rank until it is placed, so closed banks stay closed for it. The queue
  // picks and the bypass compare each entry with the command.
  wire maint_rank_hold = maint_valid & maint_rankwide;
  wire maint_bank_hold = maint_valid & (maint_type == `KMC_CMD_PRE);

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

  // REFRESH STEPS
  wire [NB-1:0] urgent_block;
  wire [NR-1:0] ref_do_prea;
  wire [NR-1:0] ref_do_pre;
  wire [NR-1:0] ref_do_ref;
  wire [NR*BANK_W-1:0] ref_pre_bank;

  kmc_sched_refresh u_refresh (
      .traffic_hold(traffic_hold),
      .ref_req     (ref_req),
      .ref_urgent  (ref_urgent),
      .ref_type    (ref_type),
      .ref_bank    (ref_bank),
      .bank_open   (bank_open),
      .hit_pending (hit_pending),
      .pre_ok      (pre_ok),
      .refpb_ok    (refpb_ok),
      .prea_ok     (prea_ok),
      .refab_ok    (refab_ok),
      .bank_mask   (bank_mask),
      .rank_mask   (rank_mask),
      .actref_mask (actref_mask),
      .urgent_block(urgent_block),
      .ref_do_prea (ref_do_prea),
      .ref_do_pre  (ref_do_pre),
      .ref_do_ref  (ref_do_ref),
      .ref_pre_bank(ref_pre_bank)
  );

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

  // READ/WRITE DIRECTION
  kmc_sched_direction u_direction (
      .clk        (clk),
      .rst_n      (rst_n),
      .wm_high    (wm_high),
      .wm_low     (wm_low),
      .rdq_ready  (queue_ready[0+:RDQ]),
      .rdq_capped (queue_capped[0+:RDQ]),
      .rdq_older  (rdq_older),
      .wrq_ready  (queue_ready[RDQ+:WRQ]),
      .wrq_capped (queue_capped[RDQ+:WRQ]),
      .wrq_older  (wrq_older),
      .wrq_count  (wrq_count),
      .rd_wait_wr (rd_wait_wr),
      .wr_wait_rd (wr_wait_rd),
      .dir_write  (dir_write),
      .write_first(write_first)
  );

  // QUEUE PICKS
  // The bank flags and cap blocks are looked up per entry one cycle ahead.
  // The masks of the pick being placed and the blocks of this cycle are
  // applied per entry by compare, so no per-bank vector is indexed here.
  wire [RDQ*RDQ+WRQ*WRQ-1:0] queue_older = {wrq_older, rdq_older};
  wire [2*NB-1:0] queue_col_ok_next = {wr_ok_next, rd_ok_next};
  wire [1:0] queue_dir_match = {dir_write, ~dir_write};

  wire [1:0] queue_col_any;
  wire [1:0] queue_col_capped;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRIES-1:0] queue_col_win;  // the write tag is the entry index
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*RI-1:0] queue_col_index;
  wire [2*RANK_W-1:0] queue_col_rank;
  wire [2*BANK_W-1:0] queue_col_bank;
  wire [2*LCOL_W-1:0] queue_col_lcol;
  wire [1:0] queue_row_any;
  wire [1:0] queue_row_capped;
  wire [1:0] queue_row_act;
  wire [2*RANK_W-1:0] queue_row_rank;
  wire [2*BANK_W-1:0] queue_row_bank;
  wire [2*ROW_W-1:0] queue_row_row;
  wire [ENTRIES-1:0] queue_fresh;

  genvar q;
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_queue
      localparam DEPTH = (q == 0) ? RDQ : WRQ;
      localparam FIRST = (q == 0) ? 0 : RDQ;
      localparam OLDER_FIRST = (q == 0) ? 0 : RDQ * RDQ;

      kmc_sched_queue #(
          .DEPTH  (DEPTH),
          .INDEX_W(RI)
      ) u_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .valid        (queue_valid[FIRST+:DEPTH]),
          .ready        (queue_ready[FIRST+:DEPTH]),
          .hit          (queue_hit[FIRST+:DEPTH]),
          .capped       (queue_capped[FIRST+:DEPTH]),
          .urgent       (queue_urgent[FIRST+:DEPTH]),
          .rank         (queue_rank[FIRST*RANK_W+:DEPTH*RANK_W]),
          .bank         (queue_bank[FIRST*BANK_W+:DEPTH*BANK_W]),
          .row          (queue_row[FIRST*ROW_W+:DEPTH*ROW_W]),
          .lcol         (queue_lcol[FIRST*LCOL_W+:DEPTH*LCOL_W]),
          .older        (queue_older[OLDER_FIRST+:DEPTH*DEPTH]),
          .col_ok_next  (queue_col_ok_next[q*NB+:NB]),
          .act_ok_next  (act_ok_next),
          .pre_ok_next  (pre_ok_next),
          .cap_block    (cap_block),
          .row_valid    (row_valid_reg),
          .row_type     (row_type_reg),
          .row_rank     (row_rank_reg),
          .row_bank     (row_bank_reg),
          .col_valid    (col_valid_reg),
          .col_rank     (col_rank_reg),
          .col_bank     (col_bank_reg),
          .urgent_live  (urgent_live),
          .ref_type     (ref_type),
          .ref_bank     (ref_bank),
          .maint_valid  (maint_valid),
          .maint_type   (maint_type),
          .maint_rank   (maint_rank),
          .maint_bank   (maint_bank),
          .mrr_urgent   (mrr_urgent),
          .mrr_rank     (ref_mrr_rank),
          .dir_match    (queue_dir_match[q]),
          .col_any      (queue_col_any[q]),
          .col_capped   (queue_col_capped[q]),
          .col_win      (queue_col_win[FIRST+:DEPTH]),
          .col_index    (queue_col_index[q*RI+:RI]),
          .col_pick_rank(queue_col_rank[q*RANK_W+:RANK_W]),
          .col_pick_bank(queue_col_bank[q*BANK_W+:BANK_W]),
          .col_pick_lcol(queue_col_lcol[q*LCOL_W+:LCOL_W]),
          .row_any      (queue_row_any[q]),
          .row_capped   (queue_row_capped[q]),
          .row_pick_act (queue_row_act[q]),
          .row_pick_rank(queue_row_rank[q*RANK_W+:RANK_W]),
          .row_pick_bank(queue_row_bank[q*BANK_W+:BANK_W]),
          .row_pick_row (queue_row_row[q*ROW_W+:ROW_W]),
          .fresh        (queue_fresh[FIRST+:DEPTH])
      );
    end
  endgenerate

  // READ AND WRITE PICKS
  wire rd_col_cand_any = queue_col_any[0];
  wire rd_col_capped = queue_col_capped[0];
  wire [RI-1:0] rd_col_index = queue_col_index[0+:RI];
  wire [RANK_W-1:0] rd_col_rank = queue_col_rank[0+:RANK_W];
  wire [BANK_W-1:0] rd_col_bank = queue_col_bank[0+:BANK_W];
  wire [LCOL_W-1:0] rd_col_lcol = queue_col_lcol[0+:LCOL_W];
  wire rd_row_any = queue_row_any[0];
  wire rd_row_capped = queue_row_capped[0];
  wire rd_row_act = queue_row_act[0];
  wire [RANK_W-1:0] rd_row_rank = queue_row_rank[0+:RANK_W];
  wire [BANK_W-1:0] rd_row_bank = queue_row_bank[0+:BANK_W];
  wire [ROW_W-1:0] rd_row_row = queue_row_row[0+:ROW_W];
  wire [RDQ-1:0] rd_fresh = queue_fresh[0+:RDQ];
  wire [CTAG_W-1:0] rd_col_ctag;

  kmc_sched_select #(
      .DEPTH(RDQ),
      .WIDTH(CTAG_W)
  ) u_rd_ctag_select (
      .winner  (queue_col_win[0+:RDQ]),
      .field   (rd_ctag),
      .selected(rd_col_ctag)
  );

  wire wr_col_cand_any = queue_col_any[1];
  wire wr_col_capped = queue_col_capped[1];
  wire [RI-1:0] wr_col_index = queue_col_index[RI+:RI];
  wire [RANK_W-1:0] wr_col_rank = queue_col_rank[RANK_W+:RANK_W];
  wire [BANK_W-1:0] wr_col_bank = queue_col_bank[BANK_W+:BANK_W];
  wire [LCOL_W-1:0] wr_col_lcol = queue_col_lcol[LCOL_W+:LCOL_W];
  wire wr_row_any = queue_row_any[1];
  wire wr_row_capped = queue_row_capped[1];
  wire wr_row_act = queue_row_act[1];
  wire [RANK_W-1:0] wr_row_rank = queue_row_rank[RANK_W+:RANK_W];
  wire [BANK_W-1:0] wr_row_bank = queue_row_bank[BANK_W+:BANK_W];
  wire [ROW_W-1:0] wr_row_row = queue_row_row[ROW_W+:ROW_W];
  wire [WRQ-1:0] wr_fresh = queue_fresh[RDQ+:WRQ];

  // COLUMN PICK
  wire col_free = ~col_mask & ~traffic_hold & ~mrr_go & ~mrr_urgent & ~maint_mrr_block;
  wire rd_col_any = rd_col_cand_any & col_free;
  wire wr_col_any = wr_col_cand_any & col_free;
  wire col_next_valid = rd_col_any | wr_col_any;
  wire col_both_capped = rd_col_capped & wr_col_capped;
  wire col_next_write = wr_col_any & (~rd_col_any | ((wr_col_capped == rd_col_capped) ?
        (col_both_capped ? write_first : dir_write) : wr_col_capped));

  // ENTRY ROW PICK
  wire both_capped = rd_row_capped & wr_row_capped;
  wire entry_from_write = wr_row_any & (~rd_row_any | ((wr_row_capped == rd_row_capped) ?
        (both_capped ? write_first : dir_write) : wr_row_capped));
  wire entry_is_act = entry_from_write ? wr_row_act : rd_row_act;
  wire [RANK_W-1:0] entry_rank = entry_from_write ? wr_row_rank : rd_row_rank;
  wire [BANK_W-1:0] entry_bank = entry_from_write ? wr_row_bank : rd_row_bank;
  wire [ROW_W-1:0] entry_row = entry_from_write ? wr_row_row : rd_row_row;

  // An ACT fills both slots, so it gives way to a column pick. The column
  // mask leaves the next cycle free for it. The traffic hold stops every
  // entry pick, so it is applied once here, behind the queue picks.
  wire entry_go = (rd_row_any | wr_row_any) & ~traffic_hold & ~(entry_is_act & col_next_valid);

  // IDLE BANK BYPASS
  // A new entry has no lookup yet. When it is alone in an idle bank its ACT
  // is taken from the flags of this cycle, which keeps the idle latency.
  wire [NB-1:0] act_go;
  wire bypass_ready;
  wire [RANK_W-1:0] bypass_rank;
  wire [BANK_W-1:0] bypass_bank;
  wire [ROW_W-1:0] bypass_row;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_act_go
      localparam integer RANK = b >> BANK_W;
      assign act_go[b] = act_ok[b] & ~bank_mask[b] & ~actref_mask[RANK] & ~urgent_block[b] & ~mrr_block[b];
    end
  endgenerate

  kmc_sched_bypass u_bypass (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_fresh       (rd_fresh),
      .rdq_rank       (queue_rank[0+:RDQ*RANK_W]),
      .rdq_bank       (queue_bank[0+:RDQ*BANK_W]),
      .rdq_row        (queue_row[0+:RDQ*ROW_W]),
      .wr_fresh       (wr_fresh),
      .wrq_rank       (queue_rank[RDQ*RANK_W+:WRQ*RANK_W]),
      .wrq_bank       (queue_bank[RDQ*BANK_W+:WRQ*BANK_W]),
      .wrq_row        (queue_row[RDQ*ROW_W+:WRQ*ROW_W]),
      .ready_busy     (ready_busy),
      .act_go         (act_go),
      .maint_rank_hold(maint_rank_hold),
      .maint_bank_hold(maint_bank_hold),
      .maint_rank     (maint_rank),
      .maint_bank     (maint_bank),
      .go             (bypass_ready),
      .rank           (bypass_rank),
      .bank           (bypass_bank),
      .row            (bypass_row)
  );

  wire bypass_go = bypass_ready & ~traffic_hold & ~col_next_valid;

  // PRECHARGE FOR ROW MISSES AND IDLE CLOSE
  wire miss_any;
  wire idle_any;
  wire [INDEX_W-1:0] miss_index;
  wire [INDEX_W-1:0] idle_index;

  kmc_sched_close u_close (
      .clk         (clk),
      .rst_n       (rst_n),
      .idle_close  (idle_close),
      .traffic_hold(traffic_hold),
      .dir_write   (dir_write),
      .bank_open   (bank_open),
      .bank_busy   (bank_busy),
      .rd_busy     (rd_busy),
      .wr_busy     (wr_busy),
      .hit_pending (hit_pending),
      .pre_ok      (pre_ok),
      .bank_mask   (bank_mask),
      .mrr_block   (mrr_block),
      .miss_any    (miss_any),
      .miss_index  (miss_index),
      .idle_any    (idle_any),
      .idle_index  (idle_index)
  );

  // ROW PICK PRIORITY
  wire              row_next_valid;
  wire [ CMD_W-1:0] row_next_type;
  wire [RANK_W-1:0] row_next_rank;
  wire [BANK_W-1:0] row_next_bank;
  wire [ ROW_W-1:0] row_next_row;
  wire [ MRA_W-1:0] row_next_mra;
  wire [ MRD_W-1:0] row_next_mrd;
  wire [CTAG_W-1:0] row_next_ctag;
  wire              maint_take;
  wire [    NR-1:0] ref_take;
  wire              mrr_take;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              bypass_take;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  kmc_sched_row u_row (
      .maint_go      (maint_go),
      .maint_type    (maint_type),
      .maint_rank    (maint_rank),
      .maint_bank    (maint_bank),
      .maint_mra     (maint_mra),
      .maint_mrd     (maint_mrd),
      .mrr_urgent    (mrr_urgent),
      .mrr_go        (mrr_go),
      .ref_mrr_rank  (ref_mrr_rank),
      .urgent_any    (urgent_any),
      .normal_any    (normal_any),
      .ref_do_prea   (ref_do_prea),
      .ref_do_pre    (ref_do_pre),
      .ref_type      (ref_type),
      .ref_bank      (ref_bank),
      .ref_pre_bank  (ref_pre_bank),
      .entry_go      (entry_go),
      .entry_is_act  (entry_is_act),
      .entry_rank    (entry_rank),
      .entry_bank    (entry_bank),
      .entry_row     (entry_row),
      .bypass_go     (bypass_go),
      .bypass_rank   (bypass_rank),
      .bypass_bank   (bypass_bank),
      .bypass_row    (bypass_row),
      .miss_any      (miss_any),
      .miss_index    (miss_index),
      .idle_any      (idle_any),
      .idle_index    (idle_index),
      .row_next_valid(row_next_valid),
      .row_next_type (row_next_type),
      .row_next_rank (row_next_rank),
      .row_next_bank (row_next_bank),
      .row_next_row  (row_next_row),
      .row_next_mra  (row_next_mra),
      .row_next_mrd  (row_next_mrd),
      .row_next_ctag (row_next_ctag),
      .maint_take    (maint_take),
      .ref_take      (ref_take),
      .mrr_take      (mrr_take),
      .bypass_take   (bypass_take)
  );

  // REGISTERS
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
      col_ctag_reg      <= col_next_write ? {{(CTAG_W - RI) {1'b0}}, wr_col_index} : rd_col_ctag;
      col_index_reg     <= col_next_write ? wr_col_index : rd_col_index;
      maint_ready_reg   <= maint_take;
      ref_grant_reg     <= ref_take;
      ref_mrr_grant_reg <= mrr_take;
      mrr_wait_reg      <= mrr_wait_next;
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
