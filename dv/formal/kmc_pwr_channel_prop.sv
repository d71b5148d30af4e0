`include "kmc_defs.vh"

module kmc_pwr_channel_prop #(
    parameter int SETTLE = 14
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                     15:0] pd_idle,
    input logic [                     15:0] sr_idle,
    input logic                             pd_enable,
    input logic                             sr_enable,
    input logic                             sw_sr_request,
    input logic                             init_done,
    input logic                             wake,
    input logic                             job_wake,
    input logic                             job_close,
    input logic                             job_sleep,
    input logic                             job_exit,
    input logic                             job_keep,
    input logic [           `KMC_RANKS-1:0] rank_pending,
    input logic [           `KMC_RANKS-1:0] rank_pd,
    input logic [           `KMC_RANKS-1:0] rank_sr,
    input logic [           `KMC_RANKS-1:0] rank_ready,
    input logic [           `KMC_RANKS-1:0] ref_owed,
    input logic [           `KMC_RANKS-1:0] ref_due,
    input logic [           `KMC_RANKS-1:0] ref_due_soon,
    input logic [           `KMC_RANKS-1:0] poll_waiting,
    input logic [           `KMC_RANKS-1:0] ref_pay,
    input logic [            `KMC_SLOTS-1:0] phy_cmd_valid,
    input logic [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    input logic                             phy_rd_valid,
    input logic                             phy_wr_valid,
    input logic                             init_valid,
    input logic                             maint_valid,
    input logic [           `KMC_CMD_W-1:0] maint_type,
    input logic [          `KMC_RANK_W-1:0] maint_rank,
    input logic                             maint_ready,
    input logic                             entry_hold
);

  localparam int NR = `KMC_RANKS;
  localparam int COUNT_W = 18;

  // ENTRY BEHIND ITS PREA
  // An idle entry is presented right after its PREA was taken, with the
  // request kept up in between, so that no ACT can reach the rank.
  wire own = maint_valid && !init_valid;
  wire in_job = job_wake || job_close || job_sleep || job_exit || job_keep;
  wire own_entry = own && (maint_type == `KMC_CMD_PDE || maint_type == `KMC_CMD_SRE);
  logic prev_own;
  logic prev_taken;
  logic [`KMC_CMD_W-1:0] prev_type;
  logic [`KMC_RANK_W-1:0] prev_rank;

  logic [NR-1:0] prev_due_soon;
  logic prev_hold;

  always_ff @(posedge clk) begin
    prev_own      <= rst_n && own;
    prev_taken    <= maint_ready;
    prev_type     <= maint_type;
    prev_rank     <= maint_rank;
    prev_due_soon <= ref_due_soon;
    prev_hold     <= entry_hold || in_job;
  end

  wire behind_prea = prev_own && prev_rank == maint_rank &&
      ((prev_type == `KMC_CMD_PREA && prev_taken) || (prev_type == maint_type && !prev_taken));
  wire entry_chained = !own_entry || behind_prea || (job_sleep && maint_type == `KMC_CMD_SRE);

  // ENTRY NOT AGAINST URGENT REFRESH
  // A PDE or SRE of our own is first presented only if the refresh of its
  // rank could not turn urgent before it is on the PHY, as ref_due_soon
  // showed in the cycle before.
  wire entry_first = own_entry && !(prev_own && prev_type == maint_type && prev_rank == maint_rank && !prev_taken);
  wire entry_not_due = !entry_first || !prev_due_soon[maint_rank];

  // NOTHING OF OUR OWN BEHIND A DUE REFRESH
  // The scheduler holds every maintenance command but PDX and SRX while a
  // refresh of its rank is due. A command of ours that waits then is
  // withdrawn in the next cycle, and none is first presented for a rank
  // whose refresh was due in the cycle before, so the port is never kept
  // from the other rank by a command that cannot be taken.
  wire own_wakes = maint_type == `KMC_CMD_PDX || maint_type == `KMC_CMD_SRX;
  logic prev_yield;
  logic [NR-1:0] prev_due;

  always_ff @(posedge clk) begin
    prev_yield <= rst_n && own && !maint_ready && ref_due[maint_rank] && !own_wakes;
    prev_due   <= ref_due;
  end

  wire own_first = own && !(prev_own && prev_type == maint_type && prev_rank == maint_rank && !prev_taken);
  wire yield_withdrawn = !prev_yield || (!own && !maint_ready);
  wire load_not_due = !(own_first && !own_wakes && prev_due[maint_rank]);

  // NOTHING OF OUR OWN UNDER A ROUTINE
  // The microcode engine may drive the channel before init_done and in a
  // routine step. We present nothing of our own then, so the power commands
  // of a routine are neither overlapped nor undone while it runs.
  wire own_outside_routine = !own || (init_done && !job_keep);

  // REFAB PAYMENT BEHIND THE CLOSE
  // A rank pays by REFab only in the close step, after its own PREA was
  // taken there, and only while it owes refresh
  logic [NR-1:0] closed_seen;

  always_ff @(posedge clk) begin
    for (int r = 0; r < NR; r++) begin
      if (!rst_n || !job_close) closed_seen[r] <= 1'b0;
      else if (own && maint_ready && maint_type == `KMC_CMD_PREA && maint_rank == r) closed_seen[r] <= 1'b1;
    end
  end

  wire pay_behind_close = (ref_pay & ~({NR{job_close}} & closed_seen & (ref_owed | ref_due))) == '0;

  // SELF-REFRESH EXIT FOR A LISTED REASON
  // Our own SRX goes only to a rank for which one of the exit reasons has
  // held since its SRE. Owed refresh is not one of them, because debt stands
  // still in self-refresh. The list applies once initialization has ended.
  logic [NR-1:0] exit_reason_seen;
  logic [NR-1:0] sr_owed_held;

  for (genvar r = 0; r < NR; r++) begin : g_exit
    logic [15:0] idle_count_reg;  // idle cycles in a row before this one
    wire idle = !rank_pending[r] && !wake;
    wire [15:0] sr_threshold = sr_idle == 16'd0 ? 16'd1 : sr_idle;
    wire exit_reason = !init_done || rank_pending[r] || job_wake || job_exit ||
        (!sw_sr_request && (wake || !sr_enable || idle_count_reg < sr_threshold));
    wire entered = maint_valid && maint_ready && maint_type == `KMC_CMD_SRE && maint_rank == r;

    always_ff @(posedge clk) begin
      if (!rst_n || !idle) idle_count_reg <= '0;
      else if (idle_count_reg != '1) idle_count_reg <= idle_count_reg + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) exit_reason_seen[r] <= 1'b0;
      else if (exit_reason) exit_reason_seen[r] <= 1'b1;
      else if (entered) exit_reason_seen[r] <= 1'b0;
    end

    assign sr_owed_held[r] = rank_sr[r] && ref_owed[r] && !exit_reason_seen[r];
  end

  wire own_srx = own && maint_type == `KMC_CMD_SRX;
  wire srx_listed = !own_srx || exit_reason_seen[maint_rank];

  // REACHABILITY AFTER TRAFFIC STOPS
  // The count runs while the channel is quiet and restarts on any traffic
  // command or returning beat, and while the rank is awake but not ready for
  // a PREA, because an entry is decided only for a ready rank. Cycles in
  // which our own command waits for the scheduler are not counted, because
  // that wait is set by the timing set.
  wire [`KMC_CMD_W-1:0] slot0_type = phy_cmd_type[0+:`KMC_CMD_W];
  wire [`KMC_CMD_W-1:0] slot1_type = phy_cmd_type[`KMC_CMD_W+:`KMC_CMD_W];
  wire traffic = (phy_cmd_valid[1] && (slot1_type == `KMC_CMD_RD || slot1_type == `KMC_CMD_WR)) ||
      (phy_cmd_valid[0] && (slot0_type == `KMC_CMD_ACT || slot0_type == `KMC_CMD_MRR)) ||
      phy_rd_valid || phy_wr_valid;
  wire rd_command = (phy_cmd_valid[1] && slot1_type == `KMC_CMD_RD) ||
      (phy_cmd_valid[0] && slot0_type == `KMC_CMD_MRR);
  wire wr_command = phy_cmd_valid[1] && slot1_type == `KMC_CMD_WR;
  logic [9:0] rd_owed_reg;  // beats of issued reads and writes still to come
  logic [9:0] wr_owed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_owed_reg <= '0;
      wr_owed_reg <= '0;
    end else begin
      rd_owed_reg <= rd_owed_reg + (rd_command ? 10'd2 : 10'd0) - ((phy_rd_valid && rd_owed_reg != '0) ? 10'd1 : 10'd0);
      wr_owed_reg <= wr_owed_reg + (wr_command ? 10'd2 : 10'd0) - ((phy_wr_valid && wr_owed_reg != '0) ? 10'd1 : 10'd0);
    end
  end

  // ENTRY AFTER THE LAST DATA BEAT
  // When an idle PREA, a PDE or an SRE of our own is taken, every beat of the
  // channel has been seen, no RD or WR is on the PHY, and traffic was held
  // in the cycle before, so nothing picked since can come before it.
  wire own_entry_taken = own && maint_ready &&
      (maint_type == `KMC_CMD_PDE || maint_type == `KMC_CMD_SRE || (maint_type == `KMC_CMD_PREA && !in_job));
  wire entry_drained = !own_entry_taken ||
      (rd_owed_reg == '0 && wr_owed_reg == '0 && !rd_command && !wr_command && prev_hold);

  wire channel_quiet = init_done && !wake && !traffic && rd_owed_reg == '0 && wr_owed_reg == '0 && !init_valid &&
      !(job_wake || job_close || job_sleep || job_exit || job_keep);
  wire waiting = own && !maint_ready;
  wire [16:0] pd_bound = 17'(pd_idle == 16'd0 ? 16'd1 : pd_idle) + 17'(SETTLE);
  wire [16:0] sr_bound = 17'(sr_idle == 16'd0 ? 16'd1 : sr_idle) + 17'(SETTLE);
  logic [15:0] pd_idle_reg;
  logic [15:0] sr_idle_reg;
  logic [1:0] enable_reg;
  logic [NR-1:0] pd_reach_ok;
  logic [NR-1:0] sr_reach_ok;
  logic [NR-1:0] pd_seen;
  logic [NR-1:0] sr_seen;

  always_ff @(posedge clk) begin
    pd_idle_reg <= pd_idle;
    sr_idle_reg <= sr_idle;
    enable_reg  <= {pd_enable, sr_enable};
  end

  for (genvar r = 0; r < NR; r++) begin : g_rank
    logic [COUNT_W-1:0] count_reg;
    logic pd_reached_reg;
    logic sr_reached_reg;
    wire restart = !channel_quiet || (!rank_ready[r] && !rank_pd[r] && !rank_sr[r]) || rank_pending[r] || ref_owed[r] || ref_due[r] || ref_due_soon[r] || poll_waiting[r] ||
        pd_idle != pd_idle_reg || sr_idle != sr_idle_reg || {pd_enable, sr_enable} != enable_reg;

    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        count_reg      <= '0;
        pd_reached_reg <= 1'b0;
        sr_reached_reg <= 1'b0;
      end else begin
        if (!waiting && count_reg != '1) count_reg <= count_reg + 1'b1;
        pd_reached_reg <= pd_reached_reg || rank_pd[r] || rank_sr[r];
        sr_reached_reg <= sr_reached_reg || rank_sr[r];
      end
    end

    // Power-down is owed only while self-refresh is off, because a rank
    // that is to enter self-refresh may leave power-down for it.
    assign pd_reach_ok[r] = restart || !pd_enable || sr_enable || count_reg != COUNT_W'(pd_bound) ||
        pd_reached_reg || rank_pd[r] || rank_sr[r];
    assign sr_reach_ok[r] = restart || !sr_enable || count_reg != COUNT_W'(sr_bound) || sr_reached_reg ||
        rank_sr[r];
    assign pd_seen[r] = !restart && pd_enable && !sr_enable && !pd_reached_reg && rank_pd[r] &&
        count_reg > COUNT_W'(2);
    assign sr_seen[r] = !restart && sr_enable && !sr_reached_reg && rank_sr[r] && count_reg > COUNT_W'(2);
  end

  wire pd_reachable = &pd_reach_ok;
  wire sr_reachable = &sr_reach_ok;

  // Concurrent form for simulation
`ifndef FORMAL
  p_entry_chained: assert property (@(posedge clk) disable iff (!rst_n) entry_chained);
  p_pay_behind_close: assert property (@(posedge clk) disable iff (!rst_n) pay_behind_close);
  p_pd_reachable: assert property (@(posedge clk) disable iff (!rst_n) pd_reachable);
  p_sr_reachable: assert property (@(posedge clk) disable iff (!rst_n) sr_reachable);
  p_srx_listed: assert property (@(posedge clk) disable iff (!rst_n) srx_listed);
  p_entry_not_due: assert property (@(posedge clk) disable iff (!rst_n) entry_not_due);
  p_entry_drained: assert property (@(posedge clk) disable iff (!rst_n) entry_drained);
  p_own_outside_routine: assert property (@(posedge clk) disable iff (!rst_n) own_outside_routine);
  p_yield_withdrawn: assert property (@(posedge clk) disable iff (!rst_n) yield_withdrawn);
  p_load_not_due: assert property (@(posedge clk) disable iff (!rst_n) load_not_due);

  p_seen_entry: cover property (@(posedge clk) disable iff (!rst_n) own_entry && behind_prea);
  p_seen_pay: cover property (@(posedge clk) disable iff (!rst_n) |ref_pay);
  p_seen_pd: cover property (@(posedge clk) disable iff (!rst_n) |pd_seen);
  p_seen_sr: cover property (@(posedge clk) disable iff (!rst_n) |sr_seen);
  p_seen_sr_owed: cover property (@(posedge clk) disable iff (!rst_n) |sr_owed_held);
  p_seen_srx_owed: cover property (@(posedge clk) disable iff (!rst_n) own_srx && ref_owed[maint_rank]);
  p_seen_due_soon: cover property (@(posedge clk) disable iff (!rst_n) job_sleep && |(ref_due_soon & ~ref_due & ~rank_sr));
  p_seen_hold_data: cover property (@(posedge clk) disable iff (!rst_n) entry_hold && !in_job && rd_owed_reg != '0);
  p_seen_engine_power: cover property (@(posedge clk) disable iff (!rst_n) init_valid && !init_done && |(rank_pd | rank_sr));
  p_seen_withdrawn: cover property (@(posedge clk) disable iff (!rst_n) prev_yield);
`endif

  // Immediate form for formal
  always @(posedge clk) begin
    if (rst_n) begin
      f_entry_chained: assert (entry_chained);
      f_pay_behind_close: assert (pay_behind_close);
      f_pd_reachable: assert (pd_reachable);
      f_sr_reachable: assert (sr_reachable);
      f_srx_listed: assert (srx_listed);
      f_entry_not_due: assert (entry_not_due);
      f_entry_drained: assert (entry_drained);
      f_own_outside_routine: assert (own_outside_routine);
      f_yield_withdrawn: assert (yield_withdrawn);
      f_load_not_due: assert (load_not_due);
`ifdef FORMAL
      f_seen_entry: cover (own_entry && behind_prea);
      f_seen_pay: cover (|ref_pay);
      f_seen_pd: cover (|pd_seen);
      f_seen_sr: cover (|sr_seen);
      f_seen_sr_owed: cover (|sr_owed_held);
      f_seen_srx_owed: cover (own_srx && ref_owed[maint_rank]);
      f_seen_due_soon: cover (job_sleep && |(ref_due_soon & ~ref_due & ~rank_sr));
      f_seen_hold_data: cover (entry_hold && !in_job && rd_owed_reg != '0);
      f_seen_engine_power: cover (init_valid && !init_done && |(rank_pd | rank_sr));
      f_seen_withdrawn: cover (prev_yield);
`endif
    end
  end

endmodule

`ifndef FORMAL
bind kmc_pwr_channel kmc_pwr_channel_prop u_kmc_pwr_channel_prop (.*);
`endif
