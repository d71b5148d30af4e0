  // AIMED TESTS
  localparam int AIM_REACH_LEAST = 20;
  localparam int AIM_INSERT_MARGIN = 16;  // AW accept to command-queue insert, at most
  localparam bit [11:0] REG_CNT_SCRUB_CORR = 12'h400 + 12'(4 * 17);
  localparam bit [11:0] REG_CNT_SCRUB_DROP = 12'h400 + 12'(4 * 18);

  int aim_open_row[NUM_CHANNELS][2][16];

  function automatic int aim_kind(int c, int s);
    return int'(phy_cmd_type[(c*2+s)*4+:4]);
  endfunction

  // SCRUB RACE OF SR-1
  // The scrubber walks the row in a fixed order, so the line after each scrub RD is the next
  // one it reads. Reads of another row of that bank keep the bank busy with row hits, so each
  // scrub read waits in the queue until its read age cap, and a full write of the line is sent
  // into that wait. Ports never read the scrubbed row during a round, so every data RD of it is
  // a scrub read.
  localparam int AIM_BUSY_ROW = 52000;
  localparam int AIM_RD_CAP = 160;
  localparam int AIM_WR_CAP = 240;
  localparam int AIM_ROUNDS = 2;
  localparam int AIM_ROUND_CYCLES = 7000;
  localparam int AIM_INJECT_AHEAD = 48;  // lines per channel given an error before a round

  bit     aim_scrub_watch;
  int     aim_rank[NUM_CHANNELS];  // next line the scrubber reads
  int     aim_bank[NUM_CHANNELS];
  int     aim_col[NUM_CHANNELS];
  int     aim_scrub_reads[NUM_CHANNELS];
  int     aim_out_of_order;
  longint aim_write_accept[longint];
  longint aim_last_wr[longint];
  longint aim_race_rd[longint];
  longint aim_race_before[longint];  // scrub RD of the line before
  longint aim_scrub_last[NUM_CHANNELS];
  int     aim_race_writes[longint];  // WRs of a raced line after its scrub RD
  longint aim_injected[longint];  // cycle of the injection
  int     aim_errors_scrubbed;  // scrub reads of a line with an error that no WR had overwritten
  int     aim_races;
  longint aim_chased[$];

  function automatic void aim_advance(int c);
    aim_col[c] = (aim_col[c] + 1) % ECC_FIRST_CHECK_COL;
    if (aim_col[c] == 0) begin
      aim_bank[c] = (aim_bank[c] + 1) % 16;
      if (aim_bank[c] == 0) aim_rank[c] = 1 - aim_rank[c];
    end
  endfunction

  // A race is a write accepted early enough to be queued before the scrub RD and not placed
  // before it. Such a write was ordered behind the scrub write-back, so it came after the scrub
  // had queued its entries.
  function automatic void aim_scrub_read(int c, int rank, int bank, int col);
    longint key;
    longint line;
    key = track_key(c, rank, bank, ROW_SCRUB, col);
    if (rank != aim_rank[c] || bank != aim_bank[c] || col != aim_col[c]) begin
      aim_out_of_order++;
      tb_error($sformatf("channel %0d: scrub RD of rank %0d bank %0d column %0d, the scrub order gives rank %0d bank %0d column %0d",
                         c, rank, bank, col, aim_rank[c], aim_bank[c], aim_col[c]));
      aim_rank[c] = rank;
      aim_bank[c] = bank;
      aim_col[c] = col;
    end
    if (aim_write_accept.exists(key) && aim_write_accept[key] + AIM_INSERT_MARGIN < cycle &&
        (!aim_last_wr.exists(key) || aim_last_wr[key] < aim_write_accept[key])) begin
      aim_races++;
      aim_race_rd[key] = cycle;
      aim_race_before[key] = aim_scrub_last[c];
      aim_race_writes[key] = 0;
    end
    aim_scrub_last[c] = cycle;
    line = line_at(c, rank, bank, ROW_SCRUB, col);
    if (aim_injected.exists(line) && !(aim_last_wr.exists(key) && aim_last_wr[key] > aim_injected[line]))
      aim_errors_scrubbed++;
    aim_scrub_reads[c]++;
    aim_advance(c);
  endfunction

  // Called by the PHY monitor of tb_top for every command placed
  function automatic void aim_phy_command(int c, phy_cmd_t cmd);
    longint key;
    if (cmd.kind == int'(`KMC_CMD_ACT)) aim_open_row[c][cmd.rank][cmd.bank] = cmd.row;
    if (aim_scrub_watch && aim_open_row[c][cmd.rank][cmd.bank] == ROW_SCRUB && cmd.col < ECC_FIRST_CHECK_COL) begin
      key = track_key(c, cmd.rank, cmd.bank, ROW_SCRUB, cmd.col);
      if (cmd.kind == int'(`KMC_CMD_WR)) begin
        aim_last_wr[key] = cycle;
        if (aim_race_rd.exists(key)) begin
          aim_race_writes[key]++;
          if (aim_race_writes[key] == 2)
            $display("[%0d] channel %0d rank %0d bank %0d column %0d: two WRs after the scrub RD at %0d, write accepted at %0d, scrub RD of the line before at %0d",
                     cycle, c, cmd.rank, cmd.bank, cmd.col, aim_race_rd[key], aim_write_accept[key], aim_race_before[key]);
        end
      end else if (cmd.kind == int'(`KMC_CMD_RD)) begin
        aim_scrub_read(c, cmd.rank, cmd.bank, cmd.col);
      end
    end
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_aim_aw
    always @(posedge clk)
      if (rst_n && aim_scrub_watch && s_axi_awvalid[p] && s_axi_awready[p])
        aim_write_accept[key_of(longint'(s_axi_awaddr[p*40+:40]) & ~longint'(63))] = cycle;
  end

  function automatic longint aim_next_line(int c, int ahead);
    int rank;
    int bank;
    int col;
    rank = aim_rank[c];
    bank = aim_bank[c];
    col = aim_col[c] + ahead;
    bank += col / ECC_FIRST_CHECK_COL;
    col = col % ECC_FIRST_CHECK_COL;
    rank = (rank + bank / 16) % 2;
    bank = bank % 16;
    return line_at(c, rank, bank, ROW_SCRUB, col);
  endfunction

  // The scrub of the next line starts once the data of this one has returned and merged, and
  // its read then waits about a read age cap for the bank.
  task automatic aim_chase(int port);
    int     seen[NUM_CHANNELS];
    longint fire_at[NUM_CHANNELS];
    longint target[NUM_CHANNELS];
    int     latency;
    latency = u_fw.timing[0].rl;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      seen[c] = aim_scrub_reads[c];
      fire_at[c] = -1;
    end
    while (!traffic_stop) begin
      @(posedge clk);
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (aim_scrub_reads[c] != seen[c]) begin
          seen[c] = aim_scrub_reads[c];
          target[c] = aim_next_line(c, 0);
          fire_at[c] = cycle + longint'(range(latency + 12, latency + AIM_RD_CAP / 2));
        end
        if (fire_at[c] >= 0 && cycle >= fire_at[c]) begin
          void'(queue_write(port, c, target[c], 2, 5, BURST_INCR, STRB_FULL));
          aim_chased.push_back(target[c]);
          fire_at[c] = -1;
        end
      end
    end
    traffic_running--;
  endtask

  task automatic aim_keep_busy(int port);
    while (!traffic_stop) begin
      int c;
      @(posedge clk);
      if (ar_queue[port].size() >= 2) continue;
      c = range(0, NUM_CHANNELS - 1);
      queue_read(port, range(0, 7), line_at(c, aim_rank[c], aim_bank[c], AIM_BUSY_ROW, random_data_col()), 2, 5,
                 BURST_INCR);
    end
    traffic_running--;
  endtask

  task automatic aim_inject_ahead();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int k = 0; k < AIM_INJECT_AHEAD; k++) begin
        longint line;
        bit done;
        line = aim_next_line(c, k);
        if (aim_injected.exists(line)) continue;
        inject(line, range(0, 7), FLIP_DATA1, 1'b0, done);
        if (done) aim_injected[line] = cycle;
      end
  endtask

  task automatic test_sr1_aimed();
    bit [31:0] corrected_before, dropped_before, corrected_after, dropped_after;
    int injected_races;
    int kept;
    int sent;
    ecc_boot();
    u_fw.set_sched(20, 8, 0, AIM_RD_CAP, AIM_WR_CAP);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      aim_rank[c] = 0;
      aim_bank[c] = 0;
      aim_col[c] = 0;
      aim_scrub_last[c] = -1;
    end
    aim_scrub_watch = 1'b1;
    u_fw.read_reg(REG_CNT_SCRUB_CORR, corrected_before);
    u_fw.read_reg(REG_CNT_SCRUB_DROP, dropped_before);
    aim_inject_ahead();
    u_fw.set_scrub(1'b1, SCRUB_FASTEST, ROW_SCRUB, ROW_SCRUB);

    /* verilator unroll_disable */
    for (int round = 0; round < AIM_ROUNDS; round++) begin
      if (round > 0) begin
        ecc_quiet();
        aim_inject_ahead();
        scrub_resume();
      end
      traffic_running++;
      fork
        aim_chase(0);
      join_none
      /* verilator unroll_disable */
      for (int p = 1; p < NUM_PORTS; p++) begin
        automatic int port = p;
        traffic_running++;
        fork
          aim_keep_busy(port);
        join_none
      end
      idle(AIM_ROUND_CYCLES * scale);
      stop_traffic();
      $display("[%0d] round %0d: %0d scrub reads, %0d races so far", cycle, round, aim_scrub_reads.sum(),
               aim_races);
    end
    ecc_quiet();
    aim_scrub_watch = 1'b0;

    // Every chased and every injected line read back through the model
    sent = 0;
    foreach (aim_chased[i]) begin
      wait_queue(i % NUM_PORTS, 8);
      queue_read(i % NUM_PORTS, 9, aim_chased[i], 2, 5, BURST_INCR);
    end
    foreach (aim_injected[line]) begin
      wait_queue(sent % NUM_PORTS, 8);
      queue_read(sent % NUM_PORTS, 10, line, 2, 5, BURST_INCR);
      sent++;
    end
    drain();
    idle(10);

    injected_races = 0;
    kept = 0;
    foreach (aim_race_rd[key]) begin
      if (!aim_injected.exists(line_of_key(key))) continue;
      injected_races++;
      if (aim_race_writes[key] > 1) kept++;
    end
    u_fw.read_reg(REG_CNT_SCRUB_CORR, corrected_after);
    u_fw.read_reg(REG_CNT_SCRUB_DROP, dropped_after);
    $display("[%0d] SR-1: %0d scrub reads, %0d writes sent into a scrub, %0d reached the queued scrub read",
             cycle, aim_scrub_reads.sum(), aim_chased.size(), aim_races);
    $display("[%0d] SR-1: %0d raced lines held a corrected error, %0d of them saw a write-back WR as well, CNT_SCRUB_CORR +%0d, CNT_SCRUB_DROP +%0d",
             cycle, injected_races, kept, corrected_after - corrected_before, dropped_after - dropped_before);
    if (aim_races < AIM_REACH_LEAST)
      tb_error($sformatf("a write reached a queued scrub read %0d times, at least %0d expected", aim_races,
                         AIM_REACH_LEAST));

    // A scrub that found a corrected word counts once, as kept or as dropped, and a raced line
    // with no write-back WR was dropped
    if ((corrected_after - corrected_before) + (dropped_after - dropped_before) != 32'(aim_errors_scrubbed))
      tb_error($sformatf("CNT_SCRUB_CORR +%0d and CNT_SCRUB_DROP +%0d, but %0d scrub reads found a corrected error",
                         corrected_after - corrected_before, dropped_after - dropped_before, aim_errors_scrubbed));
    if (dropped_after - dropped_before < 32'(injected_races - kept))
      tb_error($sformatf("CNT_SCRUB_DROP +%0d, but %0d raced lines with an error saw no write-back WR",
                         dropped_after - dropped_before, injected_races - kept));
  endtask

  // SCRUB PACE AT A LONG INTERVAL
  // Partial writes away from the scrubbed row keep read-modify-write RDs on the bus while the
  // scrubber waits on its interval. Scrub starts are at least one interval apart and a scrub
  // RD falls between its own start and the next one, so scrub RDs k and k + m are at least
  // m - 1 intervals apart.
  localparam int AIM_SCRUB_INTERVAL = 1024;
  localparam int AIM_SCRUB_GAPS = 12;
  localparam int AIM_RMW_PER_GAP = 32;  // least mean read-modify-write RDs per gap, or the load is too light

  bit     aim_interval_watch;
  longint aim_scrub_at[NUM_CHANNELS][$];
  longint aim_rmw_at[NUM_CHANNELS][$];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_aim_interval
    always @(posedge clk) begin
      if (rst_n && aim_interval_watch) begin
        for (int s = 0; s < 2; s++) begin
          if (phy_cmd_valid[c*2+s] && aim_kind(c, s) == int'(`KMC_CMD_RD) &&
              int'(phy_cmd_col[(c*2+s)*5+:5]) < ECC_FIRST_CHECK_COL) begin
            if (aim_open_row[c][int'(phy_cmd_rank[c*2+s])][int'(phy_cmd_bank[(c*2+s)*4+:4])] == ROW_SCRUB)
              aim_scrub_at[c].push_back(cycle);
            else aim_rmw_at[c].push_back(cycle);
          end
        end
      end
    end
  end

  task automatic test_sr6_interval();
    traffic_t partial;
    int bound;
    longint started;
    int fewest;
    ecc_boot();
    u_fw.set_sched(20, 8, 0, SCRUB_RMW_CAP, 800);
    partial = line_traffic(line_at(0, 0, 0, ROW_FAR, 0), 1 << 16, 0);
    partial.strb_mode = STRB_SPARSE;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, partial, -1, 6);
    idle(1000);

    u_fw.set_scrub(1'b1, AIM_SCRUB_INTERVAL, ROW_SCRUB, ROW_SCRUB);
    bound = scrub_rmw_bound();
    aim_interval_watch = 1'b1;
    started = cycle;
    do begin
      idle(64);
      fewest = aim_scrub_at[0].size();
      /* verilator unroll_disable */
      for (int c = 1; c < NUM_CHANNELS; c++) if (aim_scrub_at[c].size() < fewest) fewest = aim_scrub_at[c].size();
    end while (fewest <= AIM_SCRUB_GAPS && cycle - started < longint'(4 * AIM_SCRUB_INTERVAL * (AIM_SCRUB_GAPS + 1)));
    aim_interval_watch = 1'b0;
    stop_traffic();
    ecc_quiet();

    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int most;
      int rmw_total;
      int next;
      longint slack;  // least margin over the spacing that the interval allows
      longint shortest_gap;
      real mean_gap;
      int gaps;
      gaps = aim_scrub_at[c].size() - 1;
      if (gaps < AIM_SCRUB_GAPS) begin
        tb_error($sformatf("channel %0d: %0d scrub reads in %0d cycles at interval %0d", c, gaps + 1,
                           cycle - started, AIM_SCRUB_INTERVAL));
        continue;
      end

      // Read-modify-write RDs between neighbouring scrub RDs
      most = 0;
      rmw_total = 0;
      next = 0;
      while (next < aim_rmw_at[c].size() && aim_rmw_at[c][next] < aim_scrub_at[c][0]) next++;
      /* verilator unroll_disable */
      for (int k = 0; k < gaps; k++) begin
        int count;
        count = 0;
        while (next < aim_rmw_at[c].size() && aim_rmw_at[c][next] < aim_scrub_at[c][k+1]) begin
          count++;
          next++;
        end
        rmw_total += count;
        if (count > most) most = count;
        if (count > bound)
          tb_error($sformatf("channel %0d: %0d read-modify-write RDs between scrub RDs at cycles %0d and %0d, bound %0d",
                             c, count, aim_scrub_at[c][k], aim_scrub_at[c][k+1], bound));
      end

      // Spacing against the interval. A single gap can fall below the interval when the earlier
      // scrub read waited longer in the queue than the later one, so it is only reported.
      shortest_gap = -1;
      /* verilator unroll_disable */
      for (int k = 0; k < gaps; k++)
        if (shortest_gap < 0 || aim_scrub_at[c][k+1] - aim_scrub_at[c][k] < shortest_gap)
          shortest_gap = aim_scrub_at[c][k+1] - aim_scrub_at[c][k];
      slack = -1;
      /* verilator unroll_disable */
      for (int k = 0; k + 2 <= gaps; k++)
        for (int j = k + 2; j <= gaps; j++) begin
          longint span;
          longint least;
          span = aim_scrub_at[c][j] - aim_scrub_at[c][k];
          least = longint'(j - k - 1) * AIM_SCRUB_INTERVAL;
          if (slack < 0 || span - least < slack) slack = span - least;
          if (span < least)
            tb_error($sformatf("channel %0d: scrub RDs %0d and %0d at cycles %0d and %0d, %0d cycles apart, at least %0d expected",
                               c, k, j, aim_scrub_at[c][k], aim_scrub_at[c][j], span, least));
        end
      mean_gap = real'(aim_scrub_at[c][gaps] - aim_scrub_at[c][0]) / real'(gaps);
      $display("[%0d] channel %0d: %0d scrub gaps, mean %0.1f cycles at interval %0d, shortest gap %0d, spacing slack %0d, %0d RMW RDs, at most %0d in a gap, bound %0d",
               cycle, c, gaps, mean_gap, AIM_SCRUB_INTERVAL, shortest_gap, slack, rmw_total, most, bound);

      // The test means nothing unless the interval holds the scrubber back under a real load
      if (mean_gap > 1.25 * real'(AIM_SCRUB_INTERVAL))
        tb_error($sformatf("channel %0d: mean scrub gap %0.1f cycles, so the interval %0d was not what held the scrubber",
                           c, mean_gap, AIM_SCRUB_INTERVAL));
      if (rmw_total < AIM_RMW_PER_GAP * gaps)
        tb_error($sformatf("channel %0d: only %0d read-modify-write RDs in %0d scrub gaps", c, rmw_total, gaps));
    end
  endtask

  // PICK HAZARDS
  // Traffic aimed at a pick that does not yet see the one or two picks before it: one bank
  // with alternating rows, a read and a write to one bank in the same cycle, requests right
  // behind an ACT or PRE of their bank, requests to the next per-bank refresh target, and a
  // row miss sent just as a row hit to another bank frees its entry. The net and the model
  // judge every command and every response. Each aim is counted at the ports and the PHY.
  localparam int HAZARD_CYCLES = 6000;
  localparam int HAZARD_REUSE_ROUNDS = 48;
  localparam int HAZARD_FRESH = 6;  // accept within this many cycles of an ACT or PRE of the bank
  localparam int HAZARD_REFRESH_LEAD = 32;
  localparam int HAZARD_KINDS = 6;
  localparam int HAZARD_ALTERNATE = 0;
  localparam int HAZARD_READ_WRITE = 1;
  localparam int HAZARD_AFTER_ACT = 2;
  localparam int HAZARD_AFTER_PRE = 3;
  localparam int HAZARD_BEFORE_REFRESH = 4;
  localparam int HAZARD_REUSE = 5;
  localparam string hazard_names[HAZARD_KINDS] = '{"alternating rows", "read and write in one cycle",
                                                    "request after ACT", "request after PRE",
                                                    "request before refresh", "row miss as an entry frees"};
  localparam int hazard_rows[3] = '{48, 34, 77};

  bit     hazard_watch;
  int     hazard_reach[HAZARD_KINDS];
  int     hazard_total[HAZARD_KINDS];
  longint hazard_act_at[NUM_CHANNELS][2][16];
  longint hazard_pre_at[NUM_CHANNELS][2][16];
  longint hazard_accept_at[NUM_CHANNELS][2][16];
  int     hazard_accept_row[NUM_CHANNELS][2][16];
  longint hazard_read_at[NUM_CHANNELS][2][16];
  longint hazard_write_at[NUM_CHANNELS][2][16];
  int     hazard_bank_open[NUM_CHANNELS][2][16];  // open row, or -1
  longint hazard_column_at[NUM_CHANNELS];
  int     hazard_column_bank[NUM_CHANNELS];  // rank * 16 + bank
  int     hazard_events;
  int     hazard_event[5];  // channel, rank, bank, row, command

  function automatic void hazard_clear();
    /* verilator unroll_disable */
    for (int k = 0; k < HAZARD_KINDS; k++) hazard_reach[k] = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      hazard_column_at[c] = -100;
      hazard_column_bank[c] = -1;
      for (int r = 0; r < 2; r++)
        for (int b = 0; b < 16; b++) begin
          hazard_act_at[c][r][b] = -100;
          hazard_pre_at[c][r][b] = -100;
          hazard_accept_at[c][r][b] = -100;
          hazard_accept_row[c][r][b] = -1;
          hazard_read_at[c][r][b] = -100;
          hazard_write_at[c][r][b] = -100;
          hazard_bank_open[c][r][b] = -1;
        end
    end
  endfunction

  function automatic void hazard_refreshed(int c, int rank, int first, int last, int step);
    for (int b = first; b <= last; b += step)
      if (hazard_accept_at[c][rank][b] >= cycle - HAZARD_REFRESH_LEAD) hazard_reach[HAZARD_BEFORE_REFRESH]++;
  endfunction

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_hazard_phy
    always @(posedge clk) begin
      if (rst_n && hazard_watch) begin
        for (int s = 0; s < 2; s++) begin
          if (phy_cmd_valid[c*2+s]) begin
            int kind;
            int rank;
            int bank;
            kind = aim_kind(c, s);
            rank = int'(phy_cmd_rank[c*2+s]);
            bank = int'(phy_cmd_bank[(c*2+s)*4+:4]);
            case (kind)
              int'(`KMC_CMD_ACT): begin
                hazard_act_at[c][rank][bank] = cycle;
                hazard_bank_open[c][rank][bank] = int'(phy_cmd_row[(c*2+s)*18+:18]);
                hazard_event = '{c, rank, bank, hazard_bank_open[c][rank][bank], kind};
                hazard_events++;
              end
              int'(`KMC_CMD_PRE): begin
                hazard_pre_at[c][rank][bank] = cycle;
                hazard_bank_open[c][rank][bank] = -1;
                hazard_event = '{c, rank, bank, -1, kind};
                hazard_events++;
              end
              int'(`KMC_CMD_PREA): begin
                for (int b = 0; b < 16; b++) hazard_bank_open[c][rank][b] = -1;
              end
              int'(`KMC_CMD_RD), int'(`KMC_CMD_WR): begin
                hazard_column_at[c] = cycle;
                hazard_column_bank[c] = 16 * rank + bank;
              end
              int'(`KMC_CMD_REFAB): hazard_refreshed(c, rank, 0, 15, 1);
              int'(`KMC_CMD_REFPB): hazard_refreshed(c, rank, bank, bank, 1);
              int'(`KMC_CMD_REFP2B): hazard_refreshed(c, rank, bank % 8, bank % 8 + 8, 8);
              default: ;
            endcase
          end
        end
      end
    end
  end

  function automatic void hazard_accept(longint addr, bit write);
    int c, rank, bank, row, lcol;
    if (txn_decode(addr, c, rank, bank, row, lcol) != 0) return;
    if (hazard_accept_at[c][rank][bank] >= cycle - 2 && hazard_accept_row[c][rank][bank] != row)
      hazard_reach[HAZARD_ALTERNATE]++;
    if ((write ? hazard_read_at[c][rank][bank] : hazard_write_at[c][rank][bank]) >= cycle - 1)
      hazard_reach[HAZARD_READ_WRITE]++;
    if (hazard_act_at[c][rank][bank] >= cycle - HAZARD_FRESH) hazard_reach[HAZARD_AFTER_ACT]++;
    if (hazard_pre_at[c][rank][bank] >= cycle - HAZARD_FRESH) hazard_reach[HAZARD_AFTER_PRE]++;
    if (hazard_column_at[c] >= cycle - 4 && hazard_column_bank[c] != 16 * rank + bank &&
        hazard_bank_open[c][rank][bank] >= 0 && hazard_bank_open[c][rank][bank] != row)
      hazard_reach[HAZARD_REUSE]++;
    hazard_accept_at[c][rank][bank] = cycle;
    hazard_accept_row[c][rank][bank] = row;
    if (write) hazard_write_at[c][rank][bank] = cycle;
    else hazard_read_at[c][rank][bank] = cycle;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hazard_port
    always @(posedge clk) begin
      if (rst_n && hazard_watch) begin
        if (s_axi_arvalid[p] && s_axi_arready[p]) hazard_accept(longint'(s_axi_araddr[p*40+:40]), 1'b0);
        if (s_axi_awvalid[p] && s_axi_awready[p]) hazard_accept(longint'(s_axi_awaddr[p*40+:40]), 1'b1);
      end
    end
  end

  function automatic longint hazard_line(int c, int rank, int bank, int row_index);
    return line_at(c, rank, bank, hazard_rows[row_index], range(0, 7));
  endfunction

  // Partial writes add read-modify-write reads to the bank when ECC is on
  function automatic void hazard_send(int port, longint line, bit write);
    if (!write) queue_read(port, range(0, 7), line, 2, 5, BURST_INCR);
    else void'(queue_write(port, range(0, 7), line, 2, 5, BURST_INCR, chance(20) ? STRB_SPARSE : STRB_FULL));
  endfunction

  task automatic hazard_alternate(int port);
    int c;
    int rank;
    int bank;
    c = range(0, NUM_CHANNELS - 1);
    rank = range(0, 1);
    bank = chance(50) ? 5 : range(0, 15);
    /* verilator unroll_disable */
    for (int k = 0; k < 4; k++) hazard_send(port, hazard_line(c, rank, bank, k % 2), chance(30));
  endtask

  task automatic hazard_read_write(int port);
    int c;
    int rank;
    int bank;
    while ((ar_queue[port].size() != 0 || aw_queue[port].size() != 0) && !traffic_stop) @(posedge clk);
    c = range(0, NUM_CHANNELS - 1);
    rank = range(0, 1);
    bank = range(0, 15);
    hazard_send(port, hazard_line(c, rank, bank, 0), 1'b0);
    hazard_send(port, hazard_line(c, rank, bank, chance(70) ? 0 : 1), 1'b1);
  endtask

  // Waits with an empty port for the next ACT or PRE, then sends into that bank at once
  task automatic hazard_fresh(int port);
    int seen;
    int waited;
    int event_copy[5];
    int row_index;
    while ((ar_queue[port].size() != 0 || aw_queue[port].size() != 0) && !traffic_stop) @(posedge clk);
    seen = hazard_events;
    waited = 0;
    while (hazard_events == seen && waited < 64 && !traffic_stop) begin
      @(posedge clk);
      waited++;
    end
    if (hazard_events == seen) return;
    event_copy = hazard_event;
    row_index = range(0, 2);
    if (event_copy[4] == int'(`KMC_CMD_ACT) && chance(50))
      foreach (hazard_rows[i]) if (hazard_rows[i] == event_copy[3]) row_index = i;
    hazard_send(port, hazard_line(event_copy[0], event_copy[1], event_copy[2], row_index), chance(30));
    if (chance(50)) hazard_send(port, hazard_line(event_copy[0], event_copy[1], event_copy[2], range(0, 2)), chance(30));
  endtask

  task automatic hazard_refresh(int port);
    int c;
    int rank;
    int bank;
    c = range(0, NUM_CHANNELS - 1);
    rank = range(0, 1);
    bank = next_target[c][rank] >= 0 ? next_target[c][rank] : range(0, 15);
    hazard_send(port, hazard_line(c, rank, bank, range(0, 2)), chance(30));
    hazard_send(port, hazard_line(c, rank, bank, range(0, 2)), chance(30));
  endtask

  // Bank 7 is kept open on one row with hits queued, and a row hit to bank 3 goes just ahead of
  // a miss to bank 7, so the miss can take the entry that the hit frees.
  task automatic hazard_reuse(int port);
    int c;
    int rank;
    while ((ar_queue[port].size() != 0 || aw_queue[port].size() != 0) && !traffic_stop) @(posedge clk);
    c = range(0, NUM_CHANNELS - 1);
    rank = range(0, 1);
    hazard_send(port, hazard_line(c, rank, 7, 0), 1'b0);
    hazard_send(port, hazard_line(c, rank, 7, 0), 1'b0);
    hazard_send(port, hazard_line(c, rank, 3, 0), 1'b0);
    hazard_send(port, hazard_line(c, rank, 7, 1), chance(20));
  endtask

  // On an otherwise empty queue the entry freed by the bank 3 hit is the likely one for the
  // bank 7 miss. The gap before the miss is swept so that its insert meets the pick of the hit.
  task automatic hazard_reuse_alone(int rounds);
    /* verilator unroll_disable */
    for (int i = 0; i < rounds; i++) begin
      int c;
      int rank;
      c = i % NUM_CHANNELS;
      rank = (i / NUM_CHANNELS) % 2;
      queue_read(0, 1, hazard_line(c, rank, 7, 0), 2, 5, BURST_INCR);
      queue_read(0, 2, hazard_line(c, rank, 3, 0), 2, 5, BURST_INCR);
      drain();
      queue_read(0, 1, hazard_line(c, rank, 7, 0), 2, 5, BURST_INCR);
      queue_read(0, 1, hazard_line(c, rank, 7, 0), 2, 5, BURST_INCR);
      queue_read(0, 2, hazard_line(c, rank, 3, 0), 2, 5, BURST_INCR);
      idle(range(0, 6));
      hazard_send(0, hazard_line(c, rank, 7, 1), chance(25));
      drain();
    end
  endtask

  task automatic hazard_driver(int port);
    while (!traffic_stop) begin
      int pick;
      while (ar_queue[port].size() + aw_queue[port].size() >= 6 && !traffic_stop) @(posedge clk);
      if (traffic_stop) break;
      pick = range(0, 99);
      if (pick < 20) hazard_alternate(port);
      else if (pick < 35) hazard_read_write(port);
      else if (pick < 60) hazard_fresh(port);
      else if (pick < 80) hazard_refresh(port);
      else hazard_reuse(port);
      @(posedge clk);
    end
    traffic_running--;
  endtask

  // One phase at the smallest timings and one at the fast point, both with short per-bank
  // refresh intervals and P = 2, so refresh targets change often.
  task automatic hazard_phase(bit minimum);
    string phase;
    phase = minimum ? "smallest timings" : "fast point";
    u_fw.defaults(ECC_PRESENT != 0);
    if (minimum) begin
      minimum_timing(0);
      u_fw.timing[0].refipb = 160;
    end else begin
      u_fw.short_refresh(0);
    end
    u_fw.timing[0].gran = `KMC_REFGRAN_PB;
    u_fw.ref0 = u_fw.ref_word(1'b1, 2, 0, 1'b1);
    boot();
    hazard_clear();
    hazard_watch = 1'b1;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      traffic_running++;
      fork
        hazard_driver(port);
      join_none
    end
    idle(HAZARD_CYCLES * scale);
    stop_traffic();
    drain();
    hazard_reuse_alone(HAZARD_REUSE_ROUNDS * scale);
    hazard_watch = 1'b0;
    check_refresh(phase);
    /* verilator unroll_disable */
    for (int k = 0; k < HAZARD_KINDS; k++) begin
      $display("[%0d] %s: %0d %s", cycle, phase, hazard_reach[k], hazard_names[k]);
      hazard_total[k] += hazard_reach[k];
    end
  endtask

  task automatic test_pick_hazards();
    /* verilator unroll_disable */
    for (int k = 0; k < HAZARD_KINDS; k++) hazard_total[k] = 0;
    hazard_phase(1'b1);
    hazard_phase(1'b0);
    /* verilator unroll_disable */
    for (int k = 0; k < HAZARD_KINDS; k++)
      if (hazard_total[k] < AIM_REACH_LEAST)
        tb_error($sformatf("%s reached %0d times, at least %0d expected", hazard_names[k], hazard_total[k],
                           AIM_REACH_LEAST));
  endtask

  `KMC_TOP_TEST("sr1_aimed", test_sr1_aimed())
  `KMC_TOP_TEST("sr6_interval", test_sr6_interval())
  `KMC_TOP_TEST("pick_hazards", test_pick_hazards())
