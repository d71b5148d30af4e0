`include "kmc_defs.vh"
`include "kmc_dp_tb.svh"

module tb_kmc_dp_rl #(
    parameter int READS = 600,
    parameter int READ_LATENCY = 255,
    parameter int LATENCY_SPREAD = 6,
    parameter int MIN_IN_FLIGHT = 128,
    parameter int PATTERN_BYTE = 8'hC3  // top byte of every data word
);

  // At RL 255 and one RD every two cycles, 128 reads are in flight, and
  // every further RD meets the second beat of the oldest one. The PHY
  // returns the first half of the reads at exactly RL and the second half
  // at random latencies up to RL, in command order. unit_dp_long_rl sets a
  // fixed 150 cycles for 70 reads instead, so every read is in flight
  // before the first beat returns.
  localparam RD_SPACING = 2;
  localparam TAGS = 1 << `KMC_CTAG_W;
  localparam TIMEOUT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  `KMC_DP_READ_SIGNALS

  always #5 clk = ~clk;

  kmc_dp #(
      .NUM_PORTS(4)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_latency   (8'd8),
      `KMC_DP_READ_PORTS,
      `KMC_DP_NO_WRITES,
      `KMC_DP_NO_ECC_READS,
      `KMC_DP_NO_ECC_WRITES
  );

  // READ DATA PATTERN
  function automatic logic [`KMC_DATA_W-1:0] beat_pattern(int read, int beat);
    logic [`KMC_DATA_W-1:0] value;
    for (int word = 0; word < `KMC_DATA_W / 32; word++) begin
      value[word*32+:32] = {8'(PATTERN_BYTE), 24'h0} ^ (read << 12) ^ (beat << 8) ^ word;
    end
    return value;
  endfunction

  // ISSUE AND PHY RETURN
  // A first beat comes no earlier than one cycle after the second beat of
  // the read before, and no later than READ_LATENCY cycles after its RD.
  longint cycle = 0;
  int issued = 0;
  longint return_cycle[READS];
  longint last_beat_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_issue_valid <= 1'b0;
      rd_issue_ctag  <= '0;
    end else if (issued < READS && cycle % RD_SPACING == 0) begin
      automatic int spread = issued < READS / 2 ? 0 : LATENCY_SPREAD;
      automatic longint due = cycle + 1 + READ_LATENCY - $urandom_range(spread);
      if (due <= last_beat_cycle) due = last_beat_cycle + 1;
      rd_issue_valid <= 1'b1;
      rd_issue_ctag  <= `KMC_CTAG_W'(issued % TAGS);
      return_cycle[issued] = due;
      last_beat_cycle = due + 1;
      issued++;
    end else begin
      rd_issue_valid <= 1'b0;
    end
  end

  int phy_read = 0;
  int phy_beat = 0;

  always @(posedge clk) begin
    phy_rd_valid <= 1'b0;
    phy_rd_data  <= '0;
    if (rst_n && phy_read < issued && cycle + 1 >= return_cycle[phy_read] + phy_beat) begin
      phy_rd_valid <= 1'b1;
      phy_rd_data  <= beat_pattern(phy_read, phy_beat);
      if (phy_beat == 1) begin
        phy_beat = 0;
        phy_read++;
      end else begin
        phy_beat = 1;
      end
    end
  end

  // RETURN CHECK
  // Reads return in command order, each with both beats, its own tag and
  // its own data.
  int returned_beats = 0;
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n && ret_valid) begin
      automatic int read = returned_beats / 2;
      automatic int beat = returned_beats % 2;
      if (read >= READS) begin
        $display("ERROR: return beyond the last read");
        errors++;
      end else begin
        if (int'({ret_port, ret_tag}) != read % TAGS || int'(ret_beat) != beat) begin
          $display("ERROR: read %0d beat %0d returned as tag %0d beat %0d", read, beat,
                   {ret_port, ret_tag}, ret_beat);
          errors++;
        end
        if (ret_data !== beat_pattern(read, beat)) begin
          $display("ERROR: read %0d beat %0d returned wrong data", read, beat);
          errors++;
        end
        if (ret_resp !== `KMC_RESP_OKAY) begin
          $display("ERROR: read %0d beat %0d returned response %0d", read, beat, ret_resp);
          errors++;
        end
      end
      returned_beats++;
    end
  end

  // Reads in flight as the testbench counts them
  int in_flight = 0;
  int most_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      in_flight = issued - phy_read;
      if (in_flight > most_in_flight) most_in_flight = in_flight;
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (cycle >= TIMEOUT);

    $display("%0d reads issued, %0d beats returned, at most %0d reads in flight, %0d errors",
             issued, returned_beats, most_in_flight, errors);
    if (issued == READS && returned_beats == 2 * READS && most_in_flight >= MIN_IN_FLIGHT &&
        errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
