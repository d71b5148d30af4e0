  // REFRESH EVENTS BY THE COUNTING RULE
  // Debt, grant and phase of every rank are taken from the refresh checker. An interval is
  // what debt gained beyond the grant of its cycle, and each interval and each grant is
  // judged by the debt at the start of its cycle, as the event counters must be.
`define KMC_REVIEW_REF(c) u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_ref.u_kmc_ref_chk

  localparam bit [11:0] REG_PULLIN_COUNT = 12'h400 + 12'(4 * 10);
  localparam int REVIEW_MARGIN = 8;  // cycles kept clear of events before a counter read
  localparam int REVIEW_SATURATED = 31;

  bit     review_watch;
  longint review_intervals[NUM_CHANNELS][2];
  longint review_carries[NUM_CHANNELS][2];
  longint review_grants[NUM_CHANNELS][2];
  longint review_phy_refreshes[NUM_CHANNELS][2];
  longint review_postponed[NUM_CHANNELS];
  longint review_pullins[NUM_CHANNELS];
  longint review_both[NUM_CHANNELS];  // cycles in which both ranks passed a postponed interval
  longint review_met[NUM_CHANNELS][4];  // interval and grant in one cycle, by debt 1, 2+, 0, below 0
  longint review_event_at[NUM_CHANNELS];
  longint review_saturated;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_review
    wire signed [5:0] debt_now[2];
    wire        [23:0] phase_now[2];
    wire        [ 1:0] grant_now = `KMC_REVIEW_REF(c).ref_grant;
    wire        [ 1:0] freeze_now = `KMC_REVIEW_REF(c).freeze;
    wire               enable_now = `KMC_REVIEW_REF(c).enable;
    wire               swap_now = `KMC_REVIEW_REF(c).swap_done;
    wire        [ 7:0] type_now = `KMC_REVIEW_REF(c).ref_type;
    wire        [ 3:0] pullin_now = `KMC_REVIEW_REF(c).pullin;
    wire        [ 1:0] gran_now = `KMC_REVIEW_REF(c).timing_active[`KMC_T_REFGRAN];
    assign debt_now[0]  = `KMC_REVIEW_REF(c).debt0;
    assign debt_now[1]  = `KMC_REVIEW_REF(c).debt1;
    assign phase_now[0] = `KMC_REVIEW_REF(c).phase0;
    assign phase_now[1] = `KMC_REVIEW_REF(c).phase1;

    logic signed [5:0] debt_last[2];
    logic [23:0] phase_last[2];
    logic [1:0] grant_last;
    logic [1:0] pay_last;  // the grant was a REFab that pays a rotation
    logic [1:0] gran_last;
    logic [3:0] pullin_last;
    logic [1:0] freeze_last;
    logic enable_last;
    logic swap_last;
    bit primed;

    always @(posedge clk) begin
      bit postponed[2];
      int step;
      int limit;
      int fall;
      if (!rst_n) begin
        primed = 1'b0;
      end else begin
        for (int r = 0; r < 2; r++) begin
          postponed[r] = 1'b0;
          for (int s = 0; s < 2; s++)
            if (phy_cmd_valid[c*2+s] && int'(phy_cmd_rank[c*2+s]) == r &&
                phy_cmd_type[(c*2+s)*4+:4] inside {`KMC_CMD_REFAB, `KMC_CMD_REFPB, `KMC_CMD_REFP2B})
              review_phy_refreshes[c][r]++;
          if (review_watch && primed && !swap_last && !freeze_last[r]) begin
            if (pay_last[r]) begin
              // A REFab pays a rotation, never below -L, before the interval
              limit = int'(debt_last[r]) < -int'(pullin_last) ? int'(debt_last[r]) : -int'(pullin_last);
              fall = int'(debt_last[r]) - (gran_last == `KMC_REFGRAN_PB ? 16 : 8);
              step = int'(debt_now[r]) - (fall < limit ? limit : fall);
            end else begin
              step = int'(debt_now[r]) - int'(debt_last[r]) + int'(grant_last[r]);
            end
            if (enable_last && phase_now[r] < phase_last[r]) review_carries[c][r]++;
            if (int'(debt_last[r]) >= REVIEW_SATURATED) begin
              review_saturated++;
            end else if (step < 0 || step > 1) begin
              tb_error($sformatf("channel %0d rank %0d: debt went from %0d to %0d with grant %0d", c, r,
                                 debt_last[r], debt_now[r], grant_last[r]));
            end else if (step == 1) begin
              review_intervals[c][r]++;
              review_event_at[c] = cycle;
              if (debt_last[r] >= 1) begin
                review_postponed[c]++;
                postponed[r] = 1'b1;
              end
              if (grant_last[r])
                review_met[c][debt_last[r] == 1 ? 0 : debt_last[r] > 1 ? 1 : debt_last[r] == 0 ? 2 : 3]++;
            end
            if (grant_last[r]) begin
              review_grants[c][r]++;
              review_event_at[c] = cycle;
              if (debt_last[r] <= 0) review_pullins[c]++;
            end
          end
          debt_last[r] = debt_now[r];
          phase_last[r] = phase_now[r];
        end
        if (postponed[0] && postponed[1]) review_both[c]++;
        grant_last = grant_now;
        for (int r = 0; r < 2; r++)
          pay_last[r] = grant_now[r] && type_now[r*4+:4] == `KMC_CMD_REFAB && gran_now != `KMC_REFGRAN_AB;
        gran_last = gran_now;
        pullin_last = pullin_now;
        freeze_last = freeze_now;
        enable_last = enable_now;
        swap_last = swap_now;
        primed = 1'b1;
      end
    end
  end

  function automatic longint review_last_event();
    longint last = -1;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) if (review_event_at[c] > last) last = review_event_at[c];
    return last;
  endfunction

  function automatic void review_clear();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      review_postponed[c] = 0;
      review_pullins[c] = 0;
      review_both[c] = 0;
      review_event_at[c] = -1;
      for (int r = 0; r < 2; r++) begin
        review_intervals[c][r] = 0;
        review_carries[c][r] = 0;
        review_grants[c][r] = 0;
        review_phy_refreshes[c][r] = 0;
      end
      for (int k = 0; k < 4; k++) review_met[c][k] = 0;
    end
    review_saturated = 0;
  endfunction

  // Both counters are read in a window clear of intervals and grants, so the count each read
  // returns is fixed by the events before the window. The counters and the sums run from reset.
  task automatic review_check_counters(string what);
    bit [31:0] postponed;
    bit [31:0] pullins;
    longint expected_postponed;
    longint expected_pullins;
    longint read_at;
    int waited;
    /* verilator unroll_disable */
    for (int attempt = 0; attempt < 40; attempt++) begin
      waited = 0;
      while (!refresh_quiet() && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      read_at = cycle;
      u_fw.read_reg(REG_POSTPONED_COUNT, postponed);
      u_fw.read_reg(REG_PULLIN_COUNT, pullins);
      idle(2);
      if (!refresh_quiet() || review_last_event() >= read_at - REVIEW_MARGIN) begin
        idle(range(3, 40));
        continue;
      end

      expected_postponed = 0;
      expected_pullins = 0;
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        expected_postponed += review_postponed[c];
        expected_pullins += review_pullins[c];
        for (int r = 0; r < 2; r++) begin
          $display("[%0d] %s channel %0d rank %0d: %0d intervals, %0d phase carries, %0d grants, %0d refreshes on the PHY",
                   cycle, what, c, r, review_intervals[c][r], review_carries[c][r], review_grants[c][r],
                   review_phy_refreshes[c][r]);
          if (review_intervals[c][r] > review_carries[c][r] + 1 || review_carries[c][r] > review_intervals[c][r] + 1)
            tb_error($sformatf("%s: channel %0d rank %0d debt rose by %0d intervals over %0d phase carries",
                               what, c, r, review_intervals[c][r], review_carries[c][r]));
          if (review_grants[c][r] != review_phy_refreshes[c][r])
            tb_error($sformatf("%s: channel %0d rank %0d has %0d refresh grants and %0d refreshes on the PHY",
                               what, c, r, review_grants[c][r], review_phy_refreshes[c][r]));
        end
        $display("[%0d] %s channel %0d: interval and refresh in one cycle at debt 1: %0d, above 1: %0d, 0: %0d, below 0: %0d, both ranks postponed in one cycle: %0d",
                 cycle, what, c, review_met[c][0], review_met[c][1], review_met[c][2], review_met[c][3],
                 review_both[c]);
      end
      $display("[%0d] %s: CNT_REF_POSTPONED %0d, %0d expected; CNT_REF_PULLIN %0d, %0d expected", cycle,
               what, postponed, expected_postponed, pullins, expected_pullins);
      if (review_saturated != 0)
        tb_error($sformatf("%s: debt reached %0d in %0d rank cycles", what, REVIEW_SATURATED, review_saturated));
      if (longint'(postponed) != expected_postponed)
        tb_error($sformatf("%s: CNT_REF_POSTPONED %0d, the intervals at debt 1 or more give %0d", what,
                           postponed, expected_postponed));
      if (longint'(pullins) != expected_pullins)
        tb_error($sformatf("%s: CNT_REF_PULLIN %0d, the refreshes at debt 0 or below give %0d", what, pullins,
                           expected_pullins));
      return;
    end
    tb_error($sformatf("%s: no counter read fell clear of refresh events", what));
  endtask

  function automatic longint review_met_total(int kind);
    longint total = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) total += review_met[c][kind];
    return total;
  endfunction

  // ER-1: ONE FILL FOR TWO READS OF A COLD CHECK-BYTE LINE
  // Each round reads two data lines under one check-byte line of a row never touched before,
  // back to back on one port, on two ports in one cycle, a few cycles apart, or as two reads of
  // one ID. Exactly one RD of that check-byte column must reach the PHY.
  localparam int ER1_ROUNDS = 64;
  localparam int ER1_ROW = 41000;

  task automatic test_er1();
    int wrong;
    u_fw.defaults(1'b1);
    boot();
    wrong = 0;
    /* verilator unroll_disable */
    for (int round = 0; round < ER1_ROUNDS; round++) begin
      int     channel;
      int     rank;
      int     bank;
      int     group;
      int     first;
      int     second;
      int     other_port;
      int     fills[NUM_CHANNELS];
      int     fill_col;
      longint first_line;
      longint second_line;
      channel = round % NUM_CHANNELS;
      rank = range(0, 1);
      bank = range(0, 15);
      group = range(0, 3);
      first = 8 * group + range(0, group == 3 ? 3 : 7);
      second = chance(20) ? first : 8 * group + range(0, group == 3 ? 3 : 7);
      first_line = line_at(channel, rank, bank, ER1_ROW + round, first);
      second_line = line_at(channel, rank, bank, ER1_ROW + round, second);
      other_port = (round / 4) % NUM_PORTS;

      clear_logs();
      log_commands = 1'b1;
      case (round % 4)
        0: begin
          queue_read(other_port, 1, first_line, 2, 5, BURST_INCR);
          queue_read(other_port, 2, second_line, 2, 5, BURST_INCR);
        end
        1: begin
          queue_read(0, 1, first_line, 2, 5, BURST_INCR);
          queue_read(NUM_PORTS - 1, 2, second_line, 2, 5, BURST_INCR);
        end
        2: begin
          queue_read(other_port, 1, first_line, 2, 5, BURST_INCR);
          idle(range(1, 8));
          queue_read((other_port + 1) % NUM_PORTS, 2, second_line, 2, 5, BURST_INCR);
        end
        default: begin
          queue_read(other_port, 3, first_line, 2, 5, BURST_INCR);
          queue_read(other_port, 3, second_line, 2, 5, BURST_INCR);
        end
      endcase
      drain();
      idle(20);
      log_commands = 1'b0;

      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        fills[c] = 0;
        fill_col = -1;
        foreach (command_log[c][k])
          if (command_log[c][k].kind == `KMC_CMD_RD && command_log[c][k].col >= 28) begin
            fills[c]++;
            fill_col = command_log[c][k].col;
          end
        if (fills[c] != (c == channel ? 1 : 0) || (c == channel && fill_col != 28 + group)) begin
          wrong++;
          tb_error($sformatf("ER-1 round %0d (pattern %0d, columns %0d and %0d): channel %0d read %0d check-byte lines (last column %0d), %0d of column %0d expected",
                             round, round % 4, first, second, c, fills[c], fill_col, c == channel ? 1 : 0,
                             28 + group));
        end
      end
    end
    $display("[%0d] ER-1: %0d rounds, %0d with a wrong fill count", cycle, ER1_ROUNDS, wrong);
  endtask

  // ER-2: A REFRESH INTERVAL AND A REFRESH IN ONE CYCLE
  // At 4x the per-bank intervals of the fast point come every 70 cycles. Five loads put grants in the cycle of an interval:
  //  * light traffic moves pull-ins about while debt is at or below 0,
  //  * with P = 2, moderate traffic delays the refresh owed at debt 1 by a varying time, and
  //    the ones still waiting when the next interval falls meet it,
  //  * row hits on every bank hold refresh off until debt is at P, and once the ports stop,
  //    refreshes every tpbR2pbR drift across the intervals while debt falls back to 0,
  //  * with the ports idle and L = 0, a COMMIT that raises L lets a pull-in go at once, and
  //    the COMMIT is moved one cycle at a time across the next interval of channel 0 rank 0,
  //  * with the ports idle, periodic training of channel 0 holds the refresh owed after one
  //    interval, because only urgent refresh is served during the routine, and the training
  //    request is moved until that refresh is granted in the cycle of the next interval.
  localparam int ER2_LIGHT = 12000;
  localparam int ER2_MODERATE = 15000;
  localparam int ER2_HOLD = 2000;
  localparam int ER2_RELEASE = 1500;
  localparam int ER2_HOLDS = 10;
  localparam int ER2_HOLD_POSTPONE = 4;  // few debt levels, so the drain passes debt 1 often
  localparam int ER2_AIM_SPAN = 16;
  localparam int ER2_AIM_PASSES = 4;
  localparam int ER2_MEET_LEAST = 4;
  localparam int ER2_AIMED_LEAST = 20;  // debt-1 meets, most of them from the aimed training holds
  localparam int ER2_OWED_TRIALS = 200;
  localparam int ER2_OWED_MEETS = 24;  // aimed meets after which the trainings stop
  localparam int ER2_OWED_SPAN = 70;  // leads tried, one interval at 4x
  localparam int ER2_TRAIN_LATENCY = 80;  // hold a little over one interval
  localparam int ER2_AFTER_TRAINING = 100;

  task automatic er2_light();
    traffic_t t;
    u_fw.set_refresh(1'b1, 8, 8, 1'b1, 1000);
    t = line_traffic(64'h0700_0000, 1 << 16, 60);
    t.ids = 16;
    set_knobs(5, 100, 100);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 2);
    idle(ER2_LIGHT * scale);
    stop_traffic();
    drain();
    set_knobs(100, 100, 100);
  endtask

  task automatic er2_moderate();
    traffic_t t;
    u_fw.set_refresh(1'b1, 2, 0, 1'b1, 1000);
    t = line_traffic(64'h0900_0000, 1 << 16, 60);
    t.ids = 16;
    set_knobs(15, 100, 100);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 4);
    idle(ER2_MODERATE * scale);
    stop_traffic();
    drain();
    set_knobs(100, 100, 100);
  endtask

  task automatic er2_hold_release();
    traffic_t hits;
    u_fw.set_refresh(1'b1, ER2_HOLD_POSTPONE, 0, 1'b1, 1000);
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++)
        for (int b = 0; b < 16; b++)
          for (int col = 0; col < 32; col += 4) hot_lines.push_back(line_at(c, r, b, 1200 + 16 * r + b, col));
    hits = line_traffic(0, 0, 70);
    hits.use_hot = 1'b1;
    /* verilator unroll_disable */
    for (int round = 0; round < ER2_HOLDS; round++) begin
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, hits, -1, 8);
      idle(ER2_HOLD * scale);
      stop_traffic();
      drain();
      idle(ER2_RELEASE);
    end
  endtask

  task automatic er2_aim_pullin();
    bit [31:0] floor_zero;
    bit [31:0] floor_one;
    floor_zero = u_fw.ref_word(1'b1, 8, 0, 1'b0);
    floor_one = u_fw.ref_word(1'b1, 8, 1, 1'b0);
    /* verilator unroll_disable */
    for (int trial = 0; trial < ER2_AIM_SPAN * ER2_AIM_PASSES; trial++) begin
      int lead;
      int waited;
      lead = trial % ER2_AIM_SPAN;

      // Debt back to 0: the next interval either repays the last pull-in or is refreshed
      u_fw.write_reg(`KMC_REG_REF0, floor_zero);
      u_fw.commit();
      while (carry_in[0][0] > 2) @(posedge clk);
      idle(30);

      // COMMIT of L = 1 placed lead cycles ahead of the carry
      u_fw.write_reg(`KMC_REG_REF0, floor_one);
      waited = 0;
      while (carry_in[0][0] != lead && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      u_fw.commit();
      idle(40);
    end
  endtask

  // AIMED MEET AT DEBT 1
  // The delay from the training request to the first refresh after resume is not stated, so
  // the request is moved one cycle at a time until the held refresh meets the next interval.
  // A lead that has worked moves only after two misses in a row.
  task automatic er2_wait_carry(int lead);
    int waited;
    waited = 0;
    while (carry_in[0][0] != lead && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 1000) tb_error($sformatf("ER-2: channel 0 rank 0 reached no cycle %0d before an interval", lead));
  endtask

  task automatic er2_aim_owed();
    int latency_before;
    int lead;
    bit kept;
    int trials;
    int meets;
    u_fw.write_reg(`KMC_REG_REF0, u_fw.ref_word(1'b1, 8, 0, 1'b0));
    u_fw.commit();
    latency_before = phy_train_latency;
    phy_train_latency = ER2_TRAIN_LATENCY;
    ->phy_update;
    idle(30);
    lead = 0;
    kept = 1'b0;
    trials = 0;
    meets = 0;

    /* verilator unroll_disable */
    for (int trial = 0; trial < ER2_OWED_TRIALS && meets < ER2_OWED_MEETS; trial++) begin
      longint met_before;
      int waited;
      trials++;
      met_before = review_met[0][0];

      // Training of channel 0 started lead cycles ahead of an interval
      er2_wait_carry(lead);
      phy_training_request[0] = 1'b1;
      ->phy_update;
      waited = 0;
      while ((phy_train_phy_req[0] !== 1'b0 || waited < 2) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (phy_train_phy_req[0] !== 1'b0)
        tb_error($sformatf("ER-2: train_phy_req still high %0d cycles after the request", waited));
      idle(ER2_AFTER_TRAINING);

      if (review_met[0][0] > met_before) begin
        kept = 1'b1;
        meets++;
      end else begin
        if (!kept) lead = (lead + 1) % ER2_OWED_SPAN;
        kept = 1'b0;
      end
    end

    phy_train_latency = latency_before;
    ->phy_update;
    $display("[%0d] ER-2: %0d trainings, %0d held refreshes met the next interval at debt 1 (lead %0d)", cycle,
             trials, meets, lead);
  endtask

  task automatic test_er2();
    u_fw.defaults(1'b0);
    u_fw.ref0 = u_fw.ref_word(1'b1, 8, 8, 1'b1);
    u_fw.ref1 = 1000;
    phy_mr4[0] = 2;
    phy_mr4[1] = 2;
    review_clear();
    review_watch = 1'b1;
    boot();
    clear_refresh_stats();

    er2_light();
    er2_moderate();
    er2_hold_release();
    er2_aim_pullin();
    er2_aim_owed();

    // Intervals of four ranks at 4x leave no cycle clear of them, so the counters are read at 1x
    phy_mr4[0] = 0;
    phy_mr4[1] = 0;
    ->phy_update;
    u_fw.set_refresh(1'b1, 8, 0, 1'b1, 1000);
    idle(2500);
    check_refresh("ER-2");
    review_check_counters("ER-2");

    $display("[%0d] ER-2: interval and refresh in one cycle at debt 1: %0d, above 1: %0d, at 0: %0d, below 0: %0d",
             cycle, review_met_total(0), review_met_total(1), review_met_total(2), review_met_total(3));
    if (review_met_total(0) < ER2_AIMED_LEAST)
      tb_error($sformatf("ER-2: %0d intervals met a refresh at debt 1, at least %0d expected",
                         review_met_total(0), ER2_AIMED_LEAST));
    if (review_met_total(2) + review_met_total(3) < ER2_MEET_LEAST)
      tb_error($sformatf("ER-2: %0d intervals met a refresh at debt 0 or below, at least %0d expected",
                         review_met_total(2) + review_met_total(3), ER2_MEET_LEAST));
    review_watch = 1'b0;
    set_mr4(0);
  endtask

  // POSTPONED INTERVALS OF BOTH RANKS IN ONE CYCLE
  // Both ranks run at 1x from reset, so their interval phases stay equal and every interval
  // falls on both in one cycle. All-bank refresh needs every bank of the rank closed, and row
  // hits on every bank of both ranks keep some bank open, so refresh waits until it is urgent
  // and both ranks owe refreshes when the intervals fall. Each such cycle must add two to
  // CNT_REF_POSTPONED. tREFI is cut to the least the refresh rule allows at this set,
  // 4 x (tRFCab 322 + 16) ticks.
  localparam int RANKS_PHASE = 30000;
  localparam int RANKS_REFI = 1352;
  localparam int RANKS_LEAST = 25;  // cycles per channel with both ranks postponed

  task automatic test_ref_ranks_same_cycle();
    traffic_t hits;
    u_fw.defaults(1'b0);
    u_fw.timing[0].gran = `KMC_REFGRAN_AB;
    u_fw.timing[0].refi = RANKS_REFI;
    u_fw.ref0 = u_fw.ref_word(1'b1, 4, 0, 1'b1);
    u_fw.ref1 = 2000;
    phy_mr4[0] = 0;
    phy_mr4[1] = 0;
    review_clear();
    review_watch = 1'b1;
    boot();

    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++)
        for (int b = 0; b < 16; b++)
          for (int col = 0; col < 32; col += 4) hot_lines.push_back(line_at(c, r, b, 900 + 16 * r + b, col));
    hits = line_traffic(0, 0, 70);
    hits.use_hot = 1'b1;

    clear_refresh_stats();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, hits, -1, 8);
    idle(RANKS_PHASE * scale);
    stop_traffic();
    drain();
    check_refresh("ranks in one cycle");
    review_check_counters("ranks in one cycle");

    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      $display("[%0d] channel %0d: %0d cycles with a postponed interval on both ranks, the refresh checker saw %0d",
               cycle, c, review_both[c], postponed_both[c]);
      if (review_both[c] < RANKS_LEAST)
        tb_error($sformatf("channel %0d: %0d cycles with a postponed interval on both ranks, at least %0d expected",
                           c, review_both[c], RANKS_LEAST));
    end
    review_watch = 1'b0;
  endtask

  `KMC_TOP_TEST("er1", test_er1())
  `KMC_TOP_TEST("er2", test_er2())
  `KMC_TOP_TEST("ref_ranks_same_cycle", test_ref_ranks_same_cycle())
