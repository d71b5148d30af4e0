// Assertions bound to kmc_csr.
`include "kmc_defs.vh"

module kmc_csr_chk #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               apb_psel,
    input wire                               apb_penable,
    input wire                               apb_pwrite,
    input wire [        `KMC_APB_ADDR_W-1:0] apb_paddr,
    input wire [                       31:0] apb_pwdata,
    input wire [                        3:0] apb_pstrb,
    input wire                               apb_pready,
    input wire                               apb_pslverr,
    input wire                               irq,
    input wire                               init_start,
    input wire                               init_busy,
    input wire                               init_done,
    input wire                               store_wr_valid,
    input wire                               ecc_enable,
    input wire [                        6:0] irq_status_reg,
    input wire [                        6:0] irq_enable_reg,
    input wire                               commit,
    input wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_shadow_reg,
    input wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg,
    input wire [        `KMC_SCHEDCFG_W-1:0] sched_shadow_reg,
    input wire [        `KMC_SCHEDCFG_W-1:0] sched_cfg,
    input wire [          `KMC_REFCFG_W-1:0] ref_shadow_reg,
    input wire [          `KMC_REFCFG_W-1:0] ref_cfg,
    input wire [                       63:0] pwr_shadow_reg,
    input wire [          `KMC_PWRCFG_W-1:0] pwr_cfg,
    input wire [                       31:0] ecc_ctrl_shadow_reg,
    input wire [                       31:0] ecc_scrub0_shadow_reg,
    input wire [                       31:0] ecc_scrub1_shadow_reg,
    input wire [          `KMC_ECCCFG_W-1:0] ecc_cfg,
    input wire                               switch_start,
    input wire                               err_valid_reg,
    input wire [         `KMC_ECC_LOG_W-1:0] err_entry_reg,
    input wire                               log_free,
    input wire                               ref_err_valid_reg,
    input wire                               ref_err_rank_reg,
    input wire [                        1:0] ref_err_channel_reg,
    input wire                               ref_log_free
);

  localparam SHADOW_W = `KMC_SCHEDCFG_W + `KMC_REFCFG_W + `KMC_PWRCFG_W + `KMC_ECCCFG_W;

  wire setup = apb_psel & ~apb_penable;
  wire access = apb_psel & apb_penable;
  wire [6:0] irq_pending = irq_status_reg & irq_enable_reg;

  // CONCURRENT FORM
  // Master side
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // Slave side
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> access);
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) access && !apb_pready |=> apb_pready);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |=> !init_start);
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> !init_busy && !init_done);
  // A store write lands in the PREADY cycle, and is refused if a routine has
  // started since its access cycle
  a_store_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_valid |-> apb_pslverr == init_busy);
  a_store_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_valid |=> !store_wr_valid);
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(|irq_pending));
  a_no_ecc_enable :
  assert property (@(posedge clk) ECC_PRESENT == 0 |-> !ecc_enable);
  a_commit_all :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> qos_cfg == $past(
      qos_shadow_reg
  ) && sched_cfg == $past(
      sched_shadow_reg
  ) && ref_cfg == $past(
      ref_shadow_reg
  ) && pwr_cfg == $past(
      pwr_shadow_reg
  ) && ecc_cfg == $past(
      {ecc_scrub1_shadow_reg, ecc_scrub0_shadow_reg, ecc_ctrl_shadow_reg}
  ));
  a_active_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(
      qos_cfg
  ) && $stable(
      sched_cfg
  ) && $stable(
      ref_cfg
  ) && $stable(
      pwr_cfg
  ) && $stable(
      ecc_cfg
  ));
  a_switch_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) switch_start |=> !switch_start);
  a_error_log_held :
  assert property (@(posedge clk) disable iff (!rst_n) !log_free |=> err_valid_reg && $stable(
      err_entry_reg
  ));
  a_refresh_log_held :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_log_free |=> ref_err_valid_reg && $stable(
      {ref_err_rank_reg, ref_err_channel_reg}
  ));

  // IMMEDIATE FORM
  reg past_valid = 1'b0;
  reg past_setup;
  reg past_wait;
  reg past_start;
  reg past_store_write;
  reg past_irq_pending;
  reg past_commit;
  reg [`KMC_APB_ADDR_W+36:0] past_request;
  reg [NUM_PORTS*`KMC_QOSCFG_W-1:0] past_qos;
  reg past_switch_start;
  reg past_log_held;
  reg [`KMC_ECC_LOG_W-1:0] past_err_entry;
  reg past_ref_log_held;
  reg [2:0] past_ref_entry;
  reg [SHADOW_W-1:0] past_shadows;
  reg [SHADOW_W-1:0] past_actives;

  wire [`KMC_APB_ADDR_W+36:0] request = {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb};
  wire [SHADOW_W-1:0] shadows = {
    sched_shadow_reg,
    ref_shadow_reg,
    pwr_shadow_reg,
    ecc_scrub1_shadow_reg,
    ecc_scrub0_shadow_reg,
    ecc_ctrl_shadow_reg
  };
  wire [SHADOW_W-1:0] actives = {sched_cfg, ref_cfg, pwr_cfg, ecc_cfg};

  always @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
    past_setup       <= setup;
    past_wait        <= access & ~apb_pready;
    past_start       <= init_start;
    past_store_write <= store_wr_valid;
    past_irq_pending <= |irq_pending;
    past_commit      <= commit;
    past_request     <= request;
    past_qos         <= commit ? qos_shadow_reg : qos_cfg;
    past_shadows     <= shadows;
    past_actives     <= actives;
    past_switch_start <= switch_start;
    past_log_held    <= ~log_free;
    past_err_entry   <= err_entry_reg;
    past_ref_log_held <= ~ref_log_free;
    past_ref_entry   <= {ref_err_rank_reg, ref_err_channel_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!apb_pready);
    end else begin
      assert (!apb_pready || access);
      assert (!init_start || (!init_busy && !init_done));
      assert (!store_wr_valid || apb_pslverr == init_busy);
      assert (ECC_PRESENT != 0 || !ecc_enable);
      if (past_valid) begin
        assert (!past_setup || access);
        assert (!past_setup || request == past_request);
        assert (!past_wait || apb_pready);
        assert (!past_start || !init_start);
        assert (!past_store_write || !store_wr_valid);
        assert (irq == past_irq_pending);
        assert (qos_cfg == past_qos);
        assert (actives == (past_commit ? past_shadows : past_actives));
        assert (!past_switch_start || !switch_start);
        assert (!past_log_held || (err_valid_reg && err_entry_reg == past_err_entry));
        assert (!past_ref_log_held ||
                (ref_err_valid_reg && {ref_err_rank_reg, ref_err_channel_reg} == past_ref_entry));
      end
    end
  end

endmodule

bind kmc_csr kmc_csr_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .ECC_PRESENT (ECC_PRESENT)
) u_kmc_csr_chk (
    .irq_status_reg       (irq_status),
    .irq_enable_reg       (irq_enable),
    .qos_shadow_reg       (qos_shadow),
    .sched_shadow_reg     (sched_shadow),
    .ref_shadow_reg       (ref_shadow),
    .pwr_shadow_reg       (pwr_shadow),
    .ecc_ctrl_shadow_reg  (ecc_ctrl_shadow),
    .ecc_scrub0_shadow_reg(ecc_scrub0_shadow),
    .ecc_scrub1_shadow_reg(ecc_scrub1_shadow),
    .err_valid_reg        (err_valid),
    .err_entry_reg        (err_entry),
    .log_free             (u_irq.log_free),
    .ref_err_valid_reg    (ref_err_valid),
    .ref_err_rank_reg     (ref_err_rank),
    .ref_err_channel_reg  (ref_err_channel),
    .ref_log_free         (u_irq.ref_log_free),
    .*
);
