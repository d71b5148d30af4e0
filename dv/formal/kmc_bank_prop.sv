`include "kmc_defs.vh"

module kmc_bank_prop #(
    parameter int NUM_RANKS = `KMC_RANKS,
    parameter int NUM_BANKS = `KMC_BANKS,
    parameter int AGE_W = 13,
    parameter int BANK_STRIDE = 1  // tracked bank b is DRAM bank b * BANK_STRIDE
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              swap_done,
    input logic [           `KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input logic [                      `KMC_RANKS-1:0] rank_pd,
    input logic [                      `KMC_RANKS-1:0] rank_sr,
    // The latency, refresh interval and operating point fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           `KMC_TSET_W-1:0] timing_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [            `KMC_SLOTS-1:0] phy_cmd_valid,
    input logic [ `KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    input logic [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    input logic [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank
);

  localparam int SLOTS = `KMC_SLOTS;
  localparam int NB = NUM_RANKS * NUM_BANKS;
  localparam int WINDOW = 4;
  localparam int PAIR = `KMC_BANKS / 2;
  localparam int CMD_W = `KMC_CMD_W;
  localparam int NG = 1 << `KMC_BG_W;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // TIMING FIELDS
  // Ages are in ticks, so every field is widened to the age width.
  logic [AGE_W-1:0] t_rcd, t_rppb, t_rpab, t_ras, t_rc, t_rrd, t_faw, t_rtp, t_wr;
  logic [AGE_W-1:0] t_cke, t_xp, t_sr, t_xsr, t_rfcab, t_rfcpb;
  logic [AGE_W-1:0] t_ccds, t_ccdl, t_wtrs, t_wtrl, t_rtw, t_ccdr, t_mrd, t_mrw, t_mrr, t_pbr2pbr, t_pbr2act;

  assign t_rcd  = AGE_W'(timing_active[`KMC_T_RCD]);
  assign t_rppb = AGE_W'(timing_active[`KMC_T_RPPB]);
  assign t_rpab = AGE_W'(timing_active[`KMC_T_RPAB]);
  assign t_ras  = AGE_W'(timing_active[`KMC_T_RAS]);
  assign t_rc   = AGE_W'(timing_active[`KMC_T_RC]);
  assign t_rrd  = AGE_W'(timing_active[`KMC_T_RRD]);
  assign t_faw  = AGE_W'(timing_active[`KMC_T_FAW]);
  assign t_rtp  = AGE_W'(timing_active[`KMC_T_RTP]);
  assign t_wr   = AGE_W'(timing_active[`KMC_T_WR]);
  assign t_cke  = AGE_W'(timing_active[`KMC_T_CKE]);
  assign t_xp   = AGE_W'(timing_active[`KMC_T_XP]);
  assign t_sr   = AGE_W'(timing_active[`KMC_T_SR]);
  assign t_xsr  = AGE_W'(timing_active[`KMC_T_XSR]);
  assign t_rfcab = AGE_W'(timing_active[`KMC_T_RFCAB]);
  assign t_rfcpb = AGE_W'(timing_active[`KMC_T_RFCPB]);
  assign t_ccds = AGE_W'(timing_active[`KMC_T_CCDS]);
  assign t_ccdl = AGE_W'(timing_active[`KMC_T_CCDL]);
  assign t_wtrs = AGE_W'(timing_active[`KMC_T_WTRS]);
  assign t_wtrl = AGE_W'(timing_active[`KMC_T_WTRL]);
  assign t_rtw = AGE_W'(timing_active[`KMC_T_RTW]);
  assign t_ccdr = AGE_W'(timing_active[`KMC_T_CCDR]);
  assign t_mrd = AGE_W'(timing_active[`KMC_T_MRD]);
  assign t_mrw = AGE_W'(timing_active[`KMC_T_MRW]);
  assign t_mrr = AGE_W'(timing_active[`KMC_T_MRR]);
  assign t_pbr2pbr = AGE_W'(timing_active[`KMC_T_PBR2PBR]);
  assign t_pbr2act = AGE_W'(timing_active[`KMC_T_PBR2ACT]);

  // SLOT DECODE
  logic [SLOTS-1:0] is_act, is_pre, is_prea, is_rd, is_wr, is_pde, is_pdx, is_sre, is_srx;
  logic [SLOTS-1:0] is_refab, is_refpb, is_refp2b, is_mrw, is_mrr;
  logic [SLOTS-1:0][NB-1:0] bank_hit;
  logic [SLOTS-1:0][NG-1:0] group_hit;
  logic [SLOTS-1:0][NB-1:0] refreshed;  // banks of a REFPB or REFP2B
  logic [SLOTS-1:0][NUM_RANKS-1:0] rank_hit;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [CMD_W-1:0] kind;
      kind = phy_cmd_type[s*CMD_W+:CMD_W];
      is_act[s] = phy_cmd_valid[s] && kind == `KMC_CMD_ACT;
      is_pre[s] = phy_cmd_valid[s] && kind == `KMC_CMD_PRE;
      is_prea[s] = phy_cmd_valid[s] && kind == `KMC_CMD_PREA;
      is_rd[s] = phy_cmd_valid[s] && kind == `KMC_CMD_RD;
      is_wr[s] = phy_cmd_valid[s] && kind == `KMC_CMD_WR;
      is_pde[s] = phy_cmd_valid[s] && kind == `KMC_CMD_PDE;
      is_pdx[s] = phy_cmd_valid[s] && kind == `KMC_CMD_PDX;
      is_sre[s] = phy_cmd_valid[s] && kind == `KMC_CMD_SRE;
      is_srx[s] = phy_cmd_valid[s] && kind == `KMC_CMD_SRX;
      is_refab[s] = phy_cmd_valid[s] && kind == `KMC_CMD_REFAB;
      is_refpb[s] = phy_cmd_valid[s] && kind == `KMC_CMD_REFPB;
      is_refp2b[s] = phy_cmd_valid[s] && kind == `KMC_CMD_REFP2B;
      is_mrw[s] = phy_cmd_valid[s] && kind == `KMC_CMD_MRW;
      is_mrr[s] = phy_cmd_valid[s] && kind == `KMC_CMD_MRR;
      for (int g = 0; g < NG; g++)
        group_hit[s][g] = int'(phy_cmd_bank[s*`KMC_BANK_W+`KMC_BANK_W-`KMC_BG_W+:`KMC_BG_W]) == g;
      for (int r = 0; r < NUM_RANKS; r++) begin
        rank_hit[s][r] = int'(phy_cmd_rank[s*`KMC_RANK_W+:`KMC_RANK_W]) == r;
        for (int b = 0; b < NUM_BANKS; b++) begin
          bank_hit[s][r*NUM_BANKS+b] = rank_hit[s][r] &&
              int'(phy_cmd_bank[s*`KMC_BANK_W+:`KMC_BANK_W]) == b * BANK_STRIDE;
          // REFP2B names the low bank of the pair b and b + 8
          refreshed[s][r*NUM_BANKS+b] = (is_refpb[s] && bank_hit[s][r*NUM_BANKS+b]) ||
              (is_refp2b[s] && rank_hit[s][r] &&
               int'(phy_cmd_bank[s*`KMC_BANK_W+:`KMC_BANK_W]) % PAIR == (b * BANK_STRIDE) % PAIR);
        end
      end
    end
  end

  // PLACES AND AGES OF THE NET
  // Ages are counted at tick 0 of each cycle and saturate at AGE_MAX, which
  // also stands for a place that never held a token.
  logic [NB-1:0][AGE_W-1:0] act_age_reg, pre_age_reg, rd_age_reg, wr_age_reg, refb_age_reg;
  logic [NUM_RANKS-1:0][AGE_W-1:0] prea_age_reg, pde_age_reg, pdx_age_reg, sre_age_reg, srx_age_reg;
  logic [NUM_RANKS-1:0][AGE_W-1:0] refab_age_reg;
  logic [NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window_reg;  // youngest first
  logic [NB-1:0] active_reg;  // ACTIVE place per bank
  logic [NUM_RANKS-1:0] power_down_reg, self_refresh_reg;

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + 1'b1;
  endfunction

  // Slot 1 sees the net after slot 0 of its own cycle.
  logic [SLOTS-1:0][NB-1:0][AGE_W-1:0] act_age, pre_age, rd_age, wr_age, refb_age;
  logic [SLOTS-1:0][NUM_RANKS-1:0][AGE_W-1:0] prea_age, pde_age, pdx_age, sre_age, srx_age, refab_age;
  logic [SLOTS-1:0][NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window;
  logic [SLOTS-1:0][NB-1:0] active;
  logic [SLOTS-1:0][NUM_RANKS-1:0] power_down, self_refresh;
  logic [NB-1:0][AGE_W-1:0] act_age_next, pre_age_next, rd_age_next, wr_age_next, refb_age_next;
  logic [NUM_RANKS-1:0][AGE_W-1:0] prea_age_next, pde_age_next, pdx_age_next, sre_age_next, srx_age_next;
  logic [NUM_RANKS-1:0][AGE_W-1:0] refab_age_next;
  logic [NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window_next;
  logic [NB-1:0] active_next;
  logic [NUM_RANKS-1:0] power_down_next, self_refresh_next;

  // Every relation takes its interval from the set in force at the later
  // command, so the ages run on through a swap and a stamp placed under the
  // old set is judged by the new one after it.
  // The slot loop reads view s before it writes view s + 1, which Verilator
  // reports as an order hazard although no element is read before it is set.
  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    act_age[0] = act_age_reg;
    pre_age[0] = pre_age_reg;
    rd_age[0] = rd_age_reg;
    wr_age[0] = wr_age_reg;
    refb_age[0] = refb_age_reg;
    prea_age[0] = prea_age_reg;
    pde_age[0] = pde_age_reg;
    pdx_age[0] = pdx_age_reg;
    sre_age[0] = sre_age_reg;
    srx_age[0] = srx_age_reg;
    refab_age[0] = refab_age_reg;
    window[0] = window_reg;
    active[0] = active_reg;
    power_down[0] = power_down_reg;
    self_refresh[0] = self_refresh_reg;

    for (int s = 0; s < SLOTS; s++) begin
      logic [NB-1:0][AGE_W-1:0] act_step, pre_step, rd_step, wr_step, refb_step;
      logic [NUM_RANKS-1:0][AGE_W-1:0] prea_step, pde_step, pdx_step, sre_step, srx_step, refab_step;
      logic [NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window_step;
      logic [NB-1:0] active_step;
      logic [NUM_RANKS-1:0] power_down_step, self_refresh_step;

      for (int i = 0; i < NB; i++) begin
        int r;
        r = i / NUM_BANKS;
        act_step[i] = (is_act[s] && bank_hit[s][i]) ? AGE_W'(1) : older(act_age[s][i]);
        pre_step[i] = (is_pre[s] && bank_hit[s][i]) ? AGE_W'(1) : older(pre_age[s][i]);
        rd_step[i] = (is_rd[s] && bank_hit[s][i]) ? AGE_W'(1) : older(rd_age[s][i]);
        wr_step[i] = (is_wr[s] && bank_hit[s][i]) ? AGE_W'(1) : older(wr_age[s][i]);
        refb_step[i] = refreshed[s][i] ? AGE_W'(1) : older(refb_age[s][i]);
        active_step[i] = (is_act[s] && bank_hit[s][i]) ||
            (active[s][i] && !(is_pre[s] && bank_hit[s][i]) && !(is_prea[s] && rank_hit[s][r]));
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        prea_step[r] = (is_prea[s] && rank_hit[s][r]) ? AGE_W'(1) : older(prea_age[s][r]);
        pde_step[r] = (is_pde[s] && rank_hit[s][r]) ? AGE_W'(1) : older(pde_age[s][r]);
        pdx_step[r] = (is_pdx[s] && rank_hit[s][r]) ? AGE_W'(1) : older(pdx_age[s][r]);
        sre_step[r] = (is_sre[s] && rank_hit[s][r]) ? AGE_W'(1) : older(sre_age[s][r]);
        srx_step[r] = (is_srx[s] && rank_hit[s][r]) ? AGE_W'(1) : older(srx_age[s][r]);
        refab_step[r] = (is_refab[s] && rank_hit[s][r]) ? AGE_W'(1) : older(refab_age[s][r]);
        power_down_step[r] = (is_pde[s] && rank_hit[s][r]) || (power_down[s][r] && !(is_pdx[s] && rank_hit[s][r]));
        self_refresh_step[r] = (is_sre[s] && rank_hit[s][r]) ||
            (self_refresh[s][r] && !(is_srx[s] && rank_hit[s][r]));
        for (int w = 0; w < WINDOW; w++) begin
          if (is_act[s] && rank_hit[s][r]) window_step[r][w] = (w == 0) ? AGE_W'(1) : older(window[s][r][w-1]);
          else window_step[r][w] = older(window[s][r][w]);
        end
      end

      if (s + 1 < SLOTS) begin
        act_age[s+1] = act_step;
        pre_age[s+1] = pre_step;
        rd_age[s+1] = rd_step;
        wr_age[s+1] = wr_step;
        refb_age[s+1] = refb_step;
        prea_age[s+1] = prea_step;
        pde_age[s+1] = pde_step;
        pdx_age[s+1] = pdx_step;
        sre_age[s+1] = sre_step;
        srx_age[s+1] = srx_step;
        refab_age[s+1] = refab_step;
        window[s+1] = window_step;
        active[s+1] = active_step;
        power_down[s+1] = power_down_step;
        self_refresh[s+1] = self_refresh_step;
      end else begin
        act_age_next = act_step;
        pre_age_next = pre_step;
        rd_age_next = rd_step;
        wr_age_next = wr_step;
        refb_age_next = refb_step;
        prea_age_next = prea_step;
        pde_age_next = pde_step;
        pdx_age_next = pdx_step;
        sre_age_next = sre_step;
        srx_age_next = srx_step;
        refab_age_next = refab_step;
        window_next = window_step;
        active_next = active_step;
        power_down_next = power_down_step;
        self_refresh_next = self_refresh_step;
      end
    end
  end
  /* verilator lint_on ALWCOMBORDER */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_age_reg  <= {NB{AGE_MAX}};
      pre_age_reg  <= {NB{AGE_MAX}};
      rd_age_reg   <= {NB{AGE_MAX}};
      wr_age_reg   <= {NB{AGE_MAX}};
      refb_age_reg <= {NB{AGE_MAX}};
      prea_age_reg <= {NUM_RANKS{AGE_MAX}};
      pde_age_reg  <= {NUM_RANKS{AGE_MAX}};
      pdx_age_reg  <= {NUM_RANKS{AGE_MAX}};
      sre_age_reg  <= {NUM_RANKS{AGE_MAX}};
      srx_age_reg  <= {NUM_RANKS{AGE_MAX}};
      refab_age_reg <= {NUM_RANKS{AGE_MAX}};
      window_reg   <= {(NUM_RANKS * WINDOW) {AGE_MAX}};
      active_reg   <= '0;
      power_down_reg <= '0;
      self_refresh_reg <= '0;
    end else begin
      act_age_reg  <= act_age_next;
      pre_age_reg  <= pre_age_next;
      rd_age_reg   <= rd_age_next;
      wr_age_reg   <= wr_age_next;
      refb_age_reg <= refb_age_next;
      prea_age_reg <= prea_age_next;
      pde_age_reg  <= pde_age_next;
      pdx_age_reg  <= pdx_age_next;
      sre_age_reg  <= sre_age_next;
      srx_age_reg  <= srx_age_next;
      refab_age_reg <= refab_age_next;
      window_reg   <= window_next;
      active_reg   <= active_next;
      power_down_reg <= power_down_next;
      self_refresh_reg <= self_refresh_next;
    end
  end

  // COLUMN, MODE-REGISTER AND PER-BANK REFRESH PLACES
  // These are the command-to-command blocking periods of DRAMPyML: A
  // Formal Description of DRAM Protocols with Timed Petri Nets (section on
  // timed-inhibitor-reset arcs), with one age for each scope of a relation.
  logic [NUM_RANKS-1:0][NG-1:0][AGE_W-1:0] rdg_age_reg, wrg_age_reg;  // RD, WR per bank group
  logic [NUM_RANKS-1:0][AGE_W-1:0] mrr_age_reg, mrw_age_reg, colr_age_reg, pbr_age_reg;
  logic [AGE_W-1:0] rdbus_age_reg;  // RD or MRR of any rank
  logic [NB-1:0][AGE_W-1:0] pbr_other_age_reg;  // per-bank refresh that left the bank out

  logic [SLOTS-1:0][NUM_RANKS-1:0][NG-1:0][AGE_W-1:0] rdg_age, wrg_age;
  logic [SLOTS-1:0][NUM_RANKS-1:0][AGE_W-1:0] mrr_age, mrw_age, colr_age, pbr_age;
  logic [SLOTS-1:0][AGE_W-1:0] rdbus_age;
  logic [SLOTS-1:0][NB-1:0][AGE_W-1:0] pbr_other_age;
  logic [NUM_RANKS-1:0][NG-1:0][AGE_W-1:0] rdg_age_next, wrg_age_next;
  logic [NUM_RANKS-1:0][AGE_W-1:0] mrr_age_next, mrw_age_next, colr_age_next, pbr_age_next;
  logic [AGE_W-1:0] rdbus_age_next;
  logic [NB-1:0][AGE_W-1:0] pbr_other_age_next;

  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    rdg_age[0] = rdg_age_reg;
    wrg_age[0] = wrg_age_reg;
    mrr_age[0] = mrr_age_reg;
    mrw_age[0] = mrw_age_reg;
    colr_age[0] = colr_age_reg;
    pbr_age[0] = pbr_age_reg;
    rdbus_age[0] = rdbus_age_reg;
    pbr_other_age[0] = pbr_other_age_reg;

    for (int s = 0; s < SLOTS; s++) begin
      logic [NUM_RANKS-1:0][NG-1:0][AGE_W-1:0] rdg_step, wrg_step;
      logic [NUM_RANKS-1:0][AGE_W-1:0] mrr_step, mrw_step, colr_step, pbr_step;
      logic [AGE_W-1:0] rdbus_step;
      logic [NB-1:0][AGE_W-1:0] pbr_other_step;

      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int g = 0; g < NG; g++) begin
          rdg_step[r][g] = (is_rd[s] && rank_hit[s][r] && group_hit[s][g]) ? AGE_W'(1) : older(rdg_age[s][r][g]);
          wrg_step[r][g] = (is_wr[s] && rank_hit[s][r] && group_hit[s][g]) ? AGE_W'(1) : older(wrg_age[s][r][g]);
        end
        mrr_step[r] = (is_mrr[s] && rank_hit[s][r]) ? AGE_W'(1) : older(mrr_age[s][r]);
        mrw_step[r] = (is_mrw[s] && rank_hit[s][r]) ? AGE_W'(1) : older(mrw_age[s][r]);
        colr_step[r] = ((is_rd[s] || is_wr[s] || is_mrr[s]) && rank_hit[s][r]) ? AGE_W'(1) : older(colr_age[s][r]);
        pbr_step[r] = ((is_refpb[s] || is_refp2b[s]) && rank_hit[s][r]) ? AGE_W'(1) : older(pbr_age[s][r]);
      end
      rdbus_step = (is_rd[s] || is_mrr[s]) ? AGE_W'(1) : older(rdbus_age[s]);
      for (int i = 0; i < NB; i++) begin
        int r;
        r = i / NUM_BANKS;
        pbr_other_step[i] = ((is_refpb[s] || is_refp2b[s]) && rank_hit[s][r] && !refreshed[s][i]) ?
            AGE_W'(1) : older(pbr_other_age[s][i]);
      end

      if (s + 1 < SLOTS) begin
        rdg_age[s+1] = rdg_step;
        wrg_age[s+1] = wrg_step;
        mrr_age[s+1] = mrr_step;
        mrw_age[s+1] = mrw_step;
        colr_age[s+1] = colr_step;
        pbr_age[s+1] = pbr_step;
        rdbus_age[s+1] = rdbus_step;
        pbr_other_age[s+1] = pbr_other_step;
      end else begin
        rdg_age_next = rdg_step;
        wrg_age_next = wrg_step;
        mrr_age_next = mrr_step;
        mrw_age_next = mrw_step;
        colr_age_next = colr_step;
        pbr_age_next = pbr_step;
        rdbus_age_next = rdbus_step;
        pbr_other_age_next = pbr_other_step;
      end
    end
  end
  /* verilator lint_on ALWCOMBORDER */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdg_age_reg <= {(NUM_RANKS * NG) {AGE_MAX}};
      wrg_age_reg <= {(NUM_RANKS * NG) {AGE_MAX}};
      mrr_age_reg <= {NUM_RANKS{AGE_MAX}};
      mrw_age_reg <= {NUM_RANKS{AGE_MAX}};
      colr_age_reg <= {NUM_RANKS{AGE_MAX}};
      pbr_age_reg <= {NUM_RANKS{AGE_MAX}};
      rdbus_age_reg <= AGE_MAX;
      pbr_other_age_reg <= {NB{AGE_MAX}};
    end else begin
      rdg_age_reg <= rdg_age_next;
      wrg_age_reg <= wrg_age_next;
      mrr_age_reg <= mrr_age_next;
      mrw_age_reg <= mrw_age_next;
      colr_age_reg <= colr_age_next;
      pbr_age_reg <= pbr_age_next;
      rdbus_age_reg <= rdbus_age_next;
      pbr_other_age_reg <= pbr_other_age_next;
    end
  end

  // A precondition is tight when the earlier command is as young as the
  // relation allows, under a value that is not trivially met.
  function automatic logic tight(input logic [AGE_W-1:0] age, input logic [AGE_W-1:0] need);
    return need >= AGE_W'(4) && age >= need && age <= need + 1'b1;
  endfunction

  // ARCS PER SLOT
  logic [SLOTS-1:0] act_closed, trcd, tras, trp, trc, trrd, tfaw, entry_closed;
  logic [SLOTS-1:0] refab_closed, refbank_closed, trfcab, trfcpb;
  logic [SLOTS-1:0] seen_act, seen_rcd, seen_ras, seen_rp, seen_rc, seen_rrd, seen_faw, seen_entry;
  logic [SLOTS-1:0] seen_refab, seen_refpb, seen_refp2b, seen_rfcab, seen_rfcpb;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      act_closed[s] = 1'b1;
      trcd[s] = 1'b1;
      tras[s] = 1'b1;
      trp[s] = 1'b1;
      trc[s] = 1'b1;
      trrd[s] = 1'b1;
      tfaw[s] = 1'b1;
      entry_closed[s] = 1'b1;
      refab_closed[s] = 1'b1;
      refbank_closed[s] = 1'b1;
      trfcab[s] = 1'b1;
      trfcpb[s] = 1'b1;
      seen_act[s] = 1'b0;
      seen_rcd[s] = 1'b0;
      seen_ras[s] = 1'b0;
      seen_rp[s] = 1'b0;
      seen_rc[s] = 1'b0;
      seen_rrd[s] = 1'b0;
      seen_faw[s] = 1'b0;
      seen_entry[s] = 1'b0;
      seen_refab[s] = 1'b0;
      seen_refpb[s] = 1'b0;
      seen_refp2b[s] = 1'b0;
      seen_rfcab[s] = 1'b0;
      seen_rfcpb[s] = 1'b0;
      for (int i = 0; i < NB; i++) begin
        int r;
        r = i / NUM_BANKS;
        if (is_act[s] && bank_hit[s][i]) begin
          seen_act[s] = 1'b1;
          if (active[s][i]) act_closed[s] = 1'b0;
          if (act_age[s][i] < t_rc) trc[s] = 1'b0;
          if (pre_age[s][i] < t_rppb || prea_age[s][r] < t_rpab) trp[s] = 1'b0;
          if (refab_age[s][r] < t_rfcab) trfcab[s] = 1'b0;
          if (refb_age[s][i] < t_rfcpb) trfcpb[s] = 1'b0;
          if (tight(act_age[s][i], t_rc)) seen_rc[s] = 1'b1;
          if (tight(pre_age[s][i], t_rppb)) seen_rp[s] = 1'b1;
          if (tight(refab_age[s][r], t_rfcab)) seen_rfcab[s] = 1'b1;
          if (tight(refb_age[s][i], t_rfcpb)) seen_rfcpb[s] = 1'b1;
        end
        if (is_act[s] && rank_hit[s][r] && !bank_hit[s][i]) begin
          if (act_age[s][i] < t_rrd) trrd[s] = 1'b0;
          if (tight(act_age[s][i], t_rrd)) seen_rrd[s] = 1'b1;
        end
        if ((is_rd[s] || is_wr[s]) && bank_hit[s][i]) begin
          if (act_age[s][i] < t_rcd) trcd[s] = 1'b0;
          if (tight(act_age[s][i], t_rcd)) seen_rcd[s] = 1'b1;
        end
        if ((is_pre[s] && bank_hit[s][i]) || (is_prea[s] && rank_hit[s][r])) begin
          if (act_age[s][i] < t_ras) tras[s] = 1'b0;
          if (is_pre[s] && tight(act_age[s][i], t_ras)) seen_ras[s] = 1'b1;
        end
        if ((is_pde[s] || is_sre[s]) && rank_hit[s][r]) begin
          if (active[s][i]) entry_closed[s] = 1'b0;
          if (act_age[s][i] != AGE_MAX) seen_entry[s] = 1'b1;
        end
        if (is_refab[s] && rank_hit[s][r]) begin
          if (active[s][i]) refab_closed[s] = 1'b0;
          if (act_age[s][i] != AGE_MAX) seen_refab[s] = 1'b1;
        end
        if (refreshed[s][i]) begin
          if (active[s][i]) refbank_closed[s] = 1'b0;
          if (is_refpb[s] && act_age[s][i] != AGE_MAX) seen_refpb[s] = 1'b1;
          if (is_refp2b[s] && act_age[s][i] != AGE_MAX) seen_refp2b[s] = 1'b1;
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (is_act[s] && rank_hit[s][r]) begin
          if (window[s][r][WINDOW-1] < t_faw) tfaw[s] = 1'b0;
          if (tight(window[s][r][WINDOW-1], t_faw)) seen_faw[s] = 1'b1;
        end
      end
    end
  end

  // COLUMN AND RANK ARCS PER SLOT
  // An MRR is a read in every bank group of its rank, so it meets RD and WR
  // of any group under tCCD_L and tWTR_L. A REFAB, PDX, SRX, MRW or MRR
  // blocks every later command of its rank, either slot.
  logic [SLOTS-1:0] tccdl, tccds, twtrl, twtrs, trtw, tccdr, trtp, twr, tpbr2act, tpbr2pbr;
  logic [SLOTS-1:0] txp, txsr, tmrw, tmrd, tmrr, tcke, tsr, trfcab_any;
  logic [SLOTS-1:0] seen_ccdl, seen_ccds, seen_wtrl, seen_wtrs, seen_rtw, seen_ccdr, seen_rtp, seen_wr;
  logic [SLOTS-1:0] seen_pbr2act, seen_pbr2pbr, seen_xp, seen_xsr, seen_mrw, seen_mrd, seen_mrr;
  logic [SLOTS-1:0] seen_cke, seen_sr, seen_rfcab_any, seen_rtw_rank;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic column;
      column = is_rd[s] || is_wr[s] || is_mrr[s];
      {tccdl[s], tccds[s], twtrl[s], twtrs[s], trtw[s], tccdr[s], trtp[s], twr[s], tpbr2act[s]} = '1;
      {tpbr2pbr[s], txp[s], txsr[s], tmrw[s], tmrd[s], tmrr[s], tcke[s], tsr[s], trfcab_any[s]} = '1;
      {seen_ccdl[s], seen_ccds[s], seen_wtrl[s], seen_wtrs[s], seen_rtw[s], seen_ccdr[s]} = '0;
      {seen_rtp[s], seen_wr[s], seen_pbr2act[s], seen_pbr2pbr[s], seen_xp[s], seen_xsr[s]} = '0;
      {seen_mrw[s], seen_mrd[s], seen_mrr[s], seen_cke[s], seen_sr[s], seen_rfcab_any[s], seen_rtw_rank[s]} = '0;

      // Data bus turnaround
      if (is_wr[s]) begin
        if (rdbus_age[s] < t_rtw) trtw[s] = 1'b0;
        if (tight(rdbus_age[s], t_rtw)) seen_rtw[s] = 1'b1;
      end

      for (int r = 0; r < NUM_RANKS; r++) begin
        // Column spacing within the rank
        for (int g = 0; g < NG; g++) begin
          logic same;
          same = group_hit[s][g] || is_mrr[s];
          if ((is_rd[s] || is_mrr[s]) && rank_hit[s][r]) begin
            if (same && rdg_age[s][r][g] < t_ccdl) tccdl[s] = 1'b0;
            if (!same && rdg_age[s][r][g] < t_ccds) tccds[s] = 1'b0;
            if (same && wrg_age[s][r][g] < t_wtrl) twtrl[s] = 1'b0;
            if (!same && wrg_age[s][r][g] < t_wtrs) twtrs[s] = 1'b0;
            if (same && tight(rdg_age[s][r][g], t_ccdl)) seen_ccdl[s] = 1'b1;
            if (!same && tight(rdg_age[s][r][g], t_ccds)) seen_ccds[s] = 1'b1;
            if (same && tight(wrg_age[s][r][g], t_wtrl)) seen_wtrl[s] = 1'b1;
            if (!same && tight(wrg_age[s][r][g], t_wtrs)) seen_wtrs[s] = 1'b1;
          end
          if (is_wr[s] && rank_hit[s][r]) begin
            if (same && wrg_age[s][r][g] < t_ccdl) tccdl[s] = 1'b0;
            if (!same && wrg_age[s][r][g] < t_ccds) tccds[s] = 1'b0;
            if (same && tight(wrg_age[s][r][g], t_ccdl)) seen_ccdl[s] = 1'b1;
            if (!same && tight(wrg_age[s][r][g], t_ccds)) seen_ccds[s] = 1'b1;
          end
        end
        if ((is_rd[s] || is_mrr[s]) && rank_hit[s][r] && mrr_age[s][r] < t_ccdl) tccdl[s] = 1'b0;

        // Column commands of the other ranks
        for (int other = 0; other < NUM_RANKS; other++) begin
          if (column && rank_hit[s][r] && other != r) begin
            if (colr_age[s][other] < t_ccdr) tccdr[s] = 1'b0;
            if (tight(colr_age[s][other], t_ccdr)) seen_ccdr[s] = 1'b1;
          end
          // Equal ages name one command, since a tick holds at most one
          if (is_wr[s] && rank_hit[s][r] && other != r && tight(rdbus_age[s], t_rtw) &&
              colr_age[s][other] == rdbus_age[s])
            seen_rtw_rank[s] = 1'b1;
        end

        // Commands that block the whole rank
        if (phy_cmd_valid[s] && rank_hit[s][r]) begin
          if (pdx_age[s][r] < t_xp) txp[s] = 1'b0;
          if (srx_age[s][r] < t_xsr) txsr[s] = 1'b0;
          if (mrr_age[s][r] < t_mrr) tmrr[s] = 1'b0;
          if (refab_age[s][r] < t_rfcab) trfcab_any[s] = 1'b0;
          if (is_mrw[s] && mrw_age[s][r] < t_mrw) tmrw[s] = 1'b0;
          if (!is_mrw[s] && mrw_age[s][r] < t_mrd) tmrd[s] = 1'b0;
          if (tight(pdx_age[s][r], t_xp)) seen_xp[s] = 1'b1;
          if (tight(srx_age[s][r], t_xsr)) seen_xsr[s] = 1'b1;
          if (tight(mrr_age[s][r], t_mrr)) seen_mrr[s] = 1'b1;
          if (!is_act[s] && tight(refab_age[s][r], t_rfcab)) seen_rfcab_any[s] = 1'b1;
          if (is_mrw[s] && tight(mrw_age[s][r], t_mrw)) seen_mrw[s] = 1'b1;
          if (!is_mrw[s] && tight(mrw_age[s][r], t_mrd)) seen_mrd[s] = 1'b1;
        end

        // Power-down and self-refresh residency
        if (is_pdx[s] && rank_hit[s][r]) begin
          if (pde_age[s][r] < t_cke) tcke[s] = 1'b0;
          if (tight(pde_age[s][r], t_cke)) seen_cke[s] = 1'b1;
        end
        if (is_srx[s] && rank_hit[s][r]) begin
          if (sre_age[s][r] < t_sr) tsr[s] = 1'b0;
          if (tight(sre_age[s][r], t_sr)) seen_sr[s] = 1'b1;
        end

        // Per-bank refresh to per-bank refresh
        if ((is_refpb[s] || is_refp2b[s]) && rank_hit[s][r]) begin
          if (pbr_age[s][r] < t_pbr2pbr) tpbr2pbr[s] = 1'b0;
          if (tight(pbr_age[s][r], t_pbr2pbr)) seen_pbr2pbr[s] = 1'b1;
        end
      end

      for (int i = 0; i < NB; i++) begin
        int r;
        r = i / NUM_BANKS;
        // Read and write recovery before a precharge
        if ((is_pre[s] && bank_hit[s][i]) || (is_prea[s] && rank_hit[s][r])) begin
          if (rd_age[s][i] < t_rtp) trtp[s] = 1'b0;
          if (wr_age[s][i] < t_wr) twr[s] = 1'b0;
          if (tight(rd_age[s][i], t_rtp)) seen_rtp[s] = 1'b1;
          if (tight(wr_age[s][i], t_wr)) seen_wr[s] = 1'b1;
        end

        // Per-bank refresh of another bank before ACT
        if (is_act[s] && bank_hit[s][i]) begin
          if (pbr_other_age[s][i] < t_pbr2act) tpbr2act[s] = 1'b0;
          if (tight(pbr_other_age[s][i], t_pbr2act)) seen_pbr2act[s] = 1'b1;
        end
      end
    end
  end

  // STATE AND REFRESH ARCS PER SLOT
  // RD, WR and PRE take the token of an open bank, and a rank in power-down
  // or self-refresh takes only the command that leaves it. A refresh waits
  // out tRPpb after a PRE of a bank it covers (any bank of the rank for
  // REFAB), tRPab after PREA, and tRRD after an ACT of the rank (per-bank
  // refresh only).
  logic [SLOTS-1:0] col_open, pre_open, pd_only, sr_only, ref_rppb, ref_rpab, ref_rrd;
  logic [SLOTS-1:0] seen_col_reopen, seen_pre_reopen, seen_pd_exit, seen_sr_exit;
  logic [SLOTS-1:0] seen_rppb_refpb, seen_rppb_refp2b, seen_rppb_refab;
  logic [SLOTS-1:0] seen_rpab_refpb, seen_rpab_refp2b, seen_rpab_refab;
  logic [SLOTS-1:0] seen_rrd_refpb, seen_rrd_refp2b;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      {col_open[s], pre_open[s], pd_only[s], sr_only[s], ref_rppb[s], ref_rpab[s], ref_rrd[s]} = '1;
      {seen_col_reopen[s], seen_pre_reopen[s], seen_pd_exit[s], seen_sr_exit[s]} = '0;
      {seen_rppb_refpb[s], seen_rppb_refp2b[s], seen_rppb_refab[s]} = '0;
      {seen_rpab_refpb[s], seen_rpab_refp2b[s], seen_rpab_refab[s]} = '0;
      {seen_rrd_refpb[s], seen_rrd_refp2b[s]} = '0;

      // Power-down and self-refresh places
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (phy_cmd_valid[s] && rank_hit[s][r]) begin
          if (power_down[s][r] != is_pdx[s]) pd_only[s] = 1'b0;
          if (self_refresh[s][r] != is_srx[s]) sr_only[s] = 1'b0;
          if (is_pdx[s] && power_down[s][r]) seen_pd_exit[s] = 1'b1;
          if (is_srx[s] && self_refresh[s][r]) seen_sr_exit[s] = 1'b1;
        end

        // PREA to any refresh of the rank
        if ((is_refab[s] || is_refpb[s] || is_refp2b[s]) && rank_hit[s][r]) begin
          if (prea_age[s][r] < t_rpab) ref_rpab[s] = 1'b0;
          if (tight(prea_age[s][r], t_rpab)) begin
            if (is_refab[s]) seen_rpab_refab[s] = 1'b1;
            if (is_refpb[s]) seen_rpab_refpb[s] = 1'b1;
            if (is_refp2b[s]) seen_rpab_refp2b[s] = 1'b1;
          end
        end
      end

      for (int i = 0; i < NB; i++) begin
        int r;
        r = i / NUM_BANKS;
        // ACTIVE place
        if ((is_rd[s] || is_wr[s]) && bank_hit[s][i]) begin
          if (!active[s][i]) col_open[s] = 1'b0;
          if (pre_age[s][i] != AGE_MAX) seen_col_reopen[s] = 1'b1;
        end
        if (is_pre[s] && bank_hit[s][i]) begin
          if (!active[s][i]) pre_open[s] = 1'b0;
          if (pre_age[s][i] != AGE_MAX) seen_pre_reopen[s] = 1'b1;
        end

        // PRE to a refresh that covers the bank
        if (refreshed[s][i] || (is_refab[s] && rank_hit[s][r])) begin
          if (pre_age[s][i] < t_rppb) ref_rppb[s] = 1'b0;
          if (tight(pre_age[s][i], t_rppb)) begin
            if (is_refab[s]) seen_rppb_refab[s] = 1'b1;
            if (is_refpb[s]) seen_rppb_refpb[s] = 1'b1;
            if (is_refp2b[s]) seen_rppb_refp2b[s] = 1'b1;
          end
        end

        // ACT of the rank to a per-bank refresh
        if ((is_refpb[s] || is_refp2b[s]) && rank_hit[s][r]) begin
          if (act_age[s][i] < t_rrd) ref_rrd[s] = 1'b0;
          if (tight(act_age[s][i], t_rrd)) begin
            if (is_refpb[s]) seen_rrd_refpb[s] = 1'b1;
            if (is_refp2b[s]) seen_rrd_refp2b[s] = 1'b1;
          end
        end
      end
    end
  end

  // FIVE ACTS IN ONE WINDOW
  // A closed bank that an ACT at tick 0 could take under every arc of the
  // net but tFAW, which it would miss by one tick. Reaching it shows that a
  // window flag one tick loose is caught.
  logic faw_only;

  always_comb begin
    faw_only = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic rank_ready;
      rank_ready = window[0][r][WINDOW-1] != AGE_MAX && window[0][r][WINDOW-1] + 1'b1 == t_faw &&
          pde_age[0][r] >= pdx_age[0][r] && sre_age[0][r] >= srx_age[0][r] && pdx_age[0][r] >= t_xp &&
          srx_age[0][r] >= t_xsr && prea_age[0][r] >= t_rpab && refab_age[0][r] >= t_rfcab;
      for (int b = 0; b < NUM_BANKS; b++) if (act_age[0][r*NUM_BANKS+b] < t_rrd) rank_ready = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        int i;
        i = r * NUM_BANKS + b;
        if (rank_ready && !active[0][i] && act_age[0][i] >= t_rc && pre_age[0][i] >= t_rppb &&
            refb_age[0][i] >= t_rfcpb)
          faw_only = 1'b1;
      end
    end
  end

  // SWAP OF TIMING SETS
  // The swap is judged against the set it replaces, one cycle back.
  logic [AGE_W-1:0] old_row_reg, old_rppb_reg, old_rpab_reg, old_faw_reg, old_rtp_reg, old_wr_reg;
  logic [AGE_W-1:0] old_cke_reg, old_xp_reg, old_sr_reg, old_xsr_reg, old_rfcab_reg, old_rfcpb_reg;
  logic [AGE_W-1:0] old_ccd_reg, old_wtr_reg, old_rtw_reg, old_ccdr_reg, old_mrw_reg, old_mrr_reg;
  logic [AGE_W-1:0] old_pbr2pbr_reg, old_pbr2act_reg;
  logic             swap_closed;
  logic             swap_expired;

  always_ff @(posedge clk) begin
    old_row_reg  <= (t_rc > t_ras ? t_rc : t_ras) > t_rcd ? (t_rc > t_ras ? t_rc : t_ras) : t_rcd;
    old_rppb_reg <= t_rppb;
    old_rpab_reg <= t_rpab;
    old_faw_reg  <= t_faw > t_rrd ? t_faw : t_rrd;
    old_rtp_reg  <= t_rtp;
    old_wr_reg   <= t_wr;
    old_cke_reg  <= t_cke;
    old_xp_reg   <= t_xp;
    old_sr_reg   <= t_sr;
    old_xsr_reg  <= t_xsr;
    old_rfcab_reg <= t_rfcab;
    old_rfcpb_reg <= t_rfcpb;
    old_ccd_reg  <= t_ccdl > t_ccds ? t_ccdl : t_ccds;
    old_wtr_reg  <= t_wtrl > t_wtrs ? t_wtrl : t_wtrs;
    old_rtw_reg  <= t_rtw;
    old_ccdr_reg <= t_ccdr;
    old_mrw_reg  <= t_mrw > t_mrd ? t_mrw : t_mrd;
    old_mrr_reg  <= t_mrr > t_ccdl ? t_mrr : t_ccdl;
    old_pbr2pbr_reg <= t_pbr2pbr;
    old_pbr2act_reg <= t_pbr2act;
  end

  always_comb begin
    swap_closed  = !swap_done || active_reg == '0;
    swap_expired = 1'b1;
    if (swap_done) begin
      for (int i = 0; i < NB; i++)
        if (act_age_reg[i] < old_row_reg || pre_age_reg[i] < old_rppb_reg || rd_age_reg[i] < old_rtp_reg ||
            wr_age_reg[i] < old_wr_reg || refb_age_reg[i] < old_rfcpb_reg)
          swap_expired = 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (prea_age_reg[r] < old_rpab_reg || pde_age_reg[r] < old_cke_reg || pdx_age_reg[r] < old_xp_reg ||
            sre_age_reg[r] < old_sr_reg || srx_age_reg[r] < old_xsr_reg || refab_age_reg[r] < old_rfcab_reg)
          swap_expired = 1'b0;
        for (int w = 0; w < WINDOW; w++) if (window_reg[r][w] < old_faw_reg) swap_expired = 1'b0;
      end
    end
  end

  // The column and rank places are judged apart from the row places, so a
  // harness that leaves the column fields long can still prove the rest.
  logic swap_column_expired;

  always_comb begin
    swap_column_expired = 1'b1;
    if (swap_done) begin
      for (int i = 0; i < NB; i++) if (pbr_other_age_reg[i] < old_pbr2act_reg) swap_column_expired = 1'b0;
      if (rdbus_age_reg < old_rtw_reg) swap_column_expired = 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (mrr_age_reg[r] < old_mrr_reg || mrw_age_reg[r] < old_mrw_reg || colr_age_reg[r] < old_ccdr_reg ||
            pbr_age_reg[r] < old_pbr2pbr_reg)
          swap_column_expired = 1'b0;
        for (int g = 0; g < NG; g++)
          if (rdg_age_reg[r][g] < old_ccd_reg || wrg_age_reg[r][g] < old_ccd_reg || wrg_age_reg[r][g] < old_wtr_reg)
            swap_column_expired = 1'b0;
      end
    end
  end

  // PROPERTIES
  wire act_to_closed = &act_closed;
  wire rcd_met = &trcd;
  wire ras_met = &tras;
  wire rp_met = &trp;
  wire rc_met = &trc;
  wire rrd_met = &trrd;
  wire faw_met = &tfaw;
  wire entry_all_closed = &entry_closed;
  wire refab_all_closed = &refab_closed;
  wire refresh_bank_closed = &refbank_closed;
  wire rfcab_met = &trfcab;
  wire rfcpb_met = &trfcpb;
  wire ccdl_met = &tccdl;
  wire ccds_met = &tccds;
  wire wtrl_met = &twtrl;
  wire wtrs_met = &twtrs;
  wire rtw_met = &trtw;
  wire ccdr_met = &tccdr;
  wire rtp_met = &trtp;
  wire wr_met = &twr;
  wire pbr2act_met = &tpbr2act;
  wire pbr2pbr_met = &tpbr2pbr;
  wire xp_met = &txp;
  wire xsr_met = &txsr;
  wire mrw_met = &tmrw;
  wire mrd_met = &tmrd;
  wire mrr_met = &tmrr;
  wire cke_met = &tcke;
  wire sr_met = &tsr;
  wire rfcab_any_met = &trfcab_any;
  // ACT takes both ticks of its cycle
  wire act_alone = !(is_act[0] && phy_cmd_valid[1]) && !is_act[1];
  // The bank's own open flags lead the PHY by one cycle
  logic [NB-1:0] open_tracked;

  always_comb
    for (int i = 0; i < NB; i++)
      open_tracked[i] = bank_open[(i/NUM_BANKS)*`KMC_BANKS+(i%NUM_BANKS)*BANK_STRIDE];

  wire open_matches = open_tracked == active_next;
  wire power_matches = rank_pd[NUM_RANKS-1:0] == power_down_next && rank_sr[NUM_RANKS-1:0] == self_refresh_next;
  wire col_to_open = &col_open;
  wire pre_to_open = &pre_open;
  wire pd_exit_only = &pd_only;
  wire sr_exit_only = &sr_only;
  wire refresh_rppb_met = &ref_rppb;
  wire refresh_rpab_met = &ref_rpab;
  wire refresh_rrd_met = &ref_rrd;

  // Concurrent form for simulation
`ifndef FORMAL
  p_act_to_closed: assert property (@(posedge clk) disable iff (!rst_n) act_to_closed);
  p_rcd_met: assert property (@(posedge clk) disable iff (!rst_n) rcd_met);
  p_ras_met: assert property (@(posedge clk) disable iff (!rst_n) ras_met);
  p_rp_met: assert property (@(posedge clk) disable iff (!rst_n) rp_met);
  p_rc_met: assert property (@(posedge clk) disable iff (!rst_n) rc_met);
  p_rrd_met: assert property (@(posedge clk) disable iff (!rst_n) rrd_met);
  p_faw_met: assert property (@(posedge clk) disable iff (!rst_n) faw_met);
  p_entry_all_closed: assert property (@(posedge clk) disable iff (!rst_n) entry_all_closed);
  p_refab_all_closed: assert property (@(posedge clk) disable iff (!rst_n) refab_all_closed);
  p_refresh_bank_closed: assert property (@(posedge clk) disable iff (!rst_n) refresh_bank_closed);
  p_rfcab_met: assert property (@(posedge clk) disable iff (!rst_n) rfcab_met);
  p_rfcpb_met: assert property (@(posedge clk) disable iff (!rst_n) rfcpb_met);
  p_act_alone: assert property (@(posedge clk) disable iff (!rst_n) act_alone);
  p_open_matches: assert property (@(posedge clk) disable iff (!rst_n) open_matches);
  p_swap_closed: assert property (@(posedge clk) disable iff (!rst_n) swap_closed);
  p_swap_expired: assert property (@(posedge clk) disable iff (!rst_n) swap_expired);
  p_swap_column_expired: assert property (@(posedge clk) disable iff (!rst_n) swap_column_expired);
  p_ccdl_met: assert property (@(posedge clk) disable iff (!rst_n) ccdl_met);
  p_ccds_met: assert property (@(posedge clk) disable iff (!rst_n) ccds_met);
  p_wtrl_met: assert property (@(posedge clk) disable iff (!rst_n) wtrl_met);
  p_wtrs_met: assert property (@(posedge clk) disable iff (!rst_n) wtrs_met);
  p_rtw_met: assert property (@(posedge clk) disable iff (!rst_n) rtw_met);
  p_ccdr_met: assert property (@(posedge clk) disable iff (!rst_n) ccdr_met);
  p_rtp_met: assert property (@(posedge clk) disable iff (!rst_n) rtp_met);
  p_wr_met: assert property (@(posedge clk) disable iff (!rst_n) wr_met);
  p_pbr2act_met: assert property (@(posedge clk) disable iff (!rst_n) pbr2act_met);
  p_pbr2pbr_met: assert property (@(posedge clk) disable iff (!rst_n) pbr2pbr_met);
  p_xp_met: assert property (@(posedge clk) disable iff (!rst_n) xp_met);
  p_xsr_met: assert property (@(posedge clk) disable iff (!rst_n) xsr_met);
  p_mrw_met: assert property (@(posedge clk) disable iff (!rst_n) mrw_met);
  p_mrd_met: assert property (@(posedge clk) disable iff (!rst_n) mrd_met);
  p_mrr_met: assert property (@(posedge clk) disable iff (!rst_n) mrr_met);
  p_cke_met: assert property (@(posedge clk) disable iff (!rst_n) cke_met);
  p_sr_met: assert property (@(posedge clk) disable iff (!rst_n) sr_met);
  p_rfcab_any_met: assert property (@(posedge clk) disable iff (!rst_n) rfcab_any_met);
  p_power_matches: assert property (@(posedge clk) disable iff (!rst_n) power_matches);
  p_col_to_open: assert property (@(posedge clk) disable iff (!rst_n) col_to_open);
  p_pre_to_open: assert property (@(posedge clk) disable iff (!rst_n) pre_to_open);
  p_pd_exit_only: assert property (@(posedge clk) disable iff (!rst_n) pd_exit_only);
  p_sr_exit_only: assert property (@(posedge clk) disable iff (!rst_n) sr_exit_only);
  p_refresh_rppb_met: assert property (@(posedge clk) disable iff (!rst_n) refresh_rppb_met);
  p_refresh_rpab_met: assert property (@(posedge clk) disable iff (!rst_n) refresh_rpab_met);
  p_refresh_rrd_met: assert property (@(posedge clk) disable iff (!rst_n) refresh_rrd_met);

  // Preconditions, each at the edge of its relation
  p_seen_act: cover property (@(posedge clk) disable iff (!rst_n) |seen_act);
  p_seen_rcd: cover property (@(posedge clk) disable iff (!rst_n) |seen_rcd);
  p_seen_ras: cover property (@(posedge clk) disable iff (!rst_n) |seen_ras);
  p_seen_rp: cover property (@(posedge clk) disable iff (!rst_n) |seen_rp);
  p_seen_rc: cover property (@(posedge clk) disable iff (!rst_n) |seen_rc);
  p_seen_rrd: cover property (@(posedge clk) disable iff (!rst_n) |seen_rrd);
  p_seen_faw: cover property (@(posedge clk) disable iff (!rst_n) |seen_faw);
  p_seen_entry: cover property (@(posedge clk) disable iff (!rst_n) |seen_entry);
  p_seen_refab: cover property (@(posedge clk) disable iff (!rst_n) |seen_refab);
  p_seen_refpb: cover property (@(posedge clk) disable iff (!rst_n) |seen_refpb);
  p_seen_refp2b: cover property (@(posedge clk) disable iff (!rst_n) |seen_refp2b);
  p_seen_rfcab: cover property (@(posedge clk) disable iff (!rst_n) |seen_rfcab);
  p_seen_rfcpb: cover property (@(posedge clk) disable iff (!rst_n) |seen_rfcpb);
  p_seen_pair: cover property (@(posedge clk) disable iff (!rst_n) &phy_cmd_valid);
  p_seen_faw_only: cover property (@(posedge clk) disable iff (!rst_n) faw_only);
  p_seen_swap: cover property (@(posedge clk) disable iff (!rst_n) swap_done && act_age_reg != {NB{AGE_MAX}});
  p_seen_ccdl: cover property (@(posedge clk) disable iff (!rst_n) |seen_ccdl);
  p_seen_ccds: cover property (@(posedge clk) disable iff (!rst_n) |seen_ccds);
  p_seen_wtrl: cover property (@(posedge clk) disable iff (!rst_n) |seen_wtrl);
  p_seen_wtrs: cover property (@(posedge clk) disable iff (!rst_n) |seen_wtrs);
  p_seen_rtw: cover property (@(posedge clk) disable iff (!rst_n) |seen_rtw);
  p_seen_ccdr: cover property (@(posedge clk) disable iff (!rst_n) |seen_ccdr);
  p_seen_rtp: cover property (@(posedge clk) disable iff (!rst_n) |seen_rtp);
  p_seen_wr: cover property (@(posedge clk) disable iff (!rst_n) |seen_wr);
  p_seen_pbr2act: cover property (@(posedge clk) disable iff (!rst_n) |seen_pbr2act);
  p_seen_pbr2pbr: cover property (@(posedge clk) disable iff (!rst_n) |seen_pbr2pbr);
  p_seen_xp: cover property (@(posedge clk) disable iff (!rst_n) |seen_xp);
  p_seen_xsr: cover property (@(posedge clk) disable iff (!rst_n) |seen_xsr);
  p_seen_mrw: cover property (@(posedge clk) disable iff (!rst_n) |seen_mrw);
  p_seen_mrd: cover property (@(posedge clk) disable iff (!rst_n) |seen_mrd);
  p_seen_mrr: cover property (@(posedge clk) disable iff (!rst_n) |seen_mrr);
  p_seen_cke: cover property (@(posedge clk) disable iff (!rst_n) |seen_cke);
  p_seen_sr: cover property (@(posedge clk) disable iff (!rst_n) |seen_sr);
  p_seen_rfcab_any: cover property (@(posedge clk) disable iff (!rst_n) |seen_rfcab_any);
  p_seen_rtw_rank: cover property (@(posedge clk) disable iff (!rst_n) |seen_rtw_rank);
  p_seen_col_reopen: cover property (@(posedge clk) disable iff (!rst_n) |seen_col_reopen);
  p_seen_pre_reopen: cover property (@(posedge clk) disable iff (!rst_n) |seen_pre_reopen);
  p_seen_pd_exit: cover property (@(posedge clk) disable iff (!rst_n) |seen_pd_exit);
  p_seen_sr_exit: cover property (@(posedge clk) disable iff (!rst_n) |seen_sr_exit);
  p_seen_rppb_refpb: cover property (@(posedge clk) disable iff (!rst_n) |seen_rppb_refpb);
  p_seen_rppb_refp2b: cover property (@(posedge clk) disable iff (!rst_n) |seen_rppb_refp2b);
  p_seen_rppb_refab: cover property (@(posedge clk) disable iff (!rst_n) |seen_rppb_refab);
  p_seen_rpab_refpb: cover property (@(posedge clk) disable iff (!rst_n) |seen_rpab_refpb);
  p_seen_rpab_refp2b: cover property (@(posedge clk) disable iff (!rst_n) |seen_rpab_refp2b);
  p_seen_rpab_refab: cover property (@(posedge clk) disable iff (!rst_n) |seen_rpab_refab);
  p_seen_rrd_refpb: cover property (@(posedge clk) disable iff (!rst_n) |seen_rrd_refpb);
  p_seen_rrd_refp2b: cover property (@(posedge clk) disable iff (!rst_n) |seen_rrd_refp2b);

`endif

  // Immediate form for formal
  // The row, column and rank-to-rank groups are proved by separate sby
  // runs, which side by side take far less time than one run with all.
  // Simulation checks every group. The state and refresh rules are proved
  // only in the kmc_bank harness, because the kmc_sched harness does not
  // tie the power places to the rank state of kmc_bank.
`ifdef FORMAL
`ifdef KMC_RANK_PROOF
  localparam bit ROW_GROUP = 1'b0;
  localparam bit COLUMN_GROUP = 1'b0;
  localparam bit RANK_GROUP = 1'b1;
`elsif KMC_COLUMN_PROOF
  localparam bit ROW_GROUP = 1'b0;
  localparam bit COLUMN_GROUP = 1'b1;
  localparam bit RANK_GROUP = 1'b0;
`else
  localparam bit ROW_GROUP = 1'b1;
  localparam bit COLUMN_GROUP = 1'b0;
  localparam bit RANK_GROUP = 1'b0;
`endif
`ifdef KMC_BANK_HARNESS
  localparam bit STATE_GROUP = 1'b1;
`else
  localparam bit STATE_GROUP = 1'b0;
`endif
`else
  localparam bit ROW_GROUP = 1'b1;
  localparam bit COLUMN_GROUP = 1'b1;
  localparam bit RANK_GROUP = 1'b1;
  localparam bit STATE_GROUP = 1'b1;
`endif

  always @(posedge clk) begin
    if (rst_n && ROW_GROUP) begin
      f_act_to_closed: assert (act_to_closed);
      f_rcd_met: assert (rcd_met);
      f_ras_met: assert (ras_met);
      f_rp_met: assert (rp_met);
      f_rc_met: assert (rc_met);
      f_rrd_met: assert (rrd_met);
      f_faw_met: assert (faw_met);
      f_entry_all_closed: assert (entry_all_closed);
      f_refab_all_closed: assert (refab_all_closed);
      f_refresh_bank_closed: assert (refresh_bank_closed);
      f_rfcab_met: assert (rfcab_met);
      f_rfcpb_met: assert (rfcpb_met);
      f_act_alone: assert (act_alone);
      f_open_matches: assert (open_matches);
      f_swap_closed: assert (swap_closed);
      f_swap_expired: assert (swap_expired);
`ifdef FORMAL
      f_seen_act: cover (|seen_act);
      f_seen_rcd: cover (|seen_rcd);
      f_seen_ras: cover (|seen_ras);
      f_seen_rp: cover (|seen_rp);
      f_seen_rc: cover (|seen_rc);
      f_seen_rrd: cover (|seen_rrd);
      f_seen_faw: cover (|seen_faw);
      f_seen_entry: cover (|seen_entry);
      f_seen_refab: cover (|seen_refab);
      f_seen_refpb: cover (|seen_refpb);
      f_seen_refp2b: cover (|seen_refp2b);
      f_seen_rfcab: cover (|seen_rfcab);
      f_seen_rfcpb: cover (|seen_rfcpb);
      f_seen_pair: cover (&phy_cmd_valid);
      f_seen_faw_only: cover (faw_only);
      f_seen_swap: cover (swap_done && act_age_reg != {NB{AGE_MAX}});
`endif
    end
    if (rst_n && COLUMN_GROUP) begin
      f_swap_column_expired: assert (swap_column_expired);
      f_ccdl_met: assert (ccdl_met);
      f_ccds_met: assert (ccds_met);
      f_wtrl_met: assert (wtrl_met);
      f_wtrs_met: assert (wtrs_met);
      f_rtw_met: assert (rtw_met);
      f_rtp_met: assert (rtp_met);
      f_wr_met: assert (wr_met);
      f_pbr2act_met: assert (pbr2act_met);
      f_pbr2pbr_met: assert (pbr2pbr_met);
      f_xp_met: assert (xp_met);
      f_xsr_met: assert (xsr_met);
      f_mrw_met: assert (mrw_met);
      f_mrd_met: assert (mrd_met);
      f_mrr_met: assert (mrr_met);
      f_cke_met: assert (cke_met);
      f_sr_met: assert (sr_met);
      f_rfcab_any_met: assert (rfcab_any_met);
`ifdef FORMAL
      f_seen_ccdl: cover (|seen_ccdl);
      f_seen_wtrl: cover (|seen_wtrl);
      f_seen_rtw: cover (|seen_rtw);
      f_seen_rtp: cover (|seen_rtp);
      f_seen_wr: cover (|seen_wr);
      f_seen_pbr2pbr: cover (|seen_pbr2pbr);
      f_seen_xp: cover (|seen_xp);
      f_seen_xsr: cover (|seen_xsr);
      f_seen_mrw: cover (|seen_mrw);
      f_seen_mrd: cover (|seen_mrd);
      f_seen_mrr: cover (|seen_mrr);
      f_seen_cke: cover (|seen_cke);
      f_seen_sr: cover (|seen_sr);
      f_seen_rfcab_any: cover (|seen_rfcab_any);
      // Another bank group, or another rank, only where the harness has one
      if (NUM_BANKS > 1) begin
        f_seen_ccds: cover (|seen_ccds);
        f_seen_wtrs: cover (|seen_wtrs);
        f_seen_pbr2act: cover (|seen_pbr2act);
      end
`endif
    end
    if (rst_n && ROW_GROUP && STATE_GROUP) begin
      f_pre_to_open: assert (pre_to_open);
      f_refresh_rppb_met: assert (refresh_rppb_met);
      f_refresh_rpab_met: assert (refresh_rpab_met);
      f_refresh_rrd_met: assert (refresh_rrd_met);
`ifdef FORMAL
      f_seen_pre_reopen: cover (|seen_pre_reopen);
      f_seen_rppb_refpb: cover (|seen_rppb_refpb);
      f_seen_rppb_refp2b: cover (|seen_rppb_refp2b);
      f_seen_rppb_refab: cover (|seen_rppb_refab);
      f_seen_rpab_refpb: cover (|seen_rpab_refpb);
      f_seen_rpab_refp2b: cover (|seen_rpab_refp2b);
      f_seen_rpab_refab: cover (|seen_rpab_refab);
      f_seen_rrd_refpb: cover (|seen_rrd_refpb);
      f_seen_rrd_refp2b: cover (|seen_rrd_refp2b);
`endif
    end
    if (rst_n && COLUMN_GROUP && STATE_GROUP) begin
      // The places are tied to kmc_bank here too, since induction needs it
      f_col_open_matches: assert (open_matches);
      f_power_matches: assert (power_matches);
      f_col_to_open: assert (col_to_open);
      f_pd_exit_only: assert (pd_exit_only);
      f_sr_exit_only: assert (sr_exit_only);
`ifdef FORMAL
      f_seen_col_reopen: cover (|seen_col_reopen);
      f_seen_pd_exit: cover (|seen_pd_exit);
      f_seen_sr_exit: cover (|seen_sr_exit);
`endif
    end
    if (rst_n && RANK_GROUP) begin
      f_ccdr_met: assert (ccdr_met);
      if (!COLUMN_GROUP) f_rtw_rank_met: assert (rtw_met);
`ifdef FORMAL
      f_seen_ccdr: cover (|seen_ccdr);
      f_seen_rtw_rank: cover (|seen_rtw_rank);
`endif
    end
  end

endmodule

`ifndef FORMAL
bind kmc_bank kmc_bank_prop u_kmc_bank_prop (.*);
`endif
