// Miter of kmc_csr_apb against mutant 15, an APB capture that also loads outside the setup cycle.
`include "kmc_defs.vh"

module mutant15 #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pwrite,
    input wire [`KMC_APB_ADDR_W-1:0] apb_paddr,
    input wire [31:0] apb_pwdata,
    input wire [3:0] apb_pstrb,
    input wire [`KMC_MAPCFG_W-1:0] map_cfg,
    input wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_shadow,
    input wire [`KMC_TSET_W-1:0] timing_set0,
    input wire [`KMC_TSET_W-1:0] timing_set1,
    input wire timing_sel,
    input wire [31:0] store_rd_data,
    input wire cnt_present,
    input wire [31:0] cnt_value,
    input wire ecc_enable,
    input wire init_done,
    input wire init_busy,
    input wire init_error,
    input wire switch_busy,
    input wire switch_error,
    input wire [15:0] switch_cost,
    input wire [6:0] irq_status,
    input wire [6:0] irq_enable,
    input wire [15:0] mrr_result,
    input wire [31:0] uc_entry,
    input wire [23:0] train_timeout,
    input wire [`KMC_SCHEDCFG_W-1:0] sched_shadow,
    input wire [`KMC_REFCFG_W-1:0] ref_shadow,
    input wire [63:0] pwr_shadow,
    input wire [31:0] ecc_ctrl_shadow,
    input wire [31:0] ecc_scrub0_shadow,
    input wire [31:0] ecc_scrub1_shadow,
    input wire err_valid,
    input wire err_overflow,
    input wire [`KMC_ECC_ERR_W-1:0] err_entry,
    input wire [1:0] err_channel,
    input wire ref_err_valid,
    input wire ref_err_overflow,
    input wire ref_err_rank,
    input wire [1:0] ref_err_channel
);

  // BOTH COPIES
  wire [31:0] apb_prdata_a, apb_prdata_b;
  wire apb_pready_a, apb_pready_b;
  wire apb_pslverr_a, apb_pslverr_b;
  wire write_ctrl_a, write_ctrl_b;
  wire write_irq_status_a, write_irq_status_b;
  wire write_irq_enable_a, write_irq_enable_b;
  wire write_uc_entry_a, write_uc_entry_b;
  wire write_train_timeout_a, write_train_timeout_b;
  wire write_sched0_a, write_sched0_b;
  wire write_sched1_a, write_sched1_b;
  wire write_ref0_a, write_ref0_b;
  wire write_ref1_a, write_ref1_b;
  wire write_pwr0_a, write_pwr0_b;
  wire write_pwr1_a, write_pwr1_b;
  wire write_ecc_ctrl_a, write_ecc_ctrl_b;
  wire write_ecc_scrub0_a, write_ecc_scrub0_b;
  wire write_ecc_scrub1_a, write_ecc_scrub1_b;
  wire write_err_info_a, write_err_info_b;
  wire write_ref_err_a, write_ref_err_b;
  wire write_map_a, write_map_b;
  wire write_qos_a, write_qos_b;
  wire write_tset_a, write_tset_b;
  wire write_store_a, write_store_b;
  wire commit_a, commit_b;
  wire start_request_a, start_request_b;
  wire switch_request_a, switch_request_b;
  wire store_wr_table_a, store_wr_table_b;
  wire [`KMC_UC_ADDR_W:0] store_index_a, store_index_b;
  wire [31:0] wdata_a, wdata_b;
  wire [31:0] byte_mask_a, byte_mask_b;
  wire [2:0] map_index_a, map_index_b;
  wire [`KMC_PORT_W-1:0] qos_port_a, qos_port_b;
  wire qos_word_a, qos_word_b;
  wire tset_index_a, tset_index_b;
  wire [3:0] tset_word_a, tset_word_b;
  wire [4:0] cnt_index_a, cnt_index_b;

  kmc_csr_apb #(
      .NUM_PORTS(NUM_PORTS)
  ) original (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .map_cfg(map_cfg),
      .qos_shadow(qos_shadow),
      .timing_set0(timing_set0),
      .timing_set1(timing_set1),
      .timing_sel(timing_sel),
      .store_rd_data(store_rd_data),
      .cnt_present(cnt_present),
      .cnt_value(cnt_value),
      .ecc_enable(ecc_enable),
      .init_done(init_done),
      .init_busy(init_busy),
      .init_error(init_error),
      .switch_busy(switch_busy),
      .switch_error(switch_error),
      .switch_cost(switch_cost),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .mrr_result(mrr_result),
      .uc_entry(uc_entry),
      .train_timeout(train_timeout),
      .sched_shadow(sched_shadow),
      .ref_shadow(ref_shadow),
      .pwr_shadow(pwr_shadow),
      .ecc_ctrl_shadow(ecc_ctrl_shadow),
      .ecc_scrub0_shadow(ecc_scrub0_shadow),
      .ecc_scrub1_shadow(ecc_scrub1_shadow),
      .err_valid(err_valid),
      .err_overflow(err_overflow),
      .err_entry(err_entry),
      .err_channel(err_channel),
      .ref_err_valid(ref_err_valid),
      .ref_err_overflow(ref_err_overflow),
      .ref_err_rank(ref_err_rank),
      .ref_err_channel(ref_err_channel),
      .apb_prdata(apb_prdata_a),
      .apb_pready(apb_pready_a),
      .apb_pslverr(apb_pslverr_a),
      .write_ctrl(write_ctrl_a),
      .write_irq_status(write_irq_status_a),
      .write_irq_enable(write_irq_enable_a),
      .write_uc_entry(write_uc_entry_a),
      .write_train_timeout(write_train_timeout_a),
      .write_sched0(write_sched0_a),
      .write_sched1(write_sched1_a),
      .write_ref0(write_ref0_a),
      .write_ref1(write_ref1_a),
      .write_pwr0(write_pwr0_a),
      .write_pwr1(write_pwr1_a),
      .write_ecc_ctrl(write_ecc_ctrl_a),
      .write_ecc_scrub0(write_ecc_scrub0_a),
      .write_ecc_scrub1(write_ecc_scrub1_a),
      .write_err_info(write_err_info_a),
      .write_ref_err(write_ref_err_a),
      .write_map(write_map_a),
      .write_qos(write_qos_a),
      .write_tset(write_tset_a),
      .write_store(write_store_a),
      .commit(commit_a),
      .start_request(start_request_a),
      .switch_request(switch_request_a),
      .store_wr_table(store_wr_table_a),
      .store_index(store_index_a),
      .wdata(wdata_a),
      .byte_mask(byte_mask_a),
      .map_index(map_index_a),
      .qos_port(qos_port_a),
      .qos_word(qos_word_a),
      .tset_index(tset_index_a),
      .tset_word(tset_word_a),
      .cnt_index(cnt_index_a)
  );

  kmc_csr_apb_mutant #(
      .NUM_PORTS(NUM_PORTS)
  ) mutant (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .map_cfg(map_cfg),
      .qos_shadow(qos_shadow),
      .timing_set0(timing_set0),
      .timing_set1(timing_set1),
      .timing_sel(timing_sel),
      .store_rd_data(store_rd_data),
      .cnt_present(cnt_present),
      .cnt_value(cnt_value),
      .ecc_enable(ecc_enable),
      .init_done(init_done),
      .init_busy(init_busy),
      .init_error(init_error),
      .switch_busy(switch_busy),
      .switch_error(switch_error),
      .switch_cost(switch_cost),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .mrr_result(mrr_result),
      .uc_entry(uc_entry),
      .train_timeout(train_timeout),
      .sched_shadow(sched_shadow),
      .ref_shadow(ref_shadow),
      .pwr_shadow(pwr_shadow),
      .ecc_ctrl_shadow(ecc_ctrl_shadow),
      .ecc_scrub0_shadow(ecc_scrub0_shadow),
      .ecc_scrub1_shadow(ecc_scrub1_shadow),
      .err_valid(err_valid),
      .err_overflow(err_overflow),
      .err_entry(err_entry),
      .err_channel(err_channel),
      .ref_err_valid(ref_err_valid),
      .ref_err_overflow(ref_err_overflow),
      .ref_err_rank(ref_err_rank),
      .ref_err_channel(ref_err_channel),
      .apb_prdata(apb_prdata_b),
      .apb_pready(apb_pready_b),
      .apb_pslverr(apb_pslverr_b),
      .write_ctrl(write_ctrl_b),
      .write_irq_status(write_irq_status_b),
      .write_irq_enable(write_irq_enable_b),
      .write_uc_entry(write_uc_entry_b),
      .write_train_timeout(write_train_timeout_b),
      .write_sched0(write_sched0_b),
      .write_sched1(write_sched1_b),
      .write_ref0(write_ref0_b),
      .write_ref1(write_ref1_b),
      .write_pwr0(write_pwr0_b),
      .write_pwr1(write_pwr1_b),
      .write_ecc_ctrl(write_ecc_ctrl_b),
      .write_ecc_scrub0(write_ecc_scrub0_b),
      .write_ecc_scrub1(write_ecc_scrub1_b),
      .write_err_info(write_err_info_b),
      .write_ref_err(write_ref_err_b),
      .write_map(write_map_b),
      .write_qos(write_qos_b),
      .write_tset(write_tset_b),
      .write_store(write_store_b),
      .commit(commit_b),
      .start_request(start_request_b),
      .switch_request(switch_request_b),
      .store_wr_table(store_wr_table_b),
      .store_index(store_index_b),
      .wdata(wdata_b),
      .byte_mask(byte_mask_b),
      .map_index(map_index_b),
      .qos_port(qos_port_b),
      .qos_word(qos_word_b),
      .tset_index(tset_index_b),
      .tset_word(tset_word_b),
      .cnt_index(cnt_index_b)
  );

  // POWER-UP AND RESET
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
    end
  end

  // STATE
  // own check: addr_reg
  // own check: write_reg
  // own check: wdata_reg
  // own check: strb_reg
  // The APB capture registers load again in every access cycle, with the
  // values held since setup, so the copies agree on them while an access is
  // being decoded or answered.
  always @(*) begin
    if (original.access_reg | original.pready_reg) begin
      assert (original.addr_reg == mutant.addr_reg);
      assert (original.write_reg == mutant.write_reg);
      assert (original.wdata_reg == mutant.wdata_reg);
      assert (original.strb_reg == mutant.strb_reg);
    end
  end

  // APB MASTER
  // PENABLE only follows a setup cycle, and the transfer is held until
  // PREADY. A reset ends any transfer in progress.
  reg setup_reg = 1'b0;
  reg waiting_reg = 1'b0;
  reg [`KMC_APB_ADDR_W-1:0] paddr_reg;
  reg pwrite_reg;
  reg [31:0] pwdata_reg;
  reg [3:0] pstrb_reg;
  always @(posedge clk) begin
    setup_reg   <= rst_n & apb_psel & ~apb_penable;
    waiting_reg <= rst_n & apb_psel & apb_penable & ~apb_pready_a;
    paddr_reg   <= apb_paddr;
    pwrite_reg  <= apb_pwrite;
    pwdata_reg  <= apb_pwdata;
    pstrb_reg   <= apb_pstrb;
  end

  always @(*) begin
    if (apb_penable) assume (apb_psel);
    if (after_reset) assume (!apb_penable);
    if (started && (setup_reg | waiting_reg)) begin
      assume (apb_psel & apb_penable);
      assume (apb_paddr == paddr_reg);
      assume (apb_pwrite == pwrite_reg);
      assume (apb_pwdata == pwdata_reg);
      assume (apb_pstrb == pstrb_reg);
    end else if (started && !after_reset) begin
      assume (!apb_penable);
    end
  end
  always @(*) begin
`include "same_state.svh"
  end

  // OUTPUTS

  always @(*) begin
    assert (apb_prdata_a == apb_prdata_b);
    assert (apb_pready_a == apb_pready_b);
    assert (apb_pslverr_a == apb_pslverr_b);
    assert (write_ctrl_a == write_ctrl_b);
    assert (write_irq_status_a == write_irq_status_b);
    assert (write_irq_enable_a == write_irq_enable_b);
    assert (write_uc_entry_a == write_uc_entry_b);
    assert (write_train_timeout_a == write_train_timeout_b);
    assert (write_sched0_a == write_sched0_b);
    assert (write_sched1_a == write_sched1_b);
    assert (write_ref0_a == write_ref0_b);
    assert (write_ref1_a == write_ref1_b);
    assert (write_pwr0_a == write_pwr0_b);
    assert (write_pwr1_a == write_pwr1_b);
    assert (write_ecc_ctrl_a == write_ecc_ctrl_b);
    assert (write_ecc_scrub0_a == write_ecc_scrub0_b);
    assert (write_ecc_scrub1_a == write_ecc_scrub1_b);
    assert (write_err_info_a == write_err_info_b);
    assert (write_ref_err_a == write_ref_err_b);
    assert (write_map_a == write_map_b);
    assert (write_qos_a == write_qos_b);
    assert (write_tset_a == write_tset_b);
    assert (write_store_a == write_store_b);
    assert (commit_a == commit_b);
    assert (start_request_a == start_request_b);
    assert (switch_request_a == switch_request_b);
  end

  // The captured address and data reach the rest of the register file only
  // through an access or the store write that follows it, so only those
  // cycles are compared. The store address is also read in the setup cycle.
  always @(*) begin
    if ((apb_psel & ~apb_penable) | original.access_reg | original.pready_reg) begin
      assert (store_wr_table_a == store_wr_table_b);
      assert (store_index_a == store_index_b);
    end
    if (original.access_reg | original.pready_reg) begin
      assert (wdata_a == wdata_b);
      assert (byte_mask_a == byte_mask_b);
      assert (map_index_a == map_index_b);
      assert (qos_port_a == qos_port_b);
      assert (qos_word_a == qos_word_b);
      assert (tset_index_a == tset_index_b);
      assert (tset_word_a == tset_word_b);
      assert (cnt_index_a == cnt_index_b);
    end
  end

endmodule
