module tb_kmc_ecc_code;

  localparam WORDS = 4;
  localparam CLEAN = 0;
  localparam CORRECTED = 1;
  localparam UNCORRECTABLE = 2;
  localparam POISON = 8'h03;

  import "DPI-C" function byte unsigned kmc_secded_encode(input longint unsigned data);
  import "DPI-C" function int kmc_secded_decode(
    input longint unsigned data,
    input byte unsigned check,
    output longint unsigned fixed
  );

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ENCODER UNDER TEST
  logic [63:0] enc_data;
  logic [7:0] enc_check;

  kmc_ecc_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  // DECODER UNDER TEST
  logic [WORDS*64-1:0] dec_data;
  logic [WORDS*8-1:0] dec_check;
  logic [WORDS*64-1:0] dec_fixed;
  logic [WORDS-1:0] dec_corrected;
  logic [WORDS-1:0] dec_uncorrectable;

  kmc_ecc_dec #(
      .WORDS(WORDS)
  ) u_dec (
      .clk          (clk),
      .data         (dec_data),
      .check        (dec_check),
      .fixed_data   (dec_fixed),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  int errors = 0;
  int encodes = 0;
  int decodes = 0;
  int seen_status[3];

  // Words queued for the decoder, four a cycle
  longint unsigned pend_data[$];
  byte unsigned pend_check[$];

  task automatic check_encode(input longint unsigned data);
    byte unsigned expect_check;
    enc_data = data;
    #1;
    expect_check = kmc_secded_encode(data);
    encodes++;
    if (enc_check !== expect_check) begin
      errors++;
      if (errors < 10) $display("ERROR encode %016h: got %02h, expected %02h", data, enc_check, expect_check);
    end
  endtask

  // Push one beat of up to four queued words and check it a cycle later
  task automatic decode_beat();
    longint unsigned data[WORDS];
    byte unsigned check[WORDS];
    for (int w = 0; w < WORDS; w++) begin
      if (pend_data.size() > 0) begin
        data[w]  = pend_data.pop_front();
        check[w] = pend_check.pop_front();
      end else begin
        data[w]  = 64'h0;
        check[w] = 8'h0;
      end
      dec_data[w*64+:64] = data[w];
      dec_check[w*8+:8]  = check[w];
    end
    @(posedge clk);
    #1;
    for (int w = 0; w < WORDS; w++) begin
      longint unsigned expect_fixed;
      int status;
      int got;
      status = kmc_secded_decode(data[w], check[w], expect_fixed);
      got = dec_uncorrectable[w] ? UNCORRECTABLE : dec_corrected[w] ? CORRECTED : CLEAN;
      decodes++;
      seen_status[status]++;
      if (dec_corrected[w] && dec_uncorrectable[w]) begin
        errors++;
        $display("ERROR decode %016h/%02h: corrected and uncorrectable together", data[w], check[w]);
      end else if (got != status ||
                   (status != UNCORRECTABLE && dec_fixed[w*64+:64] !== expect_fixed)) begin
        errors++;
        if (errors < 10)
          $display("ERROR decode %016h/%02h: got status %0d data %016h, expected %0d %016h", data[w],
                   check[w], got, dec_fixed[w*64+:64], status, expect_fixed);
      end
    end
  endtask

  task automatic queue_word(input longint unsigned data, input byte unsigned check);
    pend_data.push_back(data);
    pend_check.push_back(check);
    if (pend_data.size() == WORDS) decode_beat();
  endtask

  function automatic longint unsigned random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Flip bit 0..63 of the data or 64..71 of the check byte
  task automatic flip(inout longint unsigned data, inout byte unsigned check, input int position);
    if (position < 64) data[position] = ~data[position];
    else check[position-64] = ~check[position-64];
  endtask

  initial begin
    longint unsigned samples[$];
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    dec_data  = '0;
    dec_check = '0;
    samples   = '{64'h0, ~64'h0, 64'h0123_4567_89AB_CDEF, 64'h8000_0000_0000_0001};
    for (int k = 0; k < 4; k++) samples.push_back(random_word());

    // ENCODE
    for (int b = 0; b < 64; b++) check_encode(64'h1 << b);
    foreach (samples[s]) check_encode(samples[s]);
    for (int k = 0; k < 2000; k++) check_encode(random_word());

    // CLEAN AND SINGLE-BIT ERRORS
    foreach (samples[s]) begin
      byte unsigned good;
      good = kmc_secded_encode(samples[s]);
      queue_word(samples[s], good);
      for (int position = 0; position < 72; position++) begin
        longint unsigned data;
        byte unsigned check;
        data  = samples[s];
        check = good;
        flip(data, check, position);
        queue_word(data, check);
      end
    end

    // DOUBLE-BIT ERRORS, EVERY PAIR OF THE 72 BITS
    for (int s = 0; s < 3; s++) begin
      byte unsigned good;
      good = kmc_secded_encode(samples[s]);
      for (int first = 0; first < 72; first++) begin
        for (int second = first + 1; second < 72; second++) begin
          longint unsigned data;
          byte unsigned check;
          data  = samples[s];
          check = good;
          flip(data, check, first);
          flip(data, check, second);
          queue_word(data, check);
        end
      end
    end

    // POISONED WORDS AND RANDOM CORRUPTION
    foreach (samples[s]) queue_word(samples[s], kmc_secded_encode(samples[s]) ^ POISON);
    for (int k = 0; k < 4000; k++) queue_word(random_word(), 8'($urandom()));
    while (pend_data.size() > 0) decode_beat();

    $display("encodes %0d, decodes %0d (clean %0d, corrected %0d, uncorrectable %0d), errors %0d",
             encodes, decodes, seen_status[CLEAN], seen_status[CORRECTED], seen_status[UNCORRECTABLE],
             errors);
    if (errors == 0 && seen_status[CORRECTED] >= 576 && seen_status[UNCORRECTABLE] >= 7668)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
