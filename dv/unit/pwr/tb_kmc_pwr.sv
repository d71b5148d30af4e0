// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
`include "kmc_defs.vh"

module tb_kmc_pwr #(
    parameter NUM_CHANNELS = 2
);

  localparam NC = NUM_CHANNELS;
  localparam NR = `KMC_RANKS;
  localparam CMD_W = `KMC_CMD_W;

  // Environment timing, in cycles
  localparam int T_CKE = 3;
  localparam int T_SR = 6;
  localparam int T_XP = 4;
  localparam int T_XSR = 20;
  localparam int RL = 9;
  localparam int WL = 5;

  // Bounds of the liveness checks, in cycles
  localparam int EXIT_BOUND = 40;
  localparam int ENTRY_BOUND = 60;
  localparam int JOB_BOUND = 20000;
  localparam int POST_BOUND = 8;  // last rank past tXSR to the post routine

  // Urgent refresh that takes a rank at the end of tXSR in a switch
  localparam int T_RFC_EXIT = 80;

  // =====================================================================
  // DUT
  // =====================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`KMC_PWRCFG_W-1:0] pwr_cfg = '0;
  logic [31:0] uc_entry;
  logic init_done = 1'b0;
  logic timing_sel = 1'b0;
  logic [1:0] active_point;
  logic [1:0] point0, point1;
  logic [11:0] xsr0, xsr1;
  logic switch_start = 1'b0;
  logic switch_busy, switch_done, switch_refused;
  logic [15:0] switch_cost;
  logic wake = 1'b0;
  logic [NC*NR-1:0] rank_pending = '0;
  logic [NC*NR-1:0] rank_pd = '0;
  logic [NC*NR-1:0] rank_sr = '0;
  logic [NC*NR-1:0] rank_ready = '1;
  logic [NC*NR-1:0] ref_owed = '0;
  logic [NC*NR-1:0] ref_due = '0;
  logic [NC*NR-1:0] ref_due_soon = '0;
  logic [NC*NR-1:0] poll_waiting = '0;
  logic [NC-1:0] step_ready = '1;
  logic [NC-1:0] swap_done = '0;
  logic [NC-1:0] traffic_hold;
  logic [NC*NR-1:0] ref_pay;
  logic [NC*NR-1:0] ref_freeze;
  logic ref_step_target;
  logic target_sel;
  logic [NC-1:0] swap_req;
  logic [NC*2-1:0] phy_cmd_valid = '0;
  logic [NC*2*CMD_W-1:0] phy_cmd_type = '0;
  logic [NC-1:0] phy_rd_valid = '0;
  logic [NC-1:0] phy_wr_valid = '0;
  logic [NC-1:0] phy_train_phy_req = '0;
  logic [NC-1:0] phy_freq_req;
  logic [NC*2-1:0] phy_freq_point;
  logic [NC-1:0] phy_freq_ack = '0;
  logic init_busy = 1'b0;
  logic run_req;
  logic [5:0] run_entry;
  logic [NC-1:0] run_channels;
  logic [1:0] uc_point;
  logic [NC-1:0] init_maint_valid = '0;
  logic [CMD_W-1:0] init_maint_type = '0;
  logic init_maint_rank = 1'b0;
  logic [3:0] init_maint_bank = '0;
  logic [7:0] init_maint_mra = '0;
  logic [7:0] init_maint_mrd = '0;
  logic [NC-1:0] init_maint_ready;
  logic [NC-1:0] maint_valid;
  logic [NC*CMD_W-1:0] maint_type;
  logic [NC-1:0] maint_rank;
  logic [NC*4-1:0] maint_bank;
  logic [NC*8-1:0] maint_mra;
  logic [NC*8-1:0] maint_mrd;
  logic [NC-1:0] maint_ready = '0;

  always #5 clk = ~clk;

  assign active_point = timing_sel ? point1 : point0;

  kmc_pwr #(
      .NUM_CHANNELS(NC)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pwr_cfg          (pwr_cfg),
      .uc_entry         (uc_entry),
      .init_done        (init_done),
      .timing_sel       (timing_sel),
      .active_point     (active_point),
      .point0           (point0),
      .point1           (point1),
      .xsr0             (xsr0),
      .xsr1             (xsr1),
      .switch_start     (switch_start),
      .switch_busy      (switch_busy),
      .switch_done      (switch_done),
      .switch_refused   (switch_refused),
      .switch_cost      (switch_cost),
      .wake             (wake),
      .rank_pending     (rank_pending),
      .rank_pd          (rank_pd),
      .rank_sr          (rank_sr),
      .rank_ready       (rank_ready),
      .ref_owed         (ref_owed),
      .ref_due          (ref_due),
      .ref_due_soon     (ref_due_soon),
      .poll_waiting     (poll_waiting),
      .step_ready       (step_ready),
      .swap_done        (swap_done),
      .traffic_hold     (traffic_hold),
      .ref_pay          (ref_pay),
      .ref_freeze       (ref_freeze),
      .ref_step_target  (ref_step_target),
      .target_sel       (target_sel),
      .swap_req         (swap_req),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd_type     (phy_cmd_type),
      .phy_rd_valid     (phy_rd_valid),
      .phy_wr_valid     (phy_wr_valid),
      .phy_train_phy_req(phy_train_phy_req),
      .phy_freq_req     (phy_freq_req),
      .phy_freq_point   (phy_freq_point),
      .phy_freq_ack     (phy_freq_ack),
      .init_busy        (init_busy),
      .run_req          (run_req),
      .run_entry        (run_entry),
      .run_channels     (run_channels),
      .uc_point         (uc_point),
      .init_maint_valid (init_maint_valid),
      .init_maint_type  (init_maint_type),
      .init_maint_rank  (init_maint_rank),
      .init_maint_bank  (init_maint_bank),
      .init_maint_mra   (init_maint_mra),
      .init_maint_mrd   (init_maint_mrd),
      .init_maint_ready (init_maint_ready),
      .maint_valid      (maint_valid),
      .maint_type       (maint_type),
      .maint_rank       (maint_rank),
      .maint_bank       (maint_bank),
      .maint_mra        (maint_mra),
      .maint_mrd        (maint_mrd),
      .maint_ready      (maint_ready)
  );

  // =====================================================================
  // CHECKS
  // =====================================================================

  longint cycle = 0;
  longint checks = 0;
  int errors = 0;

  `include "kmc_check.svh"

  // =====================================================================
  // SETTINGS OF THE RUN
  // =====================================================================

  int pd_idle, sr_idle;
  bit pd_enable, sr_enable, sw_sr;
  int arrival_percent;  // chance per cycle of a new request while busy
  int busy_percent;  // chance per cycle that a quiet rank turns busy
  int owed_percent;
  int exit_refresh_percent;  // chance that a switch exit meets an urgent refresh
  int exit_refreshes;
  int switch_percent;
  int train_percent;
  int freq_max;

  function automatic void drive_settings();
    logic [`KMC_PWRCFG_W-1:0] value = '0;
    value[`KMC_PWR_PD_IDLE] = pd_idle;
    value[`KMC_PWR_SR_IDLE] = sr_idle;
    value[`KMC_PWR_PD_EN] = pd_enable;
    value[`KMC_PWR_SR_EN] = sr_enable;
    value[`KMC_PWR_SW_SR] = sw_sr;
    pwr_cfg <= value;
  endfunction

  // =====================================================================
  // ENVIRONMENT STATE
  // =====================================================================

  // Rank state as kmc_bank shows it, and time since the last power command
  bit pd[NC][NR];
  bit sr[NC][NR];
  bit bank_open[NC][NR];
  int since_entry[NC][NR];
  int since_exit[NC][NR];
  int exit_wait[NC][NR];
  int refresh_left[NC][NR];  // urgent refresh after tXSR, rank_ready low
  int pending[NC][NR];
  bit rank_busy_phase[NC][NR];

  // Requests on their way from the ports, wake hint first
  int arrival_in[NC][NR];

  // Scheduler model: pick register and PHY slots
  bit pick_row[NC];
  bit pick_act[NC];
  bit pick_pre[NC];
  int pick_row_rank[NC];
  int pick_col_rank[NC];
  int rd_rank[NC][$];
  int wr_rank[NC][$];
  int rank_beats[NC][NR];
  bit pick_col[NC];
  bit pick_write[NC];
  int rd_return[NC][$];
  int wr_return[NC][$];
  int beats_out[NC];

  // Maintenance acceptance
  bit ready_now[NC];

  // Refresh state
  int owed_left[NC][NR];
  int poll_left[NC][NR];

  // Urgency of the refresh state as kmc_ref shows it. Bit i holds the state
  // of cycle k + 4 - i, where k is the cycle that just ended, so ref_due is
  // bit 4 and ref_due_soon the OR of bits 0 to 3.
  bit [4:0] urgent_pipe[NC][NR];
  longint urgent_from[NC][NR];  // forced urgency, from this cycle
  longint urgent_until[NC][NR];  // to this one, excluded
  bit prompt_entry;  // PDE and SRE taken in the first cycle they may be
  bit prompt_all;  // every command of our own

  // Wake hint to PDX, from the later of the rise and the end of tCKE
  bit wake_last;
  int wake_wait[NC][NR];  // 0 none, 1 rank in power-down, 2 entry in flight
  longint wake_rise[NC][NR];
  longint pde_phy[NC][NR];
  int wake_pdx_max[3];
  int wake_pdx_samples[3];
  int entry_checks;

  // Switch environment
  bit freq_pending[NC];
  int freq_wait[NC];
  int swap_wait[NC];
  bit swapped[NC];
  int step_wait;
  bit step_target_last;

  // Microcode engine model
  bit routine_on;
  int routine_left;
  bit routine_mrw;
  bit [NC-1:0] routine_channels;
  int routine_entry;
  bit [NC-1:0] mrw_left;

  // =====================================================================
  // INDEPENDENT MODEL OF THE SEQUENCES
  // =====================================================================

  // Idle count per rank and the power goals of the specification
  int idle_count[NC][NR];
  bit goal_pd_last[NC][NR];
  bit goal_sr_last[NC][NR];
  int entry_waiting[NC][NR];
  int exit_waiting[NC][NR];

  // Switch requests and their cost
  bit m_busy;
  bit m_pending;
  longint start_cycle;
  longint freq_cycles;
  bit m_target_sel;
  bit m_resumed;
  longint m_end_cycle;
  longint expect_cost;
  bit expect_done;
  int switches_done;
  int switches_refused;
  longint cost_sum;
  int cost_max;

  // Job being run by the DUT, as seen at the ports
  typedef enum int {
    NO_JOB,
    TRAIN_JOB,
    SWITCH_JOB
  } job_t;
  job_t job;
  bit [NC-1:0] job_channels;
  int routines_done;
  bit freq_seen;
  bit swap_seen;
  bit [NC-1:0] train_asked;
  longint job_start;
  longint exit_usable;  // cycle every rank of a switch was past tXSR, or -1
  int trainings;

  // Power state coverage
  int pd_entries, sr_entries, pd_exits, sr_exits;

  function automatic bit awake(int c, int r);
    return !pd[c][r] && !sr[c][r];
  endfunction

  function automatic bit usable(int c, int r);
    return awake(c, r) && since_exit[c][r] >= exit_wait[c][r];
  endfunction

  function automatic bit free(int c, int r);
    return usable(c, r) && refresh_left[c][r] == 0;
  endfunction

  function automatic int threshold(int value);
    return value == 0 ? 1 : value;
  endfunction

  function automatic bit channel_held(int c);
    return traffic_hold[c];
  endfunction

  // =====================================================================
  // CLOCKED ENVIRONMENT AND CHECKS
  // =====================================================================

  int reset_cycles = 4;

  always @(posedge clk) begin
    drive_settings();
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= 1'b0;
      env_reset();
    end else begin
      if (rst_n) begin
        observe();
        drive();
      end
      rst_n <= 1'b1;
    end
    cycle++;
  end

  function automatic void env_reset();
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NR; r++) begin
        pd[c][r] = 0;
        sr[c][r] = 0;
        bank_open[c][r] = 0;
        since_entry[c][r] = 1000;
        since_exit[c][r] = 1000;
        exit_wait[c][r] = 0;
        refresh_left[c][r] = 0;
        pending[c][r] = 0;
        rank_busy_phase[c][r] = 0;
        arrival_in[c][r] = 0;
        owed_left[c][r] = 0;
        poll_left[c][r] = 0;
        idle_count[c][r] = 0;
        goal_pd_last[c][r] = 0;
        goal_sr_last[c][r] = 0;
        entry_waiting[c][r] = 0;
        exit_waiting[c][r] = 0;
        urgent_pipe[c][r] = '0;
        urgent_from[c][r] = -1;
        urgent_until[c][r] = -1;
      end
      pick_row[c] = 0;
      pick_act[c] = 0;
      pick_pre[c] = 0;
      pick_col[c] = 0;
      rd_return[c].delete();
      wr_return[c].delete();
      rd_rank[c].delete();
      wr_rank[c].delete();
      for (int r = 0; r < NR; r++) rank_beats[c][r] = 0;
      beats_out[c] = 0;
      ready_now[c] = 0;
      freq_pending[c] = 0;
      swap_wait[c] = 0;
      swapped[c] = 0;
    end
    step_wait = 0;
    step_target_last = 0;
    refused_due = 0;
    expect_refused = 0;
    for (int c = 0; c < NC; c++) own_last[c] = 0;
    routine_on = 0;
    mrw_left = '0;
    m_busy = 0;
    m_pending = 0;
    m_resumed = 0;
    expect_done = 0;
    job = NO_JOB;
    job_channels = '0;
    train_asked = '0;
    rank_pending <= '0;
    rank_pd <= '0;
    rank_sr <= '0;
    rank_ready <= '1;
    ref_owed <= '0;
    ref_due <= '0;
    ref_due_soon <= '0;
    poll_waiting <= '0;
    step_ready <= '1;
    swap_done <= '0;
    phy_cmd_valid <= '0;
    phy_cmd_type <= '0;
    phy_rd_valid <= '0;
    phy_wr_valid <= '0;
    phy_train_phy_req <= '0;
    phy_freq_ack <= '0;
    init_busy <= 1'b0;
    init_maint_valid <= '0;
    maint_ready <= '0;
    switch_start <= 1'b0;
    wake <= 1'b0;
    timing_sel <= 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // OBSERVE THE CYCLE THAT JUST ENDED
  // ---------------------------------------------------------------------

  function automatic void observe();
    bit any_traffic = 0;
    bit any_pending = 0;

    if (switch_refused) switches_refused++;
    for (int c = 0; c < NC; c++) begin
      if (phy_cmd_valid[c*2+1] || (phy_cmd_valid[c*2] && phy_cmd_type[c*2*CMD_W+:CMD_W] == `KMC_CMD_ACT))
        any_traffic = 1;
      for (int r = 0; r < NR; r++) if (rank_pending[c*NR+r]) any_pending = 1;
    end
    observe_job();

    // Cost of the running switch
    if (m_busy && |phy_freq_req) freq_cycles++;
    if (m_busy && m_resumed && !expect_done && (any_traffic || (m_end_cycle < 0 && !any_pending))) begin
      longint raw = cycle - start_cycle - freq_cycles;
      longint xsr = m_target_sel ? xsr1 : xsr0;
      longint net = raw - (xsr + 1) / 2;
      expect_cost = net < 0 ? 0 : net;
      expect_done = 1;
      m_end_cycle = cycle;
    end else if (m_busy && m_resumed && m_end_cycle < 0) begin
      m_end_cycle = 0;  // resumed with requests queued, wait for traffic
    end
    if (switch_done) begin
      check(expect_done, "switch_done without the end of the count");
      check(m_end_cycle == cycle - 1, $sformatf("switch_done %0d cycles after the count ended",
                                                 cycle - m_end_cycle));
      check(switch_cost == expect_cost, $sformatf("switch cost %0d, model %0d", switch_cost,
                                                  expect_cost));
      cost_sum += switch_cost;
      if (switch_cost > cost_max) cost_max = switch_cost;
      switches_done++;
      m_busy = 0;
      expect_done = 0;
      m_resumed = 0;
    end else if (expect_done && m_end_cycle < cycle - 1) begin
      fail("switch_done missing");
      expect_done = 0;
      m_busy = 0;
      m_resumed = 0;
    end
    check(switch_busy == m_busy, $sformatf("switch_busy %0d, model %0d", switch_busy, m_busy));

    // A start in this cycle is taken or refused in the next
    expect_refused = 0;
    if (switch_start) begin
      if (!m_busy && init_done) begin
        m_busy = 1;
        m_pending = 1;
        start_cycle = cycle;
        freq_cycles = 0;
        m_target_sel = !timing_sel;
        m_end_cycle = -1;
      end else begin
        expect_refused = 1;
      end
    end

    observe_wake();
    observe_maint();
    observe_power();
    cfg_last = pwr_cfg;
  endfunction

  // A rise of the wake hint for a request to the rank meets the rank in
  // power-down or with the PREA or PDE of an idle entry presented. The
  // queued request keeps the reason to wake after the hint.
  function automatic void observe_wake();
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NR; r++) begin
        bit entering = maint_valid[c] && !init_maint_valid[c] && maint_rank[c] == r && job == NO_JOB &&
            maint_type[c*CMD_W+:CMD_W] inside {`KMC_CMD_PREA, `KMC_CMD_PDE};
        if (wake && !wake_last && wake_wait[c][r] == 0 && arrival_in[c][r] > 0 && (pd[c][r] || entering)) begin
          wake_wait[c][r] = pd[c][r] ? 1 : 2;
          wake_rise[c][r] = cycle;
          if (!pd[c][r]) pde_phy[c][r] = cycle;
        end else if (wake_wait[c][r] == 2 && !pd[c][r] && !entering) begin
          wake_wait[c][r] = 0;
        end
      end
    end
    wake_last = wake;
  endfunction

  // Settings of the cycle before, in which the DUT chose its command
  logic [`KMC_PWRCFG_W-1:0] cfg_last;

  bit expect_refused;
  bit refused_due;
  bit trace;
  bit owed_paid[NC][NR];
  bit due_paid[NC][NR];
  bit closed_in_job[NC][NR];  // PREA taken in the close step of this job
  int pay_cycles;
  bit [NC-1:0] hold_last;

  // Jobs as seen through hold, the routines and the PHY handshakes
  // The hold of an idle entry is told apart from that of a job by the
  // channel part's own flag
  function automatic bit [NC-1:0] entry_hold();
    return dut.entry_hold;
  endfunction

  function automatic void observe_job();
    bit [NC-1:0] hold = dut.job_hold;
    if (trace && (hold != hold_last || run_req || switch_start || switch_done || |swap_done || |phy_freq_ack))
      $display("%0d: hold %b run %0d start %0d done %0d swap %b ack %b job %0d routines %0d busy %0d state %0d",
               cycle, hold, run_req, switch_start, switch_done, swap_done, phy_freq_ack, job,
               routines_done, m_busy, dut.state_reg);
    hold_last = hold;
    if (job == NO_JOB && hold != '0) begin
      job_start = cycle;
      exit_usable = -1;
      routines_done = 0;
      freq_seen = 0;
      swap_seen = 0;
      // A start taken in the cycle before the hold came too late to win
      // over a training request
      if (m_pending && start_cycle < cycle - 1) begin
        job = SWITCH_JOB;
        job_channels = '1;
        m_pending = 0;
        check(hold == '1, "switch holds only some channels");
      end else begin
        job = TRAIN_JOB;
        job_channels = hold;
        check(train_asked != '0 && (hold & ~train_asked) == '0,
              $sformatf("training job on channels %b, asked %b", hold, train_asked));
        trainings++;
      end
    end
    if (job == SWITCH_JOB && swap_seen && exit_usable < 0) begin
      bit all_usable = 1;
      for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) all_usable &= usable(c, r);
      if (all_usable) exit_usable = cycle;
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        if (job == NO_JOB) owed_paid[c][r] = 0;
        else if (!ref_owed[c*NR+r]) owed_paid[c][r] = 1;
        if (job == NO_JOB) due_paid[c][r] = 0;
        else if (!ref_due[c*NR+r]) due_paid[c][r] = 1;
        if (job == NO_JOB || routines_done != 0 || routine_on) closed_in_job[c][r] = 0;
      end
    if (job != NO_JOB) begin
      check(hold == job_channels || (job == SWITCH_JOB && routines_done == 2 && hold == '0) ||
            (job == TRAIN_JOB && routines_done == 1 && hold == '0),
            $sformatf("hold %b during a job on %b", hold, job_channels));
      if (cycle - job_start > JOB_BOUND) fail("job does not end");
      // REFab payment only for a rank closed by the job, before its first
      // routine, while it owes refresh (training) or is urgent (switch)
      for (int c = 0; c < NC; c++) begin
        for (int r = 0; r < NR; r++) begin
          bit wanted = job == TRAIN_JOB ? ref_owed[c*NR+r] || ref_due[c*NR+r] : ref_due[c*NR+r];
          if (!ref_pay[c*NR+r]) continue;
          pay_cycles++;
          check(job_channels[c] && routines_done == 0 && !routine_on && !run_req && closed_in_job[c][r] && wanted,
                $sformatf("ref_pay on channel %0d rank %0d outside the close step of a job", c, r));
        end
      end
      if (hold == '0) begin
        if (job == SWITCH_JOB) begin
          m_resumed = 1;
        end
        job = NO_JOB;
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (phy_freq_req[c]) begin
        check(job == SWITCH_JOB && routines_done == 1 && !routine_on, "freq_req outside its step");
        check(phy_freq_point[c*2+:2] == (m_target_sel ? point1 : point0), "freq_point is not the target");
        for (int r = 0; r < NR; r++) check(sr[c][r], "freq_req with a rank awake");
        freq_seen = 1;
      end
      if (swap_req[c]) begin
        check(job == SWITCH_JOB && freq_seen && phy_freq_req == '0, "swap_req before every freq_ack");
        for (int r = 0; r < NR; r++) check(sr[c][r], "swap_req with a rank awake");
        swap_seen = 1;
      end
      if (ref_step_target) check(job == SWITCH_JOB && routines_done == 1, "step target outside a switch");
    end
  endfunction

  // Commands taken by the channel in the cycle that ended
  function automatic void observe_maint();
    for (int c = 0; c < NC; c++) begin
      logic [CMD_W-1:0] kind = maint_type[c*CMD_W+:CMD_W];
      int r = maint_rank[c];
      bit own = maint_valid[c] && !init_maint_valid[c];

      if (maint_valid[c] && init_maint_valid[c]) begin
        check(kind == init_maint_type && r == init_maint_rank && maint_mra[c*8+:8] == init_maint_mra &&
              maint_mrd[c*8+:8] == init_maint_mrd, "engine command not passed through");
      end

      if (own && !init_done)
        fail($sformatf("command %0d of our own on channel %0d before initialization ended", kind, c));
      if (init_routine_on && init_maint_valid[c] && ready_now[c]) init_placed[c]++;

      // First cycle of one of our commands: the reason for it
      if (own && !own_last[c]) begin
        // An entry chained to its PREA may land in the first cycle of a job
        if (job != NO_JOB && job_start == cycle && kind inside {`KMC_CMD_PDE, `KMC_CMD_SRE}) begin
          check(taken_last[c] == `KMC_CMD_PREA, "entry at the start of a job without its PREA");
        end else if (job == NO_JOB || !job_channels[c]) begin
          case (kind)
            `KMC_CMD_PREA: begin
              check(goal_pd_last[c][r] || goal_sr_last[c][r],
                    $sformatf("PREA on channel %0d rank %0d with no reason to sleep", c, r));
            end
            `KMC_CMD_PDX, `KMC_CMD_SRX: begin
              check(!(pd[c][r] ? goal_pd_last[c][r] : goal_sr_last[c][r]),
                    $sformatf("exit on channel %0d rank %0d while the rank should sleep", c, r));
            end
            `KMC_CMD_PDE: check(cfg_last[`KMC_PWR_PD_EN], "PDE while power-down is disabled");
            `KMC_CMD_SRE: check(cfg_last[`KMC_PWR_SR_EN] || cfg_last[`KMC_PWR_SW_SR],
                                "SRE while self-refresh is not asked for");
            default: fail($sformatf("command %0d outside a job", kind));
          endcase
        end else if (job == SWITCH_JOB) begin
          case (kind)
            `KMC_CMD_SRE: check(routines_done == 1 && !routine_on, "SRE before the pre routine ended");
            `KMC_CMD_SRX: begin
              if (routines_done == 1) begin
                check(swapped[c], "SRX before the swap");
                check(step_ready == '1, "SRX before the refresh step of the new set is ready");
              end
            end
            `KMC_CMD_PREA: check(routines_done == 0, "PREA after the pre routine");
            `KMC_CMD_PDX: check(routines_done == 0, "PDX late in a switch");
            default: fail($sformatf("command %0d in a switch", kind));
          endcase
        end else begin
          check(kind inside {`KMC_CMD_PDX, `KMC_CMD_SRX, `KMC_CMD_PREA} && routines_done == 0,
                $sformatf("command %0d in training", kind));
        end
      end
      own_last[c] = own && !ready_now[c];

      if (!ready_now[c]) begin
        taken_last[c] = `KMC_CMD_NOP;
        continue;
      end
      taken_last[c] = kind;

      // Taken: check it against the rank state and apply it
      case (kind)
        `KMC_CMD_PREA: begin
          check(awake(c, r), "PREA to a sleeping rank");
          bank_open[c][r] = 0;
          due_paid[c][r] = 0;
          if (job != NO_JOB && job_channels[c] && routines_done == 0) closed_in_job[c][r] = 1;
        end
        `KMC_CMD_PDE: begin
          pde_phy[c][r] = cycle + 1;
          check(awake(c, r) && !bank_open[c][r], "PDE with a bank open or asleep");
          check(rank_beats[c][r] == 0, "PDE with data of the rank in flight");
          pd[c][r] = 1;
          since_entry[c][r] = 0;
          pd_entries++;
        end
        `KMC_CMD_SRE: begin
          check(awake(c, r) && !bank_open[c][r], "SRE with a bank open or asleep");
          check(rank_beats[c][r] == 0, "SRE with data of the rank in flight");
          sr[c][r] = 1;
          since_entry[c][r] = 0;
          if (job == NO_JOB) sr_entries++;
        end
        `KMC_CMD_PDX: begin
          if (wake_wait[c][r] != 0 && prompt_all) begin
            longint start = wake_rise[c][r] > pde_phy[c][r] + T_CKE ? wake_rise[c][r] : pde_phy[c][r] + T_CKE;
            int latency = int'(cycle + 1 - start);
            if (latency > wake_pdx_max[wake_wait[c][r]]) wake_pdx_max[wake_wait[c][r]] = latency;
            wake_pdx_samples[wake_wait[c][r]]++;
          end
          wake_wait[c][r] = 0;
          check(pd[c][r], "PDX outside power-down");
          pd[c][r] = 0;
          since_exit[c][r] = 0;
          exit_wait[c][r] = T_XP;
          pd_exits++;
        end
        `KMC_CMD_SRX: begin
          check(sr[c][r], "SRX outside self-refresh");
          sr[c][r] = 0;
          since_exit[c][r] = 0;
          exit_wait[c][r] = T_XSR;
          sr_exits++;
        end
        `KMC_CMD_MRW: begin
          check(init_maint_valid[c], "MRW not from the engine");
          check(usable(c, r), "MRW to a rank that is not awake");
        end
        default: fail($sformatf("unexpected command %0d", kind));
      endcase
    end
  endfunction

  bit own_last[NC];
  logic [CMD_W-1:0] taken_last[NC];

  // Power goals from the specification, for the cycle that ended
  // Settings as the DUT sees them in this cycle
  function automatic void observe_power();
    int cfg_pd_idle = pwr_cfg[`KMC_PWR_PD_IDLE];
    int cfg_sr_idle = pwr_cfg[`KMC_PWR_SR_IDLE];
    bit cfg_pd = pwr_cfg[`KMC_PWR_PD_EN];
    bit cfg_sr = pwr_cfg[`KMC_PWR_SR_EN];
    bit cfg_sw = pwr_cfg[`KMC_PWR_SW_SR];
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NR; r++) begin
        bit active = rank_pending[c*NR+r] || wake;
        int count = idle_count[c][r];
        bit pd_reached = cfg_pd && count != 0 && count >= cfg_pd_idle;
        bit sr_reached = cfg_sr && count != 0 && count >= cfg_sr_idle;
        bit owed = ref_owed[c*NR+r];
        bit want_sr = init_done && (!owed || rank_sr[c*NR+r]) && !rank_pending[c*NR+r] &&
            (cfg_sw || (sr_reached && !wake));
        bit want_pd = init_done && !owed && !poll_waiting[c*NR+r] && !active && pd_reached;
        bit free = !(job != NO_JOB && job_channels[c]) && !(traffic_hold[c] && !entry_hold()[c]);

        goal_pd_last[c][r] = want_pd && !want_sr;
        goal_sr_last[c][r] = want_sr;
        idle_count[c][r] = active ? 0 : (count == 65535 ? count : count + 1);

        // Liveness: a rank that should sleep does so, and one that should
        // be awake wakes, within a bound
        if (free && awake(c, r) && (want_pd || want_sr) && beats_out[c] == 0) entry_waiting[c][r]++;
        else entry_waiting[c][r] = 0;
        if (free && ((pd[c][r] && !want_pd) || (sr[c][r] && !want_sr))) exit_waiting[c][r]++;
        else exit_waiting[c][r] = 0;
        if (entry_waiting[c][r] > ENTRY_BOUND)
          fail($sformatf("channel %0d rank %0d never enters its power state", c, r));
        if (exit_waiting[c][r] > EXIT_BOUND)
          fail($sformatf("channel %0d rank %0d never leaves its power state", c, r));
        if (entry_waiting[c][r] > ENTRY_BOUND || exit_waiting[c][r] > EXIT_BOUND) begin
          entry_waiting[c][r] = 0;
          exit_waiting[c][r] = 0;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // DRIVE THE NEXT CYCLE
  // ---------------------------------------------------------------------

  function automatic void drive();
    logic [NC*NR-1:0] next_pending = '0;
    logic [NC*NR-1:0] next_owed = '0;
    logic [NC*NR-1:0] next_due = '0;
    logic [NC*NR-1:0] next_due_soon = '0;
    bit entry_taken[NC];
    int entry_rank[NC];
    logic [NC*NR-1:0] next_poll = '0;
    logic [NC*NR-1:0] next_ready = '0;
    logic [NC*2-1:0] next_valid = '0;
    logic [NC*2*CMD_W-1:0] next_type = '0;
    logic [NC-1:0] next_rd = '0;
    logic [NC-1:0] next_wr = '0;
    logic [NC-1:0] next_maint_ready = '0;
    logic [NC-1:0] next_freq_ack = '0;
    logic [NC-1:0] next_swap_done = '0;
    bit next_wake = 0;

    switch_refused_check();

    for (int c = 0; c < NC; c++) begin
      bit row_taken = 0;

      // Maintenance acceptance, one command a cycle, never right after a take.
      // The scheduler takes maintenance first, so with prompt_entry a PDE or
      // SRE goes in the first cycle its rank allows it, and with prompt_all
      // every command of our own does.
      entry_taken[c] = 0;
      entry_rank[c] = maint_rank[c];
      if (maint_valid[c] && !ready_now[c] && ($urandom_range(3) != 0 || (prompt_entry &&
          maint_type[c*CMD_W+:CMD_W] inside {`KMC_CMD_PDE, `KMC_CMD_SRE}) ||
          (prompt_all && !init_maint_valid[c]))) begin
        logic [CMD_W-1:0] kind = maint_type[c*CMD_W+:CMD_W];
        int r = maint_rank[c];
        bit flag;
        case (kind)
          `KMC_CMD_PDX: flag = pd[c][r] && since_entry[c][r] >= T_CKE;
          `KMC_CMD_SRX: flag = sr[c][r] && since_entry[c][r] >= T_SR;
          `KMC_CMD_PDE, `KMC_CMD_SRE: flag = free(c, r) && !bank_open[c][r];
          default: flag = free(c, r);
        endcase
        // The scheduler holds every command but PDX and SRX while a refresh
        // of its rank is due
        if (ref_due[c*NR+r] && !(kind inside {`KMC_CMD_PDX, `KMC_CMD_SRX})) flag = 0;
        if (flag) begin
          next_maint_ready[c] = 1;
          row_taken = 1;
          entry_taken[c] = !init_maint_valid[c] && (kind inside {`KMC_CMD_PDE, `KMC_CMD_SRE} ||
                                                    (kind == `KMC_CMD_PREA && (job == NO_JOB || !job_channels[c])));
        end
      end
      ready_now[c] = next_maint_ready[c];

      // PHY slots from the pick register of the last cycle
      if (pick_row[c]) begin
        next_valid[c*2] = 1;
        next_type[c*2*CMD_W+:CMD_W] = pick_act[c] ? `KMC_CMD_ACT : `KMC_CMD_PRE;
        if (pick_act[c]) bank_open[c][pick_row_rank[c]] = 1;
        else bank_open[c][pick_row_rank[c]] = 0;
      end
      if (pick_col[c]) begin
        next_valid[c*2+1] = 1;
        next_type[(c*2+1)*CMD_W+:CMD_W] = pick_write[c] ? `KMC_CMD_WR : `KMC_CMD_RD;
        if (pick_write[c]) begin
          wr_return[c].push_back(int'(cycle) + 1 + WL);
          wr_rank[c].push_back(pick_col_rank[c]);
        end else begin
          rd_return[c].push_back(int'(cycle) + 1 + RL);
          rd_rank[c].push_back(pick_col_rank[c]);
        end
        rank_beats[c][pick_col_rank[c]] += 2;
        beats_out[c] += 2;
      end
      pick_row[c] = 0;
      pick_col[c] = 0;

      // New picks for the next cycle, as the scheduler would make them
      if (!traffic_hold[c]) begin
        for (int r = 0; r < NR; r++) begin
          bit blocked = maint_valid[c] && maint_rank[c] == r;
          if (!row_taken && !blocked && free(c, r) && pending[c][r] > 0 && !bank_open[c][r] &&
              $urandom_range(2) == 0) begin
            pick_row[c] = 1;
            pick_act[c] = 1;
            pick_row_rank[c] = r;
            row_taken = 1;
          end else if (!row_taken && !blocked && free(c, r) && pending[c][r] == 0 && bank_open[c][r] &&
                       $urandom_range(20) == 0) begin
            pick_row[c] = 1;
            pick_act[c] = 0;
            pick_row_rank[c] = r;
            row_taken = 1;
          end else if (!pick_col[c] && !blocked && free(c, r) && bank_open[c][r] && pending[c][r] > 0 &&
                       $urandom_range(1) == 0) begin
            pick_col[c] = 1;
            pick_col_rank[c] = r;
            pick_write[c] = $urandom_range(2) == 0;
            pending[c][r]--;
          end
        end
      end

      // Data beats
      begin
        bit rd_beat, wr_beat;
        data_beats(c, rd_beat, wr_beat);
        next_rd[c] = rd_beat;
        next_wr[c] = wr_beat;
      end

      // An entry of our own, with the PREA before it, is on the PHY in the
      // cycle after its take, and no data of the channel may come after it
      if (entry_taken[c]) begin
        entry_checks++;
        check(beats_out[c] == 0 && !pick_col[c],
              $sformatf("%s to channel %0d rank %0d with data of the channel in flight (%0d beats, pick %0d)",
                        kind_name(maint_type[c*CMD_W+:CMD_W]), c, entry_rank[c], beats_out[c], pick_col[c]));
      end

      // Requests, rank by rank
      for (int r = 0; r < NR; r++) begin
        since_entry[c][r]++;
        since_exit[c][r]++;
        if (arrival_in[c][r] > 0) begin
          arrival_in[c][r]--;
          if (arrival_in[c][r] == 0) pending[c][r]++;
        end else if (rank_busy_phase[c][r] && $urandom_range(99) < arrival_percent && pending[c][r] < 6) begin
          arrival_in[c][r] = 3;
          next_wake = 1;
        end
        if ($urandom_range(999) < busy_percent) rank_busy_phase[c][r] = !rank_busy_phase[c][r];
        next_pending[c*NR+r] = pending[c][r] > 0;

        // Refresh owed, served while the rank is awake and not held,
        // and under the hold when it is urgent or the DUT pays it
        if (!sr[c][r]) begin
          if (owed_left[c][r] == 0 && $urandom_range(9999) < owed_percent) owed_left[c][r] = $urandom_range(5, 60);
          if (owed_left[c][r] > 0 && usable(c, r) &&
              (!traffic_hold[c] || ref_pay[c*NR+r] || owed_left[c][r] > 30) &&
              (!traffic_hold[c] || $urandom_range(1) == 0))
            owed_left[c][r]--;
          if (poll_left[c][r] == 0 && $urandom_range(9999) < owed_percent / 2) poll_left[c][r] = $urandom_range(5, 40);
          if (poll_left[c][r] > 0 && usable(c, r) && !traffic_hold[c]) poll_left[c][r]--;
        end
        next_owed[c*NR+r] = owed_left[c][r] > 0;
        urgent_pipe[c][r] = {urgent_pipe[c][r][3:0], (owed_left[c][r] > 30 && !sr[c][r]) ||
                             (cycle + 4 >= urgent_from[c][r] && cycle + 4 < urgent_until[c][r])};
        next_due[c*NR+r] = urgent_pipe[c][r][4];
        next_due_soon[c*NR+r] = |urgent_pipe[c][r][3:0];

        // A PDE or SRE taken now is on the PHY in the cycle after next. The
        // refresh state of that cycle, which self-refresh freezes, and of
        // the one before, which ref_due shows then, must not be urgent.
        if (entry_taken[c] && entry_rank[c] == r && prompt_entry &&
            maint_type[c*CMD_W+:CMD_W] inside {`KMC_CMD_PDE, `KMC_CMD_SRE})
          check(urgent_pipe[c][r][3:2] == 2'b00, $sformatf("%s to channel %0d rank %0d with an urgent refresh waiting",
                                                 kind_name(maint_type[c*CMD_W+:CMD_W]), c, r));
        next_poll[c*NR+r] = poll_left[c][r] > 0;
        // An urgent refresh may take a rank right after its tXSR ends, so
        // rank_ready is high for one cycle and then low for tRFCab
        if (refresh_left[c][r] > 0) refresh_left[c][r]--;
        else if (job == SWITCH_JOB && routines_done == 1 && awake(c, r) && since_exit[c][r] == exit_wait[c][r] + 1 &&
                 $urandom_range(99) < exit_refresh_percent) begin
          refresh_left[c][r] = T_RFC_EXIT;
          exit_refreshes++;
        end
        next_ready[c*NR+r] = free(c, r) && !(ready_now[c] && maint_rank[c] == r);
      end

      // Frequency change and timing set swap
      if (phy_freq_req[c] && !freq_pending[c] && !phy_freq_ack[c]) begin
        freq_pending[c] = 1;
        freq_wait[c] = $urandom_range(2, freq_max);
      end
      if (freq_pending[c]) begin
        if (freq_wait[c] == 0) begin
          next_freq_ack[c] = 1;
          freq_pending[c] = 0;
        end else begin
          freq_wait[c]--;
        end
      end
      if (swap_req[c] && !swapped[c] && !swap_done[c]) begin
        if (swap_wait[c] == 0) swap_wait[c] = $urandom_range(1, 8);
        else if (swap_wait[c] == 1) begin
          next_swap_done[c] = 1;
          swapped[c] = 1;
          swap_wait[c] = 0;
        end else begin
          swap_wait[c]--;
        end
      end
      if (!swap_req[c] && job == NO_JOB) swapped[c] = 0;
    end

    // The timing select follows channel 0's swap
    if (next_swap_done[0]) timing_sel <= !timing_sel;

    // Phase step of kmc_ref, not ready for a while after the target moves
    if (ref_step_target && !step_target_last) step_wait = $urandom_range(0, 60);
    step_target_last = ref_step_target;
    if (step_wait > 0) step_wait--;
    step_ready <= {NC{step_wait == 0}};

    engine();
    requests();

    if (!wake_quiet && !next_wake && $urandom_range(40) == 0) next_wake = 1;
    wake <= next_wake;
    rank_pending <= next_pending;
    ref_owed <= next_owed;
    ref_due <= next_due;
    ref_due_soon <= next_due_soon;
    poll_waiting <= next_poll;
    rank_ready <= next_ready;
    phy_cmd_valid <= next_valid;
    phy_cmd_type <= next_type;
    phy_rd_valid <= next_rd;
    phy_wr_valid <= next_wr;
    maint_ready <= next_maint_ready;
    phy_freq_ack <= next_freq_ack;
    swap_done <= next_swap_done;
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NR; r++) begin
        rank_pd[c*NR+r] <= pd[c][r];
        rank_sr[c*NR+r] <= sr[c][r];
      end
    end
  endfunction

  function automatic string kind_name(logic [CMD_W-1:0] kind);
    case (kind)
      `KMC_CMD_PREA: return "PREA";
      `KMC_CMD_PDE: return "PDE";
      `KMC_CMD_PDX: return "PDX";
      `KMC_CMD_SRE: return "SRE";
      `KMC_CMD_SRX: return "SRX";
      default: return $sformatf("command %0d", kind);
    endcase
  endfunction

  // Two beats per command, read data at RL and write data at WL
  function automatic void data_beats(int c, output bit rd, output bit wr);
    rd = 0;
    wr = 0;
    if (rd_return[c].size() > 0 && (rd_return[c][0] < 0 || rd_return[c][0] <= cycle + 1)) begin
      rd = 1;
      beats_out[c]--;
      rank_beats[c][rd_rank[c][0]]--;
      if (rd_return[c][0] < 0) begin
        void'(rd_return[c].pop_front());
        void'(rd_rank[c].pop_front());
      end
      else rd_return[c][0] = -rd_return[c][0];
    end
    if (wr_return[c].size() > 0 && (wr_return[c][0] < 0 || wr_return[c][0] <= cycle + 1)) begin
      wr = 1;
      beats_out[c]--;
      rank_beats[c][wr_rank[c][0]]--;
      if (wr_return[c][0] < 0) begin
        void'(wr_return[c].pop_front());
        void'(wr_rank[c].pop_front());
      end
      else wr_return[c][0] = -wr_return[c][0];
    end
  endfunction

  function automatic void switch_refused_check();
    check(switch_refused == refused_due, $sformatf("switch_refused %0d, model %0d", switch_refused,
                                                   refused_due));
    refused_due = expect_refused;
  endfunction

  // Microcode engine: a routine runs for a while and may send an MRW to
  // every channel it runs on
  function automatic void engine();
    if (init_routine_on) begin
      init_routine();
      return;
    end
    if (run_req && !init_busy && !routine_on) begin
      bit [1:0] target = m_target_sel ? point1 : point0;
      routine_on = 1;
      routine_left = $urandom_range(2, 30);
      if (routine_left < routine_min) routine_left = routine_min;
      routine_channels = run_channels;
      routine_entry = run_entry;
      routine_mrw = $urandom_range(1);
      mrw_left = '0;
      routine_start_checks(target);
    end
    if (routine_on) begin
      if (routine_mrw && mrw_left == '0 && init_maint_valid == '0) begin
        mrw_left = routine_channels;
        routine_mrw = 0;
        init_maint_type <= `KMC_CMD_MRW;
        init_maint_rank <= $urandom_range(1);
        init_maint_mra <= $urandom;
        init_maint_mrd <= $urandom;
        init_maint_bank <= '0;
      end
      mrw_left = mrw_left & ~(init_maint_valid & init_maint_ready);
      if (routine_left > 0) routine_left--;
      if (routine_left == 0 && mrw_left == '0 && !routine_mrw) begin
        routine_on = 0;
        routines_done++;
        if (job == TRAIN_JOB) begin
          phy_train_phy_req <= phy_train_phy_req & ~routine_channels;
          train_asked = train_asked & ~routine_channels;
        end
      end
    end
    init_maint_valid <= mrw_left;
    init_busy <= routine_on;
  endfunction

  // Initialization routine, one command at a time to every channel, each
  // followed by a wait
  typedef struct {
    logic [CMD_W-1:0] kind;
    int rank;
    int wait_after;
  } uc_step_t;

  int routine_min = 0;  // shortest routine, in cycles
  uc_step_t init_steps[$];
  bit init_routine_on = 0;
  bit [NC-1:0] init_left = '0;
  int init_wait = 0;
  int init_placed[NC];

  function automatic void init_routine();
    init_left = init_left & ~(init_maint_valid & init_maint_ready);
    if (init_left == '0) begin
      if (init_wait > 0) begin
        init_wait--;
      end else if (init_steps.size() > 0) begin
        uc_step_t step = init_steps.pop_front();
        init_maint_type <= step.kind;
        init_maint_rank <= step.rank;
        init_maint_bank <= '0;
        init_maint_mra <= '0;
        init_maint_mrd <= '0;
        init_left = '1;
        init_wait = step.wait_after;
      end else begin
        init_routine_on = 0;
      end
    end
    init_maint_valid <= init_left;
    init_busy <= init_routine_on;
  endfunction

  function automatic void routine_start_checks(bit [1:0] target);
    check(job != NO_JOB, "routine outside a job");
    if (job == SWITCH_JOB && routines_done == 1)
      check(exit_usable >= 0 && cycle - exit_usable <= POST_BOUND,
            $sformatf("post routine %0d cycles after every rank was past tXSR (bound %0d)",
                      exit_usable < 0 ? -1 : cycle - exit_usable, POST_BOUND));
    for (int c = 0; c < NC; c++) begin
      if (!job_channels[c]) continue;
      check(beats_out[c] == 0, $sformatf("routine on channel %0d with data in flight", c));
      for (int r = 0; r < NR; r++) begin
        check(usable(c, r), $sformatf("routine with channel %0d rank %0d not awake", c, r));
        check(!bank_open[c][r], $sformatf("routine with channel %0d rank %0d open", c, r));
        if (job == TRAIN_JOB) check(owed_paid[c][r], "training before the owed refresh was paid");
        if (job == SWITCH_JOB && routines_done == 0)
          check(due_paid[c][r], "pre routine before the urgent refresh after PREA was paid");
      end
    end
    if (job == TRAIN_JOB) begin
      check(run_entry == uc_entry[29:24], "training routine entry");
      check(run_channels == job_channels, "training routine channels");
      check(uc_point == active_point, "training routine point");
    end else if (routines_done == 0) begin
      check(run_entry == uc_entry[13:8], "switch pre routine entry");
      check(run_channels == '1, "switch pre routine channels");
      check(uc_point == target, "switch pre routine point is not the target");
    end else begin
      check(run_entry == uc_entry[21:16], "switch post routine entry");
      check(swap_seen && timing_sel == m_target_sel, "post routine before the swap");
      check(uc_point == target, "switch post routine point");
    end
  endfunction

  // Switch starts and training requests
  function automatic void requests();
    bit start = $urandom_range(9999) < switch_percent;
    if (start && $urandom_range(3) == 0) start_burst = $urandom_range(2, 5);
    if (start_burst > 0) begin
      start = 1;
      start_burst--;
    end
    switch_start <= start;
    for (int c = 0; c < NC; c++) begin
      if (init_done && !phy_train_phy_req[c] && $urandom_range(9999) < train_percent) begin
        phy_train_phy_req[c] <= 1'b1;
        train_asked[c] = 1;
      end
    end
  endfunction

  int start_burst = 0;

  // =====================================================================
  // OWED REFRESH IN SELF-REFRESH
  // =====================================================================

  bit wake_quiet = 0;  // no wake hint of our own

  localparam int SR_OWED_HOLD = 400;
  localparam int SR_OWED_REFRESH = 20;  // refresh cycles owed, paid once awake

  // A rank that comes to owe refresh in self-refresh stays there while none
  // of the exit reasons holds. A queued request then takes it out, and it
  // enters again only once the refresh is paid.
  task automatic sr_owed_case(int c, int r, bit software, bit at_entry);
    int i = NR * c + r;
    int waited;
    bit owed_last;
    string path = software ? "sw_sr_request" : "idle";
    string when = at_entry ? "at SRE" : "later";

    $display("self-refresh with refresh owed: channel %0d rank %0d, %s path, owed %s", c, r, path, when);

    // Quiet environment
    switch_percent = 0;
    train_percent = 0;
    arrival_percent = 0;
    owed_percent = 0;
    exit_refresh_percent = 0;
    wake_quiet = !software;
    pd_enable = 0;
    sr_enable = 0;
    sw_sr = 0;
    waited = 0;
    do begin
      bit busy;
      @(negedge clk);
      busy = job != NO_JOB || m_busy || traffic_hold != '0;
      for (int cc = 0; cc < NC; cc++)
        for (int rr = 0; rr < NR; rr++)
          busy |= pending[cc][rr] > 0 || arrival_in[cc][rr] > 0 || owed_left[cc][rr] > 0 || poll_left[cc][rr] > 0;
      if (!busy) break;
    end while (++waited < 5000);
    check(waited < 5000, "environment does not settle before the owed refresh case");

    // Entry
    sr_idle = 30;
    sr_enable = !software;
    sw_sr = software;
    waited = 0;
    while (!sr[c][r] && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    check(sr[c][r], $sformatf("channel %0d rank %0d does not enter self-refresh", c, r));
    if (!at_entry) wait_cycles(50);
    owed_left[c][r] = SR_OWED_REFRESH;
    $display("%0d: refresh owed from the next cycle", cycle);

    // Hold with no exit reason
    for (int n = 0; n < SR_OWED_HOLD; n++) begin
      @(negedge clk);
      if (n > 0) check(ref_owed[i], "ref_owed not held in self-refresh");
      check(!rank_pending[i] && (traffic_hold & ~entry_hold()) == '0 && job == NO_JOB && (software || !wake),
            "an exit reason holds in the owed refresh case");
      if (maint_valid[c] && !init_maint_valid[c] && maint_type[c*CMD_W+:CMD_W] == `KMC_CMD_SRX &&
          maint_rank[c] == r) begin
        fail($sformatf("SRX to channel %0d rank %0d in self-refresh with refresh owed and no exit reason", c, r));
        break;
      end
      if (!sr[c][r]) begin
        fail($sformatf("channel %0d rank %0d left self-refresh with no exit reason", c, r));
        break;
      end
    end

    // A queued request takes the rank out
    pending[c][r] = 1;
    waited = 0;
    while (sr[c][r] && waited < EXIT_BOUND) begin
      @(negedge clk);
      waited++;
    end
    check(!sr[c][r], $sformatf("channel %0d rank %0d stays in self-refresh with a request queued", c, r));
    $display("%0d: SRX for the request", cycle);

    // The refresh is paid before the rank enters again
    owed_last = 1;
    waited = 0;
    while ((owed_last || !sr[c][r]) && waited < 2000) begin
      @(negedge clk);
      if (owed_last && maint_valid[c] && !init_maint_valid[c] && maint_rank[c] == r &&
          maint_type[c*CMD_W+:CMD_W] inside {`KMC_CMD_PREA, `KMC_CMD_SRE})
        fail($sformatf("entry to channel %0d rank %0d while refresh is owed", c, r));
      owed_last = ref_owed[i];
      waited++;
    end
    check(!ref_owed[i] && sr[c][r], $sformatf("channel %0d rank %0d does not pay and enter again", c, r));
    $display("%0d: self-refresh again after the refresh was paid", cycle);

    // Wake every rank
    sr_enable = 0;
    sw_sr = 0;
    wake_quiet = 0;
    wait_cycles(200);
  endtask

  // =====================================================================
  // POWER COMMANDS OF THE INIT ROUTINE
  // =====================================================================

  // Each command of the routine is placed once, nothing of our own comes
  // before init_done, and the routine ends. The rank it leaves in
  // self-refresh is taken out once initialization has ended.
  task automatic init_power_case();
    int waited = 0;
    int steps;
    $display("power commands in the init routine");
    init_steps.delete();
    init_steps.push_back('{`KMC_CMD_PREA, 0, 0});
    init_steps.push_back('{`KMC_CMD_PREA, 1, 0});
    init_steps.push_back('{`KMC_CMD_PDE, 0, 10});
    init_steps.push_back('{`KMC_CMD_PDX, 0, 0});
    init_steps.push_back('{`KMC_CMD_SRE, 1, 20});
    init_steps.push_back('{`KMC_CMD_SRX, 1, 0});
    init_steps.push_back('{`KMC_CMD_PDE, 1, 12});
    init_steps.push_back('{`KMC_CMD_PDX, 1, 0});
    init_steps.push_back('{`KMC_CMD_SRE, 1, 0});
    steps = init_steps.size();
    for (int c = 0; c < NC; c++) init_placed[c] = 0;

    // No traffic before initialization ends
    arrival_percent = 0;
    do begin
      bit busy = 0;
      @(negedge clk);
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++) busy |= pending[c][r] > 0 || arrival_in[c][r] > 0 || rank_beats[c][r] > 0;
      if (!busy) break;
    end while (++waited < 2000);
    waited = 0;
    init_routine_on = 1;
    while (init_routine_on && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(!init_routine_on, "the init routine does not end");
    init_routine_on = 0;
    init_left = '0;
    init_maint_valid <= '0;
    init_busy <= 1'b0;
    for (int c = 0; c < NC; c++)
      check(init_placed[c] == steps, $sformatf("channel %0d placed %0d commands of a routine of %0d",
                                               c, init_placed[c], steps));
    for (int c = 0; c < NC; c++) check(sr[c][1] && awake(c, 0), "ranks not as the init routine left them");
    $display("%0d: init routine ended after %0d cycles", cycle, waited);
    arrival_percent = 30;
  endtask

  // =====================================================================
  // SRE OF A SWITCH AGAINST URGENT REFRESH
  // =====================================================================

  // The SRE of a switch waits for its rank, which an urgent refresh holds
  // for a while, and the refresh state turns urgent again just as the rank
  // is free. The SRE must wait until that refresh is paid as well.
  localparam int SLEEP_BUSY = 60;
  localparam int SLEEP_URGENT = 30;

  task automatic sleep_urgent_case(int c, int r);
    int waited = 0;
    $display("SRE of a switch against urgent refresh: channel %0d rank %0d", c, r);
    quiet_env();
    prompt_entry = 1;
    routine_min = 20;
    switch_start <= 1'b1;
    @(negedge clk);
    switch_start <= 1'b0;
    // The rank turns busy in the pre routine, once its MRW is out, and stays
    // busy into the SRE step
    while (!(routine_on && routines_done == 0 && !routine_mrw && mrw_left == '0) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(routine_on, "switch does not reach its pre routine");
    refresh_left[c][r] = SLEEP_BUSY;
    urgent_from[c][r] = cycle + SLEEP_BUSY - 1;
    urgent_until[c][r] = cycle + SLEEP_BUSY - 1 + SLEEP_URGENT;
    waited = 0;
    while (routine_on && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(refresh_left[c][r] > 2, "the pre routine outlasts the busy rank");
    waited = 0;
    while ((m_busy || job != NO_JOB) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(!m_busy && job == NO_JOB, "switch does not end");
    prompt_entry = 0;
    routine_min = 0;
    urgent_from[c][r] = -1;
    urgent_until[c][r] = -1;
  endtask

  // Wait until nothing moves
  task automatic quiet_env();
    int waited = 0;
    switch_percent = 0;
    train_percent = 0;
    arrival_percent = 0;
    owed_percent = 0;
    exit_refresh_percent = 0;
    pd_enable = 0;
    sr_enable = 0;
    sw_sr = 0;
    do begin
      bit busy;
      @(negedge clk);
      busy = job != NO_JOB || m_busy || traffic_hold != '0;
      for (int cc = 0; cc < NC; cc++)
        for (int rr = 0; rr < NR; rr++)
          busy |= pending[cc][rr] > 0 || arrival_in[cc][rr] > 0 || owed_left[cc][rr] > 0 ||
              poll_left[cc][rr] > 0 || !awake(cc, rr);
      if (!busy) break;
    end while (++waited < 5000);
    check(waited < 5000, "environment does not settle");
  endtask

  // =====================================================================
  // TEST SEQUENCE
  // =====================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic phase(string name, int cycles);
    $display("phase %s: pd_idle %0d sr_idle %0d pd %0d sr %0d sw %0d", name, pd_idle, sr_idle,
             pd_enable, sr_enable, sw_sr);
    wait_cycles(cycles);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    uc_entry = {2'b00, 6'd40, 2'b00, 6'd24, 2'b00, 6'd16, 2'b00, 6'd0};
    point0 = 2'd0;
    point1 = 2'd1;
    xsr0 = 12'd41;
    xsr1 = 12'd28;
    pd_idle = 8;
    sr_idle = 200;
    pd_enable = 0;
    sr_enable = 0;
    sw_sr = 0;
    arrival_percent = 30;
    busy_percent = 20;
    owed_percent = 10;
    exit_refresh_percent = 0;
    exit_refreshes = 0;
    switch_percent = 0;
    train_percent = 0;
    freq_max = 40;
    cost_sum = 0;
    cost_max = 0;
    switches_done = 0;
    switches_refused = 0;
    trainings = 0;
    pay_cycles = 0;
    pd_entries = 0;
    sr_entries = 0;
    pd_exits = 0;
    sr_exits = 0;
    refused_due = 0;
    expect_refused = 0;
    wait_cycles(10);

    // Starts before initialization are refused
    switch_percent = 300;
    phase("before init", 200);
    switch_percent = 0;
    wait_cycles(5);
    init_power_case();
    init_done = 1'b1;

    // Idle power-down of a quiet rank beside reads to the other one
    pd_enable = 1;
    pd_idle = 1;
    prompt_entry = 1;
    prompt_all = 1;
    for (int c = 0; c < NC; c++) begin
      rank_busy_phase[c][0] = 1;
      rank_busy_phase[c][1] = 0;
    end
    busy_percent = 0;
    arrival_percent = 8;
    owed_percent = 0;
    phase("power-down beside traffic", 12000);
    $display("wake hint to PDX: at most %0d cycles for a rank in power-down (%0d samples), %0d with an entry in flight (%0d samples)",
             wake_pdx_max[1], wake_pdx_samples[1], wake_pdx_max[2], wake_pdx_samples[2]);
    prompt_entry = 0;
    prompt_all = 0;
    arrival_percent = 30;
    owed_percent = 10;
    busy_percent = 20;
    pd_idle = 8;

    // Power-down alone, then with self-refresh, then software request
    pd_enable = 1;
    phase("power-down", 20000);
    pd_idle = 0;
    phase("power-down at once", 10000);
    sr_enable = 1;
    pd_idle = 20;
    sr_idle = 120;
    busy_percent = 8;
    phase("both", 30000);
    sw_sr = 1;
    phase("software self-refresh", 15000);
    sw_sr = 0;
    sr_idle = 5;
    pd_idle = 30;
    phase("self-refresh before power-down", 15000);

    // Switches, alone and among power modes and training
    pd_enable = 0;
    sr_enable = 0;
    busy_percent = 20;
    switch_percent = 15;
    exit_refresh_percent = 50;
    phase("switches under traffic", 40000);
    train_percent = 8;
    phase("switches and training", 40000);
    // The refresh is not in the power-state model, so it stops here
    exit_refresh_percent = 0;
    pd_enable = 1;
    sr_enable = 1;
    pd_idle = 10;
    sr_idle = 60;
    busy_percent = 10;
    phase("everything", 60000);
    freq_max = 3;
    arrival_percent = 0;
    phase("fast lock, no traffic", 20000);
    arrival_percent = 30;
    sw_sr = 1;
    phase("switches from self-refresh", 30000);
    sw_sr = 0;
    switch_percent = 0;
    train_percent = 0;
    phase("drain", 5000);

    // Reset in the middle of a switch
    switch_percent = 10000;
    wait_cycles(2);
    switch_percent = 0;
    wait_cycles(200 + $urandom_range(200));
    reset_cycles = 3;
    wait_cycles(4);
    switch_percent = 15;
    phase("after reset", 20000);
    switch_percent = 0;
    phase("end", 5000);

    sr_owed_case(0, 0, 0, 1);
    sr_owed_case(NC - 1, 1, 1, 0);
    sr_owed_case(0, 1, 0, 0);
    sr_owed_case(NC - 1, 0, 1, 1);
    sleep_urgent_case(0, 0);
    sleep_urgent_case(NC - 1, 1);

    $display("switches %0d (cost mean %0d, max %0d), refused %0d, trainings %0d, urgent refresh after tXSR %0d",
             switches_done, switches_done == 0 ? 0 : cost_sum / switches_done, cost_max, switches_refused, trainings,
             exit_refreshes);
    $display("power-down %0d entries %0d exits, self-refresh %0d entries %0d exits, REFab payment %0d cycles",
             pd_entries, pd_exits, sr_entries, sr_exits, pay_cycles);
    if (switches_done < 10 || switches_refused < 5 || trainings < 5 || exit_refreshes < 5 || pd_entries < 20 ||
        sr_entries < 10 || pd_exits < 20 || sr_exits < 10 || pay_cycles < 20)
      fail("a sequence was exercised too rarely");
    $display("entries checked for data in flight %0d", entry_checks);
    if (entry_checks < 50) fail("too few entries checked for data in flight");
    $display("checks %0d errors %0d", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED: %0d errors, %0d checks", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
