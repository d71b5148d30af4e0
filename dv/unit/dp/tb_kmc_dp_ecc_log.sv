`include "kmc_defs.vh"
`include "kmc_dp_tb.svh"

module tb_kmc_dp_ecc_log;

  localparam BEAT_W = `KMC_DATA_W;
  localparam LINE_W = 2 * `KMC_DATA_W;
  localparam WORDS = BEAT_W / 64;  // 64-bit words in a beat
  localparam LINE_WORDS = 2 * WORDS;
  localparam CIDX_W = 5;
  localparam RL = 8;
  localparam logic [1:0] KIND_DATA = 2'd1;  // rd_issue_kind of a port read under ECC

  // Word faults of the stimulus
  localparam int CLEAN = 0;
  localparam int SINGLE = 1;
  localparam int DOUBLE = 2;
  localparam int POISONED = 3;

  // Results of the reference decoder
  localparam int CORRECTED = 1;
  localparam int UNCORRECTABLE = 2;
  localparam logic [7:0] POISON = 8'h03;

  import "DPI-C" function byte unsigned kmc_secded_encode(input longint unsigned data);
  import "DPI-C" function int kmc_secded_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned fixed
  );

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rd_issue_valid;
  logic [`KMC_CTAG_W-1:0] rd_issue_ctag;
  logic [CIDX_W-1:0] rd_issue_index;
  logic [`KMC_RANK_W-1:0] rd_issue_rank;
  logic [`KMC_BANK_W-1:0] rd_issue_bank;
  logic [`KMC_ROW_W-1:0] rd_issue_row;
  logic [`KMC_LCOL_W-1:0] rd_issue_lcol;
  logic phy_rd_valid;
  logic [BEAT_W-1:0] phy_rd_data;
  logic [63:0] look_check;
  wire look_valid;
  wire [CIDX_W-1:0] look_index;
  wire ret_valid;
  wire [`KMC_PORT_W-1:0] ret_port;
  wire [`KMC_TAG_W-1:0] ret_tag;
  wire ret_beat;
  wire [`KMC_RESP_W-1:0] ret_resp;
  wire [BEAT_W-1:0] ret_data;
  wire [2:0] ev_ecc_corr;
  wire [2:0] ev_ecc_uncorr;
  wire ecc_log_valid;
  wire [`KMC_ECC_LOG_W-1:0] ecc_log;

  always #5 clk = ~clk;

  kmc_dp #(
      .NUM_PORTS  (4),
      .ECC_PRESENT(1),
      .CIDX_W     (CIDX_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_latency   (8'd4),
      .ecc_on          (1'b1),
      .rd_issue_kind   (KIND_DATA),
      .rd_issue_index  (rd_issue_index),
      .rd_issue_rank   (rd_issue_rank),
      .rd_issue_bank   (rd_issue_bank),
      .rd_issue_row    (rd_issue_row),
      .rd_issue_lcol   (rd_issue_lcol),
      .rd_issue_target ('0),
      .look_valid      (look_valid),
      .look_index      (look_index),
      .look_sub        (),
      .look_check      (look_check),
      .ev_ecc_corr     (ev_ecc_corr),
      .ev_ecc_uncorr   (ev_ecc_uncorr),
      .ecc_log_valid   (ecc_log_valid),
      .ecc_log         (ecc_log),
      .scrub_valid     (1'b0),
      .scrub_slot      ('0),
      .scrub_beat_valid(),
      .scrub_beat_bad  (),
      .scrub_beat_fixed(),
      `KMC_DP_READ_PORTS,
      `KMC_DP_NO_WRITES,
      `KMC_DP_NO_ECC_WRITES
  );

  // =====================================================================
  // LINES AND EXPECTED RESULTS
  // =====================================================================

  typedef struct {
    logic [`KMC_CTAG_W-1:0] ctag;
    logic [CIDX_W-1:0] index;
    logic [`KMC_RANK_W-1:0] rank;
    logic [`KMC_BANK_W-1:0] bank;
    logic [`KMC_ROW_W-1:0] row;
    logic [`KMC_LCOL_W-1:0] lcol;
    logic [LINE_W-1:0] data;  // as it arrives from the DRAM
    logic [63:0] check;  // check byte of word w at byte w
    logic [LINE_W-1:0] fixed;
    int status[LINE_WORDS];
  } line_t;

  typedef struct {
    logic [`KMC_CTAG_W-1:0] ctag;
    bit second;
    bit bad;
    logic [WORDS-1:0] good_words;
    logic [BEAT_W-1:0] data;
  } return_t;

  typedef struct {
    int corrected;
    int uncorrectable;
    logic [`KMC_ECC_LOG_W-1:0] entry;
  } event_t;

  line_t lines[$];  // waiting to be issued
  logic [63:0] check_of_index[2**CIDX_W];
  logic [BEAT_W-1:0] phy_beats[longint];
  return_t expect_returns[$];
  event_t expect_events[$];

  longint cycle = 0;
  longint last_issue = -10;
  bit traffic_on = 1'b0;
  int issue_gap = 2;
  int issued = 0;
  int checks = 0;
  int errors = 0;
  int beats_several = 0;
  int beats_one = 0;

  `include "kmc_check.svh"

  // A line whose words carry the given faults, with results from the
  // reference decoder
  function automatic line_t make_line(input int fault[LINE_WORDS]);
    line_t line;
    line.ctag = `KMC_CTAG_W'($urandom);
    line.rank = `KMC_RANK_W'($urandom);
    line.bank = `KMC_BANK_W'($urandom);
    line.row = `KMC_ROW_W'($urandom);
    line.lcol = `KMC_LCOL_W'($urandom);
    for (int w = 0; w < LINE_WORDS; w++) begin
      logic [71:0] code;
      longint unsigned fixed;
      int first_bit = $urandom_range(71);
      int second_bit = (first_bit + $urandom_range(1, 71)) % 72;
      code[63:0] = {$urandom, $urandom};
      code[71:64] = kmc_secded_encode(code[63:0]);
      case (fault[w])
        SINGLE: code[first_bit] = ~code[first_bit];
        DOUBLE: begin
          code[first_bit]  = ~code[first_bit];
          code[second_bit] = ~code[second_bit];
        end
        POISONED: code[71:64] = code[71:64] ^ POISON;
        default: ;
      endcase
      line.data[w*64+:64] = code[63:0];
      line.check[w*8+:8] = code[71:64];
      line.status[w] = kmc_secded_decode(code[63:0], code[71:64], fixed);
      line.fixed[w*64+:64] = fixed;
      if (fault[w] == DOUBLE || fault[w] == POISONED)
        check(line.status[w] == UNCORRECTABLE, $sformatf("stimulus word %0d not uncorrectable", w));
    end
    return line;
  endfunction

  // A beat with an uncorrectable word logs its first one, and flags the
  // others that are not logged
  function automatic void expect_line(input line_t line);
    for (int half = 0; half < 2; half++) begin
      return_t ret;
      event_t ev;
      int first = -1;
      ret.ctag = line.ctag;
      ret.second = half == 1;
      ret.data = line.fixed[half*BEAT_W+:BEAT_W];
      ev.corrected = 0;
      ev.uncorrectable = 0;
      for (int w = 0; w < WORDS; w++) begin
        int status = line.status[half*WORDS+w];
        ret.good_words[w] = status != UNCORRECTABLE;
        if (status == CORRECTED) ev.corrected++;
        if (status == UNCORRECTABLE) begin
          ev.uncorrectable++;
          if (first < 0) first = w;
        end
      end
      ret.bad = ev.uncorrectable > 0;
      expect_returns.push_back(ret);
      ev.entry = '0;
      if (ret.bad) begin
        ev.entry[`KMC_ECC_LOG_LCOL] = line.lcol;
        ev.entry[`KMC_ECC_LOG_ROW] = line.row;
        ev.entry[`KMC_ECC_LOG_BANK] = line.bank;
        ev.entry[`KMC_ECC_LOG_RANK] = line.rank;
        ev.entry[`KMC_ECC_LOG_WORD] = 3'(half * WORDS + first);
        ev.entry[`KMC_ECC_LOG_KIND] = `KMC_ECC_KIND_READ;
        ev.entry[`KMC_ECC_LOG_MORE] = ev.uncorrectable > 1;
        if (ev.uncorrectable > 1) beats_several++;
        else beats_one++;
      end
      if (ev.corrected > 0 || ev.uncorrectable > 0) expect_events.push_back(ev);
    end
  endfunction

  function automatic void queue_line(input int fault[LINE_WORDS]);
    lines.push_back(make_line(fault));
  endfunction

  function automatic void queue_random_line();
    int fault[LINE_WORDS];
    for (int w = 0; w < LINE_WORDS; w++) begin
      int roll = $urandom_range(99);
      fault[w] = roll < 55 ? CLEAN : roll < 70 ? SINGLE : roll < 95 ? DOUBLE : POISONED;
    end
    queue_line(fault);
  endfunction

  // =====================================================================
  // OUTPUT CHECKS
  // =====================================================================

  task automatic check_outputs();
    if (ret_valid) begin
      if (expect_returns.size() == 0) begin
        fail("return beat with nothing expected");
      end else begin
        return_t ret = expect_returns.pop_front();
        check({ret_port, ret_tag} == ret.ctag && ret_beat == ret.second, $sformatf(
              "return ctag %h beat %0d, expected %h %0d", {ret_port, ret_tag}, ret_beat, ret.ctag,
              ret.second));
        check(ret_resp == (ret.bad ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY), $sformatf(
              "return resp %0d for ctag %h beat %0d", ret_resp, ret.ctag, ret.second));
        for (int w = 0; w < WORDS; w++) begin
          if (ret.good_words[w])
            check(ret_data[w*64+:64] == ret.data[w*64+:64], $sformatf(
                  "return word %0d of ctag %h beat %0d", w, ret.ctag, ret.second));
        end
      end
    end

    if (ev_ecc_corr != 0 || ev_ecc_uncorr != 0 || ecc_log_valid) begin
      if (expect_events.size() == 0) begin
        fail("ECC event with nothing expected");
      end else begin
        event_t ev = expect_events.pop_front();
        check(ev_ecc_corr == 3'(ev.corrected) && ev_ecc_uncorr == 3'(ev.uncorrectable), $sformatf(
              "events %0d corrected %0d uncorrectable, expected %0d %0d", ev_ecc_corr, ev_ecc_uncorr,
              ev.corrected, ev.uncorrectable));
        check(ecc_log_valid == (ev.uncorrectable > 0), $sformatf(
              "log valid %0d with %0d uncorrectable words", ecc_log_valid, ev.uncorrectable));
        if (ecc_log_valid && ev.uncorrectable > 0) begin
          check(ecc_log[`KMC_ECC_LOG_WORD] == ev.entry[`KMC_ECC_LOG_WORD], $sformatf(
                "logged word %0d, expected %0d", ecc_log[`KMC_ECC_LOG_WORD],
                ev.entry[`KMC_ECC_LOG_WORD]));
          check(ecc_log[`KMC_ECC_LOG_MORE] == ev.entry[`KMC_ECC_LOG_MORE], $sformatf(
                "flag of further words %0d with %0d uncorrectable words", ecc_log[`KMC_ECC_LOG_MORE],
                ev.uncorrectable));
          check(ecc_log == ev.entry, $sformatf("log entry %h, expected %h", ecc_log, ev.entry));
        end
      end
    end
  endtask

  // =====================================================================
  // STIMULUS
  // =====================================================================

  task automatic drive(longint next);
    rd_issue_valid <= 1'b0;
    rd_issue_ctag <= 'x;
    rd_issue_index <= 'x;
    rd_issue_rank <= 'x;
    rd_issue_bank <= 'x;
    rd_issue_row <= 'x;
    rd_issue_lcol <= 'x;
    phy_rd_valid <= 1'b0;
    phy_rd_data <= 'x;

    // RD, its beats at RL
    if (traffic_on && lines.size() > 0 && next >= last_issue + longint'(issue_gap)) begin
      line_t line = lines.pop_front();
      line.index = CIDX_W'(issued);
      check_of_index[line.index] = line.check;
      rd_issue_valid <= 1'b1;
      rd_issue_ctag <= line.ctag;
      rd_issue_index <= line.index;
      rd_issue_rank <= line.rank;
      rd_issue_bank <= line.bank;
      rd_issue_row <= line.row;
      rd_issue_lcol <= line.lcol;
      phy_beats[next+RL] = line.data[0+:BEAT_W];
      phy_beats[next+RL+1] = line.data[BEAT_W+:BEAT_W];
      expect_line(line);
      last_issue = next;
      issued++;
    end

    if (phy_beats.exists(next)) begin
      phy_rd_valid <= 1'b1;
      phy_rd_data  <= phy_beats[next];
      phy_beats.delete(next);
    end
  endtask

  // The check-byte cache answers a lookup in the next cycle, and its
  // output is undefined otherwise
  always @(posedge clk) begin
    look_check <= look_valid ? check_of_index[look_index] : 'x;
  end

  always @(posedge clk) begin
    if (rst_n) check_outputs();
    drive(cycle + 1);
    cycle++;
  end

  // =====================================================================
  // TEST SEQUENCE
  // =====================================================================

  task automatic run_lines(int gap);
    int guard = 0;
    issue_gap  = gap;
    traffic_on = 1'b1;
    while (lines.size() > 0 || phy_beats.size() > 0 || expect_returns.size() > 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("reads did not complete");
        break;
      end
    end
    repeat (8) @(posedge clk);
    traffic_on = 1'b0;
    check(expect_events.size() == 0, $sformatf("%0d ECC events missing", expect_events.size()));
    expect_events.delete();
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (check_of_index[i]) check_of_index[i] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Two words of the first beat
    queue_line('{CLEAN, DOUBLE, CLEAN, DOUBLE, CLEAN, CLEAN, CLEAN, CLEAN});
    // One word of the second beat
    queue_line('{CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, DOUBLE, CLEAN});
    // Every word of the first beat, two of the second
    queue_line('{DOUBLE, DOUBLE, DOUBLE, DOUBLE, DOUBLE, DOUBLE, CLEAN, CLEAN});
    // Corrected words beside one and beside two uncorrectable words
    queue_line('{SINGLE, CLEAN, CLEAN, DOUBLE, DOUBLE, SINGLE, CLEAN, POISONED});
    // The last two words of the second beat
    queue_line('{CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, DOUBLE, DOUBLE});
    queue_line('{CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, CLEAN, CLEAN});
    run_lines(4);

    // Back-to-back beats with random faults
    for (int n = 0; n < 400; n++) queue_random_line();
    run_lines(2);
    for (int n = 0; n < 200; n++) queue_random_line();
    run_lines(3);

    check(beats_several > 0 && beats_one > 0, $sformatf(
          "beats with several uncorrectable words %0d, with one %0d", beats_several, beats_one));
    $display("reads %0d, beats logged with several uncorrectable words %0d, with one %0d", issued,
             beats_several, beats_one);
    $display("checks %0d errors %0d", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED: %0d errors, %0d checks", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
