  // PARTIAL WRITES WITH ECC AND AGE CAPS OF 0
  // Bursts of reads and writes (four in five writes with partial strobes) over 4,096 lines
  // that share few rows per bank, each followed by quiet ports until every response is in.
  // A channel holds at most 96 requests, and each is placed within one entry time E of the
  // scheduler bound once no new request arrives. The drain bound is twice 96 x E, which
  // leaves the same again for refresh, MR4 polls, check-byte fills and write-backs.
  // While a response is still owed, some RD or WR must also be placed within 4 x E plus
  // P + 1 REFAB of each rank one after the other (3,326 cycles at the fast point).
  localparam int FOUND_LINES = 4096;
  localparam int FOUND_CYCLES = 20000;
  localparam int FOUND_ENTRIES = 96;

  longint found_column_at;  // last RD or WR on any channel

  always @(posedge clk)
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (rst_n && phy_cmd_valid[c*2+1] &&
          phy_cmd_type[(c*2+1)*4+:4] inside {`KMC_CMD_RD, `KMC_CMD_WR})
        found_column_at = cycle;

  function automatic longint found_line(int index);
    int rest;
    rest = index / NUM_CHANNELS;
    return line_at(index % NUM_CHANNELS, rest % 2, (rest / 2) % 16, 80 + (rest / 32) % 4,
                   (rest / 128) % 28);
  endfunction

  function automatic int found_entry_time(int set);
    int close;
    int open;
    int column;
    int wl_ticks;
    wl_ticks = 2 * u_fw.timing[set].wl + 4;
    close = u_fw.timing[set].ras;
    if (u_fw.timing[set].rtp > close) close = u_fw.timing[set].rtp;
    if (wl_ticks + u_fw.timing[set].wr > close) close = wl_ticks + u_fw.timing[set].wr;
    close += u_fw.timing[set].rpab;
    open = u_fw.timing[set].rc;
    if (u_fw.timing[set].rrd > open) open = u_fw.timing[set].rrd;
    if (u_fw.timing[set].faw > open) open = u_fw.timing[set].faw;
    if (u_fw.timing[set].pbr2act > open) open = u_fw.timing[set].pbr2act;
    open += u_fw.timing[set].rcd;
    column = u_fw.timing[set].ccd_l;
    if (u_fw.timing[set].ccd_r > column) column = u_fw.timing[set].ccd_r;
    if (u_fw.timing[set].rtw > column) column = u_fw.timing[set].rtw;
    if (wl_ticks + u_fw.timing[set].wtr_l > column) column = wl_ticks + u_fw.timing[set].wtr_l;
    return (close + open + column + 1) / 2 + 8;
  endfunction

  task automatic found_livelock_worker(int port);
    while (!traffic_stop) begin
      longint line;
      while (ar_queue[port].size() + aw_queue[port].size() >= 8 && !traffic_stop) @(posedge clk);
      if (traffic_stop) break;
      line = found_line(range(0, FOUND_LINES - 1));
      if (chance(50)) queue_read(port, range(0, 7), line, 2, 5, BURST_INCR);
      else
        void'(queue_write(port, range(0, 7), line, 2, 5, BURST_INCR,
                          chance(80) ? STRB_RANDOM : STRB_FULL));
    end
    traffic_running--;
  endtask

  task automatic test_found_livelock();
    int bound;
    int progress;
    int burst;
    u_fw.defaults(1'b1);
    u_fw.sched0 = u_fw.sched_word(16, 4, 0);
    u_fw.sched1 = '0;
    boot();
    bound = 2 * FOUND_ENTRIES * found_entry_time(0);
    progress = 4 * found_entry_time(0) +
        2 * (int'(u_fw.ref0[7:4]) + 1) * half_up(u_fw.timing[0].rfcab);
    $display("[%0d] drain bound %0d cycles, progress bound %0d cycles (E = %0d)", cycle, bound,
             progress, found_entry_time(0));
    burst = 0;
    while (cycle < FOUND_CYCLES * scale) begin
      longint quiet;
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int port = p;
        traffic_running++;
        fork
          found_livelock_worker(port);
        join_none
      end
      idle(range(20, 400));
      stop_traffic();
      quiet = cycle;
      found_column_at = cycle;
      while (!all_idle()) begin
        @(posedge clk);
        if (cycle - quiet > bound || cycle - found_column_at > progress) begin
          txn_report();
          $display("TEST FAILED: burst %0d, responses still owed %0d cycles after the ports went quiet at cycle %0d, no RD or WR since cycle %0d (bounds %0d and %0d)",
                   burst, cycle - quiet, quiet, found_column_at, bound, progress);
          $fatal(1);
        end
      end
      $display("[%0d] burst %0d drained in %0d cycles", cycle, burst, cycle - quiet);
      burst++;
    end
    $display("[%0d] %0d bursts drained", cycle, burst);
  endtask

  // MICROCODE POWER COMMANDS IN THE INIT ROUTINE
  // The routine's commands must each be placed once and in routine order, with nothing from
  // the power logic in between, and the routine must end.
  localparam int FOUND_INIT_LIMIT = 3000;
  localparam int FOUND_SUBROUTINE = 48;
  localparam int FOUND_PREA = int'(`KMC_CMD_PREA);
  localparam int FOUND_PDE = int'(`KMC_CMD_PDE);
  localparam int FOUND_PDX = int'(`KMC_CMD_PDX);
  localparam int FOUND_SRE = int'(`KMC_CMD_SRE);
  localparam int FOUND_SRX = int'(`KMC_CMD_SRX);

  function automatic bit [31:0] found_uc_cmd(bit [1:0] ranks, bit [3:0] kind);
    return u_fw.uc(`KMC_UC_OP_CMD, 28'((int'(ranks) << 24) | int'(kind)));
  endfunction

  function automatic void found_power_steps(int first);
    u_fw.ucode[first+0] = found_uc_cmd(2'b11, `KMC_CMD_PREA);
    u_fw.ucode[first+1] = found_uc_cmd(2'b01, `KMC_CMD_PDE);
    u_fw.ucode[first+2] = u_fw.uc_wait(10);
    u_fw.ucode[first+3] = found_uc_cmd(2'b01, `KMC_CMD_PDX);
    u_fw.ucode[first+4] = found_uc_cmd(2'b10, `KMC_CMD_SRE);
    u_fw.ucode[first+5] = u_fw.uc_wait(20);
    u_fw.ucode[first+6] = found_uc_cmd(2'b10, `KMC_CMD_SRX);
  endfunction

  task automatic test_found_uc_power(bit with_call);
    bit [31:0] status;
    longint    started;
    int        expected[$];
    u_fw.defaults(1'b0);
    foreach (u_fw.ucode[i]) u_fw.ucode[i] = u_fw.uc(`KMC_UC_OP_END, 28'h0);
    if (with_call) begin
      u_fw.ucode[0] = u_fw.uc(`KMC_UC_OP_WAITPHY, 28'h0);
      u_fw.ucode[1] = u_fw.uc(`KMC_UC_OP_RESET, 28'h1);
      u_fw.ucode[2] = u_fw.uc_wait(64);
      u_fw.ucode[3] = u_fw.uc_mrwtbl(0, u_fw.MRW_ENTRIES);
      u_fw.ucode[4] = u_fw.uc_rank_op(`KMC_UC_OP_MRR, 2'b11, 4, 0);
      u_fw.ucode[5] = u_fw.uc(`KMC_UC_OP_CALL, 28'(FOUND_SUBROUTINE));
      u_fw.ucode[6] = u_fw.uc(`KMC_UC_OP_END, 28'h0);
      found_power_steps(FOUND_SUBROUTINE);
      u_fw.ucode[FOUND_SUBROUTINE+7] = u_fw.uc(`KMC_UC_OP_RET, 28'h0);
    end else begin
      u_fw.ucode[0] = u_fw.uc(`KMC_UC_OP_RESET, 28'h1);
      u_fw.ucode[1] = u_fw.uc(`KMC_UC_OP_WAITPHY, 28'h0);
      found_power_steps(2);
      u_fw.ucode[9] = u_fw.uc(`KMC_UC_OP_END, 28'h0);
    end
    u_fw.uc_entry = '0;

    // Reset and configure as boot() does, with the routine's own checks
    @(posedge clk);
    phy_timing = u_fw.image(0);
    phy_postpone = int'(u_fw.ref0[7:4]);
    phy_fill_zero = 1'b0;
    ->phy_update;
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) flush(p);
    txn_clear();
    u_fw.forget();
    rst_n <= 1'b1;
    @(posedge clk);
    clear_refresh_stats();
    txn_configure(u_fw.map_image(), NUM_PORTS, NUM_CHANNELS, 0);
    txn_set_unwritten(UNWRITTEN_PATTERN, 0);
    clear_logs();
    log_commands = 1'b1;
    u_fw.configure();

    // Run the routine
    u_fw.write_reg(`KMC_REG_CTRL, 32'(1 << u_fw.CTRL_INIT_START));
    u_fw.init_started = 1'b1;
    started = cycle;
    status = '0;
    while (!status[u_fw.STATUS_INIT_DONE] && cycle - started < FOUND_INIT_LIMIT)
      u_fw.read_reg(`KMC_REG_STATUS, status);
    idle(200);
    log_commands = 1'b0;

    // Routine order, rank 0 before rank 1
    expected = {FOUND_PREA, 0, FOUND_PREA, 1, FOUND_PDE, 0, FOUND_PDX, 0, FOUND_SRE, 1, FOUND_SRX, 1};
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      phy_cmd_t seen[$];
      longint last_mode_command;
      int mrws;
      int mrrs;
      last_mode_command = -1;
      mrws = 0;
      mrrs = 0;
      foreach (command_log[c][i]) begin
        phy_cmd_t cmd = command_log[c][i];
        if (cmd.kind inside {`KMC_CMD_PREA, `KMC_CMD_PDE, `KMC_CMD_PDX, `KMC_CMD_SRE, `KMC_CMD_SRX,
                             `KMC_CMD_REFAB})
          seen.push_back(cmd);
        if (cmd.kind == `KMC_CMD_MRW) mrws++;
        if (cmd.kind == `KMC_CMD_MRR) mrrs++;
        if (cmd.kind inside {`KMC_CMD_MRW, `KMC_CMD_MRR}) last_mode_command = cmd.cycle;
      end
      foreach (seen[i])
        $display("[%0d] channel %0d power command %0d: %s to rank %0d in cycle %0d", cycle, c, i,
                 trace_names[seen[i].kind], seen[i].rank, seen[i].cycle);
      /* verilator unroll_disable */
      for (int i = 0; i < seen.size() || 2 * i < expected.size(); i++) begin
        if (i >= seen.size()) begin
          tb_error($sformatf("channel %0d: command %0d of the routine (%s to rank %0d) never placed",
                             c, i, trace_names[expected[2*i]], expected[2*i+1]));
          break;
        end
        if (2 * i >= expected.size() || seen[i].kind != expected[2*i] ||
            seen[i].rank != expected[2*i+1]) begin
          tb_error($sformatf("channel %0d: power command %0d is %s to rank %0d in cycle %0d, the routine gives %s",
                             c, i, trace_names[seen[i].kind], seen[i].rank, seen[i].cycle,
                             2 * i < expected.size() ?
                                 $sformatf("%s to rank %0d", trace_names[expected[2*i]], expected[2*i+1]) :
                                 "no more"));
          break;
        end
      end
      // The WAITs of the routine lie between the entries and the exits
      if (seen.size() >= 4 && seen[3].cycle - seen[2].cycle < 10)
        tb_error($sformatf("channel %0d: PDX in cycle %0d, %0d cycles after the PDE, the routine waits 10",
                           c, seen[3].cycle, seen[3].cycle - seen[2].cycle));
      if (seen.size() >= 6 && seen[5].cycle - seen[4].cycle < 20)
        tb_error($sformatf("channel %0d: SRX in cycle %0d, %0d cycles after the SRE, the routine waits 20",
                           c, seen[5].cycle, seen[5].cycle - seen[4].cycle));
      if (with_call) begin
        if (mrws != 2 * (u_fw.MRW_ENTRIES - 1) || mrrs != 2)
          tb_error($sformatf("channel %0d: %0d MRW and %0d MRR placed, expected %0d and 2", c, mrws,
                             mrrs, 2 * (u_fw.MRW_ENTRIES - 1)));
        if (seen.size() != 0 && seen[0].cycle < last_mode_command)
          tb_error($sformatf("channel %0d: PREA in cycle %0d before the last MRW or MRR in %0d", c,
                             seen[0].cycle, last_mode_command));
      end else if (mrws != 0 || mrrs != 0) begin
        tb_error($sformatf("channel %0d: %0d MRW and %0d MRR placed by a routine without any", c,
                           mrws, mrrs));
      end
    end
    if (!status[u_fw.STATUS_INIT_DONE]) begin
      txn_report();
      $display("TEST FAILED: STATUS 0x%08x, init_done not set %0d cycles after CTRL.init_start",
               status, cycle - started);
      $fatal(1);
    end
    u_fw.init_done = 1'b1;
    clear_logs();

    // Traffic after the routine
    u_fw.write_reg(`KMC_REG_REF0, u_fw.ref0);
    u_fw.commit();
    /* verilator unroll_disable */
    for (int i = 0; i < 16; i++) begin
      longint line = found_line(range(0, FOUND_LINES - 1));
      void'(queue_write(0, 1, line, 2, 5, BURST_INCR, STRB_RANDOM));
      queue_read(0, 2, line, 2, 5, BURST_INCR);
    end
    drain();
  endtask

  // POWER-DOWN ENTRY WITH READ DATA IN FLIGHT
  // Rank 0 gets a read every 5 to 60 cycles and rank 1 nothing, so rank 1 enters
  // power-down between reads and leaves it on every AR. The protocol checker's
  // entry_data_idle rule judges each PREA, PDE and SRE.
  task automatic test_found_pd_data();
    u_fw.defaults(1'b0);
    pwr_boot();
    set_power(1, 60000, 1'b1, 1'b0, 1'b0);
    /* verilator unroll_disable */
    for (int i = 0; i < 400; i++) begin
      idle(range(5, 60));
      queue_read(0, range(0, 7), line_at(0, 0, range(0, 15), range(0, 4000), range(0, 27)), 2, 5,
                 BURST_INCR);
    end
    drain();
    $display("[%0d] %0d PDE and %0d SRE on channel 0", cycle, command_count[0][`KMC_CMD_PDE],
             command_count[0][`KMC_CMD_SRE]);
    if (command_count[0][`KMC_CMD_PDE] < 50)
      tb_error($sformatf("only %0d PDE on channel 0, the test did not reach its case",
                         command_count[0][`KMC_CMD_PDE]));
  endtask

  // WRAP BURST INSIDE ONE LINE
  // 16 beats of 4 bytes from line offset 40 wrap within their own line, so the burst is one
  // line request: one grant counted, one column command.
  localparam int FOUND_WRAP_ID = 200;
  localparam int FOUND_WRAP_ROUNDS = 150;

  bit [255:0] found_beats[$];  // R beats of the check reads, from port 3

  if (NUM_PORTS > 3) begin : g_found_wrap
    always @(posedge clk)
      if (rst_n && s_axi_rvalid[3] && s_axi_rready[3] && int'(s_axi_rid[3*8+:8]) == FOUND_WRAP_ID)
        found_beats.push_back(s_axi_rdata[3*256+:256]);
  end

  task automatic found_counters(int port, int channel, output longint port_reads,
                                output longint port_writes, output longint reads,
                                output longint writes);
    bit [31:0] value;
    idle(20);
    u_fw.read_reg(csr_counter(u_fw.CNT_PORT_RD + 2 * port), value);
    port_reads = longint'(value);
    u_fw.read_reg(csr_counter(u_fw.CNT_PORT_WR + 2 * port), value);
    port_writes = longint'(value);
    reads = command_count[channel][`KMC_CMD_RD];
    writes = command_count[channel][`KMC_CMD_WR];
  endtask

  // Line image that a write leaves, from the model's beats. The model frees them at B.
  function automatic bit [511:0] found_image(int handle, longint addr, int len, int size, int burst);
    bit [511:0] image;
    bit [255:0] data;
    bit [31:0]  strobe;
    longint     bytes;
    longint     lower;
    image = '0;
    bytes = longint'(1) << size;
    lower = addr & ~(bytes * len - 1);
    /* verilator unroll_disable */
    for (int beat = 0; beat < len; beat++) begin
      longint at;
      if (burst == BURST_WRAP) at = lower + (addr - lower + beat * bytes) % (bytes * len);
      else at = (addr & ~(bytes - 1)) + beat * bytes;
      txn_write_beat(handle, beat, data, strobe);
      /* verilator unroll_disable */
      for (int b = 0; b < bytes; b++) begin
        int lane = int'((at + b) % 32);
        if (strobe[lane]) image[8*int'((at + b) % 64)+:8] = data[8*lane+:8];
      end
    end
    return image;
  endfunction

  task automatic test_found_wrap();
    longint line;
    longint port_reads[2];
    longint port_writes[2];
    longint reads[2];
    longint writes[2];
    int     handle;
    traffic_t t;
    u_fw.defaults(1'b0);
    boot();

    // One WRAP read, then one WRAP write
    line = line_at(0, 0, 3, 500, 5);
    found_counters(0, 0, port_reads[0], port_writes[0], reads[0], writes[0]);
    queue_read(0, 1, line + 40, 16, 2, BURST_WRAP);
    drain();
    found_counters(0, 0, port_reads[1], port_writes[1], reads[1], writes[1]);
    if (port_reads[1] - port_reads[0] != 1 || reads[1] - reads[0] != 1)
      tb_error($sformatf("WRAP read of one line: CNT_PORT_RD rose by %0d and %0d RD placed, expected 1 and 1",
                         port_reads[1] - port_reads[0], reads[1] - reads[0]));
    handle = queue_write(0, 2, line + 40, 16, 2, BURST_WRAP, STRB_FULL);
    drain();
    found_counters(0, 0, port_reads[0], port_writes[0], reads[0], writes[0]);
    if (port_writes[0] - port_writes[1] != 1 || writes[0] - writes[1] != 1)
      tb_error($sformatf("WRAP write of one line: CNT_PORT_WR rose by %0d and %0d WR placed, expected 1 and 1",
                         port_writes[0] - port_writes[1], writes[0] - writes[1]));
    queue_read(0, 3, line, 2, 5, BURST_INCR);
    drain();
    if (NUM_PORTS < 4) return;

    // WRAP write against a full-line write of another port, each round on a new line
    // Port 2 loads the channels with rows the rounds never use
    hot_lines.delete();
    /* verilator unroll_disable */
    for (int i = 0; i < 512; i++)
      hot_lines.push_back(line_at(i % NUM_CHANNELS, (i / 2) % 2, (i / 4) % 16, 200 + (i / 64) % 4,
                                  (i / 256) % 28));
    t = line_traffic(0, 0, 50);
    t.use_hot = 1'b1;
    start_traffic(2, t, -1, 8);
    /* verilator unroll_disable */
    for (int round = 0; round < FOUND_WRAP_ROUNDS; round++) begin
      int         wrap_write;
      int         line_write;
      bit [511:0] wrap_image;
      bit [511:0] line_image;
      bit [511:0] seen;
      line = line_at(range(0, NUM_CHANNELS - 1), range(0, 1), range(0, 15), 1000 + round, range(0, 27));
      if (chance(50)) begin
        wrap_write = queue_write(0, 4, line + 40, 16, 2, BURST_WRAP, STRB_FULL);
        idle(range(0, 3));
        line_write = queue_write(1, 4, line, 2, 5, BURST_INCR, STRB_FULL);
      end else begin
        line_write = queue_write(1, 4, line, 2, 5, BURST_INCR, STRB_FULL);
        idle(range(0, 3));
        wrap_write = queue_write(0, 4, line + 40, 16, 2, BURST_WRAP, STRB_FULL);
      end
      wrap_image = found_image(wrap_write, line + 40, 16, 2, BURST_WRAP);
      line_image = found_image(line_write, line, 2, 5, BURST_INCR);
      wait_write(wrap_write, "WRAP write");
      wait_write(line_write, "line write");
      found_beats.delete();
      queue_read(3, FOUND_WRAP_ID, line, 2, 5, BURST_INCR);
      while (found_beats.size() < 2) @(posedge clk);
      seen = {found_beats[1], found_beats[0]};
      if (seen != wrap_image && seen != line_image) begin
        bit [63:0] from_wrap;
        bit [63:0] from_line;
        /* verilator unroll_disable */
        for (int b = 0; b < 64; b++) begin
          from_wrap[b] = seen[8*b+:8] == wrap_image[8*b+:8];
          from_line[b] = seen[8*b+:8] == line_image[8*b+:8];
        end
        tb_error($sformatf("round %0d line 0x%0h: read after both B is neither write alone, bytes matching the WRAP write 0x%016h, the other write 0x%016h",
                           round, line, from_wrap, from_line));
      end
    end
    stop_traffic();
    drain();
  endtask

  // WRAP BURSTS OVER SEVERAL LINES
  // A wrap window of several lines that starts inside a line returns to that line with its
  // last beats. Each burst runs alone on port 0, as a read and then as a write on a window
  // of its own, and must give exactly one grant and one column command per line it touches.
  localparam int FOUND_LINES_ID = 202;
  localparam int FOUND_COLUMN_WAIT = 1000;
  localparam int FOUND_SETTLE = 60;

  typedef struct {
    int burst;
    int len;
    int size;
    int offset;  // start within the window
  } found_shape_t;

  // Lines of a burst in beat order, each once
  function automatic void found_burst_lines(longint addr, int len, int size, int burst,
                                            ref longint lines[$]);
    longint bytes;
    longint span;
    longint lower;
    bytes = longint'(1) << size;
    span = bytes * len;
    lower = addr & ~(span - 1);
    lines.delete();
    /* verilator unroll_disable */
    for (int beat = 0; beat < len; beat++) begin
      longint at;
      bit     known;
      if (beat == 0) at = addr;
      else if (burst == BURST_WRAP) at = lower + (addr - lower + beat * bytes) % span;
      else at = (addr & ~(bytes - 1)) + beat * bytes;
      at &= ~longint'(63);
      known = 1'b0;
      foreach (lines[i]) if (lines[i] == at) known = 1'b1;
      if (!known) lines.push_back(at);
    end
  endfunction

  function automatic longint found_key(int channel, int rank, int bank, int row, int lcol);
    return (((longint'(channel) * 2 + rank) * 16 + bank) << 23) | (longint'(row) << 5) | lcol;
  endfunction

  function automatic longint found_line_key(longint line);
    int channel, rank, bank, row, lcol;
    void'(txn_decode(line, channel, rank, bank, row, lcol));
    return found_key(channel, rank, bank, row, lcol);
  endfunction

  // Column commands of one kind logged from position first of each channel on, keyed by
  // the row that the last ACT to their bank opened
  function automatic void found_columns(int kind, int first[NUM_CHANNELS], ref longint keys[$]);
    keys.delete();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int open_row[2][16];
      foreach (open_row[r, b]) open_row[r][b] = -1;
      foreach (command_log[c][i]) begin
        phy_cmd_t cmd = command_log[c][i];
        if (cmd.kind == `KMC_CMD_ACT) open_row[cmd.rank][cmd.bank] = cmd.row;
        if (i >= first[c] && cmd.kind == kind)
          keys.push_back(found_key(c, cmd.rank, cmd.bank, open_row[cmd.rank][cmd.bank], cmd.col));
      end
    end
  endfunction

  function automatic int found_column_count(int kind, int first[NUM_CHANNELS]);
    int count;
    count = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int i = first[c]; i < command_log[c].size(); i++)
        if (command_log[c][i].kind == kind) count++;
    return count;
  endfunction

  task automatic found_port_lines(output longint reads, output longint writes);
    bit [31:0] value;
    u_fw.read_reg(csr_counter(u_fw.CNT_PORT_RD), value);
    reads = longint'(value);
    u_fw.read_reg(csr_counter(u_fw.CNT_PORT_WR), value);
    writes = longint'(value);
  endtask

  task automatic found_lines_burst(bit write, longint addr, found_shape_t shape);
    longint lines[$];
    longint expected[$];
    longint seen[$];
    int     first[NUM_CHANNELS];
    longint reads[2];
    longint writes[2];
    longint granted;
    longint other;
    int     opposite;
    int     kind;
    int     other_kind;
    int     waited;
    string  wrong;
    string  what;
    kind = write ? int'(`KMC_CMD_WR) : int'(`KMC_CMD_RD);
    other_kind = write ? int'(`KMC_CMD_RD) : int'(`KMC_CMD_WR);
    what = $sformatf("%s %s of %0d x %0d bytes at 0x%0h", shape.burst == BURST_WRAP ? "WRAP" : "INCR",
                     trace_names[kind], shape.len, 1 << shape.size, addr);
    found_burst_lines(addr, shape.len, shape.size, shape.burst, lines);
    foreach (lines[i]) expected.push_back(found_line_key(lines[i]));

    // The burst alone
    found_port_lines(reads[0], writes[0]);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) first[c] = command_log[c].size();
    if (write) void'(queue_write(0, FOUND_LINES_ID, addr, shape.len, shape.size, shape.burst, STRB_FULL));
    else queue_read(0, FOUND_LINES_ID, addr, shape.len, shape.size, shape.burst);
    drain();
    waited = 0;
    while (found_column_count(kind, first) < lines.size() && waited < FOUND_COLUMN_WAIT) begin
      @(posedge clk);
      waited++;
    end
    idle(FOUND_SETTLE);
    found_port_lines(reads[1], writes[1]);

    // One grant and one column command per line
    found_columns(kind, first, seen);
    reads[1] -= reads[0];
    writes[1] -= writes[0];
    granted = write ? writes[1] : reads[1];
    other = write ? reads[1] : writes[1];
    opposite = found_column_count(other_kind, first);
    wrong = "";
    foreach (expected[i]) begin
      int count;
      count = 0;
      foreach (seen[k]) if (seen[k] == expected[i]) count++;
      if (count != 1) wrong = {wrong, $sformatf(", %0d to line 0x%0h", count, lines[i])};
    end
    $display("[%0d] %s: %0d lines, CNT_PORT_RD +%0d, CNT_PORT_WR +%0d, %0d %s placed", cycle, what,
             lines.size(), reads[1], writes[1], seen.size(), trace_names[kind]);
    if (granted != lines.size() || other != 0 || seen.size() != lines.size() || opposite != 0 ||
        wrong != "")
      tb_error($sformatf("%s touches %0d lines: CNT_PORT_RD +%0d, CNT_PORT_WR +%0d, %0d %s and %0d %s placed%s",
                         what, lines.size(), reads[1], writes[1], seen.size(), trace_names[kind],
                         opposite, trace_names[other_kind], wrong));

    // Written lines back through the transaction model
    if (write) begin
      foreach (lines[i]) queue_read(0, FOUND_LINES_ID, lines[i], 2, 5, BURST_INCR);
      drain();
    end
  endtask

  task automatic test_found_wrap_lines();
    found_shape_t shapes[$];
    longint       window;
    u_fw.defaults(1'b0);
    boot();
    log_commands = 1'b1;

    // Windows of several lines, entered inside a line
    shapes.push_back('{BURST_WRAP, 4, 5, 32});
    shapes.push_back('{BURST_WRAP, 8, 4, 48});
    shapes.push_back('{BURST_WRAP, 16, 3, 8});
    shapes.push_back('{BURST_WRAP, 16, 4, 16});
    shapes.push_back('{BURST_WRAP, 16, 4, 128 + 16});
    shapes.push_back('{BURST_WRAP, 16, 5, 32});
    shapes.push_back('{BURST_WRAP, 16, 5, 320 + 32});
    shapes.push_back('{BURST_WRAP, 8, 5, 64 + 32});

    // Controls: a window entered at a line start, windows of one line or less, INCR
    shapes.push_back('{BURST_WRAP, 4, 5, 64});
    shapes.push_back('{BURST_WRAP, 16, 2, 40});
    shapes.push_back('{BURST_WRAP, 4, 4, 48});
    shapes.push_back('{BURST_WRAP, 2, 4, 16});
    shapes.push_back('{BURST_INCR, 4, 5, 32});
    shapes.push_back('{BURST_INCR, 16, 3, 8});
    shapes.push_back('{BURST_INCR, 2, 5, 0});

    window = 64'h0600_0000;
    foreach (shapes[i]) begin
      found_lines_burst(1'b0, window + shapes[i].offset, shapes[i]);
      window += 64'h1000;
      found_lines_burst(1'b1, window + shapes[i].offset, shapes[i]);
      window += 64'h1000;
    end
  endtask

  // WRAP BURSTS RACED ON THEIR FIRST LINE
  // Port 0 moves 4 x 32 bytes from line offset 32 of a 128-byte window, so line A holds its
  // first and last beats and line B the two between. Port 1 moves line A whole with other
  // data, started at a range of offsets from port 0. Line A must show one burst or the
  // other whole. In some rounds the last W beat of port 0 is held back, which widens the
  // gap between its first and last beats to line A.
  localparam int FOUND_ORDER_ID = 201;
  localparam int FOUND_ORDER_DELAYS = 12;
  localparam int FOUND_ORDER_LEAD = 8;  // port 1 may start this many cycles earlier

  bit         found_order_armed;
  bit [255:0] found_order_beats[$];  // R beats of FOUND_ORDER_ID at port 0

  always @(posedge clk)
    if (rst_n && found_order_armed && s_axi_rvalid[0] && s_axi_rready[0] &&
        int'(s_axi_rid[7:0]) == FOUND_ORDER_ID)
      found_order_beats.push_back(s_axi_rdata[255:0]);

  // Image that a write gives one line, from the model's beats. The model frees them at B.
  function automatic bit [511:0] found_line_image(int handle, longint line, longint addr, int len,
                                                  int size, int burst, string what);
    bit [511:0] image;
    bit [ 63:0] mask;
    bit [255:0] data;
    bit [ 31:0] strobe;
    longint     bytes;
    longint     lower;
    image = '0;
    mask = '0;
    bytes = longint'(1) << size;
    lower = addr & ~(bytes * len - 1);
    /* verilator unroll_disable */
    for (int beat = 0; beat < len; beat++) begin
      longint at;
      if (burst == BURST_WRAP) at = lower + (addr - lower + beat * bytes) % (bytes * len);
      else at = (addr & ~(bytes - 1)) + beat * bytes;
      if ((at & ~longint'(63)) != line) continue;
      txn_write_beat(handle, beat, data, strobe);
      /* verilator unroll_disable */
      for (int b = 0; b < bytes; b++) begin
        int lane = int'((at + b) % 32);
        int offset = int'((at + b) % 64);
        if (strobe[lane]) begin
          image[8*offset+:8] = data[8*lane+:8];
          mask[offset] = 1'b1;
        end
      end
    end
    if (mask != '1) tb_error($sformatf("%s leaves line 0x%0h partly unwritten", what, line));
    return image;
  endfunction

  function automatic string found_match(bit [511:0] seen, bit [511:0] image);
    bit [63:0] same;
    /* verilator unroll_disable */
    for (int b = 0; b < 64; b++) same[b] = seen[8*b+:8] == image[8*b+:8];
    return $sformatf("%016h", same);
  endfunction

  task automatic found_order_collect(int beats, string what);
    int waited;
    waited = 0;
    while (found_order_beats.size() < beats && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (found_order_beats.size() < beats)
      tb_error($sformatf("%s: %0d of %0d R beats within %0d cycles", what, found_order_beats.size(),
                         beats, WAIT_LIMIT));
    while (found_order_beats.size() < beats) found_order_beats.push_back('0);
  endtask

  task automatic found_order_write(longint line, int delay, int hold);
    int         wrap_write;
    int         line_write;
    int         quiet;
    int         step;
    bit         released;
    bit [511:0] wrap_image;
    bit [511:0] line_image;
    bit [511:0] seen;
    axi_wbeat_t held;
    string      what;
    what = $sformatf("write race at 0x%0h, port 1 %0d cycles after port 0, last beat held %0d",
                     line, delay, hold);

    // Port 0 with its last beat held, port 1 at its offset
    wrap_write = queue_write(0, 7, line + 32, 4, 5, BURST_WRAP, STRB_FULL);
    wrap_image = found_line_image(wrap_write, line, line + 32, 4, 5, BURST_WRAP, what);
    held = w_queue[0].pop_back();
    line_write = -1;
    released = 1'b0;
    quiet = 0;
    step = 0;
    while (!released || line_write < 0) begin
      if (step == delay) begin
        line_write = queue_write(1, 7, line, 2, 5, BURST_INCR, STRB_FULL);
        line_image = found_line_image(line_write, line, line, 2, 5, BURST_INCR, what);
      end
      if (!released && w_queue[0].size() == 0) begin
        if (quiet == hold) begin
          w_queue[0].push_back(held);
          released = 1'b1;
        end
        quiet++;
      end
      @(posedge clk);
      step++;
    end
    wait_write(wrap_write, "WRAP write");
    wait_write(line_write, "line write");

    // Line A read back whole
    found_order_beats.delete();
    queue_read(0, FOUND_ORDER_ID, line, 2, 5, BURST_INCR);
    found_order_collect(2, what);
    seen = {found_order_beats[1], found_order_beats[0]};
    if (seen != wrap_image && seen != line_image)
      tb_error($sformatf("%s: line 0x%0h is neither write whole, bytes from the WRAP write 0x%s, from port 1 0x%s",
                         what, line, found_match(seen, wrap_image), found_match(seen, line_image)));
  endtask

  task automatic found_order_read(longint line, int delay);
    int         old_write;
    int         new_write;
    bit [511:0] old_image;
    bit [511:0] new_image;
    bit [511:0] seen;
    string      what;
    what = $sformatf("read race at 0x%0h, port 1 %0d cycles after port 0", line, delay);

    // Line A known before the race
    old_write = queue_write(2, 7, line, 2, 5, BURST_INCR, STRB_FULL);
    old_image = found_line_image(old_write, line, line, 2, 5, BURST_INCR, what);
    wait_write(old_write, "first write");
    idle(40);

    // WRAP read of A, B and A against a write of A
    found_order_beats.delete();
    if (delay < 0) begin
      new_write = queue_write(1, 7, line, 2, 5, BURST_INCR, STRB_FULL);
      new_image = found_line_image(new_write, line, line, 2, 5, BURST_INCR, what);
      idle(-delay);
      queue_read(0, FOUND_ORDER_ID, line + 32, 4, 5, BURST_WRAP);
    end else begin
      queue_read(0, FOUND_ORDER_ID, line + 32, 4, 5, BURST_WRAP);
      idle(delay);
      new_write = queue_write(1, 7, line, 2, 5, BURST_INCR, STRB_FULL);
      new_image = found_line_image(new_write, line, line, 2, 5, BURST_INCR, what);
    end
    wait_write(new_write, "racing write");
    found_order_collect(4, what);

    // Beat 0 holds bytes 32 to 63 of A and beat 3 bytes 0 to 31
    seen = {found_order_beats[0], found_order_beats[3]};
    if (seen != old_image && seen != new_image)
      tb_error($sformatf("%s: the beats of line 0x%0h are neither version whole, bytes from before 0x%s, from port 1 0x%s",
                         what, line, found_match(seen, old_image), found_match(seen, new_image)));
  endtask

  task automatic test_found_wrap_order();
    longint window;
    u_fw.defaults(1'b0);
    boot();
    found_order_armed = 1'b1;
    window = 64'h0700_0000;
    /* verilator unroll_disable */
    for (int round = 0; round < 2 * FOUND_ORDER_DELAYS; round++) begin
      found_order_write(window, round % FOUND_ORDER_DELAYS, 6 * (round / FOUND_ORDER_DELAYS));
      window += 64'h1000;
    end
    /* verilator unroll_disable */
    for (int round = 0; round < FOUND_ORDER_DELAYS; round++) begin
      found_order_read(window, round - FOUND_ORDER_LEAD);
      window += 64'h1000;
    end
    drain();
    found_order_armed = 1'b0;
  endtask

  // SWITCH_STATUS POLLED THROUGH A SWITCH
  // Requests stay queued through every switch, so the count ends at the first ACT, RD or WR.
  // The cost is taken from the PHY trace as the specification defines it.
  localparam int FOUND_SWITCHES = 6;

  task automatic test_found_switch_status();
    traffic_t t;
    u_fw.defaults(1'b0);
    phy_freq_latency = 400;
    pwr_boot();
    u_fw.u_apb.gap = 0;
    t = line_traffic(0, 1 << 20, 60);
    t.ids = 16;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 8);
    /* verilator unroll_disable */
    for (int round = 0; round < FOUND_SWITCHES; round++) begin
      longint    writes_before;
      longint    read_at[$];
      bit [31:0] read_value[$];
      bit [31:0] value;
      int        after;
      int        measured;
      idle(range(800, 1500));
      sync_points();
      writes_before = switch_writes;
      u_fw.start_switch();
      while (switch_writes == writes_before) @(posedge clk);
      after = 0;
      while (after < 4 && cycle - switch_written_at < SWITCH_LIMIT) begin
        longint started = cycle;
        u_fw.read_reg(`KMC_REG_SWITCH_STATUS, value);
        read_at.push_back(started);
        read_value.push_back(value);
        if (!value[0]) after++;
      end
      measured = int'(switch_traffic_at - switch_written_at - (freq_acked_at - freq_raised_at + 1)) -
          half_up(u_fw.timing[timing_active].xsr);
      $display("[%0d] switch %0d: written %0d, freq_req %0d, ack %0d, first traffic %0d, cost %0d",
               cycle, round, switch_written_at, freq_raised_at, freq_acked_at, switch_traffic_at,
               measured);
      if (switch_traffic_at < switch_written_at)
        tb_error($sformatf("switch %0d: no ACT, RD or WR after the switch", round));
      foreach (read_at[i])
      if (!read_value[i][0] && int'(read_value[i][31:16]) != measured)
        tb_error($sformatf("switch %0d: SWITCH_STATUS read from cycle %0d is 0x%08x, busy clear with cost %0d, the trace gives %0d",
                           round, read_at[i], read_value[i], read_value[i][31:16], measured));
      u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_SWITCH_DONE));
    end
    stop_traffic();
    drain();
  endtask

  // SCRUBBER PROGRAMMED BEFORE INITIALIZATION
  // Firmware writes every register, the scrubber's among them, before CTRL.init_start. Until
  // STATUS.init_done only the routine's own MRWs and MRRs may reach the DRAM, and nothing at
  // all while dram_reset_n is low. The ports then stay idle, so every RD is a scrub read of
  // the programmed rows or a check-byte fill, and the scrub reads walk those rows in the
  // scrubber's order from rank 0, bank 0, column 0 of the first row.
  localparam int FOUND_SCRUB_FIRST_ROW = 1200;
  localparam int FOUND_SCRUB_LAST_ROW = 1201;
  localparam int FOUND_SCRUB_CYCLES = 3000;
  localparam int FOUND_IRQ_MARGIN = 2;  // STATUS.init_done to IRQ_STATUS, then to irq
  localparam int FOUND_RESET_HOLD = 400;  // cycles of the routine with the DRAM in reset

  bit     found_scrub_watch;
  longint found_irq_at;
  bit     found_reset_seen[NUM_CHANNELS];

  always @(posedge clk)
    if (rst_n && found_scrub_watch) begin
      if (irq && found_irq_at < 0) found_irq_at = cycle;
      for (int c = 0; c < NUM_CHANNELS; c++)
        for (int s = 0; s < 2; s++)
          if (phy_cmd_valid[c*2+s] && phy_dram_reset_n[c] !== 1'b1 && !found_reset_seen[c]) begin
            found_reset_seen[c] = 1'b1;
            tb_error($sformatf("channel %0d: %s in slot %0d in cycle %0d while dram_reset_n is low, no command expected",
                               c, trace_names[int'(phy_cmd_type[(c*2+s)*4+:4])], s, cycle));
          end
    end

  // Checks the trace of one channel and returns its scrub reads. Commands in the last
  // FOUND_IRQ_MARGIN cycles before irq may follow STATUS.init_done, so their kind is not judged.
  function automatic int found_scrub_trace(int c);
    int     open_row[2][16];
    int     next_rank;
    int     next_bank;
    int     next_col;
    int     next_row;
    int     scrubs;
    int     fills;
    longint init_before;
    bit     in_order;
    foreach (open_row[r, b]) open_row[r][b] = -1;
    next_rank = 0;
    next_bank = 0;
    next_col = 0;
    next_row = FOUND_SCRUB_FIRST_ROW;
    scrubs = 0;
    fills = 0;
    in_order = 1'b1;
    init_before = found_irq_at - FOUND_IRQ_MARGIN;
    foreach (command_log[c][i]) begin
      phy_cmd_t cmd = command_log[c][i];
      int row;
      if (cmd.kind == `KMC_CMD_ACT) open_row[cmd.rank][cmd.bank] = cmd.row;
      if (cmd.cycle < init_before) begin
        if (!(cmd.kind inside {`KMC_CMD_MRW, `KMC_CMD_MRR}))
          tb_error($sformatf("channel %0d: %s to rank %0d bank %0d in cycle %0d, before STATUS.init_done (irq in cycle %0d), only the routine's MRW and MRR expected",
                             c, trace_names[cmd.kind], cmd.rank, cmd.bank, cmd.cycle, found_irq_at));
        continue;
      end
      if (cmd.kind == `KMC_CMD_WR)
        tb_error($sformatf("channel %0d: WR to rank %0d bank %0d column %0d in cycle %0d, with the ports idle and every line clean",
                           c, cmd.rank, cmd.bank, cmd.col, cmd.cycle));
      if (cmd.kind != `KMC_CMD_RD) continue;
      row = open_row[cmd.rank][cmd.bank];
      if (cmd.col >= ECC_FIRST_CHECK_COL) begin
        fills++;
        if (row < FOUND_SCRUB_FIRST_ROW || row > FOUND_SCRUB_LAST_ROW)
          tb_error($sformatf("channel %0d: check-byte RD of rank %0d bank %0d row %0d in cycle %0d, outside the scrub rows",
                             c, cmd.rank, cmd.bank, row, cmd.cycle));
        continue;
      end
      if (in_order && (cmd.rank != next_rank || cmd.bank != next_bank || cmd.col != next_col ||
                       row != next_row)) begin
        in_order = 1'b0;
        tb_error($sformatf("channel %0d: RD of rank %0d bank %0d row %0d column %0d in cycle %0d, the scrub order gives rank %0d bank %0d row %0d column %0d",
                           c, cmd.rank, cmd.bank, row, cmd.col, cmd.cycle, next_rank, next_bank,
                           next_row, next_col));
      end
      scrubs++;
      next_col = (next_col + 1) % ECC_FIRST_CHECK_COL;
      if (next_col == 0) next_bank = (next_bank + 1) % 16;
      if (next_col == 0 && next_bank == 0) next_rank = (next_rank + 1) % 2;
      if (next_col == 0 && next_bank == 0 && next_rank == 0)
        next_row = next_row == FOUND_SCRUB_LAST_ROW ? FOUND_SCRUB_FIRST_ROW : next_row + 1;
    end
    $display("[%0d] channel %0d: %0d scrub RDs and %0d check-byte RDs since STATUS.init_done", cycle,
             c, scrubs, fills);
    return scrubs;
  endfunction

  task automatic test_found_scrub_init();
    bit [31:0] value;
    int        counters[$];
    u_fw.defaults(1'b1);

    // The routine holds the DRAM in reset after the PHY is ready, as a power-up sequence does
    u_fw.ucode[u_fw.UC_INIT+0] = u_fw.uc(`KMC_UC_OP_WAITPHY, 28'h0);
    u_fw.ucode[u_fw.UC_INIT+1] = u_fw.uc_wait(FOUND_RESET_HOLD);
    u_fw.ucode[u_fw.UC_INIT+2] = u_fw.uc(`KMC_UC_OP_RESET, 28'h1);
    u_fw.ucode[u_fw.UC_INIT+3] = u_fw.uc_wait(u_fw.init_wait);
    u_fw.ucode[u_fw.UC_INIT+4] = u_fw.uc_mrwtbl(0, u_fw.MRW_ENTRIES);
    u_fw.ucode[u_fw.UC_INIT+5] = u_fw.uc_rank_op(`KMC_UC_OP_MRR, 2'b11, 4, 0);
    u_fw.ucode[u_fw.UC_INIT+6] = u_fw.uc(`KMC_UC_OP_TRAIN, 28'(u_fw.INIT_TRAIN_STEP));
    u_fw.ucode[u_fw.UC_INIT+7] = u_fw.uc(`KMC_UC_OP_WAITPHY, 28'h0);
    u_fw.ucode[u_fw.UC_INIT+8] = u_fw.uc(`KMC_UC_OP_END, 28'h0);

    // Reset, as boot() does
    @(posedge clk);
    phy_timing = u_fw.image(0);
    phy_postpone = int'(u_fw.ref0[7:4]);
    phy_fill_zero = 1'b1;
    ->phy_update;
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) flush(p);
    txn_clear();
    u_fw.forget();
    rst_n <= 1'b1;
    @(posedge clk);
    clear_refresh_stats();
    txn_configure(u_fw.map_image(), NUM_PORTS, NUM_CHANNELS, 1);
    txn_set_unwritten(UNWRITTEN_CONSTANT, 0);
    clear_logs();
    log_commands = 1'b1;
    found_irq_at = -1;
    found_reset_seen = '{default: 1'b0};
    found_scrub_watch = 1'b1;

    // ECC and scrubber first, then every other register, then the routine
    u_fw.write_reg(`KMC_REG_CTRL, 32'(1 << u_fw.CTRL_ECC_ENABLE));
    u_fw.set_scrub(1'b1, 0, FOUND_SCRUB_FIRST_ROW, FOUND_SCRUB_LAST_ROW, 1'b0);
    u_fw.configure();
    u_fw.run_init();
    u_fw.write_reg(`KMC_REG_REF0, u_fw.ref0);
    u_fw.commit();
    check_init();
    clear_refresh_stats();

    // Idle ports with the scrubber running
    idle(FOUND_SCRUB_CYCLES);
    log_commands = 1'b0;
    found_scrub_watch = 1'b0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (found_scrub_trace(c) == 0)
        tb_error($sformatf("channel %0d: no scrub RD of rows %0d to %0d within %0d cycles of STATUS.init_done",
                           c, FOUND_SCRUB_FIRST_ROW, FOUND_SCRUB_LAST_ROW, cycle - found_irq_at));
    clear_logs();

    // Clean lines correct nothing and drop nothing
    counters = {u_fw.CNT_ECC_CORR, u_fw.CNT_ECC_UNCORR, u_fw.CNT_SCRUB_CORR, u_fw.CNT_SCRUB_DROP};
    foreach (counters[i]) begin
      u_fw.read_reg(csr_counter(counters[i]), value);
      if (value != 0) tb_error($sformatf("counter %0d reads %0d after scrubbing clean lines", counters[i], value));
    end

    // Traffic to the scrubbed rows
    /* verilator unroll_disable */
    for (int i = 0; i < 16; i++) begin
      longint line = line_at(range(0, NUM_CHANNELS - 1), range(0, 1), range(0, 15),
                             range(FOUND_SCRUB_FIRST_ROW, FOUND_SCRUB_LAST_ROW), range(0, 27));
      void'(queue_write(i % NUM_PORTS, 1, line, 2, 5, BURST_INCR, STRB_RANDOM));
      queue_read((i + 1) % NUM_PORTS, 2, line, 2, 5, BURST_INCR);
    end
    drain();
  endtask

  // RELATIONS OF A SWITCH JUDGED BY THE NEW SET
  // Set 0 is the fast point with all-bank refresh, set 1 the same times at half speed. Each
  // switch back to set 0 places its SRX under set 0, so the SRX must wait for the longer
  // tRFCab, tXSR and tSR of set 0 from commands placed under set 1: a REFAB just before the
  // start, the SRX that ends self-refresh at the start, and the SRE of the switch itself.
  // The tSR of set 0 is raised for the last switch, above the wait from SRE to SRX that the
  // PHY lock and the refresh phase step give. A few reads at the end check the data path.
  localparam int FOUND_LONG_SR = 160;
  localparam int FOUND_PRE_MRWS = 3;  // a short pre routine, so the SRE follows the REFAB closely

  longint found_refab_at;  // rank 0 of channel 0
  longint found_sre_at;
  longint found_srx_at;
  longint found_srx_before;

  always @(posedge clk)
    if (rst_n && phy_cmd_valid[0] && !phy_cmd_rank[0])
      case (phy_cmd_type[3:0])
        `KMC_CMD_REFAB: found_refab_at = cycle;
        `KMC_CMD_SRE: found_sre_at = cycle;
        `KMC_CMD_SRX: begin
          found_srx_before = found_srx_at;
          found_srx_at = cycle;
        end
        default: ;
      endcase

  task automatic test_found_switch_tset();
    switch_t sw;
    longint  refab_at;
    u_fw.defaults(1'b0);
    u_fw.timing[0].xsr = 331;
    u_fw.timing[0].sr = 18;
    u_fw.timing[0].gran = `KMC_REFGRAN_AB;
    u_fw.timing[1].rfcab = 161;
    u_fw.timing[1].rfcpb = 81;
    u_fw.timing[1].xsr = 166;
    u_fw.timing[1].sr = 9;
    u_fw.timing[1].gran = `KMC_REFGRAN_AB;
    u_fw.ref0 = u_fw.ref_word(1'b1, 2, 0, 1'b1);
    u_fw.ucode[u_fw.UC_SWITCH_PRE] = u_fw.uc_mrwtbl(0, FOUND_PRE_MRWS);
    phy_freq_latency = 1;
    pwr_boot();

    // tRFCab from a REFAB under set 1
    run_switch(sw, 1'b0, "to set 1");
    refab_at = found_refab_at;
    while (found_refab_at == refab_at) @(posedge clk);
    refab_at = found_refab_at;
    run_switch(sw, 1'b0, "to set 0 right after a REFAB");
    if (2 * (found_sre_at - refab_at) >= u_fw.timing[0].rfcab)
      tb_error($sformatf("SRE of the switch %0d ticks after the REFAB, tRFCab of set 0 not binding",
                         2 * (found_sre_at - refab_at)));

    // tXSR from the SRX that ends self-refresh under set 1
    phy_freq_latency = 4;
    run_switch(sw, 1'b0, "to set 1 again");
    set_power(20, 40, 1'b0, 1'b1, 1'b0);
    wait_every_rank(RANK_SELF_REFRESH, "self-refresh under set 1");
    set_power(20, 40, 1'b0, 1'b0, 1'b0);
    run_switch(sw, 1'b0, "to set 0 from self-refresh");
    if (2 * (found_sre_at - found_srx_before) >= u_fw.timing[0].xsr)
      tb_error($sformatf("SRE of the switch %0d ticks after the SRX before it, tXSR of set 0 not binding",
                         2 * (found_sre_at - found_srx_before)));

    // tSR from the SRE of the switch
    phy_freq_latency = 2;
    run_switch(sw, 1'b0, "to set 1 a third time");
    u_fw.timing[0].sr = FOUND_LONG_SR;
    u_fw.load_timing(0);
    run_switch(sw, 1'b0, "to set 0 with a long tSR");
    prefill(64'h1400_0000, 16);
    /* verilator unroll_disable */
    for (int i = 0; i < 16; i++) queue_read(i % NUM_PORTS, 1, 64'h1400_0000 + 64 * i, 2, 5, BURST_INCR);
    drain();
  endtask

  `KMC_TOP_TEST("found_livelock", test_found_livelock())
  `KMC_TOP_TEST("found_uc_power", test_found_uc_power(1'b0))
  `KMC_TOP_TEST("found_uc_call", test_found_uc_power(1'b1))
  `KMC_TOP_TEST("found_pd_data", test_found_pd_data())
  `KMC_TOP_TEST("found_wrap", test_found_wrap())
  `KMC_TOP_TEST("found_wrap_lines", test_found_wrap_lines())
  `KMC_TOP_TEST("found_wrap_order", test_found_wrap_order())
  `KMC_TOP_TEST("found_switch_status", test_found_switch_status())
  `KMC_TOP_TEST("found_scrub_init", test_found_scrub_init())
  `KMC_TOP_TEST("found_switch_tset", test_found_switch_tset())
