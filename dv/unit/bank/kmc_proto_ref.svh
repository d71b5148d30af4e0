// Protocol reference for the PHY command slots, written from the timing
// relations of the interface specification. Ticks are 2 * cycle + slot.

class kmc_proto_ref;
    localparam int NR = `KMC_RANKS;
    localparam int NBR = `KMC_BANKS;
    localparam int NG = 4;
    localparam longint NEVER = -(64'sd1 << 40);

    // TIMING SET IN FORCE
    int t_rcd, t_rppb, t_rpab, t_ras, t_rc, t_rrd, t_faw, t_rtp;
    int t_ccds, t_ccdl, t_wtrs, t_wtrl, t_wr, t_rtw, t_ccdr, t_mrd;
    int t_mrw, t_mrr, t_xp, t_cke, t_rfcab, t_rfcpb, t_xsr, t_sr;
    int t_pbr2pbr, t_pbr2act;

    // HISTORY
    longint act_t[NR][NBR], pre_t[NR][NBR], rd_t[NR][NBR], wr_t[NR][NBR], refb_t[NR][NBR];
    longint prea_t[NR], refab_t[NR], refpb_t[NR], mrw_t[NR], mrr_t[NR];
    longint pde_t[NR], pdx_t[NR], sre_t[NR], srx_t[NR];
    longint rdg_t[NR][NG], wrg_t[NR][NG], rdany_t[NR], colany_t[NR];
    longint acts[NR][$];
    bit open[NR][NBR];
    bit pd[NR], sr[NR];
    longint commands;

    function new();
        reset();
    endfunction

    function void set_timing(logic [`KMC_TSET_W-1:0] set);
        t_rcd = set[`KMC_T_RCD];
        t_rppb = set[`KMC_T_RPPB];
        t_rpab = set[`KMC_T_RPAB];
        t_ras = set[`KMC_T_RAS];
        t_rc = set[`KMC_T_RC];
        t_rrd = set[`KMC_T_RRD];
        t_faw = set[`KMC_T_FAW];
        t_rtp = set[`KMC_T_RTP];
        t_ccds = set[`KMC_T_CCDS];
        t_ccdl = set[`KMC_T_CCDL];
        t_wtrs = set[`KMC_T_WTRS];
        t_wtrl = set[`KMC_T_WTRL];
        t_wr = set[`KMC_T_WR];
        t_rtw = set[`KMC_T_RTW];
        t_ccdr = set[`KMC_T_CCDR];
        t_mrd = set[`KMC_T_MRD];
        t_mrw = set[`KMC_T_MRW];
        t_mrr = set[`KMC_T_MRR];
        t_xp = set[`KMC_T_XP];
        t_cke = set[`KMC_T_CKE];
        t_rfcab = set[`KMC_T_RFCAB];
        t_rfcpb = set[`KMC_T_RFCPB];
        t_xsr = set[`KMC_T_XSR];
        t_sr = set[`KMC_T_SR];
        t_pbr2pbr = set[`KMC_T_PBR2PBR];
        t_pbr2act = set[`KMC_T_PBR2ACT];
    endfunction

    // Forget every interval, keeping bank and power state. Used at reset. A
    // swap keeps the history, so later commands are judged by the new set.
    function void clear_history();
        for (int r = 0; r < NR; r++) begin
            for (int b = 0; b < NBR; b++) begin
                act_t[r][b] = NEVER;
                pre_t[r][b] = NEVER;
                rd_t[r][b] = NEVER;
                wr_t[r][b] = NEVER;
                refb_t[r][b] = NEVER;
            end
            for (int g = 0; g < NG; g++) begin
                rdg_t[r][g] = NEVER;
                wrg_t[r][g] = NEVER;
            end
            prea_t[r] = NEVER;
            refab_t[r] = NEVER;
            refpb_t[r] = NEVER;
            mrw_t[r] = NEVER;
            mrr_t[r] = NEVER;
            pde_t[r] = NEVER;
            pdx_t[r] = NEVER;
            sre_t[r] = NEVER;
            srx_t[r] = NEVER;
            rdany_t[r] = NEVER;
            colany_t[r] = NEVER;
            acts[r].delete();
        end
    endfunction

    function void reset();
        clear_history();
        for (int r = 0; r < NR; r++) begin
            for (int b = 0; b < NBR; b++) open[r][b] = 0;
            pd[r] = 0;
            sr[r] = 0;
        end
    endfunction

    static function longint later(longint a, longint b);
        return a > b ? a : b;
    endfunction

    // A relation A -> B: T holds when B's tick is at least T after A's.
    local string why;
    local longint now;

    local function void need(longint a, int t, string name);
        if (why == "" && now - a < t) why = $sformatf("%s (%0d ticks after, needs %0d)", name, now - a, t);
    endfunction

    local function void state(bit ok, string name);
        if (why == "" && !ok) why = name;
    endfunction

    // "Any" relations of one rank
    local function void any_rank(int r, bit is_mrw);
        need(refab_t[r], t_rfcab, "REFAB->any tRFCab");
        if (!is_mrw) need(mrw_t[r], t_mrd, "MRW->any tMRD");
        need(mrr_t[r], t_mrr, "MRR->any tMRR");
        need(pdx_t[r], t_xp, "PDX->any tXP");
        need(srx_t[r], t_xsr, "SRX->any tXSR");
    endfunction

    local function longint other_banks(ref longint times[NR][NBR], input int r, input int b);
        longint latest = NEVER;
        for (int k = 0; k < NBR; k++) if (k != b) latest = later(latest, times[r][k]);
        return latest;
    endfunction

    local function longint rank_banks(ref longint times[NR][NBR], input int r);
        longint latest = NEVER;
        for (int k = 0; k < NBR; k++) latest = later(latest, times[r][k]);
        return latest;
    endfunction

    local function bit all_closed(int r);
        for (int k = 0; k < NBR; k++) if (open[r][k]) return 0;
        return 1;
    endfunction

    local function void data_bus(int kind, int r, int b);
        int g = b >> 2;
        longint other_group_rd = NEVER, other_group_wr = NEVER, all_rd = NEVER, all_wr = NEVER;
        longint other_rank = NEVER, any_read = NEVER;
        for (int k = 0; k < NG; k++) begin
            all_rd = later(all_rd, rdg_t[r][k]);
            all_wr = later(all_wr, wrg_t[r][k]);
            if (k != g) begin
                other_group_rd = later(other_group_rd, rdg_t[r][k]);
                other_group_wr = later(other_group_wr, wrg_t[r][k]);
            end
        end
        for (int k = 0; k < NR; k++) begin
            if (k != r) other_rank = later(other_rank, colany_t[k]);
            any_read = later(any_read, rdany_t[k]);
        end
        need(other_rank, t_ccdr, "RD/WR/MRR->column tCCD_R");
        case (kind)
            `KMC_CMD_RD: begin
                need(rdg_t[r][g], t_ccdl, "RD->RD tCCD_L");
                need(other_group_rd, t_ccds, "RD->RD tCCD_S");
                need(wrg_t[r][g], t_wtrl, "WR->RD tWTR_L");
                need(other_group_wr, t_wtrs, "WR->RD tWTR_S");
            end
            `KMC_CMD_WR: begin
                need(wrg_t[r][g], t_ccdl, "WR->WR tCCD_L");
                need(other_group_wr, t_ccds, "WR->WR tCCD_S");
                need(any_read, t_rtw, "RD/MRR->WR tRTW");
            end
            default: begin
                // An MRR is a read in every bank group
                need(all_rd, t_ccdl, "RD->MRR tCCD_L");
                need(all_wr, t_wtrl, "WR->MRR tWTR_L");
            end
        endcase
    endfunction

    // Reason the command would be illegal at this tick, empty when legal.
    // Without state_rules only the timing relations are checked.
    function string check(int kind, int r, int b, longint tick, bit state_rules = 1);
        why = "";
        now = tick;
        if (state_rules) begin
            if (kind == `KMC_CMD_PDX) state(pd[r], "PDX outside power-down");
            else if (kind == `KMC_CMD_SRX) state(sr[r], "SRX outside self-refresh");
            else state(!pd[r] && !sr[r], "command in power-down or self-refresh");
        end
        case (kind)
            `KMC_CMD_ACT: begin
                if (state_rules) state(!open[r][b], "ACT to an open bank");
                need(act_t[r][b], t_rc, "ACT->ACT tRC");
                need(pre_t[r][b], t_rppb, "PRE->ACT tRPpb");
                need(prea_t[r], t_rpab, "PREA->ACT tRPab");
                need(other_banks(act_t, r, b), t_rrd, "ACT->ACT tRRD");
                if (acts[r].size() >= 4) need(acts[r][acts[r].size()-4], t_faw, "tFAW");
                need(refb_t[r][b], t_rfcpb, "REFPB->ACT tRFCpb");
                need(other_banks(refb_t, r, b), t_pbr2act, "REFPB->ACT tpbR2act");
                any_rank(r, 0);
            end
            `KMC_CMD_RD, `KMC_CMD_WR: begin
                if (state_rules) state(open[r][b], "column command to a closed bank");
                need(act_t[r][b], t_rcd, "ACT->RD/WR tRCD");
                data_bus(kind, r, b);
                any_rank(r, 0);
            end
            `KMC_CMD_PRE: begin
                if (state_rules) state(open[r][b], "PRE to a closed bank");
                need(act_t[r][b], t_ras, "ACT->PRE tRAS");
                need(rd_t[r][b], t_rtp, "RD->PRE tRTP");
                need(wr_t[r][b], t_wr, "WR->PRE tWR");
                any_rank(r, 0);
            end
            `KMC_CMD_PREA: begin
                for (int k = 0; k < NBR; k++) if (open[r][k] || !state_rules) need(act_t[r][k], t_ras, "ACT->PREA tRAS");
                need(rank_banks(rd_t, r), t_rtp, "RD->PREA tRTP");
                need(rank_banks(wr_t, r), t_wr, "WR->PREA tWR");
                any_rank(r, 0);
            end
            `KMC_CMD_REFAB: begin
                if (state_rules) state(all_closed(r), "REFAB with an open bank");
                need(prea_t[r], t_rpab, "PREA->REFAB tRPab");
                need(rank_banks(pre_t, r), t_rppb, "PRE->REFAB tRPpb");
                any_rank(r, 0);
            end
            `KMC_CMD_REFPB, `KMC_CMD_REFP2B: begin
                int low = (kind == `KMC_CMD_REFP2B) ? (b & 7) : b;
                int high = (kind == `KMC_CMD_REFP2B) ? (b & 7) + 8 : b;
                if (state_rules) begin
                    state(kind == `KMC_CMD_REFPB || b < 8, "REFP2B to bank 8 or above");
                    state(!open[r][low] && !open[r][high], "per-bank refresh of an open bank");
                end
                need(pre_t[r][low], t_rppb, "PRE->REFPB tRPpb");
                need(pre_t[r][high], t_rppb, "PRE->REFPB tRPpb");
                need(prea_t[r], t_rpab, "PREA->REFPB tRPab");
                need(rank_banks(act_t, r), t_rrd, "ACT->REFPB tRRD");
                need(refpb_t[r], t_pbr2pbr, "REFPB->REFPB tpbR2pbR");
                any_rank(r, 0);
            end
            `KMC_CMD_PDE, `KMC_CMD_SRE: begin
                if (state_rules) state(all_closed(r), "PDE/SRE with an open bank");
                any_rank(r, 0);
            end
            `KMC_CMD_PDX: begin
                need(pde_t[r], t_cke, "PDE->PDX tCKE");
                any_rank(r, 0);
            end
            `KMC_CMD_SRX: begin
                need(sre_t[r], t_sr, "SRE->SRX tSR");
                any_rank(r, 0);
            end
            `KMC_CMD_MRW: begin
                need(mrw_t[r], t_mrw, "MRW->MRW tMRW");
                any_rank(r, 1);
            end
            `KMC_CMD_MRR: begin
                data_bus(kind, r, b);
                any_rank(r, 0);
            end
            default: why = "unknown command";
        endcase
        return why;
    endfunction

    function void apply(int kind, int r, int b, longint tick);
        commands++;
        case (kind)
            `KMC_CMD_ACT: begin
                open[r][b] = 1;
                act_t[r][b] = tick;
                acts[r].push_back(tick);
                if (acts[r].size() > 4) void'(acts[r].pop_front());
            end
            `KMC_CMD_RD: begin
                rd_t[r][b] = tick;
                rdg_t[r][b>>2] = tick;
                rdany_t[r] = tick;
                colany_t[r] = tick;
            end
            `KMC_CMD_WR: begin
                wr_t[r][b] = tick;
                wrg_t[r][b>>2] = tick;
                colany_t[r] = tick;
            end
            `KMC_CMD_PRE: begin
                open[r][b] = 0;
                pre_t[r][b] = tick;
            end
            `KMC_CMD_PREA: begin
                for (int k = 0; k < NBR; k++) open[r][k] = 0;
                prea_t[r] = tick;
            end
            `KMC_CMD_REFAB: refab_t[r] = tick;
            `KMC_CMD_REFPB: begin
                refb_t[r][b] = tick;
                refpb_t[r] = tick;
            end
            `KMC_CMD_REFP2B: begin
                refb_t[r][b&7] = tick;
                refb_t[r][(b&7)+8] = tick;
                refpb_t[r] = tick;
            end
            `KMC_CMD_PDE: begin
                pd[r] = 1;
                pde_t[r] = tick;
            end
            `KMC_CMD_PDX: begin
                pd[r] = 0;
                pdx_t[r] = tick;
            end
            `KMC_CMD_SRE: begin
                sr[r] = 1;
                sre_t[r] = tick;
            end
            `KMC_CMD_SRX: begin
                sr[r] = 0;
                srx_t[r] = tick;
            end
            `KMC_CMD_MRW: mrw_t[r] = tick;
            `KMC_CMD_MRR: begin
                mrr_t[r] = tick;
                for (int g = 0; g < NG; g++) rdg_t[r][g] = tick;
                rdany_t[r] = tick;
                colany_t[r] = tick;
            end
            default: ;
        endcase
    endfunction

    // True when no interval started so far still restricts a command at this tick.
    function bit quiet(longint tick);
        for (int kind = `KMC_CMD_ACT; kind <= `KMC_CMD_MRR; kind++)
            for (int r = 0; r < NR; r++)
                for (int b = 0; b < NBR; b++)
                    if (check(kind, r, b, tick, 0) != "") return 0;
        return 1;
    endfunction
endclass
