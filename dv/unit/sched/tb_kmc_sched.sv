`timescale 1ns / 1ps
`include "kmc_defs.vh"
`include "kmc_proto_ref.svh"
`include "kmc_pick_rules.svh"
`include "kmc_queue_model.svh"

module tb_kmc_sched;

`include "kmc_bank_tb_base.svh"

    localparam int RDQ = `KMC_RDQ_DEPTH;
    localparam int WRQ = `KMC_WRQ_DEPTH;

    // SETTINGS AND INPUTS
    logic [5:0] wm_high = 6'd20, wm_low = 6'd6;
    logic [15:0] idle_close = 16'd0;
    logic traffic_hold = 1'b0;
    logic [`KMC_TSET_W-1:0] set0, set1;
    kmc_queue_image image = new();
    logic [RDQ-1:0] rdq_valid = '0, rdq_ready = '0, rdq_hit = '0, rdq_urgent = '0, rdq_capped = '0;
    logic [RDQ*`KMC_RANK_W-1:0] rdq_rank = '0;
    logic [RDQ*`KMC_BANK_W-1:0] rdq_bank = '0;
    logic [RDQ*ROW_W-1:0] rdq_row = '0;
    logic [RDQ*`KMC_LCOL_W-1:0] rdq_lcol = '0;
    logic [RDQ*`KMC_CTAG_W-1:0] rdq_ctag = '0;
    logic [RDQ*RDQ-1:0] rdq_older = '0;
    logic [WRQ-1:0] wrq_valid = '0, wrq_ready = '0, wrq_hit = '0, wrq_urgent = '0, wrq_capped = '0;
    logic [WRQ*`KMC_RANK_W-1:0] wrq_rank = '0;
    logic [WRQ*`KMC_BANK_W-1:0] wrq_bank = '0;
    logic [WRQ*ROW_W-1:0] wrq_row = '0;
    logic [WRQ*`KMC_LCOL_W-1:0] wrq_lcol = '0;
    logic [WRQ*WRQ-1:0] wrq_older = '0;
    logic [`KMC_RDQ_IDX_W:0] rdq_count = '0;
    logic [`KMC_WRQ_IDX_W:0] wrq_count = '0;
    logic rd_wait_wr = 1'b0, wr_wait_rd = 1'b0;
    logic [NB-1:0] bank_busy = '0;
    logic [NR-1:0] ref_req = '0, ref_urgent = '0, ref_due = '0;
    logic [NR*CMD_W-1:0] ref_type = '0;
    logic [NR*`KMC_BANK_W-1:0] ref_bank = '0;
    logic ref_mrr_req = 1'b0;
    logic [`KMC_RANK_W-1:0] ref_mrr_rank = '0;
    logic maint_valid = 1'b0;
    logic [CMD_W-1:0] maint_type = '0;
    logic [`KMC_RANK_W-1:0] maint_rank = '0;
    logic [`KMC_BANK_W-1:0] maint_bank = '0;
    logic [`KMC_MRA_W-1:0] maint_mra = '0;
    logic [`KMC_MRD_W-1:0] maint_mrd = '0;

`include "kmc_sched_outputs.svh"
`include "kmc_bank_outputs.svh"

    kmc_sched u_sched (.*);

    kmc_bank u_bank (
        .timing_set0(set0),
        .timing_set1(set1),
        .swap_req   (1'b0),
        .*
    );

    // MODELS AND RESULTS
    kmc_queue_model queue = new();
    kmc_proto_ref proto = new();
    kmc_pick_rules rules = new();

    // TRAFFIC SETTINGS
    int rd_percent = 0;  // insert chance per cycle
    int wr_percent = 0;
    int bank_span = NB;  // banks used, from bank 0 of rank 0
    int row_span = 4;
    int urgent_percent = 0;
    int fixed_bank = -1;  // every request to this bank and row 0 when set
    int rd_keep = -1;  // keep this many reads queued when set
    int wr_keep = -1;
    int ref_percent = 0;  // refresh request chance per cycle and rank
    int ref_urgent_percent = 0;
    int ref_kind = `KMC_CMD_REFPB;
    int mrr_percent = 0;
    int urgent_limit = 400;  // cycles an urgent refresh may wait
    bit next_reset = 1'b0;
    bit insert_after_reset = 1'b0;

    // SLOT TAKEN AGAIN IN THE CYCLE IT IS FREED
    int reuse_slot = -1;  // read slot to empty and fill again in one cycle
    int reuse_bank;
    int reuse_row;
    int reuse_watch = -1;
    longint reuse_seen = 0;

    // REFRESH REQUESTER
    int ref_pointer[NR];
    longint ref_since[NR];
    longint mrr_since;
    longint ref_grants = 0;
    longint urgent_grants = 0;
    longint worst_urgent = 0;
    longint mrr_grants = 0;

    // MR4 POLL BOUND
    localparam int POLL_URGENT_WAIT = 32;
    localparam int POLL_BOUND = 64;  // cycles from the poll falling due to its MRR on the PHY
    int mrr_wait_model = 0;
    bit poll_bound_check = 1'b0;
    longint poll_worst = 0;
    longint poll_checked = 0;

    // MAINTENANCE SCRIPT
    int maint_script_type[$], maint_script_rank[$];
    longint maint_since;
    longint maint_done = 0;

    // MAINTENANCE BEHIND REFRESH
    // A maintenance command other than PDX and SRX is not taken in a cycle
    // in which the refresh of its rank is requested and urgent, or due.
    logic [NR-1:0] refresh_first_q = '0;
    bit maint_waits_q = 1'b0;
    int maint_rank_q = 0;
    longint maint_gap_seen = 0;  // cycles a command waited on ref_due alone

    // MEASUREMENTS
    longint last_rd_cycle = -1;
    longint rd_gap_hist[8];
    longint col_commands = 0;
    longint act_commands = 0;
    longint first_reset_act = -1;
    longint reset_release_cycle = -1;
    longint refpb_cycle[NR];
    longint pbr_then_act = 0;
    longint pre_cycle[NR][NBR];
    longint rd_cycle_bank[NR][NBR];

    `include "kmc_timing_set.svh"

    // CAPPED WAIT BOUND OF THE SETTINGS
    // Column spacing covers a direction turn, a rank turn and tCCD_L. An
    // entry time closes the row of its bank, opens its own and places the
    // column, plus the eight cycles of lookup, pick and order that the three
    // commands take.
    function automatic int column_ticks(logic [`KMC_TSET_W-1:0] set);
        int wr_to_rd = 2 * int'(set[`KMC_T_WL]) + 4 + int'(set[`KMC_T_WTRL]);
        int spacing = int'(set[`KMC_T_CCDL]);
        if (int'(set[`KMC_T_CCDR]) > spacing) spacing = set[`KMC_T_CCDR];
        if (int'(set[`KMC_T_RTW]) > spacing) spacing = set[`KMC_T_RTW];
        if (wr_to_rd > spacing) spacing = wr_to_rd;
        return spacing;
    endfunction

    function automatic int entry_cycles(logic [`KMC_TSET_W-1:0] set);
        int wr_to_pre = 2 * int'(set[`KMC_T_WL]) + 4 + int'(set[`KMC_T_WR]);
        int close = int'(set[`KMC_T_RAS]);
        int open = int'(set[`KMC_T_RC]);
        if (int'(set[`KMC_T_RTP]) > close) close = set[`KMC_T_RTP];
        if (wr_to_pre > close) close = wr_to_pre;
        close += set[`KMC_T_RPAB];
        if (int'(set[`KMC_T_RRD]) > open) open = set[`KMC_T_RRD];
        if (int'(set[`KMC_T_FAW]) > open) open = set[`KMC_T_FAW];
        if (int'(set[`KMC_T_PBR2ACT]) > open) open = set[`KMC_T_PBR2ACT];
        open += set[`KMC_T_RCD];
        return (close + open + column_ticks(set) + 1) / 2 + 8;
    endfunction

    // Ticks a row command placed outside the queues adds to the bound
    function automatic int interference(logic [`KMC_TSET_W-1:0] set, int kind);
        case (kind)
            `KMC_CMD_REFAB: return column_ticks(set) + set[`KMC_T_RFCAB];
            `KMC_CMD_REFPB, `KMC_CMD_REFP2B: return column_ticks(set) + set[`KMC_T_RFCPB];
            `KMC_CMD_PREA: return column_ticks(set) + set[`KMC_T_RPAB];
            `KMC_CMD_MRR: return 2 * column_ticks(set) + set[`KMC_T_MRR];
            `KMC_CMD_MRW: return column_ticks(set) + set[`KMC_T_MRW];
            `KMC_CMD_PDE, `KMC_CMD_PDX: return column_ticks(set) + set[`KMC_T_CKE] + set[`KMC_T_XP];
            `KMC_CMD_SRE, `KMC_CMD_SRX: return column_ticks(set) + set[`KMC_T_SR] + set[`KMC_T_XSR];
            default: return 0;
        endcase
    endfunction

    // Smallest legal timings: every relation zero but the column spacing
    function automatic logic [`KMC_TSET_W-1:0] minimum_set();
        logic [`KMC_TSET_W-1:0] set = '0;
        set[`KMC_T_CCDS] = 4;
        set[`KMC_T_CCDL] = 4;
        return set;
    endfunction

    // QUEUE AS PRESENTED ONE CYCLE EARLIER
    // The scheduler looks up the bank flags and cap blocks of each entry one
    // cycle ahead, so an entry counts only once the previous cycle presented
    // it valid with the same rank and bank, and cap blocks come from the
    // previous cycle. A bank whose ACT was in the pick register then has no
    // cap block, because its row hits had not been updated yet.
    logic [RDQ-1:0] seen_rd_valid;
    logic [RDQ*`KMC_RANK_W-1:0] seen_rd_rank;
    logic [RDQ*`KMC_BANK_W-1:0] seen_rd_bank;
    logic [WRQ-1:0] seen_wr_valid;
    logic [WRQ*`KMC_RANK_W-1:0] seen_wr_rank;
    logic [WRQ*`KMC_BANK_W-1:0] seen_wr_bank;
    bit cap_seen[NR][NBR];
    bit cap_now[NR][NBR];

    task automatic presented_cap_block();
        bit miss[NR][NBR], capped_hit[NR][NBR];
        for (int r = 0; r < NR; r++)
            for (int b = 0; b < NBR; b++) begin
                miss[r][b] = 0;
                capped_hit[r][b] = 0;
            end
        for (int i = 0; i < RDQ; i++)
            if (rdq_valid[i] && rdq_ready[i] && rdq_capped[i]) begin
                if (rdq_hit[i]) capped_hit[rdq_rank[i*`KMC_RANK_W+:`KMC_RANK_W]][rdq_bank[i*4+:4]] = 1;
                else miss[rdq_rank[i*`KMC_RANK_W+:`KMC_RANK_W]][rdq_bank[i*4+:4]] = 1;
            end
        for (int i = 0; i < WRQ; i++)
            if (wrq_valid[i] && wrq_ready[i] && wrq_capped[i]) begin
                if (wrq_hit[i]) capped_hit[wrq_rank[i*`KMC_RANK_W+:`KMC_RANK_W]][wrq_bank[i*4+:4]] = 1;
                else miss[wrq_rank[i*`KMC_RANK_W+:`KMC_RANK_W]][wrq_bank[i*4+:4]] = 1;
            end
        for (int r = 0; r < NR; r++)
            for (int b = 0; b < NBR; b++) begin
                cap_seen[r][b] = cap_now[r][b];
                cap_now[r][b] = miss[r][b] && !capped_hit[r][b] &&
                    !(row_cmd_valid && row_cmd_type == `KMC_CMD_ACT && row_cmd_rank == r && row_cmd_bank == b);
            end
    endtask

    task automatic presented_entries();
        for (int i = 0; i < RDQ; i++)
            queue.rd_new[i] = !(seen_rd_valid[i] && seen_rd_rank[i*`KMC_RANK_W+:`KMC_RANK_W] == rdq_rank[i*`KMC_RANK_W+:`KMC_RANK_W] &&
                                seen_rd_bank[i*4+:4] == rdq_bank[i*4+:4]);
        for (int i = 0; i < WRQ; i++)
            queue.wr_new[i] = !(seen_wr_valid[i] && seen_wr_rank[i*`KMC_RANK_W+:`KMC_RANK_W] == wrq_rank[i*`KMC_RANK_W+:`KMC_RANK_W] &&
                                seen_wr_bank[i*4+:4] == wrq_bank[i*4+:4]);
        seen_rd_valid <= rdq_valid;
        seen_rd_rank <= rdq_rank;
        seen_rd_bank <= rdq_bank;
        seen_wr_valid <= wrq_valid;
        seen_wr_rank <= wrq_rank;
        seen_wr_bank <= wrq_bank;
    endtask

    // MAIN LOOP
    int expect_rd = -1, expect_wr = -1;
    bit blocked[NR][NBR];

    always @(posedge clk) begin
        string reason;
        int kind, r, b, index;
        longint tick;
        bit mrr_poll;
        bit mrr_urgent_now;

        rst_n <= !next_reset;
        if (!rst_n) begin
            queue.reset();
            proto.reset();
            proto.set_timing(set0);
            ref_req <= '0;
            ref_urgent <= '0;
            ref_due <= '0;
            ref_mrr_req <= 1'b0;
            mrr_wait_model = 0;
            maint_valid <= 1'b0;
            expect_rd = -1;
            expect_wr = -1;
            for (r = 0; r < NR; r++) ref_pointer[r] = 0;
            seen_rd_valid <= '0;
            seen_wr_valid <= '0;
            for (r = 0; r < NR; r++)
                for (b = 0; b < NBR; b++) begin
                    cap_seen[r][b] = 0;
                    cap_now[r][b] = 0;
                end
        end else begin
            // PHY slots against the protocol reference
            for (int slot = 0; slot < 2; slot++) begin
                if (!phy_cmd_valid[slot]) continue;
                kind = phy_cmd_type[slot*CMD_W+:CMD_W];
                r = phy_cmd_rank[slot];
                b = phy_cmd_bank[slot*4+:4];
                tick = 2 * cycle + slot;
                if (slot == 0 && kind == `KMC_CMD_ACT && phy_cmd_valid[1]) fail("ACT shares its cycle");
                reason = proto.check(kind, r, b, tick);
                if (reason != "") fail($sformatf("illegal command %0d rank %0d bank %0d: %s", kind, r, b, reason));
                proto.apply(kind, r, b, tick);
                placed[kind]++;
                if (slot == 0) queue.load += interference(set0, kind);
                checks++;
                if (kind == `KMC_CMD_RD) begin
                    if (last_rd_cycle >= 0) rd_gap_hist[(cycle - last_rd_cycle) > 7 ? 7 : (cycle - last_rd_cycle)]++;
                    last_rd_cycle = cycle;
                    rd_cycle_bank[r][b] = cycle;
                end
                if (kind == `KMC_CMD_RD || kind == `KMC_CMD_WR) col_commands++;
                if (kind == `KMC_CMD_ACT) begin
                    act_commands++;
                    if (first_reset_act < 0 && reset_release_cycle >= 0) first_reset_act = cycle - reset_release_cycle;
                    if (refpb_cycle[r] >= 0 && b != 0) begin
                        pbr_then_act++;
                        refpb_cycle[r] = -1;
                    end
                end
                if (kind == `KMC_CMD_REFPB) refpb_cycle[r] = cycle;
                if (kind == `KMC_CMD_MRR && poll_bound_check) begin
                    if (cycle - mrr_since > poll_worst) poll_worst = cycle - mrr_since;
                    if (cycle - mrr_since > POLL_BOUND)
                        fail($sformatf("MR4 poll MRR on the PHY %0d cycles after it fell due", cycle - mrr_since));
                    poll_checked++;
                    checks++;
                end
                if (kind == `KMC_CMD_PRE) pre_cycle[r][b] = cycle;
            end

            // Column pick against the expected first-ready, oldest-first winner
            if (col_cmd_valid) begin
                index = col_cmd_index;
                if (col_cmd_write ? (index != expect_wr) : (index != expect_rd)) begin
                    fail($sformatf("column pick %s entry %0d, expected %0d", col_cmd_write ? "write" : "read", index,
                                   col_cmd_write ? expect_wr : expect_rd));
                end
                reason = queue.col_pick(col_cmd_write, index, col_cmd_rank, col_cmd_bank, col_cmd_lcol, col_cmd_ctag,
                                        cycle);
                if (reason != "") fail(reason);
                checks++;
            end

            // Expected winners of the pick made in this cycle
            rules.set_flags(act_ok, pre_ok, rd_ok, wr_ok, refpb_ok, prea_ok, refab_ok, mrw_ok, mrr_ok, pde_ok, pdx_ok,
                            sre_ok, srx_ok);
            rules.set_picks(row_cmd_valid, row_cmd_type, row_cmd_rank, row_cmd_bank, col_cmd_valid, col_cmd_rank,
                            col_cmd_bank);
            mrr_poll = ref_mrr_req && rules.row_allowed(`KMC_CMD_MRR, ref_mrr_rank, 0) && !traffic_hold;
            mrr_urgent_now = ref_mrr_req && mrr_wait_model == POLL_URGENT_WAIT;
            presented_cap_block();
            presented_entries();
            if (reuse_watch >= 0) begin
                if (queue.rd_new[reuse_watch]) reuse_seen++;
                else fail("ER-4: the entry in the slot taken again was not presented as new");
                reuse_watch = -1;
            end
            if (!ref_mrr_req || ref_mrr_grant) mrr_wait_model = 0;
            else if (mrr_wait_model < POLL_URGENT_WAIT) mrr_wait_model++;
            for (r = 0; r < NR; r++)
                for (b = 0; b < NBR; b++) begin
                    bit urgent_here, maint_here;
                    urgent_here = ref_req[r] && ref_urgent[r] &&
                        (ref_type[r*CMD_W+:CMD_W] == `KMC_CMD_REFAB ||
                         (ref_type[r*CMD_W+:CMD_W] == `KMC_CMD_REFPB && ref_bank[r*4+:4] == b) ||
                         (ref_type[r*CMD_W+:CMD_W] == `KMC_CMD_REFP2B && ref_bank[r*4+:3] == (b & 7)));
                    maint_here = maint_valid && maint_rank == r &&
                        (kmc_pick_rules::rankwide(maint_type) || (maint_type == `KMC_CMD_PRE && maint_bank == b));
                    blocked[r][b] = urgent_here || maint_here || cap_seen[r][b] || traffic_hold || mrr_poll ||
                        mrr_urgent_now || (maint_valid && maint_type == `KMC_CMD_MRR);
                end
            expect_rd = queue.best(0, rules, blocked);
            expect_wr = queue.best(1, rules, blocked);

            // Row pick in the pick register updates the open rows
            if (row_cmd_valid) queue.row_pick(row_cmd_type, row_cmd_rank, row_cmd_bank, row_cmd_row);

            // Refresh requester. Like kmc_ref's, ref_due is a level formed
            // before the grant is counted, so it stays up in the cycle after
            // the grant while the request is down.
            for (r = 0; r < NR; r++) begin
                ref_due[r] <= ref_req[r] && ref_urgent[r];
                if (ref_grant[r]) begin
                    ref_grants++;
                    if (ref_urgent[r]) begin
                        urgent_grants++;
                        if (cycle - ref_since[r] > worst_urgent) worst_urgent = cycle - ref_since[r];
                    end
                    ref_req[r] <= 1'b0;
                    ref_urgent[r] <= 1'b0;
                    ref_pointer[r] = (ref_pointer[r] + 1) % (ref_kind == `KMC_CMD_REFP2B ? 8 : NBR);
                end else if (!ref_req[r] && $urandom_range(0, 999) < ref_percent) begin
                    ref_req[r] <= 1'b1;
                    ref_urgent[r] <= $urandom_range(0, 99) < ref_urgent_percent;
                    ref_type[r*CMD_W+:CMD_W] <= ref_kind;
                    ref_bank[r*4+:4] <= ref_pointer[r];
                    ref_since[r] = cycle;
                end else if (ref_req[r] && !ref_urgent[r] && cycle - ref_since[r] > 300) begin
                    // Postponed too long
                    ref_urgent[r] <= 1'b1;
                    ref_since[r] = cycle;
                end
                if (ref_req[r] && ref_urgent[r] && cycle - ref_since[r] > urgent_limit)
                    fail($sformatf("urgent refresh of rank %0d waits %0d cycles", r, cycle - ref_since[r]));
            end
            if (ref_mrr_grant) begin
                mrr_grants++;
                ref_mrr_req <= 1'b0;
            end else if (!ref_mrr_req && $urandom_range(0, 999) < mrr_percent) begin
                ref_mrr_req <= 1'b1;
                ref_mrr_rank <= $urandom_range(0, NR - 1);
                mrr_since = cycle;
            end else if (ref_mrr_req && cycle - mrr_since > 3000) begin
                fail("MR4 poll never granted");
                mrr_since = cycle;
            end

            // Maintenance
            if (maint_ready && maint_waits_q && refresh_first_q[maint_rank_q])
                fail($sformatf("maintenance command taken ahead of the urgent refresh of rank %0d", maint_rank_q));
            maint_waits_q = maint_valid && !(maint_type inside {`KMC_CMD_PDX, `KMC_CMD_SRX});
            maint_rank_q = maint_rank;
            refresh_first_q = (ref_req & ref_urgent) | ref_due;
            if (maint_waits_q && ref_due[maint_rank] && !ref_req[maint_rank]) maint_gap_seen++;
            if (maint_ready) begin
                maint_done++;
                maint_valid <= 1'b0;
            end else if (!maint_valid && maint_script_type.size() > 0) begin
                maint_valid <= 1'b1;
                maint_type <= maint_script_type.pop_front();
                maint_rank <= maint_script_rank.pop_front();
                maint_mra <= $urandom;
                maint_mrd <= $urandom;
                maint_since = cycle;
            end else if (maint_valid && cycle - maint_since > 2000) begin
                fail($sformatf("maintenance command %0d never accepted", maint_type));
                maint_since = cycle;
            end

            // New requests
            insert_traffic();
            if (traffic_hold) queue.load += 2;
            queue.entry_cycles = entry_cycles(set0);
            queue.age(cycle);
            reason = queue.overdue(cycle);
            if (reason != "") begin
                fail($sformatf("capped %s waits past its bound", reason));
                queue.show_waiting(cycle, 0);
                queue.reset();
            end
            if (queue.stalled(cycle) > queue.wait_limit) begin
                fail($sformatf("an entry waits %0d cycles", queue.stalled(cycle)));
                queue.show_waiting(cycle, queue.wait_limit);
                queue.reset();
            end
        end

        // A request in the first cycle after reset
        if (next_reset == 1'b0 && !rst_n && insert_after_reset) begin
            void'(queue.insert(0, 1, 3, 5, 0, cycle));
            insert_after_reset = 1'b0;
            reset_release_cycle = cycle + 1;
        end

        // Present the queue as registers
        image.take(queue);
        rdq_valid <= image.rd_valid;
        rdq_ready <= image.rd_ready;
        rdq_hit <= image.rd_hit;
        rdq_urgent <= image.rd_urgent;
        rdq_capped <= image.rd_capped;
        rdq_rank <= image.rd_rank;
        rdq_bank <= image.rd_bank;
        rdq_row <= image.rd_row;
        rdq_lcol <= image.rd_lcol;
        rdq_ctag <= image.rd_ctag;
        rdq_older <= image.rd_older;
        wrq_valid <= image.wr_valid;
        wrq_ready <= image.wr_ready;
        wrq_hit <= image.wr_hit;
        wrq_urgent <= image.wr_urgent;
        wrq_capped <= image.wr_capped;
        wrq_rank <= image.wr_rank;
        wrq_bank <= image.wr_bank;
        wrq_row <= image.wr_row;
        wrq_lcol <= image.wr_lcol;
        wrq_older <= image.wr_older;
        rdq_count <= image.rd_count;
        wrq_count <= image.wr_count;
        rd_wait_wr <= image.rd_wait_wr;
        wr_wait_rd <= image.wr_wait_rd;
        bank_busy <= image.busy;
        cycle <= cycle + 1;
    end

    task automatic insert_traffic();
        int rank, bank, row;
        if (reuse_slot >= 0) begin
            queue.rd[reuse_slot].valid = 0;
            if (queue.insert(0, 0, reuse_bank, reuse_row, 0, cycle, -1, 0, reuse_slot) != reuse_slot)
                fail("ER-4: freed slot not taken again");
            reuse_watch = reuse_slot;
            reuse_slot = -1;
        end
        for (int write = 0; write < 2; write++) begin
            int keep = write ? wr_keep : rd_keep;
            int percent = write ? wr_percent : rd_percent;
            int inserts = 0;
            if (keep >= 0) inserts = (queue.count(write) < keep) ? 1 : 0;
            else if ($urandom_range(0, 99) < percent) inserts = 1;
            if (inserts == 0) continue;
            if (fixed_bank >= 0) begin
                rank = fixed_bank / NBR;
                bank = fixed_bank % NBR;
                row = 0;
            end else begin
                int flat = $urandom_range(0, bank_span - 1);
                rank = flat / NBR;
                bank = flat % NBR;
                row = $urandom_range(0, row_span - 1);
            end
            void'(queue.insert(write, rank, bank, row, $urandom_range(0, 99) < urgent_percent, cycle));
        end
    endtask

    // SEQUENCE
    task automatic run(int cycles);
        repeat (cycles) @(posedge clk);
    endtask

    task automatic quiet_traffic();
        rd_percent = 0;
        wr_percent = 0;
        rd_keep = -1;
        wr_keep = -1;
        fixed_bank = -1;
        ref_percent = 0;
        mrr_percent = 0;
        for (int i = 0; i < 5000 && (queue.count(0) + queue.count(1) > 0 || ref_req != 0 || ref_mrr_req); i++)
            @(posedge clk);
        if (queue.count(0) + queue.count(1) > 0) begin
            foreach (queue.rd[i])
                if (queue.rd[i].valid)
                    $display("left: read %0d rank %0d bank %0d row %0d hit %0d ready %0d capped %0d", i,
                             queue.rd[i].rank, queue.rd[i].bank, queue.rd[i].row, queue.hit(queue.rd[i]),
                             queue.ready(0, i), queue.rd[i].capped);
            foreach (queue.wr[i])
                if (queue.wr[i].valid)
                    $display("left: write %0d rank %0d bank %0d row %0d hit %0d ready %0d capped %0d", i,
                             queue.wr[i].rank, queue.wr[i].bank, queue.wr[i].row, queue.hit(queue.wr[i]),
                             queue.ready(1, i), queue.wr[i].capped);
            fail("queue did not drain");
        end
        run(20);
    endtask

    // New timing values, applied once every interval has run out
    task automatic new_timing(logic [`KMC_TSET_W-1:0] set);
        run(600);
        if (!proto.quiet(2 * cycle)) fail("intervals still running before a timing change");
        set0 = set;
        @(posedge clk);
        proto.set_timing(set);
        proto.clear_history();
        run(2);
    endtask

    task automatic expect_issue_within(bit write, int rank, int bank, int row, int limit, string name,
                                       int wait_on = -1);
        int index = queue.insert(write, rank, bank, row, 0, cycle, wait_on);
        longint start = cycle;
        if (index < 0) begin
            fail({name, ": no free entry"});
            return;
        end
        while ((write ? queue.wr[index].valid : queue.rd[index].valid) && cycle - start < limit) @(posedge clk);
        if (write ? queue.wr[index].valid : queue.rd[index].valid)
            fail($sformatf("%s: not issued within %0d cycles", name, limit));
        else $display("%s: issued after %0d cycles", name, cycle - start);
        checks++;
    endtask

    initial begin
        int seed;
        longint count_before;
        logic [`KMC_TSET_W-1:0] random_set;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));

        // The random timing set is drawn before any traffic, because the
        // random calls made under traffic depend on the picks.
        random_set = make_set(12, 60);
        for (int r = 0; r < NR; r++) begin
            refpb_cycle[r] = -1;
            for (int b = 0; b < NBR; b++) begin
                pre_cycle[r][b] = -1;
                rd_cycle_bank[r][b] = -1;
            end
        end
        set0 = minimum_set();
        set1 = '0;
        next_reset = 1'b1;
        run(4);
        next_reset = 1'b0;
        run(4);

        // DR-1: back-to-back row hits at minimum timings
        fixed_bank = 5;
        rd_keep = 8;
        run(2000);
        quiet_traffic();
        $display("DR-1 read spacing in cycles: 2:%0d 3:%0d 4+:%0d", rd_gap_hist[2], rd_gap_hist[3],
                 rd_gap_hist[4] + rd_gap_hist[5] + rd_gap_hist[6] + rd_gap_hist[7]);
        if (rd_gap_hist[2] < 900 || rd_gap_hist[3] != 0) fail("row hits are not placed every other cycle");

        // ACT, PRE and column interleaving at minimum timings, random banks and rows
        count_before = col_commands;
        queue.rd_cap = 400;
        queue.wr_cap = 400;
        rd_percent = 60;
        wr_percent = 30;
        row_span = 2;
        run(10000);
        $display("minimum timings, random traffic: %0d column commands in 10000 cycles, %0d ACT",
                 col_commands - count_before, act_commands);
        quiet_traffic();

        // Random traffic with refresh, MR4 polls, urgency and backpressure at random timings
        new_timing(random_set);
        rd_percent = 45;
        wr_percent = 25;
        row_span = 4;
        urgent_percent = 10;
        ref_percent = 20;
        ref_urgent_percent = 30;
        mrr_percent = 5;
        idle_close = 16'd30;
        run(15000);
        ref_kind = `KMC_CMD_REFP2B;
        run(5000);
        ref_kind = `KMC_CMD_REFAB;
        run(5000);
        ref_kind = `KMC_CMD_REFPB;

        // Reset in mid-traffic, then a request in the first cycle after it
        next_reset = 1'b1;
        insert_after_reset = 1'b1;
        run(3);
        next_reset = 1'b0;
        run(50);
        $display("first ACT %0d cycles after reset", first_reset_act);
        if (first_reset_act != 2) fail("the request of the first cycle after reset was not activated at once");
        run(5000);
        quiet_traffic();

        // DR-4: one write among streaming reads, released by its age cap
        new_timing(minimum_set());
        idle_close = 16'd0;
        queue.rd_cap = 0;
        queue.wr_cap = 150;
        wm_high = 6'd20;
        wm_low = 6'd6;
        rd_keep = 24;
        bank_span = 16;
        run(200);
        expect_issue_within(1, 0, 9, 1, 150 + 60, "DR-4 write among streaming reads");

        // DR-4: a read that waits on a queued write turns the direction
        queue.wr_cap = 0;
        begin
            int write_index;
            write_index = queue.insert(1, 0, 10, 2, 0, cycle);
            run(2);
            expect_issue_within(0, 0, 10, 2, 80, "DR-4 read waiting on a write", write_index);
        end
        rd_keep = -1;
        quiet_traffic();

        // DR-4 mirror: one read among streaming writes, released by its age cap
        queue.rd_cap = 150;
        wr_keep = 26;
        run(200);
        expect_issue_within(0, 0, 11, 3, 150 + 60, "DR-4 read among streaming writes");
        queue.rd_cap = 0;
        wr_keep = -1;
        quiet_traffic();

        // DR-5: urgent per-bank refresh while row hits stream to its bank
        fixed_bank = 4;
        rd_keep = 16;
        run(300);
        urgent_limit = 60;
        count_before = urgent_grants;
        ref_req[0] <= 1'b1;
        ref_urgent[0] <= 1'b1;
        ref_type[0+:CMD_W] <= `KMC_CMD_REFPB;
        ref_bank[0+:4] <= 4'd4;
        ref_since[0] = cycle;
        run(100);
        if (urgent_grants == count_before) fail("DR-5 urgent refresh not granted");
        else $display("DR-5 urgent refresh under streaming hits granted after %0d cycles", worst_urgent);
        run(200);
        urgent_limit = 400;
        quiet_traffic();

        // Per-bank refresh followed by ACT to another bank of the rank
        begin
            logic [`KMC_TSET_W-1:0] set;
            set = minimum_set();
            set[`KMC_T_PBR2ACT] = 30;
            set[`KMC_T_RFCPB] = 60;
            set[`KMC_T_RRD] = 2;
            new_timing(set);
        end
        for (int round = 0; round < 20; round++) begin
            ref_req[0] <= 1'b1;
            ref_urgent[0] <= 1'b0;
            ref_type[0+:CMD_W] <= `KMC_CMD_REFPB;
            ref_bank[0+:4] <= 4'd0;
            ref_since[0] = cycle;
            @(posedge clk);
            while (ref_req[0]) @(posedge clk);
            for (int b = 1; b < 5; b++) void'(queue.insert(0, 0, b, round % 3, 0, cycle));
            run(60);
        end
        $display("per-bank refresh followed by ACT to another bank: %0d times", pbr_then_act);
        if (pbr_then_act < 20) fail("per-bank refresh then ACT case not reached");
        quiet_traffic();

        // DR-13: idle close after the last request of a bank, and pages kept open at zero
        new_timing(minimum_set());
        idle_close = 16'd25;
        pre_cycle[1][7] = -1;
        rd_cycle_bank[1][7] = -1;
        void'(queue.insert(0, 1, 7, 9, 0, cycle));
        run(80);
        if (pre_cycle[1][7] < 0) fail("DR-13 bank not closed by the idle timer");
        else begin
            longint idle;
            idle = pre_cycle[1][7] - rd_cycle_bank[1][7];
            $display("DR-13 idle close %0d cycles after the last read (setting 25)", idle);
            if (idle < 25 || idle > 29) fail("DR-13 idle close time is off");
        end
        idle_close = 16'd0;
        pre_cycle[1][6] = -1;
        void'(queue.insert(0, 1, 6, 9, 0, cycle));
        run(1000);
        if (pre_cycle[1][6] >= 0) fail("DR-13 page closed with idle close at zero");
        checks += 2;

        // MR4 polls under a continuous write stream, with write-to-read and
        // rank-to-rank spacing at the largest values the poll bound allows
        begin
            logic [`KMC_TSET_W-1:0] set;
            longint writes_before;
            set = minimum_set();
            set[`KMC_T_CCDL] = 40;
            set[`KMC_T_WTRS] = 40;
            set[`KMC_T_WTRL] = 40;
            set[`KMC_T_CCDR] = 40;
            new_timing(set);
            writes_before = placed[`KMC_CMD_WR];
            poll_bound_check = 1'b1;
            queue.rd_cap = 400;
            queue.wr_cap = 400;
            wm_high = 6'd4;
            wm_low = 6'd2;
            bank_span = NB;
            row_span = 1;
            wr_keep = 28;
            mrr_percent = 20;
            run(20000);
            row_span = 4;
            rd_percent = 20;
            wr_keep = 24;
            run(10000);
            rd_percent = 0;
            wr_keep = -1;
            quiet_traffic();
            poll_bound_check = 1'b0;
            queue.rd_cap = 0;
            queue.wr_cap = 0;
            wm_high = 6'd20;
            wm_low = 6'd6;
            $display("MR4 polls under a write stream: %0d checked, worst %0d cycles (bound %0d), %0d writes placed",
                     poll_checked, poll_worst, POLL_BOUND, placed[`KMC_CMD_WR] - writes_before);
            if (poll_checked < 50) fail("too few MR4 polls under the write stream");
            if (placed[`KMC_CMD_WR] - writes_before < 2000) fail("the write stream did not run");
        end

        // Traffic hold with queued requests: maintenance still served
        rd_percent = 30;
        wr_percent = 20;
        bank_span = NB;
        run(500);
        traffic_hold = 1'b1;
        rd_percent = 0;
        wr_percent = 0;
        queue.wait_limit = 1 << 30;
        maint_script_type = {`KMC_CMD_PREA, `KMC_CMD_PREA, `KMC_CMD_MRW, `KMC_CMD_MRR, `KMC_CMD_SRE, `KMC_CMD_SRE,
                             `KMC_CMD_SRX, `KMC_CMD_SRX, `KMC_CMD_PDE, `KMC_CMD_PDX, `KMC_CMD_REFAB,
                             `KMC_CMD_MRR};
        maint_script_rank = {0, 1, 0, 1, 0, 1, 0, 1, 1, 1, 0, 0};
        count_before = maint_done;
        run(1500);
        if (maint_done - count_before != 12) fail("maintenance script did not finish under traffic hold");
        traffic_hold = 1'b0;
        quiet_traffic();
        queue.wait_limit = 3000;

        // A string of MRWs beside urgent per-bank refresh of the same rank:
        // none goes between two refreshes, also in the cycle after a grant
        ref_kind = `KMC_CMD_REFPB;
        ref_percent = 1000;
        ref_urgent_percent = 100;
        maint_script_type = {};
        maint_script_rank = {};
        repeat (200) begin
            maint_script_type.push_back(`KMC_CMD_MRW);
            maint_script_rank.push_back(0);
        end
        count_before = maint_done;
        run(1000);
        ref_percent = 0;
        run(3000);
        if (maint_done - count_before != 200) fail("MRW string beside urgent refresh did not finish");
        if (maint_gap_seen == 0) fail("no MRW waited in the cycle after a refresh grant");
        $display("MRW string beside urgent refresh: %0d cycles waited on ref_due alone", maint_gap_seen);
        ref_urgent_percent = 0;
        quiet_traffic();

        // Writes that wait on an uncapped read with both caps at zero
        // Partial writes wait on their read-modify-write read, which kmc_cmdq
        // does not report in wr_wait_rd, and a scrub write-back is also capped
        // from its insert. Neither may hold the write direction once no write
        // is ready. Ten free entries are left beside the write stream. These
        // cases come last so that the random traffic above is not shifted.
        new_timing(minimum_set());
        bank_span = 16;
        row_span = 4;
        for (int scrub = 0; scrub < 2; scrub++) begin
            int read_index;
            int writes;
            string name;
            longint start;
            writes = scrub ? 1 : 10;
            name = scrub ? "capped write-back on a read" : "partial writes on their read";
            wr_keep = WRQ - 10;
            run(200);
            wr_keep = -1;
            read_index = queue.insert(0, 0, 12, 4, 0, cycle);
            for (int w = 0; w < writes; w++) begin
                int write_index;
                write_index = queue.insert(1, 0, 13 + w % 3, 5, 0, cycle, read_index, 1);
                if (write_index < 0) fail({name, ": no free write entry"});
                else if (scrub) queue.wr[write_index].capped = 1;
            end
            start = cycle;
            while (queue.count(0) + queue.count(1) > 0 && cycle - start < 400) @(posedge clk);
            if (queue.count(0) + queue.count(1) > 0) fail({name, ": queue not drained in 400 cycles"});
            else $display("%s: drained after %0d cycles", name, cycle - start);
            checks++;
            quiet_traffic();
        end

        // ER-4: a held read of open bank 3 leaves its slot without a column
        // command, as a forwarded read does, and a row hit to bank 7 takes
        // the slot in the same cycle while the tRCD of bank 7 still runs. The
        // lookup of the slot then holds the flags of bank 3, which allow a
        // read. A slot freed by a column pick is not enough, because the
        // column mask of that pick covers the first cycle of the new entry.
        begin
            logic [`KMC_TSET_W-1:0] set;
            int held_index;
            int open_index;
            longint start;
            set = minimum_set();
            set[`KMC_T_RCD] = 40;
            new_timing(set);
            void'(queue.insert(0, 0, 3, 1, 0, cycle));
            run(60);
            held_index = queue.insert(0, 0, 3, 1, 0, cycle, -1, 1);
            queue.rd[held_index].held = 1;
            run(4);
            open_index = queue.insert(0, 0, 7, 'h30, 0, cycle);
            start = cycle;
            while (!(queue.open[0][7] && queue.open_row[0][7] == 'h30) && cycle - start < 20) @(posedge clk);
            reuse_bank = 7;
            reuse_row = 'h30;
            reuse_slot = held_index;
            start = cycle;
            while ((reuse_slot >= 0 || reuse_watch >= 0) && cycle - start < 10) @(posedge clk);
            if (reuse_seen == 0) fail("ER-4: held slot not taken again in the cycle it was freed");
            else $display("ER-4: held read slot %0d taken by a row hit to bank 7 within tRCD of its ACT", held_index);
            while ((queue.rd[held_index].valid || queue.rd[open_index].valid) && cycle - start < 100) @(posedge clk);
            if (queue.rd[held_index].valid || queue.rd[open_index].valid) fail("ER-4: reads of bank 7 not issued");
            checks++;
            quiet_traffic();
        end

        // Capped reads beside a stream of capped writes to one bank, with no
        // refresh or MR4 poll, so the bound has no interference term. Both
        // queues press for the direction in almost every cycle, and only the
        // order of the capped entries lets the reads through within the bound.
        begin
            logic [`KMC_TSET_W-1:0] set;
            longint reads_before;
            longint wait_before;
            longint phase_wait;
            set = minimum_set();
            set[`KMC_T_CCDL] = 16;
            set[`KMC_T_WTRL] = 16;
            new_timing(set);
            reads_before = placed[`KMC_CMD_RD];
            wait_before = queue.capped_wait;
            queue.capped_wait = 0;
            queue.rd_cap = 100;
            queue.wr_cap = 100;
            wm_high = 6'd4;
            wm_low = 6'd2;
            fixed_bank = 5;
            wr_keep = 28;
            rd_percent = 10;
            run(20000);
            quiet_traffic();
            queue.rd_cap = 0;
            queue.wr_cap = 0;
            wm_high = 6'd20;
            wm_low = 6'd6;
            phase_wait = queue.capped_wait;
            if (wait_before > queue.capped_wait) queue.capped_wait = wait_before;
            $display("capped reads beside capped writes: %0d reads, longest wait after the cap %0d cycles (bound %0d)",
                     placed[`KMC_CMD_RD] - reads_before, phase_wait, (RDQ + WRQ) * entry_cycles(set));
            if (placed[`KMC_CMD_RD] - reads_before < 500) fail("too few reads beside the capped write stream");
            checks++;
        end

        // Page held by a hit that is not ready, both caps at zero
        // Bank 1 of rank 1 is open on row 80 in the direction of the first
        // queue. Two requests of that queue hit row 80 but wait, without
        // pressing, on a ready row hit of the other queue, as partial writes
        // wait on their read-modify-write read. The one ready request of the
        // first queue misses on row 81, and requests of the other queue wait
        // on four other banks. The direction stays, so the miss must close
        // the page before anything else can move.
        new_timing(minimum_set());
        wm_high = 6'd8;
        wm_low = 6'd2;
        for (int mirror = 0; mirror < 2; mirror++) begin
            bit write;
            int source_index;
            int miss_index;
            string name;
            longint start;
            longint miss_wait;
            longint acts_before;
            longint pres_before;
            write = mirror == 0;
            name = write ? "ready write miss beside partial writes" : "ready read miss beside waiting reads";
            void'(queue.insert(write, 1, 1, 80, 0, cycle));
            start = cycle;
            while (queue.count(write) > 0 && cycle - start < 100) @(posedge clk);
            run(4);
            if (!queue.open[1][1] || queue.open_row[1][1] != 80 || u_sched.dir_write != write)
                fail({name, ": bank 1 of rank 1 not open on row 80 in the direction of the case"});
            source_index = queue.insert(!write, 1, 1, 80, 0, cycle);
            for (int w = 0; w < 2; w++) void'(queue.insert(write, 1, 1, 80, 0, cycle, source_index, 1));
            miss_index = queue.insert(write, 1, 1, 81, 0, cycle);
            for (int b = 2; b < 6; b++) void'(queue.insert(!write, b / 4, b, 5 + b, 0, cycle));
            acts_before = placed[`KMC_CMD_ACT];
            pres_before = placed[`KMC_CMD_PRE];
            start = cycle;
            while ((write ? queue.wr[miss_index].valid : queue.rd[miss_index].valid) && cycle - start < 150)
                @(posedge clk);
            miss_wait = cycle - start;
            while (queue.count(0) + queue.count(1) > 0 && cycle - start < 400) @(posedge clk);
            if (write ? queue.wr[miss_index].valid : queue.rd[miss_index].valid)
                fail($sformatf("%s: miss not placed within 150 cycles, %0d ACT and %0d PRE meanwhile", name,
                               placed[`KMC_CMD_ACT] - acts_before, placed[`KMC_CMD_PRE] - pres_before));
            else if (queue.count(0) + queue.count(1) > 0) fail({name, ": queue not drained in 400 cycles"});
            else $display("%s: miss placed after %0d cycles, drained after %0d", name, miss_wait, cycle - start);
            checks++;
            quiet_traffic();
        end
        wm_high = 6'd20;
        wm_low = 6'd6;

        $display("commands placed: ACT %0d RD %0d WR %0d PRE %0d PREA %0d REFAB %0d REFPB %0d REFP2B %0d MRR %0d",
                 placed[`KMC_CMD_ACT], placed[`KMC_CMD_RD], placed[`KMC_CMD_WR], placed[`KMC_CMD_PRE],
                 placed[`KMC_CMD_PREA], placed[`KMC_CMD_REFAB], placed[`KMC_CMD_REFPB], placed[`KMC_CMD_REFP2B],
                 placed[`KMC_CMD_MRR]);
        $display("entries issued %0d, longest wait %0d cycles, refresh grants %0d (urgent %0d), MR4 polls %0d",
                 queue.issued, queue.oldest_wait, ref_grants, urgent_grants, mrr_grants);
        $display("longest wait after the cap %0d cycles, least margin to its bound %0d cycles", queue.capped_wait,
                 queue.capped_margin);
        finish_test(checks != 0 && queue.issued != 0);
    end

endmodule
