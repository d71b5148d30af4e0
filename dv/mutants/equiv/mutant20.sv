// Miter of kmc_axi_port_wbuf against mutant 20, entry done bits that reset to ones.
`include "kmc_defs.vh"

module mutant20 #(
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire accept_enable,
    input wire aw_fire,
    input wire [`KMC_ID_W-1:0] aw_id,
    input wire run_valid,
    input wire [`KMC_LINE_ADDR_W-1:0] run_line,
    input wire [5:0] run_offset,
    input wire [2:0] run_size,
    input wire [5:0] run_last_beat,
    input wire run_burst_end,
    input wire run_keep,
    input wire run_repeat,
    input wire [`KMC_QOS_W-1:0] run_qos,
    input wire run_urgent,
    input wire [2:0] run_burst,
    input wire [`KMC_DATA_W-1:0] s_axi_wdata,
    input wire [`KMC_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wvalid,
    input wire line_take,
    input wire line_decerr,
    input wire [NUM_CHANNELS-1:0] grant_valid,
    input wire [NUM_CHANNELS*3-1:0] grant_entry,
    input wire [NUM_CHANNELS-1:0] wdone_valid,
    input wire [NUM_CHANNELS*`KMC_TAG_W-1:0] wdone_tag,
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] wdone_resp,
    input wire s_axi_bready
);

  // BOTH COPIES
  wire burst_available_a, burst_available_b;
  wire [2:0] burst_pick_a, burst_pick_b;
  wire run_take_a, run_take_b;
  wire s_axi_wready_a, s_axi_wready_b;
  wire line_valid_a, line_valid_b;
  wire [`KMC_LINE_ADDR_W-1:0] line_addr_a, line_addr_b;
  wire [2:0] line_entry_a, line_entry_b;
  wire [`KMC_QOS_W-1:0] line_qos_a, line_qos_b;
  wire line_urgent_a, line_urgent_b;
  wire [`KMC_LINE_MASK_W-1:0] line_mask_a, line_mask_b;
  wire [NUM_CHANNELS-1:0] wd_valid_a, wd_valid_b;
  wire [NUM_CHANNELS*`KMC_DATA_W-1:0] wd_data_a, wd_data_b;
  wire [NUM_CHANNELS*`KMC_STRB_W-1:0] wd_strb_a, wd_strb_b;
  wire [`KMC_ID_W-1:0] s_axi_bid_a, s_axi_bid_b;
  wire [`KMC_RESP_W-1:0] s_axi_bresp_a, s_axi_bresp_b;
  wire s_axi_bvalid_a, s_axi_bvalid_b;

  kmc_axi_port_wbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) original (
      .clk(clk),
      .rst_n(rst_n),
      .accept_enable(accept_enable),
      .aw_fire(aw_fire),
      .aw_id(aw_id),
      .burst_available(burst_available_a),
      .burst_pick(burst_pick_a),
      .run_valid(run_valid),
      .run_line(run_line),
      .run_offset(run_offset),
      .run_size(run_size),
      .run_last_beat(run_last_beat),
      .run_burst_end(run_burst_end),
      .run_keep(run_keep),
      .run_repeat(run_repeat),
      .run_qos(run_qos),
      .run_urgent(run_urgent),
      .run_burst(run_burst),
      .run_take(run_take_a),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready_a),
      .line_valid(line_valid_a),
      .line_addr(line_addr_a),
      .line_entry(line_entry_a),
      .line_qos(line_qos_a),
      .line_urgent(line_urgent_a),
      .line_mask(line_mask_a),
      .line_take(line_take),
      .line_decerr(line_decerr),
      .grant_valid(grant_valid),
      .grant_entry(grant_entry),
      .wd_valid(wd_valid_a),
      .wd_data(wd_data_a),
      .wd_strb(wd_strb_a),
      .wdone_valid(wdone_valid),
      .wdone_tag(wdone_tag),
      .wdone_resp(wdone_resp),
      .s_axi_bid(s_axi_bid_a),
      .s_axi_bresp(s_axi_bresp_a),
      .s_axi_bvalid(s_axi_bvalid_a),
      .s_axi_bready(s_axi_bready)
  );

  kmc_axi_port_wbuf_mutant #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) mutant (
      .clk(clk),
      .rst_n(rst_n),
      .accept_enable(accept_enable),
      .aw_fire(aw_fire),
      .aw_id(aw_id),
      .burst_available(burst_available_b),
      .burst_pick(burst_pick_b),
      .run_valid(run_valid),
      .run_line(run_line),
      .run_offset(run_offset),
      .run_size(run_size),
      .run_last_beat(run_last_beat),
      .run_burst_end(run_burst_end),
      .run_keep(run_keep),
      .run_repeat(run_repeat),
      .run_qos(run_qos),
      .run_urgent(run_urgent),
      .run_burst(run_burst),
      .run_take(run_take_b),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready_b),
      .line_valid(line_valid_b),
      .line_addr(line_addr_b),
      .line_entry(line_entry_b),
      .line_qos(line_qos_b),
      .line_urgent(line_urgent_b),
      .line_mask(line_mask_b),
      .line_take(line_take),
      .line_decerr(line_decerr),
      .grant_valid(grant_valid),
      .grant_entry(grant_entry),
      .wd_valid(wd_valid_b),
      .wd_data(wd_data_b),
      .wd_strb(wd_strb_b),
      .wdone_valid(wdone_valid),
      .wdone_tag(wdone_tag),
      .wdone_resp(wdone_resp),
      .s_axi_bid(s_axi_bid_b),
      .s_axi_bresp(s_axi_bresp_b),
      .s_axi_bvalid(s_axi_bvalid_b),
      .s_axi_bready(s_axi_bready)
  );

  // POWER-UP AND RESET
  localparam ENTRIES = 8;
  // Memories are left out of the generated lists
  localparam DONE_BODY_DEPTH = 8;
  localparam BURSTS = 8;
  integer body;
  reg started = 1'b0;
  reg after_reset = 1'b0;
  always @(posedge clk) begin
    started     <= 1'b1;
    after_reset <= ~rst_n;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
`include "power_up.svh"
      for (body = 0; body < ENTRIES; body = body + 1)
        assume (original.entry_burst_reg[body] == mutant.entry_burst_reg[body]);
      for (body = 0; body < NUM_CHANNELS; body = body + 1)
        assume (original.first_entry_reg[body] == mutant.first_entry_reg[body]);
      for (body = 0; body < NUM_CHANNELS; body = body + 1)
        assume (original.second_entry_reg[body] == mutant.second_entry_reg[body]);
      for (body = 0; body < NUM_CHANNELS; body = body + 1)
        assume (original.wd_data_reg[body] == mutant.wd_data_reg[body]);
      for (body = 0; body < NUM_CHANNELS; body = body + 1)
        assume (original.wd_strb_reg[body] == mutant.wd_strb_reg[body]);
      for (body = 0; body < BURSTS; body = body + 1)
        assume (original.burst_id_reg[body] == mutant.burst_id_reg[body]);
      for (body = 0; body < BURSTS; body = body + 1)
        assume (original.burst_dep_reg[body] == mutant.burst_dep_reg[body]);
      for (body = 0; body < BURSTS; body = body + 1)
        assume (original.burst_pending_reg[body] == mutant.burst_pending_reg[body]);
      for (body = 0; body < DONE_BODY_DEPTH; body = body + 1)
        assume (original.u_filled.body[body] == mutant.u_filled.body[body]);
    end
  end

  // STATE
  // same memory: entry_burst_reg first_entry_reg second_entry_reg
  // same memory: wd_data_reg wd_strb_reg burst_id_reg burst_dep_reg burst_pending_reg u_filled.body
  // own check: entry_done_reg entry_sent_reg
  // A free entry's sent and done bits are read by nothing, and a grant or
  // done naming a free entry can still set them, so the copies are held
  // equal there only while the entry is allocated. The allocation clears
  // both bits in both copies.
  integer entry;
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (original.entry_alloc_reg[entry]) begin
        assert (original.entry_done_reg[entry] == mutant.entry_done_reg[entry]);
        assert (original.entry_sent_reg[entry] == mutant.entry_sent_reg[entry]);
      end
    end
  end
  always @(*) begin
`include "same_state.svh"
    for (body = 0; body < ENTRIES; body = body + 1)
      assert (original.entry_burst_reg[body] == mutant.entry_burst_reg[body]);
    for (body = 0; body < NUM_CHANNELS; body = body + 1)
      assert (original.first_entry_reg[body] == mutant.first_entry_reg[body]);
    for (body = 0; body < NUM_CHANNELS; body = body + 1)
      assert (original.second_entry_reg[body] == mutant.second_entry_reg[body]);
    for (body = 0; body < NUM_CHANNELS; body = body + 1)
      assert (original.wd_data_reg[body] == mutant.wd_data_reg[body]);
    for (body = 0; body < NUM_CHANNELS; body = body + 1)
      assert (original.wd_strb_reg[body] == mutant.wd_strb_reg[body]);
    for (body = 0; body < BURSTS; body = body + 1)
      assert (original.burst_id_reg[body] == mutant.burst_id_reg[body]);
    for (body = 0; body < BURSTS; body = body + 1)
      assert (original.burst_dep_reg[body] == mutant.burst_dep_reg[body]);
    for (body = 0; body < BURSTS; body = body + 1)
      assert (original.burst_pending_reg[body] == mutant.burst_pending_reg[body]);
    for (body = 0; body < DONE_BODY_DEPTH; body = body + 1)
      assert (original.u_filled.body[body] == mutant.u_filled.body[body]);
  end

  // OUTPUTS

  always @(*) begin
    assert (burst_available_a == burst_available_b);
    assert (burst_pick_a == burst_pick_b);
    assert (run_take_a == run_take_b);
    assert (s_axi_wready_a == s_axi_wready_b);
    assert (line_valid_a == line_valid_b);
    assert (line_addr_a == line_addr_b);
    assert (line_entry_a == line_entry_b);
    assert (line_qos_a == line_qos_b);
    assert (line_urgent_a == line_urgent_b);
    assert (line_mask_a == line_mask_b);
    assert (wd_valid_a == wd_valid_b);
    assert (wd_data_a == wd_data_b);
    assert (wd_strb_a == wd_strb_b);
    assert (s_axi_bid_a == s_axi_bid_b);
    assert (s_axi_bresp_a == s_axi_bresp_b);
    assert (s_axi_bvalid_a == s_axi_bvalid_b);
  end

endmodule
