  // URGENT REFRESH UNDER LONG ROUTINES
  localparam int ROUTINE_POSTPONE = 1;
  localparam int ROUTINE_RATE_CODE = 2;  // MR4 rate code of 4x
  localparam int ROUTINE_POLL = 200;
  localparam int ROUTINE_ENTRIES = 63;  // entries of one MRWTBL word, the index wraps at 32
  localparam int ROUTINE_SWITCH_WORDS = 3;
  localparam int ROUTINE_TRAIN_LIMIT = 20000;
  localparam longint ROUTINE_BASE = 64'h2400_0000;
  localparam int ROUTINE_LINES = 4096;

  // URGENT REFRESH SERVICE
  // Under all-bank refresh, once a bank of a rank has reached the age limit of P rotations, the
  // REFAB of the rank must be on the PHY within S + 16 ticks. Debt can make the refresh urgent earlier, but the
  // testbench does not follow the interval phase, so the wait is counted from the age limit,
  // from the end of the cycle in which it is seen, and no earlier than tXSR after an SRX.
  bit     routine_watch;
  longint routine_urgent_tick[NUM_CHANNELS][2];  // -1 while no bank of the rank is at the limit
  longint routine_awake_tick[NUM_CHANNELS][2];
  longint routine_refab_cycle[NUM_CHANNELS][2];
  bit     routine_reported[NUM_CHANNELS][2];
  longint routine_wait_most;  // ticks
  int     routine_urgent_count;

  function automatic longint routine_start_tick(int c, int r);
    return routine_urgent_tick[c][r] > routine_awake_tick[c][r] ? routine_urgent_tick[c][r] :
        routine_awake_tick[c][r];
  endfunction

  function automatic void routine_served(int c, int r, longint tick);
    longint waited;
    routine_refab_cycle[c][r] = cycle;
    if (routine_urgent_tick[c][r] < 0) return;
    waited = tick - routine_start_tick(c, r);
    if (waited > routine_wait_most) routine_wait_most = waited;
    if (waited > longint'(u_fw.refresh_service(timing_active)) && !routine_reported[c][r])
      tb_error($sformatf("channel %0d rank %0d: REFAB %0d ticks after the age limit, at most S + 16 = %0d",
                         c, r, waited, u_fw.refresh_service(timing_active)));
    routine_urgent_tick[c][r] = -1;
    routine_reported[c][r] = 1'b0;
  endfunction

  // A REFAB of the cycle may not show in the ages yet, so the cycle after it is skipped
  function automatic void routine_follow(int c, int r);
    longint limit;
    if (!age_running[c] || age_rotation[c] == 0 || age_frozen[c][r]) begin
      routine_urgent_tick[c][r] = -1;
      return;
    end
    if (routine_urgent_tick[c][r] < 0 && cycle > routine_refab_cycle[c][r] + 1)
      for (int b = 0; b < 16; b++)
        if (age_at_least(c, r, b, age_postpone())) begin
          routine_urgent_tick[c][r] = 2 * cycle + 2;
          routine_urgent_count++;
          break;
        end
    if (routine_urgent_tick[c][r] < 0 || routine_reported[c][r]) return;
    limit = routine_start_tick(c, r) + longint'(u_fw.refresh_service(timing_active));
    if (2 * cycle > limit) begin
      routine_reported[c][r] = 1'b1;
      tb_error($sformatf("channel %0d rank %0d: no REFAB within S + 16 = %0d ticks of the age limit at tick %0d (cycle %0d)",
                         c, r, u_fw.refresh_service(timing_active), routine_start_tick(c, r),
                         routine_start_tick(c, r) / 2));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !routine_watch) begin
      foreach (routine_urgent_tick[c, r]) begin
        routine_urgent_tick[c][r] = -1;
        routine_awake_tick[c][r] = 0;
        routine_refab_cycle[c][r] = 0;
        routine_reported[c][r] = 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int s = 0; s < 2; s++)
          if (phy_cmd_valid[c*2+s]) begin
            phy_cmd_t cmd;
            longint tick;
            cmd = slot_command(c, s);
            tick = 2 * cycle + s;
            case (cmd.kind)
              `KMC_CMD_REFAB: routine_served(c, cmd.rank, tick);
              `KMC_CMD_SRE: routine_urgent_tick[c][cmd.rank] = -1;
              `KMC_CMD_SRX:
              routine_awake_tick[c][cmd.rank] = tick + longint'(u_fw.timing[timing_active].xsr);
              default: ;
            endcase
          end
        for (int r = 0; r < 2; r++) routine_follow(c, r);
      end
    end
  end

  // SETTINGS
  // Set 0 at 9,200 MT/s and set 1 at the slow point, both with all-bank refresh. Every MRW
  // table entry is valid and goes to both ranks, and MR4 is left out so that its rate code
  // stays as the PHY returns it.
  task automatic routine_settings();
    u_fw.defaults(1'b0);
    u_fw.timing[0].gran = `KMC_REFGRAN_AB;
    u_fw.timing[0].mrd = 17;
    u_fw.timing[0].refi = 4485;
    u_fw.timing[1].gran = `KMC_REFGRAN_AB;
    u_fw.ref0 = u_fw.ref_word(1'b1, ROUTINE_POSTPONE, range(0, 2), 1'b1);
    u_fw.ref1 = ROUTINE_POLL;
    /* verilator unroll_disable */
    for (int point = 0; point < 2; point++)
      for (int i = 0; i < 32; i++)
        u_fw.mrw_table[point][i] = {1'b1, 5'b0, 2'b11, 8'h0, 8'(16 + i), 8'(range(0, 255))};
    u_fw.ucode[u_fw.UC_INIT+3] = u_fw.uc_mrwtbl(0, 32);
    phy_mr4[0] = ROUTINE_RATE_CODE;
    phy_mr4[1] = ROUTINE_RATE_CODE;
    routine_wait_most = 0;
    routine_urgent_count = 0;
  endtask

  // MRWTBL words of 63 entries, each from a random first entry
  function automatic void routine_words(int entry, int words, ref int firsts[$]);
    firsts.delete();
    /* verilator unroll_disable */
    for (int w = 0; w < words; w++) begin
      firsts.push_back(range(0, 31));
      u_fw.ucode[entry+w] = u_fw.uc_mrwtbl(firsts[w], ROUTINE_ENTRIES);
    end
  endfunction

  // MRWs of the words, rank 0 before rank 1 for every entry
  function automatic void routine_expected(int point, int firsts[$], ref int expected[$]);
    expected.delete();
    foreach (firsts[w])
      for (int k = 0; k < ROUTINE_ENTRIES; k++) begin
        bit [31:0] entry = u_fw.mrw_table[point%2][(firsts[w]+k)%32];
        for (int r = 0; r < 2; r++) if (entry[24+r]) expected.push_back(int'({r[0], entry[15:0]}));
      end
  endfunction

  // ROUTINE WINDOW
  // The routine's MRWs of a rank span at least 188 x tMRW, which is longer than the refresh
  // deadline of P + 1 rotations at the 4x rate in both sets, so each rank must take a REFAB
  // between its first and last MRW of the routine.
  function automatic void routine_check_window(int c, int expected[$], longint from, longint to, string what);
    int     seen[$];
    longint first_mrw[2];
    longint last_mrw[2];
    int     refabs[2];
    first_mrw = '{-1, -1};
    last_mrw = '{-1, -1};
    refabs = '{0, 0};
    foreach (command_log[c][k]) begin
      phy_cmd_t cmd = command_log[c][k];
      if (cmd.cycle <= from || cmd.cycle >= to || cmd.kind != `KMC_CMD_MRW) continue;
      seen.push_back((cmd.rank << 16) | (cmd.mra << 8) | cmd.mrd);
      if (first_mrw[cmd.rank] < 0) first_mrw[cmd.rank] = cmd.cycle;
      last_mrw[cmd.rank] = cmd.cycle;
    end
    if (seen.size() != expected.size())
      tb_error($sformatf("%s: channel %0d placed %0d MRWs, the routine gives %0d", what, c, seen.size(),
                         expected.size()));
    for (int i = 0; i < seen.size() && i < expected.size(); i++)
      if (seen[i] != expected[i]) begin
        tb_error($sformatf("%s: channel %0d MRW %0d is 0x%05x, the routine gives 0x%05x", what, c, i, seen[i],
                           expected[i]));
        break;
      end
    if (expected.size() == 0) return;

    foreach (command_log[c][k]) begin
      phy_cmd_t cmd = command_log[c][k];
      if (cmd.kind == `KMC_CMD_REFAB && cmd.cycle > first_mrw[cmd.rank] && cmd.cycle < last_mrw[cmd.rank])
        refabs[cmd.rank]++;
    end
    for (int r = 0; r < 2; r++) begin
      $display("[%0d] %s: channel %0d rank %0d routine MRWs in cycles %0d to %0d, %0d REFAB between", cycle,
               what, c, r, first_mrw[r], last_mrw[r], refabs[r]);
      if (refabs[r] == 0)
        tb_error($sformatf("%s: channel %0d rank %0d took no REFAB between its routine MRWs in cycles %0d and %0d",
                           what, c, r, first_mrw[r], last_mrw[r]));
    end
  endfunction

  function automatic void routine_summary(string what);
    $display("[%0d] %s: %0d ranks reached the age limit, longest wait to REFAB %0d ticks, at most %0d", cycle, what,
             routine_urgent_count, routine_wait_most, u_fw.refresh_service(timing_active));
  endfunction

  // SWITCH WITH A LONG PRE ROUTINE
  // The pre routine sends 378 MRWs to every channel, each rank every tMRW. Since tMRW is
  // shorter than tMRD, an MRW of the rank is always legal before the REFAB is, so the urgent
  // REFAB is placed only because the routine waits for it. The switch goes to set 1 and back.
  task automatic test_switch_long_routine();
    traffic_t t;
    switch_t  sw;
    int       firsts[$];
    int       expected[$];
    routine_settings();
    routine_words(u_fw.UC_SWITCH_PRE, ROUTINE_SWITCH_WORDS, firsts);
    u_fw.ucode[u_fw.UC_SWITCH_PRE+ROUTINE_SWITCH_WORDS] = u_fw.uc(`KMC_UC_OP_END, 28'h0);
    phy_freq_latency = 120;
    pwr_boot();
    routine_watch = 1'b1;
    $display("[%0d] long pre routine: P %0d, L %0d, MR4 rate code %0d, words from entries %p", cycle,
             u_fw.ref0[7:4], u_fw.ref0[11:8], ROUTINE_RATE_CODE, firsts);

    t = traffic(ROUTINE_BASE, ROUTINE_LINES, 60);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 4);
    /* verilator unroll_disable */
    for (int round = 0; round < 2; round++) begin
      string what;
      int    point;
      what = $sformatf("long pre routine %0d", round);
      point = u_fw.timing[1-timing_active].point;
      idle(range(1000, 2500));
      clear_logs();
      log_commands = 1'b1;
      run_switch(sw, 1'b0, what);
      log_commands = 1'b0;
      routine_expected(point, firsts, expected);
      for (int c = 0; c < NUM_CHANNELS; c++) routine_check_window(c, expected, sw.written, sw.raised, what);
    end
    idle(2000);
    routine_summary("long pre routine");
  endtask

  // TRAINING WITH A LONG ROUTINE
  // Four to six such words come before the TRAIN step. The first job trains every channel,
  // the second channel 0 alone, so channel 1 keeps its traffic and places no MRW.
  task automatic test_train_long_routine();
    traffic_t t;
    int       words;
    int       firsts[$];
    int       expected[$];
    int       none[$];
    routine_settings();
    words = range(4, 6);
    routine_words(u_fw.UC_TRAINING, words, firsts);
    u_fw.ucode[u_fw.UC_TRAINING+words] = u_fw.uc(`KMC_UC_OP_TRAIN, 28'(STEP_PERIODIC));
    u_fw.ucode[u_fw.UC_TRAINING+words+1] = u_fw.uc(`KMC_UC_OP_END, 28'h0);
    pwr_boot();
    routine_watch = 1'b1;
    routine_expected(0, firsts, expected);
    $display("[%0d] long training routine: P %0d, L %0d, MR4 rate code %0d, %0d words from entries %p", cycle,
             u_fw.ref0[7:4], u_fw.ref0[11:8], ROUTINE_RATE_CODE, words, firsts);

    t = traffic(ROUTINE_BASE, ROUTINE_LINES, 60);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 4);
    /* verilator unroll_disable */
    for (int round = 0; round < 2; round++) begin
      string  what;
      longint from;
      int     waited;
      bit [NUM_CHANNELS-1:0] trained;
      what = $sformatf("long training routine %0d", round);
      trained = round == 0 ? '1 : NUM_CHANNELS'(1);
      idle(range(1000, 2500));
      clear_logs();
      log_commands = 1'b1;
      from = cycle;
      for (int c = 0; c < NUM_CHANNELS; c++) phy_training_request[c] = trained[c];
      ->phy_update;
      waited = 0;
      while (((phy_train_phy_req & trained) != '0 || waited < 2) && waited < ROUTINE_TRAIN_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      log_commands = 1'b0;
      if ((phy_train_phy_req & trained) != '0)
        tb_error($sformatf("%s: train_phy_req still high after %0d cycles", what, waited));
      $display("[%0d] %s: channels %b trained in %0d cycles", cycle, what, trained, waited);
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++)
        if (trained[c]) routine_check_window(c, expected, from, cycle, what);
        else routine_check_window(c, none, from, cycle, what);
    end
    idle(2000);
    routine_summary("long training routine");
  endtask

  `KMC_TOP_TEST("switch_long_routine", test_switch_long_routine())
  `KMC_TOP_TEST("train_long_routine", test_train_long_routine())
