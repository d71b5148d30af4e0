`include "kmc_defs.vh"

module kmc_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic traffic_hold,
    input logic [`KMC_RDQ_DEPTH-1:0] rdq_valid,
    input logic [`KMC_RDQ_DEPTH-1:0] rdq_ready,
    input logic [`KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank,
    input logic [`KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank,
    input logic [`KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row,
    input logic [`KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rdq_lcol,
    input logic [`KMC_RDQ_DEPTH-1:0] rdq_hit,
    input logic [`KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rdq_ctag,
    input logic [`KMC_WRQ_DEPTH-1:0] wrq_valid,
    input logic [`KMC_WRQ_DEPTH-1:0] wrq_ready,
    input logic [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank,
    input logic [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank,
    input logic [`KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row,
    input logic [`KMC_WRQ_DEPTH*`KMC_LCOL_W-1:0] wrq_lcol,
    input logic [`KMC_WRQ_DEPTH-1:0] wrq_hit,
    input logic [`KMC_RANKS-1:0] ref_req,
    input logic [`KMC_RANKS-1:0] ref_urgent,
    input logic [`KMC_RANKS-1:0] ref_due,
    input logic [`KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input logic [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,
    input logic [`KMC_RANKS-1:0] ref_grant,
    input logic ref_mrr_req,
    input logic [`KMC_RANK_W-1:0] ref_mrr_rank,
    input logic ref_mrr_grant,
    input logic maint_valid,
    input logic [`KMC_CMD_W-1:0] maint_type,
    input logic [`KMC_RANK_W-1:0] maint_rank,
    input logic [`KMC_BANK_W-1:0] maint_bank,
    input logic maint_ready,
    input logic row_cmd_valid,
    input logic [`KMC_CMD_W-1:0] row_cmd_type,
    input logic [`KMC_RANK_W-1:0] row_cmd_rank,
    input logic [`KMC_BANK_W-1:0] row_cmd_bank,
    input logic [`KMC_ROW_W-1:0] row_cmd_row,
    input logic [`KMC_CTAG_W-1:0] row_cmd_ctag,
    input logic col_cmd_valid,
    input logic col_cmd_write,
    input logic [`KMC_RANK_W-1:0] col_cmd_rank,
    input logic [`KMC_BANK_W-1:0] col_cmd_bank,
    input logic [`KMC_LCOL_W-1:0] col_cmd_lcol,
    input logic [`KMC_CTAG_W-1:0] col_cmd_ctag,
    input logic [`KMC_RDQ_IDX_W-1:0] col_cmd_index,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] act_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    input logic bypass_take,
    input logic [5:0] mrr_wait_reg
);

    localparam RDQ = `KMC_RDQ_DEPTH;
    localparam WRQ = `KMC_WRQ_DEPTH;
    localparam NR = `KMC_RANKS;
    localparam BANK_W = `KMC_BANK_W;
    localparam RANK_W = `KMC_RANK_W;
    localparam ROW_W = `KMC_ROW_W;
    localparam LCOL_W = `KMC_LCOL_W;
    localparam CTAG_W = `KMC_CTAG_W;
    localparam CMD_W = `KMC_CMD_W;

    // INPUTS OF THE PREVIOUS CYCLE
    logic prev_valid;
    logic prev_hold;
    logic [RDQ-1:0] rd_live_q, rd_hit_q;
    logic [RDQ*RANK_W-1:0] rd_rank_q;
    logic [RDQ*BANK_W-1:0] rd_bank_q;
    logic [RDQ*ROW_W-1:0] rd_row_q;
    logic [RDQ*LCOL_W-1:0] rd_lcol_q;
    logic [RDQ*CTAG_W-1:0] rd_ctag_q;
    logic [WRQ-1:0] wr_live_q, wr_hit_q;
    logic [WRQ*RANK_W-1:0] wr_rank_q;
    logic [WRQ*BANK_W-1:0] wr_bank_q;
    logic [WRQ*ROW_W-1:0] wr_row_q;
    logic [WRQ*LCOL_W-1:0] wr_lcol_q;
    logic [NR-1:0] ref_req_q, ref_urgent_q, ref_due_q;
    logic [NR*CMD_W-1:0] ref_type_q;
    logic [NR*BANK_W-1:0] ref_bank_q;
    logic ref_mrr_req_q;
    logic [RANK_W-1:0] ref_mrr_rank_q;
    logic maint_valid_q;
    logic [CMD_W-1:0] maint_type_q;
    logic [RANK_W-1:0] maint_rank_q;
    logic [BANK_W-1:0] maint_bank_q;
    logic prev_col_valid;
    logic [`KMC_RANKS*`KMC_BANKS-1:0] ready_banks, ready_banks_q, ready_banks_q2;
    logic [`KMC_RANKS*`KMC_BANKS-1:0] act_ok_q, rd_ok_q, wr_ok_q;
    logic bypass_q;
    logic prev_row_valid;
    logic [CMD_W-1:0] prev_row_type;
    logic [RANK_W-1:0] prev_row_rank, prev_col_rank;
    logic [BANK_W-1:0] prev_row_bank, prev_col_bank;

    // MR4 POLL WAIT
    localparam int POLL_URGENT_WAIT = 32;
    int poll_wait;
    logic poll_urgent_q;

    always_ff @(posedge clk) begin
        if (!rst_n || !ref_mrr_req || ref_mrr_grant) poll_wait <= 0;
        else if (poll_wait < POLL_URGENT_WAIT) poll_wait <= poll_wait + 1;
        poll_urgent_q <= rst_n && ref_mrr_req && poll_wait == POLL_URGENT_WAIT;
    end

    always_ff @(posedge clk) begin
        prev_valid <= rst_n;
        prev_hold <= traffic_hold;
        rd_live_q <= rdq_valid & rdq_ready;
        rd_hit_q <= rdq_hit;
        rd_rank_q <= rdq_rank;
        rd_bank_q <= rdq_bank;
        rd_row_q <= rdq_row;
        rd_lcol_q <= rdq_lcol;
        rd_ctag_q <= rdq_ctag;
        wr_live_q <= wrq_valid & wrq_ready;
        wr_hit_q <= wrq_hit;
        wr_rank_q <= wrq_rank;
        wr_bank_q <= wrq_bank;
        wr_row_q <= wrq_row;
        wr_lcol_q <= wrq_lcol;
        ref_req_q <= ref_req;
        ref_urgent_q <= ref_urgent;
        ref_due_q <= ref_due;
        ref_type_q <= ref_type;
        ref_bank_q <= ref_bank;
        ref_mrr_req_q <= ref_mrr_req;
        ref_mrr_rank_q <= ref_mrr_rank;
        maint_valid_q <= maint_valid;
        maint_type_q <= maint_type;
        maint_rank_q <= maint_rank;
        maint_bank_q <= maint_bank;
        prev_col_valid <= rst_n & col_cmd_valid;
        ready_banks_q <= rst_n ? ready_banks : '0;  // no entry is held in reset
        ready_banks_q2 <= ready_banks_q;
        act_ok_q <= act_ok;
        rd_ok_q <= rd_ok;
        wr_ok_q <= wr_ok;
        bypass_q <= rst_n & bypass_take;
        prev_row_valid <= rst_n & row_cmd_valid;
        prev_row_type <= row_cmd_type;
        prev_row_rank <= row_cmd_rank;
        prev_row_bank <= row_cmd_bank;
        prev_col_rank <= col_cmd_rank;
        prev_col_bank <= col_cmd_bank;
    end

    // BANKS WITH A READY ENTRY
    always_comb begin
        ready_banks = '0;
        for (int i = 0; i < RDQ; i++)
            if (rdq_valid[i] && rdq_ready[i]) ready_banks[{rdq_rank[i*RANK_W+:RANK_W], rdq_bank[i*BANK_W+:BANK_W]}] = 1'b1;
        for (int i = 0; i < WRQ; i++)
            if (wrq_valid[i] && wrq_ready[i]) ready_banks[{wrq_rank[i*RANK_W+:RANK_W], wrq_bank[i*BANK_W+:BANK_W]}] = 1'b1;
    end

    // URGENT REFRESH TARGETS OF THE PREVIOUS CYCLE
    function automatic logic urgent_target(input logic [RANK_W-1:0] rank, input logic [BANK_W-1:0] bank);
        logic [CMD_W-1:0] kind = ref_type_q[rank*CMD_W+:CMD_W];
        logic [BANK_W-1:0] named = ref_bank_q[rank*BANK_W+:BANK_W];
        if (!(ref_req_q[rank] && ref_urgent_q[rank])) return 1'b0;
        if (kind == `KMC_CMD_REFAB) return 1'b1;
        if (kind == `KMC_CMD_REFP2B) return named[BANK_W-2:0] == bank[BANK_W-2:0];
        return named == bank;
    endfunction

    // ENTRY BEHIND EACH PICK
    logic col_entry_ok;
    logic act_entry_ok;

    always_comb begin
        int index;
        index = int'(col_cmd_index);
        if (col_cmd_write) begin
            col_entry_ok = index < WRQ && wr_live_q[index] && wr_hit_q[index] &&
                wr_rank_q[index*RANK_W+:RANK_W] == col_cmd_rank && wr_bank_q[index*BANK_W+:BANK_W] == col_cmd_bank &&
                wr_lcol_q[index*LCOL_W+:LCOL_W] == col_cmd_lcol && col_cmd_ctag == CTAG_W'(index);
        end else begin
            col_entry_ok = rd_live_q[index] && rd_hit_q[index] &&
                rd_rank_q[index*RANK_W+:RANK_W] == col_cmd_rank && rd_bank_q[index*BANK_W+:BANK_W] == col_cmd_bank &&
                rd_lcol_q[index*LCOL_W+:LCOL_W] == col_cmd_lcol && rd_ctag_q[index*CTAG_W+:CTAG_W] == col_cmd_ctag;
        end
        act_entry_ok = 1'b0;
        for (int i = 0; i < RDQ; i++) begin
            if (rd_live_q[i] && rd_rank_q[i*RANK_W+:RANK_W] == row_cmd_rank && rd_bank_q[i*BANK_W+:BANK_W] == row_cmd_bank &&
                rd_row_q[i*ROW_W+:ROW_W] == row_cmd_row)
                act_entry_ok = 1'b1;
        end
        for (int i = 0; i < WRQ; i++) begin
            if (wr_live_q[i] && wr_rank_q[i*RANK_W+:RANK_W] == row_cmd_rank && wr_bank_q[i*BANK_W+:BANK_W] == row_cmd_bank &&
                wr_row_q[i*ROW_W+:ROW_W] == row_cmd_row)
                act_entry_ok = 1'b1;
        end
    end

    wire row_act = row_cmd_valid && row_cmd_type == `KMC_CMD_ACT;
    wire refresh_pick = row_cmd_valid && row_cmd_type inside {`KMC_CMD_REFAB, `KMC_CMD_REFPB, `KMC_CMD_REFP2B};

    // PROPERTIES
    wire row_typed = !row_cmd_valid || !(row_cmd_type inside {`KMC_CMD_NOP, `KMC_CMD_RD, `KMC_CMD_WR});
    wire act_alone = !(row_cmd_valid && col_cmd_valid && row_cmd_type inside {`KMC_CMD_ACT, `KMC_CMD_MRR});
    wire col_spaced = !(col_cmd_valid && prev_col_valid);
    wire col_from_entry = !col_cmd_valid || col_entry_ok;
    wire act_from_entry = !row_act || act_entry_ok;
    wire urgent_respected = (!row_act || !urgent_target(row_cmd_rank, row_cmd_bank)) &&
        (!col_cmd_valid || !urgent_target(col_cmd_rank, col_cmd_bank));
    wire hold_respected = !prev_hold || (!col_cmd_valid && !row_act && !ref_mrr_grant);
    wire maint_match = !maint_ready || (maint_valid_q && row_cmd_valid && row_cmd_type == maint_type_q &&
        row_cmd_rank == maint_rank_q);
    wire maint_yielded = !maint_ready || maint_type_q inside {`KMC_CMD_PDX, `KMC_CMD_SRX} ||
        !(ref_req_q[maint_rank_q] && ref_urgent_q[maint_rank_q]) && !ref_due_q[maint_rank_q];
    wire mrr_match = !ref_mrr_grant || (ref_mrr_req_q && row_cmd_valid && row_cmd_type == `KMC_CMD_MRR &&
        row_cmd_rank == ref_mrr_rank_q && row_cmd_ctag == CTAG_W'({ref_mrr_rank_q, 1'b1}));
    wire [NR+1:0] grants = {ref_grant, ref_mrr_grant, maint_ready};
    wire grant_single = (grants & (grants - 1'b1)) == '0;
    // The poll count of the design, which also holds the induction
    wire poll_counted = poll_wait == int'(mrr_wait_reg);
    wire poll_respected = !poll_urgent_q || (!col_cmd_valid && !(row_act && row_cmd_rank == ref_mrr_rank_q));
    logic grant_match;

    // The per-entry lookups made one cycle ahead must agree with the flags
    // of the pick cycle, and the bypass may only serve an entry whose bank
    // held no ready entry in the cycle before.
    wire [`KMC_RANK_W+`KMC_BANK_W-1:0] row_index = {row_cmd_rank, row_cmd_bank};
    wire [`KMC_RANK_W+`KMC_BANK_W-1:0] col_index = {col_cmd_rank, col_cmd_bank};
    wire col_flagged = !col_cmd_valid || (col_cmd_write ? wr_ok_q[col_index] : rd_ok_q[col_index]);
    wire act_flagged = !row_act || act_ok_q[row_index];
    wire bypass_idle = !bypass_q || (row_act && act_entry_ok && !ready_banks_q2[row_index]);

    // MASKS OF THE PICK BEING PLACED
    // A pick reads flags that do not yet include the pick in the register,
    // so it must keep off the bank or rank that pick names.
    function automatic logic rankwide(input logic [CMD_W-1:0] kind);
        return kind inside {`KMC_CMD_PREA, `KMC_CMD_REFAB, `KMC_CMD_PDE, `KMC_CMD_PDX, `KMC_CMD_SRE, `KMC_CMD_SRX,
                            `KMC_CMD_MRW, `KMC_CMD_MRR};
    endfunction

    function automatic logic actref(input logic [CMD_W-1:0] kind);
        return kind inside {`KMC_CMD_ACT, `KMC_CMD_REFPB, `KMC_CMD_REFP2B};
    endfunction

    // Banks a row command names, both banks of the pair for REFP2B
    function automatic logic names(input logic [CMD_W-1:0] kind, input logic [BANK_W-1:0] named,
                                   input logic [BANK_W-1:0] bank);
        if (kind == `KMC_CMD_REFP2B) return named[BANK_W-2:0] == bank[BANK_W-2:0];
        return kind inside {`KMC_CMD_ACT, `KMC_CMD_PRE, `KMC_CMD_REFPB} && named == bank;
    endfunction

    // Both directions, because a REFP2B pick names a pair of banks
    function automatic logic overlap(input logic [CMD_W-1:0] first, input logic [BANK_W-1:0] first_bank,
                                     input logic [CMD_W-1:0] second, input logic [BANK_W-1:0] second_bank);
        return names(first, first_bank, second_bank) || names(second, second_bank, first_bank);
    endfunction

    wire row_on_prev_row = prev_row_valid && row_cmd_valid && prev_row_rank == row_cmd_rank;
    wire row_on_prev_col = prev_col_valid && row_cmd_valid && prev_col_rank == row_cmd_rank;
    wire col_on_prev_row = prev_row_valid && col_cmd_valid && prev_row_rank == col_cmd_rank;
    wire mask_rankwide = !((row_on_prev_row || col_on_prev_row) && rankwide(prev_row_type)) &&
        !((row_on_prev_row || row_on_prev_col) && rankwide(row_cmd_type));
    wire mask_bank = !(row_on_prev_row && overlap(prev_row_type, prev_row_bank, row_cmd_type, row_cmd_bank)) &&
        !(row_on_prev_col && names(row_cmd_type, row_cmd_bank, prev_col_bank)) &&
        !(col_on_prev_row && names(prev_row_type, prev_row_bank, col_cmd_bank));
    wire mask_act = !(row_on_prev_row && actref(prev_row_type) && actref(row_cmd_type));
    wire mask_col = !(col_cmd_valid && prev_row_valid && prev_row_type == `KMC_CMD_MRR);

    always_comb begin
        grant_match = 1'b1;
        for (int r = 0; r < NR; r++) begin
            if (ref_grant[r]) begin
                grant_match &= ref_req_q[r] && refresh_pick && row_cmd_rank == RANK_W'(r) &&
                    row_cmd_type == ref_type_q[r*CMD_W+:CMD_W];
            end
        end
        if (refresh_pick && !maint_ready) grant_match &= ref_grant[row_cmd_rank];
    end

`ifndef FORMAL
    a_row_typed: assert property (@(posedge clk) disable iff (!rst_n) row_typed);
    a_act_alone: assert property (@(posedge clk) disable iff (!rst_n) act_alone);
    a_col_spaced: assert property (@(posedge clk) disable iff (!rst_n) col_spaced);
    a_col_from_entry: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> col_from_entry);
    a_act_from_entry: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> act_from_entry);
    a_urgent_respected: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> urgent_respected);
    a_hold_respected: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> hold_respected);
    a_maint_match: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> maint_match);
    a_maint_yielded: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> maint_yielded);
    a_mrr_match: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> mrr_match);
    a_poll_respected: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> poll_respected);
    a_poll_counted: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> poll_counted);
    a_grant_single: assert property (@(posedge clk) disable iff (!rst_n) grant_single);
    a_grant_match: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> grant_match);
    a_col_flagged: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> col_flagged);
    a_act_flagged: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> act_flagged);
    a_bypass_idle: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> bypass_idle);
    a_mask_rankwide: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> mask_rankwide);
    a_mask_bank: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> mask_bank);
    a_mask_act: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> mask_act);
    a_mask_col: assert property (@(posedge clk) disable iff (!rst_n) prev_valid |-> mask_col);
`endif

    // Immediate form for formal
    always @(posedge clk) begin
        if (rst_n) begin
            f_row_typed: assert (row_typed);
            f_act_alone: assert (act_alone);
            f_col_spaced: assert (col_spaced);
            f_grant_single: assert (grant_single);
            if (prev_valid) begin
                f_col_from_entry: assert (col_from_entry);
                f_act_from_entry: assert (act_from_entry);
                f_urgent_respected: assert (urgent_respected);
                f_hold_respected: assert (hold_respected);
                f_maint_match: assert (maint_match);
                f_maint_yielded: assert (maint_yielded);
                f_mrr_match: assert (mrr_match);
                f_grant_match: assert (grant_match);
                f_poll_respected: assert (poll_respected);
                f_poll_counted: assert (poll_counted);
                f_col_flagged: assert (col_flagged);
                f_act_flagged: assert (act_flagged);
                f_bypass_idle: assert (bypass_idle);
                f_mask_rankwide: assert (mask_rankwide);
                f_mask_bank: assert (mask_bank);
                f_mask_act: assert (mask_act);
                f_mask_col: assert (mask_col);
            end
        end
    end

endmodule

bind kmc_sched kmc_sched_chk u_kmc_sched_chk (.*);
