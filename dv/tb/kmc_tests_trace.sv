  // TRACE TESTS
  localparam int TRACE_REACH_MIN = 20;  // tight spacings a run must show
  localparam int TRACE_CACHE_LINES = 32;

  function automatic longint trace_tick(phy_cmd_t cmd);
    return 2 * cmd.cycle + longint'(cmd.slot);
  endfunction

  // FOUR-ACTIVATE WINDOW
  // tFAW is set well above four tRRD, and row misses over every bank of one rank keep ACTs
  // waiting on it. The net and the protocol checker judge every ACT. Spans of five ACTs within
  // 8 ticks of tFAW show that the limit was reached, so a loose tFAW would be seen.
  task automatic test_trace_faw();
    traffic_t misses;
    longint   acts[$];
    int       faw;
    int       tight;
    u_fw.defaults(1'b0);
    minimum_timing(0);
    u_fw.timing[0].rrd = 4;
    u_fw.timing[0].faw = 40;
    faw = u_fw.timing[0].faw;
    boot();

    hot_lines.delete();
    /* verilator unroll_disable */
    for (int bank = 0; bank < 16; bank++)
      for (int k = 0; k < 8; k++) hot_lines.push_back(line_at(0, 0, bank, 1000 + 37 * k, k % 4));
    misses = line_traffic(0, 0, 100);
    misses.use_hot = 1'b1;

    clear_logs();
    log_commands = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, misses, 1600 / NUM_PORTS * scale, 8);
    wait_traffic();
    drain();
    log_commands = 1'b0;

    foreach (command_log[0][i])
      if (command_log[0][i].kind == `KMC_CMD_ACT && command_log[0][i].rank == 0)
        acts.push_back(trace_tick(command_log[0][i]));
    tight = 0;
    /* verilator unroll_disable */
    for (int i = 4; i < acts.size(); i++) if (acts[i] - acts[i-4] <= longint'(faw + 8)) tight++;
    $display("[%0d] tFAW %0d ticks: %0d ACTs to rank 0, %0d five-ACT spans within 8 ticks of tFAW",
             cycle, faw, acts.size(), tight);
    if (tight < TRACE_REACH_MIN)
      tb_error($sformatf("only %0d five-ACT spans reached tFAW, at least %0d expected", tight,
                         TRACE_REACH_MIN));
  endtask

  // ACT AFTER A PER-BANK REFRESH
  // Short per-bank intervals and row misses on every bank put ACTs to other banks right behind
  // each REFPB. tpbR2act is longer than one cycle, so an ACT picked in the cycle after the
  // refresh pick breaks it.
  task automatic test_trace_pbr2act();
    traffic_t misses;
    longint   last_refresh[NUM_CHANNELS][2];
    int       refresh_bank[NUM_CHANNELS][2];
    int       close_behind;
    int       refreshes;
    int       window;
    u_fw.defaults(1'b0);
    minimum_timing(0);
    u_fw.timing[0].gran = `KMC_REFGRAN_PB;
    u_fw.timing[0].pbr2act = 6;
    u_fw.timing[0].refipb = 160;
    u_fw.ref0 = u_fw.ref_word(1'b1, 2, 0, 1'b1);
    window = u_fw.timing[0].pbr2act + 8;
    boot();

    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int rank = 0; rank < 2; rank++)
        for (int bank = 0; bank < 16; bank++)
          for (int k = 0; k < 4; k++) hot_lines.push_back(line_at(c, rank, bank, 700 + 53 * k, k));
    misses = line_traffic(0, 0, 80);
    misses.use_hot = 1'b1;

    clear_refresh_stats();
    clear_logs();
    log_commands = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, misses, -1, 8);
    idle(20000 * scale);
    stop_traffic();
    drain();
    log_commands = 1'b0;
    check_refresh("tpbR2act");

    close_behind = 0;
    refreshes = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < 2; r++) last_refresh[c][r] = -1;
      foreach (command_log[c][i]) begin
        phy_cmd_t cmd = command_log[c][i];
        if (cmd.kind == `KMC_CMD_REFPB) begin
          refreshes++;
          last_refresh[c][cmd.rank] = trace_tick(cmd);
          refresh_bank[c][cmd.rank] = cmd.bank;
        end else if (cmd.kind == `KMC_CMD_ACT && last_refresh[c][cmd.rank] >= 0) begin
          if (cmd.bank != refresh_bank[c][cmd.rank] &&
              trace_tick(cmd) - last_refresh[c][cmd.rank] <= longint'(window))
            close_behind++;
          last_refresh[c][cmd.rank] = -1;
        end
      end
    end
    $display("[%0d] %0d REFPB, %0d followed by an ACT to another bank within %0d ticks", cycle,
             refreshes, close_behind, window);
    if (close_behind < TRACE_REACH_MIN)
      tb_error($sformatf("only %0d ACTs came within %0d ticks of a REFPB, at least %0d expected",
                         close_behind, window, TRACE_REACH_MIN));
  endtask

  // CHECK-BYTE CACHE SIZE
  // One data line of each of 32 check-byte lines per channel is read, one burst at a time, then
  // another data line under the same check bytes. The first pass must fill each check-byte line
  // once and the second must find all 32 in the cache, with nothing else using it.
  function automatic longint trace_cache_line(int channel, int index, int lcol);
    return line_at(channel, index % 2, (index / 2) % 16, 30000 + index, lcol);
  endfunction

  task automatic test_trace_ecc_cache();
    int fills[NUM_CHANNELS];
    int expected;
    u_fw.defaults(1'b1);
    boot();
    /* verilator unroll_disable */
    for (int pass = 0; pass < 2; pass++) begin
      clear_logs();
      log_commands = 1'b1;
      /* verilator unroll_disable */
      for (int i = 0; i < TRACE_CACHE_LINES; i++) begin
        /* verilator unroll_disable */
        for (int c = 0; c < NUM_CHANNELS; c++)
          queue_read((i + c) % NUM_PORTS, c, trace_cache_line(c, i, pass == 0 ? 0 : 5), 2, 5,
                     BURST_INCR);
        drain();
      end
      idle(50);
      log_commands = 1'b0;

      expected = pass == 0 ? TRACE_CACHE_LINES : 0;
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        fills[c] = 0;
        foreach (command_log[c][k])
          if (command_log[c][k].kind == `KMC_CMD_RD && command_log[c][k].col >= 28) fills[c]++;
        $display("[%0d] cache pass %0d channel %0d: %0d check-byte reads, %0d expected", cycle, pass,
                 c, fills[c], expected);
        if (fills[c] != expected)
          tb_error($sformatf("cache pass %0d channel %0d: %0d check-byte reads, %0d expected", pass, c,
                             fills[c], expected));
      end
    end
  endtask

  // MRW TABLE OF THE TARGET POINT
  // The pre routine runs MRWTBL, which must take the table of the point being switched to. The
  // table data and rank masks are drawn at random, so the two points never agree by chance.
  task automatic test_trace_switch_mrw();
    traffic_t t;
    switch_t  sw;
    u_fw.defaults(1'b0);
    /* verilator unroll_disable */
    for (int point = 0; point < 2; point++)
      for (int i = 0; i < 32; i++)
        if (u_fw.mrw_table[point][i][31]) begin
          u_fw.mrw_table[point][i][7:0] = 8'(range(0, 255));
          u_fw.mrw_table[point][i][25:24] = 2'(range(1, 3));
        end
    phy_freq_latency = 60;
    pwr_boot();
    t = traffic(64'h1500_0000, 2048, 60);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 4);

    /* verilator unroll_disable */
    for (int round = 0; round < 4; round++) begin
      int target_point;
      idle(range(300, 1500));
      target_point = u_fw.timing[1-timing_active].point;
      clear_logs();
      log_commands = 1'b1;
      run_switch(sw, 1'b0, $sformatf("MRW switch %0d", round));
      log_commands = 1'b0;
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int seen[$];
        int expected[$];
        foreach (command_log[c][k])
          if (command_log[c][k].kind == `KMC_CMD_MRW && command_log[c][k].cycle > sw.written &&
              command_log[c][k].cycle < sw.raised)
            seen.push_back((command_log[c][k].rank << 16) | (command_log[c][k].mra << 8) |
                           command_log[c][k].mrd);
        /* verilator unroll_disable */
        for (int i = 0; i < 32; i++) begin
          bit [31:0] entry = u_fw.mrw_table[target_point%2][i];
          if (!entry[31]) continue;
          /* verilator unroll_disable */
          for (int r = 0; r < 2; r++) if (entry[24+r]) expected.push_back(int'({r[0], entry[15:0]}));
        end
        if (seen.size() != expected.size())
          tb_error($sformatf("round %0d channel %0d: switch to point %0d issued %0d MRWs, the table gives %0d",
                             round, c, target_point, seen.size(), expected.size()));
        /* verilator unroll_disable */
        for (int i = 0; i < seen.size() && i < expected.size(); i++)
          if (seen[i] != expected[i])
            tb_error($sformatf("round %0d channel %0d: MRW %0d is 0x%05x, the table of point %0d gives 0x%05x",
                               round, c, i, seen[i], target_point, expected[i]));
      end
    end
    stop_traffic();
    drain();
  endtask

  `KMC_TOP_TEST("trace_faw", test_trace_faw())
  `KMC_TOP_TEST("trace_pbr2act", test_trace_pbr2act())
  `KMC_TOP_TEST("trace_ecc_cache", test_trace_ecc_cache())
  `KMC_TOP_TEST("trace_switch_mrw", test_trace_switch_mrw())
