  // INLINE ECC TESTS
  import "DPI-C" function byte unsigned kmc_secded_encode(input longint unsigned data);
  import "DPI-C" function int txn_ecc_inject(input longint addr, input int word, input int kind,
                                             input longint cycle);
  import "DPI-C" function int txn_ecc_word_clean(input longint addr, input int word);

  localparam int ECC_QUIET = 400;
  localparam int ECC_QUIET_LIMIT = 40000;
  localparam int ECC_FIRST_CHECK_COL = 28;
  localparam int SCRUB_FASTEST = 1;
  localparam bit [11:0] REG_CNT_ECC_CORR = 12'h0CC;
  localparam bit [11:0] REG_CNT_ECC_UNCORR = 12'h0D0;
  localparam int IRQ_ECC_CORRECTED = 2;
  localparam int IRQ_ECC_UNCORRECTED = 3;

  // Model kinds of an injected error
  localparam int ECC_CORRECTABLE = 0;
  localparam int ECC_UNCORRECTABLE = 1;
  localparam int ECC_MAYBE = 2;

  // Bits flipped in one codeword
  localparam int FLIP_DATA1 = 0;
  localparam int FLIP_CHECK1 = 1;
  localparam int FLIP_DATA2 = 2;
  localparam int FLIP_CHECK2 = 3;
  localparam int FLIP_MIXED = 4;

  localparam string flip_names[5] = '{"one data bit", "one check bit", "two data bits", "two check bits",
                                       "one data and one check bit"};

  // Model statistics, as numbered in txn.c
  localparam int STAT_ECC_SLVERR_SURE = 8;

  // Row bands, kept apart so that cold rows are never in the check-byte cache
  localparam int ROW_HOT = 2048;
  localparam int ROW_SCRUB = 3000;
  localparam int ROW_COLD = 20000;
  localparam int ROW_EVICT = 40000;
  localparam int ROW_FAR = 50000;

  // PHY MODEL ACCESS
  // Requests are served by one block per channel, because a generate block
  // cannot be indexed with a variable and the single build has one channel.
  localparam int PHY_FLIP = 0;
  localparam int PHY_LIVE = 1;
  localparam int PHY_LINE = 2;

  typedef struct {
    int op;
    int channel;
    int rank;
    int bank;
    int row;
    int col;
    int bit0;
    int bit1;
  } phy_request_t;

  phy_request_t phy_requests[$];
  int           phy_answers;
  bit           phy_answer_live;
  bit [511:0]   phy_answer_line;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ecc_phy
    always @(posedge clk) begin
      if (phy_requests.size() != 0 && phy_requests[0].channel == c) begin
        phy_request_t request;
        request = phy_requests.pop_front();
        case (request.op)
          PHY_FLIP:
          g_channel[c].u_phy.flip_bits(request.rank, request.bank, request.row, request.col,
                                       request.bit0, request.bit1);
          PHY_LIVE:
          phy_answer_live = g_channel[c].u_phy.error_live(request.rank, request.bank, request.row,
                                                          request.col, request.bit0);
          default:
          phy_answer_line = g_channel[c].u_phy.stored_line(request.rank, request.bank, request.row,
                                                           request.col);
        endcase
        phy_answers++;
      end
    end
  end

  task automatic phy_call(int op, int channel, int rank, int bank, int row, int col, int bit0,
                          int bit1);
    phy_request_t request;
    int answered;
    request = '{op, channel, rank, bank, row, col, bit0, bit1};
    answered = phy_answers;
    phy_requests.push_back(request);
    while (phy_answers == answered) @(posedge clk);
  endtask

  // PHY COLUMN MONITOR
  // Counts data-line and check-byte-line transfers, and with ecc_track set
  // keeps per line the last RD and WR and the last AW and AR, for the scrub
  // race of SR-1. The first WR of a line and the RDs after it are kept until
  // the test deletes them.
  longint last_column_cycle;
  longint data_columns[NUM_CHANNELS];
  longint check_columns[NUM_CHANNELS];
  int     open_rows[NUM_CHANNELS][2][16];
  bit     ecc_track;
  longint track_last_rd[longint];
  longint track_last_wr[longint];
  longint track_aw[longint];
  longint track_ar[longint];
  longint track_first_wr[longint];
  int     track_late_reads[longint];
  int     scrub_races;
  int     watch_row = -1;
  int     watch_row_reads;
  int     watch_row_writes;

  // SCRUB READS OF THE WATCHED ROW
  // The scrubber walks the row in a fixed order, so an RD of the line it
  // must read next is taken as its read unless an AXI access of that line
  // was accepted shortly before. The pointer moves on either way, which
  // keeps it in step. A scrub race is a write of the line accepted after
  // its scrub RD and before the read data can return, so the write is
  // queued before the scrub decides its write-back.
  localparam int SCRUB_AMBIGUOUS = 200;
  int     scrub_next_rank[NUM_CHANNELS];
  int     scrub_next_bank[NUM_CHANNELS];
  int     scrub_next_col[NUM_CHANNELS];
  int     scrub_reads[NUM_CHANNELS];
  int     scrub_window[NUM_CHANNELS];
  longint scrub_read_at[longint];
  longint scrub_read_lines[$];
  longint scrub_read_cycles[NUM_CHANNELS][$];
  int     scrub_write_races;
  int     rmw_reads[NUM_CHANNELS];  // data RDs outside the watched row
  int     rmw_reads_since[NUM_CHANNELS];
  int     rmw_reads_most[NUM_CHANNELS];

  function automatic bit recently_accessed(longint key);
    return (track_ar.exists(key) && track_ar[key] + SCRUB_AMBIGUOUS > cycle) ||
        (track_aw.exists(key) && track_aw[key] + SCRUB_AMBIGUOUS > cycle);
  endfunction

  function automatic longint track_key(int channel, int rank, int bank, int row, int col);
    return (longint'(channel) << 40) | (longint'(rank) << 36) | (longint'(bank) << 32) |
        (longint'(row) << 8) | longint'(col);
  endfunction

  function automatic longint key_of(longint addr);
    int channel, rank, bank, row, lcol;
    void'(txn_decode(addr, channel, rank, bank, row, lcol));
    return track_key(channel, rank, bank, row, lcol);
  endfunction

  // Called by the PHY monitor of tb_top for every command placed
  function automatic void ecc_phy_command(int c, phy_cmd_t cmd);
    longint key;
    if (cmd.kind == int'(`KMC_CMD_ACT)) open_rows[c][cmd.rank][cmd.bank] = cmd.row;
    if (cmd.kind == int'(`KMC_CMD_RD) || cmd.kind == int'(`KMC_CMD_WR)) begin
      last_column_cycle = cycle;
      if (cmd.col >= ECC_FIRST_CHECK_COL) check_columns[c]++;
      else data_columns[c]++;
      if (ecc_track) begin
        key = track_key(c, cmd.rank, cmd.bank, open_rows[c][cmd.rank][cmd.bank], cmd.col);
        if (cmd.kind == int'(`KMC_CMD_WR)) begin
          track_last_wr[key] = cycle;
          if (!track_first_wr.exists(key)) track_first_wr[key] = cycle;
        end else begin
          if (track_first_wr.exists(key)) track_late_reads[key]++;
          // A read that finds an AXI write to its line accepted well
          // before and not yet issued was queued ahead of that write.
          if (track_aw.exists(key) && track_aw[key] + 8 < cycle &&
              (!track_last_wr.exists(key) || track_last_wr[key] < track_aw[key]))
            scrub_races++;
          track_last_rd[key] = cycle;
          if (open_rows[c][cmd.rank][cmd.bank] == watch_row && cmd.col < ECC_FIRST_CHECK_COL) watch_row_reads++;
        end
      end
      if (ecc_track && watch_row >= 0 && cmd.col < ECC_FIRST_CHECK_COL) begin
        key = track_key(c, cmd.rank, cmd.bank, open_rows[c][cmd.rank][cmd.bank], cmd.col);
        if (open_rows[c][cmd.rank][cmd.bank] != watch_row) begin
          if (cmd.kind == int'(`KMC_CMD_RD)) begin
            rmw_reads[c]++;
            rmw_reads_since[c]++;
          end
        end else if (cmd.kind == int'(`KMC_CMD_WR)) begin
          watch_row_writes++;
        end else if (cmd.rank == scrub_next_rank[c] && cmd.bank == scrub_next_bank[c] &&
                     cmd.col == scrub_next_col[c]) begin
          if (!recently_accessed(key)) begin
            scrub_reads[c]++;
            scrub_read_cycles[c].push_back(cycle);
            scrub_read_at[key] = cycle;
            scrub_read_lines.push_back(key);
            if (rmw_reads_since[c] > rmw_reads_most[c]) rmw_reads_most[c] = rmw_reads_since[c];
            rmw_reads_since[c] = 0;
          end
          scrub_next_col[c] = (scrub_next_col[c] + 1) % ECC_FIRST_CHECK_COL;
          if (scrub_next_col[c] == 0) begin
            scrub_next_bank[c] = (scrub_next_bank[c] + 1) % 16;
            if (scrub_next_bank[c] == 0) scrub_next_rank[c] = 1 - scrub_next_rank[c];
          end
        end
      end
    end
  endfunction

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ecc_window
    always @(posedge clk) scrub_window[c] = int'(g_channel[c].u_phy.read_latency);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ecc_aw_monitor
    always @(posedge clk) begin
      if (rst_n && ecc_track && s_axi_awvalid[p] && s_axi_awready[p]) begin
        longint key;
        key = key_of(longint'(s_axi_awaddr[p*40+:40]) & ~longint'(63));
        if (scrub_read_at.exists(key) && cycle > scrub_read_at[key] &&
            cycle < scrub_read_at[key] + longint'(scrub_window[int'(key >> 40)])) begin
          scrub_write_races++;
          scrub_read_at.delete(key);
        end
        track_aw[key] = cycle;
      end
      if (rst_n && ecc_track && s_axi_arvalid[p] && s_axi_arready[p])
        track_ar[key_of(longint'(s_axi_araddr[p*40+:40]) & ~longint'(63))] = cycle;
    end
  end

  // HELPERS
  task automatic ecc_boot();
    u_fw.defaults(1'b1);
    boot();
  endtask

  task automatic read_counters(output bit [31:0] corrected, output bit [31:0] uncorrectable);
    u_fw.read_reg(REG_CNT_ECC_CORR, corrected);
    u_fw.read_reg(REG_CNT_ECC_UNCORR, uncorrectable);
  endtask

  // Traffic stops, the scrubber is stopped, and the PHY must see no RD or WR
  // for ECC_QUIET cycles, so every write has reached the DRAM.
  task automatic ecc_quiet();
    int waited;
    stop_traffic();
    drain();
    if (u_fw.ecc_ctrl[0]) begin
      u_fw.ecc_ctrl[0] = 1'b0;
      u_fw.write_reg(`KMC_REG_ECC_CTRL, u_fw.ecc_ctrl);
      u_fw.commit();
      u_fw.ecc_ctrl[0] = 1'b1;
    end
    waited = 0;
    while (cycle - last_column_cycle < ECC_QUIET) begin
      @(posedge clk);
      waited++;
      if (waited > ECC_QUIET_LIMIT) begin
        tb_error($sformatf("the PHY still sees RD or WR commands %0d cycles after traffic stopped",
                           waited));
        break;
      end
    end
  endtask

  task automatic scrub_resume();
    if (u_fw.ecc_ctrl[0]) begin
      u_fw.write_reg(`KMC_REG_ECC_CTRL, u_fw.ecc_ctrl);
      u_fw.commit();
    end
  endtask

  function automatic int random_data_col();
    return range(0, ECC_FIRST_CHECK_COL - 1);
  endfunction

  function automatic longint random_line_in_rows(int first_row, int rows);
    return line_at(range(0, NUM_CHANNELS - 1), range(0, 1), range(0, 15),
                   first_row + range(0, rows - 1), random_data_col());
  endfunction

  // Flips bits of one codeword in the PHY model and tells the transaction
  // model. Check-byte errors are certain only in a row that was never
  // accessed, since elsewhere the cache can hold a good copy of the byte.
  task automatic inject(longint addr, int word, int flip, bit cold, output bit done);
    int channel, rank, bank, row, lcol;
    int data_bit[2];
    int check_bit[2];
    int check_col;
    int kind;
    done = 1'b0;
    void'(txn_decode(addr, channel, rank, bank, row, lcol));
    if (lcol >= ECC_FIRST_CHECK_COL || !txn_ecc_word_clean(addr, word)) return;
    phy_call(PHY_LIVE, channel, rank, bank, row, lcol, word, 0);
    if (phy_answer_live) return;
    check_col = ECC_FIRST_CHECK_COL + lcol / 8;
    data_bit[0] = 64 * word + range(0, 63);
    data_bit[1] = 64 * word + (data_bit[0] % 64 + range(1, 63)) % 64;
    check_bit[0] = 8 * (8 * (lcol % 8) + word) + range(0, 7);
    check_bit[1] = 8 * (8 * (lcol % 8) + word) + (check_bit[0] % 8 + range(1, 7)) % 8;
    case (flip)
      FLIP_DATA1: begin
        phy_call(PHY_FLIP, channel, rank, bank, row, lcol, data_bit[0], -1);
        kind = ECC_CORRECTABLE;
      end
      FLIP_CHECK1: begin
        phy_call(PHY_FLIP, channel, rank, bank, row, check_col, check_bit[0], -1);
        kind = ECC_CORRECTABLE;
      end
      FLIP_DATA2: begin
        phy_call(PHY_FLIP, channel, rank, bank, row, lcol, data_bit[0], data_bit[1]);
        kind = ECC_UNCORRECTABLE;
      end
      FLIP_CHECK2: begin
        phy_call(PHY_FLIP, channel, rank, bank, row, check_col, check_bit[0], check_bit[1]);
        kind = cold ? ECC_UNCORRECTABLE : ECC_MAYBE;
      end
      default: begin
        phy_call(PHY_FLIP, channel, rank, bank, row, lcol, data_bit[0], -1);
        phy_call(PHY_FLIP, channel, rank, bank, row, check_col, check_bit[0], -1);
        kind = cold ? ECC_UNCORRECTABLE : ECC_MAYBE;
      end
    endcase
    done = txn_ecc_inject(addr, word, kind, cycle) == 0;
    $display("[%0d] inject line 0x%010x word %0d: %s, %s", cycle, addr, word, flip_names[flip],
               kind == ECC_CORRECTABLE ? "correctable" : kind == ECC_UNCORRECTABLE ? "uncorrectable" : "either");
  endtask

  function automatic int random_flip();
    int roll;
    roll = range(0, 99);
    return roll < 25 ? FLIP_DATA1 : roll < 40 ? FLIP_CHECK1 : roll < 75 ? FLIP_DATA2
        : roll < 85 ? FLIP_CHECK2 : FLIP_MIXED;
  endfunction

  task automatic inject_some(longint lines[$], int count, output int injected);
    injected = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 4 * count && injected < count; i++) begin
      bit done;
      inject(lines[range(0, lines.size() - 1)], range(0, 7), random_flip(), 1'b0, done);
      if (done) injected++;
    end
  endtask

  // Reads of 96 cold rows per channel, three times the cache size, push out
  // every check-byte line that the test wrote.
  task automatic force_evictions(int first_row);
    /* verilator unroll_disable */
    for (int i = 0; i < 96; i++)
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        wait_queue(i % NUM_PORTS, 8);
        queue_read(i % NUM_PORTS, 12, line_at(c, i % 2, i % 16, first_row + i, i % 28), 2, 5,
                   BURST_INCR);
      end
    drain();
  endtask

  // The stored check byte of every word must be the code of its stored data,
  // or poisoned where the model allows it. A word is judged only when its
  // check-byte line was written after its data line, or neither was written.
  task automatic audit_check_bytes(longint lines[$], output int audited);
    int failures;
    audited = 0;
    failures = 0;
    foreach (lines[i]) begin
      int channel, rank, bank, row, lcol;
      bit [511:0] data;
      bit [511:0] check;
      longint data_key;
      longint check_key;
      void'(txn_decode(lines[i], channel, rank, bank, row, lcol));
      if (lcol >= ECC_FIRST_CHECK_COL) continue;
      data_key = track_key(channel, rank, bank, row, lcol);
      check_key = track_key(channel, rank, bank, row, ECC_FIRST_CHECK_COL + lcol / 8);
      if (track_last_wr.exists(data_key) &&
          (!track_last_wr.exists(check_key) || track_last_wr[check_key] < track_last_wr[data_key]))
        continue;
      phy_call(PHY_LINE, channel, rank, bank, row, lcol, 0, 0);
      data = phy_answer_line;
      phy_call(PHY_LINE, channel, rank, bank, row, ECC_FIRST_CHECK_COL + lcol / 8, 0, 0);
      check = phy_answer_line;
      /* verilator unroll_disable */
      for (int w = 0; w < 8; w++) begin
        bit [7:0] expected;
        bit [7:0] seen;
        phy_call(PHY_LIVE, channel, rank, bank, row, lcol, w, 0);
        if (phy_answer_live) continue;
        expected = kmc_secded_encode(data[64*w+:64]);
        seen = check[8*(8*(lcol%8)+w)+:8];
        audited++;
        if (seen == expected) continue;
        if (!txn_ecc_word_clean(lines[i], w) && seen == (expected ^ 8'h03)) continue;
        failures++;
        if (failures <= 10)
          tb_error($sformatf("line 0x%010x word %0d: stored check byte 0x%02x, code of the stored data 0x%02x",
                             lines[i], w, seen, expected));
      end
    end
    $display("[%0d] check bytes audited: %0d words, %0d wrong", cycle, audited, failures);
  endtask

  task automatic check_counter_delta(string name, bit [31:0] first, bit [31:0] last, int expected);
    if (last - first != 32'(expected))
      tb_error($sformatf("%s advanced by %0d, expected %0d", name, last - first, expected));
  endtask

  // TOP_ECC_ERRORS: EXACT COUNTS ON COLD ROWS, THEN RANDOM TRAFFIC WITH ERRORS
  task automatic test_ecc_errors();
    longint hot[$];
    longint cold_lines[$];
    traffic_t t;
    bit [31:0] corr_before, uncorr_before, corr_after, uncorr_after;
    bit [31:0] irq_status;
    bit [31:0] err_info;
    int singles;
    int doubles;
    int audited;
    ecc_boot();
    ecc_track = 1'b1;

    // Cold rows, scrubber off: each line is read once, so every injected
    // word is decoded exactly once.
    read_counters(corr_before, uncorr_before);
    singles = 0;
    doubles = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 16; i++) begin
      longint addr;
      bit done;
      addr = line_at(i % NUM_CHANNELS, (i / 2) % 2, (5 * i) % 16, ROW_COLD + i, (3 * i) % 28);
      inject(addr, i % 8, i < 8 ? (i % 2 ? FLIP_CHECK1 : FLIP_DATA1) : FLIP_DATA2 + i % 3, 1'b1, done);
      if (!done) tb_error($sformatf("injection into cold line 0x%010x refused", addr));
      if (i < 8) singles++;
      else doubles++;
      cold_lines.push_back(addr);
    end
    foreach (cold_lines[i]) queue_read(i % NUM_PORTS, i, cold_lines[i], 2, 5, BURST_INCR);
    drain();
    idle(10);
    read_counters(corr_after, uncorr_after);
    check_counter_delta("CNT_ECC_CORR", corr_before, corr_after, singles);
    check_counter_delta("CNT_ECC_UNCORR", uncorr_before, uncorr_after, doubles);
    u_fw.read_reg(`KMC_REG_IRQ_STATUS, irq_status);
    if (!irq_status[IRQ_ECC_CORRECTED] || !irq_status[IRQ_ECC_UNCORRECTED])
      tb_error($sformatf("IRQ_STATUS 0x%08x after corrected and uncorrectable words", irq_status));
    u_fw.read_reg(`KMC_REG_ECC_ERR_INFO, err_info);
    if (!err_info[31]) tb_error($sformatf("ECC_ERR_INFO 0x%08x holds no valid entry", err_info));
    u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'((1 << IRQ_ECC_CORRECTED) | (1 << IRQ_ECC_UNCORRECTED)));

    // Random traffic over hot lines, with errors injected at quiet points
    /* verilator unroll_disable */
    for (int i = 0; i < 96; i++) hot.push_back(random_line_in_rows(ROW_HOT, 4));
    /* verilator unroll_disable */
    for (int i = 0; i < hot.size(); i++) begin
      wait_queue(i % NUM_PORTS, 8);
      void'(queue_write(i % NUM_PORTS, range(0, 7), hot[i], 2, 5, BURST_INCR, STRB_FULL));
    end
    drain();
    u_fw.set_scrub(1'b1, 16, ROW_HOT, ROW_HOT + 3);
    hot_lines = hot;
    t = traffic(0, 0, 50);
    t.use_hot = 1'b1;
    t.max_len = 4;
    t.full_pct = 50;
    /* verilator unroll_disable */
    for (int round = 0; round < 6; round++) begin
      int injected;
      ecc_quiet();
      inject_some(hot, 24, injected);
      $display("[%0d] round %0d: %0d errors injected", cycle, round, injected);
      scrub_resume();
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 120 * scale, 6);
      wait_traffic();
    end
    ecc_quiet();

    // Every hot line read in full, then the stored check bytes audited
    foreach (hot[i]) queue_read(i % NUM_PORTS, 3, hot[i], 2, 5, BURST_INCR);
    drain();
    force_evictions(ROW_EVICT);
    audit_check_bytes(hot, audited);
    if (audited == 0) tb_error("no check byte could be audited");
    if (txn_lines(STAT_ECC_SLVERR_SURE) == 0) tb_error("no response had to carry an ECC SLVERR");
    read_counters(corr_after, uncorr_after);
    $display("[%0d] CNT_ECC_CORR %0d, CNT_ECC_UNCORR %0d", cycle, corr_after, uncorr_after);
  endtask

  // TOP_ECC_RMW_DOUBLE: PARTIAL WRITE OVER A DOUBLE-BIT ERROR (DR-12)
  // Reads of other rows keep the column direction on reads, so the poisoned
  // write stays queued while a read of its line and a partial write over the
  // poisoned word arrive. A write that writes part of a word never merges,
  // and nothing merges into an entry whose read-modify-write is outstanding
  // (Ordering and hazards, sections Inline ECC and Decisions), so the second
  // read-modify-write finds the poison in DRAM. The read finds it either
  // forwarded from the merged entry or in DRAM, with SLVERR on that beat.
  localparam longint INSERT_MARGIN = 16;

  task automatic test_ecc_rmw_double();
    traffic_t background;
    int read_waits;
    int write_waits;
    bit [31:0] err_info;
    bit [31:0] uncorr_before, uncorr_after, corr_before;
    ecc_boot();
    u_fw.set_sched(28, 20, 0, 400, 0);
    ecc_track = 1'b1;
    read_waits = 0;
    write_waits = 0;
    /* verilator unroll_disable */
    for (int i = 0; i < 12; i++) begin
      longint line;
      longint key;
      longint poison_wr;
      longint read_ar;
      longint partial_aw;
      int late_reads;
      int h;
      bit done;
      bit read_queued;
      bit write_queued;
      int c;
      c = i % NUM_CHANNELS;
      line = line_at(c, i % 2, (7 * i) % 16, ROW_COLD + 100 + i, (5 * i) % 28);
      key = key_of(line);
      ecc_quiet();
      inject(line, 0, FLIP_DATA2, 1'b1, done);
      if (!done) tb_error($sformatf("injection into line 0x%010x refused", line));
      read_counters(corr_before, uncorr_before);

      background = line_traffic(line_at(c, 0, 0, ROW_FAR, 0), 8192, 100);
      background.channel = c;
      /* verilator unroll_disable */
      for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, background, -1, 8);
      idle(200);

      // Bytes 4 to 15: word 0 in part and word 1 in full, so word 0 is poisoned
      track_first_wr.delete(key);
      track_late_reads.delete(key);
      h = queue_write(0, 1, line + 4, 3, 2, BURST_INCR, STRB_FULL);
      wait_write(h, "partial write over a double-bit error");

      // Read of the line and partial write over the poisoned word, both
      // queued behind the poisoned write
      queue_read(0, 2, line, 2, 5, BURST_INCR);
      h = queue_write(0, 3, line + 2, 1, 1, BURST_INCR, STRB_FULL);
      wait_write(h, "partial write over a poisoned word");
      while (pending(0) != 0) @(posedge clk);
      read_ar = track_ar.exists(key) ? track_ar[key] : -1;
      partial_aw = track_aw.exists(key) ? track_aw[key] : -1;
      late_reads = track_late_reads.exists(key) ? track_late_reads[key] : 0;

      // Full overwrite of the poisoned word, then a read that may be forwarded
      h = queue_write(0, 4, line, 1, 3, BURST_INCR, STRB_FULL);
      wait_write(h, "full overwrite of a poisoned word");
      queue_read(0, 5, line, 2, 5, BURST_INCR);
      stop_traffic();
      drain();

      // A request queued behind the poisoned write must read the DRAM after
      // its WR, because neither may take data from the queued entry.
      if (!track_first_wr.exists(key)) begin
        tb_error($sformatf("no WR of line 0x%010x reached the PHY", line));
      end else begin
        poison_wr = track_first_wr[key];
        read_queued = read_ar >= 0 && read_ar + INSERT_MARGIN < poison_wr;
        write_queued = partial_aw >= 0 && partial_aw + INSERT_MARGIN < poison_wr;
        if (read_queued) read_waits++;
        if (write_queued) write_waits++;
        if (read_queued && write_queued && late_reads < 2)
          tb_error($sformatf("line 0x%010x: %0d RD after the poisoned WR at cycle %0d, expected the read and the read-modify-write",
                             line, late_reads, poison_wr));
      end

      // From the DRAM after the overwrite has issued
      queue_read(1 % NUM_PORTS, 6, line, 2, 5, BURST_INCR);
      drain();
      idle(10);
      u_fw.read_reg(REG_CNT_ECC_UNCORR, uncorr_after);
      if (uncorr_after == uncorr_before)
        tb_error($sformatf("CNT_ECC_UNCORR did not move for the double-bit error in line 0x%010x", line));
      u_fw.read_reg(`KMC_REG_ECC_ERR_INFO, err_info);
      if (!err_info[31]) tb_error($sformatf("ECC_ERR_INFO 0x%08x holds no valid entry", err_info));
    end
    $display("[%0d] DR-12: of 12 poisoned writes, %0d had a read and %0d a partial write queued behind them",
             cycle, read_waits, write_waits);
    if (read_waits == 0) tb_error("no read was queued behind a poisoned write");
    if (write_waits == 0) tb_error("no partial write over a poisoned word was queued behind its write");
  endtask

  // TOP_DR9: COLD CACHE WITH FULL QUEUES
  task automatic test_dr9();
    traffic_t reads;
    traffic_t mix;
    ecc_boot();
    u_fw.set_scrub(1'b1, 4, ROW_SCRUB, ROW_SCRUB + 1);
    set_knobs(100, 100, 100);
    reads = traffic(0, 1 << 26, 100);
    reads.max_len = 8;
    reads.ids = 16;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, reads, 500 * scale, 16);
    wait_traffic();
    drain();
    mix = traffic(0, 1 << 26, 67);
    mix.ids = 16;
    mix.full_pct = 40;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, mix, 500 * scale, 16);
    wait_traffic();
    drain();
  endtask

  function automatic longint line_of_key(longint key);
    return line_at(int'(key >> 40), int'((key >> 36) & 15), int'((key >> 32) & 15), int'((key >> 8) & 'hFFFFFF),
                   int'(key & 'hFF));
  endfunction

  // A chasing port writes each line right after its scrub RD, so the write
  // is queued while the scrub read data is still on its way
  bit     chase_on;
  longint chased[$];

  task automatic chase_scrubs(int port);
    while (chase_on) begin
      @(posedge clk);
      if (scrub_read_lines.size() == 0) continue;
      if (pending(port) != 0 || aw_queue[port].size() != 0) begin
        scrub_read_lines.delete();
        continue;
      end
      chased.push_back(line_of_key(scrub_read_lines[$]));
      void'(queue_write(port, range(0, 7), chased[$], 2, 5, BURST_INCR, STRB_FULL));
      scrub_read_lines.delete();
    end
    traffic_running--;
  endtask

  // TOP_DR10 AND TOP_SR1: WRITES TO THE LINES BEING SCRUBBED
  // Port 0 writes lines of the scrubbed row while the other ports read other
  // rows, so scrub reads wait in the queue when the writes arrive. In DR-10
  // port 1 also chases the scrubber.
  task automatic scrub_race(bit with_errors);
    longint lines[$];
    traffic_t background;
    traffic_t writes;
    int first_background;
    longint chase_targets[$];
    ecc_boot();
    ecc_track = 1'b1;
    /* verilator unroll_disable */
    for (int i = 0; i < 64; i++) lines.push_back(random_line_in_rows(ROW_SCRUB, 1));
    prefill_lines(lines);
    u_fw.set_scrub(1'b1, SCRUB_FASTEST, ROW_SCRUB, ROW_SCRUB);
    watch_row = ROW_SCRUB;
    background = line_traffic(line_at(0, 0, 0, ROW_FAR, 0), 1 << 16, 100);
    writes = line_traffic(0, 0, 0);
    writes.use_hot = 1'b1;
    if (with_errors) begin
      writes.full_pct = 70;
      writes.strb_mode = STRB_MIXED;
      writes.read_pct = 20;
    end
    hot_lines = lines;
    first_background = with_errors ? 2 : 1;
    /* verilator unroll_disable */
    for (int i = 0; i < 64 && with_errors; i++) chase_targets.push_back(random_line_in_rows(ROW_SCRUB, 1));
    /* verilator unroll_disable */
    for (int round = 0; round < 4; round++) begin
      if (with_errors) begin
        int injected;
        ecc_quiet();
        inject_some(lines, 16, injected);
        // Errors away from the hot lines give the chased scrubs corrected
        // data that must be dropped
        inject_some(chase_targets, 16, injected);
        scrub_resume();
        scrub_read_lines.delete();
        chase_on = 1'b1;
        traffic_running++;
        fork
          chase_scrubs(1);
        join_none
      end
      /* verilator unroll_disable */
      for (int p = first_background; p < NUM_PORTS; p++) start_traffic(p, background, 300 * scale, 6);
      start_traffic(0, writes, 400 * scale, 4);
      while (traffic_running > (with_errors ? 1 : 0)) @(posedge clk);
      chase_on = 1'b0;
      wait_traffic();
    end
    ecc_quiet();
    foreach (lines[i]) queue_read(i % NUM_PORTS, 7, lines[i], 2, 5, BURST_INCR);
    foreach (chased[i]) queue_read(i % NUM_PORTS, 6, chased[i], 2, 5, BURST_INCR);
    if (with_errors) foreach (chase_targets[i]) queue_read(i % NUM_PORTS, 5, chase_targets[i], 2, 5, BURST_INCR);
    drain();
    $display("[%0d] %0d data reads of the scrubbed row, %0d of them issued while a newer write of their line was queued",
             cycle, watch_row_reads, scrub_races);
    $display("[%0d] %0d scrub reads seen, %0d writes of a line accepted between its scrub RD and the return of its data",
             cycle, scrub_reads.sum(), scrub_write_races);
    if (!with_errors && scrub_races == 0) tb_error("no write reached a line while its scrub read was queued");
    if (with_errors && scrub_write_races == 0) tb_error("no write of a line arrived while its scrub read was in flight");
  endtask

  task automatic prefill_lines(longint lines[$]);
    foreach (lines[i]) begin
      wait_queue(i % NUM_PORTS, 8);
      void'(queue_write(i % NUM_PORTS, range(0, 7), lines[i], 2, 5, BURST_INCR, STRB_FULL));
    end
    drain();
  endtask

  // TOP_DR11: HALF-LINE WRITES, THEN BOTH HALVES READ AFTER EVICTIONS
  task automatic test_dr11();
    longint lines[$];
    int audited;
    ecc_boot();
    ecc_track = 1'b1;
    /* verilator unroll_disable */
    for (int i = 0; i < 256; i++)
      lines.push_back(line_at(i % NUM_CHANNELS, (i / 2) % 2, (i / 4) % 16, ROW_COLD + 300 + i / 4,
                              range(0, 27)));
    /* verilator unroll_disable */
    for (int pass = 0; pass < 3; pass++) begin
      foreach (lines[i]) begin
        wait_queue(i % NUM_PORTS, 8);
        void'(queue_write(i % NUM_PORTS, range(0, 7), lines[i] + 32 * range(0, 1), 1, 5, BURST_INCR,
                          STRB_FULL));
      end
      drain();
      force_evictions(ROW_EVICT + 100 * pass);
      foreach (lines[i]) begin
        wait_queue(i % NUM_PORTS, 8);
        queue_read((i + 1) % NUM_PORTS, range(0, 7), lines[i], 2, 5, BURST_INCR);
      end
      drain();
    end
    ecc_quiet();
    force_evictions(ROW_EVICT + 400);
    audit_check_bytes(lines, audited);
    if (audited < 256) tb_error($sformatf("only %0d words could be audited", audited));
  endtask

  // TOP_SR2: A YOUNGER FULL WRITE ISSUES WHILE AN OLDER READ WAITS FOR ITS FILL
  task automatic test_sr2();
    longint lines[$];
    bit [31:0] corr_before, uncorr_before, corr_after, uncorr_after;
    bit [31:0] err_info;
    ecc_boot();
    /* verilator unroll_disable */
    for (int batch = 0; batch < 4; batch++) begin
      lines.delete();
      /* verilator unroll_disable */
      for (int i = 0; i < 48; i++)
        lines.push_back(line_at(i % NUM_CHANNELS, i % 2, (3 * i) % 16, ROW_COLD + 600 + 48 * batch + i,
                                range(0, 27)));
      prefill_lines(lines);
      force_evictions(ROW_EVICT + 100 * batch);
      read_counters(corr_before, uncorr_before);
      foreach (lines[i]) begin
        queue_read(0, 1, lines[i], 2, 5, BURST_INCR);
        idle(range(1, 6));
        void'(queue_write(1 % NUM_PORTS, 2, lines[i], 2, 5, BURST_INCR, STRB_FULL));
        idle(range(0, 40));
      end
      drain();
      read_counters(corr_after, uncorr_after);
      check_counter_delta("CNT_ECC_CORR", corr_before, corr_after, 0);
      check_counter_delta("CNT_ECC_UNCORR", uncorr_before, uncorr_after, 0);
    end
    u_fw.read_reg(`KMC_REG_ECC_ERR_INFO, err_info);
    if (err_info[31]) tb_error($sformatf("ECC_ERR_INFO 0x%08x logged an error where none was injected", err_info));
  endtask

  // TOP_SR4: DIRTY CACHE, FASTEST SCRUB AND RESERVED-ENTRY PRESSURE
  task automatic test_sr4();
    longint dirty[$];
    ecc_boot();
    /* verilator unroll_disable */
    for (int i = 0; i < 48 * NUM_CHANNELS; i++)
      dirty.push_back(line_at(i % NUM_CHANNELS, (i / 2) % 2, (i / 4) % 16, ROW_COLD + 900 + i / 2, 3));
    prefill_lines(dirty);
    u_fw.set_scrub(1'b1, SCRUB_FASTEST, ROW_SCRUB, ROW_SCRUB + 1);
    /* verilator unroll_disable */
    for (int round = 0; round < 40 * scale; round++) begin
      longint targets[$];
      /* verilator unroll_disable */
      for (int i = 0; i < `KMC_ECC_RESERVED * NUM_CHANNELS; i++)
        targets.push_back(line_at(i % NUM_CHANNELS, range(0, 1), range(0, 15),
                                  ROW_COLD + 1100 + 16 * round + i, range(0, 27)));
      foreach (targets[i])
        void'(queue_write(i % NUM_PORTS, i, targets[i] + range(0, 7), 1, 2, BURST_INCR, STRB_FULL));
      /* verilator unroll_disable */
      for (int i = 0; i < 16; i++)
        void'(queue_write(i % NUM_PORTS, 8 + i % 4, dirty[range(0, dirty.size() - 1)], 2, 5, BURST_INCR,
                          STRB_FULL));
      drain();
      foreach (targets[i]) queue_read((i + 1) % NUM_PORTS, 12, targets[i], 2, 5, BURST_INCR);
    end
    drain();
  endtask

  // Spacing of the scrub reads of each channel, with the longest gaps
  task automatic scrub_pace(longint started);
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      longint gaps[$];
      longint last;
      int longest[$];
      last = started;
      foreach (scrub_read_cycles[c][i]) begin
        gaps.push_back(scrub_read_cycles[c][i] - last);
        last = scrub_read_cycles[c][i];
      end
      if (gaps.size() == 0) continue;
      $display("[%0d] channel %0d: %0d scrub reads from cycle %0d, first after %0d cycles, mean spacing %0.1f cycles",
               cycle, c, gaps.size(), started, gaps[0], real'(last - started) / real'(gaps.size()));
      longest = gaps.find_index with (item > 200);
      foreach (longest[k])
        if (k < 40)
          $display("[%0d] channel %0d: scrub read %0d at cycle %0d, %0d cycles after the previous one", cycle,
                   c, longest[k], scrub_read_cycles[c][longest[k]], gaps[longest[k]]);
    end
  endtask

  // TOP_SR5: A SCRUB WRITES ONLY A CORRECTED LINE
  // No port touches the scrubbed row, so every data-column RD and WR of it
  // on the PHY is the scrubber's. After one pass, the WRs must match the
  // lines the model gave a correctable error and no uncorrectable one, and
  // those errors must be gone from the PHY model.
  task automatic test_scrub_writes();
    localparam int ROW_LINES = 2 * 16 * ECC_FIRST_CHECK_COL;
    localparam int SCRUB_SLACK = 1000;  // row commands, refresh and read latency
    longint injected[$];
    int injected_word[$];
    bit correctable[longint];
    bit uncorrectable[longint];
    int expected;
    int fewest;
    int stalled;
    int stall_limit;
    longint scrub_started;
    ecc_boot();
    ecc_track = 1'b1;
    watch_row = ROW_SCRUB;
    /* verilator unroll_disable */
    for (int i = 0; i < 48; i++) begin
      longint addr;
      int word;
      int flip;
      bit done;
      addr = random_line_in_rows(ROW_SCRUB, 1);
      word = range(0, 7);
      flip = range(0, 3) == 0 ? FLIP_DATA2 : range(0, 1) ? FLIP_DATA1 : FLIP_CHECK1;
      inject(addr, word, flip, 1'b1, done);
      if (!done) continue;
      injected.push_back(addr);
      injected_word.push_back(word);
      if (flip == FLIP_DATA2) uncorrectable[addr] = 1'b1;
      else correctable[addr] = 1'b1;
    end
    expected = 0;
    foreach (correctable[a]) if (!uncorrectable.exists(a)) expected++;

    u_fw.set_scrub(1'b1, SCRUB_FASTEST, ROW_SCRUB, ROW_SCRUB);
    // A scrub may wait out the read age cap for its fill and for its data read, and the write
    // age cap for its write-back and for that of its check bytes. A longer gap between two scrub
    // reads of a channel is a stall.
    stall_limit = 2 * int'(u_fw.sched1[15:0]) + 2 * int'(u_fw.sched1[31:16]) + SCRUB_SLACK;
    scrub_started = cycle;
    do begin
      @(posedge clk);
      fewest = scrub_reads[0];
      stalled = -1;
      /* verilator unroll_disable */
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        longint last;
        last = scrub_reads[c] == 0 ? scrub_started : scrub_read_cycles[c][scrub_read_cycles[c].size() - 1];
        if (scrub_reads[c] < fewest) fewest = scrub_reads[c];
        if (scrub_reads[c] < ROW_LINES && cycle - last > longint'(stall_limit)) stalled = c;
      end
    end while (fewest < ROW_LINES && stalled < 0);
    if (fewest < ROW_LINES)
      tb_error($sformatf("channel %0d: no scrub read for %0d cycles, %0d of the %0d lines of a pass read", stalled,
                         stall_limit, scrub_reads[stalled], ROW_LINES));
    $display("[%0d] a scrub pass on every channel took %0d cycles", cycle, cycle - scrub_started);
    scrub_pace(scrub_started);
    ecc_quiet();

    $display("[%0d] %0d scrub reads, %0d lines injected, %0d scrub WRs, %0d lines to write back", cycle,
             scrub_reads.sum(), correctable.size() + uncorrectable.size(), watch_row_writes, expected);
    if (watch_row_writes != expected)
      tb_error($sformatf("%0d scrub WRs on the PHY, but %0d lines had only correctable errors", watch_row_writes,
                         expected));
    foreach (injected[i]) begin
      int channel, rank, bank, row, lcol;
      bit fixed;
      void'(txn_decode(injected[i], channel, rank, bank, row, lcol));
      phy_call(PHY_LIVE, channel, rank, bank, row, lcol, injected_word[i], 0);
      fixed = !uncorrectable.exists(injected[i]);
      if (phy_answer_live == fixed)
        tb_error($sformatf("line 0x%010x word %0d: error %s after the scrub pass", injected[i], injected_word[i],
                           fixed ? "still stored" : "overwritten"));
    end
    foreach (injected[i]) queue_read(i % NUM_PORTS, 3, injected[i], 2, 5, BURST_INCR);
    drain();
  endtask

  // TOP_SR6: SCRUB READS UNDER A STREAM OF PARTIAL WRITES
  // Every port writes sparse strobes to rows away from the scrubbed one, so
  // each data RD outside that row is a read-modify-write read. The count of
  // those between two scrub RDs of a channel must stay within the bound of
  // the scrubber section of the specification, worked out from the
  // programmed scrub interval, read age cap and timing set. It is checked at
  // the fastest scrub rate and at an interval of 48 cycles.
  localparam int SCRUB_RMW_LEAST = 16;
  localparam int SCRUB_RMW_SLOW = 48;
  localparam int SCRUB_RMW_CAP = 32;  // SCHED1.rd_age_cap of the test

  function automatic int scrub_rmw_bound();
    int interval;
    int cap;
    interval = int'(u_fw.ecc_ctrl[31:8]);
    cap = int'(u_fw.sched1[15:0]);
    return 16 + (interval + 1) / 2 + (cap + 1) / 2 +
        (u_fw.timing[0].ras + u_fw.timing[0].rppb + u_fw.timing[0].rcd + 3) / 4;
  endfunction

  task automatic scrub_rmw_phase(int interval);
    traffic_t partial;
    int bound;
    u_fw.set_scrub(1'b1, interval, ROW_SCRUB, ROW_SCRUB);
    bound = scrub_rmw_bound();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      scrub_reads[c] = 0;
      rmw_reads[c] = 0;
      rmw_reads_since[c] = 0;
      rmw_reads_most[c] = 0;
    end
    partial = line_traffic(line_at(0, 0, 0, ROW_FAR, 0), 1 << 16, 0);
    partial.strb_mode = STRB_SPARSE;
    // Three hundred writes a port still give each channel over a hundred
    // scrub reads at the fastest rate, so the bound is taken over as many
    // intervals.
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, partial, 300 * scale, 8);
    wait_traffic();
    ecc_quiet();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      $display("[%0d] scrub interval %0d, channel %0d: %0d read-modify-write RDs, %0d scrub RDs, at most %0d RMW RDs between two scrub RDs, bound %0d",
               cycle, interval, c, rmw_reads[c], scrub_reads[c], rmw_reads_most[c], bound);
      if (scrub_reads[c] < SCRUB_RMW_LEAST)
        tb_error($sformatf("scrub interval %0d, channel %0d: only %0d scrub reads under partial writes", interval, c,
                           scrub_reads[c]));
      if (rmw_reads_most[c] > bound)
        tb_error($sformatf("scrub interval %0d, channel %0d: %0d read-modify-write RDs between two scrub RDs, bound %0d",
                           interval, c, rmw_reads_most[c], bound));
    end
  endtask

  task automatic test_scrub_rmw();
    ecc_boot();
    ecc_track = 1'b1;
    watch_row = ROW_SCRUB;
    u_fw.set_sched(20, 8, 0, SCRUB_RMW_CAP, 800);
    scrub_rmw_phase(SCRUB_FASTEST);
    scrub_rmw_phase(SCRUB_RMW_SLOW);
  endtask

  // UTILIZATION WITH ECC
  // The streams skip the check-byte columns, which are holes to the ports.
  task automatic perf_stream_ecc(int port, int kind);
    longint next;
    longint limit;
    limit = longint'(1) << u_fw.cap_log2();
    next = line_at(0, port % 2, (4 * port) % 16, 100 + port, 0);
    while (!traffic_stop) begin
      longint addr;
      @(posedge clk);
      if (ar_queue[port].size() + aw_queue[port].size() >= 4) continue;
      if (kind == 0) begin
        while (decerr_of(next)) next = (next + 64) % limit;
        queue_read(port, range(0, 15), next, 2, 5, BURST_INCR);
        next = (next + 64) % limit;
        continue;
      end
      do addr = 64 * longint'({txn_rand(), txn_rand()} % (limit / 64)); while (decerr_of(addr));
      if (kind == 2 && range(0, 2) == 0) void'(queue_write(port, range(0, 15), addr, 2, 5, BURST_INCR, STRB_FULL));
      else queue_read(port, range(0, 15), addr, 2, 5, BURST_INCR);
    end
    traffic_running--;
  endtask

  task automatic test_perf_ecc(int kind);
    longint busy_start[NUM_CHANNELS];
    longint data_start;
    longint check_start;
    longint busy;
    longint data;
    longint check;
    real utilization;
    real useful;
    string name;
    ecc_boot();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      traffic_running++;
      fork
        perf_stream_ecc(port, kind);
      join_none
    end
    idle(PERF_WARMUP);
    data_start = 0;
    check_start = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      busy_start[c] = bus_busy[c];
      data_start += data_columns[c];
      check_start += check_columns[c];
    end
    idle(PERF_WINDOW);
    busy = 0;
    data = -data_start;
    check = -check_start;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      busy += bus_busy[c] - busy_start[c];
      data += data_columns[c];
      check += check_columns[c];
    end
    stop_traffic();
    drain();
    utilization = real'(busy) / real'(PERF_WINDOW * NUM_CHANNELS);
    useful = data + check == 0 ? 0.0 : real'(data) / real'(data + check);
    name = kind == 0 ? "util_seq_read_ecc" : kind == 1 ? "util_random_read_ecc" : "util_mix_2to1_ecc";
    $display("[%0d] %s: %0d data-line and %0d check-byte-line transfers, useful data share %0.3f of the busy bus, %0.3f of all cycles",
             cycle, name, data, check, useful, utilization * useful);
    metric(name, utilization, kind == 0 ? 0.90 : kind == 1 ? 0.65 : 0.55, 1'b1);
  endtask

  `KMC_TOP_TEST("ecc_errors", test_ecc_errors())
  `KMC_TOP_TEST("ecc_rmw_double", test_ecc_rmw_double())
  `KMC_TOP_TEST("dr9", test_dr9())
  `KMC_TOP_TEST("dr10", scrub_race(1'b1))
  `KMC_TOP_TEST("sr1", scrub_race(1'b0))
  `KMC_TOP_TEST("dr11", test_dr11())
  `KMC_TOP_TEST("sr2", test_sr2())
  `KMC_TOP_TEST("sr4", test_sr4())
  `KMC_TOP_TEST("sr5", test_scrub_writes())
  `KMC_TOP_TEST("sr6", test_scrub_rmw())
  `KMC_TOP_TEST("perf_seq_ecc", test_perf_ecc(0))
  `KMC_TOP_TEST("perf_random_ecc", test_perf_ecc(1))
  `KMC_TOP_TEST("perf_mix_ecc", test_perf_ecc(2))
