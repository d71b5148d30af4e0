  // REFUSED REGISTER ACCESSES
  // Every access that the register map refuses must end with PSLVERR and
  // leave the register as it was, under traffic on every port. A read that
  // ends with PSLVERR returns zero.
  task automatic cover_read_refused(bit [11:0] addr);
    bit [31:0] value;
    bit error;
    u_fw.u_apb.read(addr, value, error);
    if (!error) tb_error($sformatf("read of 0x%03x ended without PSLVERR", addr));
    if (value != 32'h0) tb_error($sformatf("read of 0x%03x with PSLVERR returned 0x%08x", addr, value));
  endtask

  task automatic cover_write_kept(bit [11:0] addr, bit [31:0] data, bit [31:0] kept);
    u_fw.write_refused(addr, data);
    u_fw.check_reg(addr, kept);
  endtask

  task automatic test_apb_errors();
    traffic_t t;
    bit [31:0] map_word;
    bit [31:0] timing_word;
    bit [11:0] store_addr;
    u_fw.defaults(1'b0);

    // Microcode store while the init routine runs
    store_addr = `KMC_REG_UCODE + 12'(4 * 63);
    fork
      boot();
      begin
        wait (u_fw.init_started);
        u_fw.write_refused(store_addr, ~u_fw.ucode[63]);
      end
    join
    u_fw.check_reg(store_addr, u_fw.ucode[63]);

    t = line_traffic(64'h0400_0000, 1 << 16, 60);
    t.ids = 8;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 200 * scale, 6);

    // Offsets the map does not list
    cover_read_refused(12'h024);
    cover_read_refused(12'h03C);
    u_fw.write_refused(12'h028, 32'hFFFF_FFFF);
    cover_read_refused(12'h028);

    // Read-only registers
    cover_write_kept(`KMC_REG_ID, 32'h0, `KMC_ID_VALUE);
    u_fw.write_refused(`KMC_REG_STATUS, 32'hFFFF_FFFF);
    u_fw.write_refused(`KMC_REG_SWITCH_STATUS, 32'hFFFF_FFFF);

    // Active timing set and map after initialization
    u_fw.check_reg(`KMC_REG_STATUS, 32'h1, 32'h13);
    u_fw.read_reg(`KMC_REG_TSET0, timing_word);
    cover_write_kept(`KMC_REG_TSET0, ~timing_word, timing_word);
    u_fw.read_reg(`KMC_REG_MAP0, map_word);
    cover_write_kept(`KMC_REG_MAP0, ~map_word, map_word);

    wait_traffic();
  endtask

  `KMC_TOP_TEST("apb_errors", test_apb_errors())

  // REFRESH UNDER TIMING SET 1
  // The set in force decides the refresh granularity, so after a switch to
  // set 1 only its own refresh command may issue, at its own interval.
  function automatic void cover_check_refresh(int set, string what);
    check_refresh_of_set(set, what, 4);
  endfunction

  task automatic cover_set1_window(traffic_t t, string what);
    longint counted[NUM_CHANNELS][16];
    int wanted;
    wanted = u_fw.timing[1].gran == `KMC_REFGRAN_AB ? `KMC_CMD_REFAB
        : u_fw.timing[1].gran == `KMC_REFGRAN_PB ? `KMC_CMD_REFPB : `KMC_CMD_REFP2B;
    foreach (counted[c, k]) counted[c][k] = command_count[c][k];
    clear_refresh_stats();

    // Idle half, then loaded half
    idle(8000 * scale);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
    idle(8000 * scale);
    stop_traffic();
    drain();
    cover_check_refresh(1, what);

    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      foreach (counted[c][k])
        if (k inside {`KMC_CMD_REFAB, `KMC_CMD_REFPB, `KMC_CMD_REFP2B}) begin
          longint issued = command_count[c][k] - counted[c][k];
          if (k == wanted && issued == 0) tb_error($sformatf("%s: channel %0d issued no command %0d", what, c, k));
          if (k != wanted && issued != 0)
            tb_error($sformatf("%s: channel %0d issued %0d of command %0d under set 1", what, c, issued, k));
        end
  endtask

  task automatic test_set1_refresh();
    traffic_t t;
    switch_t sw;
    u_fw.defaults(1'b0);
    u_fw.ref0 = u_fw.ref_word(1'b1, 6, 6, 1'b1);
    u_fw.timing[1].gran = `KMC_REFGRAN_AB;
    phy_freq_latency = 100;
    pwr_boot();
    t = line_traffic(64'h1A00_0000, 1 << 16, 60);
    t.ids = 8;

    // All-bank refresh in set 1
    run_switch(sw, 1'b0, "switch to set 1, all-bank");
    cover_set1_window(t, "set 1 all-bank");
    run_switch(sw, 1'b0, "switch back to set 0");

    // Per-2-bank refresh in set 1
    u_fw.timing[1].gran = `KMC_REFGRAN_P2B;
    u_fw.load_timing(1);
    run_switch(sw, 1'b0, "switch to set 1, per-2-bank");
    cover_set1_window(t, "set 1 per-2-bank");
  endtask

  // TRAINING REQUEST ON AN IDLE CONTROLLER
  // Power-down stays off, so the ranks are awake and the power job is idle
  // when the PHY asks for training.
  task automatic test_train_idle();
    longint trains_before;
    int waited;
    u_fw.defaults(1'b0);
    pwr_boot();
    prefill(64'h1B00_0000, 32);
    /* verilator unroll_disable */
    for (int round = 0; round < 2 * NUM_CHANNELS; round++) begin
      int c = round % NUM_CHANNELS;
      drain();
      idle(range(20, 200));
      foreach (rank_power[ch, r])
        if (rank_power[ch][r] != RANK_AWAKE)
          tb_error($sformatf("training round %0d: channel %0d rank %0d not awake", round, ch, r));
      trains_before = periodic_trains;
      phy_training_request[c] = 1'b1;
      ->phy_update;
      waited = 0;
      while (phy_train_phy_req[c] !== 1'b0 || waited < 2) begin
        @(posedge clk);
        waited++;
        if (waited > 20000) break;
      end
      if (phy_train_phy_req[c] !== 1'b0)
        tb_error($sformatf("training round %0d: train_phy_req still high after %0d cycles", round, waited));
      if (periodic_trains == trains_before)
        tb_error($sformatf("training round %0d: no periodic training step was requested", round));

      /* verilator unroll_disable */
      for (int i = 0; i < 8; i++) queue_read(i % NUM_PORTS, 3, 64'h1B00_0000 + 64 * range(0, 31), 2, 5, BURST_INCR);
    end
    drain();
  endtask

  // TRAINING TIME-OUT AT BRING-UP
  // The PHY acknowledges training long after TRAIN_TIMEOUT. The time-out
  // raises its interrupt and INIT_ERROR, and initialization still ends once
  // the late acknowledge arrives.
  task automatic test_train_timeout();
    traffic_t t;
    reset_with_late_training();

    // Time-out, then init_done
    finish_late_training();

    // Traffic after the late bring-up
    t = line_traffic(64'h1C00_0000, 4096, 50);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 100, 4);
    wait_traffic();
    drain();
  endtask

  `KMC_TOP_TEST("set1_refresh", test_set1_refresh())
  `KMC_TOP_TEST("train_idle", test_train_idle())
  `KMC_TOP_TEST("train_timeout", test_train_timeout())
