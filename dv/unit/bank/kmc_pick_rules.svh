// Mask and pairing rules between picks, as the scheduler must follow them,
// and the ready flags of kmc_bank as seen in one cycle.

class kmc_pick_rules;
    localparam int NR = `KMC_RANKS;
    localparam int NBR = `KMC_BANKS;

    // Picks placed in the current cycle
    bit row_valid, col_valid;
    int row_kind, row_rank, row_bank, col_rank, col_bank;

    // Flags visible in the current cycle
    bit act[NR][NBR], pre[NR][NBR], rd[NR][NBR], wr[NR][NBR], refpb[NR][NBR];
    bit prea[NR], refab[NR], mrw[NR], mrr[NR], pde[NR], pdx[NR], sre[NR], srx[NR];

    static function bit rankwide(int kind);
        return kind inside {`KMC_CMD_PREA, `KMC_CMD_REFAB, `KMC_CMD_PDE, `KMC_CMD_PDX, `KMC_CMD_SRE,
                            `KMC_CMD_SRX, `KMC_CMD_MRW, `KMC_CMD_MRR};
    endfunction

    static function bit act_like(int kind);
        return kind inside {`KMC_CMD_ACT, `KMC_CMD_REFPB, `KMC_CMD_REFP2B};
    endfunction

    static function bit in_scope(int kind, int named, int bank);
        if (kind == `KMC_CMD_REFP2B) return (named & 7) == (bank & 7);
        if (kind inside {`KMC_CMD_ACT, `KMC_CMD_PRE, `KMC_CMD_REFPB}) return named == bank;
        return 0;
    endfunction

    function bit row_masked(int kind, int r, int b);
        if (row_valid && row_rank == r) begin
            if (rankwide(kind) || rankwide(row_kind)) return 1;
            if (act_like(kind) && act_like(row_kind)) return 1;
            for (int k = 0; k < NBR; k++) if (in_scope(kind, b, k) && in_scope(row_kind, row_bank, k)) return 1;
        end
        if (col_valid && col_rank == r && (rankwide(kind) || in_scope(kind, b, col_bank))) return 1;
        if (kind == `KMC_CMD_MRR && (col_valid || (row_valid && row_kind == `KMC_CMD_MRR))) return 1;
        return 0;
    endfunction

    function bit col_masked(int r, int b);
        if (col_valid || (row_valid && row_kind == `KMC_CMD_MRR)) return 1;
        if (row_valid && row_rank == r && (rankwide(row_kind) || in_scope(row_kind, row_bank, b))) return 1;
        return 0;
    endfunction

    // A row pick and a column pick placed in the same cycle
    static function bit pairable(int kind, int r, int b, int col_r, int col_b);
        if (kind inside {`KMC_CMD_ACT, `KMC_CMD_MRR}) return 0;
        if (r != col_r) return 1;
        return !rankwide(kind) && !in_scope(kind, b, col_b);
    endfunction

    function void set_flags(logic [NR*NBR-1:0] act_ok, logic [NR*NBR-1:0] pre_ok, logic [NR*NBR-1:0] rd_ok,
                            logic [NR*NBR-1:0] wr_ok, logic [NR*NBR-1:0] refpb_ok, logic [NR-1:0] prea_ok,
                            logic [NR-1:0] refab_ok, logic [NR-1:0] mrw_ok, logic [NR-1:0] mrr_ok,
                            logic [NR-1:0] pde_ok, logic [NR-1:0] pdx_ok, logic [NR-1:0] sre_ok,
                            logic [NR-1:0] srx_ok);
        for (int r = 0; r < NR; r++) begin
            for (int b = 0; b < NBR; b++) begin
                act[r][b] = act_ok[r*NBR+b];
                pre[r][b] = pre_ok[r*NBR+b];
                rd[r][b] = rd_ok[r*NBR+b];
                wr[r][b] = wr_ok[r*NBR+b];
                refpb[r][b] = refpb_ok[r*NBR+b];
            end
            prea[r] = prea_ok[r];
            refab[r] = refab_ok[r];
            mrw[r] = mrw_ok[r];
            mrr[r] = mrr_ok[r];
            pde[r] = pde_ok[r];
            pdx[r] = pdx_ok[r];
            sre[r] = sre_ok[r];
            srx[r] = srx_ok[r];
        end
    endfunction

    function void set_picks(bit rv, int rk, int rr, int rb, bit cv, int cr, int cb);
        row_valid = rv;
        row_kind = rk;
        row_rank = rr;
        row_bank = rb;
        col_valid = cv;
        col_rank = cr;
        col_bank = cb;
    endfunction

    function bit flag(int kind, int r, int b);
        case (kind)
            `KMC_CMD_ACT: return act[r][b];
            `KMC_CMD_PRE: return pre[r][b];
            `KMC_CMD_RD: return rd[r][b];
            `KMC_CMD_WR: return wr[r][b];
            `KMC_CMD_REFPB: return refpb[r][b];
            `KMC_CMD_REFP2B: return b < 8 && refpb[r][b] && refpb[r][b+8];
            `KMC_CMD_PREA: return prea[r];
            `KMC_CMD_REFAB: return refab[r];
            `KMC_CMD_MRW: return mrw[r];
            `KMC_CMD_MRR: return mrr[r];
            `KMC_CMD_PDE: return pde[r];
            `KMC_CMD_PDX: return pdx[r];
            `KMC_CMD_SRE: return sre[r];
            `KMC_CMD_SRX: return srx[r];
            default: return 0;
        endcase
    endfunction

    // Placeable in the cycle after the current one
    function bit row_allowed(int kind, int r, int b);
        return flag(kind, r, b) && !row_masked(kind, r, b);
    endfunction

    function bit col_allowed(int kind, int r, int b);
        return flag(kind, r, b) && !col_masked(r, b);
    endfunction
endclass
