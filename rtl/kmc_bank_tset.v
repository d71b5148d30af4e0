// Timing set in force, its atomic swap and the column timings plus one tick.
`include "kmc_defs.vh"

module kmc_bank_tset (
    input wire clk,
    input wire rst_n,

    // TIMING SETS
    input  wire [`KMC_TSET_W-1:0] timing_set0,
    input  wire [`KMC_TSET_W-1:0] timing_set1,
    input  wire                   swap_req,
    output wire                   swap_done,
    output wire                   timing_sel,
    output wire [`KMC_TSET_W-1:0] timing_active,

    // SWAP CONDITIONS
    input wire all_expired,
    input wire all_closed,
    input wire row_cmd_valid,
    input wire col_cmd_valid,

    // COLUMN TIMINGS FOR SLOT 1
    output wire [8:0] rtp_plus,
    output wire [8:0] wr_plus,
    output wire [8:0] ccds_plus,
    output wire [8:0] ccdl_plus,
    output wire [8:0] wtrs_plus,
    output wire [8:0] wtrl_plus,
    output wire [8:0] rtw_plus,
    output wire [8:0] ccdr_plus
);

  localparam COL_W = 9;

  // SELECT AND SWAP
  reg timing_sel_reg;
  reg swap_done_reg;
  reg [`KMC_TSET_W-1:0] timing_active_reg;
  reg [COL_W-1:0] rtp_plus_reg;
  reg [COL_W-1:0] wr_plus_reg;
  reg [COL_W-1:0] ccds_plus_reg;
  reg [COL_W-1:0] ccdl_plus_reg;
  reg [COL_W-1:0] wtrs_plus_reg;
  reg [COL_W-1:0] wtrl_plus_reg;
  reg [COL_W-1:0] rtw_plus_reg;
  reg [COL_W-1:0] ccdr_plus_reg;

  // A request seen in reset would load the active set from the other input
  // while the select is held at zero, so reset masks it.
  wire swap_fire = rst_n & swap_req & ~swap_done_reg & all_expired & all_closed & ~row_cmd_valid & ~col_cmd_valid;
  wire timing_sel_next = timing_sel_reg ^ swap_fire;
  wire [`KMC_TSET_W-1:0] timing_next = timing_sel_next ? timing_set1 : timing_set0;

  always @(posedge clk) begin
    if (!rst_n) begin
      timing_sel_reg <= 1'b0;
      swap_done_reg  <= 1'b0;
    end else begin
      timing_sel_reg <= timing_sel_next;
      swap_done_reg  <= swap_fire;
    end
  end

  // Load the active set from the selected input every cycle. It needs no
  // reset, because it is valid after one reset cycle.
  always @(posedge clk) begin
    timing_active_reg <= timing_next;
    rtp_plus_reg      <= {1'b0, timing_next[`KMC_T_RTP]} + 1'b1;
    wr_plus_reg       <= {1'b0, timing_next[`KMC_T_WR]} + 1'b1;
    ccds_plus_reg     <= {1'b0, timing_next[`KMC_T_CCDS]} + 1'b1;
    ccdl_plus_reg     <= {1'b0, timing_next[`KMC_T_CCDL]} + 1'b1;
    wtrs_plus_reg     <= {1'b0, timing_next[`KMC_T_WTRS]} + 1'b1;
    wtrl_plus_reg     <= {1'b0, timing_next[`KMC_T_WTRL]} + 1'b1;
    rtw_plus_reg      <= {1'b0, timing_next[`KMC_T_RTW]} + 1'b1;
    ccdr_plus_reg     <= {1'b0, timing_next[`KMC_T_CCDR]} + 1'b1;
  end

  assign timing_sel    = timing_sel_reg;
  assign swap_done     = swap_done_reg;
  assign timing_active = timing_active_reg;
  assign rtp_plus      = rtp_plus_reg;
  assign wr_plus       = wr_plus_reg;
  assign ccds_plus     = ccds_plus_reg;
  assign ccdl_plus     = ccdl_plus_reg;
  assign wtrs_plus     = wtrs_plus_reg;
  assign wtrl_plus     = wtrl_plus_reg;
  assign rtw_plus      = rtw_plus_reg;
  assign ccdr_plus     = ccdr_plus_reg;

endmodule
