  // REGISTER FILE MONITOR
  // Commands of every kind on both slots of every channel, as seen on the PHY
  // interface, and AXI handshakes per port. At the first access cycle of an
  // APB read the counts of two cycles earlier are kept, which is what a
  // counter read in that cycle must return.
  localparam int CSR_KINDS = 16;
  localparam int CSR_WAIT_LIMIT = 40000;
  localparam int CSR_STAT_SLVERR = 4;  // every SLVERR the model accepted

  longint csr_kind_count[CSR_KINDS];
  longint csr_kind_prev[CSR_KINDS];
  longint csr_kind_prev2[CSR_KINDS];
  longint csr_kind_snapshot[CSR_KINDS];
  longint csr_ar_count[NUM_PORTS];
  longint csr_aw_count[NUM_PORTS];
  longint csr_r_count[NUM_PORTS];
  longint csr_b_count[NUM_PORTS];
  int     csr_fixed_bursts;
  int     csr_irq_rises;
  logic   csr_irq_seen;
  int     csr_train_timeouts;
  int     csr_train_wait[NUM_CHANNELS];
  int     csr_train_limit = 0;
  bit     csr_train_late;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (csr_kind_count[k]) begin
        csr_kind_count[k] = 0;
        csr_kind_prev[k] = 0;
        csr_kind_prev2[k] = 0;
      end
      foreach (csr_ar_count[p]) begin
        csr_ar_count[p] = 0;
        csr_aw_count[p] = 0;
        csr_r_count[p] = 0;
        csr_b_count[p] = 0;
      end
      csr_fixed_bursts = 0;
      csr_irq_rises = 0;
      csr_irq_seen = 1'b0;
      csr_train_timeouts = 0;
      csr_train_late = 1'b0;
      foreach (csr_train_wait[c]) csr_train_wait[c] = 0;
    end else begin
      csr_kind_prev2 = csr_kind_prev;
      csr_kind_prev = csr_kind_count;
      if (apb_psel && apb_penable && !apb_pready && !apb_pwrite) csr_kind_snapshot = csr_kind_prev2;
      for (int c = 0; c < NUM_CHANNELS; c++)
        for (int s = 0; s < 2; s++)
          if (phy_cmd_valid[c*2+s]) csr_kind_count[int'(phy_cmd_type[(c*2+s)*4+:4])]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_axi_arvalid[p] && s_axi_arready[p])
          csr_ar_count[p] += csr_burst_lines(s_axi_araddr[p*`KMC_ADDR_W+:`KMC_ADDR_W],
                                             int'(s_axi_arlen[p*`KMC_LEN_W+:`KMC_LEN_W]),
                                             int'(s_axi_arsize[p*3+:3]), int'(s_axi_arburst[p*2+:2]));
        if (s_axi_awvalid[p] && s_axi_awready[p])
          csr_aw_count[p] += csr_burst_lines(s_axi_awaddr[p*`KMC_ADDR_W+:`KMC_ADDR_W],
                                             int'(s_axi_awlen[p*`KMC_LEN_W+:`KMC_LEN_W]),
                                             int'(s_axi_awsize[p*3+:3]), int'(s_axi_awburst[p*2+:2]));
        if (s_axi_rvalid[p] && s_axi_rready[p]) csr_r_count[p]++;
        if (s_axi_bvalid[p] && s_axi_bready[p]) csr_b_count[p]++;
      end
      if (irq === 1'b1 && !csr_irq_seen) csr_irq_rises++;
      csr_irq_seen = irq === 1'b1;

      // A training step times out once, when any channel waits past the limit
      for (int c = 0; c < NUM_CHANNELS; c++)
        csr_train_wait[c] = phy_train_req[c] ? csr_train_wait[c] + 1 : 0;
      if (csr_train_limit > 0) begin
        bit late;
        late = 1'b0;
        for (int c = 0; c < NUM_CHANNELS; c++)
          if (csr_train_wait[c] > csr_train_limit) late = 1'b1;
        if (late && !csr_train_late) csr_train_timeouts++;
        csr_train_late = late && (|phy_train_req);
      end
    end
  end

  // HELPERS
  // 64-byte lines an INCR or WRAP burst touches. FIXED bursts are not used
  // by these tests and are only counted, so that a check can refuse them.
  function automatic int csr_burst_lines(bit [`KMC_ADDR_W-1:0] addr, int len, int size, int burst);
    longint first;
    longint last;
    longint bytes;
    bytes = longint'(len + 1) << size;
    if (burst == BURST_FIXED) begin
      csr_fixed_bursts++;
      return 0;
    end
    if (burst == BURST_WRAP) return bytes <= 64 ? 1 : int'(bytes / 64);
    first = longint'(addr) >> 6;
    last = (((longint'(addr) >> size) << size) + bytes - 1) >> 6;
    return int'(last - first + 1);
  endfunction

  function automatic bit [11:0] csr_counter(int index);
    return u_fw.REG_CNT_BLOCK + 12'(4 * index);
  endfunction

  // A counter of PHY commands must equal the monitor's count at the read
  task automatic csr_check_command_counter(int index, int kind, string what);
    bit [31:0] value;
    u_fw.read_reg(csr_counter(index), value);
    if (value != 32'(csr_kind_snapshot[kind]))
      tb_error($sformatf("%s: counter %0d reads %0d, %0d commands seen on the PHY", what, index,
                         value, csr_kind_snapshot[kind]));
  endtask

  task automatic csr_check_maintenance_counters(string what);
    csr_check_command_counter(u_fw.CNT_REFAB, `KMC_CMD_REFAB, what);
    csr_check_command_counter(u_fw.CNT_REFPB, `KMC_CMD_REFPB, what);
    csr_check_command_counter(u_fw.CNT_REFP2B, `KMC_CMD_REFP2B, what);
    csr_check_command_counter(u_fw.CNT_PDE, `KMC_CMD_PDE, what);
    csr_check_command_counter(u_fw.CNT_SRE, `KMC_CMD_SRE, what);
  endtask

  // Line traffic moves one line per burst, so the grants of a port equal its
  // AR and AW handshakes once every request has been served
  task automatic csr_check_line_counters(string what);
    bit [31:0] value;
    longint refreshes;
    drain();
    idle(50);
    if (csr_fixed_bursts != 0) tb_error($sformatf("%s: %0d FIXED bursts, lines not counted", what, csr_fixed_bursts));
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      u_fw.read_reg(csr_counter(u_fw.CNT_PORT_RD + 2 * p), value);
      if (value != 32'(csr_ar_count[p]))
        tb_error($sformatf("%s: port %0d read lines %0d, %0d AR handshakes", what, p, value,
                           csr_ar_count[p]));
      u_fw.read_reg(csr_counter(u_fw.CNT_PORT_WR + 2 * p), value);
      if (value != 32'(csr_aw_count[p]))
        tb_error($sformatf("%s: port %0d write lines %0d, %0d AW handshakes", what, p, value,
                           csr_aw_count[p]));
    end
    // Writes are answered once queued, so WR commands can still issue here
    u_fw.read_reg(`KMC_REG_CNT0 + 12'(4 * u_fw.CNT_RD), value);
    if (value != 32'(csr_kind_snapshot[`KMC_CMD_RD]))
      tb_error($sformatf("%s: CNT_RD %0d, %0d RD commands", what, value, csr_kind_snapshot[`KMC_CMD_RD]));
    u_fw.read_reg(`KMC_REG_CNT0 + 12'(4 * u_fw.CNT_WR), value);
    if (value != 32'(csr_kind_snapshot[`KMC_CMD_WR]))
      tb_error($sformatf("%s: CNT_WR %0d, %0d WR commands", what, value, csr_kind_snapshot[`KMC_CMD_WR]));
    u_fw.read_reg(`KMC_REG_CNT0 + 12'(4 * u_fw.CNT_REF), value);
    refreshes = csr_kind_snapshot[`KMC_CMD_REFAB] + csr_kind_snapshot[`KMC_CMD_REFPB] +
        csr_kind_snapshot[`KMC_CMD_REFP2B];
    if (value != 32'(refreshes))
      tb_error($sformatf("%s: CNT_REF %0d, %0d refresh commands", what, value, refreshes));
    csr_check_maintenance_counters(what);
  endtask

  function automatic longint csr_refreshes();
    return csr_kind_count[`KMC_CMD_REFAB] + csr_kind_count[`KMC_CMD_REFPB] +
        csr_kind_count[`KMC_CMD_REFP2B];
  endfunction

  // Commands of one kind in a window of idle cycles
  task automatic csr_count_window(int kind, int cycles, output longint count);
    longint earlier = csr_kind_count[kind];
    idle(cycles);
    count = csr_kind_count[kind] - earlier;
  endtask

  // LIVE COMMIT OF EVERY SHADOW GROUP
  task automatic test_commit_live();
    traffic_t t;
    longint count;
    longint earlier;
    longint r_before[NUM_PORTS];
    longint b_before[NUM_PORTS];
    longint refresh_period;
    u_fw.defaults(1'b0);
    boot();
    t = line_traffic(64'h0400_0000, 1 << 16, 60);
    t.ids = 8;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
    idle(3000);
    csr_check_maintenance_counters("traffic");

    // Refresh: none after REF0.enable is committed low, then back at the
    // per-bank rate. The window stays far below the refresh deadline.
    refresh_period = longint'(u_fw.timing[0].refipb) / 2 + 1;
    u_fw.set_refresh(1'b0, 8, 8, 1'b1, int'(u_fw.ref1), 1'b0);
    u_fw.check_reg(`KMC_REG_REF0, u_fw.ref0);
    // Under load up to 8 intervals may be postponed, so the window spans ten
    csr_count_window(`KMC_CMD_REFPB, int'(10 * refresh_period), count);
    if (count == 0) tb_error("refresh stopped before COMMIT of REF0.enable low");
    u_fw.commit();
    idle(20);
    earlier = csr_refreshes();
    idle(int'(6 * refresh_period));
    if (csr_refreshes() != earlier)
      tb_error($sformatf("%0d refreshes after COMMIT of REF0.enable low", csr_refreshes() - earlier));
    u_fw.set_refresh(1'b1, 8, 8, 1'b1, int'(u_fw.ref1));
    csr_count_window(`KMC_CMD_REFPB, int'(6 * refresh_period), count);
    if (count < 2 * NUM_CHANNELS)
      tb_error($sformatf("%0d refreshes after COMMIT of REF0.enable high", count));
    csr_check_maintenance_counters("refresh commit");

    // QoS: throttle with an empty bucket stops port 0 at the commit, the
    // others go on, and the default settings let it finish
    u_fw.set_qos(0, u_fw.qos_word(12, 4, 64, `KMC_QOS_MODE_THROTTLE, 1'b0), u_fw.rate_word(0, 0),
                 1'b0);
    r_before[0] = csr_r_count[0];
    idle(300);
    if (csr_r_count[0] == r_before[0]) tb_error("port 0 idle before the QoS commit");

    // Tokens left in the bucket are spent before the port stops
    u_fw.commit();
    idle(2500);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      r_before[p] = csr_r_count[p];
      b_before[p] = csr_b_count[p];
    end
    idle(3000);
    if (csr_r_count[0] != r_before[0] || csr_b_count[0] != b_before[0])
      tb_error($sformatf("port 0 answered %0d R beats and %0d B under throttle with no tokens",
                         csr_r_count[0] - r_before[0], csr_b_count[0] - b_before[0]));
    /* verilator unroll_disable */
    for (int p = 1; p < NUM_PORTS; p++)
      if (csr_r_count[p] == r_before[p]) tb_error($sformatf("port %0d stalled by port 0's QoS", p));
    u_fw.set_qos(0, u_fw.qos_word(12, 4, 64, `KMC_QOS_MODE_OFF, 1'b1), u_fw.rate_word(512, 64));
    idle(1000);
    if (csr_r_count[0] == r_before[0]) tb_error("port 0 did not resume after the QoS commit");

    // Scheduler: pages stay open with idle_close 0 and close after the
    // commit of a short idle_close. Refresh is held off for the window.
    stop_traffic();
    u_fw.set_refresh(1'b0, 8, 8, 1'b0, int'(u_fw.ref1));
    u_fw.set_sched(20, 8, 0, 400, 800);
    drain();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int b = 0; b < 4; b++) queue_read(b % NUM_PORTS, 1, line_at(c, 0, 4 * b, 77, 3), 2, 5, BURST_INCR);
    drain();
    idle(50);
    earlier = csr_kind_count[`KMC_CMD_PRE] + csr_kind_count[`KMC_CMD_PREA];
    idle(800);
    if (csr_kind_count[`KMC_CMD_PRE] + csr_kind_count[`KMC_CMD_PREA] != earlier)
      tb_error("banks closed with idle_close 0");
    u_fw.set_sched(20, 8, 32, 400, 800);
    idle(200);
    if (csr_kind_count[`KMC_CMD_PRE] + csr_kind_count[`KMC_CMD_PREA] == earlier)
      tb_error("no bank closed within 200 cycles of the commit of idle_close 32");

    // Power: no power-down while PWR1 is only in the shadow, power-down
    // after the commit, then self-refresh
    u_fw.set_refresh(1'b1, 8, 8, 1'b1, int'(u_fw.ref1));
    u_fw.pwr0 = 32'((400 << 16) | 40);
    u_fw.pwr1 = 32'h1;
    u_fw.write_reg(`KMC_REG_PWR0, u_fw.pwr0);
    u_fw.write_reg(`KMC_REG_PWR1, u_fw.pwr1);
    csr_count_window(`KMC_CMD_PDE, 1000, count);
    if (count != 0) tb_error($sformatf("%0d PDE before the commit of PWR1.pd_enable", count));
    u_fw.commit();
    csr_count_window(`KMC_CMD_PDE, 1000, count);
    if (count == 0) tb_error("no PDE within 1000 idle cycles of the commit of PWR1.pd_enable");
    u_fw.set_power(40, 400, 1'b1, 1'b1, 1'b0);
    csr_count_window(`KMC_CMD_SRE, 3000, count);
    if (count == 0) tb_error("no SRE within 3000 idle cycles of the commit of PWR1.sr_enable");
    csr_check_maintenance_counters("power commit");
    u_fw.set_power(0, 0, 1'b0, 1'b0, 1'b0);

    // ECC settings reach the active copy only at the commit. No unit uses
    // them without ECC, so the readback of the shadow is what is checked.
    u_fw.write_reg(`KMC_REG_ECC_CTRL, 32'h0000_4001);
    u_fw.write_reg(`KMC_REG_ECC_SCRUB0, 32'h0000_0010);
    u_fw.write_reg(`KMC_REG_ECC_SCRUB1, 32'h0000_0100);
    u_fw.check_reg(`KMC_REG_ECC_CTRL, 32'h0000_4001);
    u_fw.check_reg(`KMC_REG_ECC_SCRUB0, 32'h0000_0010);
    u_fw.check_reg(`KMC_REG_ECC_SCRUB1, 32'h0000_0100);
    u_fw.write_reg(`KMC_REG_ECC_CTRL, 32'h0);
    u_fw.commit();

    // Traffic again, then every counter against what the interfaces showed
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 200 * scale, 6);
    wait_traffic();
    csr_check_line_counters("end");
  endtask

  // INTERRUPT SOURCES
  // Each source is enabled alone, must raise irq, and a W1C of its bit must
  // drop irq again.
  task automatic csr_expect_irq(int source, int limit, string what);
    bit [31:0] value;
    int waited = 0;
    while (irq !== 1'b1 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (irq !== 1'b1) begin
      tb_error($sformatf("%s: irq not raised within %0d cycles", what, limit));
      return;
    end
    u_fw.read_reg(`KMC_REG_IRQ_STATUS, value);
    if (!value[source]) tb_error($sformatf("%s: IRQ_STATUS 0x%02x without bit %0d", what, value, source));
    u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << source));
    @(posedge clk);
    if (irq !== 1'b0) tb_error($sformatf("%s: irq still high after the W1C", what));
    u_fw.read_reg(`KMC_REG_IRQ_STATUS, value);
    if (value[source]) tb_error($sformatf("%s: IRQ_STATUS bit %0d not cleared", what, source));
  endtask

  task automatic csr_irq_only(int source);
    u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'h3F);
    u_fw.write_reg(`KMC_REG_IRQ_ENABLE, 32'(1 << source));
  endtask

  // One line with a single-bit data error and one with a double-bit data
  // error, read back one at a time on a quiet controller
  task automatic csr_irq_ecc();
    longint lines[2];
    int words[2];
    bit done;
    bit [31:0] value;
    bit [31:0] corrected_before, uncorrected_before;
    bit [31:0] corrected_after, uncorrected_after;
    longint slverr_before;
    longint sure_before;
    int waited;

    ecc_track = 1'b1;
    /* verilator unroll_disable */
    for (int i = 0; i < 2; i++) begin
      lines[i] = line_at(i % NUM_CHANNELS, i, 3 + 5 * i, 21000 + 7 * i, 4 + 9 * i);
      words[i] = range(0, 7);
      void'(queue_write(i % NUM_PORTS, i, lines[i], 2, 5, BURST_INCR, STRB_FULL));
    end
    drain();

    // Writes are answered once queued, so the quiet window only counts once
    // both WRs have reached the PHY
    waited = 0;
    while (!(track_last_wr.exists(key_of(lines[0])) && track_last_wr.exists(key_of(lines[1]))) &&
           waited < CSR_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited == CSR_WAIT_LIMIT) tb_error("ECC lines: WR not issued within the wait limit");
    ecc_quiet();
    inject(lines[0], words[0], FLIP_DATA1, 1'b1, done);
    if (!done) tb_error($sformatf("single-bit injection into line 0x%010x refused", lines[0]));
    inject(lines[1], words[1], FLIP_DATA2, 1'b1, done);
    if (!done) tb_error($sformatf("double-bit injection into line 0x%010x refused", lines[1]));
    read_counters(corrected_before, uncorrected_before);
    slverr_before = txn_lines(CSR_STAT_SLVERR);
    sure_before = txn_lines(STAT_ECC_SLVERR_SURE);

    // ecc_corrected is held while disabled and raises irq once enabled
    csr_irq_only(u_fw.IRQ_ECC_UNCORRECTED);
    queue_read(0, 2, lines[0], 2, 5, BURST_INCR);
    drain();
    idle(10);
    if (txn_lines(CSR_STAT_SLVERR) != slverr_before)
      tb_error("ecc_corrected: the line with a corrected word was answered with SLVERR");
    if (irq !== 1'b0) tb_error("ecc_corrected: irq raised with only ecc_uncorrected enabled");
    u_fw.read_reg(`KMC_REG_IRQ_STATUS, value);
    if (!value[u_fw.IRQ_ECC_CORRECTED] || value[u_fw.IRQ_ECC_UNCORRECTED])
      tb_error($sformatf("ecc_corrected: IRQ_STATUS 0x%02x after a corrected word", value));
    u_fw.write_reg(`KMC_REG_IRQ_ENABLE, 32'(1 << u_fw.IRQ_ECC_CORRECTED));
    csr_expect_irq(u_fw.IRQ_ECC_CORRECTED, 20, "ecc_corrected");

    // ecc_uncorrected from the beat with the poisoned word
    csr_irq_only(u_fw.IRQ_ECC_UNCORRECTED);
    queue_read(1 % NUM_PORTS, 3, lines[1], 2, 5, BURST_INCR);
    csr_expect_irq(u_fw.IRQ_ECC_UNCORRECTED, CSR_WAIT_LIMIT, "ecc_uncorrected");
    drain();
    idle(10);
    u_fw.read_reg(`KMC_REG_IRQ_STATUS, value);
    if (value[u_fw.IRQ_ECC_CORRECTED] || value[u_fw.IRQ_ECC_UNCORRECTED])
      tb_error($sformatf("ecc_uncorrected: IRQ_STATUS 0x%02x after the W1C", value));

    // One word of each kind decoded, and exactly the poisoned beat SLVERR
    read_counters(corrected_after, uncorrected_after);
    check_counter_delta("CNT_ECC_CORR", corrected_before, corrected_after, 1);
    check_counter_delta("CNT_ECC_UNCORR", uncorrected_before, uncorrected_after, 1);
    if (txn_lines(STAT_ECC_SLVERR_SURE) != sure_before + 1 || txn_lines(CSR_STAT_SLVERR) != slverr_before + 1)
      tb_error($sformatf("%0d SLVERR beats (%0d required by the model), expected exactly the poisoned beat",
                         txn_lines(CSR_STAT_SLVERR) - slverr_before, txn_lines(STAT_ECC_SLVERR_SURE) - sure_before));
  endtask

  // Reset and set-up with a PHY that acknowledges training long after
  // TRAIN_TIMEOUT
  task automatic reset_with_late_training();
    u_fw.defaults(1'b0);
    u_fw.train_timeout = 300;
    csr_train_limit = 300;
    phy_train_latency = 2000;
    timing_active = 0;
    clock_period_ps = u_fw.period_ps(u_fw.timing[0].point);
    phy_tick_ns = real'(clock_period_ps) / 2000.0;
    foreach (phy_point_known[p]) phy_point_known[p] = 1'b0;
    sync_points();
    phy_timing = u_fw.image(0);
    phy_postpone = int'(u_fw.ref0[7:4]);
    phy_fill_zero = u_fw.ecc_enable;
    ->phy_update;
    rst_n <= 1'b0;
    idle(10);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) flush(p);
    txn_clear();
    u_fw.forget();
    rst_n <= 1'b1;
    @(posedge clk);
    clear_refresh_stats();
    txn_configure(u_fw.map_image(), NUM_PORTS, NUM_CHANNELS, int'(u_fw.ecc_enable));
    txn_set_unwritten(phy_fill_zero ? UNWRITTEN_CONSTANT : UNWRITTEN_PATTERN, 0);
    u_fw.configure();
  endtask

  // Training times out, then init_done follows the late acknowledge
  task automatic finish_late_training();
    bit [31:0] value;
    int timeouts_seen;
    csr_irq_only(u_fw.IRQ_TRAIN_TIMEOUT);
    u_fw.write_reg(`KMC_REG_CTRL, 32'(1 << u_fw.CTRL_INIT_START));
    u_fw.init_started = 1'b1;
    csr_expect_irq(u_fw.IRQ_TRAIN_TIMEOUT, 20000, "train_timeout");
    u_fw.check_reg(`KMC_REG_STATUS, 32'(1 << u_fw.STATUS_INIT_ERROR), 32'(1 << u_fw.STATUS_INIT_ERROR));
    u_fw.write_reg(`KMC_REG_IRQ_ENABLE, 32'(1 << u_fw.IRQ_INIT_DONE));
    csr_expect_irq(u_fw.IRQ_INIT_DONE, 20000, "init_done");
    u_fw.check_reg(`KMC_REG_STATUS, 32'(1 << u_fw.STATUS_INIT_DONE), 32'(1 << u_fw.STATUS_INIT_DONE));
    u_fw.init_done = 1'b1;
    timeouts_seen = csr_train_timeouts;
    csr_train_limit = 0;
    phy_train_latency = 20;
    ->phy_update;
    u_fw.write_reg(`KMC_REG_REF0, u_fw.ref0);
    u_fw.commit();
    u_fw.read_reg(csr_counter(u_fw.CNT_TRAIN_TIMEOUT), value);
    if (value != 32'(timeouts_seen) || timeouts_seen == 0)
      tb_error($sformatf("CNT_TRAIN_TIMEOUT %0d, %0d late training steps seen", value, timeouts_seen));
  endtask

  task automatic test_irq();
    bit [31:0] value;
    int rises;
    switch_t result;

    reset_with_late_training();

    // switch_error: a start before initialization is refused
    csr_irq_only(IRQ_SWITCH_ERROR);
    u_fw.start_switch();
    csr_expect_irq(IRQ_SWITCH_ERROR, 200, "switch_error");
    u_fw.check_reg(`KMC_REG_SWITCH_STATUS, 32'h2, 32'h3);
    u_fw.check_reg(`KMC_REG_STATUS, 32'(1 << STATUS_SWITCH_ERROR), 32'(1 << STATUS_SWITCH_ERROR));
    switch_error_seen = 1'b1;

    // train_timeout, then init_done once the late acknowledge arrives
    finish_late_training();

    // switch_done from a switch under light traffic
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, line_traffic(64'h0500_0000, 4096, 50), 100, 4);
    csr_irq_only(IRQ_SWITCH_DONE);
    rises = csr_irq_rises;
    run_switch(result, 1'b0, "switch_done");
    if (csr_irq_rises == rises) tb_error("switch_done: irq not raised");
    wait_traffic();
    drain();
    u_fw.read_reg(csr_counter(u_fw.CNT_SWITCH_DONE), value);
    if (value != 32'(switches_finished))
      tb_error($sformatf("CNT_SWITCH_DONE %0d, %0d switches finished", value, switches_finished));
    u_fw.read_reg(csr_counter(u_fw.CNT_SWITCH_REFUSED), value);
    if (value != 1) tb_error($sformatf("CNT_SWITCH_REFUSED %0d, 1 refused start", value));

    // ECC SOURCES
    // The ECC sources need inline ECC, which is fixed at initialization, so
    // the controller is reset and brought up again with CTRL.ecc_enable set.
    u_fw.defaults(1'b1);
    pwr_boot();
    csr_irq_ecc();
  endtask

  `KMC_TOP_TEST("commit_live", test_commit_live())
  `KMC_TOP_TEST("irq", test_irq())
