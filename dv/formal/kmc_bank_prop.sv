`include "kmc_defs.vh"

module kmc_bank_prop #(
    parameter int NUM_RANKS = `KMC_RANKS,
    parameter int NUM_BANKS = `KMC_BANKS,
    parameter int AGE_W = 13
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              swap_done,
    input logic [           `KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    // Only the row and refresh timing fields are read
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
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // TIMING FIELDS
  // Ages are in ticks, so every field is widened to the age width.
  logic [AGE_W-1:0] t_rcd, t_rppb, t_rpab, t_ras, t_rc, t_rrd, t_faw, t_rtp, t_wr;
  logic [AGE_W-1:0] t_cke, t_xp, t_sr, t_xsr, t_rfcab, t_rfcpb;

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

  // SLOT DECODE
  logic [SLOTS-1:0] is_act, is_pre, is_prea, is_rd, is_wr, is_pde, is_pdx, is_sre, is_srx;
  logic [SLOTS-1:0] is_refab, is_refpb, is_refp2b;
  logic [SLOTS-1:0][NB-1:0] bank_hit;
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
      for (int r = 0; r < NUM_RANKS; r++) begin
        rank_hit[s][r] = int'(phy_cmd_rank[s*`KMC_RANK_W+:`KMC_RANK_W]) == r;
        for (int b = 0; b < NUM_BANKS; b++) begin
          bank_hit[s][r*NUM_BANKS+b] = rank_hit[s][r] &&
              int'(phy_cmd_bank[s*`KMC_BANK_W+:`KMC_BANK_W]) == b;
          // REFP2B names the low bank of the pair b and b + 8
          refreshed[s][r*NUM_BANKS+b] = (is_refpb[s] && bank_hit[s][r*NUM_BANKS+b]) ||
              (is_refp2b[s] && rank_hit[s][r] && int'(phy_cmd_bank[s*`KMC_BANK_W+:`KMC_BANK_W]) % PAIR == b % PAIR);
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

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + 1'b1;
  endfunction

  // Slot 1 sees the net after slot 0 of its own cycle.
  logic [SLOTS-1:0][NB-1:0][AGE_W-1:0] act_age, pre_age, rd_age, wr_age, refb_age;
  logic [SLOTS-1:0][NUM_RANKS-1:0][AGE_W-1:0] prea_age, pde_age, pdx_age, sre_age, srx_age, refab_age;
  logic [SLOTS-1:0][NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window;
  logic [SLOTS-1:0][NB-1:0] active;
  logic [NB-1:0][AGE_W-1:0] act_age_next, pre_age_next, rd_age_next, wr_age_next, refb_age_next;
  logic [NUM_RANKS-1:0][AGE_W-1:0] prea_age_next, pde_age_next, pdx_age_next, sre_age_next, srx_age_next;
  logic [NUM_RANKS-1:0][AGE_W-1:0] refab_age_next;
  logic [NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window_next;
  logic [NB-1:0] active_next;

  // A swap waits until every interval has run out, so no stamp placed under
  // the old set is judged by the new one. The net forgets them at the swap.
  // The slot loop reads view s before it writes view s + 1, which Verilator
  // reports as an order hazard although no element is read before it is set.
  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    act_age[0] = swap_done ? {NB{AGE_MAX}} : act_age_reg;
    pre_age[0] = swap_done ? {NB{AGE_MAX}} : pre_age_reg;
    rd_age[0] = swap_done ? {NB{AGE_MAX}} : rd_age_reg;
    wr_age[0] = swap_done ? {NB{AGE_MAX}} : wr_age_reg;
    refb_age[0] = swap_done ? {NB{AGE_MAX}} : refb_age_reg;
    prea_age[0] = swap_done ? {NUM_RANKS{AGE_MAX}} : prea_age_reg;
    pde_age[0] = swap_done ? {NUM_RANKS{AGE_MAX}} : pde_age_reg;
    pdx_age[0] = swap_done ? {NUM_RANKS{AGE_MAX}} : pdx_age_reg;
    sre_age[0] = swap_done ? {NUM_RANKS{AGE_MAX}} : sre_age_reg;
    srx_age[0] = swap_done ? {NUM_RANKS{AGE_MAX}} : srx_age_reg;
    refab_age[0] = swap_done ? {NUM_RANKS{AGE_MAX}} : refab_age_reg;
    window[0] = swap_done ? {(NUM_RANKS * WINDOW) {AGE_MAX}} : window_reg;
    active[0] = active_reg;

    for (int s = 0; s < SLOTS; s++) begin
      logic [NB-1:0][AGE_W-1:0] act_step, pre_step, rd_step, wr_step, refb_step;
      logic [NUM_RANKS-1:0][AGE_W-1:0] prea_step, pde_step, pdx_step, sre_step, srx_step, refab_step;
      logic [NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window_step;
      logic [NB-1:0] active_step;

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
  // ACT takes both ticks of its cycle
  wire act_alone = !(is_act[0] && phy_cmd_valid[1]) && !is_act[1];
  // The bank's own open flags lead the PHY by one cycle
  wire open_matches = bank_open[NB-1:0] == active_next;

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

`endif

  // Immediate form for formal
  always @(posedge clk) begin
    if (rst_n) begin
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
  end

endmodule

`ifndef FORMAL
bind kmc_bank kmc_bank_prop u_kmc_bank_prop (.*);
`endif
