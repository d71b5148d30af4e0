`timescale 1ns / 1ps
`include "kmc_defs.vh"
`include "kmc_proto_ref.svh"
`include "kmc_pick_rules.svh"

module tb_kmc_bank;

`include "kmc_bank_tb_base.svh"

    // DUT
    logic [`KMC_TSET_W-1:0] set0, set1;
    logic swap_req = 1'b0;

`include "kmc_bank_pick_inputs.svh"

`include "kmc_bank_outputs.svh"

    kmc_bank dut (
        .timing_set0(set0),
        .timing_set1(set1),
        .*
    );

    // RESULTS
    kmc_proto_ref proto = new();
    kmc_pick_rules rules = new();
    longint pessimistic = 0;
    longint flag_checks = 0;
    longint swaps = 0;
    longint swap_held = 0;  // cycles a swap waited for an open bank

    // TIMING SETS
    `include "kmc_timing_set.svh"

    // Bank sets also carry the write and read latencies
    function automatic logic [`KMC_TSET_W-1:0] bank_set(int short_max, int long_max);
        logic [`KMC_TSET_W-1:0] set = make_set(short_max, long_max);
        set[`KMC_T_WL] = 8'd4;
        set[`KMC_T_RL] = 8'd6;
        return set;
    endfunction

    // RANDOM PICKS WHERE FLAGS AND MASKS ALLOW
    int weight[16];
    int row_percent = 70;
    int col_percent = 70;
    bit stimulus = 1'b0;
    bit next_reset = 1'b0;
    int lcol_seq = 0;
    logic [ROW_W-1:0] tb_row[NR][NBR];

    always @(posedge clk) begin
        int kinds[$];
        int targets_r[$], targets_b[$];
        int total, pick, kind, r, b;
        bit do_row, do_col;
        int row_kind, row_r, row_b, col_r, col_b;
        bit col_wr;

        rst_n <= !next_reset;
        rules.set_flags(act_ok, pre_ok, rd_ok, wr_ok, refpb_ok, prea_ok, refab_ok, mrw_ok, mrr_ok, pde_ok, pdx_ok,
                        sre_ok, srx_ok);
        rules.set_picks(row_cmd_valid, row_cmd_type, row_cmd_rank, row_cmd_bank, col_cmd_valid, col_cmd_rank, col_cmd_bank);
        kinds.delete();
        targets_r.delete();
        targets_b.delete();
        do_row = 0;
        do_col = 0;
        if (stimulus && !next_reset) begin
            // Row pick: pick a command type by weight among the legal ones
            total = 0;
            for (kind = `KMC_CMD_ACT; kind <= `KMC_CMD_MRR; kind++) begin
                if (kind == `KMC_CMD_RD || kind == `KMC_CMD_WR) continue;
                for (r = 0; r < NR; r++)
                    for (b = 0; b < NBR; b++) begin
                        if (kmc_pick_rules::rankwide(kind) && b != 0) continue;
                        if (rules.row_allowed(kind, r, b)) begin
                            kinds.push_back(kind);
                            targets_r.push_back(r);
                            targets_b.push_back(b);
                            total += weight[kind];
                        end
                    end
            end
            if (total > 0 && $urandom_range(0, 99) < row_percent) begin
                pick = $urandom_range(0, total - 1);
                foreach (kinds[i]) begin
                    if (pick < weight[kinds[i]]) begin
                        do_row = 1;
                        row_kind = kinds[i];
                        row_r = targets_r[i];
                        row_b = targets_b[i];
                        break;
                    end
                    pick -= weight[kinds[i]];
                end
            end

            // Column pick
            kinds.delete();
            targets_r.delete();
            targets_b.delete();
            for (r = 0; r < NR; r++)
                for (b = 0; b < NBR; b++)
                    for (kind = `KMC_CMD_RD; kind <= `KMC_CMD_WR; kind++)
                        if (rules.col_allowed(kind, r, b) &&
                            (!do_row || kmc_pick_rules::pairable(row_kind, row_r, row_b, r, b))) begin
                            kinds.push_back(kind);
                            targets_r.push_back(r);
                            targets_b.push_back(b);
                        end
            if (kinds.size() > 0 && $urandom_range(0, 99) < col_percent) begin
                pick = $urandom_range(0, kinds.size() - 1);
                do_col = 1;
                col_wr = kinds[pick] == `KMC_CMD_WR;
                col_r = targets_r[pick];
                col_b = targets_b[pick];
            end
        end

        row_cmd_valid <= do_row;
        col_cmd_valid <= do_col;
        if (do_row) begin
            row_cmd_type <= row_kind;
            row_cmd_rank <= row_r;
            row_cmd_bank <= (row_kind == `KMC_CMD_REFP2B) ? row_b & 7 : row_b;
            row_cmd_row <= (row_kind == `KMC_CMD_ACT) ? ROW_W'($urandom_range(0, 7) * 4099) : '0;
            row_cmd_mra <= $urandom;
            row_cmd_mrd <= $urandom;
            row_cmd_ctag <= {row_r[0], 1'b0};
        end
        if (do_col) begin
            col_cmd_write <= col_wr;
            col_cmd_rank <= col_r;
            col_cmd_bank <= col_b;
            col_cmd_lcol <= lcol_seq[4:0];
            col_cmd_ctag <= $urandom;
            lcol_seq++;
        end
    end

    // MONITOR
    logic exp_row_valid = 0, exp_col_valid = 0;
    logic [CMD_W-1:0] exp_row_type;
    logic [`KMC_RANK_W-1:0] exp_row_rank, exp_col_rank;
    logic [`KMC_BANK_W-1:0] exp_row_bank, exp_col_bank;
    logic [ROW_W-1:0] exp_row_row;
    logic [`KMC_MRA_W-1:0] exp_row_mra;
    logic [`KMC_MRD_W-1:0] exp_row_mrd;
    logic [`KMC_CTAG_W-1:0] exp_row_ctag, exp_col_ctag;
    logic exp_col_write;
    logic [`KMC_LCOL_W-1:0] exp_col_lcol;
    bit first_after_reset = 0;
    longint first_after_reset_placed = 0;
    logic [`KMC_TSET_W-1:0] set_in_force;

    always @(posedge clk) begin
        string reason;
        int kind, r, b;
        longint tick;

        if (!rst_n) begin
            proto.reset();
            set_in_force = timing_sel ? set1 : set0;
            proto.set_timing(set0);
            for (r = 0; r < NR; r++) for (b = 0; b < NBR; b++) tb_row[r][b] = '0;
            first_after_reset = 1;
        end else begin
            // Slots against the picks placed in the previous cycle
            if (phy_cmd_valid !== {exp_col_valid, exp_row_valid})
                fail($sformatf("slot valid %b, expected %b", phy_cmd_valid, {exp_col_valid, exp_row_valid}));
            if (exp_row_valid && (phy_cmd_type[0+:CMD_W] != exp_row_type || phy_cmd_rank[0] != exp_row_rank ||
                                  phy_cmd_bank[0+:4] != exp_row_bank || phy_cmd_row[0+:ROW_W] != exp_row_row ||
                                  phy_cmd_mra[0+:8] != exp_row_mra || phy_cmd_mrd[0+:8] != exp_row_mrd))
                fail("slot 0 fields differ from the pick");
            if (exp_col_valid && (phy_cmd_type[CMD_W+:CMD_W] != (exp_col_write ? `KMC_CMD_WR : `KMC_CMD_RD) ||
                                  phy_cmd_rank[1] != exp_col_rank || phy_cmd_bank[4+:4] != exp_col_bank ||
                                  phy_cmd_col[5+:5] != exp_col_lcol))
                fail("slot 1 fields differ from the pick");
            if (rd_issue_valid !== ((exp_col_valid && !exp_col_write) || (exp_row_valid && exp_row_type == `KMC_CMD_MRR)))
                fail("rd_issue_valid");
            if (rd_issue_valid && rd_issue_mrr !== (exp_row_valid && exp_row_type == `KMC_CMD_MRR)) fail("rd_issue_mrr");
            if (rd_issue_valid && rd_issue_ctag !== (rd_issue_mrr ? exp_row_ctag : exp_col_ctag)) fail("rd_issue_ctag");
            if (wr_issue_valid !== (exp_col_valid && exp_col_write)) fail("wr_issue_valid");
            if (wr_issue_valid && wr_issue_slot !== exp_col_ctag[4:0]) fail("wr_issue_slot");
            if (ev_ref !== (exp_row_valid && exp_row_type inside {`KMC_CMD_REFAB, `KMC_CMD_REFPB, `KMC_CMD_REFP2B}))
                fail("ev_ref");
            checks += 8;

            // Every placed command against the protocol reference
            for (int slot = 0; slot < 2; slot++) begin
                if (!phy_cmd_valid[slot]) continue;
                kind = phy_cmd_type[slot*CMD_W+:CMD_W];
                r = phy_cmd_rank[slot];
                b = phy_cmd_bank[slot*4+:4];
                tick = 2 * cycle + slot;
                if (slot == 0 && kind == `KMC_CMD_ACT && phy_cmd_valid[1]) fail("ACT shares its cycle");
                if ((slot == 1) != (kind inside {`KMC_CMD_RD, `KMC_CMD_WR})) fail("command in the wrong slot");
                reason = proto.check(kind, r, b, tick);
                if (reason != "") fail($sformatf("illegal command %0d rank %0d bank %0d: %s", kind, r, b, reason));
                proto.apply(kind, r, b, tick);
                if (kind == `KMC_CMD_ACT) tb_row[r][b] = phy_cmd_row[0+:ROW_W];
                placed[kind]++;
                checks++;
                if (first_after_reset) first_after_reset_placed++;
            end
            if (phy_cmd_valid != 0) first_after_reset = 0;

            // Bank state
            for (r = 0; r < NR; r++)
                for (b = 0; b < NBR; b++) begin
                    if (bank_open[r*NBR+b] !== proto.open[r][b]) fail($sformatf("bank_open %0d/%0d", r, b));
                    if (proto.open[r][b] && bank_row[(r*NBR+b)*ROW_W+:ROW_W] !== tb_row[r][b])
                        fail($sformatf("bank_row %0d/%0d", r, b));
                end
            for (r = 0; r < NR; r++) begin
                if (rank_pd[r] !== proto.pd[r]) fail($sformatf("rank_pd %0d", r));
                if (rank_sr[r] !== proto.sr[r]) fail($sformatf("rank_sr %0d", r));
            end

            // Swap: every bank closed, every interval of the old set run out,
            // and every relation from the commands so far met under the new set
            if (swap_req && bank_open != '0) swap_held++;
            if (swap_done) begin
                swaps++;
                if (!proto.quiet(2 * cycle)) fail("timing set swapped with an interval still running");
                for (r = 0; r < NR; r++)
                    for (b = 0; b < NBR; b++)
                        if (proto.open[r][b]) fail($sformatf("timing set swapped with bank %0d/%0d open", r, b));
                if (timing_active !== (timing_sel ? set1 : set0)) fail("timing_active is not the selected set");
                proto.set_timing(timing_sel ? set1 : set0);
                if (!proto.quiet(2 * cycle)) fail("timing set swapped before the new set's intervals were met");
                checks += 3;
            end

            // Flags are exact for a command placed in the cycle after next
            rules.set_flags(act_ok, pre_ok, rd_ok, wr_ok, refpb_ok, prea_ok, refab_ok, mrw_ok, mrr_ok, pde_ok, pdx_ok,
                            sre_ok, srx_ok);
            for (r = 0; r < NR; r++) begin
                for (kind = `KMC_CMD_ACT; kind <= `KMC_CMD_MRR; kind++) begin
                    if (kind == `KMC_CMD_REFP2B) continue;
                    for (b = 0; b < NBR; b++) begin
                        bit flagged, legal;
                        int slot;
                        slot = (kind == `KMC_CMD_RD || kind == `KMC_CMD_WR) ? 1 : 0;
                        if (kmc_pick_rules::rankwide(kind) && b != 0) continue;
                        flagged = rules.flag(kind, r, b);
                        legal = proto.check(kind, r, b, 2 * (cycle + 2) + slot) == "";
                        if (flagged && !legal)
                            fail($sformatf("flag for command %0d rank %0d bank %0d set but %s", kind, r, b,
                                           proto.check(kind, r, b, 2 * (cycle + 2) + slot)));
                        if (!flagged && legal) pessimistic++;
                        flag_checks++;
                    end
                end
            end
        end

        exp_row_valid <= rst_n && row_cmd_valid;
        exp_row_type <= row_cmd_type;
        exp_row_rank <= row_cmd_rank;
        exp_row_bank <= row_cmd_bank;
        exp_row_row <= row_cmd_row;
        exp_row_mra <= row_cmd_mra;
        exp_row_mrd <= row_cmd_mrd;
        exp_row_ctag <= row_cmd_ctag;
        exp_col_valid <= rst_n && col_cmd_valid;
        exp_col_write <= col_cmd_write;
        exp_col_rank <= col_cmd_rank;
        exp_col_bank <= col_cmd_bank;
        exp_col_lcol <= col_cmd_lcol;
        exp_col_ctag <= col_cmd_ctag;
        cycle <= cycle + 1;
    end

    // SEQUENCE
    task automatic run(int cycles);
        repeat (cycles) @(posedge clk);
    endtask

    // The request is raised under traffic and held with banks left open,
    // then only PRE and PREA are picked until every bank is closed.
    task automatic swap_sets(int busy_cycles);
        longint swaps_before = swaps;
        int saved_col_percent = col_percent;
        swap_req = 1'b1;
        run(busy_cycles);
        stimulus = 1'b0;
        run(100);
        foreach (weight[k]) weight[k] = 0;
        weight[`KMC_CMD_PRE] = 1;
        weight[`KMC_CMD_PREA] = 1;
        col_percent = 0;
        stimulus = 1'b1;
        for (int i = 0; i < 5000 && bank_open != '0; i++) @(posedge clk);
        stimulus = 1'b0;
        for (int i = 0; i < 5000 && swaps == swaps_before; i++) @(posedge clk);
        if (swaps == swaps_before) fail("swap never happened");
        swap_req = 1'b0;
        default_weights();
        col_percent = saved_col_percent;
        stimulus = 1'b1;
    endtask

    task automatic default_weights();
        foreach (weight[k]) weight[k] = 0;
        weight[`KMC_CMD_ACT] = 30;
        weight[`KMC_CMD_PRE] = 15;
        weight[`KMC_CMD_PREA] = 2;
        weight[`KMC_CMD_REFAB] = 2;
        weight[`KMC_CMD_REFPB] = 3;
        weight[`KMC_CMD_REFP2B] = 3;
        weight[`KMC_CMD_PDE] = 1;
        weight[`KMC_CMD_PDX] = 30;
        weight[`KMC_CMD_SRE] = 1;
        weight[`KMC_CMD_SRX] = 30;
        weight[`KMC_CMD_MRW] = 2;
        weight[`KMC_CMD_MRR] = 3;
    endtask

    initial begin
        int seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        default_weights();
        set0 = bank_set(6, 12);
        set1 = bank_set(40, 300);
        next_reset = 1'b1;
        run(4);
        next_reset = 1'b0;
        stimulus = 1'b1;

        // Minimum timings, busy then sparse
        run(20000);
        row_percent = 30;
        col_percent = 30;
        run(5000);
        row_percent = 90;
        col_percent = 90;

        // Reset in mid-traffic, with a pick ready in the first cycle after it
        next_reset = 1'b1;
        run(3);
        next_reset = 1'b0;
        run(3000);

        // Swap to random timings under traffic, run, and swap back
        swap_sets(200);
        if (timing_sel !== 1'b1) fail("timing_sel did not move to set 1");
        run(30000);
        set0 = bank_set(10, 40);
        swap_sets(200);
        if (timing_sel !== 1'b0) fail("timing_sel did not move back to set 0");
        run(20000);

        stimulus = 1'b0;
        run(10);

        $display("commands placed: ACT %0d RD %0d WR %0d PRE %0d PREA %0d REFAB %0d REFPB %0d REFP2B %0d",
                 placed[`KMC_CMD_ACT], placed[`KMC_CMD_RD], placed[`KMC_CMD_WR], placed[`KMC_CMD_PRE],
                 placed[`KMC_CMD_PREA], placed[`KMC_CMD_REFAB], placed[`KMC_CMD_REFPB], placed[`KMC_CMD_REFP2B]);
        $display("                 PDE %0d PDX %0d SRE %0d SRX %0d MRW %0d MRR %0d",
                 placed[`KMC_CMD_PDE], placed[`KMC_CMD_PDX], placed[`KMC_CMD_SRE], placed[`KMC_CMD_SRX],
                 placed[`KMC_CMD_MRW], placed[`KMC_CMD_MRR]);
        $display("flag checks %0d, flags clear where the reference allows: %0d", flag_checks, pessimistic);
        $display("swaps %0d, cycles a swap waited for an open bank %0d, checks %0d", swaps, swap_held, checks);
        if (swap_held == 0) fail("no swap waited for an open bank");
        if (first_after_reset_placed == 0) fail("nothing placed in the first cycle after reset");
        for (int k = `KMC_CMD_ACT; k <= `KMC_CMD_MRR; k++)
            if (placed[k] == 0) fail($sformatf("command %0d never placed", k));
        if (pessimistic != 0) fail("flags are pessimistic");
        finish_test(checks != 0);
    end

endmodule
