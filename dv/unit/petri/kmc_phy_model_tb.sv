`include "kmc_defs.vh"

module kmc_phy_model_tb;

  localparam int WL = 6;
  localparam int RL = 6;
  localparam int TRAIN_LATENCY = 7;
  localparam int FREQ_LATENCY = 9;
  localparam int READY_DELAY = 5;
  localparam logic [17:0] ROW = 18'h00123;

  typedef struct packed {
    logic        valid;
    logic [3:0]  kind;
    logic        rank;
    logic [3:0]  bank;
    logic [17:0] row;
    logic [4:0]  col;
    logic [7:0]  mra;
    logic [7:0]  mrd;
  } slot_t;

  localparam slot_t NONE = '0;

  logic         clk = 1'b0;
  logic         rst_n;
  logic [  1:0] cmd_valid;
  logic [  7:0] cmd_type;
  logic [  1:0] cmd_rank;
  logic [  7:0] cmd_bank;
  logic [ 35:0] cmd_row;
  logic [  9:0] cmd_col;
  logic [ 15:0] cmd_mra;
  logic [ 15:0] cmd_mrd;
  logic         wr_valid;
  logic [255:0] wr_data;
  logic [ 31:0] wr_mask;
  logic         rd_valid;
  logic [255:0] rd_data;
  logic         train_req;
  logic [  3:0] train_step;
  logic         train_ack;
  logic         train_phy_req;
  logic         freq_req;
  logic [  1:0] freq_point;
  logic         freq_ack;
  logic         dram_reset_n;
  logic         ready;
  logic [511:0] timing;

  always #5 clk = ~clk;

  kmc_phy_model #(
      .CHANNEL(0)
  ) phy (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_type     (cmd_type),
      .cmd_rank     (cmd_rank),
      .cmd_bank     (cmd_bank),
      .cmd_row      (cmd_row),
      .cmd_col      (cmd_col),
      .cmd_mra      (cmd_mra),
      .cmd_mrd      (cmd_mrd),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_mask      (wr_mask),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .train_req    (train_req),
      .train_step   (train_step),
      .train_ack    (train_ack),
      .train_phy_req(train_phy_req),
      .freq_req     (freq_req),
      .freq_point   (freq_point),
      .freq_ack     (freq_ack),
      .dram_reset_n (dram_reset_n),
      .ready        (ready)
  );

  kmc_protocol_chk #(
      .FATAL(1'b0)
  ) protocol (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_type    (cmd_type),
      .cmd_rank    (cmd_rank),
      .cmd_bank    (cmd_bank),
      .dram_reset_n(dram_reset_n),
      .timing      (timing)
  );

  // CHECK BOOKKEEPING
  int checks = 0;
  int failures = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic bit contains(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  // TIMING SET
  function automatic logic [511:0] timing_set(input int refi_pb);
    logic [511:0] t;
    t = '0;
    t[`KMC_T_RCD] = 9;
    t[`KMC_T_RPPB] = 10;
    t[`KMC_T_RPAB] = 12;
    t[`KMC_T_RAS] = 20;
    t[`KMC_T_RC] = 34;
    t[`KMC_T_RRD] = 4;
    t[`KMC_T_FAW] = 24;
    t[`KMC_T_RTP] = 7;
    t[`KMC_T_CCDS] = 4;
    t[`KMC_T_CCDL] = 8;
    t[`KMC_T_WTRS] = 6;
    t[`KMC_T_WTRL] = 10;
    t[`KMC_T_WR] = 15;
    t[`KMC_T_RTW] = 6;
    t[`KMC_T_CCDR] = 6;
    t[`KMC_T_MRD] = 8;
    t[`KMC_T_MRW] = 10;
    t[`KMC_T_MRR] = 6;
    t[`KMC_T_XP] = 6;
    t[`KMC_T_CKE] = 4;
    t[`KMC_T_RFCAB] = 100;
    t[`KMC_T_RFCPB] = 50;
    t[`KMC_T_XSR] = 110;
    t[`KMC_T_SR] = 30;
    t[`KMC_T_PBR2PBR] = 20;
    t[`KMC_T_PBR2ACT] = 8;
    t[`KMC_T_WL] = WL;
    t[`KMC_T_RL] = RL;
    t[`KMC_T_REFI] = 16'd2000;
    t[`KMC_T_REFIPB] = refi_pb[15:0];
    t[`KMC_T_REFIP2B] = 16'd2000;
    t[`KMC_T_REFGRAN] = `KMC_REFGRAN_PB;
    return t;
  endfunction

  // STIMULUS
  typedef struct {
    longint due;
    logic [255:0] data;
    logic [31:0] mask;
  } beat_t;

  typedef struct {
    longint due;
    logic [511:0] line;
  } expected_read_t;

  longint now = 0;  // cycle index at the sampling edge
  beat_t write_beats[$];
  expected_read_t expected_reads[$];
  logic [511:0] shadow[logic [27:0]];
  logic [17:0] open_row[2][16];
  bit drop_next_write;
  int reads_checked = 0;

  always @(posedge clk) now <= now + 1;

  function automatic slot_t command(input logic [3:0] kind, input int rank = 0, input int bank = 0,
                                    input int col = 0);
    slot_t s;
    s = NONE;
    s.valid = 1'b1;
    s.kind = kind;
    s.rank = rank[0];
    s.bank = bank[3:0];
    s.row = ROW + 18'(bank);
    s.col = col[4:0];
    return s;
  endfunction

  function automatic slot_t mode_register(input logic [3:0] kind, input int rank, input int mra,
                                          input int mrd);
    slot_t s;
    s = command(kind, rank);
    s.mra = mra[7:0];
    s.mrd = mrd[7:0];
    return s;
  endfunction

  function automatic logic [27:0] key_of(input slot_t s);
    return {s.rank, s.bank, open_row[s.rank][s.bank], s.col};
  endfunction

  function automatic logic [511:0] model_line(input logic [27:0] key);
    return shadow.exists(key) ? shadow[key] :
        phy.line_pattern(int'(key[27]), int'(key[26:23]), int'(key[22:5]), int'(key[4:0]));
  endfunction

  // The testbench keeps its own copy of the memory to predict read data.
  function automatic void expect_command(input slot_t s, input longint cycle, input int slot);
    logic [27:0] key;
    logic [511:0] line, data;
    if (!s.valid) return;
    key = key_of(s);
    case (s.kind)
      `KMC_CMD_ACT: open_row[s.rank][s.bank] = s.row;
      `KMC_CMD_WR: begin
        data = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
        line = model_line(key);
        for (int beat = 0; beat < 2; beat++) begin
          logic [31:0] mask;
          mask = $urandom;
          for (int b = 0; b < 32; b++) if (!mask[b]) line[beat*256+b*8+:8] = data[beat*256+b*8+:8];
          if (!(drop_next_write && beat == 1))
            write_beats.push_back('{cycle + WL + beat, data[beat*256+:256], mask});
        end
        if (!drop_next_write) shadow[key] = line;
        drop_next_write = 1'b0;
      end
      `KMC_CMD_RD: expected_reads.push_back('{cycle + RL, model_line(key)});
      `KMC_CMD_MRR:
      expected_reads.push_back('{cycle + RL, {504'h0, phy.mode_register[s.rank][s.mra]}});
      default: ;
    endcase
    check(slot == 1 || s.kind != `KMC_CMD_RD, "testbench placed a RD in slot 0");
  endfunction

  // One put is one cycle of the PHY command bus, sampled at the next edge. A single driver
  // process issues the queued cycles, so its code exists once however often put is called.
  typedef struct packed {
    slot_t slot0;
    slot_t slot1;
  } cycle_t;

  cycle_t script[$];
  int unsigned queued = 0;
  int unsigned issued = 0;
  bit release_reset = 1'b0;
  bit stray_write = 1'b0;

  task automatic put(input slot_t slot0, input slot_t slot1 = NONE);
    int unsigned ticket;
    script.push_back('{slot0, slot1});
    queued++;
    ticket = queued;
    wait (issued >= ticket);
  endtask

  always @(posedge clk) begin : driver
    cycle_t step;
    longint cycle;
    step = '{NONE, NONE};
    if (script.size() != 0) step = script.pop_front();
    cycle = now + 1;
    cmd_valid <= {step.slot1.valid, step.slot0.valid};
    cmd_type  <= {step.slot1.kind, step.slot0.kind};
    cmd_rank  <= {step.slot1.rank, step.slot0.rank};
    cmd_bank  <= {step.slot1.bank, step.slot0.bank};
    cmd_row   <= {step.slot1.row, step.slot0.row};
    cmd_col   <= {step.slot1.col, step.slot0.col};
    cmd_mra   <= {step.slot1.mra, step.slot0.mra};
    cmd_mrd   <= {step.slot1.mrd, step.slot0.mrd};
    expect_command(step.slot0, cycle, 0);
    expect_command(step.slot1, cycle, 1);
    wr_valid <= stray_write;
    wr_data  <= '0;
    wr_mask  <= '1;
    stray_write = 1'b0;
    if (write_beats.size() != 0 && write_beats[0].due == cycle) begin
      wr_valid <= 1'b1;
      wr_data  <= write_beats[0].data;
      wr_mask  <= write_beats[0].mask;
      void'(write_beats.pop_front());
    end
    if (release_reset) begin
      rst_n <= 1'b1;
      dram_reset_n <= 1'b1;
      release_reset = 1'b0;
    end
    issued = issued + ((queued > issued) ? 1 : 0);
  end

  task automatic idle(input int cycles);
    repeat (cycles) put(NONE);
  endtask

  // READ DATA MONITOR
  int beat_index = 0;
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rd_valid === 1'b1) begin
      if (expected_reads.size() == 0) begin
        check(1'b0, $sformatf("read data at cycle %0d with no read outstanding", now));
      end else begin
        check(rd_data === expected_reads[0].line[beat_index*256+:256], $sformatf(
              "read beat %0d at cycle %0d: got %h expected %h",
              beat_index,
              now,
              rd_data,
              expected_reads[0].line[beat_index*256+:256]
              ));
        check(now == expected_reads[0].due + beat_index, $sformatf(
              "read beat %0d at cycle %0d, due at %0d",
              beat_index,
              now,
              expected_reads[0].due + beat_index
              ));
        if (beat_index == 1) begin
          void'(expected_reads.pop_front());
          reads_checked++;
        end
        beat_index = 1 - beat_index;
      end
    end
  end

  // EXPECTED FLAGS
  int phy_errors_before;
  int unsigned concurrent_before[64];
  int unsigned immediate_before[64];

  task automatic mark();
    phy_errors_before = phy.error_count;
    for (int i = 0; i < protocol.RELATIONS; i++) begin
      concurrent_before[i] = protocol.concurrent_fails[i];
      immediate_before[i]  = protocol.immediate_fails[i];
    end
  endtask

  // The net and both checker forms must flag the relation, and nothing else.
  task automatic expect_flag(input string relation, input int index);
    int others;
    idle(2);
    check(phy.error_count == phy_errors_before + 1, $sformatf(
          "%s: net raised %0d errors", relation, phy.error_count - phy_errors_before));
    check(contains(phy.last_error, {"disabled by ", relation, ":"}), $sformatf(
          "%s: net said '%s'", relation, phy.last_error));
    check(protocol.concurrent_fails[index] == concurrent_before[index] + 1, $sformatf(
          "%s: concurrent assertion did not fire once", relation));
    check(protocol.immediate_fails[index] == immediate_before[index] + 1, $sformatf(
          "%s: immediate assertion did not fire once", relation));
    others = 0;
    for (int i = 0; i < protocol.RELATIONS; i++)
      if (i != index)
        others += int'(protocol.concurrent_fails[i] - concurrent_before[i]) +
          int'(protocol.immediate_fails[i] - immediate_before[i]);
    check(others == 0, $sformatf("%s: %0d other assertions fired", relation, others));
  endtask

  // A rule of the checker that the net does not hold: both forms fire, the net stays quiet.
  task automatic expect_checker_flag(input string rule, input int index);
    int others;
    idle(2);
    check(phy.error_count == phy_errors_before, $sformatf("%s: net raised %0d errors", rule,
                                                         phy.error_count - phy_errors_before));
    check(protocol.concurrent_fails[index] == concurrent_before[index] + 1, $sformatf(
          "%s: concurrent assertion did not fire once", rule));
    check(protocol.immediate_fails[index] == immediate_before[index] + 1, $sformatf(
          "%s: immediate assertion did not fire once", rule));
    others = 0;
    for (int i = 0; i < protocol.RELATIONS; i++)
      if (i != index)
        others += int'(protocol.concurrent_fails[i] - concurrent_before[i]) +
          int'(protocol.immediate_fails[i] - immediate_before[i]);
    check(others == 0, $sformatf("%s: %0d other assertions fired", rule, others));
  endtask

  // A rule that the PHY model and the checker hold outside the net
  task automatic expect_model_flag(input string rule, input int index, input string text);
    int others;
    idle(2);
    check(phy.error_count == phy_errors_before + 1 && contains(phy.last_error, text), $sformatf(
          "%s: PHY model raised %0d errors, the last '%s'", rule,
          phy.error_count - phy_errors_before, phy.last_error));
    check(protocol.concurrent_fails[index] == concurrent_before[index] + 1, $sformatf(
          "%s: concurrent assertion did not fire once", rule));
    check(protocol.immediate_fails[index] == immediate_before[index] + 1, $sformatf(
          "%s: immediate assertion did not fire once", rule));
    others = 0;
    for (int i = 0; i < protocol.RELATIONS; i++)
      if (i != index)
        others += int'(protocol.concurrent_fails[i] - concurrent_before[i]) +
          int'(protocol.immediate_fails[i] - immediate_before[i]);
    check(others == 0, $sformatf("%s: %0d other assertions fired", rule, others));
  endtask

  task automatic expect_phy_error(input string text);
    idle(3);
    check(phy.error_count > phy_errors_before && contains(phy.last_error, text), $sformatf(
          "PHY model missed '%s' (last error '%s')", text, phy.last_error));
  endtask

  task automatic expect_clean(input string what);
    int fired;
    fired = 0;
    for (int i = 0; i < protocol.RELATIONS; i++)
      fired += int'(protocol.concurrent_fails[i] + protocol.immediate_fails[i]);
    check(phy.error_count == 0, $sformatf("%s: net flagged '%s'", what, phy.last_error));
    check(fired == 0, $sformatf("%s: %0d checker assertions fired", what, fired));
  endtask

  task automatic close_all();
    idle(8);
    put(command(`KMC_CMD_PREA, 0));
    idle(1);
    put(command(`KMC_CMD_PREA, 1));
    idle(40);
  endtask

  // Returns in the cycle after the rank's debt first reaches the level
  task automatic wait_debt(input int rank, input int level);
    int waited;
    waited = 0;
    while (phy.refresh_debt(rank) < level && waited < 20000) begin
      idle(1);
      waited++;
    end
    check(phy.refresh_debt(rank) == level, $sformatf("rank %0d debt %0d after %0d cycles, %0d expected", rank,
                                                      phy.refresh_debt(rank), waited, level));
  endtask

  // Returns in the cycle after the rank's next interval carry, with the debt it left
  task automatic next_carry(input int rank, output int debt);
    int previous;
    int waited;
    previous = phy.refresh_debt(rank);
    waited = 0;
    while (phy.refresh_debt(rank) == previous && waited < 20000) begin
      idle(1);
      waited++;
    end
    debt = phy.refresh_debt(rank);
    check(debt == previous + 1, $sformatf("rank %0d debt went from %0d to %0d in %0d cycles", rank,
                                          previous, debt, waited));
  endtask

  // Nothing flagged since the last mark
  task automatic expect_quiet(input string what);
    int fired;
    fired = 0;
    for (int i = 0; i < protocol.RELATIONS; i++)
      fired += int'(protocol.concurrent_fails[i] - concurrent_before[i]) +
        int'(protocol.immediate_fails[i] - immediate_before[i]);
    check(phy.error_count == phy_errors_before, $sformatf("%s: net flagged '%s'", what, phy.last_error));
    check(fired == 0, $sformatf("%s: %0d checker assertions fired", what, fired));
  endtask

  function automatic int oldest_age(input int rank);
    int oldest;
    oldest = 0;
    for (int b = 0; b < 16; b++) if (phy.refresh_age(rank, b) > oldest) oldest = phy.refresh_age(rank, b);
    return oldest;
  endfunction

  task automatic handshake_train(input logic [3:0] step, input int hold);
    int waited;
    @(posedge clk);
    train_req  <= 1'b1;
    train_step <= step;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (train_ack !== 1'b1 && waited < 100);
    check(waited == TRAIN_LATENCY + 1, $sformatf("train_ack after %0d cycles", waited));
    repeat (hold) @(posedge clk);
    train_req <= 1'b0;
  endtask

  task automatic handshake_freq(input logic [1:0] point);
    int waited;
    @(posedge clk);
    freq_req   <= 1'b1;
    freq_point <= point;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (freq_ack !== 1'b1 && waited < 100);
    check(waited == FREQ_LATENCY + 1, $sformatf("freq_ack after %0d cycles", waited));
    freq_req <= 1'b0;
  endtask

  // SEQUENCE
  initial begin
    int waited;
    int debt;
    logic [511:0] line;
    logic [511:0] longer;
    logic [511:0] shorter;
    longint earlier_at;

    rst_n = 1'b0;
    dram_reset_n = 1'b0;
    train_req = 1'b0;
    train_step = '0;
    freq_req = 1'b0;
    freq_point = '0;
    drop_next_write = 1'b0;
    timing = timing_set(4000);
    phy.set_timing(timing);
    phy.set_refresh_limits(3);
    phy.set_stop_on_error(1'b0);
    phy.set_train_latency(TRAIN_LATENCY);
    phy.set_freq_latency(FREQ_LATENCY);
    phy.set_ready_delay(READY_DELAY);
    phy.set_mr4(8'h01);

    // Reset and PHY ready
    repeat (4) @(posedge clk);
    check(ready === 1'b0, "ready high in reset");
    @(posedge clk);
    rst_n <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (ready !== 1'b1 && waited < 100);
    check(waited == READY_DELAY + 1, $sformatf("ready after %0d cycles", waited));
    idle(2);
    dram_reset_n <= 1'b1;
    idle(2);

    // LEGAL STREAM
    put(mode_register(`KMC_CMD_MRW, 0, 5, 8'ha5));
    idle(4);
    put(mode_register(`KMC_CMD_MRR, 0, 5, 0));
    idle(3);
    put(mode_register(`KMC_CMD_MRR, 1, 4, 0));
    idle(3);

    put(command(`KMC_CMD_ACT, 0, 0));
    idle(4);
    put(NONE, command(`KMC_CMD_WR, 0, 0, 3));
    idle(4);
    put(NONE, command(`KMC_CMD_RD, 0, 0, 3));  // before the write data has arrived
    idle(3);
    put(NONE, command(`KMC_CMD_RD, 0, 0, 7));
    idle(12);

    phy.flip_bits(0, 0, int'(ROW), 3, 10, 300);
    line = shadow[{1'b0, 4'd0, ROW, 5'd3}];
    line[10] = ~line[10];
    line[300] = ~line[300];
    shadow[{1'b0, 4'd0, ROW, 5'd3}] = line;
    put(NONE, command(`KMC_CMD_RD, 0, 0, 3));
    idle(4);
    put(command(`KMC_CMD_PRE, 0, 0));
    idle(5);
    put(command(`KMC_CMD_REFPB, 0, 0));
    idle(25);
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(4);
    put(NONE, command(`KMC_CMD_RD, 0, 0, 3));

    // Four activates, a fifth at the window, reads across groups and ranks
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 4));
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 8));
    idle(1);
    put(command(`KMC_CMD_ACT, 1, 5));
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 12));
    idle(4);
    put(command(`KMC_CMD_ACT, 0, 13), NONE);
    idle(1);
    put(NONE, command(`KMC_CMD_WR, 0, 4, 1));
    idle(1);
    put(NONE, command(`KMC_CMD_WR, 0, 8, 2));
    idle(2);
    put(NONE, command(`KMC_CMD_WR, 1, 5, 1));
    idle(2);
    put(NONE, command(`KMC_CMD_RD, 0, 12, 4));
    idle(3);
    put(NONE, command(`KMC_CMD_RD, 0, 4, 1));
    idle(1);
    put(NONE, command(`KMC_CMD_RD, 0, 8, 2));
    idle(2);
    put(NONE, command(`KMC_CMD_RD, 1, 5, 1));
    idle(10);
    close_all();

    // Refresh, power-down, self-refresh with a frequency change, training
    put(command(`KMC_CMD_REFAB, 0));
    idle(50);
    put(command(`KMC_CMD_PDE, 0));
    idle(2);
    put(command(`KMC_CMD_PDX, 0));
    idle(3);
    put(command(`KMC_CMD_REFP2B, 1, 2));
    idle(25);
    put(command(`KMC_CMD_SRE, 0));
    put(command(`KMC_CMD_SRE, 1));
    handshake_freq(2'd1);
    idle(15);
    put(command(`KMC_CMD_SRX, 0));
    put(command(`KMC_CMD_SRX, 1));
    idle(55);
    phy.request_phy_training();
    idle(1);
    check(train_phy_req === 1'b1, "train_phy_req not raised");
    handshake_train(4'd3, 0);
    idle(2);
    check(train_phy_req === 1'b0, "train_phy_req not lowered by the acknowledge");
    put(command(`KMC_CMD_ACT, 1, 9));
    idle(4);
    put(NONE, command(`KMC_CMD_RD, 1, 9, 30));
    idle(12);
    close_all();
    expect_clean("legal stream");
    check(reads_checked == 11, $sformatf("%0d reads checked in the legal stream", reads_checked));
    check(phy.stat_commands(`KMC_CMD_ACT) == 8, "ACT count in the statistics");

    // PLANTED PROTOCOL ERRORS
    mark();
    put(command(`KMC_CMD_ACT, 0, 1));
    idle(2);
    put(NONE, command(`KMC_CMD_RD, 0, 1, 0));
    expect_flag("tRCD", protocol.I_TRCD);
    close_all();

    mark();
    put(command(`KMC_CMD_ACT, 0, 2));
    idle(20);
    put(command(`KMC_CMD_ACT, 0, 2));
    expect_flag("act_bank_closed", protocol.I_ACT_BANK_CLOSED);
    close_all();

    mark();
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 1));
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 2));
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 3));
    idle(3);
    put(command(`KMC_CMD_ACT, 0, 4));
    expect_flag("tFAW", protocol.I_TFAW);
    close_all();

    mark();
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(1);
    put(command(`KMC_CMD_ACT, 0, 1));
    idle(4);
    put(NONE, command(`KMC_CMD_WR, 0, 0, 9));
    idle(3);
    put(NONE, command(`KMC_CMD_RD, 0, 1, 9));
    expect_flag("tWTR_L", protocol.I_TWTR_L);
    idle(10);
    close_all();

    mark();
    put(command(`KMC_CMD_ACT, 1, 0));
    idle(6);
    put(command(`KMC_CMD_ACT, 0, 0), command(`KMC_CMD_RD, 1, 0, 2));
    expect_flag("bus_act", protocol.I_BUS_ACT);
    idle(10);
    close_all();

    mark();
    put(NONE, command(`KMC_CMD_ACT, 0, 3));
    expect_flag("slot", protocol.I_SLOT);
    close_all();

    mark();
    put(command(`KMC_CMD_PDE, 0));
    idle(3);
    put(command(`KMC_CMD_ACT, 0, 0));
    expect_flag("in_power_down", protocol.I_IN_POWER_DOWN);
    put(command(`KMC_CMD_PDX, 0));
    idle(5);
    close_all();

    mark();
    put(command(`KMC_CMD_REFPB, 0, 6));
    idle(10);
    put(command(`KMC_CMD_ACT, 0, 6));
    expect_flag("tRFCpb", protocol.I_TRFCPB);
    close_all();

    mark();
    put(command(`KMC_CMD_SRE, 0));
    idle(20);
    put(command(`KMC_CMD_SRX, 0));
    idle(20);
    put(command(`KMC_CMD_MRW, 0));
    expect_flag("tXSR", protocol.I_TXSR);
    idle(60);

    // POWER-DOWN ENTRY WITH READ DATA IN FLIGHT
    // The PREA is placed while the RD's data is still to come and the PDE after its last
    // beat, so only the PREA breaks the rule, and it is reported at the PDE.
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(4);
    put(NONE, command(`KMC_CMD_RD, 0, 0, 3));
    mark();
    put(command(`KMC_CMD_PREA, 1));
    idle(RL + 2);
    put(command(`KMC_CMD_PDE, 1));
    expect_checker_flag("entry_data_idle", protocol.I_ENTRY_DATA_IDLE);
    idle(4);
    put(command(`KMC_CMD_PDX, 1));
    idle(4);
    mark();
    put(command(`KMC_CMD_PREA, 1));
    idle(2);
    put(command(`KMC_CMD_PDE, 1));
    idle(4);
    put(command(`KMC_CMD_PDX, 1));
    expect_quiet("PREA and PDE after the last read beat");
    close_all();

    // COMMAND WHILE THE DRAM IS IN RESET
    // The DRAM alone is put in reset and loses its contents. An MRW, legal in the net, is
    // placed there.
    mark();
    @(posedge clk);
    dram_reset_n <= 1'b0;
    put(mode_register(`KMC_CMD_MRW, 0, 5, 8'h3c));
    expect_model_flag("in_dram_reset", protocol.I_IN_DRAM_RESET, "while DRAM is in reset");
    @(posedge clk);
    dram_reset_n <= 1'b1;
    shadow.delete();
    idle(20);
    mark();
    put(mode_register(`KMC_CMD_MRW, 0, 5, 8'h3c));
    idle(20);
    expect_quiet("MRW after the DRAM reset");

    // PLANTED PHY ERRORS
    mark();
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(4);
    drop_next_write = 1'b1;
    put(NONE, command(`KMC_CMD_WR, 0, 0, 5));
    idle(WL);
    expect_phy_error("missing");

    mark();
    stray_write = 1'b1;
    expect_phy_error("belongs to no WR");
    close_all();

    mark();
    handshake_train(4'd5, 2);
    expect_phy_error("train_req still high");

    mark();
    handshake_freq(2'd0);
    expect_phy_error("not in self-refresh");

    // Reset in mid-traffic, then a command in the first cycle after it
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(4);
    put(NONE, command(`KMC_CMD_RD, 0, 0, 3));
    idle(2);
    @(posedge clk);
    rst_n <= 1'b0;
    dram_reset_n <= 1'b0;
    expected_reads.delete();
    shadow.delete();
    beat_index = 0;
    repeat (3) @(posedge clk);
    release_reset = 1'b1;
    put(command(`KMC_CMD_ACT, 0, 0));
    idle(4);
    put(NONE, command(`KMC_CMD_RD, 0, 0, 3));
    idle(RL + 4);
    check(expected_reads.size() == 0, "read after reset not returned");

    // REFAB UNDER PER-BANK AND PER-2-BANK REFRESH
    // A REFAB pays a whole rotation of the granularity in force, floored at -L. Each step
    // starts right after an interval carry, so no carry falls between the debt reads.
    mark();
    timing = timing_set(200);
    phy.set_timing(timing);
    phy.set_refresh_pullin(15);
    close_all();
    wait_debt(0, 6);
    put(command(`KMC_CMD_REFAB, 0));
    idle(1);
    check(phy.refresh_debt(0) == 6 - 16, $sformatf(
          "per-bank REFAB from debt 6 left debt %0d, -10 expected", phy.refresh_debt(0)));
    check(oldest_age(0) == 0, $sformatf("per-bank REFAB left a bank at age %0d", oldest_age(0)));
    check(oldest_age(1) >= 6, $sformatf("rank 1 at age %0d after a REFAB of rank 0", oldest_age(1)));

    next_carry(0, debt);
    put(command(`KMC_CMD_REFPB, 0, 5));
    idle(1);
    check(phy.refresh_debt(0) == debt - 1 && phy.refresh_age(0, 5) == 0 && phy.refresh_age(0, 6) == 1,
          $sformatf("REFPB from debt %0d after the REFAB: debt %0d, bank 5 age %0d, bank 6 age %0d",
                    debt, phy.refresh_debt(0), phy.refresh_age(0, 5), phy.refresh_age(0, 6)));

    timing[`KMC_T_REFGRAN] = `KMC_REFGRAN_P2B;
    timing[`KMC_T_REFIP2B] = 16'd1000;
    phy.set_timing(timing);
    phy.set_refresh_pullin(4);
    next_carry(1, debt);
    for (int i = 0; i < 3; i++) begin
      int expected;
      expected = debt - 8 < -4 ? -4 : debt - 8;
      put(command(`KMC_CMD_REFAB, 1));
      idle(1);
      check(phy.refresh_debt(1) == expected, $sformatf(
            "per-2-bank REFAB %0d from debt %0d with L 4 left debt %0d, %0d expected", i, debt,
            phy.refresh_debt(1), expected));
      check(oldest_age(1) == 0, $sformatf("per-2-bank REFAB left a bank at age %0d", oldest_age(1)));
      debt = phy.refresh_debt(1);
      idle(60);
    end
    check(debt == -4, $sformatf("three per-2-bank REFABs ended at debt %0d, not at the floor", debt));
    expect_quiet("REFAB under per-bank and per-2-bank refresh");

    // RELATIONS ACROSS A SWITCH
    // Every relation is judged by the set in force at its later command, and the set changes
    // at the clock change. An SRX after a switch to a longer tRFCab must wait for it, although
    // the REFAB's own tRFCab has run out. After a switch to a shorter tSR, an SRX that meets it
    // is legal before the old tSR has run out.
    timing = timing_set(4000);
    phy.set_timing(timing);
    longer = timing;
    longer[`KMC_T_RFCAB] = 12'd300;
    longer[`KMC_T_SR] = 12'd60;
    longer[`KMC_T_POINT] = 2'd1;
    shorter = longer;
    shorter[`KMC_T_SR] = 12'd10;
    shorter[`KMC_T_POINT] = 2'd2;
    phy.set_point(1, longer, 1.0);
    phy.set_point(2, shorter, 1.0);
    close_all();
    mark();
    put(command(`KMC_CMD_REFAB, 0));
    earlier_at = now;
    idle(50);
    put(command(`KMC_CMD_SRE, 0));
    put(command(`KMC_CMD_SRE, 1));
    handshake_freq(2'd1);
    phy.change_clock(2'd1);
    timing = longer;
    idle(30);
    put(command(`KMC_CMD_SRX, 0));
    check(2 * (now - earlier_at) >= 100 && 2 * (now - earlier_at) < 300, $sformatf(
          "SRX %0d ticks after the REFAB, not between the two tRFCab values", 2 * (now - earlier_at)));
    expect_flag("tRFCab", protocol.I_TRFCAB);
    put(command(`KMC_CMD_SRX, 1));
    idle(120);

    mark();
    put(command(`KMC_CMD_SRE, 0));
    earlier_at = now;
    put(command(`KMC_CMD_SRE, 1));
    handshake_freq(2'd2);
    phy.change_clock(2'd2);
    timing = shorter;
    put(command(`KMC_CMD_SRX, 0));
    check(2 * (now - earlier_at) >= 10 && 2 * (now - earlier_at) < 60, $sformatf(
          "SRX %0d ticks after the SRE, not between the two tSR values", 2 * (now - earlier_at)));
    put(command(`KMC_CMD_SRX, 1));
    idle(60);
    expect_quiet("SRX at the shorter tSR of the new set, before the old tSR");

    // Refresh deadline, net only
    mark();
    timing = timing_set(10);
    phy.set_timing(timing);
    phy.set_refresh_limits(0);
    idle(100);
    check(phy.error_count > phy_errors_before && contains(phy.last_error, "refresh deadline"),
          $sformatf("refresh deadline missed (last error '%s')", phy.last_error));

    $display("%s", phy.stats());
    $display("%0d checks, %0d failures, %0d reads compared", checks, failures, reads_checked);
    if (failures != 0 || checks == 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d failures", failures);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
