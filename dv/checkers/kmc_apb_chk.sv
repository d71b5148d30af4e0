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
    broken[I_NO_READY_IN_RESET] = !rst_n && reset_seen_reg && pready;
  end

  localparam string RULE_KIND = "APB";
  localparam string RULE_NAMES[RULES] = '{
      "enable_without_select",
      "access_after_setup",
      "access_held",
      "payload_stable",
      "enable_drops",
      "read_strobe",
      "wait_limit",
      "no_ready_in_reset"
  };
  localparam bit [RULES-1:0] CHECKED_IN_RESET = RULES'(1) << I_NO_READY_IN_RESET;

`include "kmc_rule_report.svh"

endmodule

bind kmc_apb_driver kmc_apb_chk u_kmc_apb_chk (.*);
