// Replay of a recorded single-build run on its gate-level netlist.
`timescale 1ns / 1ps
`include "kmc_defs.vh"
`include "kmc_gls_ports.vh"

module kmc_gls_tb;

  localparam SHOW_LIMIT = 20;
  localparam PROGRESS_EVERY = 250;

  // CLOCK
  // The recording testbench starts low and rises 870 ps into each 1739 ps
  // cycle, so the replay keeps the same phase.
  reg clk = 1'b0;
  initial begin
    forever begin
      #0.870 clk = 1'b1;
      #0.869 clk = 1'b0;
    end
  end

  // DUT PORTS
  `KMC_GLS_DECLARE_INPUTS()
  `KMC_GLS_DECLARE_OUTPUTS()

  localparam INPUT_W = $bits(`KMC_GLS_INPUTS());
  localparam OUTPUT_W = $bits(`KMC_GLS_OUTPUTS());

  reg  [ INPUT_W-1:0] applied;
  reg  [OUTPUT_W-1:0] expected;
  wire [OUTPUT_W-1:0] actual;
  wire [OUTPUT_W-1:0] care;

  assign `KMC_GLS_INPUTS() = applied;
  assign actual = `KMC_GLS_OUTPUTS();

  kmc_single u_build (
        .clk               (clk),
        .rst_n              (rst_n),
        .s0_axi_awid        (s0_axi_awid),
        .s0_axi_awaddr      (s0_axi_awaddr),
        .s0_axi_awlen       (s0_axi_awlen),
        .s0_axi_awsize      (s0_axi_awsize),
        .s0_axi_awburst     (s0_axi_awburst),
        .s0_axi_awlock      (s0_axi_awlock),
        .s0_axi_awcache     (s0_axi_awcache),
        .s0_axi_awprot      (s0_axi_awprot),
        .s0_axi_awqos       (s0_axi_awqos),
        .s0_axi_awurgent    (s0_axi_awurgent),
        .s0_axi_awvalid     (s0_axi_awvalid),
        .s0_axi_wdata       (s0_axi_wdata),
        .s0_axi_wstrb       (s0_axi_wstrb),
        .s0_axi_wlast       (s0_axi_wlast),
        .s0_axi_wvalid      (s0_axi_wvalid),
        .s0_axi_bready      (s0_axi_bready),
        .s0_axi_arid        (s0_axi_arid),
        .s0_axi_araddr      (s0_axi_araddr),
        .s0_axi_arlen       (s0_axi_arlen),
        .s0_axi_arsize      (s0_axi_arsize),
        .s0_axi_arburst     (s0_axi_arburst),
        .s0_axi_arlock      (s0_axi_arlock),
        .s0_axi_arcache     (s0_axi_arcache),
        .s0_axi_arprot      (s0_axi_arprot),
        .s0_axi_arqos       (s0_axi_arqos),
        .s0_axi_arurgent    (s0_axi_arurgent),
        .s0_axi_arvalid     (s0_axi_arvalid),
        .s0_axi_rready      (s0_axi_rready),
        .apb_psel           (apb_psel),
        .apb_penable        (apb_penable),
        .apb_pwrite         (apb_pwrite),
        .apb_paddr          (apb_paddr),
        .apb_pwdata         (apb_pwdata),
        .apb_pstrb          (apb_pstrb),
        .apb_pprot          (apb_pprot),
        .phy0_rd_valid      (phy0_rd_valid),
        .phy0_rd_data       (phy0_rd_data),
        .phy0_train_ack     (phy0_train_ack),
        .phy0_train_phy_req (phy0_train_phy_req),
        .phy0_freq_ack      (phy0_freq_ack),
        .phy0_ready         (phy0_ready),
        .irq                (irq),
        .s0_axi_awready     (s0_axi_awready),
        .s0_axi_wready      (s0_axi_wready),
        .s0_axi_bid         (s0_axi_bid),
        .s0_axi_bresp       (s0_axi_bresp),
        .s0_axi_bvalid      (s0_axi_bvalid),
        .s0_axi_arready     (s0_axi_arready),
        .s0_axi_rid         (s0_axi_rid),
        .s0_axi_rdata       (s0_axi_rdata),
        .s0_axi_rresp       (s0_axi_rresp),
        .s0_axi_rlast       (s0_axi_rlast),
        .s0_axi_rvalid      (s0_axi_rvalid),
        .apb_prdata         (apb_prdata),
        .apb_pready         (apb_pready),
        .apb_pslverr        (apb_pslverr),
        .phy0_cmd_valid     (phy0_cmd_valid),
        .phy0_cmd_type      (phy0_cmd_type),
        .phy0_cmd_rank      (phy0_cmd_rank),
        .phy0_cmd_bank      (phy0_cmd_bank),
        .phy0_cmd_row       (phy0_cmd_row),
        .phy0_cmd_col       (phy0_cmd_col),
        .phy0_cmd_mra       (phy0_cmd_mra),
        .phy0_cmd_mrd       (phy0_cmd_mrd),
        .phy0_wr_valid      (phy0_wr_valid),
        .phy0_wr_data       (phy0_wr_data),
        .phy0_wr_mask       (phy0_wr_mask),
        .phy0_train_req     (phy0_train_req),
        .phy0_train_step    (phy0_train_step),
        .phy0_freq_req      (phy0_freq_req),
        .phy0_freq_point    (phy0_freq_point),
        .phy0_dram_reset_n  (phy0_dram_reset_n)
  );

  // COMPARED BITS
  // Handshake and status outputs are compared every cycle. A payload is
  // compared only in the cycles where its valid is asserted, as the
  // testbench reads it.
  `KMC_GLS_DECLARE_OUTPUTS(expected_)
  `KMC_GLS_DECLARE_OUTPUTS(care_)

  assign `KMC_GLS_OUTPUTS(expected_) = expected;
  assign care = `KMC_GLS_OUTPUTS(care_);

  assign care_irq = 1'b1;
  assign care_s0_axi_awready = 1'b1;
  assign care_s0_axi_wready = 1'b1;
  assign care_s0_axi_bid = {`KMC_ID_W{expected_s0_axi_bvalid}};
  assign care_s0_axi_bresp = {`KMC_RESP_W{expected_s0_axi_bvalid}};
  assign care_s0_axi_bvalid = 1'b1;
  assign care_s0_axi_arready = 1'b1;
  assign care_s0_axi_rid = {`KMC_ID_W{expected_s0_axi_rvalid}};
  assign care_s0_axi_rdata = {`KMC_DATA_W{expected_s0_axi_rvalid}};
  assign care_s0_axi_rresp = {`KMC_RESP_W{expected_s0_axi_rvalid}};
  assign care_s0_axi_rlast = expected_s0_axi_rvalid;
  assign care_s0_axi_rvalid = 1'b1;
  assign care_apb_prdata = {32{apb_psel & apb_penable & expected_apb_pready}};
  assign care_apb_pready = apb_psel;
  assign care_apb_pslverr = apb_psel & apb_penable & expected_apb_pready;
  assign care_phy0_cmd_valid = {`KMC_SLOTS{1'b1}};
  assign care_phy0_wr_valid = 1'b1;
  assign care_phy0_wr_mask = {`KMC_STRB_W{expected_phy0_wr_valid}};
  assign care_phy0_train_req = 1'b1;
  assign care_phy0_train_step = {4{expected_phy0_train_req}};
  assign care_phy0_freq_req = 1'b1;
  assign care_phy0_freq_point = {2{expected_phy0_freq_req}};
  assign care_phy0_dram_reset_n = 1'b1;

  // A write byte is compared only where the mask lets it through, as the
  // masked bytes of a partial write may come from never written memory.
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `KMC_STRB_W; byte_index = byte_index + 1) begin : g_byte
      assign care_phy0_wr_data[byte_index*8+:8] =
          {8{expected_phy0_wr_valid & ~expected_phy0_wr_mask[byte_index]}};
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < `KMC_SLOTS; slot = slot + 1) begin : g_slot
      wire valid = expected_phy0_cmd_valid[slot];
      assign care_phy0_cmd_type[slot*`KMC_CMD_W+:`KMC_CMD_W] = {`KMC_CMD_W{valid}};
      assign care_phy0_cmd_rank[slot*`KMC_RANK_W+:`KMC_RANK_W] = {`KMC_RANK_W{valid}};
      assign care_phy0_cmd_bank[slot*`KMC_BANK_W+:`KMC_BANK_W] = {`KMC_BANK_W{valid}};
      assign care_phy0_cmd_row[slot*`KMC_ROW_W+:`KMC_ROW_W] = {`KMC_ROW_W{valid}};
      assign care_phy0_cmd_col[slot*`KMC_LCOL_W+:`KMC_LCOL_W] = {`KMC_LCOL_W{valid}};
      assign care_phy0_cmd_mra[slot*`KMC_MRA_W+:`KMC_MRA_W] = {`KMC_MRA_W{valid}};
      assign care_phy0_cmd_mrd[slot*`KMC_MRD_W+:`KMC_MRD_W] = {`KMC_MRD_W{valid}};
    end
  endgenerate

  // FLOP STATE AT RESET RELEASE
  integer reset_flops;
  integer reset_unknown;
  integer other_flops;
  integer other_unknown;
  integer register_unknown;
  integer register_clear;
  integer unmatched_flops;
  integer unmatched_unknown;
  integer start_seed;
  reg     show_other;
  `include "kmc_gls_flops.vh"

  // START STATE
  // The flop models of the random build load start_value once, before the
  // first clock edge. Flops with a reset are left unknown.
  initial begin
    show_other = $test$plusargs("show_other");
`ifdef KMC_GLS_RANDOM
    if (!$value$plusargs("start_seed=%d", start_seed)) begin
      $display("GLS FAILED: no +start_seed=<n> for the random build");
      $finish;
    end
    start_flops;
    $display("flops without a reset start at random values, seed %0d", start_seed);
`else
    if ($test$plusargs("start_seed")) begin
      $display("GLS FAILED: +start_seed needs the random build");
      $finish;
    end
    $display("every flop starts unknown");
`endif
  end

  // REPLAY
  integer trace_file;
  integer status;
  integer cycle;
  integer mismatches;
  integer released;
  reg [1023:0] trace_name;

  task show_mismatch;
    integer bit_index;
    begin
      $display("cycle %0d outputs differ from the recording", cycle);
      for (bit_index = OUTPUT_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (care[bit_index] && actual[bit_index] !== expected[bit_index]) begin
          $display("  output bit %0d is %b, recorded %b", bit_index, actual[bit_index],
                   expected[bit_index]);
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) begin
      $display("GLS FAILED: no +trace=<file>");
      $finish;
    end
    trace_file = $fopen(trace_name, "r");
    if (trace_file == 0) begin
      $display("GLS FAILED: cannot open %0s", trace_name);
      $finish;
    end

    // The first recorded inputs also stand for the time before the first sample
    status = $fscanf(trace_file, "%h %h\n", applied, expected);
    if (status != 2) begin
      $display("GLS FAILED: empty trace");
      $finish;
    end
    status = $rewind(trace_file);

    cycle = 0;
    mismatches = 0;
    released = 0;
    while (!$feof(trace_file)) begin
      @(negedge clk);
      status = $fscanf(trace_file, "%h %h\n", applied, expected);
      if (status != 2) begin
        $display("GLS FAILED: cannot read trace line %0d", cycle + 1);
        $finish;
      end
      #0.4;

      if (((actual ^ expected) & care) !== {OUTPUT_W{1'b0}}) begin
        mismatches = mismatches + 1;
        if (mismatches <= SHOW_LIMIT) show_mismatch;
      end

      if (!released && rst_n === 1'b1) begin
        released = 1;
        check_flops;
        $display("reset released at cycle %0d: %0d of %0d flops with a reset unknown, %0d of %0d without one unknown",
                 cycle, reset_unknown, reset_flops, other_unknown, other_flops);
        $display("%0d of %0d flops without an RTL register unknown", unmatched_unknown, unmatched_flops);
      end
      cycle = cycle + 1;
      if (cycle % PROGRESS_EVERY == 0) begin
        $display("cycle %0d, %0d with differing outputs", cycle, mismatches);
        $fflush;
      end
    end

    $display("replayed %0d cycles, %0d with differing outputs", cycle, mismatches);
    if (!released) $display("GLS FAILED: reset never released");
    else if (reset_flops == 0) $display("GLS FAILED: no flop with a reset found");
    else if (reset_unknown != 0) $display("GLS FAILED: flops with a reset are unknown after reset");
    else if (mismatches != 0) $display("GLS FAILED: outputs differ from the recording");
    else $display("GLS PASSED");
    $finish;
  end

endmodule
