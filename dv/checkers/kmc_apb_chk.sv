module kmc_apb_chk #(
    parameter int ADDR_W = 12,
    parameter int MAX_WAIT = 1,  // cycles PREADY may stay low in the access phase
    parameter bit FATAL = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,
    // Read data and error carry no handshake rule and are taken for a complete port list.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      31:0] prdata,
    input logic              pslverr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              pready
);

  localparam int PAYLOAD_W = 1 + ADDR_W + 32 + 4 + 3;
  localparam int WAIT_W = $clog2(MAX_WAIT + 2);

  // PHASES
  logic setup, access, done;
  logic [PAYLOAD_W-1:0] payload;
  assign setup   = psel && !penable;
  assign access  = psel && penable;
  assign done    = access && pready;
  assign payload = {pwrite, paddr, pwdata, pstrb, pprot};

  logic setup_reg, waiting_reg, done_reg;
  logic [PAYLOAD_W-1:0] payload_reg;
  logic [WAIT_W-1:0] wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_reg   <= 1'b0;
      waiting_reg <= 1'b0;
      done_reg    <= 1'b0;
      wait_reg    <= '0;
    end else begin
      setup_reg   <= setup;
      waiting_reg <= access && !pready;
      done_reg    <= done;
      wait_reg    <= (access && !pready) ? wait_reg + 1'b1 : '0;
    end
    payload_reg <= payload;
  end

  // The reset check starts at the second reset edge, when the design has seen reset once.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) reset_seen_reg <= !rst_n;

  // RULES
  localparam int I_ENABLE_WITHOUT_SELECT = 0;
  localparam int I_ACCESS_AFTER_SETUP = 1;
  localparam int I_ACCESS_HELD = 2;
  localparam int I_PAYLOAD_STABLE = 3;
  localparam int I_ENABLE_DROPS = 4;
  localparam int I_READ_STROBE = 5;
  localparam int I_WAIT_LIMIT = 6;
  localparam int I_NO_READY_IN_RESET = 7;
  localparam int RULES = 8;

  logic [RULES-1:0] broken;
  always_comb begin
    broken = '0;
    broken[I_ENABLE_WITHOUT_SELECT] = penable && !psel;
    broken[I_ACCESS_AFTER_SETUP] = setup_reg && !access;
    broken[I_ACCESS_HELD] = waiting_reg && !access;
    broken[I_PAYLOAD_STABLE] = (setup_reg || waiting_reg) && payload != payload_reg;
    broken[I_ENABLE_DROPS] = done_reg && penable;
    broken[I_READ_STROBE] = psel && !pwrite && pstrb != '0;
    broken[I_WAIT_LIMIT] = access && !pready && int'(wait_reg) >= MAX_WAIT;
  end

  logic broken_in_reset;
  assign broken_in_reset = !rst_n && reset_seen_reg && pready;

  // REPORTING
  int unsigned concurrent_fails[RULES];
  int unsigned immediate_fails [RULES];

  function automatic void report(input int unsigned index, input bit immediate, input string name);
    if (index >= RULES) return;
    if (immediate) immediate_fails[index]++;
    else concurrent_fails[index]++;
    if (FATAL) $error("%m: APB rule %s broken", name);
    else if (!immediate) $display("%m: APB rule %s broken at %0t", name, $time);
  endfunction

  `define KMC_APB_PROPERTY(name, index) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !broken[index]) \
    else report(index, 1'b0, `"name`");

  `KMC_APB_PROPERTY(enable_without_select, I_ENABLE_WITHOUT_SELECT)
  `KMC_APB_PROPERTY(access_after_setup, I_ACCESS_AFTER_SETUP)
  `KMC_APB_PROPERTY(access_held, I_ACCESS_HELD)
  `KMC_APB_PROPERTY(payload_stable, I_PAYLOAD_STABLE)
  `KMC_APB_PROPERTY(enable_drops, I_ENABLE_DROPS)
  `KMC_APB_PROPERTY(read_strobe, I_READ_STROBE)
  `KMC_APB_PROPERTY(wait_limit, I_WAIT_LIMIT)

  `undef KMC_APB_PROPERTY

  // Checked while in reset, so it has no disable
  no_ready_in_reset :
  assert property (@(posedge clk) !broken_in_reset)
  else report(I_NO_READY_IN_RESET, 1'b0, "no_ready_in_reset");

  // IMMEDIATE FORM FOR FORMAL
  `define KMC_APB_ASSERT(name, index) \
  name: assert (!broken[index]) else report(index, 1'b1, `"name`");

  always @(posedge clk) begin : immediate
    no_ready_in_reset :
    assert (!broken_in_reset)
    else report(I_NO_READY_IN_RESET, 1'b1, "no_ready_in_reset");
    if (rst_n) begin
      `KMC_APB_ASSERT(enable_without_select, I_ENABLE_WITHOUT_SELECT)
      `KMC_APB_ASSERT(access_after_setup, I_ACCESS_AFTER_SETUP)
      `KMC_APB_ASSERT(access_held, I_ACCESS_HELD)
      `KMC_APB_ASSERT(payload_stable, I_PAYLOAD_STABLE)
      `KMC_APB_ASSERT(enable_drops, I_ENABLE_DROPS)
      `KMC_APB_ASSERT(read_strobe, I_READ_STROBE)
      `KMC_APB_ASSERT(wait_limit, I_WAIT_LIMIT)
    end
  end

  `undef KMC_APB_ASSERT

endmodule
