module kmc_reset_chk #(
    parameter int NUM_PORTS = 4,
    parameter int ADDR_W = 12,
    parameter bit FATAL = 1'b1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 irq,
    input  logic [NUM_PORTS-1:0] s_axi_awvalid,
    input  logic [NUM_PORTS-1:0] s_axi_awready,
    input  logic [NUM_PORTS-1:0] s_axi_wvalid,
    input  logic [NUM_PORTS-1:0] s_axi_wready,
    input  logic [NUM_PORTS-1:0] s_axi_arvalid,
    input  logic [NUM_PORTS-1:0] s_axi_arready,
    input  logic                 apb_psel,
    input  logic                 apb_penable,
    input  logic                 apb_pwrite,
    input  logic [   ADDR_W-1:0] apb_paddr,
    input  logic [         31:0] apb_pwdata,
    input  logic [          3:0] apb_pstrb,
    input  logic [         31:0] apb_prdata,
    input  logic                 apb_pready,
    input  logic                 apb_pslverr,
    output logic [         31:0] releases,   // resets ended
    output logic [         31:0] first_apb,  // of them, with an APB setup phase in the first cycle
    output logic [         31:0] first_ar,
    output logic [         31:0] first_aw,
    output logic [         31:0] first_w
);

  localparam bit [ADDR_W-3:0] WORD_CTRL = 'h004 >> 2;
  localparam bit [ADDR_W-3:0] WORD_STATUS = 'h008 >> 2;
  localparam bit [ADDR_W-3:0] WORD_IRQ_ENABLE = 'h014 >> 2;
  localparam int IRQ_MARGIN = 2;  // STATUS.init_done to IRQ_STATUS, then IRQ_STATUS to irq

  // PHASES
  logic axi_ready;
  logic setup, access, done;
  logic first_cycle;
  assign axi_ready = |s_axi_awready || |s_axi_wready || |s_axi_arready;
  assign setup = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;
  assign done = access && apb_pready;

  // These two are never reset, because they look across rst_n. The first sample of the
  // first reset is not checked, as outputs start from any value.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_reg = 1'b0;
  logic in_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
    in_reset_reg <= !rst_n;
  end
  assign first_cycle = rst_n && in_reset_reg;

  // SOFTWARE VIEW SINCE THE LAST RESET
  logic        init_start_reg;
  logic        irq_enable_reg;  // IRQ_ENABLE.init_done as last written
  logic        setup_reg;
  logic        waiting_reg;
  logic [31:0] now_reg;
  logic [31:0] setup_at_reg;
  logic        ready_seen_reg;
  logic [31:0] ready_at_reg;
  logic [ 1:0] ready_age_reg;
  logic        enable_at_ready_reg;
  logic        irq_seen_reg;

  logic        write_done;
  logic        status_zero;
  assign write_done = done && apb_pwrite && !apb_pslverr && apb_pstrb[0];
  assign status_zero = done && !apb_pwrite && !apb_pslverr && apb_paddr[ADDR_W-1:2] == WORD_STATUS &&
      !apb_prdata[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_start_reg      <= 1'b0;
      irq_enable_reg      <= 1'b0;
      setup_reg           <= 1'b0;
      waiting_reg         <= 1'b0;
      now_reg             <= '0;
      setup_at_reg        <= '0;
      ready_seen_reg      <= 1'b0;
      ready_at_reg        <= '0;
      ready_age_reg       <= '0;
      enable_at_ready_reg <= 1'b0;
      irq_seen_reg        <= 1'b0;
    end else begin
      now_reg     <= now_reg + 1'b1;
      setup_reg   <= setup;
      waiting_reg <= access && !apb_pready;
      if (setup) setup_at_reg <= now_reg;
      if (write_done && apb_paddr[ADDR_W-1:2] == WORD_CTRL && apb_pwdata[0]) init_start_reg <= 1'b1;
      if (write_done && apb_paddr[ADDR_W-1:2] == WORD_IRQ_ENABLE) irq_enable_reg <= apb_pwdata[0];
      if (axi_ready && !ready_seen_reg) begin
        ready_seen_reg      <= 1'b1;
        ready_at_reg        <= now_reg;
        ready_age_reg       <= 2'd1;
        enable_at_ready_reg <= irq_enable_reg;
      end else if (ready_seen_reg && ready_age_reg != 2'd3) begin
        ready_age_reg <= ready_age_reg + 1'b1;
      end
      if (irq) irq_seen_reg <= 1'b1;
    end
  end

  // FIRST-CYCLE COUNTS
  always_ff @(posedge clk) begin
    if (!reset_seen_reg) begin
      releases  <= '0;
      first_apb <= '0;
      first_ar  <= '0;
      first_aw  <= '0;
      first_w   <= '0;
    end else if (first_cycle) begin
      releases  <= releases + 1'b1;
      first_apb <= first_apb + 32'(setup);
      first_ar  <= first_ar + 32'(|s_axi_arvalid);
      first_aw  <= first_aw + 32'(|s_axi_awvalid);
      first_w   <= first_w + 32'(|s_axi_wvalid);
    end
  end

  // RULES
  localparam int I_READY_IN_RESET = 0;
  localparam int I_READY_BEFORE_START = 1;
  localparam int I_READY_BEFORE_STATUS = 2;
  localparam int I_READY_BEFORE_IRQ = 3;
  localparam int I_APB_FIRST_WAIT = 4;
  localparam int I_APB_SECOND_WAIT = 5;
  localparam int RULES = 6;

  logic [RULES-1:0] broken;
  always_comb begin
    broken = '0;
    broken[I_READY_IN_RESET] = !rst_n && reset_seen_reg && (axi_ready || apb_pready);
    broken[I_READY_BEFORE_START] = rst_n && axi_ready && !init_start_reg;
    broken[I_READY_BEFORE_STATUS] = rst_n && status_zero && ready_seen_reg &&
        ready_at_reg <= setup_at_reg;
    broken[I_READY_BEFORE_IRQ] = rst_n && ready_seen_reg && enable_at_ready_reg &&
        ready_age_reg == 2'(IRQ_MARGIN) && !irq_seen_reg && !irq;
    broken[I_APB_FIRST_WAIT] = rst_n && setup_reg && access && apb_pready;
    broken[I_APB_SECOND_WAIT] = rst_n && waiting_reg && access && !apb_pready;
  end

  localparam string RULE_KIND = "reset";
  localparam string RULE_NAMES[RULES] = '{
      "no_ready_in_reset",
      "no_axi_ready_before_init_start",
      "no_axi_ready_while_status_shows_init",
      "no_axi_ready_before_init_irq",
      "apb_first_access_cycle_waits",
      "apb_second_access_cycle_ends"
  };
  localparam bit [RULES-1:0] CHECKED_IN_RESET = '1;

`include "kmc_rule_report.svh"

endmodule
