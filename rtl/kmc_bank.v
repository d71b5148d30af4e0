// Bank state, protocol timers, ready flags and PHY command slots of one channel.
`include "kmc_defs.vh"

module kmc_bank (
    input wire clk,
    input wire rst_n,

    // TIMING SETS
    input  wire [`KMC_TSET_W-1:0] timing_set0,
    input  wire [`KMC_TSET_W-1:0] timing_set1,
    input  wire                   swap_req,
    output wire                   swap_done,
    output wire                   timing_sel,
    output wire [`KMC_TSET_W-1:0] timing_active,

    // PICK REGISTERS OF THE SCHEDULER
    input wire                   row_cmd_valid,
    input wire [ `KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [ `KMC_ROW_W-1:0] row_cmd_row,
    input wire [ `KMC_MRA_W-1:0] row_cmd_mra,
    input wire [ `KMC_MRD_W-1:0] row_cmd_mrd,
    input wire [`KMC_CTAG_W-1:0] row_cmd_ctag,
    input wire                   col_cmd_valid,
    input wire                   col_cmd_write,
    input wire [`KMC_RANK_W-1:0] col_cmd_rank,
    input wire [`KMC_BANK_W-1:0] col_cmd_bank,
    input wire [`KMC_LCOL_W-1:0] col_cmd_lcol,
    input wire [`KMC_CTAG_W-1:0] col_cmd_ctag,

    // READY FLAGS
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] act_ok,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] refpb_ok,
    output wire [                      `KMC_RANKS-1:0] prea_ok,
    output wire [                      `KMC_RANKS-1:0] refab_ok,
    output wire [                      `KMC_RANKS-1:0] mrw_ok,
    output wire [                      `KMC_RANKS-1:0] mrr_ok,
    output wire [                      `KMC_RANKS-1:0] pde_ok,
    output wire [                      `KMC_RANKS-1:0] pdx_ok,
    output wire [                      `KMC_RANKS-1:0] sre_ok,
    output wire [                      `KMC_RANKS-1:0] srx_ok,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] act_ok_next,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] pre_ok_next,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] rd_ok_next,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] wr_ok_next,
    output wire [           `KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    output wire [`KMC_RANKS*`KMC_BANKS*`KMC_ROW_W-1:0] bank_row,
    output wire [                      `KMC_RANKS-1:0] rank_pd,
    output wire [                      `KMC_RANKS-1:0] rank_sr,

    // ISSUED COLUMN COMMANDS
    output wire                      rd_issue_valid,
    output wire                      rd_issue_mrr,
    output wire [   `KMC_CTAG_W-1:0] rd_issue_ctag,
    output wire                      wr_issue_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    output wire                      ev_ref,

    // PHY COMMAND SLOTS
    output wire [            `KMC_SLOTS-1:0] phy_cmd_valid,
    output wire [ `KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    output wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    output wire [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank,
    output wire [ `KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row,
    output wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col,
    output wire [ `KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra,
    output wire [ `KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd
);

  localparam NR = `KMC_RANKS;
  localparam NBR = `KMC_BANKS;
  localparam NB = NR * NBR;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam BG_W = `KMC_BG_W;
  localparam NG = 1 << BG_W;
  localparam INDEX_W = RANK_W + BANK_W;

  // Timer widths. Column fields carry one extra tick for slot 1.
  localparam SHORT_W = 8;
  localparam COL_W = 9;
  localparam LONG_W = 12;

  // A flag registered now covers a command two cycles ahead, which is
  // four ticks away in slot 0 and five in slot 1.
  localparam [SHORT_W-1:0] SHORT_SLOT0 = 4;
  localparam [COL_W-1:0] COL_SLOT0 = 4;
  localparam [COL_W-1:0] COL_SLOT1 = 5;
  localparam [LONG_W-1:0] LONG_SLOT0 = 4;
  localparam [LONG_W-1:0] LONG_SLOT1 = 5;

  // TIMING SET SELECT
  wire all_expired;
  wire channel_closed;
  wire [COL_W-1:0] rtp_plus;
  wire [COL_W-1:0] wr_plus;
  wire [COL_W-1:0] ccds_plus;
  wire [COL_W-1:0] ccdl_plus;
  wire [COL_W-1:0] wtrs_plus;
  wire [COL_W-1:0] wtrl_plus;
  wire [COL_W-1:0] rtw_plus;
  wire [COL_W-1:0] ccdr_plus;

  kmc_bank_tset u_tset (
      .clk          (clk),
      .rst_n        (rst_n),
      .timing_set0  (timing_set0),
      .timing_set1  (timing_set1),
      .swap_req     (swap_req),
      .swap_done    (swap_done),
      .timing_sel   (timing_sel),
      .timing_active(timing_active),
      .all_expired  (all_expired),
      .all_closed   (channel_closed),
      .row_cmd_valid(row_cmd_valid),
      .col_cmd_valid(col_cmd_valid),
      .rtp_plus     (rtp_plus),
      .wr_plus      (wr_plus),
      .ccds_plus    (ccds_plus),
      .ccdl_plus    (ccdl_plus),
      .wtrs_plus    (wtrs_plus),
      .wtrl_plus    (wtrl_plus),
      .rtw_plus     (rtw_plus),
      .ccdr_plus    (ccdr_plus)
  );

  // TIMING FIELDS IN FORCE
  wire [SHORT_W-1:0] t_rcd = timing_active[`KMC_T_RCD];
  wire [SHORT_W-1:0] t_rppb = timing_active[`KMC_T_RPPB];
  wire [SHORT_W-1:0] t_rpab = timing_active[`KMC_T_RPAB];
  wire [SHORT_W-1:0] t_ras = timing_active[`KMC_T_RAS];
  wire [SHORT_W-1:0] t_rc = timing_active[`KMC_T_RC];
  wire [SHORT_W-1:0] t_rrd = timing_active[`KMC_T_RRD];
  wire [SHORT_W-1:0] t_faw = timing_active[`KMC_T_FAW];
  wire [SHORT_W-1:0] t_ccds = timing_active[`KMC_T_CCDS];
  wire [SHORT_W-1:0] t_ccdl = timing_active[`KMC_T_CCDL];
  wire [SHORT_W-1:0] t_rtw = timing_active[`KMC_T_RTW];
  wire [SHORT_W-1:0] t_ccdr = timing_active[`KMC_T_CCDR];
  wire [SHORT_W-1:0] t_mrd = timing_active[`KMC_T_MRD];
  wire [SHORT_W-1:0] t_mrw = timing_active[`KMC_T_MRW];
  wire [SHORT_W-1:0] t_mrr = timing_active[`KMC_T_MRR];
  wire [SHORT_W-1:0] t_xp = timing_active[`KMC_T_XP];
  wire [SHORT_W-1:0] t_cke = timing_active[`KMC_T_CKE];
  wire [LONG_W-1:0] t_rfcab = timing_active[`KMC_T_RFCAB];
  wire [LONG_W-1:0] t_rfcpb = timing_active[`KMC_T_RFCPB];
  wire [LONG_W-1:0] t_xsr = timing_active[`KMC_T_XSR];
  wire [LONG_W-1:0] t_sr = timing_active[`KMC_T_SR];
  wire [SHORT_W-1:0] t_pbr2pbr = timing_active[`KMC_T_PBR2PBR];
  wire [SHORT_W-1:0] t_pbr2act = timing_active[`KMC_T_PBR2ACT];

  // PICK DECODE
  wire row_act = row_cmd_valid & (row_cmd_type == `KMC_CMD_ACT);
  wire row_pre = row_cmd_valid & (row_cmd_type == `KMC_CMD_PRE);
  wire row_prea = row_cmd_valid & (row_cmd_type == `KMC_CMD_PREA);
  wire row_refab = row_cmd_valid & (row_cmd_type == `KMC_CMD_REFAB);
  wire row_refpb = row_cmd_valid & (row_cmd_type == `KMC_CMD_REFPB);
  wire row_refp2b = row_cmd_valid & (row_cmd_type == `KMC_CMD_REFP2B);
  wire row_pde = row_cmd_valid & (row_cmd_type == `KMC_CMD_PDE);
  wire row_pdx = row_cmd_valid & (row_cmd_type == `KMC_CMD_PDX);
  wire row_sre = row_cmd_valid & (row_cmd_type == `KMC_CMD_SRE);
  wire row_srx = row_cmd_valid & (row_cmd_type == `KMC_CMD_SRX);
  wire row_mrw = row_cmd_valid & (row_cmd_type == `KMC_CMD_MRW);
  wire row_mrr = row_cmd_valid & (row_cmd_type == `KMC_CMD_MRR);
  wire row_refbank = row_refpb | row_refp2b;
  wire col_rd = col_cmd_valid & ~col_cmd_write;
  wire col_wr = col_cmd_valid & col_cmd_write;

  wire [NB-1:0] row_bank_sel;
  wire [NB-1:0] row_refreshed;
  wire [NB-1:0] col_bank_sel;
  wire [NR-1:0] row_rank_sel;
  wire [NR-1:0] col_rank_sel;
  wire [NR*NG-1:0] col_group_sel;

  genvar b, r, g;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_sel
      localparam [INDEX_W-1:0] INDEX = b;
      assign row_bank_sel[b] = ({row_cmd_rank, row_cmd_bank} == INDEX);
      assign col_bank_sel[b] = ({col_cmd_rank, col_cmd_bank} == INDEX);
      // REFP2B names the pair by its low bank, both share bank bits 2:0
      assign row_refreshed[b] = (row_refpb & row_bank_sel[b]) |
                (row_refp2b & (row_cmd_rank == INDEX[INDEX_W-1:BANK_W]) &
                 (row_cmd_bank[BANK_W-2:0] == INDEX[BANK_W-2:0]));
    end
    for (r = 0; r < NR; r = r + 1) begin : g_rank_sel
      localparam [RANK_W-1:0] RANK = r;
      assign row_rank_sel[r] = (row_cmd_rank == RANK);
      assign col_rank_sel[r] = (col_cmd_rank == RANK);
      for (g = 0; g < NG; g = g + 1) begin : g_group_sel
        localparam [BG_W-1:0] GROUP = g;
        assign col_group_sel[r*NG+g] = col_rank_sel[r] & (col_cmd_bank[BANK_W-1:BANK_W-BG_W] == GROUP);
      end
    end
  endgenerate

  // BANK STATE AND PER-BANK TIMERS
  wire [NB*SHORT_W-1:0] rc_left;
  wire [NB*SHORT_W-1:0] rcd_left;
  wire [NB*SHORT_W-1:0] ras_left;
  wire [NB*SHORT_W-1:0] rp_left;
  wire [NB*COL_W-1:0] rtp_left;
  wire [NB*COL_W-1:0] wrr_left;
  wire [NB*LONG_W-1:0] rfcpb_left;
  wire bank_timers_expired;
  wire [NB-1:0] open_next;
  wire [NR-1:0] pd_next;
  wire [NR-1:0] sr_next;

  kmc_bank_state u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .t_rc               (t_rc),
      .t_rcd              (t_rcd),
      .t_ras              (t_ras),
      .t_rppb             (t_rppb),
      .t_rfcpb            (t_rfcpb),
      .rtp_plus           (rtp_plus),
      .wr_plus            (wr_plus),
      .row_act            (row_act),
      .row_pre            (row_pre),
      .row_prea           (row_prea),
      .row_pde            (row_pde),
      .row_pdx            (row_pdx),
      .row_sre            (row_sre),
      .row_srx            (row_srx),
      .col_rd             (col_rd),
      .col_wr             (col_wr),
      .row_bank_sel       (row_bank_sel),
      .row_refreshed      (row_refreshed),
      .col_bank_sel       (col_bank_sel),
      .row_rank_sel       (row_rank_sel),
      .row_cmd_row        (row_cmd_row),
      .rc_left            (rc_left),
      .rcd_left           (rcd_left),
      .ras_left           (ras_left),
      .rp_left            (rp_left),
      .rtp_left           (rtp_left),
      .wrr_left           (wrr_left),
      .rfcpb_left         (rfcpb_left),
      .bank_timers_expired(bank_timers_expired),
      .open_next          (open_next),
      .pd_next            (pd_next),
      .sr_next            (sr_next),
      .bank_open          (bank_open),
      .bank_row           (bank_row),
      .rank_pd            (rank_pd),
      .rank_sr            (rank_sr)
  );

  // RANK TIMERS AND ACTIVATE WINDOW
  wire [NR*SHORT_W-1:0] rrd_left;
  wire [NR*SHORT_W-1:0] rpab_left;
  wire [NR*SHORT_W-1:0] prerank_left;
  wire [NR*LONG_W-1:0] rfcab_left;
  wire [NR*SHORT_W-1:0] pbr2act_left;
  wire [NR*SHORT_W-1:0] pbr2pbr_left;
  wire [NR*SHORT_W-1:0] mrw_left;
  wire [NR*SHORT_W-1:0] mrd_left;
  wire [NR*SHORT_W-1:0] mrr_left;
  wire [NR*SHORT_W-1:0] cke_left;
  wire [NR*SHORT_W-1:0] xp_left;
  wire [NR*LONG_W-1:0] sr_left;
  wire [NR*LONG_W-1:0] xsr_left;
  wire [NR*COL_W-1:0] rdany_left;
  wire [NR*COL_W-1:0] wrany_left;
  wire [NR*COL_W-1:0] wtrs_left;
  wire [NR*COL_W-1:0] ccdr_left;
  wire [NR*NG*COL_W-1:0] rdgrp_left;
  wire [NR*NG*COL_W-1:0] wrgrp_left;
  wire [NR*NG*COL_W-1:0] wtrl_left;
  wire [COL_W-1:0] rtw_left;
  wire [NR-1:0] faw_ok;
  wire rank_timers_expired;

  kmc_bank_rank u_rank (
      .clk                (clk),
      .rst_n              (rst_n),
      .t_rrd              (t_rrd),
      .t_rpab             (t_rpab),
      .t_rppb             (t_rppb),
      .t_rfcab            (t_rfcab),
      .t_pbr2act          (t_pbr2act),
      .t_pbr2pbr          (t_pbr2pbr),
      .t_mrw              (t_mrw),
      .t_mrd              (t_mrd),
      .t_mrr              (t_mrr),
      .t_cke              (t_cke),
      .t_xp               (t_xp),
      .t_sr               (t_sr),
      .t_xsr              (t_xsr),
      .t_ccds             (t_ccds),
      .t_ccdl             (t_ccdl),
      .t_ccdr             (t_ccdr),
      .t_rtw              (t_rtw),
      .t_faw              (t_faw),
      .ccds_plus          (ccds_plus),
      .ccdl_plus          (ccdl_plus),
      .wtrs_plus          (wtrs_plus),
      .wtrl_plus          (wtrl_plus),
      .rtw_plus           (rtw_plus),
      .ccdr_plus          (ccdr_plus),
      .row_act            (row_act),
      .row_pre            (row_pre),
      .row_prea           (row_prea),
      .row_refab          (row_refab),
      .row_refbank        (row_refbank),
      .row_pde            (row_pde),
      .row_pdx            (row_pdx),
      .row_sre            (row_sre),
      .row_srx            (row_srx),
      .row_mrw            (row_mrw),
      .row_mrr            (row_mrr),
      .col_cmd_valid      (col_cmd_valid),
      .col_rd             (col_rd),
      .col_wr             (col_wr),
      .row_rank_sel       (row_rank_sel),
      .col_rank_sel       (col_rank_sel),
      .col_group_sel      (col_group_sel),
      .rrd_left           (rrd_left),
      .rpab_left          (rpab_left),
      .prerank_left       (prerank_left),
      .rfcab_left         (rfcab_left),
      .pbr2act_left       (pbr2act_left),
      .pbr2pbr_left       (pbr2pbr_left),
      .mrw_left           (mrw_left),
      .mrd_left           (mrd_left),
      .mrr_left           (mrr_left),
      .cke_left           (cke_left),
      .xp_left            (xp_left),
      .sr_left            (sr_left),
      .xsr_left           (xsr_left),
      .rdany_left         (rdany_left),
      .wrany_left         (wrany_left),
      .wtrs_left          (wtrs_left),
      .ccdr_left          (ccdr_left),
      .rdgrp_left         (rdgrp_left),
      .wrgrp_left         (wrgrp_left),
      .wtrl_left          (wtrl_left),
      .rtw_left           (rtw_left),
      .faw_ok             (faw_ok),
      .rank_timers_expired(rank_timers_expired)
  );

  assign all_expired = bank_timers_expired & rank_timers_expired;

  // Hold a swap until every bank of the channel is closed, because the
  // DRAM may change its operating point only with every bank precharged.
  assign channel_closed = ~|bank_open;

  // RANK CONDITIONS
  wire [NR-1:0] any_slot0;  // REFAB, MRW, MRR, PDX and SRX to any later command
  wire [NR-1:0] any_slot1;
  wire [NR-1:0] awake;
  wire [NR-1:0] all_closed;
  wire [NR-1:0] prea_banks;
  wire [NR-1:0] ccdr_slot0;  // reads and writes of the other ranks
  wire [NR-1:0] ccdr_slot1;
  wire [NR-1:0] mrr_bus;
  wire [NR-1:0] mrw_any;
  wire [NB-1:0] bank_pre_done;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_pre_done
      assign bank_pre_done[b] = ~open_next[b] |
                ((ras_left[b*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & (rtp_left[b*COL_W+:COL_W] <= COL_SLOT0) &
                 (wrr_left[b*COL_W+:COL_W] <= COL_SLOT0));
    end
    for (r = 0; r < NR; r = r + 1) begin : g_rank_ok
      wire [NR-1:0] ccdr0_each;
      wire [NR-1:0] ccdr1_each;
      wire [NG-1:0] rdgrp_slot0;
      wire [NG-1:0] wtrl_slot0;
      wire others0 = (mrr_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0) &
                (xp_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & (rfcab_left[r*LONG_W+:LONG_W] <= LONG_SLOT0) &
                (xsr_left[r*LONG_W+:LONG_W] <= LONG_SLOT0);

      assign mrw_any[r] = others0 & (mrw_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0);
      assign any_slot0[r] = others0 & (mrd_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0);
      assign any_slot1[r] = ({1'b0, mrr_left[r*SHORT_W+:SHORT_W]} <= COL_SLOT1) &
                ({1'b0, xp_left[r*SHORT_W+:SHORT_W]} <= COL_SLOT1) &
                ({1'b0, mrd_left[r*SHORT_W+:SHORT_W]} <= COL_SLOT1) &
                (rfcab_left[r*LONG_W+:LONG_W] <= LONG_SLOT1) & (xsr_left[r*LONG_W+:LONG_W] <= LONG_SLOT1);
      assign awake[r] = ~pd_next[r] & ~sr_next[r];
      assign all_closed[r] = ~|open_next[r*NBR+:NBR];
      assign prea_banks[r] = &bank_pre_done[r*NBR+:NBR];

      for (g = 0; g < NR; g = g + 1) begin : g_other
        assign ccdr0_each[g] = (g == r) | (ccdr_left[g*COL_W+:COL_W] <= COL_SLOT0);
        assign ccdr1_each[g] = (g == r) | (ccdr_left[g*COL_W+:COL_W] <= COL_SLOT1);
      end
      assign ccdr_slot0[r] = &ccdr0_each;
      assign ccdr_slot1[r] = &ccdr1_each;

      for (g = 0; g < NG; g = g + 1) begin : g_group_ok
        assign rdgrp_slot0[g] = rdgrp_left[(r*NG+g)*COL_W+:COL_W] <= COL_SLOT0;
        assign wtrl_slot0[g]  = wtrl_left[(r*NG+g)*COL_W+:COL_W] <= COL_SLOT0;
      end
      assign mrr_bus[r] = (rdany_left[r*COL_W+:COL_W] <= COL_SLOT0) & (&rdgrp_slot0) &
                (wtrs_left[r*COL_W+:COL_W] <= COL_SLOT0) & (&wtrl_slot0) & ccdr_slot0[r];
    end
  endgenerate

  // READY FLAGS FOR THE PLACEMENT AFTER NEXT
  // The bank flags also leave before their registers, because kmc_sched
  // registers its per-entry lookups of them one cycle ahead of the pick.
  wire [NB-1:0] refpb_ok_next;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank_ok
      localparam integer RANK = b >> BANK_W;
      localparam integer GROUP = b >> (BANK_W - BG_W);
      wire rank_row_ok = awake[RANK] & any_slot0[RANK];
      wire rank_col_ok = awake[RANK] & any_slot1[RANK] & ccdr_slot1[RANK];
      wire rcd_ok = {1'b0, rcd_left[b*SHORT_W+:SHORT_W]} <= COL_SLOT1;
      wire rp_ok = rp_left[b*SHORT_W+:SHORT_W] <= SHORT_SLOT0;

      assign act_ok_next[b] = ~open_next[b] & rank_row_ok & rp_ok &
                (rc_left[b*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & (rfcpb_left[b*LONG_W+:LONG_W] <= LONG_SLOT0) &
                (rrd_left[RANK*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & faw_ok[RANK] &
                (rpab_left[RANK*SHORT_W+:SHORT_W] <= SHORT_SLOT0) &
                (pbr2act_left[RANK*SHORT_W+:SHORT_W] <= SHORT_SLOT0);

      assign pre_ok_next[b] = open_next[b] & rank_row_ok &
                (ras_left[b*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & (rtp_left[b*COL_W+:COL_W] <= COL_SLOT0) &
                (wrr_left[b*COL_W+:COL_W] <= COL_SLOT0);

      assign rd_ok_next[b] = open_next[b] & rank_col_ok & rcd_ok &
                (rdany_left[RANK*COL_W+:COL_W] <= COL_SLOT1) & (rdgrp_left[GROUP*COL_W+:COL_W] <= COL_SLOT1) &
                (wtrs_left[RANK*COL_W+:COL_W] <= COL_SLOT1) & (wtrl_left[GROUP*COL_W+:COL_W] <= COL_SLOT1);

      assign wr_ok_next[b] = open_next[b] & rank_col_ok & rcd_ok &
                (wrany_left[RANK*COL_W+:COL_W] <= COL_SLOT1) & (wrgrp_left[GROUP*COL_W+:COL_W] <= COL_SLOT1) &
                (rtw_left <= COL_SLOT1);

      assign refpb_ok_next[b] = ~open_next[b] & rank_row_ok & rp_ok &
                (rpab_left[RANK*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & (rrd_left[RANK*SHORT_W+:SHORT_W] <= SHORT_SLOT0) &
                (pbr2pbr_left[RANK*SHORT_W+:SHORT_W] <= SHORT_SLOT0);
    end
  endgenerate

  wire [NR-1:0] prea_ok_next = awake & any_slot0 & prea_banks;
  wire [NR-1:0] refab_ok_next;
  wire [NR-1:0] mrw_ok_next = awake & mrw_any;
  wire [NR-1:0] mrr_ok_next = awake & any_slot0 & mrr_bus;
  wire [NR-1:0] pde_ok_next = awake & any_slot0 & all_closed;
  wire [NR-1:0] pdx_ok_next;
  wire [NR-1:0] sre_ok_next = awake & any_slot0 & all_closed;
  wire [NR-1:0] srx_ok_next;

  generate
    for (r = 0; r < NR; r = r + 1) begin : g_rank_flags
      assign refab_ok_next[r] = awake[r] & any_slot0[r] & all_closed[r] &
                (rpab_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0) & (prerank_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0);
      assign pdx_ok_next[r] = pd_next[r] & ~sr_next[r] & any_slot0[r] &
                (cke_left[r*SHORT_W+:SHORT_W] <= SHORT_SLOT0);
      assign srx_ok_next[r] = sr_next[r] & ~pd_next[r] & any_slot0[r] &
                (sr_left[r*LONG_W+:LONG_W] <= LONG_SLOT0);
    end
  endgenerate

  reg [NB-1:0] act_ok_reg;
  reg [NB-1:0] pre_ok_reg;
  reg [NB-1:0] rd_ok_reg;
  reg [NB-1:0] wr_ok_reg;
  reg [NB-1:0] refpb_ok_reg;
  reg [NR-1:0] prea_ok_reg;
  reg [NR-1:0] refab_ok_reg;
  reg [NR-1:0] mrw_ok_reg;
  reg [NR-1:0] mrr_ok_reg;
  reg [NR-1:0] pde_ok_reg;
  reg [NR-1:0] pdx_ok_reg;
  reg [NR-1:0] sre_ok_reg;
  reg [NR-1:0] srx_ok_reg;

  // Reset leaves every bank closed and every rank awake with no timer running.
  always @(posedge clk) begin
    if (!rst_n) begin
      act_ok_reg   <= {NB{1'b1}};
      pre_ok_reg   <= {NB{1'b0}};
      rd_ok_reg    <= {NB{1'b0}};
      wr_ok_reg    <= {NB{1'b0}};
      refpb_ok_reg <= {NB{1'b1}};
      prea_ok_reg  <= {NR{1'b1}};
      refab_ok_reg <= {NR{1'b1}};
      mrw_ok_reg   <= {NR{1'b1}};
      mrr_ok_reg   <= {NR{1'b1}};
      pde_ok_reg   <= {NR{1'b1}};
      pdx_ok_reg   <= {NR{1'b0}};
      sre_ok_reg   <= {NR{1'b1}};
      srx_ok_reg   <= {NR{1'b0}};
    end else begin
      act_ok_reg   <= act_ok_next;
      pre_ok_reg   <= pre_ok_next;
      rd_ok_reg    <= rd_ok_next;
      wr_ok_reg    <= wr_ok_next;
      refpb_ok_reg <= refpb_ok_next;
      prea_ok_reg  <= prea_ok_next;
      refab_ok_reg <= refab_ok_next;
      mrw_ok_reg   <= mrw_ok_next;
      mrr_ok_reg   <= mrr_ok_next;
      pde_ok_reg   <= pde_ok_next;
      pdx_ok_reg   <= pdx_ok_next;
      sre_ok_reg   <= sre_ok_next;
      srx_ok_reg   <= srx_ok_next;
    end
  end

  assign act_ok   = act_ok_reg;
  assign pre_ok   = pre_ok_reg;
  assign rd_ok    = rd_ok_reg;
  assign wr_ok    = wr_ok_reg;
  assign refpb_ok = refpb_ok_reg;
  assign prea_ok  = prea_ok_reg;
  assign refab_ok = refab_ok_reg;
  assign mrw_ok   = mrw_ok_reg;
  assign mrr_ok   = mrr_ok_reg;
  assign pde_ok   = pde_ok_reg;
  assign pdx_ok   = pdx_ok_reg;
  assign sre_ok   = sre_ok_reg;
  assign srx_ok   = srx_ok_reg;

  // PHY SLOTS AND ISSUE REPORTS
  kmc_bank_slots u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .row_cmd_valid (row_cmd_valid),
      .row_cmd_type  (row_cmd_type),
      .row_cmd_rank  (row_cmd_rank),
      .row_cmd_bank  (row_cmd_bank),
      .row_cmd_row   (row_cmd_row),
      .row_cmd_mra   (row_cmd_mra),
      .row_cmd_mrd   (row_cmd_mrd),
      .row_cmd_ctag  (row_cmd_ctag),
      .col_cmd_valid (col_cmd_valid),
      .col_cmd_write (col_cmd_write),
      .col_cmd_rank  (col_cmd_rank),
      .col_cmd_bank  (col_cmd_bank),
      .col_cmd_lcol  (col_cmd_lcol),
      .col_cmd_ctag  (col_cmd_ctag),
      .col_rd        (col_rd),
      .col_wr        (col_wr),
      .row_mrr       (row_mrr),
      .row_refab     (row_refab),
      .row_refbank   (row_refbank),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_mrr  (rd_issue_mrr),
      .rd_issue_ctag (rd_issue_ctag),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot (wr_issue_slot),
      .ev_ref        (ev_ref),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_type  (phy_cmd_type),
      .phy_cmd_rank  (phy_cmd_rank),
      .phy_cmd_bank  (phy_cmd_bank),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrd   (phy_cmd_mrd)
  );

endmodule
