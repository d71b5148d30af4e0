// Rank power states, idle timers, data drain and maintenance commands of one channel.
`include "kmc_defs.vh"

module kmc_pwr_channel (
    input wire clk,
    input wire rst_n,

    // SETTINGS
    input wire [`KMC_IDLE_W-1:0] pd_idle,
    input wire [`KMC_IDLE_W-1:0] sr_idle,
    input wire                   pd_enable,
    input wire                   sr_enable,
    input wire                   sw_sr_request,
    input wire                   init_done,
    input wire                   wake,

    // JOB STEP OF THIS CHANNEL
    input  wire job_wake,   // leave power-down and self-refresh, drain
    input  wire job_close,  // PREA to every rank, pay refresh by REFab
    input  wire job_sleep,  // SRE to every rank
    input  wire job_exit,   // SRX to every rank
    input  wire job_keep,   // no command of our own
    input  wire job_pay,    // close pays every owed refresh, not only urgent ones
    output wire step_done,
    output wire entry_hold, // traffic held for an idle entry

    // RANK STATE
    input  wire [`KMC_RANKS-1:0] rank_pending,
    input  wire [`KMC_RANKS-1:0] rank_pd,
    input  wire [`KMC_RANKS-1:0] rank_sr,
    input  wire [`KMC_RANKS-1:0] rank_ready,
    input  wire [`KMC_RANKS-1:0] ref_owed,
    input  wire [`KMC_RANKS-1:0] ref_due,
    input  wire [`KMC_RANKS-1:0] ref_due_soon,
    input  wire [`KMC_RANKS-1:0] poll_waiting,
    output wire [`KMC_RANKS-1:0] ref_pay,

    // PHY TRAFFIC SEEN
    input wire [           `KMC_SLOTS-1:0] phy_cmd_valid,
    input wire [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    input wire                             phy_rd_valid,
    input wire                             phy_wr_valid,

    // MAINTENANCE FROM THE MICROCODE ENGINE
    input  wire                   init_valid,
    input  wire [ `KMC_CMD_W-1:0] init_type,
    input  wire [`KMC_RANK_W-1:0] init_rank,
    input  wire [`KMC_BANK_W-1:0] init_bank,
    input  wire [ `KMC_MRA_W-1:0] init_mra,
    input  wire [ `KMC_MRD_W-1:0] init_mrd,
    output wire                   init_ready,

    // MAINTENANCE TO THE CHANNEL
    output wire                   maint_valid,
    output wire [ `KMC_CMD_W-1:0] maint_type,
    output wire [`KMC_RANK_W-1:0] maint_rank,
    output wire [`KMC_BANK_W-1:0] maint_bank,
    output wire [ `KMC_MRA_W-1:0] maint_mra,
    output wire [ `KMC_MRD_W-1:0] maint_mrd,
    input  wire                   maint_ready
);

  localparam NR = `KMC_RANKS;
  localparam CMD_W = `KMC_CMD_W;
  localparam IDLE_W = `KMC_IDLE_W;
  localparam BEATS_W = 9;
  localparam SETTLE = 3;
  localparam ENTRY_SETTLE = 2;

  localparam [1:0] GOAL_AWAKE = 2'd0;
  localparam [1:0] GOAL_PD = 2'd1;
  localparam [1:0] GOAL_SR = 2'd2;
  localparam [1:0] GOAL_KEEP = 2'd3;

  wire in_job = job_wake | job_close | job_sleep | job_exit | job_keep;

  // =====================================================================
  // IDLE COUNTS AND GOALS
  // =====================================================================

  reg [IDLE_W-1:0] idle_reg[0:NR-1];
  reg [2*NR-1:0] goal;

  genvar r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_goal
      wire active = rank_pending[r] | wake;
      wire [IDLE_W-1:0] count = idle_reg[r];
      wire counted = count != {IDLE_W{1'b0}};
      wire pd_reached = pd_enable & counted & (count >= pd_idle);
      wire sr_reached = sr_enable & counted & (count >= sr_idle);
      wire want_sr = init_done & (~ref_owed[r] | rank_sr[r]) & ~rank_pending[r] &
                (sw_sr_request | (sr_reached & ~wake));  // owed refresh holds off entry only
      wire want_pd = init_done & ~ref_owed[r] & ~poll_waiting[r] & ~active & pd_reached;

      always @(posedge clk) begin
        if (!rst_n || active) begin
          idle_reg[r] <= {IDLE_W{1'b0}};
        end else if (count != {IDLE_W{1'b1}}) begin
          idle_reg[r] <= count + 1'b1;
        end
      end

      // A routine of the microcode engine owns the ranks, the init routine
      // included, so a rank it leaves asleep is kept until the routine ends.
      always @(*) begin
        if (job_wake | job_exit) begin
          goal[2*r+:2] = GOAL_AWAKE;
        end else if (in_job | ~init_done) begin
          goal[2*r+:2] = GOAL_KEEP;
        end else if (want_sr) begin
          goal[2*r+:2] = GOAL_SR;
        end else if (want_pd) begin
          goal[2*r+:2] = GOAL_PD;
        end else begin
          goal[2*r+:2] = GOAL_AWAKE;
        end
      end
    end
  endgenerate

  // =====================================================================
  // COMMAND WANTED PER RANK
  // =====================================================================

  reg [NR-1:0] closed_reg;
  wire data_idle;
  wire drained;
  wire entry_drained;
  reg [NR-1:0] want;
  reg [NR*CMD_W-1:0] want_type;
  reg [NR-1:0] want_entry;
  reg [NR-1:0] entry_goal;
  integer k;

  // A command of ours other than PDX and SRX is loaded only while no
  // refresh of its rank is due, because the scheduler holds it behind that
  // refresh. An idle entry is decided only once the rank is ready, so its
  // PREA never waits for tRFCab with the channel held.
  always @(*) begin
    for (k = 0; k < NR; k = k + 1) begin
      entry_goal[k] = ((goal[2*k+:2] == GOAL_PD) | (goal[2*k+:2] == GOAL_SR)) & rank_ready[k];
    end
  end

  always @(*) begin
    for (k = 0; k < NR; k = k + 1) begin
      want[k] = 1'b0;
      want_type[k*CMD_W+:CMD_W] = `KMC_CMD_NOP;
      want_entry[k] = 1'b0;
      if (rank_sr[k]) begin
        if (goal[2*k+:2] == GOAL_AWAKE || goal[2*k+:2] == GOAL_PD) begin
          want[k] = 1'b1;
          want_type[k*CMD_W+:CMD_W] = `KMC_CMD_SRX;
        end
      end else if (rank_pd[k]) begin
        if (goal[2*k+:2] == GOAL_AWAKE || goal[2*k+:2] == GOAL_SR || job_sleep) begin
          want[k] = 1'b1;
          want_type[k*CMD_W+:CMD_W] = `KMC_CMD_PDX;
        end
      end else if (entry_goal[k] & entry_drained & ~ref_due_soon[k]) begin
        want[k] = 1'b1;
        want_type[k*CMD_W+:CMD_W] = `KMC_CMD_PREA;
        want_entry[k] = 1'b1;
      end else if (job_close & ~closed_reg[k] & ~ref_due[k]) begin
        want[k] = 1'b1;
        want_type[k*CMD_W+:CMD_W] = `KMC_CMD_PREA;
      end else if (job_sleep & rank_ready[k] & ~ref_due[k] & ~ref_due_soon[k] & data_idle) begin
        want[k] = 1'b1;
        want_type[k*CMD_W+:CMD_W] = `KMC_CMD_SRE;
      end
    end
  end

  // =====================================================================
  // COMMAND ISSUE
  // =====================================================================

  reg valid_reg;
  reg [CMD_W-1:0] type_reg;
  reg [`KMC_RANK_W-1:0] rank_reg;
  reg entry_reg;  // PREA that opens a power-down or self-refresh entry
  reg turn_reg;  // rank preferred when both want a command

  wire taken = valid_reg & maint_ready & ~init_valid;

  // A command that waits while a refresh of its rank falls due is
  // withdrawn, so that a command of the other rank, a PDX for its own
  // refresh among them, is not kept behind it. The scheduler holds the
  // command in the same cycle by the same ref_due, so it cannot take it.
  wire own_wakes = (type_reg == `KMC_CMD_PDX) | (type_reg == `KMC_CMD_SRX);
  wire withdraw = valid_reg & ~maint_ready & ref_due[rank_reg] & ~own_wakes;
  wire [1:0] rank_goal = goal[2*rank_reg+:2];

  // The entry command follows its PREA in the cycle after the acknowledge,
  // so no ACT can reach the rank between the two. It is given up when a
  // refresh of the rank may be urgent by the time it is on the PHY.
  wire chain = taken & entry_reg & data_idle & ~ref_due_soon[rank_reg] &
        (rank_goal == GOAL_PD || rank_goal == GOAL_SR);
  wire [CMD_W-1:0] chain_type = (rank_goal == GOAL_SR) ? `KMC_CMD_SRE : `KMC_CMD_PDE;

  wire pick_other = want[1] & (turn_reg | ~want[0]);
  wire [`KMC_RANK_W-1:0] pick_rank = pick_other ? 1'b1 : 1'b0;
  wire load = ~valid_reg & ~init_valid & (|want);

  // Entry hold
  // Traffic of the whole channel is held from the decision to enter until
  // the PDE or SRE is taken, because a RD or WR picked up to two cycles
  // earlier is not yet on the PHY and a rank must not leave the data bus
  // in the middle of a burst.
  reg hold_reg;
  wire [NR-1:0] asleep = rank_pd | rank_sr;
  wire entry_type = (type_reg == `KMC_CMD_PDE) | (type_reg == `KMC_CMD_SRE);
  wire entry_open = valid_reg & (entry_reg | entry_type);
  wire entry_taken = taken & entry_type;

  // The rank whose entry is taken shows as asleep only from the next cycle
  wire [NR-1:0] entering = {NR{entry_taken}} & ({{(NR - 1) {1'b0}}, 1'b1} << rank_reg);
  wire entry_wanted = |(entry_goal & ~asleep & ~entering);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= 1'b0;
      type_reg   <= `KMC_CMD_NOP;
      rank_reg   <= {`KMC_RANK_W{1'b0}};
      entry_reg  <= 1'b0;
      turn_reg   <= 1'b0;
      closed_reg <= {NR{1'b0}};
      hold_reg   <= 1'b0;
    end else begin
      hold_reg <= entry_wanted | (entry_open & ~entry_taken);

      if (chain) begin
        type_reg  <= chain_type;
        entry_reg <= 1'b0;
      end else if (taken | withdraw) begin
        valid_reg <= 1'b0;
        entry_reg <= 1'b0;
      end else if (load) begin
        valid_reg <= 1'b1;
        type_reg  <= want_type[pick_rank*CMD_W+:CMD_W];
        rank_reg  <= pick_rank;
        entry_reg <= want_entry[pick_rank];
        turn_reg  <= ~pick_rank;
      end

      if (!job_close) begin
        closed_reg <= {NR{1'b0}};
      end else if (taken && type_reg == `KMC_CMD_PREA) begin
        closed_reg[rank_reg] <= 1'b1;
      end
    end
  end

  // The microcode engine only drives a channel before init_done or while
  // the channel is in a routine step, and we load nothing then.
  assign maint_valid = init_valid | valid_reg;
  assign maint_type  = init_valid ? init_type : type_reg;
  assign maint_rank  = init_valid ? init_rank : rank_reg;
  assign maint_bank  = init_valid ? init_bank : {`KMC_BANK_W{1'b0}};
  assign maint_mra   = init_valid ? init_mra : {`KMC_MRA_W{1'b0}};
  assign maint_mrd   = init_valid ? init_mrd : {`KMC_MRD_W{1'b0}};
  assign init_ready  = init_valid & maint_ready;

  // =====================================================================
  // DATA IN FLIGHT
  // =====================================================================

  wire [CMD_W-1:0] slot0_type = phy_cmd_type[0+:CMD_W];
  wire [CMD_W-1:0] slot1_type = phy_cmd_type[CMD_W+:CMD_W];
  wire rd_command = (phy_cmd_valid[1] & (slot1_type == `KMC_CMD_RD)) |
        (phy_cmd_valid[0] & (slot0_type == `KMC_CMD_MRR));
  wire wr_command = phy_cmd_valid[1] & (slot1_type == `KMC_CMD_WR);

  reg [BEATS_W-1:0] rd_beats_reg;
  reg [BEATS_W-1:0] wr_beats_reg;

  wire [BEATS_W-1:0] rd_beats_up = rd_beats_reg + {{(BEATS_W - 2) {1'b0}}, rd_command, 1'b0};
  wire [BEATS_W-1:0] wr_beats_up = wr_beats_reg + {{(BEATS_W - 2) {1'b0}}, wr_command, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_beats_reg <= {BEATS_W{1'b0}};
      wr_beats_reg <= {BEATS_W{1'b0}};
    end else begin
      rd_beats_reg <= (phy_rd_valid && rd_beats_up != 0) ? rd_beats_up - 1'b1 : rd_beats_up;
      wr_beats_reg <= (phy_wr_valid && wr_beats_up != 0) ? wr_beats_up - 1'b1 : wr_beats_up;
    end
  end

  assign data_idle = (rd_beats_reg == 0) & (wr_beats_reg == 0);

  // A command picked just before the hold reaches the PHY two cycles
  // later, so the counts are trusted only once the hold has settled.
  reg [1:0] settle_reg;

  always @(posedge clk) begin
    if (!rst_n || !(in_job | hold_reg)) begin
      settle_reg <= 2'd0;
    end else if (settle_reg != SETTLE) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  assign drained = (settle_reg == SETTLE) & data_idle;

  // The entry hold comes from a register and is high in the cycle of the
  // decision, so two settled cycles are enough for the picks before it.
  assign entry_drained = (settle_reg >= ENTRY_SETTLE) & data_idle & hold_reg;

  // =====================================================================
  // STEP DONE
  // =====================================================================

  wire          all_awake = ~|(rank_pd | rank_sr);
  wire          all_ready = &rank_ready;

  // Ranks ready after SRX
  // An urgent refresh can take a rank in the first cycle after tXSR and
  // hold rank_ready low for tRFCab. The exit counts a rank once rank_ready
  // has been high since its SRX, so the post routine does not wait for
  // that refresh.
  reg  [NR-1:0] exit_ready_reg;
  wire [NR-1:0] ready_now = rank_ready & ~rank_pd & ~rank_sr;
  wire          exit_ready = &(exit_ready_reg | ready_now);

  always @(posedge clk) begin
    if (!rst_n || !job_exit) begin
      exit_ready_reg <= {NR{1'b0}};
    end else begin
      exit_ready_reg <= exit_ready_reg | ready_now;
    end
  end

  wire quiet = ~valid_reg;

  // REFab payment
  // A rank closed by its PREA pays what it owes by REFab through kmc_ref.
  // Close waits for the payment, so that the routine that follows does not
  // start by waiting for refresh.
  wire [NR-1:0] pay_wanted = job_pay ? ref_owed | ref_due : ref_due;
  wire paid = ~|pay_wanted;

  assign ref_pay = {NR{job_close}} & closed_reg & pay_wanted;

  assign entry_hold = hold_reg;

  assign step_done = quiet & (
        (job_wake & all_awake & all_ready & drained) |
        (job_close & &closed_reg & paid) |
        (job_sleep & &rank_sr) |
        (job_exit & all_awake & exit_ready) |
        job_keep);

endmodule
