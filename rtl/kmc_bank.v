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
  localparam ROW_W = `KMC_ROW_W;
  localparam INDEX_W = RANK_W + BANK_W;
  localparam FAW_DEPTH = 4;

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
  localparam [SHORT_W-1:0] TICKS_PER_CYCLE = 2;

  // TIMING SET SELECT
  reg timing_sel_reg;
  reg swap_done_reg;
  reg [`KMC_TSET_W-1:0] timing_active_reg;
  reg [COL_W-1:0] rtp_plus_reg;
  reg [COL_W-1:0] wr_plus_reg;
  reg [COL_W-1:0] ccds_plus_reg;
  reg [COL_W-1:0] ccdl_plus_reg;
  reg [COL_W-1:0] wtrs_plus_reg;
  reg [COL_W-1:0] wtrl_plus_reg;
  reg [COL_W-1:0] rtw_plus_reg;
  reg [COL_W-1:0] ccdr_plus_reg;

  wire all_expired;
  wire swap_fire = swap_req & ~swap_done_reg & all_expired & ~row_cmd_valid & ~col_cmd_valid;
  wire timing_sel_next = timing_sel_reg ^ swap_fire;
  wire [`KMC_TSET_W-1:0] timing_next = timing_sel_next ? timing_set1 : timing_set0;

  always @(posedge clk) begin
    if (!rst_n) begin
      timing_sel_reg <= 1'b0;
      swap_done_reg  <= 1'b0;
    end else begin
      timing_sel_reg <= timing_sel_next;
      swap_done_reg  <= swap_fire;
    end
  end

  // Load the active set from the selected input every cycle. It needs no
  // reset, because it is valid after one reset cycle.
  always @(posedge clk) begin
    timing_active_reg <= timing_next;
    rtp_plus_reg      <= {1'b0, timing_next[`KMC_T_RTP]} + 1'b1;
    wr_plus_reg       <= {1'b0, timing_next[`KMC_T_WR]} + 1'b1;
    ccds_plus_reg     <= {1'b0, timing_next[`KMC_T_CCDS]} + 1'b1;
    ccdl_plus_reg     <= {1'b0, timing_next[`KMC_T_CCDL]} + 1'b1;
    wtrs_plus_reg     <= {1'b0, timing_next[`KMC_T_WTRS]} + 1'b1;
    wtrl_plus_reg     <= {1'b0, timing_next[`KMC_T_WTRL]} + 1'b1;
    rtw_plus_reg      <= {1'b0, timing_next[`KMC_T_RTW]} + 1'b1;
    ccdr_plus_reg     <= {1'b0, timing_next[`KMC_T_CCDR]} + 1'b1;
  end

  assign timing_sel    = timing_sel_reg;
  assign swap_done     = swap_done_reg;
  assign timing_active = timing_active_reg;

  // TIMING FIELDS IN FORCE
  wire [SHORT_W-1:0] t_rcd = timing_active_reg[`KMC_T_RCD];
  wire [SHORT_W-1:0] t_rppb = timing_active_reg[`KMC_T_RPPB];
  wire [SHORT_W-1:0] t_rpab = timing_active_reg[`KMC_T_RPAB];
  wire [SHORT_W-1:0] t_ras = timing_active_reg[`KMC_T_RAS];
  wire [SHORT_W-1:0] t_rc = timing_active_reg[`KMC_T_RC];
  wire [SHORT_W-1:0] t_rrd = timing_active_reg[`KMC_T_RRD];
  wire [SHORT_W-1:0] t_faw = timing_active_reg[`KMC_T_FAW];
  wire [SHORT_W-1:0] t_ccds = timing_active_reg[`KMC_T_CCDS];
  wire [SHORT_W-1:0] t_ccdl = timing_active_reg[`KMC_T_CCDL];
  wire [SHORT_W-1:0] t_rtw = timing_active_reg[`KMC_T_RTW];
  wire [SHORT_W-1:0] t_ccdr = timing_active_reg[`KMC_T_CCDR];
  wire [SHORT_W-1:0] t_mrd = timing_active_reg[`KMC_T_MRD];
  wire [SHORT_W-1:0] t_mrw = timing_active_reg[`KMC_T_MRW];
  wire [SHORT_W-1:0] t_mrr = timing_active_reg[`KMC_T_MRR];
  wire [SHORT_W-1:0] t_xp = timing_active_reg[`KMC_T_XP];
  wire [SHORT_W-1:0] t_cke = timing_active_reg[`KMC_T_CKE];
  wire [LONG_W-1:0] t_rfcab = timing_active_reg[`KMC_T_RFCAB];
  wire [LONG_W-1:0] t_rfcpb = timing_active_reg[`KMC_T_RFCPB];
  wire [LONG_W-1:0] t_xsr = timing_active_reg[`KMC_T_XSR];
  wire [LONG_W-1:0] t_sr = timing_active_reg[`KMC_T_SR];
  wire [SHORT_W-1:0] t_pbr2pbr = timing_active_reg[`KMC_T_PBR2PBR];
  wire [SHORT_W-1:0] t_pbr2act = timing_active_reg[`KMC_T_PBR2ACT];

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

  // PER-BANK TIMERS
  wire [NB*SHORT_W-1:0] rc_left;
  wire [NB*SHORT_W-1:0] rcd_left;
  wire [NB*SHORT_W-1:0] ras_left;
  wire [NB*SHORT_W-1:0] rp_left;
  wire [NB*COL_W-1:0] rtp_left;
  wire [NB*COL_W-1:0] wrr_left;
  wire [NB*LONG_W-1:0] rfcpb_left;
  wire [NB*7-1:0] bank_expired;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank
      wire act_here = row_act & row_bank_sel[b];

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rc (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (act_here),
          .value    (t_rc),
          .remaining(rc_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+0])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rcd (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (act_here),
          .value    (t_rcd),
          .remaining(rcd_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+1])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_ras (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (act_here),
          .value    (t_ras),
          .remaining(ras_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+2])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rp (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_pre & row_bank_sel[b]),
          .value    (t_rppb),
          .remaining(rp_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+3])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_rtp (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_rd & col_bank_sel[b]),
          .value    (rtp_plus_reg),
          .remaining(rtp_left[b*COL_W+:COL_W]),
          .expired  (bank_expired[b*7+4])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_wr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_wr & col_bank_sel[b]),
          .value    (wr_plus_reg),
          .remaining(wrr_left[b*COL_W+:COL_W]),
          .expired  (bank_expired[b*7+5])
      );

      kmc_bank_timer #(
          .WIDTH(LONG_W)
      ) u_rfcpb (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_refreshed[b]),
          .value    (t_rfcpb),
          .remaining(rfcpb_left[b*LONG_W+:LONG_W]),
          .expired  (bank_expired[b*7+6])
      );
    end
  endgenerate

  // PER-RANK TIMERS
  localparam RANK_TIMERS = 16;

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
  wire [NR*RANK_TIMERS-1:0] rank_expired;
  wire [NR*NG*3-1:0] group_expired;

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
          .value    ((col_rd & col_here) ? ccds_plus_reg : {1'b0, t_ccds}),
          .remaining(rdany_left[r*COL_W+:COL_W]),
          .expired  (rank_expired[r*RANK_TIMERS+13])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_wrany (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_wr & col_here),
          .value    (ccds_plus_reg),
          .remaining(wrany_left[r*COL_W+:COL_W]),
          .expired  (rank_expired[r*RANK_TIMERS+14])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_wtrs (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_wr & col_here),
          .value    (wtrs_plus_reg),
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
            .value    ((col_rd & col_group) ? ccdl_plus_reg : {1'b0, t_ccdl}),
            .remaining(rdgrp_left[(r*NG+g)*COL_W+:COL_W]),
            .expired  (group_expired[(r*NG+g)*3+0])
        );

        kmc_bank_timer #(
            .WIDTH(COL_W)
        ) u_wrgrp (
            .clk      (clk),
            .rst_n    (rst_n),
            .load     (col_wr & col_group),
            .value    (ccdl_plus_reg),
            .remaining(wrgrp_left[(r*NG+g)*COL_W+:COL_W]),
            .expired  (group_expired[(r*NG+g)*3+1])
        );

        kmc_bank_timer #(
            .WIDTH(COL_W)
        ) u_wtrl (
            .clk      (clk),
            .rst_n    (rst_n),
            .load     (col_wr & col_group),
            .value    (wtrl_plus_reg),
            .remaining(wtrl_left[(r*NG+g)*COL_W+:COL_W]),
            .expired  (group_expired[(r*NG+g)*3+2])
        );
      end
    end
  endgenerate

  // RANK-TO-RANK AND TURNAROUND TIMERS
  wire [   NR-1:0] ccdr_expired;
  wire             rtw_expired;
  wire [COL_W-1:0] rtw_left;

  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ccdr
      wire col_here = col_cmd_valid & col_rank_sel[r];

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_ccdr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_here | (row_mrr & row_rank_sel[r])),
          .value    (col_here ? ccdr_plus_reg : {1'b0, t_ccdr}),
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
      .value    (col_rd ? rtw_plus_reg : {1'b0, t_rtw}),
      .remaining(rtw_left),
      .expired  (rtw_expired)
  );

  // FOUR-ACTIVATE WINDOW
  // Stage 0 holds the newest ACT of the rank, stage 3 the fourth newest.
  reg     [NR*FAW_DEPTH*SHORT_W-1:0] faw_reg;
  reg     [NR*FAW_DEPTH*SHORT_W-1:0] faw_left;
  reg     [NR*FAW_DEPTH*SHORT_W-1:0] faw_next;
  wire    [                  NR-1:0] faw_ok;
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

  assign all_expired = (&bank_expired) & (&rank_expired) & (&group_expired) & (&ccdr_expired) &
        rtw_expired & (&faw_expired);

  // BANK AND RANK STATE
  reg  [      NB-1:0] open_reg;
  reg  [NB*ROW_W-1:0] row_reg;
  reg  [      NR-1:0] pd_reg;
  reg  [      NR-1:0] sr_reg;
  wire [      NB-1:0] open_next;
  wire [      NR-1:0] pd_next;
  wire [      NR-1:0] sr_next;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_open
      localparam integer RANK = b >> BANK_W;
      assign open_next[b] = (row_act & row_bank_sel[b]) |
                (open_reg[b] & ~(row_pre & row_bank_sel[b]) & ~(row_prea & row_rank_sel[RANK]));
    end
    for (r = 0; r < NR; r = r + 1) begin : g_power
      assign pd_next[r] = (row_pde & row_rank_sel[r]) | (pd_reg[r] & ~(row_pdx & row_rank_sel[r]));
      assign sr_next[r] = (row_sre & row_rank_sel[r]) | (sr_reg[r] & ~(row_srx & row_rank_sel[r]));
    end
  endgenerate

  integer bank_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {NB{1'b0}};
      row_reg  <= {(NB * ROW_W) {1'b0}};
      pd_reg   <= {NR{1'b0}};
      sr_reg   <= {NR{1'b0}};
    end else begin
      open_reg <= open_next;
      pd_reg   <= pd_next;
      sr_reg   <= sr_next;
      for (bank_index = 0; bank_index < NB; bank_index = bank_index + 1) begin
        if (row_act && row_bank_sel[bank_index]) begin
          row_reg[bank_index*ROW_W+:ROW_W] <= row_cmd_row;
        end
      end
    end
  end

  assign bank_open = open_reg;
  assign bank_row  = row_reg;
  assign rank_pd   = pd_reg;
  assign rank_sr   = sr_reg;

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
  localparam SLOT_ROW = 0;
  localparam SLOT_COL = 1;

  reg [            `KMC_SLOTS-1:0] phy_valid_reg;
  reg [ `KMC_SLOTS*`KMC_CMD_W-1:0] phy_type_reg;
  reg [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_rank_reg;
  reg [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_bank_reg;
  reg [ `KMC_SLOTS*`KMC_ROW_W-1:0] phy_row_reg;
  reg [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_col_reg;
  reg [ `KMC_SLOTS*`KMC_MRA_W-1:0] phy_mra_reg;
  reg [ `KMC_SLOTS*`KMC_MRD_W-1:0] phy_mrd_reg;
  reg                              rd_issue_valid_reg;
  reg                              rd_issue_mrr_reg;
  reg [           `KMC_CTAG_W-1:0] rd_issue_ctag_reg;
  reg                              wr_issue_valid_reg;
  reg [        `KMC_WRQ_IDX_W-1:0] wr_issue_slot_reg;
  reg                              ev_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_valid_reg      <= {`KMC_SLOTS{1'b0}};
      phy_type_reg       <= {(`KMC_SLOTS * `KMC_CMD_W) {1'b0}};
      phy_rank_reg       <= {(`KMC_SLOTS * `KMC_RANK_W) {1'b0}};
      phy_bank_reg       <= {(`KMC_SLOTS * `KMC_BANK_W) {1'b0}};
      phy_row_reg        <= {(`KMC_SLOTS * `KMC_ROW_W) {1'b0}};
      phy_col_reg        <= {(`KMC_SLOTS * `KMC_LCOL_W) {1'b0}};
      phy_mra_reg        <= {(`KMC_SLOTS * `KMC_MRA_W) {1'b0}};
      phy_mrd_reg        <= {(`KMC_SLOTS * `KMC_MRD_W) {1'b0}};
      rd_issue_valid_reg <= 1'b0;
      rd_issue_mrr_reg   <= 1'b0;
      rd_issue_ctag_reg  <= {`KMC_CTAG_W{1'b0}};
      wr_issue_valid_reg <= 1'b0;
      wr_issue_slot_reg  <= {`KMC_WRQ_IDX_W{1'b0}};
      ev_ref_reg         <= 1'b0;
    end else begin
      phy_valid_reg <= {col_cmd_valid, row_cmd_valid};

      phy_type_reg[SLOT_ROW*`KMC_CMD_W+:`KMC_CMD_W] <= row_cmd_valid ? row_cmd_type : `KMC_CMD_NOP;
      phy_rank_reg[SLOT_ROW*`KMC_RANK_W+:`KMC_RANK_W] <= row_cmd_rank;
      phy_bank_reg[SLOT_ROW*`KMC_BANK_W+:`KMC_BANK_W] <= row_cmd_bank;
      phy_row_reg[SLOT_ROW*`KMC_ROW_W+:`KMC_ROW_W] <= row_cmd_row;
      phy_col_reg[SLOT_ROW*`KMC_LCOL_W+:`KMC_LCOL_W] <= {`KMC_LCOL_W{1'b0}};
      phy_mra_reg[SLOT_ROW*`KMC_MRA_W+:`KMC_MRA_W] <= row_cmd_mra;
      phy_mrd_reg[SLOT_ROW*`KMC_MRD_W+:`KMC_MRD_W] <= row_cmd_mrd;

      phy_type_reg[SLOT_COL*`KMC_CMD_W+:`KMC_CMD_W] <= !col_cmd_valid ? `KMC_CMD_NOP :
                col_cmd_write ? `KMC_CMD_WR : `KMC_CMD_RD;
      phy_rank_reg[SLOT_COL*`KMC_RANK_W+:`KMC_RANK_W] <= col_cmd_rank;
      phy_bank_reg[SLOT_COL*`KMC_BANK_W+:`KMC_BANK_W] <= col_cmd_bank;
      phy_row_reg[SLOT_COL*`KMC_ROW_W+:`KMC_ROW_W] <= {`KMC_ROW_W{1'b0}};
      phy_col_reg[SLOT_COL*`KMC_LCOL_W+:`KMC_LCOL_W] <= col_cmd_lcol;
      phy_mra_reg[SLOT_COL*`KMC_MRA_W+:`KMC_MRA_W] <= {`KMC_MRA_W{1'b0}};
      phy_mrd_reg[SLOT_COL*`KMC_MRD_W+:`KMC_MRD_W] <= {`KMC_MRD_W{1'b0}};

      rd_issue_valid_reg <= col_rd | row_mrr;
      rd_issue_mrr_reg <= row_mrr;
      rd_issue_ctag_reg <= row_mrr ? row_cmd_ctag : col_cmd_ctag;
      wr_issue_valid_reg <= col_wr;
      wr_issue_slot_reg <= col_cmd_ctag[`KMC_WRQ_IDX_W-1:0];
      ev_ref_reg <= row_refab | row_refbank;
    end
  end

  assign phy_cmd_valid  = phy_valid_reg;
  assign phy_cmd_type   = phy_type_reg;
  assign phy_cmd_rank   = phy_rank_reg;
  assign phy_cmd_bank   = phy_bank_reg;
  assign phy_cmd_row    = phy_row_reg;
  assign phy_cmd_col    = phy_col_reg;
  assign phy_cmd_mra    = phy_mra_reg;
  assign phy_cmd_mrd    = phy_mrd_reg;
  assign rd_issue_valid = rd_issue_valid_reg;
  assign rd_issue_mrr   = rd_issue_mrr_reg;
  assign rd_issue_ctag  = rd_issue_ctag_reg;
  assign wr_issue_valid = wr_issue_valid_reg;
  assign wr_issue_slot  = wr_issue_slot_reg;
  assign ev_ref         = ev_ref_reg;

endmodule
