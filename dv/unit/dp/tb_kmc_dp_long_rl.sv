`include "kmc_defs.vh"

module tb_kmc_dp_long_rl;

  // RL is an 8-bit cycle count, and the PHY may return read data at any
  // latency. At 150 cycles and one RD every two cycles, 70 reads are in
  // flight before the first beat returns.
  localparam READS = 70;
  localparam READ_LATENCY = 150;
  localparam RD_SPACING = 2;
  localparam TIMEOUT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rd_issue_valid;
  logic [`KMC_CTAG_W-1:0] rd_issue_ctag;
  logic ret_valid;
  logic [`KMC_PORT_W-1:0] ret_port;
  logic [`KMC_TAG_W-1:0] ret_tag;
  logic ret_beat;
  logic [`KMC_RESP_W-1:0] ret_resp;
  logic [`KMC_DATA_W-1:0] ret_data;
  logic phy_rd_valid;
  logic [`KMC_DATA_W-1:0] phy_rd_data;

  always #5 clk = ~clk;

  kmc_dp #(
      .NUM_PORTS(4)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_latency   (8'd8),
      .wd_valid        (1'b0),
      .wd_data         ('0),
      .wd_strb         ('0),
      .wbuf_valid      (1'b0),
      .wbuf_slot       ('0),
      .wbuf_merge      (1'b0),
      .merge_done_valid(),
      .merge_done_slot (),
      .wr_issue_valid  (1'b0),
      .wr_issue_slot   ('0),
      .wr_done_valid   (),
      .wr_done_slot    (),
      .rd_issue_valid  (rd_issue_valid),
      .rd_issue_mrr    (1'b0),
      .rd_issue_ctag   (rd_issue_ctag),
      .fwd_valid       (1'b0),
      .fwd_slot        ('0),
      .fwd_entry       ('0),
      .fwd_ctag        ('0),
      .fwd_done_valid  (),
      .fwd_done_slot   (),
      .fwd_done_entry  (),
      .ret_valid       (ret_valid),
      .ret_port        (ret_port),
      .ret_tag         (ret_tag),
      .ret_beat        (ret_beat),
      .ret_resp        (ret_resp),
      .ret_data        (ret_data),
      .mrr_valid       (),
      .mrr_ctag        (),
      .mrr_data        (),
      .phy_wr_valid    (),
      .phy_wr_data     (),
      .phy_wr_mask     (),
      .phy_rd_valid    (phy_rd_valid),
      .phy_rd_data     (phy_rd_data),
      .ecc_on          (1'b0),
      .rd_issue_kind   (2'd0),
      .rd_issue_index  (5'd0),
      .rd_issue_rank   ('0),
      .rd_issue_bank   ('0),
      .rd_issue_row    ('0),
      .rd_issue_lcol   ('0),
      .rd_issue_target ('0),
      .wr_issue_ecc    (1'b0),
      .wr_issue_index  (5'd0),
      .wr_issue_sub    (3'd0),
      .ib_valid        (1'b0),
      .ib_half         (1'b0),
      .ib_slot         ('0),
      .ib_data         ('0),
      .ib_mask         ('0),
      .ib_ready        (),
      .int_done_valid  (),
      .int_done_slot   (),
      .look_valid      (),
      .look_index      (),
      .look_sub        (),
      .look_check      (64'd0),
      .fill_valid      (),
      .fill_index      (),
      .fill_half       (),
      .fill_data       (),
      .upd_valid       (),
      .upd_index       (),
      .upd_sub         (),
      .upd_check       (),
      .upd_words       (),
      .upd_ready       (1'b1),
      .ev_ecc_corr     (),
      .ev_ecc_uncorr   (),
      .ev_ecc_poison   (),
      .rmw_done_valid  (),
      .rmw_done_slot   (),
      .rmw_done_poison (),
      .ecc_log_valid   (),
      .ecc_log         ()
  );

  // READ DATA PATTERN
  function automatic logic [`KMC_DATA_W-1:0] beat_pattern(int read, int beat);
    logic [`KMC_DATA_W-1:0] value;
    for (int word = 0; word < `KMC_DATA_W / 32; word++) begin
      value[word*32+:32] = 32'h5A00_0000 ^ (read << 12) ^ (beat << 8) ^ word;
    end
    return value;
  endfunction

  // ISSUE AND PHY RETURN
  // The PHY returns each read's two beats READ_LATENCY cycles after its RD,
  // in command order, as a fixed read latency does.
  longint cycle = 0;
  int issued = 0;
  longint return_cycle[READS];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_issue_valid <= 1'b0;
      rd_issue_ctag  <= '0;
    end else if (issued < READS && cycle % RD_SPACING == 0) begin
      rd_issue_valid <= 1'b1;
      rd_issue_ctag  <= `KMC_CTAG_W'(issued);
      return_cycle[issued] = cycle + 1 + READ_LATENCY;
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
  // Every read must come back with both beats, its own data and OKAY.
  bit beat_seen[READS][2];
  int returned_beats = 0;
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n && ret_valid) begin
      automatic int read = {ret_port, ret_tag};
      automatic int beat = ret_beat;
      if (read >= READS) begin
        $display("ERROR: return for unknown tag %0d beat %0d", read, beat);
        errors++;
      end else begin
        if (beat_seen[read][beat]) begin
          $display("ERROR: read %0d beat %0d returned twice", read, beat);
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
        beat_seen[read][beat] = 1'b1;
      end
      returned_beats++;
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (cycle >= TIMEOUT);

    for (int read = 0; read < READS; read++) begin
      for (int beat = 0; beat < 2; beat++) begin
        if (!beat_seen[read][beat]) begin
          $display("ERROR: read %0d beat %0d never returned", read, beat);
          errors++;
        end
      end
    end
    $display("%0d reads issued, %0d beats returned, %0d errors", issued, returned_beats, errors);
    if (issued == READS && returned_beats == 2 * READS && errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
