// Candidates, age picks and winner fields of one queue.
`include "kmc_defs.vh"

module kmc_sched_queue #(
    parameter DEPTH   = 64,
    parameter INDEX_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES
    input wire [            DEPTH-1:0] valid,
    input wire [            DEPTH-1:0] ready,
    input wire [            DEPTH-1:0] hit,
    input wire [            DEPTH-1:0] capped,
    input wire [            DEPTH-1:0] urgent,
    input wire [DEPTH*`KMC_RANK_W-1:0] rank,
    input wire [DEPTH*`KMC_BANK_W-1:0] bank,
    input wire [ DEPTH*`KMC_ROW_W-1:0] row,
    input wire [DEPTH*`KMC_LCOL_W-1:0] lcol,
    input wire [      DEPTH*DEPTH-1:0] older,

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

    // COLUMN PICK
    output wire                   col_any,
    output wire                   col_capped,
    output wire [      DEPTH-1:0] col_win,
    output wire [    INDEX_W-1:0] col_index,
    output wire [`KMC_RANK_W-1:0] col_pick_rank,
    output wire [`KMC_BANK_W-1:0] col_pick_bank,
    output wire [`KMC_LCOL_W-1:0] col_pick_lcol,

    // ROW PICK
    output wire                   row_any,
    output wire                   row_capped,
    output wire                   row_pick_act,
    output wire [`KMC_RANK_W-1:0] row_pick_rank,
    output wire [`KMC_BANK_W-1:0] row_pick_bank,
    output wire [ `KMC_ROW_W-1:0] row_pick_row,

    // NEW ENTRIES
    output wire [DEPTH-1:0] fresh
);

  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam COL_FIELD_W = INDEX_W + RANK_W + BANK_W + LCOL_W;
  localparam ROW_FIELD_W = 1 + RANK_W + BANK_W + ROW_W;

  // CANDIDATES
  wire [DEPTH-1:0] col_cand;
  wire [DEPTH-1:0] act_cand;
  wire [DEPTH-1:0] row_cand;

  kmc_sched_entry #(
      .DEPTH(DEPTH)
  ) u_entry (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid),
      .ready      (ready),
      .hit        (hit),
      .capped     (capped),
      .rank       (rank),
      .bank       (bank),
      .col_ok_next(col_ok_next),
      .act_ok_next(act_ok_next),
      .pre_ok_next(pre_ok_next),
      .cap_block  (cap_block),
      .row_valid  (row_valid),
      .row_type   (row_type),
      .row_rank   (row_rank),
      .row_bank   (row_bank),
      .col_valid  (col_valid),
      .col_rank   (col_rank),
      .col_bank   (col_bank),
      .urgent_live(urgent_live),
      .ref_type   (ref_type),
      .ref_bank   (ref_bank),
      .maint_valid(maint_valid),
      .maint_type (maint_type),
      .maint_rank (maint_rank),
      .maint_bank (maint_bank),
      .mrr_urgent (mrr_urgent),
      .mrr_rank   (mrr_rank),
      .dir_match  (dir_match),
      .col_cand   (col_cand),
      .act_cand   (act_cand),
      .row_cand   (row_cand),
      .fresh      (fresh)
  );

  // ORDER BETWEEN ENTRIES
  // Entry j beats entry i when its {capped, urgent} class is higher, or
  // when both classes are equal and j is older. Each class bit then
  // decides by a majority, so the classes never wait for the candidates.
  function automatic majority;
    input first;
    input second;
    input third;
    begin
      majority = (first & second) | (first & third) | (second & third);
    end
  endfunction

  wire [DEPTH*DEPTH-1:0] beats;

  genvar i, j;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_beaten
      for (j = 0; j < DEPTH; j = j + 1) begin : g_by
        wire urgent_first = majority(urgent[j], older[i*DEPTH+j], ~urgent[i]);
        assign beats[i*DEPTH+j] = majority(capped[j], urgent_first, ~capped[i]);
      end
    end
  endgenerate

  // AGE PICKS
  wire [DEPTH-1:0] row_win;

  kmc_sched_pick #(
      .DEPTH(DEPTH)
  ) u_col_pick (
      .candidate(col_cand),
      .beats    (beats),
      .winner   (col_win)
  );

  kmc_sched_pick #(
      .DEPTH(DEPTH)
  ) u_row_pick (
      .candidate(row_cand),
      .beats    (beats),
      .winner   (row_win)
  );

  // WINNER FIELDS
  wire [DEPTH*COL_FIELD_W-1:0] col_field;
  wire [DEPTH*ROW_FIELD_W-1:0] row_field;

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_field
      localparam [INDEX_W-1:0] ENTRY = i;
      assign col_field[i*COL_FIELD_W+:COL_FIELD_W] = {
        ENTRY, rank[i*RANK_W+:RANK_W], bank[i*BANK_W+:BANK_W], lcol[i*LCOL_W+:LCOL_W]
      };
      assign row_field[i*ROW_FIELD_W+:ROW_FIELD_W] = {
        act_cand[i], rank[i*RANK_W+:RANK_W], bank[i*BANK_W+:BANK_W], row[i*ROW_W+:ROW_W]
      };
    end
  endgenerate

  kmc_sched_select #(
      .DEPTH(DEPTH),
      .WIDTH(COL_FIELD_W)
  ) u_col_select (
      .winner  (col_win),
      .field   (col_field),
      .selected({col_index, col_pick_rank, col_pick_bank, col_pick_lcol})
  );

  kmc_sched_select #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_FIELD_W)
  ) u_row_select (
      .winner  (row_win),
      .field   (row_field),
      .selected({row_pick_act, row_pick_rank, row_pick_bank, row_pick_row})
  );

  assign col_any = |col_cand;
  assign col_capped = |(col_cand & capped);
  assign row_any = |row_cand;
  assign row_capped = |(row_cand & capped);

endmodule
