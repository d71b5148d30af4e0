  // URGENT REFRESH RAISED BY A COMMIT DURING A SWITCH
  localparam int RC_POSTPONE = 8;
  localparam int RC_PULLIN = 2;
  localparam int RC_POLL = 200;
  localparam int RC_RATE_CODE = 2;  // MR4 rate code of every rank, 4x
  localparam int RC_ROUTINE_ENTRIES = 4;
  localparam int RC_SLACK = 16;  // ticks the refresh rule leaves for the pipeline, the other rank and an MR4 poll
  localparam int RC_DEBT_READY = 5;
  localparam int RC_WAIT = 20000;
  localparam int RC_CLOSE_WAIT = 2000;
  localparam longint RC_BASE = 64'h1D00_0000;
  localparam int RC_LINES = 4096;

  // URGENT REFRESH SERVICE
  // A rank is urgent while the net of its PHY model holds debt or an age of P or more, under
  // the REF0 that the testbench committed. Its REFAB must then follow once the waits of the
  // refresh rule have run out, each from its own start: the close of an open bank from the
  // start of the urgency, tRFCab from the last REFAB of the rank, and tXSR or tXP after an
  // exit, plus the 16 ticks of the rule. All-bank refresh only.
  bit     rc_watch;
  bit     rc_urgent[NUM_CHANNELS][2];
  bit     rc_asleep[NUM_CHANNELS][2];
  bit     rc_reported[NUM_CHANNELS][2];
  longint rc_urgent_from[NUM_CHANNELS][2];
  longint rc_refab_at[NUM_CHANNELS][2];
  longint rc_awake_from[NUM_CHANNELS][2];
  longint rc_prea_at[NUM_CHANNELS][2];
  longint rc_last_mrw[NUM_CHANNELS];
  int     rc_net_debt[NUM_CHANNELS][2];
  int     rc_net_age[NUM_CHANNELS][2];  // oldest bank of the rank, in intervals
  int     rc_episodes;
  int     rc_served;
  int     rc_late;
  int     rc_overtaken;  // routine and kmc_pwr commands placed ahead of an urgent refresh
  int     rc_worst_wait;  // cycles from the end of the waits of the rule to the REFAB

  function automatic int rc_close_ticks(int set);
    int close;
    close = u_fw.timing[set].ras;
    if (u_fw.timing[set].wr > close) close = u_fw.timing[set].wr;
    if (u_fw.timing[set].rtp > close) close = u_fw.timing[set].rtp;
    return close + u_fw.timing[set].rpab;
  endfunction

  function automatic longint rc_due(int c, int r);
    longint due;
    longint spaced;
    due = rc_urgent_from[c][r] + half_up(rc_close_ticks(timing_active));
    spaced = rc_refab_at[c][r] + half_up(u_fw.timing[timing_active].rfcab);
    if (rc_refab_at[c][r] >= 0 && spaced > due) due = spaced;
    if (rc_awake_from[c][r] > due) due = rc_awake_from[c][r];
    return due;
  endfunction

  function automatic bit rc_urgent_now(int c, int r);
    int postpone;
    postpone = age_postpone();
    if (!age_ref0[`KMC_REF_ENABLE] || rc_asleep[c][r] || postpone == 0) return 1'b0;
    return rc_net_debt[c][r] >= postpone || rc_net_age[c][r] >= postpone;
  endfunction

  function automatic void rc_clear();
    foreach (rc_urgent[c, r]) begin
      rc_urgent[c][r] = 1'b0;
      rc_asleep[c][r] = 1'b0;
      rc_reported[c][r] = 1'b0;
      rc_urgent_from[c][r] = -1;
      rc_refab_at[c][r] = -1;
      rc_awake_from[c][r] = -1;
      rc_prea_at[c][r] = -1;
    end
    foreach (rc_last_mrw[c]) rc_last_mrw[c] = -1;
    rc_episodes = 0;
    rc_served = 0;
    rc_late = 0;
    rc_overtaken = 0;
    rc_worst_wait = 0;
  endfunction

  // MRW, PDE and SRE come only from a routine or from kmc_pwr, and wait while the refresh of
  // their rank is urgent. One already on its way when the refresh turned urgent may still be
  // placed within the request pipeline of the refresh rule.
  function automatic void rc_check_held(int c, phy_cmd_t cmd, string name);
    if (!rc_urgent[c][cmd.rank] || cycle <= rc_urgent_from[c][cmd.rank] + half_up(RC_SLACK)) return;
    rc_overtaken++;
    tb_error($sformatf("channel %0d rank %0d: %s in cycle %0d while its refresh is urgent since cycle %0d (net debt %0d, P %0d), last REFAB in cycle %0d",
                       c, cmd.rank, name, cycle, rc_urgent_from[c][cmd.rank], rc_net_debt[c][cmd.rank],
                       age_postpone(), rc_refab_at[c][cmd.rank]));
  endfunction

  function automatic void rc_follow(int c);
    for (int s = 0; s < 2; s++)
      if (phy_cmd_valid[c*2+s]) begin
        phy_cmd_t cmd;
        cmd = slot_command(c, s);
        case (cmd.kind)
          `KMC_CMD_REFAB: begin
            if (rc_urgent[c][cmd.rank]) begin
              int waited;
              rc_served++;
              waited = int'(cycle - rc_due(c, cmd.rank));
              if (waited > rc_worst_wait) rc_worst_wait = waited;
            end
            rc_refab_at[c][cmd.rank] = cycle;
            rc_reported[c][cmd.rank] = 1'b0;
          end
          `KMC_CMD_PREA: rc_prea_at[c][cmd.rank] = cycle;
          `KMC_CMD_MRW: begin
            rc_last_mrw[c] = cycle;
            rc_check_held(c, cmd, "MRW");
          end
          `KMC_CMD_PDE, `KMC_CMD_SRE: begin
            rc_check_held(c, cmd, cmd.kind == `KMC_CMD_SRE ? "SRE" : "PDE");
            rc_asleep[c][cmd.rank] = 1'b1;
          end
          `KMC_CMD_PDX: begin
            rc_asleep[c][cmd.rank] = 1'b0;
            rc_awake_from[c][cmd.rank] = cycle + half_up(u_fw.timing[timing_active].xp);
          end
          `KMC_CMD_SRX: begin
            rc_asleep[c][cmd.rank] = 1'b0;
            rc_awake_from[c][cmd.rank] = cycle + half_up(u_fw.timing[timing_active].xsr);
          end
          default: ;
        endcase
      end

    for (int r = 0; r < 2; r++) begin
      bit urgent;
      urgent = rc_urgent_now(c, r);
      if (urgent && !rc_urgent[c][r]) begin
        rc_urgent_from[c][r] = cycle;
        rc_reported[c][r] = 1'b0;
        rc_episodes++;
      end
      rc_urgent[c][r] = urgent;
      if (urgent && !rc_reported[c][r] && cycle > rc_due(c, r) + half_up(RC_SLACK)) begin
        rc_reported[c][r] = 1'b1;
        rc_late++;
        tb_error($sformatf("channel %0d rank %0d: urgent refresh since cycle %0d (net debt %0d, P %0d) has no REFAB by cycle %0d, last REFAB in cycle %0d, last MRW of the channel in cycle %0d",
                           c, r, rc_urgent_from[c][r], rc_net_debt[c][r], age_postpone(), cycle,
                           rc_refab_at[c][r], rc_last_mrw[c]));
      end
    end
  endfunction

  // The nets are reached per channel, because a generate block takes no variable index
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_rc_net
    always @(posedge clk) begin
      for (int r = 0; r < 2; r++) begin
        rc_net_debt[c][r] = g_channel[c].u_phy.refresh_debt(r);
        rc_net_age[c][r] = 0;
        for (int b = 0; b < 16; b++)
          if (g_channel[c].u_phy.refresh_age(r, b) > rc_net_age[c][r])
            rc_net_age[c][r] = g_channel[c].u_phy.refresh_age(r, b);
      end
      if (rst_n && rc_watch) rc_follow(c);
    end
  end

  // SETS AND ROUTINE
  // Set 1 keeps the times of set 0 in nanoseconds at half the clock, so its tick counts are
  // halved, with tCCD kept at four ticks or more.
  function automatic int rc_half(int ticks);
    return (ticks + 1) / 2;
  endfunction

  function automatic void rc_settings();
    u_fw.timing[0].gran = `KMC_REFGRAN_AB;
    u_fw.timing[0].refi = 4485;
    u_fw.timing[0].mrd = 17;
    u_fw.timing[1] = u_fw.timing[0];
    u_fw.timing[1].rcd = rc_half(u_fw.timing[0].rcd);
    u_fw.timing[1].rppb = rc_half(u_fw.timing[0].rppb);
    u_fw.timing[1].rpab = rc_half(u_fw.timing[0].rpab);
    u_fw.timing[1].ras = rc_half(u_fw.timing[0].ras);
    u_fw.timing[1].rc = rc_half(u_fw.timing[0].rc);
    u_fw.timing[1].rrd = rc_half(u_fw.timing[0].rrd);
    u_fw.timing[1].faw = rc_half(u_fw.timing[0].faw);
    u_fw.timing[1].rtp = rc_half(u_fw.timing[0].rtp);
    u_fw.timing[1].ccd_l = rc_half(u_fw.timing[0].ccd_l);
    u_fw.timing[1].ccd_r = rc_half(u_fw.timing[0].ccd_r);
    u_fw.timing[1].wtr_s = rc_half(u_fw.timing[0].wtr_s);
    u_fw.timing[1].wtr_l = rc_half(u_fw.timing[0].wtr_l);
    u_fw.timing[1].wr = rc_half(u_fw.timing[0].wr);
    u_fw.timing[1].rtw = rc_half(u_fw.timing[0].rtw);
    u_fw.timing[1].mrd = rc_half(u_fw.timing[0].mrd);
    u_fw.timing[1].mrw = rc_half(u_fw.timing[0].mrw);
    u_fw.timing[1].mrr = rc_half(u_fw.timing[0].mrr);
    u_fw.timing[1].xp = rc_half(u_fw.timing[0].xp);
    u_fw.timing[1].cke = rc_half(u_fw.timing[0].cke);
    u_fw.timing[1].rfcab = rc_half(u_fw.timing[0].rfcab);
    u_fw.timing[1].rfcpb = rc_half(u_fw.timing[0].rfcpb);
    u_fw.timing[1].xsr = rc_half(u_fw.timing[0].xsr);
    u_fw.timing[1].sr = rc_half(u_fw.timing[0].sr);
    u_fw.timing[1].pbr2pbr = rc_half(u_fw.timing[0].pbr2pbr);
    u_fw.timing[1].pbr2act = rc_half(u_fw.timing[0].pbr2act);
    u_fw.timing[1].wl = rc_half(u_fw.timing[0].wl);
    u_fw.timing[1].rl = rc_half(u_fw.timing[0].rl);
    u_fw.timing[1].refi = u_fw.timing[0].refi / 2;
    u_fw.timing[1].refipb = u_fw.timing[0].refipb / 2;
    u_fw.timing[1].refip2b = u_fw.timing[0].refip2b / 2;
    u_fw.timing[1].point = 1;
    u_fw.ref0 = u_fw.ref_word(1'b1, RC_POSTPONE, RC_PULLIN, 1'b1);
    u_fw.ref1 = RC_POLL;
    u_fw.ucode[u_fw.UC_SWITCH_PRE+0] = u_fw.uc_mrwtbl(0, RC_ROUTINE_ENTRIES);
    u_fw.ucode[u_fw.UC_SWITCH_PRE+1] = u_fw.uc(`KMC_UC_OP_END, 28'h0);
    phy_mr4[0] = RC_RATE_CODE;
    phy_mr4[1] = RC_RATE_CODE;
  endfunction

  // WAITS
  // Every rank at the debt asked for and refreshed in the current interval, so that its
  // age stays well below the deadline of a lower P
  task automatic rc_wait_debt(int least);
    int waited;
    bit ready;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      ready = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++)
        for (int r = 0; r < 2; r++) if (rc_net_debt[c][r] < least || rc_net_age[c][r] != 0) ready = 1'b0;
    end while (!ready && waited < RC_WAIT);
    for (int c = 0; c < NUM_CHANNELS; c++)
      $display("[%0d] channel %0d net debt %0d and %0d, ages %0d and %0d intervals", cycle, c, rc_net_debt[c][0],
               rc_net_debt[c][1], rc_net_age[c][0], rc_net_age[c][1]);
    if (!ready)
      tb_error($sformatf("no cycle within %0d with debt %0d or more and a refresh in the current interval on every rank",
                         RC_WAIT, least));
  endtask

  task automatic rc_wait_carry();
    int waited;
    waited = 0;
    while (rc_net_debt[0][0] < RC_POSTPONE && waited < RC_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (rc_net_debt[0][0] < RC_POSTPONE) tb_error($sformatf("channel 0 rank 0 not at P within %0d cycles", RC_WAIT));
  endtask

  task automatic rc_wait_refab(longint after);
    int waited;
    waited = 0;
    while (rc_refab_at[0][0] <= after && waited < RC_CLOSE_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (rc_refab_at[0][0] <= after) tb_error($sformatf("no REFAB of channel 0 rank 0 within %0d cycles", RC_CLOSE_WAIT));
  endtask

  task automatic rc_wait_close(longint after);
    int waited;
    waited = 0;
    while ((rc_prea_at[0][0] <= after || rc_prea_at[0][1] <= after) && waited < RC_CLOSE_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited == RC_CLOSE_WAIT) tb_error($sformatf("no PREA to both ranks of channel 0 within %0d cycles", RC_CLOSE_WAIT));
  endtask

  // STATUS is read only after the COMMIT, so the APB port is free for it
  task automatic rc_end_switch(int target, string what);
    bit [31:0] status;
    bit [31:0] value;
    longint    start;
    start = cycle;
    do u_fw.read_reg(`KMC_REG_STATUS, status);
    while (status[STATUS_SWITCH_BUSY] && cycle - start < SWITCH_LIMIT);
    if (status[STATUS_SWITCH_BUSY]) tb_error($sformatf("%s: still busy %0d cycles later", what, SWITCH_LIMIT));
    if (int'(status[STATUS_TIMING_SEL]) != target || timing_active != target)
      tb_error($sformatf("%s: STATUS.timing_sel %0d at the end, set %0d expected", what, status[STATUS_TIMING_SEL],
                         target));
    u_fw.read_reg(`KMC_REG_IRQ_STATUS, value);
    if (!value[IRQ_SWITCH_DONE]) tb_error($sformatf("%s: IRQ_STATUS.switch_done not set", what));
    u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_SWITCH_DONE));
  endtask

  // COMMIT OF A LOWER P DURING A SWITCH
  // Traffic keeps rows open, so refresh waits until it is urgent and debt of every rank sits
  // at P - 1 or P. The COMMIT of the lower P then leaves each rank several REFABs to pay, one
  // tRFCab apart, while the switch sends its own commands to the rank. It lands at one of two
  // points of the switch:
  //   close    right after the close PREAs of channel 0, as the pre routine starts, so the
  //            routine's MRWs meet the REFABs
  //   refresh  halfway through tRFCab of the urgent REFAB of channel 0 rank 0, with the switch
  //            written when an interval takes that rank to P, so a close PREA that came after
  //            the REFAB is still waiting
  task automatic rc_commit_in_switch(int lowered, string aim);
    string  what;
    int     target;
    longint writes_before;
    longint carried;
    longint committed;
    target = 1 - timing_active;
    what = $sformatf("switch to set %0d with P lowered to %0d", target, lowered);
    if (aim == "refresh") begin
      rc_wait_debt(RC_POSTPONE - 1);
      rc_wait_carry();
      carried = cycle;
    end else begin
      rc_wait_debt(RC_DEBT_READY);
    end

    // Lower P in the shadow only
    u_fw.set_refresh(1'b1, lowered, RC_PULLIN, 1'b1, RC_POLL, 1'b0);
    writes_before = switch_writes;
    fork
      u_fw.start_switch();
    join_none
    if (aim == "refresh") begin
      rc_wait_refab(carried);
      while (cycle < rc_refab_at[0][0] + half_up(u_fw.timing[timing_active].rfcab) / 2) @(posedge clk);
    end else begin
      while (switch_writes == writes_before) @(posedge clk);
      rc_wait_close(switch_written_at);
    end
    u_fw.commit();
    committed = cycle;
    phy_postpone = lowered;
    ->phy_update;
    $display("[%0d] %s: SWITCH_CTRL written in cycle %0d, last PREAs of channel 0 in cycles %0d and %0d, last REFAB of rank 0 in cycle %0d, COMMIT done by cycle %0d",
             cycle, what, switch_written_at, rc_prea_at[0][0], rc_prea_at[0][1], rc_refab_at[0][0], committed);
    rc_end_switch(target, what);
    $display("[%0d] %s: %0d urgent REFABs, the latest %0d cycles after the waits of the rule, last MRW of channel 0 in cycle %0d",
             cycle, what, rc_served, rc_worst_wait, rc_last_mrw[0]);

    // The COMMIT must have met the part of the switch it was aimed at
    if (rc_served == 0) tb_error($sformatf("%s: no urgent REFAB", what));
    if (aim == "close" && rc_last_mrw[0] <= committed)
      tb_error($sformatf("%s: the pre routine had ended by the COMMIT", what));
    if (aim == "refresh" && rc_prea_at[0][0] <= committed && rc_prea_at[0][1] <= committed)
      tb_error($sformatf("%s: channel 0 was closed by the COMMIT", what));
  endtask

  task automatic test_switch_commit_p();
    traffic_t t;
    switch_t  sw;
    string    aim;
    int       lowered;
    int       from_set;
    if (!$value$plusargs("lowered_p=%d", lowered)) lowered = 1;
    if (!$value$plusargs("commit_at=%s", aim)) aim = "refresh";
    if (!$value$plusargs("from_set=%d", from_set)) from_set = 0;
    if (!(aim inside {"close", "refresh"})) $fatal(1, "TEST FAILED: +commit_at=%s, close or refresh expected", aim);

    u_fw.defaults(1'b0);
    rc_settings();
    phy_freq_latency = 60;
    pwr_boot();
    rc_clear();
    rc_watch = 1'b1;

    t = traffic(RC_BASE, RC_LINES, 60);
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 8);
    if (from_set != timing_active) run_switch(sw, 1'b0, $sformatf("switch to set %0d", from_set));
    rc_commit_in_switch(lowered, aim);

    // Traffic under the lower P until the debt is paid
    idle(u_fw.refresh_interval(timing_active) / 2);
    $display("[%0d] %0d urgent episodes, %0d urgent REFABs, %0d late, %0d commands ahead of an urgent refresh", cycle,
             rc_episodes, rc_served, rc_late, rc_overtaken);
    rs_check_no_overrun("after the COMMIT");
  endtask

  `KMC_TOP_TEST("switch_commit_p", test_switch_commit_p())
