// Miter of kmc_csr against mutant 15, an APB capture that also loads outside the setup cycle.
`include "kmc_defs.vh"

module mutant15 #(
    parameter NUM_PORTS = 4,
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT = 1
) (
    input wire clk,
    input wire rst_n,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pwrite,
    input wire [`KMC_APB_ADDR_W-1:0] apb_paddr,
    input wire [31:0] apb_pwdata,
    input wire [3:0] apb_pstrb,
    input wire timing_sel,
    input wire [31:0] store_rd_data,
    input wire init_busy,
    input wire init_done,
    input wire init_error,
    input wire ev_train_timeout,
    input wire [15:0] mrr_result,
    input wire [NUM_CHANNELS-1:0] ev_rd,
    input wire [NUM_CHANNELS-1:0] ev_wr,
    input wire [NUM_CHANNELS-1:0] ev_ref,
    input wire [NUM_PORTS-1:0] ev_decerr,
    input wire switch_busy,
    input wire switch_done,
    input wire switch_refused,
    input wire [15:0] switch_cost,
    input wire [NUM_CHANNELS*3-1:0] ev_ecc_corr,
    input wire [NUM_CHANNELS*3-1:0] ev_ecc_uncorr,
    input wire [NUM_CHANNELS-1:0] ev_ecc_poison,
    input wire [NUM_CHANNELS-1:0] ev_scrub_corr,
    input wire [NUM_CHANNELS-1:0] ev_scrub_drop,
    input wire [NUM_CHANNELS-1:0] ecc_log_valid,
    input wire [NUM_CHANNELS*`KMC_ECC_LOG_W-1:0] ecc_log,
    input wire [NUM_CHANNELS-1:0] ev_ref_postponed,
    input wire [NUM_CHANNELS-1:0] ev_ref_pullin,
    input wire [NUM_CHANNELS-1:0] slot0_valid,
    input wire [NUM_CHANNELS*`KMC_CMD_W-1:0] slot0_type,
    input wire [NUM_CHANNELS-1:0] grant_valid,
    input wire [NUM_CHANNELS*`KMC_PORT_W-1:0] grant_port,
    input wire [NUM_CHANNELS-1:0] grant_write
);

  // BOTH COPIES
  wire [31:0] apb_prdata_a, apb_prdata_b;
  wire apb_pready_a, apb_pready_b;
  wire apb_pslverr_a, apb_pslverr_b;
  wire irq_a, irq_b;
  wire [`KMC_MAPCFG_W-1:0] map_cfg_a, map_cfg_b;
  wire ecc_enable_a, ecc_enable_b;
  wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg_a, qos_cfg_b;
  wire [`KMC_SCHEDCFG_W-1:0] sched_cfg_a, sched_cfg_b;
  wire [`KMC_REFCFG_W-1:0] ref_cfg_a, ref_cfg_b;
  wire [`KMC_TSET_W-1:0] timing_set0_a, timing_set0_b;
  wire [`KMC_TSET_W-1:0] timing_set1_a, timing_set1_b;
  wire init_start_a, init_start_b;
  wire [31:0] uc_entry_a, uc_entry_b;
  wire [23:0] train_timeout_a, train_timeout_b;
  wire store_wr_valid_a, store_wr_valid_b;
  wire store_wr_table_a, store_wr_table_b;
  wire [`KMC_UC_ADDR_W:0] store_index_a, store_index_b;
  wire [31:0] store_wr_data_a, store_wr_data_b;

  kmc_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .ECC_PRESENT(ECC_PRESENT)
  ) original (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata_a),
      .apb_pready(apb_pready_a),
      .apb_pslverr(apb_pslverr_a),
      .irq(irq_a),
      .map_cfg(map_cfg_a),
      .ecc_enable(ecc_enable_a),
      .qos_cfg(qos_cfg_a),
      .sched_cfg(sched_cfg_a),
      .ref_cfg(ref_cfg_a),
      .timing_set0(timing_set0_a),
      .timing_set1(timing_set1_a),
      .timing_sel(timing_sel),
      .init_start(init_start_a),
      .uc_entry(uc_entry_a),
      .train_timeout(train_timeout_a),
      .store_wr_valid(store_wr_valid_a),
      .store_wr_table(store_wr_table_a),
      .store_index(store_index_a),
      .store_wr_data(store_wr_data_a),
      .store_rd_data(store_rd_data),
      .init_busy(init_busy),
      .init_done(init_done),
      .init_error(init_error),
      .ev_train_timeout(ev_train_timeout),
      .mrr_result(mrr_result),
      .ev_rd(ev_rd),
      .ev_wr(ev_wr),
      .ev_ref(ev_ref),
      .ev_decerr(ev_decerr),
      .switch_busy(switch_busy),
      .switch_done(switch_done),
      .switch_refused(switch_refused),
      .switch_cost(switch_cost),
      .ev_ecc_corr(ev_ecc_corr),
      .ev_ecc_uncorr(ev_ecc_uncorr),
      .ev_ecc_poison(ev_ecc_poison),
      .ev_scrub_corr(ev_scrub_corr),
      .ev_scrub_drop(ev_scrub_drop),
      .ecc_log_valid(ecc_log_valid),
      .ecc_log(ecc_log),
      .ev_ref_postponed(ev_ref_postponed),
      .ev_ref_pullin(ev_ref_pullin),
      .slot0_valid(slot0_valid),
      .slot0_type(slot0_type),
      .grant_valid(grant_valid),
      .grant_port(grant_port),
      .grant_write(grant_write)
  );

  kmc_csr_mutant #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .ECC_PRESENT(ECC_PRESENT)
  ) mutant (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata_b),
      .apb_pready(apb_pready_b),
      .apb_pslverr(apb_pslverr_b),
      .irq(irq_b),
      .map_cfg(map_cfg_b),
      .ecc_enable(ecc_enable_b),
      .qos_cfg(qos_cfg_b),
      .sched_cfg(sched_cfg_b),
      .ref_cfg(ref_cfg_b),
      .timing_set0(timing_set0_b),
      .timing_set1(timing_set1_b),
      .timing_sel(timing_sel),
      .init_start(init_start_b),
      .uc_entry(uc_entry_b),
      .train_timeout(train_timeout_b),
      .store_wr_valid(store_wr_valid_b),
      .store_wr_table(store_wr_table_b),
      .store_index(store_index_b),
      .store_wr_data(store_wr_data_b),
      .store_rd_data(store_rd_data),
      .init_busy(init_busy),
      .init_done(init_done),
      .init_error(init_error),
      .ev_train_timeout(ev_train_timeout),
      .mrr_result(mrr_result),
      .ev_rd(ev_rd),
      .ev_wr(ev_wr),
      .ev_ref(ev_ref),
      .ev_decerr(ev_decerr),
      .switch_busy(switch_busy),
      .switch_done(switch_done),
      .switch_refused(switch_refused),
      .switch_cost(switch_cost),
      .ev_ecc_corr(ev_ecc_corr),
      .ev_ecc_uncorr(ev_ecc_uncorr),
      .ev_ecc_poison(ev_ecc_poison),
      .ev_scrub_corr(ev_scrub_corr),
      .ev_scrub_drop(ev_scrub_drop),
      .ecc_log_valid(ecc_log_valid),
      .ecc_log(ecc_log),
      .ev_ref_postponed(ev_ref_postponed),
      .ev_ref_pullin(ev_ref_pullin),
      .slot0_valid(slot0_valid),
      .slot0_type(slot0_type),
      .grant_valid(grant_valid),
      .grant_port(grant_port),
      .grant_write(grant_write)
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
    assert (irq_a == irq_b);
    assert (map_cfg_a == map_cfg_b);
    assert (ecc_enable_a == ecc_enable_b);
    assert (qos_cfg_a == qos_cfg_b);
    assert (sched_cfg_a == sched_cfg_b);
    assert (ref_cfg_a == ref_cfg_b);
    assert (timing_set0_a == timing_set0_b);
    assert (timing_set1_a == timing_set1_b);
    assert (init_start_a == init_start_b);
    assert (uc_entry_a == uc_entry_b);
    assert (train_timeout_a == train_timeout_b);
    assert (store_wr_valid_a == store_wr_valid_b);
  end

  // The store address and data are used by kmc_init only with a store write,
  // and by the register read of an access, so only those cycles are compared.
  always @(*) begin
    if (store_wr_valid_a | original.access_reg | original.pready_reg) begin
      assert (store_wr_table_a == store_wr_table_b);
      assert (store_index_a == store_index_b);
      assert (store_wr_data_a == store_wr_data_b);
    end
  end

endmodule
