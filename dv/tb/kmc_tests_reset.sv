  // RESET SETTINGS
  localparam int RESET_WAIT_LIMIT = 60000;
  localparam int RESET_LINES = 512;
  localparam int APB_IDLE = 0;
  localparam int APB_SETUP = 1;
  localparam int APB_ACCESS = 2;
  localparam int APB_DONE = 3;

  // RESET MONITOR
  // Samples are taken at the rising edge, so each one holds the values of the cycle that
  // edge ends. Cycle R below is the first cycle with rst_n high.
  bit     reset_watch;
  bit     reset_was_low;
  int     reset_low_cycles;
  int     reset_apb_state;
  longint reset_released_at;
  longint reset_first_axi_ready;
  longint reset_irq_at;
  bit     reset_axi_accepted;
  int     reset_rounds;
  longint reset_checked;  // responses checked before the first accesses
  bit     reset_apb_write;  // the access in cycle R is a write of UC_ENTRY, not a read of ID
  bit     reset_axi_first;  // every port presents AR, AW and W in cycle R
  longint reset_accepted_at;

  function automatic bit [31:0] reset_apb_expected();
    return reset_apb_write ? 32'h0 : `KMC_ID_VALUE;
  endfunction

  always @(posedge clk) begin
    if (reset_watch) begin
      if (!rst_n) begin
        if (|s_axi_awready || |s_axi_wready || |s_axi_arready || apb_pready)
          tb_error($sformatf("reset cycle %0d: ready high while rst_n is low (aw %b w %b ar %b apb %b)",
                             reset_low_cycles + 1, s_axi_awready, s_axi_wready, s_axi_arready,
                             apb_pready));
        reset_low_cycles++;
        reset_was_low = 1'b1;
        reset_apb_state = APB_IDLE;
        reset_first_axi_ready = -1;
        reset_irq_at = -1;
        reset_axi_accepted = 1'b0;
        reset_accepted_at = -1;
      end else begin
        if (reset_was_low) begin
          reset_was_low = 1'b0;
          reset_released_at = cycle;
          reset_apb_state = APB_SETUP;
          if (phy_dram_reset_n != '0)
            tb_error($sformatf("dram_reset_n %b in the first cycle after a reset of %0d cycles",
                               phy_dram_reset_n, reset_low_cycles));
          reset_low_cycles = 0;
          if (reset_axi_first && (s_axi_arvalid !== '1 || s_axi_awvalid !== '1 || s_axi_wvalid !== '1))
            tb_error($sformatf("cycle R: arvalid %b awvalid %b wvalid %b, every port expected",
                               s_axi_arvalid, s_axi_awvalid, s_axi_wvalid));
        end

        // APB read of ID: setup in R, PREADY low in R + 1, the answer in R + 2
        case (reset_apb_state)
          APB_SETUP: begin
            if (!apb_psel || apb_penable || apb_pwrite != reset_apb_write)
              tb_error($sformatf("cycle R: APB setup phase not presented (psel %b penable %b pwrite %b)",
                                 apb_psel, apb_penable, apb_pwrite));
            reset_apb_state = APB_ACCESS;
          end
          APB_ACCESS: begin
            if (!apb_psel || !apb_penable || apb_pready)
              tb_error($sformatf("cycle R+1: psel %b penable %b pready %b, expected 1 1 0",
                                 apb_psel, apb_penable, apb_pready));
            reset_apb_state = APB_DONE;
          end
          APB_DONE: begin
            // PRDATA of a write is zero
            if (!apb_pready || apb_pslverr || apb_prdata != reset_apb_expected())
              tb_error($sformatf("cycle R+2: pready %b pslverr %b prdata 0x%08x, expected 1 0 0x%08x",
                                 apb_pready, apb_pslverr, apb_prdata, reset_apb_expected()));
            reset_apb_state = APB_IDLE;
          end
          default: ;
        endcase

        // AXI ready before the init_done interrupt. IRQ_STATUS follows STATUS.init_done and irq
        // follows IRQ_STATUS, so two cycles of margin are allowed.
        if (reset_irq_at < 0) begin
          if (irq === 1'b1) begin
            reset_irq_at = cycle;
            if (reset_first_axi_ready >= 0 && reset_first_axi_ready < reset_irq_at - 2)
              tb_error($sformatf("AXI ready at cycle %0d, init_done interrupt at cycle %0d",
                                 reset_first_axi_ready, reset_irq_at));
          end else if ((|s_axi_awready || |s_axi_wready || |s_axi_arready) &&
                       reset_first_axi_ready < 0) begin
            reset_first_axi_ready = cycle;
          end
        end

        // Responses of transactions dropped by the reset
        if (!reset_axi_accepted) begin
          if (|s_axi_bvalid || |s_axi_rvalid)
            tb_error($sformatf("response after reset before any new request (bvalid %b rvalid %b)",
                               s_axi_bvalid, s_axi_rvalid));
          if (|(s_axi_arvalid & s_axi_arready) || |(s_axi_awvalid & s_axi_awready)) begin
            reset_axi_accepted = 1'b1;
            reset_accepted_at = cycle;
          end
        end
      end
    end
  end

  // HELPERS
  function automatic longint commands_of(int kind);
    longint total = 0;
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++) total += command_count[c][kind];
    return total;
  endfunction

  task automatic reset_wait_command(int kind, string what);
    longint seen = commands_of(kind);
    int waited = 0;
    while (commands_of(kind) == seen && waited < RESET_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (commands_of(kind) == seen)
      tb_error($sformatf("%s: no command %0d within %0d cycles", what, kind, RESET_WAIT_LIMIT));
  endtask

  task automatic reset_boot(bit ecc);
    u_fw.defaults(ecc && ECC_PRESENT != 0);
    phy_train_latency = 20;
    pwr_boot();
    reset_watch = 1'b1;
  endtask

  // Lines the reset must lose: written and read back before it
  task automatic reset_seed_lines(longint base);
    void'(queue_write(0, 4, base, 2, 5, BURST_INCR, STRB_FULL));
    void'(queue_write(NUM_PORTS - 1, 5, base + 64, 2, 5, BURST_INCR, STRB_FULL));
    drain();
    queue_read(0, 6, base, 4, 5, BURST_INCR);
    drain();
  endtask

  function automatic int reset_length(int round);
    return round == 0 ? 1 : round == 1 ? 2 : range(3, 20);
  endfunction

  // Every queued APB access has ended and the bus is idle
  task automatic wait_apb_quiet();
    do @(posedge clk);
    while (u_fw.u_apb.requests.size() != 0 || u_fw.u_apb.completed != u_fw.u_apb.issued ||
           apb_psel);
  endtask

  // Testbench, firmware and PHY model state as at power-up, set point 0
  task automatic clear_for_reset(bit ecc);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) flush(p);
    txn_clear();
    u_fw.forget();
    u_fw.defaults(ecc && ECC_PRESENT != 0);
    phy_train_latency = 20;
    timing_active = 0;
    clock_period_ps = u_fw.period_ps(u_fw.timing[0].point);
    phy_tick_ns = real'(clock_period_ps) / 2000.0;
    phy_timing = u_fw.image(0);
    phy_postpone = int'(u_fw.ref0[7:4]);
    phy_fill_zero = u_fw.ecc_enable;
    ->phy_update;
  endtask

  // RESET AND THE FIRST ACCESSES
  // The APB read of ID is queued at the release edge, so it is in its setup phase in cycle R.
  // The AXI read of a lost line and the write are queued during reset, and the masters present
  // them at the first edge that AXI allows after the release.
  task automatic reset_now(longint base, int length, bit ecc, string what);
    bit [31:0] value;
    bit error;
    wait_apb_quiet();
    $display("[%0d] %s: reset of %0d cycles", cycle, what, length);
    rst_n <= 1'b0;
    traffic_stop = 1'b1;

    // Testbench state is cleared after the first reset edge, when the masters have dropped
    // their valids and the PHY models see rst_n low.
    @(posedge clk);
    clear_for_reset(ecc);
    queue_read(0, 1, base, 2, 5, BURST_INCR);
    void'(queue_write(0, 2, base + 64, 2, 5, BURST_INCR, STRB_FULL));
    reset_checked = txn_checked();
    repeat (length - 1) @(posedge clk);

    rst_n <= 1'b1;
    u_fw.u_apb.read(`KMC_REG_ID, value, error);
    if (error || value != `KMC_ID_VALUE)
      tb_error($sformatf("%s: APB read of ID after reset 0x%08x, PSLVERR %0d", what, value, error));
    wait_traffic();
    idle(20);
    if (s_axi_arvalid[0] !== 1'b1 || s_axi_awvalid[0] !== 1'b1)
      tb_error($sformatf("%s: AXI read and write not held before initialization", what));
  endtask

  // Bring-up after the reset, then the reads that show the old contents gone and the new
  // write in place, and a short load on every port.
  task automatic reset_finish(longint base, string what);
    traffic_t t;
    start_firmware();
    if (reset_irq_at < 0) tb_error($sformatf("%s: init_done interrupt not seen by the monitor", what));
    drain();
    if (txn_checked() < reset_checked + 2)
      tb_error($sformatf("%s: the accesses of the first cycle were not answered", what));
    queue_read(NUM_PORTS - 1, 3, base + 64, 2, 5, BURST_INCR);
    queue_read(NUM_PORTS - 1, 3, base, 2, 5, BURST_INCR);
    drain();
    t = traffic(base, RESET_LINES, 50);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 60, 6);
    wait_traffic();
    drain();
    reset_rounds++;
  endtask

  // RESET IN MID-TRAFFIC
  // Random traffic over a small region, so queued writes and forwards hit the lines read after
  // the reset. The full build alternates ECC off and on from one reset to the next.
  task automatic test_reset_traffic();
    traffic_t t;
    longint base = 64'h1A00_0000;
    bit ecc = 1'b0;
    reset_boot(ecc);
    /* verilator unroll_disable */
    for (int round = 0; round < 5; round++) begin
      reset_seed_lines(base);
      t = traffic(base, RESET_LINES, 50);
      set_knobs(range(60, 100), range(50, 100), range(50, 100));
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 8);
      idle(range(300, 3000));
      set_knobs(100, 100, 100);
      ecc = !ecc;
      reset_now(base, reset_length(round), ecc, $sformatf("traffic round %0d", round));
      reset_finish(base, $sformatf("traffic round %0d", round));
    end
  endtask

  // RESET IN MID-SWITCH
  // One reset in each part of the switch: pre routine, SLEEP, FREQ, and after the swap while
  // the clock runs at the new point.
  task automatic test_reset_switch();
    traffic_t t;
    longint base = 64'h1B00_0000;
    int raises;
    int acks;
    string phase;
    reset_boot(1'b0);
    phy_freq_latency = 120;
    ->phy_update;
    t = traffic(base, RESET_LINES, 50);
    /* verilator unroll_disable */
    for (int round = 0; round < 4; round++) begin
      reset_seed_lines(base);
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
      idle(range(300, 1500));
      sync_points();
      raises = freq_raises;
      acks = freq_acks;
      u_fw.start_switch();
      case (round)
        0: begin
          phase = "pre routine";
          reset_wait_command(`KMC_CMD_MRW, phase);
        end
        1: begin
          phase = "SLEEP";
          reset_wait_command(`KMC_CMD_SRE, phase);
        end
        2: begin
          phase = "FREQ";
          while (freq_raises == raises) @(posedge clk);
          idle(range(1, phy_freq_latency - 10));
        end
        default: begin
          phase = "after the swap";
          while (freq_acks < acks + NUM_CHANNELS) @(posedge clk);
          idle(range(1, 40));
        end
      endcase
      reset_now(base, reset_length(round), 1'b0, $sformatf("switch, %s", phase));
      phy_freq_latency = 120;
      ->phy_update;
      reset_finish(base, $sformatf("switch, %s", phase));
    end
  endtask

  // RESET DURING TRAINING
  // A periodic job before its TRAIN step, a periodic TRAIN step waiting for its acknowledge,
  // and the TRAIN step of the init routine.
  task automatic test_reset_train();
    traffic_t t;
    longint base = 64'h1C00_0000;
    longint trains;
    string phase;
    reset_boot(1'b0);
    t = traffic(base, RESET_LINES, 50);
    /* verilator unroll_disable */
    for (int round = 0; round < 4; round++) begin
      int channel = round % NUM_CHANNELS;
      reset_seed_lines(base);
      phy_train_latency = 400;
      ->phy_update;
      if (round < 3) begin
        /* verilator unroll_disable */
        for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
        idle(range(300, 1500));
        trains = periodic_trains;
        phy_training_request[channel] = 1'b1;
        ->phy_update;
        if (round == 0) begin
          phase = "periodic job before TRAIN";
          while (phy_train_phy_req[channel] !== 1'b1) @(posedge clk);
          idle(range(1, 6));
        end else begin
          phase = "periodic TRAIN step";
          while (periodic_trains == trains) @(posedge clk);
          idle(range(1, 350));
          if (phy_train_req[channel] !== 1'b1) tb_error($sformatf("%s: step already acknowledged", phase));
        end
        reset_now(base, reset_length(round), 1'b0, phase);
        reset_finish(base, phase);
      end else begin
        // Init routine held in its TRAIN step, with the first accesses queued as usual
        phase = "init TRAIN step";
        reset_now(base, reset_length(round), 1'b0, "before the init of this round");
        phy_train_latency = 400;
        ->phy_update;
        u_fw.configure();
        u_fw.write_reg(`KMC_REG_CTRL, 32'h1);
        u_fw.init_started = 1'b1;
        while (phy_train_req[0] !== 1'b1) @(posedge clk);
        idle(range(1, 350));
        if (phy_train_req[0] !== 1'b1) tb_error($sformatf("%s: step already acknowledged", phase));
        reset_now(base, range(3, 20), 1'b0, phase);
        reset_finish(base, phase);
      end
    end
  endtask

  // RESET IN SELF-REFRESH
  // Every rank in software self-refresh, a rank just past SRE under idle self-refresh, and a
  // rank leaving self-refresh for a read (inside tXSR).
  task automatic test_reset_sr();
    traffic_t t;
    longint base = 64'h1D00_0000;
    string phase;
    reset_boot(1'b0);
    t = traffic(base, RESET_LINES, 50);
    /* verilator unroll_disable */
    for (int round = 0; round < 3; round++) begin
      reset_seed_lines(base);
      /* verilator unroll_disable */
      for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 200, 6);
      wait_traffic();
      drain();
      case (round)
        0: begin
          phase = "software self-refresh";
          set_power(40, 60000, 1'b0, 1'b0, 1'b1);
          wait_every_rank(RANK_SELF_REFRESH, phase);
          idle(range(1, 2000));
        end
        1: begin
          phase = "just after SRE";
          set_power(40, 100, 1'b0, 1'b1, 1'b0);
          wait_rank(0, 0, RANK_SELF_REFRESH, phase);
          idle(range(0, 3));
        end
        default: begin
          phase = "SRX in progress";
          set_power(40, 60000, 1'b0, 1'b0, 1'b1);
          wait_every_rank(RANK_SELF_REFRESH, phase);
          idle(range(100, 500));
          queue_read(0, 7, base, 2, 5, BURST_INCR);
          reset_wait_command(`KMC_CMD_SRX, phase);
          idle(range(0, 2));
        end
      endcase
      reset_now(base, reset_length(round), 1'b0, phase);
      reset_finish(base, phase);
    end
  endtask

  // Every test must have gone through its resets
  task automatic reset_done(int expected);
    if (reset_rounds != expected)
      tb_error($sformatf("%0d reset rounds finished, %0d expected", reset_rounds, expected));
    reset_watch = 1'b0;
  endtask

  // FIRST-CYCLE ACCESSES AFTER EVERY RESET POINT
  localparam int POINT_IDLE = 0;
  localparam int POINT_TRAFFIC = 1;
  localparam int POINT_SWITCH_PRE = 2;
  localparam int POINT_SWITCH_FREQ = 3;
  localparam int POINT_TRAIN = 4;
  localparam int POINT_SELF_REFRESH = 5;
  localparam int POINTS = 6;
  localparam int FIRST_LOAD = 40;  // requests per port after each reset
  localparam bit [31:0] UC_ENTRY_MASK = 32'h3F3F_3F3F;

  longint first_read_line[NUM_PORTS];
  longint first_write_line[NUM_PORTS];
  int     first_write_handle[NUM_PORTS];
  longint first_checked_total;

  function automatic string point_name(int point);
    case (point)
      POINT_IDLE: return "idle";
      POINT_TRAFFIC: return "mid-traffic";
      POINT_SWITCH_PRE: return "switch pre routine";
      POINT_SWITCH_FREQ: return "switch freq_req outstanding";
      POINT_TRAIN: return "periodic TRAIN step outstanding";
      default: return "self-refresh";
    endcase
  endfunction

  // Two lines per port on rows of their own, so the first accesses never meet
  function automatic void first_pick_lines();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_read_line[p] = line_at(range(0, NUM_CHANNELS - 1), range(0, 1), range(0, 15), 200 + 2 * p,
                                   range(0, 27));
      first_write_line[p] = line_at(range(0, NUM_CHANNELS - 1), range(0, 1), range(0, 15),
                                    201 + 2 * p, range(0, 27));
      if (decerr_of(first_read_line[p]) || decerr_of(first_write_line[p]))
        tb_error($sformatf("port %0d: first-cycle lines 0x%0x 0x%0x outside the map", p,
                           first_read_line[p], first_write_line[p]));
    end
  endfunction

  // Both lines of every port written and read back, so the reset has contents to lose
  task automatic first_seed_lines();
    first_pick_lines();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      void'(queue_write(p, 4, first_read_line[p], 2, 5, BURST_INCR, STRB_FULL));
      void'(queue_write(p, 4, first_write_line[p], 2, 5, BURST_INCR, STRB_FULL));
    end
    drain();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      queue_read(p, 5, first_read_line[p], 2, 5, BURST_INCR);
      queue_read(p, 5, first_write_line[p], 2, 5, BURST_INCR);
    end
    drain();
  endtask

  // RESET WITH ACCESSES AT THE RELEASE
  // Testbench state is cleared at the falling edge inside the first reset cycle, so a reset of
  // one cycle still has its requests queued before the edge that ends it. At that edge the
  // masters raise AR, AW and W on every port and the APB driver starts its access, so all of
  // them are sampled with the first rst_n high (cycle R).
  task automatic first_reset(int length, bit ecc, bit apb_write, string what);
    bit [31:0] value;
    bit [31:0] entry;
    bit error;
    wait_apb_quiet();
    $display("[%0d] %s: reset of %0d cycles, APB %s in the first cycle", cycle, what, length,
             apb_write ? "write" : "read");
    rst_n <= 1'b0;
    traffic_stop = 1'b1;

    @(negedge clk);
    clear_for_reset(ecc);
    set_knobs(100, 100, 100);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      queue_read(p, 1, first_read_line[p], 2, 5, BURST_INCR);
      first_write_handle[p] = queue_write(p, 2, first_write_line[p], 2, 5, BURST_INCR, STRB_FULL);
    end
    reset_checked = txn_checked();
    reset_apb_write = apb_write;
    reset_axi_first = 1'b1;
    repeat (length - 1) @(negedge clk);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) present_at_release[p] = 1'b1;

    @(posedge clk);
    rst_n <= 1'b1;
    if (apb_write) begin
      entry = txn_rand() & UC_ENTRY_MASK;
      u_fw.u_apb.write(`KMC_REG_UC_ENTRY, entry, error);
      if (error) tb_error($sformatf("%s: APB write of UC_ENTRY in cycle R ended with PSLVERR", what));
      u_fw.u_apb.read(`KMC_REG_UC_ENTRY, value, error);
      if (error || value != entry)
        tb_error($sformatf("%s: UC_ENTRY written in cycle R reads 0x%08x, expected 0x%08x", what,
                           value, entry));
    end else begin
      u_fw.u_apb.read(`KMC_REG_ID, value, error);
      if (error || value != `KMC_ID_VALUE)
        tb_error($sformatf("%s: APB read of ID in cycle R 0x%08x, PSLVERR %0d", what, value, error));
    end
    reset_axi_first = 1'b0;
    wait_traffic();
    idle(20);
    if (s_axi_arvalid !== '1 || s_axi_awvalid !== '1 || s_axi_wvalid !== '1)
      tb_error($sformatf("%s: first-cycle requests not held (arvalid %b awvalid %b wvalid %b)",
                         what, s_axi_arvalid, s_axi_awvalid, s_axi_wvalid));
  endtask

  // STATUS is read back to back from the release until it shows init_done, alongside the
  // firmware, so the reset checker can hold every AXI ready against a read that still shows
  // initialization running.
  longint first_status_done_at;
  int     first_status_reads;
  bit     first_polling;

  task automatic first_poll_status();
    bit [31:0] value;
    bit error;
    first_polling = 1'b1;
    first_status_done_at = -1;
    first_status_reads = 0;
    while (first_status_done_at < 0 && first_status_reads < 20000) begin
      u_fw.u_apb.read(`KMC_REG_STATUS, value, error);
      first_status_reads++;
      if (error) tb_error("STATUS read ended with PSLVERR");
      if (value[0]) first_status_done_at = cycle;
    end
    first_polling = 1'b0;
  endtask

  // Bring-up, then every held request must complete. The first-cycle reads hit lines written
  // before the reset, so the model expects the fill of a lost line, and the first-cycle writes
  // are read back from another port.
  task automatic first_finish(string what);
    traffic_t t;
    longint released;
    longint responses;
    released = reset_released_at;
    fork
      first_poll_status();
    join_none
    start_firmware();
    while (first_polling) @(posedge clk);
    if (first_status_done_at < 0) tb_error($sformatf("%s: STATUS never showed init_done", what));
    if (reset_irq_at < 0) tb_error($sformatf("%s: init_done interrupt not seen by the monitor", what));
    drain();
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++)
      if (!txn_write_done(first_write_handle[p]))
        tb_error($sformatf("%s: port %0d first-cycle write has no B", what, p));
    responses = txn_checked() - reset_checked;
    if (responses != 3 * NUM_PORTS)
      tb_error($sformatf("%s: %0d responses to the first-cycle requests, expected %0d", what,
                         responses, 3 * NUM_PORTS));
    $display("[%0d] %s: released at %0d, init_done in STATUS by %0d (%0d reads), interrupt at %0d, first AXI accept at %0d, %0d responses checked",
             cycle, what, released, first_status_done_at, first_status_reads, reset_irq_at,
             reset_accepted_at, responses);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      queue_read((p + 1) % NUM_PORTS, 3, first_write_line[p], 2, 5, BURST_INCR);
      queue_read((p + 1) % NUM_PORTS, 3, first_read_line[p], 2, 5, BURST_INCR);
    end
    drain();
    t = traffic(first_write_line[0] & ~longint'(16'hFFFF), 256, 50);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, FIRST_LOAD, 6);
    wait_traffic();
    drain();
    first_checked_total += txn_checked() - reset_checked;
    reset_rounds++;
  endtask

  // One reset at every point in turn. ECC is on in the full build for the segments after the
  // idle and the freq_req resets, so traffic and training run under both modes.
  task automatic test_reset_first();
    traffic_t t;
    longint raises;
    longint trains;
    int waited;
    int channel;
    int releases_before;
    int apb_before;
    int ar_before;
    int aw_before;
    int w_before;
    string what;
    reset_boot(1'b0);
    phy_freq_latency = 120;
    ->phy_update;
    releases_before = int'(reset_releases);
    apb_before = int'(reset_first_apb);
    ar_before = int'(reset_first_ar);
    aw_before = int'(reset_first_aw);
    w_before = int'(reset_first_w);
    /* verilator unroll_disable */
    for (int point = 0; point < POINTS; point++) begin
      what = point_name(point);
      first_seed_lines();
      t = traffic(first_read_line[0] & ~longint'(16'hFFFF), RESET_LINES, 50);
      case (point)
        POINT_IDLE: idle(range(20, 400));
        POINT_TRAFFIC: begin
          set_knobs(range(60, 100), range(50, 100), range(50, 100));
          /* verilator unroll_disable */
          for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 8);
          idle(range(300, 1500));
        end
        POINT_SWITCH_PRE, POINT_SWITCH_FREQ: begin
          sync_points();
          /* verilator unroll_disable */
          for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
          idle(range(200, 800));
          raises = freq_raises;
          u_fw.start_switch();
          if (point == POINT_SWITCH_PRE) begin
            reset_wait_command(`KMC_CMD_MRW, what);
          end else begin
            waited = 0;
            while (freq_raises == raises && waited < RESET_WAIT_LIMIT) begin
              @(posedge clk);
              waited++;
            end
            if (freq_raises == raises) tb_error($sformatf("%s: no freq_req", what));
            idle(range(1, phy_freq_latency - 10));
            if (phy_freq_req[0] !== 1'b1) tb_error($sformatf("%s: freq_req already acknowledged", what));
          end
        end
        POINT_TRAIN: begin
          channel = NUM_CHANNELS - 1;
          /* verilator unroll_disable */
          for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, -1, 6);
          idle(range(200, 800));
          phy_train_latency = 400;
          trains = periodic_trains;
          phy_training_request[channel] = 1'b1;
          ->phy_update;
          waited = 0;
          while (periodic_trains == trains && waited < RESET_WAIT_LIMIT) begin
            @(posedge clk);
            waited++;
          end
          idle(range(1, 350));
          if (phy_train_req[channel] !== 1'b1)
            tb_error($sformatf("%s: no training step outstanding on channel %0d", what, channel));
        end
        default: begin
          set_power(40, 60000, 1'b0, 1'b0, 1'b1);
          wait_every_rank(RANK_SELF_REFRESH, what);
          idle(range(1, 500));
        end
      endcase
      first_reset(reset_length(point), point == POINT_IDLE || point == POINT_SWITCH_FREQ,
                  point[0], what);
      phy_freq_latency = 120;
      ->phy_update;
      first_finish(what);
    end

    if (int'(reset_releases) - releases_before != POINTS || int'(reset_first_apb) - apb_before != POINTS ||
        int'(reset_first_ar) - ar_before != POINTS || int'(reset_first_aw) - aw_before != POINTS ||
        int'(reset_first_w) - w_before != POINTS)
      tb_error($sformatf("port checker saw %0d releases, with APB %0d, AR %0d, AW %0d, W %0d in cycle R, expected %0d each",
                         int'(reset_releases) - releases_before, int'(reset_first_apb) - apb_before,
                         int'(reset_first_ar) - ar_before, int'(reset_first_aw) - aw_before,
                         int'(reset_first_w) - w_before, POINTS));
    $display("[%0d] first-cycle resets: %0d points, %0d responses checked after them", cycle,
             POINTS, first_checked_total);
  endtask

  `KMC_TOP_TEST("reset_traffic", begin test_reset_traffic(); reset_done(5); end)
  `KMC_TOP_TEST("reset_switch", begin test_reset_switch(); reset_done(4); end)
  `KMC_TOP_TEST("reset_train", begin test_reset_train(); reset_done(4); end)
  `KMC_TOP_TEST("reset_sr", begin test_reset_sr(); reset_done(3); end)
  `KMC_TOP_TEST("reset_first", begin test_reset_first(); reset_done(6); end)
