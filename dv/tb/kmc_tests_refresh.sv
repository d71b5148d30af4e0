  // URGENT REFRESH OF BOTH RANKS AT ONCE
  // One open row in every bank of both ranks takes row hits from every port,
  // so a normal refresh never closes its bank and debt climbs to P on both
  // ranks. Both ranks start refresh at the same COMMIT and run at 4x from the
  // init MRR, so they reach P in the same interval and tie. Rank 0 is served
  // first on a tie, and rank 1 must still meet its deadline.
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

    // Cool the device back to 1x and let both ranks poll it, because the
    // protocol model keeps the MR4 rate across the next DRAM reset and would
    // age the banks at 4x through the next initialization.
    set_mr4(0);
    idle(2 * u_fw.ref1 + 500);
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

  `KMC_TOP_TEST("urgent_ranks", test_urgent_ranks())
  `KMC_TOP_TEST("mr4_bound", test_mr4_bound())
