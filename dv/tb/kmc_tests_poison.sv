  // READ FORWARDED FROM A POISONED WRITE
  // Each line gets a double-bit error in one word, then a write of every byte
  // but one of that word. Its read-modify-write read finds the word
  // uncorrectable, so the word is poisoned and the entry holds every byte once
  // the merge is done. A read sent as soon as B arrives meets the entry while
  // reads of other rows keep the scheduler off writes, so it can be forwarded.
  // A read that reaches the command queue after the write was picked reads the
  // DRAM instead. Both must return SLVERR on the poisoned beat only, and they
  // differ in what they count and log. A few more lines get a full write of
  // the poisoned beat between B and the read, which must clear the poison
  // whether it merges or takes its own entry.
  localparam int POISON_ROUNDS = 4;
  localparam int POISON_LINES = 12;  // per round, below the write high watermark
  localparam int POISON_OVERWRITES = 4;  // per round, after the poisoned lines
  localparam int POISON_FIRST_ROW = ROW_COLD + 1000;
  localparam bit [11:0] REG_CNT_ECC_POISON = 12'h400 + 12'(4 * 16);
  localparam bit [31:0] ERR_INFO_CLEAR = 32'hC000_0000;
  localparam int ERR_KIND_RMW = 1;

  // Poisoned forwards as the bound cover module of kmc_dp sees them
  longint poison_forward_cycles[NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_poison_forward
    wire forward_return =
        u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_queues.u_dp.u_kmc_dp_cover.fwd_return;
    wire forward_poison =
        u_dut.u_build.u_top.u_channels.g_channel[c].u_channel.u_queues.u_dp.u_kmc_dp_cover.fwd_poison;
    always @(posedge clk) if (rst_n && forward_return && forward_poison) poison_forward_cycles[c]++;
  end

  task automatic check_log(longint line, int word, bit overflow_expected, string what);
    int channel, rank, bank, row, lcol;
    bit [31:0] info;
    bit [31:0] addr;
    bit [31:0] addr_expected;
    void'(txn_decode(line, channel, rank, bank, row, lcol));
    u_fw.read_reg(`KMC_REG_ECC_ERR_INFO, info);
    u_fw.read_reg(`KMC_REG_ECC_ERR_ADDR, addr);
    addr_expected = 32'((rank << 27) | (bank << 23) | (row << 5) | lcol);
    if (!info[31] || int'(info[9:8]) != ERR_KIND_RMW || int'(info[6:4]) != word ||
        int'(info[1:0]) != channel || info[30] != overflow_expected)
      tb_error($sformatf("%s: ECC_ERR_INFO 0x%08x, expected valid, kind 1, word %0d, channel %0d, overflow %0d",
                         what, info, word, channel, overflow_expected));
    if (addr != addr_expected)
      tb_error($sformatf("%s: ECC_ERR_ADDR 0x%08x, expected 0x%08x", what, addr, addr_expected));
  endtask

  // TOP_FORWARD_POISON
  task automatic test_forward_poison();
    traffic_t background;
    int forwarded;
    int from_dram;
    int tried;
    int overwrites_forwarded;
    ecc_boot();
    u_fw.set_sched(28, 20, 0, 400, 0);
    ecc_track = 1'b1;
    forwarded = 0;
    from_dram = 0;
    tried = 0;
    overwrites_forwarded = 0;
    background = line_traffic(line_at(0, 0, 0, ROW_FAR, 0), 8192, 100);

    /* verilator unroll_disable */
    for (int round = 0; round < POISON_ROUNDS; round++) begin
      longint lines[$];
      int words[$];
      bit [31:0] poison_before, poison_after;
      bit [31:0] uncorr_before, uncorr_after, corr_unused;

      // Errors go in while no transaction is open
      ecc_quiet();
      /* verilator unroll_disable */
      for (int i = 0; i < POISON_LINES + POISON_OVERWRITES; i++) begin
        longint line;
        int hole;
        bit done;
        line = line_at(i % NUM_CHANNELS, range(0, 1), range(0, 15),
                       POISON_FIRST_ROW + (POISON_LINES + POISON_OVERWRITES) * round + i, random_data_col());
        hole = range(0, 63);
        inject(line, hole / 8, FLIP_DATA2, 1'b1, done);
        if (!done) begin
          tb_error($sformatf("injection into line 0x%010x refused", line));
          continue;
        end
        lines.push_back(line);
        words.push_back(hole);
      end
      u_fw.read_reg(REG_CNT_ECC_POISON, poison_before);
      /* verilator unroll_disable */
      for (int p = 1; p < NUM_PORTS; p++) start_traffic(p, background, -1, 8);
      idle(200);

      /* verilator unroll_disable */
      foreach (lines[i]) begin
        longint key;
        longint poison_seen[NUM_CHANNELS];
        int channel;
        int word;
        int h;
        int waited;
        bit poisoned;
        bit from_queue;
        bit [31:0] irq_status;
        string what;
        key = key_of(lines[i]);
        channel = channel_of(lines[i]);
        word = words[i] / 8;
        poisoned = i < POISON_LINES;
        what = $sformatf("line 0x%010x word %0d", lines[i], word);
        u_fw.write_reg(`KMC_REG_ECC_ERR_INFO, ERR_INFO_CLEAR);
        read_counters(corr_unused, uncorr_before);

        // Partial write over the error, then the read at its B
        h = queue_write(0, 1, lines[i], 2, 5, BURST_INCR, STRB_HOLE + words[i]);
        wait_write(h, "write over a double-bit error");
        if (!track_aw.exists(key) || !track_last_rd.exists(key) || track_last_rd[key] < track_aw[key])
          tb_error($sformatf("%s: no read-modify-write RD between AW and B", what));
        if (!poisoned) begin
          h = queue_write(0, 1, lines[i] + longint'(words[i] & 32), 1, 5, BURST_INCR, STRB_FULL);
          wait_write(h, "full write of a poisoned beat");
        end
        poison_seen = poison_forward_cycles;
        queue_read(0, 2, lines[i], 2, 5, BURST_INCR);
        u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORRECTED));
        wait_port_idle(0, WAIT_LIMIT, "read of a poisoned line", waited);
        idle(4);

        // No RD of the line after AR means the read was answered from the queue
        from_queue = track_ar.exists(key) && track_last_rd[key] < track_ar[key];
        if (!poisoned) overwrites_forwarded += int'(from_queue);
        else if (from_queue) forwarded++;
        else from_dram++;
        tried += int'(poisoned);
        if (poisoned && from_queue && poison_forward_cycles[channel] == poison_seen[channel])
          tb_error($sformatf("%s: read served without an RD, but kmc_dp returned no poisoned forward", what));
        if ((!poisoned || !from_queue) && poison_forward_cycles[channel] != poison_seen[channel])
          tb_error($sformatf("%s: kmc_dp returned a poisoned forward for a read %s", what,
                             poisoned ? "that issued an RD" : "after a full overwrite"));

        // A forwarded beat is not decoded, so only a DRAM read of poison counts and logs again
        read_counters(corr_unused, uncorr_after);
        check_counter_delta({what, " CNT_ECC_UNCORR"}, uncorr_before, uncorr_after,
                            poisoned && !from_queue ? 2 : 1);
        check_log(lines[i], word, poisoned && !from_queue, what);
        u_fw.read_reg(`KMC_REG_IRQ_STATUS, irq_status);
        if (irq_status[IRQ_ECC_UNCORRECTED] != (poisoned && !from_queue))
          tb_error($sformatf("%s: IRQ_STATUS 0x%08x after a read %s%s", what, irq_status,
                             from_queue ? "forwarded from the queue" : "from the DRAM",
                             poisoned ? "" : " of an overwritten word"));
        u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORRECTED));
      end

      // Every poisoned line reaches the DRAM and reads back uncorrectable. An
      // overwritten line is written poisoned only if its full write took an
      // entry of its own.
      ecc_quiet();
      u_fw.read_reg(REG_CNT_ECC_POISON, poison_after);
      if (poison_after - poison_before < 32'(POISON_LINES) ||
          poison_after - poison_before > 32'(lines.size()))
        tb_error($sformatf("CNT_ECC_POISON advanced by %0d, expected %0d to %0d", poison_after - poison_before,
                           POISON_LINES, lines.size()));
      read_counters(corr_unused, uncorr_before);
      foreach (lines[i]) queue_read(1, 3, lines[i], 2, 5, BURST_INCR);
      drain();
      idle(10);
      read_counters(corr_unused, uncorr_after);
      check_counter_delta("CNT_ECC_UNCORR after the DRAM reads", uncorr_before, uncorr_after, POISON_LINES);
      u_fw.write_reg(`KMC_REG_ECC_ERR_INFO, ERR_INFO_CLEAR);
      u_fw.write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORRECTED));
      $display("[%0d] round %0d: %0d of %0d reads forwarded so far", cycle, round, forwarded, tried);
    end

    $display("[%0d] FORWARD_POISON %0d reads forwarded from a poisoned write, %0d from the DRAM, poisoned forward cycles %0d",
             cycle, forwarded, from_dram, poison_forward_cycles.sum());
    $display("[%0d] FORWARD_POISON %0d of %0d reads after a full overwrite answered from the queue", cycle,
             overwrites_forwarded, POISON_ROUNDS * POISON_OVERWRITES);
    if (forwarded == 0) tb_error("no read was forwarded from a poisoned write");
  endtask

  `KMC_TOP_TEST("forward_poison", test_forward_poison())
