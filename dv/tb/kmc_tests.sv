  // TEST CONTROL
  string  test_name;
  int     seed;
  int     scale;
  int     metric_failures;
  bit     passed;
  bit     traffic_stop;
  int     traffic_running;
  longint hot_lines[$];

  localparam int DRAIN_LIMIT = 300000;
  localparam int WAIT_LIMIT = 20000;
  localparam int PERF_WINDOW = 100000;
  localparam int PERF_WARMUP = 5000;

  typedef struct {
    longint base;
    int     lines;
    int     read_pct;
    int     full_pct;
    int     max_len;
    int     fixed_pct;
    int     wrap_pct;
    int     unaligned_pct;
    int     ids;
    int     strb_mode;
    int     qos_max;
    int     urgent_pct;
    int     lock_pct;
    int     channel;
    bit     use_hot;
  } traffic_t;

  typedef struct {
    int     port;
    int     id;
    longint addr;
    int     len;
    int     size;
    int     burst;
  } shape_t;

  final if (passed) $display("TEST PASSED");

  // HELPERS
  function automatic traffic_t traffic(longint base, int lines, int read_pct);
    traffic_t t;
    t.base = base;
    t.lines = lines;
    t.read_pct = read_pct;
    t.full_pct = 70;
    t.max_len = 8;
    t.fixed_pct = 10;
    t.wrap_pct = 10;
    t.unaligned_pct = 20;
    t.ids = 8;
    t.strb_mode = STRB_MIXED;
    t.qos_max = 15;
    t.urgent_pct = 5;
    t.lock_pct = 2;
    t.channel = -1;
    t.use_hot = 1'b0;
    return t;
  endfunction

  // Full-line INCR accesses only, as the performance and refresh loads use.
  function automatic traffic_t line_traffic(longint base, int lines, int read_pct);
    traffic_t t;
    t = traffic(base, lines, read_pct);
    t.full_pct = 100;
    t.max_len = 2;
    t.fixed_pct = 0;
    t.wrap_pct = 0;
    t.unaligned_pct = 0;
    t.strb_mode = STRB_FULL;
    t.lock_pct = 0;
    t.urgent_pct = 0;
    return t;
  endfunction

  function automatic int channel_of(longint addr);
    int channel, rank, bank, row, lcol;
    void'(txn_decode(addr, channel, rank, bank, row, lcol));
    return channel;
  endfunction

  function automatic bit decerr_of(longint addr);
    int channel, rank, bank, row, lcol;
    return txn_decode(addr, channel, rank, bank, row, lcol) != 0;
  endfunction

  function automatic longint line_at(int channel, int rank, int bank, int row, int lcol);
    return txn_encode(channel, rank, bank, row, lcol);
  endfunction

  function automatic longint random_line(traffic_t t);
    longint addr;
    /* verilator unroll_disable */
    for (int i = 0; i < 64; i++) begin
      if (t.use_hot) addr = hot_lines[range(0, hot_lines.size() - 1)];
      else addr = t.base + 64 * longint'(range(0, t.lines - 1));
      if (t.channel < 0 || channel_of(addr) == t.channel) return addr;
    end
    return addr;
  endfunction

  function automatic void issue(int port, traffic_t t);
    int     burst;
    int     size;
    int     len;
    int     roll;
    int     id;
    longint addr;
    bit     read;
    bit     lock;
    read = chance(t.read_pct);
    roll = range(0, 99);
    burst = roll < t.fixed_pct ? BURST_FIXED
        : roll < t.fixed_pct + t.wrap_pct ? BURST_WRAP : BURST_INCR;
    size = chance(t.full_pct) ? 5 : range(0, 4);
    case (burst)
      BURST_FIXED: len = range(1, 4);
      BURST_WRAP: len = 2 << range(0, 3);
      default: len = range(1, t.max_len);
    endcase
    addr = random_line(t);
    lock = chance(t.lock_pct);
    // Exclusive accesses are kept to legal AXI shapes: aligned INCR of 32 to 128 bytes.
    if (lock) begin
      burst = BURST_INCR;
      size = 5;
      len = 1 << range(0, 2);
      addr = addr & ~longint'(32 * len - 1);
    end else if (burst != BURST_WRAP && chance(t.unaligned_pct)) begin
      addr += range(0, 63);
    end else begin
      addr += (range(0, 63) >> size) << size;
    end
    id = range(0, t.ids - 1);
    if (read) queue_read(port, id, addr, len, size, burst, range(0, t.qos_max), chance(t.urgent_pct), lock);
    else
      void'(queue_write(port, id, addr, len, size, burst, t.strb_mode, range(0, t.qos_max),
                        chance(t.urgent_pct), lock));
  endfunction

  task automatic wait_queue(int port, int depth);
    while (ar_queue[port].size() + aw_queue[port].size() >= depth) @(posedge clk);
  endtask

  task automatic run_traffic(int port, traffic_t t, int count, int depth);
    /* verilator unroll_disable */
    for (int i = 0; count < 0 || i < count; i++) begin
      while (ar_queue[port].size() + aw_queue[port].size() >= depth && !traffic_stop) @(posedge clk);
      if (traffic_stop) break;
      issue(port, t);
    end
    traffic_running--;
  endtask

  task automatic start_traffic(int port, traffic_t t, int count, int depth = 4);
    traffic_running++;
    fork
      run_traffic(port, t, count, depth);
    join_none
  endtask

  task automatic wait_traffic();
    while (traffic_running > 0) @(posedge clk);
    traffic_stop = 1'b0;
  endtask

  task automatic stop_traffic();
    traffic_stop = 1'b1;
    wait_traffic();
  endtask

  function automatic bit all_idle();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++)
      if (pending(p) != 0 || w_queue[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(int limit = DRAIN_LIMIT);
    int waited;
    waited = 0;
    while (!all_idle()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        txn_report();
        $display("TEST FAILED: traffic did not drain within %0d cycles", limit);
        $fatal(1);
      end
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_write(int handle, string what);
    int waited;
    waited = 0;
    while (!txn_write_done(handle)) begin
      @(posedge clk);
      waited++;
      if (waited == WAIT_LIMIT) tb_error($sformatf("%s: no B within %0d cycles", what, WAIT_LIMIT));
    end
  endtask

  task automatic wait_port_idle(int port, int limit, string what, output int waited);
    waited = 0;
    while (pending(port) != 0) begin
      @(posedge clk);
      waited++;
      if (waited == limit) tb_error($sformatf("%s: port %0d not done within %0d cycles", what, port, limit));
    end
  endtask

  task automatic prefill(longint base, int lines);
    /* verilator unroll_disable */
    for (int i = 0; i < lines; i++) begin
      wait_queue(i % NUM_PORTS, 8);
      void'(queue_write(i % NUM_PORTS, range(0, 7), base + 64 * i, 2, 5, BURST_INCR, STRB_FULL));
    end
    drain();
  endtask

  task automatic set_knobs(int valid, int rready, int bready);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      valid_pct[p] = valid;
      rready_pct[p] = rready;
      bready_pct[p] = bready;
    end
  endtask

  task automatic set_mr4(int value);
    phy_mr4[0] = value;
    phy_mr4[1] = value;
    ->phy_update;
    @(posedge clk);
  endtask

  function automatic void clear_logs();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      command_log[c].delete();
      rd_valid_log[c].delete();
    end
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      rvalid_log[p].delete();
      ar_accept_log[p].delete();
    end
  endfunction

  function automatic void metric(string name, real value, real target, bit at_least);
    bit met;
    met = at_least ? value >= target : value <= target;
    $display("METRIC %s %0.3f %0.3f", name, value, target);
    if (!met) begin
      metric_failures++;
      $display("[%0d] METRIC MISSED %s %0.3f, target %s %0.3f", cycle, name, value,
               at_least ? "at least" : "at most", target);
    end
  endfunction

  // BRING-UP
  task automatic boot(int reset_cycles = 10);
    @(posedge clk);
    phy_timing = u_fw.image(0);
    phy_postpone = int'(u_fw.ref0[7:4]);
    phy_fill_zero = u_fw.ecc_enable;
    ->phy_update;
    rst_n <= 1'b0;
    repeat (reset_cycles) @(posedge clk);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) flush(p);
    txn_clear();
    u_fw.forget();
    rst_n <= 1'b1;
    @(posedge clk);
    start_firmware();
  endtask

  task automatic start_firmware();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (phy_dram_reset_n[c] !== 1'b0) tb_error($sformatf("channel %0d dram_reset_n high after reset", c));
    clear_refresh_stats();
    txn_configure(u_fw.map_image(), NUM_PORTS, NUM_CHANNELS, int'(u_fw.ecc_enable));
    txn_set_unwritten(phy_fill_zero ? UNWRITTEN_CONSTANT : UNWRITTEN_PATTERN, 0);
    clear_logs();
    log_commands = 1'b1;
    u_fw.bring_up();
    check_init();
    log_commands = 1'b0;
    clear_logs();
    clear_refresh_stats();
  endtask

  // The init routine issues the valid MRW table entries to both ranks in
  // table order, then an MRR of MR4 to each rank.
  task automatic check_init();
    bit [31:0] mrr_result;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      phy_cmd_t seen[$];
      int expected[$];
      int mr4_reads;
      if (phy_dram_reset_n[c] !== 1'b1) tb_error($sformatf("channel %0d dram_reset_n low after init", c));
      mr4_reads = 0;
      foreach (command_log[c][i]) begin
        if (command_log[c][i].kind == `KMC_CMD_MRW) seen.push_back(command_log[c][i]);
        if (command_log[c][i].kind == `KMC_CMD_MRR && command_log[c][i].mra == 4) mr4_reads++;
      end
      /* verilator unroll_disable */
      for (int i = 0; i < 32; i++) begin
        bit [31:0] entry = u_fw.mrw_table[0][i];
        if (!entry[`KMC_MRW_VALID]) continue;
        /* verilator unroll_disable */
        for (int r = 0; r < 2; r++)
          if (entry[24+r]) expected.push_back(int'({r[0], entry[15:0]}));
      end
      if (seen.size() != expected.size())
        tb_error($sformatf("channel %0d init issued %0d MRWs, expected %0d", c, seen.size(),
                           expected.size()));
      /* verilator unroll_disable */
      for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
        int got = (seen[i].rank << 16) | (seen[i].mra << 8) | seen[i].mrd;
        if (got != expected[i])
          tb_error($sformatf("channel %0d init MRW %0d is rank %0d MR%0d 0x%02x, expected rank %0d MR%0d 0x%02x",
                             c, i, seen[i].rank, seen[i].mra, seen[i].mrd, expected[i] >> 16,
                             (expected[i] >> 8) & 255, expected[i] & 255));
      end
      if (mr4_reads < 2) tb_error($sformatf("channel %0d init issued %0d MRRs of MR4, expected 2", c, mr4_reads));
    end
    u_fw.read_reg(`KMC_REG_MRR_RESULT, mrr_result);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (mrr_result[8*c+:2] != 2'(phy_mr4[c]))
        tb_error($sformatf("MRR_RESULT 0x%08x, channel %0d MR4 rate code %0d expected", mrr_result, c,
                           phy_mr4[c]));
  endtask

  // END OF TEST
  task automatic finish_test();
    int total;
    stop_traffic();
    drain();
    idle(100);
    total = txn_errors() + tb_errors + u_fw.errors + u_fw.u_apb.errors + metric_failures;
    txn_report();
    $display("RESULT %s seed %0d: model errors %0d, testbench errors %0d, firmware errors %0d, APB errors %0d, missed metrics %0d, responses checked %0d, cycles %0d",
             test_name, seed, txn_errors(), tb_errors, u_fw.errors, u_fw.u_apb.errors,
             metric_failures, txn_checked(), cycle);
    if (total == 0 && txn_checked() > 0) begin
      passed = 1'b1;
      $finish;
    end else begin
      if (txn_checked() == 0) $display("TEST FAILED: no transaction was checked");
      else $display("TEST FAILED: %0d errors", total);
      $fatal(1);
    end
  endtask

  // TIMING SET FOR DR-1 AND DR-3
  // Smallest legal values, with odd tick counts to exercise both slots.
  function automatic void minimum_timing(int set);
    u_fw.timing[set].rcd = 5;
    u_fw.timing[set].rppb = 3;
    u_fw.timing[set].rpab = 5;
    u_fw.timing[set].ras = 9;
    u_fw.timing[set].rc = 13;
    u_fw.timing[set].rrd = 3;
    u_fw.timing[set].faw = 15;
    u_fw.timing[set].rtp = 3;
    u_fw.timing[set].ccd_s = 4;
    u_fw.timing[set].ccd_l = 5;
    u_fw.timing[set].wtr_s = 3;
    u_fw.timing[set].wtr_l = 5;
    u_fw.timing[set].wr = 7;
    u_fw.timing[set].rtw = 5;
    u_fw.timing[set].ccd_r = 5;
    u_fw.timing[set].mrd = 3;
    u_fw.timing[set].mrw = 3;
    u_fw.timing[set].mrr = 3;
    u_fw.timing[set].xp = 3;
    u_fw.timing[set].cke = 3;
    u_fw.timing[set].rfcab = 41;
    u_fw.timing[set].rfcpb = 21;
    u_fw.timing[set].xsr = 45;
    u_fw.timing[set].sr = 5;
    u_fw.timing[set].pbr2pbr = 9;
    u_fw.timing[set].pbr2act = 3;
    u_fw.timing[set].wl = 2;
    u_fw.timing[set].rl = 2;
  endfunction

  // BURSTS
  task automatic read_back(ref shape_t batch[$]);
    drain();
    foreach (batch[i])
      queue_read((batch[i].port + 1) % NUM_PORTS, batch[i].id, batch[i].addr, batch[i].len,
                 batch[i].size, batch[i].burst);
    drain();
    batch.delete();
  endtask

  task automatic test_bursts();
    shape_t batch[$];
    longint next;
    int     port;
    int     lens[$];
    traffic_t t;
    u_fw.defaults(1'b0);
    boot();
    set_knobs(70, 60, 60);
    next = 64'h0100_0000;
    port = 0;
    /* verilator unroll_disable */
    for (int burst = 0; burst < 3; burst++) begin
      /* verilator unroll_disable */
      for (int size = 0; size < 6; size++) begin
        if (burst == BURST_INCR) lens = {1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 32, 64, 255, 256};
        else if (burst == BURST_WRAP) lens = {2, 4, 8, 16};
        else lens = {1, 2, 3, 5, 8, 16};
        foreach (lens[i]) begin
          /* verilator unroll_disable */
          for (int align = 0; align < 3; align++) begin
            shape_t s;
            int bytes;
            if (lens[i] > 64 && size != 5 && size != 0 && align != 0) continue;
            bytes = lens[i] << size;
            s.port = port;
            s.id = range(0, 15);
            s.len = lens[i];
            s.size = size;
            s.burst = burst;
            s.addr = next;
            if (align == 1 || (align == 2 && burst == BURST_WRAP)) s.addr += (range(0, 127) >> size) << size;
            else if (align == 2) s.addr += range(0, 127);
            void'(queue_write(s.port, s.id, s.addr, s.len, s.size, s.burst, STRB_MIXED));
            batch.push_back(s);
            next = (next + bytes + 4096 + 128) & ~longint'(4095);
            port = (port + 1) % NUM_PORTS;
            if (batch.size() == 48) read_back(batch);
          end
        end
      end
    end
    read_back(batch);

    // Random traffic with backpressure on all ports at once
    t = traffic(64'h0200_0000, 2048, 50);
    t.max_len = 16;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 300 * scale);
    wait_traffic();
    drain();
    set_knobs(100, 100, 100);
  endtask

  // SAME-ID READS SPLIT ACROSS CHANNELS
  task automatic test_split_id();
    traffic_t load;
    longint base;
    base = 64'h0300_0000;
    u_fw.defaults(1'b0);
    boot();
    prefill(base, 512);
    load = line_traffic(base, 512, 100);
    load.channel = 0;
    load.max_len = 8;
    /* verilator unroll_disable */
    for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, load, 600 * scale, 8);
    /* verilator unroll_disable */
    for (int i = 0; i < 300 * scale; i++) begin
      longint addr;
      int lines;
      wait_queue(0, 4);
      addr = base + 64 * range(0, 500);
      lines = range(1, 4);
      if (chance(20)) queue_read(0, range(0, 1), addr, 4, 5, BURST_WRAP);
      else if (chance(20)) queue_read(0, range(0, 1), addr + range(0, 31), 2 * lines + 1, 4, BURST_INCR);
      else queue_read(0, range(0, 1), addr, 2 * lines, 5, BURST_INCR);
    end
    wait_traffic();
    drain();
  endtask

  // SEVERAL PORTS ON ONE LINE
  task automatic same_line_worker(int port, longint base, int count);
    int handles[$];
    /* verilator unroll_disable */
    for (int i = 0; i < count; i++) begin
      longint line;
      int other;
      int h;
      line = base + 64 * range(0, 15);
      other = range(0, NUM_PORTS - 1);
      handles.delete();
      case (range(0, 4))
        0: begin
          h = queue_write(port, range(0, 3), line, 2, 5, BURST_INCR, STRB_FULL);
          wait_write(h, "forwarding write");
          queue_read(other, range(0, 3), line, 2, 5, BURST_INCR);
        end
        1: begin
          /* verilator unroll_disable */
          for (int k = 0; k < 4; k++)
            handles.push_back(queue_write(port, k, line + 32 * (k % 2), 1, 5, BURST_INCR, STRB_LANE_SET + k));
          foreach (handles[k]) wait_write(handles[k], "merging write");
          queue_read(other, range(0, 3), line, 2, 5, BURST_INCR);
        end
        2: begin
          /* verilator unroll_disable */
          for (int k = 0; k < 4; k++)
            handles.push_back(queue_write((port + k) % NUM_PORTS, k, line + range(0, 63), 1, range(0, 3),
                                          BURST_INCR, STRB_RANDOM));
          foreach (handles[k]) wait_write(handles[k], "merging write from several ports");
          queue_read(other, range(0, 3), line, 4, 4, BURST_INCR);
        end
        3: begin
          queue_read(port, range(0, 3), line, 2, 5, BURST_INCR);
          h = queue_write(other, range(0, 3), line, 2, 5, BURST_INCR, STRB_RANDOM);
          wait_write(h, "write after read");
          queue_read(port, range(0, 3), line, 2, 5, BURST_INCR);
        end
        default: begin
          h = queue_write(port, range(0, 3), line + range(0, 63), range(1, 4), range(0, 4), BURST_INCR,
                          STRB_RANDOM);
          queue_read(other, range(0, 3), line, 2, 5, BURST_INCR);
          wait_write(h, "write with a read in flight");
        end
      endcase
      wait_queue(port, 4);
    end
    traffic_running--;
  endtask

  task automatic test_same_line();
    longint base;
    base = 64'h0400_0000;
    u_fw.defaults(1'b0);
    boot();
    prefill(base, 16);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      traffic_running++;
      fork
        same_line_worker(port, base, 150 * scale);
      join_none
    end
    wait_traffic();
    drain();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 16; i++) queue_read(p, 0, base + 64 * i, 2, 5, BURST_INCR);
    drain();
  endtask

  // DR-1: PICK AND PLACEMENT AT MINIMUM TIMINGS
  task automatic test_dr1();
    traffic_t hits;
    traffic_t conflicts;
    traffic_t mixed;
    u_fw.defaults(1'b0);
    minimum_timing(0);
    boot();

    // Back-to-back row hits on one row per channel
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int col = 0; col < 32; col++) hot_lines.push_back(line_at(c, 0, 5, 77, col));
    hits = line_traffic(0, 0, 100);
    hits.use_hot = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, hits, 400 * scale, 8);
    wait_traffic();
    drain();

    // ACT, PRE and RD interleaved: three rows in each of four banks of both ranks
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++)
        for (int b = 0; b < 4; b++)
          for (int row = 0; row < 3; row++)
            for (int col = 0; col < 4; col++) hot_lines.push_back(line_at(c, r, b * 5, 200 + row, col));
    conflicts = line_traffic(0, 0, 70);
    conflicts.use_hot = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, conflicts, 400 * scale, 8);
    wait_traffic();
    drain();

    // Random traffic of every shape over a small region
    mixed = traffic(64'h0500_0000, 1024, 60);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, mixed, 300 * scale, 6);
    wait_traffic();
    drain();
  endtask

  // DR-2: RE-READ OF LINES JUST WRITTEN UNDER A FULL WRITE QUEUE
  task automatic test_dr2();
    traffic_t writes;
    traffic_t reads;
    longint fresh;
    u_fw.defaults(1'b0);
    u_fw.sched0 = u_fw.sched_word(12, 4, 0);
    boot();
    writes = line_traffic(64'h0600_0000, 4096, 0);
    writes.channel = 0;
    reads = line_traffic(64'h0700_0000, 4096, 100);
    reads.channel = 0;
    /* verilator unroll_disable */
    for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, writes, -1, 8);
    start_traffic(0, reads, -1, 3);
    fresh = 64'h0800_0000;
    /* verilator unroll_disable */
    for (int round = 0; round < 12 * scale; round++) begin
      int handles[$];
      longint lines[$];
      while (lines.size() < 16) begin
        if (channel_of(fresh) == 0) lines.push_back(fresh);
        fresh += 64;
      end
      foreach (lines[i]) handles.push_back(queue_write(0, 9, lines[i], 2, 5, BURST_INCR, STRB_FULL));
      foreach (lines[i]) begin
        wait_write(handles[i], "DR-2 write");
        queue_read(0, 10 + i % 4, lines[i], 2, 5, BURST_INCR);
      end
    end
    stop_traffic();
    drain();
  endtask

  // DR-3: NARROW WRITES MERGING WHILE WRITES DRAIN AT FULL RATE
  task automatic test_dr3();
    traffic_t writes;
    longint lines[$];
    u_fw.defaults(1'b0);
    u_fw.timing[0].wl = 2;
    u_fw.sched0 = u_fw.sched_word(12, 4, 0);
    boot();
    writes = line_traffic(64'h0900_0000, 4096, 0);
    writes.channel = 0;
    /* verilator unroll_disable */
    for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, writes, -1, 8);
    /* verilator unroll_disable */
    for (int i = 0; lines.size() < 8; i++)
      if (channel_of(64'h0A00_0000 + 64 * i) == 0) lines.push_back(64'h0A00_0000 + 64 * i);
    /* verilator unroll_disable */
    for (int round = 0; round < 150 * scale; round++) begin
      int handles[$];
      longint line;
      line = lines[range(0, lines.size() - 1)];
      /* verilator unroll_disable */
      for (int k = 0; k < 6; k++)
        handles.push_back(queue_write(0, k, line + 32 * range(0, 1), 1, 5, BURST_INCR,
                                      k % 2 ? STRB_SPARSE : STRB_LANE_SET + range(0, 3)));
      if (chance(50))
        handles.push_back(queue_write(0, 7, line + range(0, 63), range(1, 8), range(0, 2), BURST_INCR,
                                      STRB_RANDOM));
      foreach (handles[k]) wait_write(handles[k], "DR-3 narrow write");
      queue_read(0, 8, line, 2, 5, BURST_INCR);
    end
    stop_traffic();
    drain();
    foreach (lines[i]) queue_read(1 % NUM_PORTS, 0, lines[i], 2, 5, BURST_INCR);
    drain();
  endtask

  // DR-4: A LONE REQUEST THAT WAITS ON THE OTHER DIRECTION
  task automatic test_dr4();
    traffic_t stream;
    int waited;
    int worst;
    u_fw.defaults(1'b0);
    boot();
    prefill(64'h0B00_0000, 64);

    // Streaming reads, one narrow write then a read of its line
    stream = line_traffic(64'h0C00_0000, 8192, 100);
    /* verilator unroll_disable */
    for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, stream, -1, 8);
    worst = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 30 * scale; i++) begin
      longint line;
      int h;
      line = 64'h0B00_0000 + 64 * range(0, 63);
      h = queue_write(0, 1, line + 32 * range(0, 1), 1, 5, BURST_INCR, STRB_SPARSE);
      wait_write(h, "DR-4 narrow write");
      queue_read(0, 2, line, 2, 5, BURST_INCR);
      wait_port_idle(0, WAIT_LIMIT, "DR-4 read behind a narrow write", waited);
      if (waited > worst) worst = waited;
    end
    stop_traffic();
    drain();
    $display("[%0d] DR-4 longest read behind a narrow write: %0d cycles", cycle, worst);

    // Mirror case: streaming writes, one read then a narrow write of its line
    stream = line_traffic(64'h0D00_0000, 8192, 0);
    /* verilator unroll_disable */
    for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, stream, -1, 8);
    worst = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 30 * scale; i++) begin
      longint line;
      line = 64'h0B00_0000 + 64 * range(0, 63);
      queue_read(0, 3, line, 2, 5, BURST_INCR);
      while (ar_queue[0].size() != 0 || s_axi_arvalid[0]) @(posedge clk);
      void'(queue_write(0, 4, line + 32 * range(0, 1), 1, 5, BURST_INCR, STRB_SPARSE));
      wait_port_idle(0, WAIT_LIMIT, "DR-4 write behind a read", waited);
      if (waited > worst) worst = waited;
    end
    stop_traffic();
    drain();
    $display("[%0d] DR-4 longest write behind a read: %0d cycles", cycle, worst);
  endtask

  // REFRESH CHECKS
  // The refresh count of each rank must stay within the debt limits of the
  // time that passed, and no bank may go P + 1 rotations without a refresh.
  function automatic void check_refresh(string what);
    check_refresh_of_set(0, what, 0);
  endfunction

  // A window of fewer than least intervals fails, because it cannot show the debt limits.
  function automatic void check_refresh_of_set(int set, string what, int least);
    int interval;
    int rotation;
    int postpone;
    int pullin;
    int gran;
    longint expected;
    gran = u_fw.timing[set].gran;
    interval = u_fw.refresh_interval(set);
    rotation = gran == `KMC_REFGRAN_AB ? interval : gran == `KMC_REFGRAN_PB ? 16 * interval : 8 * interval;
    postpone = int'(u_fw.ref0[7:4]);
    pullin = int'(u_fw.ref0[11:8]);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++) begin
        expected = refresh_time[c][r] / interval;
        $display("[%0d] %s refresh channel %0d rank %0d: %0d commands, %0d intervals", cycle, what, c, r,
                 refresh_commands[c][r], expected);
        if (expected < least)
          tb_error($sformatf("%s: window of %0d intervals is too short", what, expected));
        if (refresh_commands[c][r] > expected + postpone + pullin + 2
            || refresh_commands[c][r] + postpone + pullin + 2 < expected)
          tb_error($sformatf("%s: channel %0d rank %0d issued %0d refreshes over %0d intervals (P %0d, L %0d)",
                             what, c, r, refresh_commands[c][r], expected, postpone, pullin));
        /* verilator unroll_disable */
        for (int b = 0; b < 16; b++)
          if (bank_gap_max[c][r][b] > longint'(postpone + 1) * rotation)
            tb_error($sformatf("%s: channel %0d rank %0d bank %0d went %0d ticks without refresh, deadline %0d",
                               what, c, r, b, bank_gap_max[c][r][b], (postpone + 1) * rotation));
      end
  endfunction

  function automatic int refreshes_of(int c, int r, int b);
    return bank_refresh_count[c][r][b];
  endfunction

  // DR-5: ROW HITS AGAINST AN URGENT PER-BANK REFRESH AT 4X
  // The 1x intervals are kept: at 4x a per-bank refresh is then due every
  // 140 ticks, which tpbR2pbR (104) still allows. Halved intervals would not.
  task automatic test_dr5();
    traffic_t poll;
    u_fw.defaults(1'b0);
    u_fw.ref0 = u_fw.ref_word(1'b1, 8, 8, 1'b1);
    u_fw.ref1 = 1000;
    phy_mr4[0] = 2;
    phy_mr4[1] = 2;
    boot();
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int col = 0; col < 32; col++) hot_lines.push_back(line_at(0, 0, 6, 321, col));
    poll = line_traffic(0, 0, 100);
    poll.use_hot = 1'b1;
    idle(2000);
    clear_refresh_stats();
    start_traffic(0, poll, -1, 8);
    start_traffic(1 % NUM_PORTS, poll, -1, 8);
    idle(40000 * scale);
    stop_traffic();
    drain();
    check_refresh("DR-5");
    if (refreshes_of(0, 0, 6) == 0) tb_error("DR-5: the polled bank was never refreshed");
    set_mr4(0);
  endtask

  // DR-7: REFRESH COUNTS IN PER-BANK AND PER-2-BANK MODES
  task automatic test_dr7(int gran);
    traffic_t t;
    u_fw.defaults(1'b0);
    u_fw.short_refresh(0);
    u_fw.timing[0].gran = gran;
    boot();
    t = line_traffic(0, 1 << 20, 65);
    t.ids = 16;
    idle(3000);
    clear_refresh_stats();
    /* verilator unroll_disable */
    for (int phase = 0; phase < 4; phase++) begin
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
      idle(15000 * scale);
      stop_traffic();
      drain();
      idle(range(500, 3000));
    end
    check_refresh(gran == `KMC_REFGRAN_PB ? "DR-7 per-bank" : "DR-7 per-2-bank");
  endtask

  // DR-8: PULL-INS, THEN ROW HITS, THEN AN MR4 RATE INCREASE
  task automatic test_dr8();
    traffic_t hits;
    int idle_refreshes;
    longint idle_intervals;
    u_fw.defaults(1'b0);
    u_fw.ref0 = u_fw.ref_word(1'b1, 8, 8, 1'b1);
    u_fw.ref1 = 500;
    boot();
    clear_refresh_stats();
    idle(12000);
    idle_refreshes = refresh_commands[0][0];
    idle_intervals = refresh_time[0][0] / u_fw.timing[0].refipb;
    $display("[%0d] DR-8 idle: %0d refreshes over %0d intervals on channel 0 rank 0", cycle,
             idle_refreshes, idle_intervals);
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int col = 0; col < 32; col++) hot_lines.push_back(line_at(0, 0, 9, 4321, col));
    /* verilator unroll_disable */
    for (int col = 0; col < 32; col++) hot_lines.push_back(line_at(NUM_CHANNELS - 1, 1, 2, 99, col));
    hits = line_traffic(0, 0, 100);
    hits.use_hot = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, hits, -1, 8);
    idle(20000 * scale);
    set_mr4(2);
    idle(20000 * scale);
    stop_traffic();
    drain();
    check_refresh("DR-8");
    set_mr4(0);
  endtask

  // DECODE ERRORS, CAPACITY AND ECC HOLES (DR-14)
  function automatic int decerr_lines(longint addr, int len, int size);
    longint line;
    longint last;
    int count;
    count = 0;
    last = -1;
    /* verilator unroll_disable */
    for (int beat = 0; beat < len; beat++) begin
      line = (beat == 0 ? addr : ((addr >> size) << size) + (longint'(beat) << size)) & ~longint'(63);
      if (line != last && decerr_of(line)) count++;
      last = line;
    end
    return count;
  endfunction

  task automatic test_decerr(bit ecc);
    longint cap;
    longint expected;
    longint row_base;
    bit [31:0] decerr_start;
    bit [31:0] decerr_end;
    u_fw.defaults(ecc);
    boot();
    cap = longint'(1) << u_fw.cap_log2();
    u_fw.read_reg(`KMC_REG_CNT0 + 12'h14, decerr_start);
    expected = 0;

    // Capacity limit: the aliases below the limit are filled first
    prefill(cap - 64 * 64, 64);
    prefill(0, 64);
    /* verilator unroll_disable */
    for (int i = 0; i < 24; i++) begin
      longint addr;
      int len;
      int size;
      size = chance(70) ? 5 : range(0, 4);
      len = range(2, 16);
      addr = cap - 64 * range(1, 6) + ((range(0, 63) >> size) << size);
      if (i % 6 == 5) addr = cap + 64 * range(0, 63);
      expected += decerr_lines(addr, len, size);
      void'(queue_write(i % NUM_PORTS, range(0, 7), addr, len, size, BURST_INCR, STRB_RANDOM));
      expected += decerr_lines(addr, len, size);
      queue_read((i + 1) % NUM_PORTS, range(0, 7), addr, len, size, BURST_INCR);
      drain();
    end
    /* verilator unroll_disable */
    for (int i = 0; i < 8; i++) begin
      longint addr;
      addr = (longint'(1) << (39 - i % 3)) + 64 * range(0, 1023);
      expected += decerr_lines(addr, 4, 5);
      void'(queue_write(i % NUM_PORTS, i, addr, 4, 5, BURST_INCR, STRB_FULL));
      expected += decerr_lines(addr, 4, 5);
      queue_read(i % NUM_PORTS, i, addr, 4, 5, BURST_INCR);
    end
    drain();
    /* verilator unroll_disable */
    for (int i = 0; i < 64; i++) begin
      queue_read(i % NUM_PORTS, 0, cap - 64 * 64 + 64 * i, 2, 5, BURST_INCR);
      queue_read(i % NUM_PORTS, 1, 64 * i, 2, 5, BURST_INCR);
    end
    drain();

    // ECC holes: fill the data lines of a row pair, then write across the holes
    if (ecc) begin
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++)
        for (int col = 0; col < 28; col++) begin
          wait_queue(col % NUM_PORTS, 8);
          void'(queue_write(col % NUM_PORTS, 0, line_at(c, 1, 3, 1000, col), 2, 5, BURST_INCR, STRB_FULL));
        end
      drain();
      row_base = line_at(0, 1, 3, 1000, 0);
      /* verilator unroll_disable */
      for (int i = 0; i < 16; i++) begin
        longint addr;
        int len;
        int size;
        size = chance(70) ? 5 : range(3, 4);
        len = range(4, 16);
        addr = row_base + 64 * NUM_CHANNELS * range(24, 31) + ((range(0, 63) >> size) << size);
        expected += decerr_lines(addr, len, size);
        void'(queue_write(i % NUM_PORTS, range(0, 7), addr, len, size, BURST_INCR, STRB_RANDOM));
        drain();
      end
      /* verilator unroll_disable */
      for (int i = 0; i < 8; i++) begin
        longint addr;
        addr = row_base + 64 * NUM_CHANNELS * range(28, 31);
        void'(queue_write(i % NUM_PORTS, 1, addr, range(1, 4), 5, BURST_FIXED, STRB_FULL));
        queue_read(i % NUM_PORTS, 2, addr, range(1, 4), 5, BURST_FIXED);
        queue_read(i % NUM_PORTS, 3, addr & ~longint'(255), 8, 5, BURST_WRAP);
      end
      drain();
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++)
        for (int col = 0; col < 32; col++) begin
          longint addr;
          addr = line_at(c, 1, 3, 1000, col);
          if (col >= 28) expected += 1;
          queue_read(col % NUM_PORTS, 4, addr, 2, 5, BURST_INCR);
        end
      drain();
    end

    u_fw.read_reg(`KMC_REG_CNT0 + 12'h14, decerr_end);
    $display("[%0d] CNT_DECERR advanced by %0d, %0d decode-error lines were sent in counted bursts",
             cycle, decerr_end - decerr_start, expected);
    if (decerr_end - decerr_start < 32'(expected))
      tb_error($sformatf("CNT_DECERR advanced by %0d, at least %0d expected", decerr_end - decerr_start, expected));
  endtask

  // REFRESH IN EACH GRANULARITY
  task automatic test_refresh(int gran);
    traffic_t t;
    traffic_t hits;
    u_fw.defaults(1'b0);
    u_fw.timing[0].gran = gran;
    u_fw.ref0 = u_fw.ref_word(1'b1, 6, 6, 1'b1);
    u_fw.ref1 = 1000;
    boot();
    idle(2000);
    clear_refresh_stats();

    // Idle: pull-ins up to the limit
    idle(10000);
    check_refresh("idle");

    // Heavy traffic: postponement up to the limit
    t = line_traffic(0, 1 << 20, 70);
    t.ids = 16;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 8);
    idle(15000 * scale);
    check_refresh("loaded");

    // MR4 rate changes under traffic
    set_mr4(1);
    idle(8000 * scale);
    set_mr4(2);
    idle(8000 * scale);
    set_mr4(0);
    idle(8000 * scale);
    stop_traffic();
    drain();

    // Row hits on one bank of each channel against urgent refresh
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int col = 0; col < 32; col++) hot_lines.push_back(line_at(c, 0, 11, 555, col));
    hits = line_traffic(0, 0, 100);
    hits.use_hot = 1'b1;
    set_mr4(2);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, hits, -1, 8);
    idle(15000 * scale);
    stop_traffic();
    drain();
    set_mr4(0);
    check_refresh("rate changes");
  endtask

  // QOS AND SETTINGS COMMITTED UNDER LIVE TRAFFIC
  task automatic test_qos_live();
    traffic_t t;
    longint stop_at;
    u_fw.defaults(1'b0);
    boot();
    t = traffic(64'h0E00_0000, 8192, 60);
    t.urgent_pct = 20;
    t.ids = 16;
    set_knobs(90, 80, 80);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
    stop_at = cycle + 40000 * scale;
    while (cycle < stop_at) begin
      int what;
      idle(range(100, 800));
      what = range(0, 3);
      case (what)
        0: begin
          int port;
          bit [31:0] ctrl;
          bit [31:0] rate;
          port = range(0, NUM_PORTS - 1);
          ctrl = u_fw.qos_word(range(8, 15), range(1, 7), range(0, 255), 2'(range(0, 2)), 1'(range(0, 1)));
          rate = u_fw.rate_word(range(32, 2048), range(2, 128));
          u_fw.set_qos(port, ctrl, rate, 1'b0);
          u_fw.check_reg(`KMC_REG_QOS0 + 12'(8 * port), ctrl);
        end
        1: begin
          int high;
          high = range(12, 24);
          u_fw.set_sched(high, high - 8 - range(0, 4), range(0, 1) ? 0 : range(16, 300),
                         range(0, 3) == 0 ? 0 : range(50, 1000), range(0, 3) == 0 ? 0 : range(50, 2000),
                         1'b0);
          u_fw.check_reg(`KMC_REG_SCHED0, u_fw.sched0);
          u_fw.check_reg(`KMC_REG_SCHED1, u_fw.sched1);
        end
        2: begin
          u_fw.set_refresh(1'b1, range(4, 8), range(0, 8), 1'(range(0, 1)), range(500, 5000), 1'b0);
          u_fw.check_reg(`KMC_REG_REF0, u_fw.ref0);
        end
        default: begin
          u_fw.pwr0 = 32'(range(0, 65535));
          u_fw.write_reg(`KMC_REG_PWR0, u_fw.pwr0);
          u_fw.check_reg(`KMC_REG_PWR0, u_fw.pwr0);
        end
      endcase
      if (chance(80)) u_fw.commit();
    end
    stop_traffic();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++)
      u_fw.set_qos(p, u_fw.qos_word(12, 4, 64, `KMC_QOS_MODE_OFF, 1'b1), u_fw.rate_word(512, 64), 1'b0);
    u_fw.set_sched(20, 8, 0, 400, 800);
    drain();
    set_knobs(100, 100, 100);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    traffic_t t;
    bit [31:0] id_value;
    bit error;
    u_fw.defaults(1'b0);
    boot();
    t = traffic(64'h0F00_0000, 4096, 50);
    /* verilator unroll_disable */
    for (int round = 0; round < 3; round++) begin
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
      idle(range(1000, 4000));

      // Reset with transactions open, then release it with an APB read and
      // an AXI read and write already presented in the first cycle.
      rst_n <= 1'b0;
      stop_traffic();
      idle(range(3, 20));
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) flush(p);
      txn_clear();
      u_fw.forget();
      queue_read(0, 1, 64'h0F00_0000, 2, 5, BURST_INCR);
      void'(queue_write(0, 2, 64'h0F00_0040, 2, 5, BURST_INCR, STRB_FULL));
      rst_n <= 1'b1;
      u_fw.u_apb.read(`KMC_REG_ID, id_value, error);
      if (error || id_value != `KMC_ID_VALUE)
        tb_error($sformatf("APB read of ID in the first cycle decerr_end reset: 0x%08x, PSLVERR %0d", id_value, error));
      idle(50);
      if (s_axi_arvalid[0] !== 1'b1 || s_axi_awvalid[0] !== 1'b1)
        tb_error("AXI read and write were not held waiting decerr_start initialization");
      start_firmware();
      drain();
      queue_read(1 % NUM_PORTS, 3, 64'h0F00_0040, 2, 5, BURST_INCR);
      drain();
    end
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 200 * scale, 6);
    wait_traffic();
    drain();
  endtask

  // IDLE LATENCY AFTER TRAFFIC, BANKS CLOSED BY IDLE CLOSE (DR-13)
  task automatic test_latency(bit ecc);
    int worst_act;
    int worst_data;
    int samples;
    int idle_close;
    traffic_t warm;
    idle_close = 40;
    u_fw.defaults(ecc);
    u_fw.sched0 = u_fw.sched_word(20, 8, idle_close);
    boot();
    worst_act = 0;
    worst_data = 0;
    samples = 0;
    warm = line_traffic(0, 1 << 20, 60);
    /* verilator unroll_disable */
    for (int i = 0; i < 24; i++) begin
      int channel;
      int rank;
      int bank;
      int row;
      int lcol;
      int reads_before;
      longint addr;
      longint ar;
      longint act;
      longint rd;
      longint data;
      longint rv;
      bit refresh_near;
      string note;

      // Open banks on other rows, then leave the controller idle
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, warm, 40, 4);
      wait_traffic();
      drain();
      clear_logs();
      log_commands = 1'b1;
      idle(idle_close + 300);

      channel = range(0, NUM_CHANNELS - 1);
      rank = range(0, 1);
      bank = range(0, 15);
      row = range(0, 60000);
      lcol = range(0, 27);
      addr = line_at(channel, rank, bank, row, lcol);
      queue_read(0, 5, addr, 2, 5, BURST_INCR);
      drain();
      idle(5);
      log_commands = 1'b0;

      // The read data of the sample's RD is found by its place among the
      // channel's reads, since the PHY returns data in command order.
      ar = ar_accept_log[0].size() != 0 ? ar_accept_log[0][0] : -1;
      act = -1;
      rd = -1;
      reads_before = 0;
      refresh_near = 1'b0;
      foreach (command_log[channel][k]) begin
        phy_cmd_t cmd = command_log[channel][k];
        if (cmd.rank == rank && cmd.kind inside {`KMC_CMD_REFAB, `KMC_CMD_REFPB, `KMC_CMD_REFP2B}
            && cmd.cycle + refresh_shadow(cmd, bank) >= ar && (act < 0 || cmd.cycle <= act))
          refresh_near = 1'b1;
        if (rd < 0 && cmd.kind inside {`KMC_CMD_RD, `KMC_CMD_MRR}) begin
          if (cmd.kind == `KMC_CMD_RD && cmd.rank == rank && cmd.bank == bank && cmd.col == lcol && act >= 0)
            rd = cmd.cycle;
          else reads_before++;
        end
        if (ar < 0 || cmd.cycle <= ar) continue;
        if (act < 0 && cmd.rank == rank && cmd.bank == bank && cmd.kind == `KMC_CMD_PRE)
          tb_error($sformatf("latency sample %0d: bank %0d of rank %0d was still open decerr_end %0d idle cycles",
                             i, bank, rank, idle_close + 300));
        if (act < 0 && cmd.kind == `KMC_CMD_ACT && cmd.rank == rank && cmd.bank == bank) begin
          act = cmd.cycle;
          if (cmd.row != row) tb_error($sformatf("latency sample %0d: ACT row %0d, expected %0d", i, cmd.row, row));
        end
      end
      data = rd >= 0 && rd_valid_log[channel].size() > 2 * reads_before ? rd_valid_log[channel][2*reads_before] : -1;
      rv = -1;
      foreach (rvalid_log[0][k]) if (rv < 0 && data >= 0 && rvalid_log[0][k] >= data) rv = rvalid_log[0][k];
      if (ar < 0 || act < 0 || rd < 0 || data < 0 || rv < 0) begin
        tb_error($sformatf("latency sample %0d: events missing (AR %0d ACT %0d RD %0d data %0d R %0d)", i, ar,
                           act, rd, data, rv));
        continue;
      end
      if (refresh_near) note = ", refresh in the way, not counted";
      else note = "";
      $display("[%0d] latency sample %0d: channel %0d rank %0d bank %0d, AR to ACT %0d, PHY data to R %0d%s",
               cycle, i, channel, rank, bank, act - ar, rv - data, note);
      if (refresh_near) continue;
      samples++;
      if (act - ar > worst_act) worst_act = int'(act - ar);
      if (rv - data > worst_data) worst_data = int'(rv - data);
    end
    if (samples < 8) tb_error($sformatf("only %0d latency samples were free of refresh", samples));
    metric(ecc ? "idle_ar_to_act_ecc" : "idle_ar_to_act", worst_act, 6, 1'b0);
    metric(ecc ? "phy_data_to_r_ecc" : "phy_data_to_r", worst_data, ecc ? 6 : 4, 1'b0);
  endtask

  // Cycles after a refresh in which an ACT to the bank may legally wait.
  function automatic int refresh_shadow(phy_cmd_t cmd, int bank);
    bit same;
    same = cmd.kind == `KMC_CMD_REFAB || cmd.bank == bank || (cmd.kind == `KMC_CMD_REFP2B && cmd.bank == bank % 8);
    if (cmd.kind == `KMC_CMD_REFAB) return (u_fw.timing[0].rfcab + 1) / 2 + 2;
    return same ? (u_fw.timing[0].rfcpb + 1) / 2 + 2 : (u_fw.timing[0].pbr2act + 1) / 2 + 2;
  endfunction

  // DATA-BUS UTILIZATION
  task automatic perf_stream(int port, int kind);
    longint next;
    int ch;
    int rank;
    int bank;
    int row;
    int lcol;
    longint limit;
    limit = longint'(1) << u_fw.cap_log2();
    next = line_at(0, port % 2, (4 * port) % 16, 100 + port, 0);
    while (!traffic_stop) begin
      @(posedge clk);
      if (ar_queue[port].size() + aw_queue[port].size() >= 4) continue;
      case (kind)
        0: begin
          queue_read(port, range(0, 15), next, 2, 5, BURST_INCR);
          next = (next + 64) % limit;
        end
        1: queue_read(port, range(0, 15), 64 * longint'({txn_rand(), txn_rand()} % (limit / 64)), 2, 5, BURST_INCR);
        default: begin
          longint addr = 64 * longint'({txn_rand(), txn_rand()} % (limit / 64));
          if (range(0, 2) == 0) void'(queue_write(port, range(0, 15), addr, 2, 5, BURST_INCR, STRB_FULL));
          else queue_read(port, range(0, 15), addr, 2, 5, BURST_INCR);
        end
      endcase
    end
    traffic_running--;
  endtask

  task automatic test_perf(int kind, int gran);
    longint busy_start[NUM_CHANNELS];
    longint busy;
    real utilization;
    real target;
    string name;
    u_fw.defaults(1'b0);
    u_fw.timing[0].gran = gran;
    boot();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      traffic_running++;
      fork
        perf_stream(port, kind);
      join_none
    end
    idle(PERF_WARMUP);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) busy_start[c] = bus_busy[c];
    idle(PERF_WINDOW);
    busy = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) busy += bus_busy[c] - busy_start[c];
    stop_traffic();
    drain();
    utilization = real'(busy) / real'(PERF_WINDOW * NUM_CHANNELS);
    target = kind == 0 ? 0.90 : kind == 1 ? 0.65 : 0.55;
    name = kind == 0 ? "util_seq_read" : kind == 1 ? "util_random_read" : "util_mix_2to1";
    name = {name, gran == `KMC_REFGRAN_AB ? "_allbank" : "_perbank"};
    metric(name, utilization, target, 1'b1);
  endtask

  // ECC ON, RANDOM TRAFFIC OVER FILLED LINES
  task automatic test_ecc_random();
    traffic_t t;
    u_fw.defaults(1'b1);
    boot();
    prefill(64'h1000_0000, 2048);
    t = traffic(64'h1000_0000, 2048, 60);
    t.max_len = 8;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 400 * scale, 6);
    wait_traffic();
    drain();
  endtask

  // SHORT MIXED LOAD
  // Sized for the gate-level replay, which runs a few thousand cycles in the
  // time that Verilator takes for millions.
  task automatic test_gls_mix();
    traffic_t t;
    u_fw.defaults(1'b0);
    boot();
    set_knobs(80, 70, 70);
    t = traffic(64'h0500_0000, 512, 50);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 300 / NUM_PORTS * scale, 6);

    // Live register accesses under traffic
    /* verilator unroll_disable */
    for (int i = 0; i < 12; i++) begin
      int high;
      u_fw.check_reg(`KMC_REG_ID, `KMC_ID_VALUE);
      u_fw.check_reg(`KMC_REG_STATUS, 32'(1 << u_fw.STATUS_INIT_DONE), 32'h7);
      high = range(12, 24);
      u_fw.set_sched(high, high - 8 - range(0, 4), 0, range(50, 1000), range(50, 2000));
      u_fw.check_reg(`KMC_REG_SCHED0, u_fw.sched0);
      u_fw.check_reg(`KMC_REG_SCHED1, u_fw.sched1);
      idle(range(20, 80));
    end

    wait_traffic();
    drain();
    u_fw.set_sched(20, 8, 0, 400, 800);
    set_knobs(100, 100, 100);
  endtask

  // DISPATCH
  // Each test runs from its own initial block, so every test becomes a
  // separate function in the compiled model and builds in parallel.
  function automatic bit selected(string name);
    return test_name == name;
  endfunction

  task automatic start_test();
    clear_refresh_stats();
    $display("TEST %s seed %0d, %0d ports, %0d channels", test_name, seed, NUM_PORTS, NUM_CHANNELS);
  endtask

  initial begin
    string known[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "bursts";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("age_note=%d", age_note));

    // Debug aid: DUT assertions off, to see what follows a checker failure.
    // Such a run never passes.
    if ($test$plusargs("dut_assert_off")) begin
      $assertoff(0, u_dut);
      metric_failures++;
      $display("TB NOTE assertions inside the DUT are off, this run cannot pass");
    end
    txn_seed(seed);
    known = {"bursts", "split_id", "same_line", "dr1", "dr2", "dr3", "dr4", "dr5", "dr7_pb", "dr7_p2b",
             "dr8", "dr14", "decerr", "refresh_ab", "refresh_pb", "refresh_p2b", "qos_live", "reset",
             "latency", "latency_ecc", "perf_seq", "perf_random", "perf_mix", "perf_seq_ab",
             "perf_random_ab", "perf_mix_ab", "ecc_random", "urgent_ranks", "mr4_bound", "ref_overrun",
             "switch_live", "switch_ref_postponed", "sr_exit_switch", "train_in_pd", "switch_in_train",
             "train_in_switch", "switch_pd_sr", "switch_twice", "switch_reset", "switch_cost",
             "latency_pd", "dr15", "sr3", "commit_live", "irq", "ecc_errors", "ecc_rmw_double", "dr9",
             "dr10", "sr1", "dr11", "sr2", "sr4", "sr5", "sr6", "perf_seq_ecc", "perf_random_ecc",
             "perf_mix_ecc", "reset_traffic", "reset_switch", "reset_train", "reset_sr", "reset_first",
             "trace_faw", "trace_pbr2act", "trace_ecc_cache", "trace_switch_mrw", "gls_mix",
             "apb_errors", "set1_refresh", "train_idle", "train_timeout",
             "live_changes", "live_cap_zero", "er1", "er2", "ref_ranks_same_cycle",
             "sr1_aimed", "sr6_interval", "pick_hazards", "forward_poison", "switch_debt",
             "live_rate_limit", "found_livelock", "found_uc_power", "found_uc_call", "found_pd_data",
             "found_wrap", "found_wrap_lines", "found_wrap_order", "found_switch_status",
             "found_scrub_init", "found_switch_tset",
             "refresh_switch_first", "refresh_switch_early_pb", "refresh_switch_hits",
             "refresh_switch_ab_pb", "refresh_switch_ab_late", "refresh_switch_sre",
             "switch_long_routine", "train_long_routine", "switch_commit_p"};
    if (!(test_name inside {known})) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $fatal(1);
    end
  end

`define KMC_TOP_TEST(NAME, CALL) \
  initial begin \
    #0; \
    if (selected(NAME)) begin \
      start_test(); \
      CALL; \
      finish_test(); \
    end \
  end

  `KMC_TOP_TEST("bursts", test_bursts())
  `KMC_TOP_TEST("split_id", test_split_id())
  `KMC_TOP_TEST("same_line", test_same_line())
  `KMC_TOP_TEST("dr1", test_dr1())
  `KMC_TOP_TEST("dr2", test_dr2())
  `KMC_TOP_TEST("dr3", test_dr3())
  `KMC_TOP_TEST("dr4", test_dr4())
  `KMC_TOP_TEST("dr5", test_dr5())
  `KMC_TOP_TEST("dr7_pb", test_dr7(`KMC_REFGRAN_PB))
  `KMC_TOP_TEST("dr7_p2b", test_dr7(`KMC_REFGRAN_P2B))
  `KMC_TOP_TEST("dr8", test_dr8())
  `KMC_TOP_TEST("dr14", test_decerr(1'b1))
  `KMC_TOP_TEST("decerr", test_decerr(1'b0))
  `KMC_TOP_TEST("refresh_ab", test_refresh(`KMC_REFGRAN_AB))
  `KMC_TOP_TEST("refresh_pb", test_refresh(`KMC_REFGRAN_PB))
  `KMC_TOP_TEST("refresh_p2b", test_refresh(`KMC_REFGRAN_P2B))
  `KMC_TOP_TEST("qos_live", test_qos_live())
  `KMC_TOP_TEST("reset", test_reset())
  `KMC_TOP_TEST("latency", test_latency(1'b0))
  `KMC_TOP_TEST("latency_ecc", test_latency(1'b1))
  `KMC_TOP_TEST("perf_seq", test_perf(0, `KMC_REFGRAN_PB))
  `KMC_TOP_TEST("perf_random", test_perf(1, `KMC_REFGRAN_PB))
  `KMC_TOP_TEST("perf_mix", test_perf(2, `KMC_REFGRAN_PB))
  `KMC_TOP_TEST("perf_seq_ab", test_perf(0, `KMC_REFGRAN_AB))
  `KMC_TOP_TEST("perf_random_ab", test_perf(1, `KMC_REFGRAN_AB))
  `KMC_TOP_TEST("perf_mix_ab", test_perf(2, `KMC_REFGRAN_AB))
  `KMC_TOP_TEST("ecc_random", test_ecc_random())
  `KMC_TOP_TEST("gls_mix", test_gls_mix())

`include "kmc_tests_refresh.sv"

`include "kmc_tests_pwr.sv"

`include "kmc_tests_csr.sv"
`include "kmc_tests_ecc.sv"

`include "kmc_tests_reset.sv"
`include "kmc_tests_trace.sv"
`include "kmc_tests_cover.sv"
`include "kmc_tests_live.sv"
`include "kmc_tests_review.sv"
`include "kmc_tests_aimed.sv"
`include "kmc_tests_poison.sv"
`include "kmc_tests_found.sv"
`include "kmc_tests_refresh_switch.sv"
`include "kmc_tests_refresh_routine.sv"
`include "kmc_tests_refresh_commit.sv"
