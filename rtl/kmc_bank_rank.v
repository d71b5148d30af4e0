// Rank and bank-group timers, rank-to-rank and bus turnaround, and the four-activate window.
`include "kmc_defs.vh"

module kmc_bank_rank (
    input wire clk,
    input wire rst_n,

    // TIMINGS
    input wire [ 7:0] t_rrd,
    input wire [ 7:0] t_rpab,
    input wire [ 7:0] t_rppb,
    input wire [11:0] t_rfcab,
    input wire [ 7:0] t_pbr2act,
    input wire [ 7:0] t_pbr2pbr,
    input wire [ 7:0] t_mrw,
    input wire [ 7:0] t_mrd,
    input wire [ 7:0] t_mrr,
    input wire [ 7:0] t_cke,
    input wire [ 7:0] t_xp,
    input wire [11:0] t_sr,
    input wire [11:0] t_xsr,
    input wire [ 7:0] t_ccds,
    input wire [ 7:0] t_ccdl,
    input wire [ 7:0] t_ccdr,
    input wire [ 7:0] t_rtw,
    input wire [ 7:0] t_faw,
    input wire [ 8:0] ccds_plus,
    input wire [ 8:0] ccdl_plus,
    input wire [ 8:0] wtrs_plus,
    input wire [ 8:0] wtrl_plus,
    input wire [ 8:0] rtw_plus,
    input wire [ 8:0] ccdr_plus,

    // DECODED PICKS
    input wire row_act,
    input wire row_pre,
    input wire row_prea,
    input wire row_refab,
    input wire row_refbank,
    input wire row_pde,
    input wire row_pdx,
    input wire row_sre,
    input wire row_srx,
    input wire row_mrw,
    input wire row_mrr,
    input wire col_cmd_valid,
    input wire col_rd,
    input wire col_wr,
    input wire [`KMC_RANKS-1:0] row_rank_sel,
    input wire [`KMC_RANKS-1:0] col_rank_sel,
    input wire [`KMC_RANKS*(1<<`KMC_BG_W)-1:0] col_group_sel,

    // RANK TIMERS
    output wire [`KMC_RANKS*8-1:0] rrd_left,
    output wire [`KMC_RANKS*8-1:0] rpab_left,
    output wire [`KMC_RANKS*8-1:0] prerank_left,
    output wire [`KMC_RANKS*12-1:0] rfcab_left,
    output wire [`KMC_RANKS*8-1:0] pbr2act_left,
    output wire [`KMC_RANKS*8-1:0] pbr2pbr_left,
    output wire [`KMC_RANKS*8-1:0] mrw_left,
    output wire [`KMC_RANKS*8-1:0] mrd_left,
    output wire [`KMC_RANKS*8-1:0] mrr_left,
    output wire [`KMC_RANKS*8-1:0] cke_left,
    output wire [`KMC_RANKS*8-1:0] xp_left,
    output wire [`KMC_RANKS*12-1:0] sr_left,
    output wire [`KMC_RANKS*12-1:0] xsr_left,
    output wire [`KMC_RANKS*9-1:0] rdany_left,
    output wire [`KMC_RANKS*9-1:0] wrany_left,
    output wire [`KMC_RANKS*9-1:0] wtrs_left,
    output wire [`KMC_RANKS*9-1:0] ccdr_left,
    output wire [`KMC_RANKS*(1<<`KMC_BG_W)*9-1:0] rdgrp_left,
    output wire [`KMC_RANKS*(1<<`KMC_BG_W)*9-1:0] wrgrp_left,
    output wire [`KMC_RANKS*(1<<`KMC_BG_W)*9-1:0] wtrl_left,
    output wire [8:0] rtw_left,
    output wire [`KMC_RANKS-1:0] faw_ok,
    output wire rank_timers_expired
);

  localparam NR = `KMC_RANKS;
  localparam BG_W = `KMC_BG_W;
  localparam NG = 1 << BG_W;
  localparam FAW_DEPTH = 4;
  localparam RANK_TIMERS = 16;

  // Timer widths. Column fields carry one extra tick for slot 1.
  localparam SHORT_W = 8;
  localparam COL_W = 9;
  localparam LONG_W = 12;

  // A flag registered now covers a command two cycles ahead, which is
  // four ticks away in slot 0.
  localparam [SHORT_W-1:0] SHORT_SLOT0 = 4;
  localparam [SHORT_W-1:0] TICKS_PER_CYCLE = 2;

  // PER-RANK TIMERS

  wire [NR*RANK_TIMERS-1:0] rank_expired;
  wire [NR*NG*3-1:0] group_expired;

  genvar r, g;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_rank
      wire here = row_rank_sel[r];
      wire col_here = col_rank_sel[r];
      wire mrr_here = row_mrr & here;

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rrd (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_act & here),
          .value    (t_rrd),
          .remaining(rrd_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+0])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rpab (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_prea & here),
          .value    (t_rpab),
          .remaining(rpab_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+1])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_prerank (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_pre & here),
          .value    (t_rppb),
          .remaining(prerank_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+2])
      );

      kmc_bank_timer #(
          .WIDTH(LONG_W)
      ) u_rfcab (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_refab & here),
          .value    (t_rfcab),
          .remaining(rfcab_left[r*LONG_W+:LONG_W]),
          .expired  (rank_expired[r*RANK_TIMERS+3])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_pbr2act (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_refbank & here),
          .value    (t_pbr2act),
          .remaining(pbr2act_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+4])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_pbr2pbr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_refbank & here),
          .value    (t_pbr2pbr),
          .remaining(pbr2pbr_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+5])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_mrw (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_mrw & here),
          .value    (t_mrw),
          .remaining(mrw_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+6])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_mrd (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_mrw & here),
          .value    (t_mrd),
          .remaining(mrd_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+7])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_mrr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (mrr_here),
          .value    (t_mrr),
          .remaining(mrr_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+8])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_cke (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_pde & here),
          .value    (t_cke),
          .remaining(cke_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+9])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_xp (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_pdx & here),
          .value    (t_xp),
          .remaining(xp_left[r*SHORT_W+:SHORT_W]),
          .expired  (rank_expired[r*RANK_TIMERS+10])
      );

      kmc_bank_timer #(
          .WIDTH(LONG_W)
      ) u_sr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_sre & here),
          .value    (t_sr),
          .remaining(sr_left[r*LONG_W+:LONG_W]),
          .expired  (rank_expired[r*RANK_TIMERS+11])
      );

      kmc_bank_timer #(
          .WIDTH(LONG_W)
      ) u_xsr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_srx & here),
          .value    (t_xsr),
          .remaining(xsr_left[r*LONG_W+:LONG_W]),
          .expired  (rank_expired[r*RANK_TIMERS+12])
      );

      // An MRR loads the read timers of every bank group, with its slot 0 tick.
      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_rdany (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     ((col_rd & col_here) | mrr_here),
          .value    ((col_rd & col_here) ? ccds_plus : {1'b0, t_ccds}),
          .remaining(rdany_left[r*COL_W+:COL_W]),
          .expired  (rank_expired[r*RANK_TIMERS+13])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_wrany (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_wr & col_here),
          .value    (ccds_plus),
          .remaining(wrany_left[r*COL_W+:COL_W]),
          .expired  (rank_expired[r*RANK_TIMERS+14])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_wtrs (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_wr & col_here),
          .value    (wtrs_plus),
          .remaining(wtrs_left[r*COL_W+:COL_W]),
          .expired  (rank_expired[r*RANK_TIMERS+15])
      );

      for (g = 0; g < NG; g = g + 1) begin : g_group
        wire col_group = col_group_sel[r*NG+g];

        kmc_bank_timer #(
            .WIDTH(COL_W)
        ) u_rdgrp (
            .clk      (clk),
            .rst_n    (rst_n),
            .load     ((col_rd & col_group) | mrr_here),
            .value    ((col_rd & col_group) ? ccdl_plus : {1'b0, t_ccdl}),
            .remaining(rdgrp_left[(r*NG+g)*COL_W+:COL_W]),
            .expired  (group_expired[(r*NG+g)*3+0])
        );

        kmc_bank_timer #(
            .WIDTH(COL_W)
        ) u_wrgrp (
            .clk      (clk),
            .rst_n    (rst_n),
            .load     (col_wr & col_group),
            .value    (ccdl_plus),
            .remaining(wrgrp_left[(r*NG+g)*COL_W+:COL_W]),
            .expired  (group_expired[(r*NG+g)*3+1])
        );

        kmc_bank_timer #(
            .WIDTH(COL_W)
        ) u_wtrl (
            .clk      (clk),
            .rst_n    (rst_n),
            .load     (col_wr & col_group),
            .value    (wtrl_plus),
            .remaining(wtrl_left[(r*NG+g)*COL_W+:COL_W]),
            .expired  (group_expired[(r*NG+g)*3+2])
        );
      end
    end
  endgenerate

  // RANK-TO-RANK AND TURNAROUND TIMERS
  wire [NR-1:0] ccdr_expired;
  wire          rtw_expired;

  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ccdr
      wire col_here = col_cmd_valid & col_rank_sel[r];

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_ccdr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_here | (row_mrr & row_rank_sel[r])),
          .value    (col_here ? ccdr_plus : {1'b0, t_ccdr}),
          .remaining(ccdr_left[r*COL_W+:COL_W]),
          .expired  (ccdr_expired[r])
      );
    end
  endgenerate

  kmc_bank_timer #(
      .WIDTH(COL_W)
  ) u_rtw (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (col_rd | row_mrr),
      .value    (col_rd ? rtw_plus : {1'b0, t_rtw}),
      .remaining(rtw_left),
      .expired  (rtw_expired)
  );

  // FOUR-ACTIVATE WINDOW
  // Stage 0 holds the newest ACT of the rank, stage 3 the fourth newest.
  reg     [NR*FAW_DEPTH*SHORT_W-1:0] faw_reg;
  reg     [NR*FAW_DEPTH*SHORT_W-1:0] faw_left;
  reg     [NR*FAW_DEPTH*SHORT_W-1:0] faw_next;
  wire    [                  NR-1:0] faw_expired;

  integer                            rank_index;
  integer                            stage;
  always @* begin
    for (rank_index = 0; rank_index < NR; rank_index = rank_index + 1) begin
      for (stage = 0; stage < FAW_DEPTH; stage = stage + 1) begin
        if (row_act && row_rank_sel[rank_index]) begin
          faw_left[(rank_index*FAW_DEPTH+stage)*SHORT_W+:SHORT_W] = (stage == 0) ? t_faw :
                        faw_reg[(rank_index*FAW_DEPTH+stage-1)*SHORT_W+:SHORT_W];
        end else begin
          faw_left[(rank_index*FAW_DEPTH+stage)*SHORT_W+:SHORT_W] =
                        faw_reg[(rank_index*FAW_DEPTH+stage)*SHORT_W+:SHORT_W];
        end
        faw_next[(rank_index*FAW_DEPTH+stage)*SHORT_W+:SHORT_W] =
                    (faw_left[(rank_index*FAW_DEPTH+stage)*SHORT_W+:SHORT_W] > TICKS_PER_CYCLE) ?
                    faw_left[(rank_index*FAW_DEPTH+stage)*SHORT_W+:SHORT_W] - TICKS_PER_CYCLE : {SHORT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      faw_reg <= {(NR * FAW_DEPTH * SHORT_W) {1'b0}};
    end else begin
      faw_reg <= faw_next;
    end
  end

  generate
    for (r = 0; r < NR; r = r + 1) begin : g_faw
      assign faw_ok[r] = faw_left[(r*FAW_DEPTH+FAW_DEPTH-1)*SHORT_W+:SHORT_W] <= SHORT_SLOT0;
      assign faw_expired[r] = (faw_reg[r*FAW_DEPTH*SHORT_W+:FAW_DEPTH*SHORT_W] == {(FAW_DEPTH * SHORT_W) {1'b0}});
    end
  endgenerate

  assign rank_timers_expired = (&rank_expired) & (&group_expired) & (&ccdr_expired) & rtw_expired &
      (&faw_expired);

endmodule
