`include "kmc_defs.vh"

module kmc_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic swap_req,
    input logic swap_done,
    input logic timing_sel,
    input logic row_cmd_valid,
    input logic [`KMC_CMD_W-1:0] row_cmd_type,
    input logic [`KMC_RANK_W-1:0] row_cmd_rank,
    input logic [`KMC_BANK_W-1:0] row_cmd_bank,
    input logic col_cmd_valid,
    input logic col_cmd_write,
    input logic [`KMC_RANK_W-1:0] col_cmd_rank,
    input logic [`KMC_BANK_W-1:0] col_cmd_bank,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] act_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] refpb_ok,
    input logic [`KMC_RANKS-1:0] prea_ok,
    input logic [`KMC_RANKS-1:0] refab_ok,
    input logic [`KMC_RANKS-1:0] mrw_ok,
    input logic [`KMC_RANKS-1:0] mrr_ok,
    input logic [`KMC_RANKS-1:0] pde_ok,
    input logic [`KMC_RANKS-1:0] pdx_ok,
    input logic [`KMC_RANKS-1:0] sre_ok,
    input logic [`KMC_RANKS-1:0] srx_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input logic rd_issue_valid,
    input logic rd_issue_mrr,
    input logic wr_issue_valid,
    input logic [`KMC_SLOTS-1:0] phy_cmd_valid,
    input logic [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    input logic [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    input logic [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank,
    // Only the precharge and activate fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`KMC_TSET_W-1:0] timing_active
    /* verilator lint_on UNUSEDSIGNAL */
);

    localparam NB = `KMC_RANKS * `KMC_BANKS;
    localparam BANK_W = `KMC_BANK_W;

`include "kmc_bank_pick_flags.svh"

    logic prev_swap_req, prev_swap_done, prev_timing_sel, prev_valid;

    always_ff @(posedge clk) begin
        prev_swap_req <= swap_req;
        prev_swap_done <= swap_done;
        prev_timing_sel <= timing_sel;
        prev_valid <= rst_n;
    end

    // COMMAND CLASSES
    function automatic logic rankwide(input logic [`KMC_CMD_W-1:0] kind);
        return kind inside {`KMC_CMD_PREA, `KMC_CMD_REFAB, `KMC_CMD_PDE, `KMC_CMD_PDX, `KMC_CMD_SRE,
                            `KMC_CMD_SRX, `KMC_CMD_MRW, `KMC_CMD_MRR};
    endfunction

    function automatic logic actref(input logic [`KMC_CMD_W-1:0] kind);
        return kind inside {`KMC_CMD_ACT, `KMC_CMD_REFPB, `KMC_CMD_REFP2B};
    endfunction

    // Banks a row command names: one, a pair, or none for rank-wide ones.
    function automatic logic covers(input logic [`KMC_CMD_W-1:0] kind, input logic [BANK_W-1:0] named,
                                    input logic [BANK_W-1:0] bank);
        if (kind == `KMC_CMD_REFP2B) return named[BANK_W-2:0] == bank[BANK_W-2:0];
        return kind inside {`KMC_CMD_ACT, `KMC_CMD_PRE, `KMC_CMD_REFPB} && named == bank;
    endfunction

    // MASK RULE AGAINST THE PICKS PLACED IN THE PREVIOUS CYCLE
    wire row_same_rank = prev_row_valid && prev_row_rank == row_cmd_rank;
    wire col_same_rank = prev_col_valid && prev_col_rank == row_cmd_rank;
    wire row_clash = row_same_rank && (rankwide(prev_row_type) || rankwide(row_cmd_type) ||
        (actref(prev_row_type) && actref(row_cmd_type)) ||
        covers(prev_row_type, prev_row_bank, row_cmd_bank) || covers(row_cmd_type, row_cmd_bank, prev_row_bank));
    wire col_clash_row = col_same_rank && (rankwide(row_cmd_type) || covers(row_cmd_type, row_cmd_bank, prev_col_bank));
    wire mrr_after_column = row_cmd_type == `KMC_CMD_MRR &&
        (prev_col_valid || (prev_row_valid && prev_row_type == `KMC_CMD_MRR));
    wire column_after_column = prev_col_valid ||
        (prev_row_valid && prev_row_type == `KMC_CMD_MRR);
    wire column_after_row = prev_row_valid && prev_row_rank == col_cmd_rank &&
        (rankwide(prev_row_type) || covers(prev_row_type, prev_row_bank, col_cmd_bank));

    // PLACES AT THE PHY
    // Row commands take slot 0 and column commands slot 1, so slot 0 moves
    // the places before slot 1 reads them. Ages count cycles since a
    // command reached slot 0, which are two ticks each.
    localparam NR = `KMC_RANKS;
    localparam AGE_W = 8;
    localparam logic [AGE_W-1:0] AGE_MAX = '1;

    wire [`KMC_CMD_W-1:0] row_kind = phy_cmd_type[0+:`KMC_CMD_W];
    wire [`KMC_RANK_W-1:0] row_rank = phy_cmd_rank[0+:`KMC_RANK_W];
    wire [BANK_W-1:0] row_bank = phy_cmd_bank[0+:BANK_W];
    wire [`KMC_CMD_W-1:0] col_kind = phy_cmd_type[`KMC_CMD_W+:`KMC_CMD_W];
    wire [`KMC_RANK_W-1:0] col_rank = phy_cmd_rank[`KMC_RANK_W+:`KMC_RANK_W];
    wire [BANK_W-1:0] col_bank = phy_cmd_bank[BANK_W+:BANK_W];
    wire row_here = phy_cmd_valid[0];
    wire col_here = phy_cmd_valid[1];
    wire [`KMC_RANK_W+BANK_W-1:0] row_target = {row_rank, row_bank};
    wire [`KMC_RANK_W+BANK_W-1:0] col_target = {col_rank, col_bank};

    logic [NB-1:0] open_reg, open_mid;
    logic [NR-1:0] power_down_reg, power_down_mid, self_refresh_reg, self_refresh_mid;
    logic [NB-1:0][AGE_W-1:0] pre_age_reg, pre_age_next;
    logic [NR-1:0][AGE_W-1:0] pre_rank_age_reg, prea_age_reg, act_rank_age_reg;
    logic [NR-1:0][AGE_W-1:0] pre_rank_age_next, prea_age_next, act_rank_age_next;

    function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
        return (age == AGE_MAX) ? age : age + 1'b1;
    endfunction

    // Ticks since a command of the given age, against a timing field
    function automatic logic waited(input logic [AGE_W-1:0] age, input logic [7:0] need);
        return {age, 1'b0} >= {1'b0, need};
    endfunction

    always_comb begin
        for (int i = 0; i < NB; i++) begin
            logic bank_named, rank_named;
            bank_named = row_here && int'(row_target) == i;
            rank_named = row_here && int'(row_rank) == i / `KMC_BANKS;
            open_mid[i] = open_reg[i];
            if (bank_named && row_kind == `KMC_CMD_ACT) open_mid[i] = 1'b1;
            if (bank_named && row_kind == `KMC_CMD_PRE) open_mid[i] = 1'b0;
            if (rank_named && row_kind == `KMC_CMD_PREA) open_mid[i] = 1'b0;
            pre_age_next[i] = (bank_named && row_kind == `KMC_CMD_PRE) ?
                AGE_W'(1) : older(swap_done ? AGE_MAX : pre_age_reg[i]);
        end
        for (int r = 0; r < NR; r++) begin
            logic named;
            named = row_here && int'(row_rank) == r;
            power_down_mid[r] = (named && row_kind == `KMC_CMD_PDE) ||
                (power_down_reg[r] && !(named && row_kind == `KMC_CMD_PDX));
            self_refresh_mid[r] = (named && row_kind == `KMC_CMD_SRE) ||
                (self_refresh_reg[r] && !(named && row_kind == `KMC_CMD_SRX));
            pre_rank_age_next[r] = (named && row_kind == `KMC_CMD_PRE) ?
                AGE_W'(1) : older(swap_done ? AGE_MAX : pre_rank_age_reg[r]);
            prea_age_next[r] = (named && row_kind == `KMC_CMD_PREA) ?
                AGE_W'(1) : older(swap_done ? AGE_MAX : prea_age_reg[r]);
            act_rank_age_next[r] = (named && row_kind == `KMC_CMD_ACT) ?
                AGE_W'(1) : older(swap_done ? AGE_MAX : act_rank_age_reg[r]);
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= '0;
            power_down_reg <= '0;
            self_refresh_reg <= '0;
            pre_age_reg <= {NB{AGE_MAX}};
            pre_rank_age_reg <= {NR{AGE_MAX}};
            prea_age_reg <= {NR{AGE_MAX}};
            act_rank_age_reg <= {NR{AGE_MAX}};
        end else begin
            open_reg <= open_mid;
            power_down_reg <= power_down_mid;
            self_refresh_reg <= self_refresh_mid;
            pre_age_reg <= pre_age_next;
            pre_rank_age_reg <= pre_rank_age_next;
            prea_age_reg <= prea_age_next;
            act_rank_age_reg <= act_rank_age_next;
        end
    end

    // STATE AND REFRESH RULES
    // A swap waits for every interval of the old set to run out, so the
    // ages are forgotten in the cycle it lands, as in the net.
    wire row_refab = row_here && row_kind == `KMC_CMD_REFAB;
    wire row_refbank = row_here && (row_kind == `KMC_CMD_REFPB || row_kind == `KMC_CMD_REFP2B);
    wire [`KMC_RANK_W+BANK_W-1:0] pair_target = {row_rank, ~row_bank[BANK_W-1], row_bank[BANK_W-2:0]};
    wire [AGE_W-1:0] pre_target_age = swap_done ? AGE_MAX : pre_age_reg[row_target];
    wire [AGE_W-1:0] pre_pair_age = swap_done ? AGE_MAX : pre_age_reg[pair_target];
    wire [AGE_W-1:0] pre_rank_age = swap_done ? AGE_MAX : pre_rank_age_reg[row_rank];
    wire [AGE_W-1:0] prea_age = swap_done ? AGE_MAX : prea_age_reg[row_rank];
    wire [AGE_W-1:0] act_rank_age = swap_done ? AGE_MAX : act_rank_age_reg[row_rank];

    wire col_to_open = !(col_here && col_kind inside {`KMC_CMD_RD, `KMC_CMD_WR}) || open_mid[col_target];
    wire pre_to_open = !(row_here && row_kind == `KMC_CMD_PRE) || open_reg[row_target];
    wire power_down_exit_only = (!row_here || (power_down_reg[row_rank] == (row_kind == `KMC_CMD_PDX))) &&
        (!col_here || !power_down_mid[col_rank]);
    wire self_refresh_exit_only = (!row_here || (self_refresh_reg[row_rank] == (row_kind == `KMC_CMD_SRX))) &&
        (!col_here || !self_refresh_mid[col_rank]);
    wire refresh_rppb_met = (!row_refab || waited(pre_rank_age, timing_active[`KMC_T_RPPB])) &&
        (!row_refbank || waited(pre_target_age, timing_active[`KMC_T_RPPB])) &&
        (!(row_here && row_kind == `KMC_CMD_REFP2B) || waited(pre_pair_age, timing_active[`KMC_T_RPPB]));
    wire refresh_rpab_met = !(row_refab || row_refbank) || waited(prea_age, timing_active[`KMC_T_RPAB]);
    wire refresh_rrd_met = !row_refbank || waited(act_rank_age, timing_active[`KMC_T_RRD]);

    // PROPERTIES
    wire row_pick_legal = !row_cmd_valid || (row_flag && !row_clash && !col_clash_row && !mrr_after_column);
    wire col_pick_legal = !col_cmd_valid || (col_flag && !column_after_column && !column_after_row);
    wire pair_legal = !(row_cmd_valid && col_cmd_valid) ||
        (row_cmd_type != `KMC_CMD_ACT && row_cmd_type != `KMC_CMD_MRR &&
         !(row_cmd_rank == col_cmd_rank && (rankwide(row_cmd_type) || covers(row_cmd_type, row_cmd_bank, col_cmd_bank))));
    wire one_read_issue = !(rd_issue_valid && rd_issue_mrr && phy_cmd_valid[1] &&
        phy_cmd_type[`KMC_CMD_W+:`KMC_CMD_W] == `KMC_CMD_RD);
    wire slots_typed = (!phy_cmd_valid[1] || phy_cmd_type[`KMC_CMD_W+:`KMC_CMD_W] inside {`KMC_CMD_RD, `KMC_CMD_WR}) &&
        (!phy_cmd_valid[0] || !(phy_cmd_type[0+:`KMC_CMD_W] inside {`KMC_CMD_NOP, `KMC_CMD_RD, `KMC_CMD_WR}));
    wire issue_matches = (wr_issue_valid == (phy_cmd_valid[1] && phy_cmd_type[`KMC_CMD_W+:`KMC_CMD_W] == `KMC_CMD_WR));
    wire swap_pulse = !(prev_valid && prev_swap_done && swap_done);
    wire swap_flips = !prev_valid || (timing_sel == (prev_timing_sel ^ swap_done));
    wire swap_asked = !swap_done || !prev_valid || prev_swap_req;
    wire swap_quiet = !swap_done || !prev_valid || (!prev_row_valid && !prev_col_valid);
    wire open_consistent = !(|(act_ok & bank_open)) && !(|((pre_ok | rd_ok | wr_ok) & ~bank_open)) &&
        !(|(refpb_ok & bank_open));

    a_row_pick_legal: assert property (@(posedge clk) disable iff (!rst_n) row_pick_legal);
    a_col_pick_legal: assert property (@(posedge clk) disable iff (!rst_n) col_pick_legal);
    a_pair_legal: assert property (@(posedge clk) disable iff (!rst_n) pair_legal);
    a_one_read_issue: assert property (@(posedge clk) disable iff (!rst_n) one_read_issue);
    a_slots_typed: assert property (@(posedge clk) disable iff (!rst_n) slots_typed);
    a_issue_matches: assert property (@(posedge clk) disable iff (!rst_n) issue_matches);
    a_swap_pulse: assert property (@(posedge clk) disable iff (!rst_n) swap_pulse);
    a_swap_flips: assert property (@(posedge clk) disable iff (!rst_n) swap_flips);
    a_swap_asked: assert property (@(posedge clk) disable iff (!rst_n) swap_asked);
    a_swap_quiet: assert property (@(posedge clk) disable iff (!rst_n) swap_quiet);
    a_open_consistent: assert property (@(posedge clk) disable iff (!rst_n) open_consistent);
    a_col_to_open: assert property (@(posedge clk) disable iff (!rst_n) col_to_open);
    a_pre_to_open: assert property (@(posedge clk) disable iff (!rst_n) pre_to_open);
    a_power_down_exit_only: assert property (@(posedge clk) disable iff (!rst_n) power_down_exit_only);
    a_self_refresh_exit_only: assert property (@(posedge clk) disable iff (!rst_n) self_refresh_exit_only);
    a_refresh_rppb_met: assert property (@(posedge clk) disable iff (!rst_n) refresh_rppb_met);
    a_refresh_rpab_met: assert property (@(posedge clk) disable iff (!rst_n) refresh_rpab_met);
    a_refresh_rrd_met: assert property (@(posedge clk) disable iff (!rst_n) refresh_rrd_met);

    // Immediate form for formal
    always @(posedge clk) begin
        if (rst_n) begin
            f_row_pick_legal: assert (row_pick_legal);
            f_col_pick_legal: assert (col_pick_legal);
            f_pair_legal: assert (pair_legal);
            f_one_read_issue: assert (one_read_issue);
            f_slots_typed: assert (slots_typed);
            f_issue_matches: assert (issue_matches);
            f_swap_pulse: assert (swap_pulse);
            f_swap_flips: assert (swap_flips);
            f_swap_asked: assert (swap_asked);
            f_swap_quiet: assert (swap_quiet);
            f_open_consistent: assert (open_consistent);
            f_col_to_open: assert (col_to_open);
            f_pre_to_open: assert (pre_to_open);
            f_power_down_exit_only: assert (power_down_exit_only);
            f_self_refresh_exit_only: assert (self_refresh_exit_only);
            f_refresh_rppb_met: assert (refresh_rppb_met);
            f_refresh_rpab_met: assert (refresh_rpab_met);
            f_refresh_rrd_met: assert (refresh_rrd_met);
        end
    end

endmodule

bind kmc_bank kmc_bank_chk u_kmc_bank_chk (.*);
