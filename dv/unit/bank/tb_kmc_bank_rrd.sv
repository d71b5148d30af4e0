`timescale 1ns / 1ps
`include "kmc_defs.vh"
`include "kmc_proto_ref.svh"

module tb_kmc_bank_rrd;

`include "kmc_bank_tb_base.svh"

    localparam int WAIT_LIMIT = 2000;  // cycles for one case to reach the PHY

    // DUT
    logic [`KMC_TSET_W-1:0] set0 = '0;
    logic [`KMC_TSET_W-1:0] set1 = '0;

`include "kmc_bank_pick_inputs.svh"

`include "kmc_bank_outputs.svh"

    // The column pick and the row, MR and tag fields stay zero
    kmc_bank dut (
        .timing_set0(set0),
        .timing_set1(set1),
        .swap_req   (1'b0),
        .*
    );

    // RESULTS
    typedef struct {
        int     kind;
        int     rank;
        int     bank;
        longint tick;
    } command_t;

    kmc_proto_ref proto = new();
    int cases = 0;
    int rrd_bound = 0;  // cases where tRRD, not the one-cycle pick mask, set the refresh gap
    int odd_bound = 0;  // of those, cases with an odd tRRD

    // TIMING SET
    // Every interval but tRRD is zero, so only tRRD and the pick mask hold a command back.
    // tRC follows tRRD because the firmware must keep tRC >= tRRD.
    function automatic logic [`KMC_TSET_W-1:0] rrd_set(int rrd);
        logic [`KMC_TSET_W-1:0] set = '0;
        set[`KMC_T_RRD] = 8'(rrd);
        set[`KMC_T_RC] = 8'(rrd);
        set[`KMC_T_CCDS] = 8'd4;
        set[`KMC_T_CCDL] = 8'd4;
        set[`KMC_T_WL] = 8'd4;
        set[`KMC_T_RL] = 8'd6;
        return set;
    endfunction

    // PICKER
    // Wanted row commands are placed in order, each at the first edge where its ready flag
    // is set and the scheduler's one-cycle mask lets it through.
    command_t wanted[$];

    function automatic bit act_like(int kind);
        return kind inside {`KMC_CMD_ACT, `KMC_CMD_REFPB, `KMC_CMD_REFP2B};
    endfunction

    function automatic bit ready(command_t cmd);
        int index = cmd.rank * NBR + cmd.bank;
        case (cmd.kind)
            `KMC_CMD_ACT: return act_ok[index];
            `KMC_CMD_REFPB: return refpb_ok[index];
            `KMC_CMD_REFP2B: return refpb_ok[index] && refpb_ok[index+8];
            default: return 1'b0;
        endcase
    endfunction

    always @(posedge clk) begin
        bit go;
        go = 1'b0;
        if (rst_n && wanted.size() != 0)
            go = ready(wanted[0]) && !(row_cmd_valid && int'(row_cmd_rank) == wanted[0].rank &&
                                       act_like(int'(row_cmd_type)) && act_like(wanted[0].kind));
        row_cmd_valid <= go;
        if (go) begin
            row_cmd_type <= CMD_W'(wanted[0].kind);
            row_cmd_rank <= `KMC_RANK_W'(wanted[0].rank);
            row_cmd_bank <= `KMC_BANK_W'(wanted[0].bank);
            void'(wanted.pop_front());
        end
    end

    // MONITOR
    // A command's tick is twice the edge that samples it on the PHY, plus its slot.
    command_t seen[$];

    always @(posedge clk) begin
        command_t cmd;
        string reason;
        if (!rst_n) begin
            proto.reset();
            proto.set_timing(set0);
        end else begin
            for (int slot = 0; slot < 2; slot++) begin
                if (!phy_cmd_valid[slot]) continue;
                cmd.kind = int'(phy_cmd_type[slot*CMD_W+:CMD_W]);
                cmd.rank = int'(phy_cmd_rank[slot]);
                cmd.bank = int'(phy_cmd_bank[slot*4+:4]);
                cmd.tick = 2 * cycle + slot;
                reason = proto.check(cmd.kind, cmd.rank, cmd.bank, cmd.tick);
                if (reason != "")
                    fail($sformatf("illegal command %0d rank %0d bank %0d: %s", cmd.kind, cmd.rank, cmd.bank,
                                   reason));
                proto.apply(cmd.kind, cmd.rank, cmd.bank, cmd.tick);
                seen.push_back(cmd);
            end
        end
        cycle <= cycle + 1;
    end

    // CASES
    function automatic command_t row_command(int kind, int rank, int bank);
        command_t cmd;
        cmd.kind = kind;
        cmd.rank = rank;
        cmd.bank = bank;
        cmd.tick = 0;
        return cmd;
    endfunction

    // Earliest gap in ticks between two ACT-like commands to one rank. Both sit in slot 0, and
    // the second cannot be placed in the cycle right after the first.
    function automatic int same_rank_gap(int rrd);
        int slot0 = rrd + rrd % 2;
        return slot0 > 4 ? slot0 : 4;
    endfunction

    // Banks for one case: the ACTs go to banks outside the refreshed bank or pair.
    function automatic bit covers(int kind, int target, int bank);
        return kind == `KMC_CMD_REFP2B ? (bank & 7) == target : bank == target;
    endfunction

    task automatic run_case(int rrd, int kind, int acts, bit other_rank);
        command_t plan[$];
        int rank = $urandom_range(0, NR - 1);
        int refresh_rank = other_rank ? 1 - rank : rank;
        int target = $urandom_range(0, kind == `KMC_CMD_REFP2B ? 7 : NBR - 1);
        int banks[2];
        int waited;
        int gap;
        int expected;
        string name;
        string refresh = kind == `KMC_CMD_REFP2B ? "REFP2B" : "REFPB";

        for (int i = 0; i < acts; i++)
            do banks[i] = $urandom_range(0, NBR - 1);
            while ((!other_rank && covers(kind, target, banks[i])) || (i == 1 && banks[1] == banks[0]));
        name = $sformatf("tRRD %0d, ACT to rank %0d bank %0d%s, %s to rank %0d bank %0d", rrd, rank, banks[0],
                         acts > 1 ? $sformatf(" then bank %0d", banks[1]) : "", refresh, refresh_rank, target);

        // Fresh state under the new set
        set0 = rrd_set(rrd);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        if (timing_sel !== 1'b0 || timing_active !== set0) fail($sformatf("%s: set 0 not in force after reset", name));
        seen.delete();

        for (int i = 0; i < acts; i++) plan.push_back(row_command(`KMC_CMD_ACT, rank, banks[i]));
        plan.push_back(row_command(kind, refresh_rank, target));
        foreach (plan[i]) wanted.push_back(plan[i]);
        waited = 0;
        while (seen.size() < plan.size() && waited < WAIT_LIMIT) begin
            @(negedge clk);
            waited++;
        end
        if (seen.size() != plan.size()) begin
            fail($sformatf("%s: %0d of %0d commands reached the PHY within %0d cycles", name, seen.size(),
                           plan.size(), WAIT_LIMIT));
            wanted.delete();
            return;
        end
        foreach (plan[i])
            if (seen[i].kind != plan[i].kind || seen[i].rank != plan[i].rank || seen[i].bank != plan[i].bank)
                fail($sformatf("%s: command %0d on the PHY is %0d rank %0d bank %0d", name, i, seen[i].kind,
                               seen[i].rank, seen[i].bank));

        // ACT to ACT, then the last ACT to the refresh
        if (acts > 1) begin
            gap = int'(seen[1].tick - seen[0].tick);
            if (gap < rrd) fail($sformatf("%s: second ACT %0d ticks after the first", name, gap));
            else if (gap != same_rank_gap(rrd))
                fail($sformatf("%s: second ACT %0d ticks after the first, %0d expected", name, gap,
                               same_rank_gap(rrd)));
        end
        gap = int'(seen[acts].tick - seen[acts-1].tick);
        expected = other_rank ? 2 : same_rank_gap(rrd);
        if (!other_rank && gap < rrd)
            fail($sformatf("%s: refresh %0d ticks after the last ACT, below tRRD", name, gap));
        else if (gap != expected)
            fail($sformatf("%s: refresh %0d ticks after the last ACT, %0d expected", name, gap, expected));
        if (!other_rank && rrd > 4) begin
            rrd_bound++;
            if (rrd % 2 == 1) odd_bound++;
        end
        cases++;
        repeat (4) @(negedge clk);
    endtask

    initial begin
        int seed;
        int values[$];
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        for (int rrd = 0; rrd <= 16; rrd++) values.push_back(rrd);
        values = {values, 31, 40, 63, 255};

        foreach (values[i])
            for (int acts = 1; acts <= 2; acts++) begin
                run_case(values[i], `KMC_CMD_REFPB, acts, 1'b0);
                run_case(values[i], `KMC_CMD_REFP2B, acts, 1'b0);
            end

        // A REFPB to the other rank is not held by tRRD
        foreach (values[i]) begin
            run_case(values[i], `KMC_CMD_REFPB, 1, 1'b1);
            run_case(values[i], `KMC_CMD_REFP2B, 1, 1'b1);
        end

        $display("cases %0d, refresh gap set by tRRD in %0d (odd tRRD in %0d)", cases, rrd_bound, odd_bound);
        finish_test(cases != 0 && odd_bound != 0);
    end

endmodule
