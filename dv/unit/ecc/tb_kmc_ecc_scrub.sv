`include "kmc_defs.vh"
`include "kmc_ecc_tb.svh"

module tb_kmc_ecc_scrub;

  localparam CIDX_W = 5;
  localparam NUM_PORTS = 4;
  localparam LINE_W = `KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + `KMC_LCOL_W;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam INTERVAL = 12;
  localparam FIRST_ROW = 7;
  localparam LAST_ROW = 8;
  localparam DATA_COLS = 28;
  localparam LINES_PER_ROW = 2 * 16 * DATA_COLS;
  localparam SCRUBS = 2 * LINES_PER_ROW + 40;

  localparam [1:0] KIND_WRITE_BACK = 2'd0;
  localparam [1:0] KIND_SCRUB_WB = 2'd1;
  localparam [1:0] KIND_FILL = 2'd2;
  localparam [1:0] KIND_RMW = 2'd3;

  localparam MODE_CLEAN = 0;
  localparam MODE_CORRECTED = 1;
  localparam MODE_UNCORRECTABLE = 2;
  localparam MODE_RACE_AFTER = 3;
  localparam MODE_WRITE_BEFORE = 4;
  localparam MODES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic ecc_on = 1'b1;
  logic scrub_enable = 1'b0;
  logic [23:0] scrub_interval = 24'(INTERVAL);
  logic [`KMC_ROW_W-1:0] scrub_first_row = `KMC_ROW_W'(FIRST_ROW);
  logic [`KMC_ROW_W-1:0] scrub_last_row = `KMC_ROW_W'(LAST_ROW);
  logic ev_scrub_corr;
  logic ev_scrub_drop;
  logic [2*NUM_PORTS*LINE_W-1:0] arb_head_line;
  `KMC_ECC_GRANT_SIGNALS
  logic int_ready;
  `KMC_ECC_BACK_SIGNALS

  // The queue takes an internal request only in a cycle without a grant
  assign int_ready = rst_n & ~grant_valid;

  kmc_ecc #(
      .NUM_PORTS(NUM_PORTS),
      .CIDX_W   (CIDX_W)
  ) dut (
      .*
  );

  int errors = 0;
  int checks = 0;

  typedef struct {
    int rank;
    int bank;
    int row;
    int lcol;
  } line_t;

  typedef struct {
    line_t line;
    int index;
    int slot;
    logic [`KMC_LINE_MASK_W-1:0] mask;
    longint cycle;
  } pop_t;

  function automatic line_t line_of(logic [`KMC_REQ_W-1:0] req);
    line_t line;
    line.rank = int'(req[`KMC_REQ_RANK]);
    line.bank = int'(req[`KMC_REQ_BANK]);
    line.row = int'(req[`KMC_REQ_ROW]);
    line.lcol = int'(req[`KMC_REQ_LCOL]);
    return line;
  endfunction

  function automatic logic [`KMC_REQ_W-1:0] write_req(line_t line);
    logic [`KMC_REQ_W-1:0] req = '0;
    req[`KMC_REQ_WRITE] = 1'b1;
    req[`KMC_REQ_RANK] = `KMC_RANK_W'(line.rank);
    req[`KMC_REQ_BANK] = `KMC_BANK_W'(line.bank);
    req[`KMC_REQ_ROW] = `KMC_ROW_W'(line.row);
    req[`KMC_REQ_LCOL] = `KMC_LCOL_W'(line.lcol);
    req[`KMC_REQ_MASK] = '1;
    return req;
  endfunction

  // ARBITER HEADS
  // Every port write goes to the line being scrubbed, so that line is kept
  // at the head of port 0's write FIFO, and the other heads are zero
  line_t expected;

  always @(*) begin
    arb_head_line = '0;
    arb_head_line[NUM_PORTS*LINE_W+:LINE_W] = {
      `KMC_RANK_W'(expected.rank), `KMC_BANK_W'(expected.bank), `KMC_ROW_W'(expected.row), `KMC_LCOL_W'(expected.lcol)
    };
  end

  function automatic bit same_line(line_t a, line_t b);
    return a.rank == b.rank && a.bank == b.bank && a.row == b.row && a.lcol == b.lcol;
  endfunction

  function automatic string line_text(line_t line);
    return $sformatf("rank %0d bank %0d row %0d lcol %0d", line.rank, line.bank, line.row, line.lcol);
  endfunction

  // Column first, then bank, rank and row, wrapping to the first row
  function automatic line_t next_line(line_t line);
    line_t next = line;
    next.lcol++;
    if (next.lcol == DATA_COLS) begin
      next.lcol = 0;
      next.bank++;
      if (next.bank == 16) begin
        next.bank = 0;
        next.rank++;
        if (next.rank == 2) begin
          next.rank = 0;
          next.row = (next.row >= LAST_ROW) ? FIRST_ROW : next.row + 1;
        end
      end
    end
    return next;
  endfunction

  // INTERNAL PORT MONITOR
  longint cycle = 0;
  pop_t scrub_wb_q[$];
  pop_t read_q[$];
  int fill_q[$];
  longint fill_cycle_q[$];
  int next_slot = 0;
  int clean_beats[int];  // beats seen per slot of a check-byte write-back
  int corr_events = 0;
  int drop_events = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && int_valid && int_ready) begin
      pop_t pop;
      pop.line = line_of(int_req);
      pop.index = int'(int_req[`KMC_REQ_TAG]);
      pop.slot = int'(int_slot);
      pop.mask = int_req[`KMC_REQ_MASK];
      pop.cycle = cycle;
      if (int_req[`KMC_REQ_WRITE]) begin
        `CHECK(int_kind == KIND_WRITE_BACK || int_kind == KIND_SCRUB_WB,
               $sformatf("internal write of kind %0d", int_kind))
        if (int_kind == KIND_SCRUB_WB) scrub_wb_q.push_back(pop);
        else clean_beats[pop.slot] = 0;
      end else if (int_kind == KIND_FILL) begin
        fill_q.push_back(pop.index);
        fill_cycle_q.push_back(pop.cycle);
      end else begin
        `CHECK(int_kind == KIND_RMW, $sformatf("internal read of kind %0d", int_kind))
        pop.slot = int'(int_target);
        read_q.push_back(pop);
      end
      next_slot = (next_slot + 1) % 24;
      int_slot <= WI'(next_slot);
    end
    // Only check-byte write-backs send beats. A scrub write-back gets its
    // data from the merge, or is retired without any.
    if (rst_n && ib_valid && ib_ready) begin
      if (clean_beats.exists(int'(ib_slot))) begin
        `CHECK(ib_half == clean_beats[int'(ib_slot)][0], "write-back halves out of order")
        clean_beats[int'(ib_slot)]++;
        if (clean_beats[int'(ib_slot)] == 2) clean_beats.delete(int'(ib_slot));
      end else begin
        `CHECK(0, $sformatf("beat to slot %0d, which has no check-byte write-back", ib_slot))
      end
    end
    if (rst_n && ev_scrub_corr) corr_events <= corr_events + 1;
    if (rst_n && ev_scrub_drop) drop_events <= drop_events + 1;
  end

  // QUEUE AND DATAPATH EMULATION
  task automatic pick_and_fill(input int index);
    @(negedge clk);
    fill_pick_valid = 1'b1;
    fill_pick_index = CIDX_W'(index);
    @(posedge clk);
    #1;
    fill_pick_valid = 1'b0;
    for (int half = 0; half < 2; half++) begin
      @(negedge clk);
      fill_valid = 1'b1;
      fill_index = CIDX_W'(index);
      fill_half = half[0];
      fill_data = {8{$urandom()}};
      @(posedge clk);
      #1;
      fill_valid = 1'b0;
    end
  endtask

  // A port write to the line goes through the lookup, is pinned in G + 1
  // and issues at once without whole words
  task automatic port_write(input line_t line);
    int index;
    @(negedge clk);
    grant_valid = 1'b1;
    grant_req = write_req(line);
    #1;
    index = int'(ecc_index);
    @(posedge clk);
    #1;
    grant_valid = 1'b0;
    pin_wr_valid = 1'b1;
    pin_wr_index = CIDX_W'(index);
    @(posedge clk);
    #1;
    pin_wr_valid = 1'b0;
    issue_write(index, line.lcol % 8, 8'h00);
  endtask

  task automatic issue_write(input int index, input int sub, input logic [7:0] words);
    @(negedge clk);
    upd_valid = 1'b1;
    upd_index = CIDX_W'(index);
    upd_sub = sub[2:0];
    upd_check = {$urandom(), $urandom()};
    upd_words = words;
    @(posedge clk);
    #1;
    upd_valid = 1'b0;
  endtask

  task automatic scrub_beats(input bit bad, input bit fixed);
    for (int half = 0; half < 2; half++) begin
      @(negedge clk);
      scrub_beat_valid = 1'b1;
      scrub_beat_bad = bad & (half == 1);
      scrub_beat_fixed = fixed & (half == 0);
      @(posedge clk);
      #1;
      scrub_beat_valid = 1'b0;
    end
  endtask

  // ONE SCRUB
  longint last_wb_cycle = -1;
  int kept_count = 0;
  int drop_count = 0;
  int clean_count = 0;

  task automatic one_scrub(input int mode);
    pop_t wb;
    pop_t rd;
    bit keep;
    bit drop;
    int wait_cycles;
    int pins_before;

    wait_cycles = 0;
    while (scrub_wb_q.size() == 0 && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    `CHECK(scrub_wb_q.size() != 0, "no scrub write-back entry")
    if (scrub_wb_q.size() == 0) return;
    wb = scrub_wb_q.pop_front();
    `CHECK(same_line(wb.line, expected), $sformatf("scrub of %s, expected %s", line_text(wb.line), line_text(expected)))
    `CHECK(wb.mask == '0, "scrub write-back inserted with bytes enabled")
    if (last_wb_cycle >= 0)
      `CHECK(wb.cycle - last_wb_cycle >= INTERVAL,
             $sformatf("scrubs %0d cycles apart, interval %0d", wb.cycle - last_wb_cycle, INTERVAL))
    last_wb_cycle = wb.cycle;

    // A write before the scrub read is ordered ahead of it and does not drop
    if (mode == MODE_WRITE_BEFORE) port_write(wb.line);

    wait_cycles = 0;
    while (read_q.size() == 0 && wait_cycles < 2000) begin
      if (fill_q.size() != 0) begin
        void'(fill_cycle_q.pop_front());
        pick_and_fill(fill_q.pop_front());
      end else @(posedge clk);
      wait_cycles++;
    end
    `CHECK(read_q.size() != 0, "no scrub read")
    if (read_q.size() == 0) return;
    rd = read_q.pop_front();
    // The fill may leave the queue in the cycle before its read
    while (fill_q.size() != 0 && fill_cycle_q[0] < rd.cycle) begin
      void'(fill_cycle_q.pop_front());
      pick_and_fill(fill_q.pop_front());
    end
    `CHECK(rd.slot == wb.slot, $sformatf("scrub read into slot %0d, write-back in %0d", rd.slot, wb.slot))
    `CHECK(rd.index == wb.index, "scrub read and write-back on different cache entries")
    `CHECK(same_line(rd.line, wb.line), "scrub read of another line")
    `CHECK(fill_q.size() == 0, "fill after the scrub read")

    if (mode == MODE_RACE_AFTER) port_write(wb.line);

    // Read issues and its beats are decoded
    @(negedge clk);
    look_valid = 1'b1;
    look_index = CIDX_W'(rd.index);
    look_sub = rd.line.lcol[2:0];
    @(posedge clk);
    #1;
    look_valid = 1'b0;
    scrub_beats(mode == MODE_UNCORRECTABLE, mode != MODE_CLEAN);

    keep = (mode == MODE_CORRECTED) || (mode == MODE_WRITE_BEFORE);
    drop = (mode == MODE_UNCORRECTABLE) || (mode == MODE_RACE_AFTER);

    // A write-back that is not kept is retired by the queue and never
    // issues, so the scrubber releases its cache entry at the merge
    @(negedge clk);
    rmw_done_valid = 1'b1;
    rmw_done_slot = WI'(wb.slot);
    pins_before = int'(dut.pin_reg[wb.index*7+:7]);
    #1;
    `CHECK(scrub_keep == keep, $sformatf("mode %0d: scrub_keep %0d", mode, scrub_keep))
    @(posedge clk);
    #1;
    rmw_done_valid = 1'b0;
    `CHECK(pins_before - int'(dut.pin_reg[wb.index*7+:7]) == (keep ? 0 : 1),
           $sformatf("mode %0d: cache entry %0d pinned %0d times before the merge, %0d after", mode, wb.index,
                     pins_before, dut.pin_reg[wb.index*7+:7]))
    if (keep) kept_count++;
    else if (drop) drop_count++;
    else clean_count++;

    repeat (2) @(posedge clk);
    if (keep) issue_write(wb.index, wb.line.lcol % 8, 8'hFF);
    expected = next_line(expected);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // DISABLED SCRUBBER IS SILENT
    repeat (200) @(posedge clk);
    `CHECK(scrub_wb_q.size() == 0 && read_q.size() == 0, "scrub while disabled")

    // TWO FULL PASSES OVER THE ROWS
    expected.rank = 0;
    expected.bank = 0;
    expected.row = FIRST_ROW;
    expected.lcol = 0;
    scrub_enable = 1'b1;
    for (int n = 0; n < SCRUBS; n++) one_scrub(n % MODES);

    // A SCRUB STARTED BEFORE THE DISABLE FINISHES AND NO OTHER STARTS
    scrub_enable = 1'b0;
    repeat (INTERVAL + 20) @(posedge clk);
    if (scrub_wb_q.size() != 0) one_scrub(MODE_CORRECTED);
    repeat (500) @(posedge clk);
    `CHECK(scrub_wb_q.size() == 0 && read_q.size() == 0, "scrub after disable")

    // EVENTS
    repeat (4) @(posedge clk);
    `CHECK(corr_events == kept_count, $sformatf("%0d corrected events, %0d kept", corr_events, kept_count))
    `CHECK(drop_events == drop_count, $sformatf("%0d drop events, %0d dropped", drop_events, drop_count))
    `CHECK(clean_count > 0 && kept_count > 0 && drop_count > 0, "a mode never ran")

    // WALK STARTS AT RANK 0 BANK 0 AFTER RESET WITH ROW 0 IN RANGE
    rst_n = 1'b0;
    scrub_first_row = '0;
    scrub_last_row = '0;
    repeat (4) @(posedge clk);
    scrub_wb_q.delete();
    read_q.delete();
    fill_q.delete();
    fill_cycle_q.delete();
    clean_beats.delete();
    #1 rst_n = 1'b1;
    expected.rank = 0;
    expected.bank = 0;
    expected.row = 0;
    expected.lcol = 0;
    last_wb_cycle = -1;
    scrub_enable = 1'b1;
    one_scrub(MODE_CLEAN);
    scrub_enable = 1'b0;

    $display("checks %0d, scrubs kept %0d, dropped %0d, clean %0d, errors %0d", checks, kept_count, drop_count,
             clean_count, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #50_000_000;
    $display("ERROR: watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
