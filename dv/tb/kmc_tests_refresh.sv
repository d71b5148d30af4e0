  // REFRESH DEADLINE START
  // The net ages banks from the end of initialization, the rise of
  // STATUS.init_done, because the controller refreshes only from then on.
  import "DPI-C" function void petri_refresh_start(
    input int channel,
    input longint cycle
  );

  bit init_done_last;

  always @(posedge clk) begin
    bit done;
    done = rst_n && u_dut.u_build.u_top.init_done;
    if (done && !init_done_last)
      for (int c = 0; c < NUM_CHANNELS; c++) petri_refresh_start(c, cycle);
    init_done_last <= done;
  end

  // POSTPONED REFRESH COUNT
  // The refresh checker of each channel counts, from debt alone, the
  // intervals that found a refresh owed. CNT_REF_POSTPONED must hold exactly
  // that sum when it is read with no interval near, so the read is placed
  // at least 8 cycles after the last carry of any rank and 12 before the next.
  localparam bit [11:0] REG_POSTPONED_COUNT = 12'h400 + 12'(4 * 9);
  localparam bit [11:0] REG_OVERRUN_COUNT = 12'h400 + 12'(4 * 19);
  localparam int QUIET_AFTER = 8;
  localparam int QUIET_BEFORE = 12;

  longint postponed_seen[NUM_CHANNELS][2];
  longint postponed_both[NUM_CHANNELS];
  int     since_carry[NUM_CHANNELS];
  int     carry_in[NUM_CHANNELS][2];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_postponed
    for (genvar r = 0; r < 2; r++) begin : g_rank
      assign postponed_seen[c][r] =
          u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_ref.u_kmc_ref_chk.postponed_seen[r];
      assign carry_in[c][r] = u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_ref.u_kmc_ref_chk.cycles_to_carry[r];
    end
    assign postponed_both[c] = u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_ref.u_kmc_ref_chk.postponed_both;
    assign since_carry[c] = u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_ref.u_kmc_ref_chk.since_carry;
  end

  function automatic bit refresh_quiet();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (since_carry[c] < QUIET_AFTER) return 1'b0;
      for (int r = 0; r < 2; r++) if (carry_in[c][r] < QUIET_BEFORE) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_postponed_count(string what);
    bit [31:0] value;
    bit [31:0] overruns;
    longint seen;
    longint both;
    int waited;
    waited = 0;
    while (!refresh_quiet() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!refresh_quiet()) begin
      tb_error($sformatf("%s: no cycle away from every refresh interval within %0d cycles", what, waited));
      return;
    end
    u_fw.read_reg(REG_POSTPONED_COUNT, value);
    seen = 0;
    both = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      seen += postponed_seen[c][0] + postponed_seen[c][1];
      both += postponed_both[c];
    end
    u_fw.read_reg(REG_OVERRUN_COUNT, overruns);
    $display("[%0d] %s: CNT_REF_POSTPONED %0d, %0d postponed intervals seen (%0d cycles with both ranks of a channel), CNT_REF_OVERRUN %0d",
             cycle, what, value, seen, both, overruns);
    if (overruns != 0) tb_error($sformatf("%s: %0d refresh overruns, which debt alone cannot show", what, overruns));
    if (longint'(value) != seen)
      tb_error($sformatf("%s: CNT_REF_POSTPONED %0d, %0d postponed intervals seen", what, value, seen));
    if (seen == 0) tb_error($sformatf("%s: no refresh was postponed", what));
  endtask

  // URGENT REFRESH OF BOTH RANKS AT ONCE
  // One open row in every bank of both ranks takes row hits from every port,
  // so a normal refresh never closes its bank and debt climbs to P on both
  // ranks. Both ranks start refresh at the same COMMIT and run at 4x from the
  // init MRR, so they reach P in the same interval and tie. Rank 0 is served
  // first on a tie, and rank 1 must still meet its deadline.
  //
  // Refresh rule of the fast point at 4x, interval / 4 against S + 16 ticks:
  //   per-bank  561 / 4 = 140.25 >= max(tpbR2pbR 104, max(tRAS 49, tWR 36, tRTP 9) + tRPpb 21) + 16 = 120
  //   all-bank 4492 / 4 = 1123   >= max(tRFCab 322,   max(tRAS 49, tWR 36, tRTP 9) + tRPab 24) + 16 = 338
  // Both ranks share only the row slot, three commands a rank per interval
  // (PRE, refresh, ACT), so the set obeys the rule and refresh must keep up.
  localparam int TIE_WINDOW = 64;
  localparam int TIE_MINIMUM = 10;

  task automatic urgent_ranks_phase(int gran, string what);
    traffic_t hits;
    int pairs;
    int slowest;
    u_fw.defaults(1'b0);
    u_fw.timing[0].gran = gran;
    u_fw.ref0 = u_fw.ref_word(1'b1, 4, 4, 1'b1);
    u_fw.ref1 = 1000;
    phy_mr4[0] = 2;
    phy_mr4[1] = 2;
    $display("[%0d] %s: interval %0d ticks, at 4x %0.2f, service time plus margin %0d", cycle, what,
             u_fw.refresh_interval(0), real'(u_fw.refresh_interval(0)) / 4.0, u_fw.refresh_service(0));
    if (!u_fw.refresh_legal(0)) tb_error($sformatf("%s: the timing set breaks the refresh rule", what));
    boot();

    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++)
        for (int b = 0; b < 16; b++)
          for (int col = 0; col < 32; col += 4) hot_lines.push_back(line_at(c, r, b, 700 + 16 * r + b, col));
    hits = line_traffic(0, 0, 70);
    hits.use_hot = 1'b1;

    clear_refresh_stats();
    clear_logs();
    log_commands = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, hits, -1, 8);
    idle(40000 * scale);
    stop_traffic();
    drain();
    log_commands = 1'b0;
    check_refresh(what);

    // Rank 1 refreshes that closely follow one of rank 0
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      longint rank0_at;
      pairs = 0;
      slowest = 0;
      rank0_at = -1;
      foreach (command_log[c][i]) begin
        phy_cmd_t cmd = command_log[c][i];
        if (!(cmd.kind inside {int'(`KMC_CMD_REFAB), int'(`KMC_CMD_REFPB), int'(`KMC_CMD_REFP2B)})) continue;
        if (cmd.rank == 0) begin
          rank0_at = cmd.cycle;
        end else if (rank0_at >= 0 && cmd.cycle - rank0_at <= longint'(TIE_WINDOW)) begin
          pairs++;
          if (int'(cmd.cycle - rank0_at) > slowest) slowest = int'(cmd.cycle - rank0_at);
          rank0_at = -1;
        end
      end
      $display("[%0d] %s channel %0d: %0d rank 1 refreshes within %0d cycles of rank 0, longest %0d",
               cycle, what, c, pairs, TIE_WINDOW, slowest);
      $display("[%0d] %s channel %0d: longest gap rank 0 %0.3f, rank 1 %0.3f of the deadline", cycle,
               what, c, worst_gap(c, 0), worst_gap(c, 1));
      if (pairs < TIE_MINIMUM)
        tb_error($sformatf("%s: channel %0d saw %0d rank 1 refreshes close behind rank 0, at least %0d expected",
                           what, c, pairs, TIE_MINIMUM));
    end
    clear_logs();

    // Back at 1x the intervals are four times as long, which leaves room
    // for a counter read between them
    set_mr4(0);
    idle(3 * int'(u_fw.ref1));
    check_postponed_count(what);
  endtask

  // Longest refresh gap of any bank of a rank, as a share of its deadline
  function automatic real worst_gap(int c, int r);
    int     gran;
    longint rotation;
    longint deadline;
    longint worst;
    gran = u_fw.timing[0].gran;
    rotation = longint'(gran == int'(`KMC_REFGRAN_AB) ? u_fw.timing[0].refi
        : gran == int'(`KMC_REFGRAN_PB) ? 16 * u_fw.timing[0].refipb : 8 * u_fw.timing[0].refip2b);
    deadline = longint'(int'(u_fw.ref0[7:4]) + 1) * rotation;
    worst = 0;
    /* verilator unroll_disable */
    for (int b = 0; b < 16; b++) if (bank_gap_max[c][r][b] > worst) worst = bank_gap_max[c][r][b];
    return real'(worst) / real'(deadline);
  endfunction

  task automatic test_urgent_ranks();
    urgent_ranks_phase(int'(`KMC_REFGRAN_PB), "urgent ranks per-bank");
    urgent_ranks_phase(int'(`KMC_REFGRAN_AB), "urgent ranks all-bank");
  endtask

  // MR4 POLL BOUND
  // The MRR of a poll must be on the PHY at most 64 cycles after the poll
  // falls due. Polls fall due first in the cycle after the COMMIT that sets
  // REF0.mr4_enable, then every REF1 cycles, alternating ranks.
  localparam int MR4_BOUND = 64;
  localparam int MR4_POLL = 500;

  longint commit_cycles[$];

  task automatic watch_commits();
    fork
      forever begin
        @(posedge clk);
        if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == `KMC_REG_COMMIT &&
            apb_pwdata[0])
          commit_cycles.push_back(cycle);
      end
    join_none
  endtask

  function automatic void check_polls(longint first_due, longint last_cycle);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      phy_cmd_t polls[$];
      int next;
      int rank;
      int worst;
      int checked;
      int due_count;
      foreach (command_log[c][i])
        if (command_log[c][i].kind == int'(`KMC_CMD_MRR) && command_log[c][i].mra == 4) polls.push_back(command_log[c][i]);
      next = 0;
      rank = -1;
      worst = 0;
      checked = 0;
      due_count = 0;
      /* verilator unroll_disable */
      for (longint due = first_due; due + MR4_BOUND < last_cycle; due += longint'(MR4_POLL)) begin
        due_count++;
        while (next < polls.size() && polls[next].cycle < due) begin
          tb_error($sformatf("channel %0d MRR of MR4 at cycle %0d, rank %0d, belongs to no poll", c,
                             polls[next].cycle, polls[next].rank));
          next++;
        end
        if (next >= polls.size() || polls[next].cycle >= due + MR4_POLL) begin
          tb_error($sformatf("channel %0d poll due at cycle %0d: no MRR of MR4 before the next poll, expected by cycle %0d",
                             c, due, due + MR4_BOUND));
          continue;
        end
        if (polls[next].cycle - due > MR4_BOUND)
          tb_error($sformatf("channel %0d poll due at cycle %0d: MRR of MR4 at cycle %0d, %0d cycles late, expected by cycle %0d",
                             c, due, polls[next].cycle, polls[next].cycle - due, due + MR4_BOUND));
        if (rank >= 0 && polls[next].rank != 1 - rank)
          tb_error($sformatf("channel %0d poll due at cycle %0d went to rank %0d, rank %0d expected", c,
                             due, polls[next].rank, 1 - rank));
        rank = polls[next].rank;
        if (int'(polls[next].cycle - due) > worst) worst = int'(polls[next].cycle - due);
        checked++;
        next++;
      end
      $display("[%0d] channel %0d: %0d of %0d MR4 polls issued before the next fell due, longest wait %0d cycles",
               cycle, c, checked, due_count, worst);
      if (checked == 0) tb_error($sformatf("channel %0d: no MR4 poll was checked", c));
      metric($sformatf("mr4_poll_wait_ch%0d", c), real'(worst), real'(MR4_BOUND), 1'b0);
    end
  endfunction

  // One phase of traffic on channel 0 with a temperature step in its middle.
  // Refresh counts are checked per rank against the rate each MR4 result
  // sets from the cycle its data returns.
  task automatic mr4_phase(int read_pct, int code, string what);
    traffic_t t;
    t = line_traffic(0, 1 << 20, read_pct);
    t.channel = 0;
    t.ids = 16;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 8);
    idle(10000 * scale);
    check_refresh({what, " before the step"});
    clear_refresh_stats();
    set_mr4(code);
    idle(12000 * scale);
    check_refresh({what, " after the step"});
    clear_refresh_stats();
    stop_traffic();
  endtask

  task automatic test_mr4_bound();
    longint first_due;
    u_fw.defaults(1'b0);
    u_fw.ref0 = u_fw.ref_word(1'b1, 4, 4, 1'b0);
    u_fw.ref1 = MR4_POLL;
    boot();
    watch_commits();

    clear_logs();
    log_commands = 1'b1;
    commit_cycles.delete();
    u_fw.set_refresh(1'b1, 4, 4, 1'b1, MR4_POLL);
    if (commit_cycles.size() != 1) begin
      tb_error($sformatf("%0d COMMIT writes seen while polling was enabled, 1 expected", commit_cycles.size()));
      return;
    end
    first_due = commit_cycles[0] + 1;
    clear_refresh_stats();

    mr4_phase(0, 2, "write stream");
    mr4_phase(67, 1, "read/write mix");
    log_commands = 1'b0;
    check_polls(first_due, cycle);
    clear_logs();
    drain();
    set_mr4(0);
  endtask

  // REFRESH OVERRUN
  // Per-bank refresh with intervals of 280 ticks breaks the refresh rule
  // (280 / 4 = 70 against the 120 it needs), which the firmware allows for
  // this test only. Channel 0 stays at 1x, where 280 ticks still hold a
  // refresh every tpbR2pbR of 104 ticks. Channel 1 runs at 4x, so its ranks
  // refresh at most every 104 ticks against an interval every 70, debt
  // reaches +31 and every later interval is an overrun. The expected count
  // comes from the refresh commands on the PHY against the elapsed
  // intervals: the intervals owed beyond 31 at the worst point.
  localparam int OVERRUN_LIMIT = 31;
  localparam int OVERRUN_SLACK = 2;  // interval phase against the count, per rank

  bit     overrun_watch;
  int     overrun_interval;
  longint owed_peak[NUM_CHANNELS][2];

  always @(posedge clk) begin
    if (overrun_watch)
      for (int c = 0; c < NUM_CHANNELS; c++)
        for (int r = 0; r < 2; r++) begin
          longint owed;
          owed = refresh_time[c][r] / overrun_interval - longint'(refresh_commands[c][r]);
          if (owed > owed_peak[c][r]) owed_peak[c][r] = owed;
        end
  end

  function automatic longint overruns_expected(int c, int r);
    return owed_peak[c][r] > OVERRUN_LIMIT ? owed_peak[c][r] - OVERRUN_LIMIT : 0;
  endfunction

  task automatic check_overruns(string what, output longint counted);
    bit [31:0] value;
    longint expected;
    expected = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++) begin
        $display("[%0d] %s: channel %0d rank %0d owed at most %0d intervals, %0d overruns expected",
                 cycle, what, c, r, owed_peak[c][r], overruns_expected(c, r));
        expected += overruns_expected(c, r);
      end
    u_fw.read_reg(REG_OVERRUN_COUNT, value);
    counted = longint'(value);
    $display("[%0d] %s: CNT_REF_OVERRUN %0d, %0d expected", cycle, what, counted, expected);
    if (counted > expected + 2 * OVERRUN_SLACK * NUM_CHANNELS ||
        counted + 2 * OVERRUN_SLACK * NUM_CHANNELS < expected)
      tb_error($sformatf("%s: CNT_REF_OVERRUN %0d, %0d expected from the PHY commands", what,
                         counted, expected));
  endtask

  task automatic test_ref_overrun();
    traffic_t t;
    bit [31:0] value;
    longint counted;
    longint settled;
    u_fw.defaults(1'b0);
    u_fw.timing[0].refipb = 280;
    u_fw.allow_refresh_overload = 1'b1;
    u_fw.ref0 = u_fw.ref_word(1'b1, 4, 0, 1'b1);
    u_fw.ref1 = 1000;
    phy_mr4[0] = 0;
    phy_mr4[NUM_CHANNELS-1] = 2;
    if (u_fw.refresh_legal(0)) tb_error("the overrun test needs a timing set that breaks the refresh rule");
    boot();
    overrun_interval = u_fw.timing[0].refipb;
    foreach (owed_peak[c, r]) owed_peak[c][r] = 0;
    overrun_watch = 1'b1;
    u_fw.write_reg(`KMC_REG_IRQ_ENABLE, 32'(1 << u_fw.IRQ_REF_OVERRUN));

    // Overload until well past saturation
    idle(12000 * scale);
    check_overruns("overload", counted);
    if (counted == 0) tb_error("overload: no refresh overrun was counted");
    if (overruns_expected(0, 0) != 0 || overruns_expected(0, 1) != 0)
      tb_error("overload: channel 0 at 1x owes more than 31 intervals");
    u_fw.read_reg(u_fw.REG_REF_ERR, value);
    $display("[%0d] overload: REF_ERR 0x%08x", cycle, value);
    if (!value[u_fw.REF_ERR_VALID] || !value[u_fw.REF_ERR_OVERFLOW] ||
        int'(value[u_fw.REF_ERR_CHANNEL+:2]) != NUM_CHANNELS - 1 ||
        overruns_expected(NUM_CHANNELS - 1, int'(value[u_fw.REF_ERR_RANK])) == 0)
      tb_error($sformatf("overload: REF_ERR 0x%08x, valid and overflow with channel %0d and an overrun rank expected",
                         value, NUM_CHANNELS - 1));
    u_fw.check_reg(`KMC_REG_IRQ_STATUS, 32'(1 << u_fw.IRQ_REF_OVERRUN), 32'(1 << u_fw.IRQ_REF_OVERRUN));
    if (irq !== 1'b1) tb_error("overload: irq low with IRQ_STATUS.ref_overrun enabled");

    // Overruns go on, so a cleared log and interrupt are set again
    u_fw.write_reg(u_fw.REG_REF_ERR, 32'((1 << u_fw.REF_ERR_VALID) | (1 << u_fw.REF_ERR_OVERFLOW)));
    u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << u_fw.IRQ_REF_OVERRUN));
    idle(2000);
    u_fw.read_reg(u_fw.REG_REF_ERR, value);
    if (!value[u_fw.REF_ERR_VALID] || int'(value[u_fw.REF_ERR_CHANNEL+:2]) != NUM_CHANNELS - 1)
      tb_error($sformatf("overload after the clear: REF_ERR 0x%08x, a new overrun expected", value));
    u_fw.check_reg(`KMC_REG_IRQ_STATUS, 32'(1 << u_fw.IRQ_REF_OVERRUN), 32'(1 << u_fw.IRQ_REF_OVERRUN));

    // Back at 1x the debt is paid, the overruns stop, and the clears hold
    set_mr4(0);
    idle(3 * int'(u_fw.ref1) + 8000);
    check_overruns("after cooling", settled);
    u_fw.write_reg(u_fw.REG_REF_ERR, 32'((1 << u_fw.REF_ERR_VALID) | (1 << u_fw.REF_ERR_OVERFLOW)));
    u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << u_fw.IRQ_REF_OVERRUN));
    idle(4000);
    u_fw.check_reg(u_fw.REG_REF_ERR, 32'h0, 32'((1 << u_fw.REF_ERR_VALID) | (1 << u_fw.REF_ERR_OVERFLOW)));
    u_fw.check_reg(`KMC_REG_IRQ_STATUS, 32'h0, 32'(1 << u_fw.IRQ_REF_OVERRUN));
    u_fw.check_reg(REG_OVERRUN_COUNT, 32'(settled));
    if (irq !== 1'b0) tb_error("after cooling: irq high with nothing pending");
    overrun_watch = 1'b0;

    // Traffic after the overload
    t = line_traffic(0, 1 << 16, 50);
    start_traffic(0, t, 200, 8);
    wait_traffic();
  endtask

  `KMC_TOP_TEST("urgent_ranks", test_urgent_ranks())
  `KMC_TOP_TEST("ref_overrun", test_ref_overrun())
  `KMC_TOP_TEST("mr4_bound", test_mr4_bound())
