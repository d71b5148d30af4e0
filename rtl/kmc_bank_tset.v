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
  localparam FIELD_W = 12;
  localparam QUIET_W = FIELD_W + 1;
  localparam SHORT_FIELDS = 20;  // tRCD to tCKE, eight bits each from bit 0
  localparam LONG_FIELDS = 4;  // tRFCab, tRFCpb, tXSR and tSR, sixteen bits apart from bit 160
  localparam RELATION_MSB = 239;  // last bit of tpbR2act
  localparam [QUIET_W-1:0] TICKS_PER_CYCLE = 2;

  // A relation of the new set is met once the old interval and the quiet
  // time since it ran out cover the new interval
  function automatic covers;
    input [QUIET_W-1:0] quiet_ticks;
    input [FIELD_W-1:0] old_ticks;
    input [FIELD_W-1:0] new_ticks;
    begin
      covers = ({2'b00, old_ticks} + {1'b0, quiet_ticks}) >= {2'b00, new_ticks};
    end
  endfunction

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

  // QUIET TIME
  // Ticks since every interval of the set in force ran out with no command
  // placed, or since the last swap. Every command before that has then been
  // apart from a later one by its interval in the set in force plus this
  // time. It restarts at a swap, because a command before it may have run
  // under a value of the other set that was rewritten since.
  reg [QUIET_W-1:0] quiet_reg;
  wire quiet_cycle = all_expired & ~row_cmd_valid & ~col_cmd_valid;

  // NEW SET MARGIN
  // Commands after the swap are judged by the new set, also against those
  // placed before it, so the swap waits until the quiet time covers every
  // relation that the new set lengthens. The long relation fields leave
  // four bits of their words free.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RELATION_MSB:0] timing_other = timing_sel_reg ? timing_set0[RELATION_MSB:0] : timing_set1[RELATION_MSB:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHORT_FIELDS+LONG_FIELDS+1:0] field_met;

  genvar field;
  generate
    for (field = 0; field < SHORT_FIELDS; field = field + 1) begin : g_short
      assign field_met[field] = covers(
          quiet_reg, {4'd0, timing_active_reg[field*8+:8]}, {4'd0, timing_other[field*8+:8]}
      );
    end
    for (field = 0; field < LONG_FIELDS; field = field + 1) begin : g_long
      assign field_met[SHORT_FIELDS+field] = covers(
          quiet_reg, timing_active_reg[160+field*16+:FIELD_W], timing_other[160+field*16+:FIELD_W]
      );
    end
  endgenerate

  assign field_met[SHORT_FIELDS+LONG_FIELDS] = covers(
      quiet_reg, {4'd0, timing_active_reg[`KMC_T_PBR2PBR]}, {4'd0, timing_other[`KMC_T_PBR2PBR]}
  );
  assign field_met[SHORT_FIELDS+LONG_FIELDS+1] = covers(
      quiet_reg, {4'd0, timing_active_reg[`KMC_T_PBR2ACT]}, {4'd0, timing_other[`KMC_T_PBR2ACT]}
  );

  // A request seen in reset would load the active set from the other input
  // while the select is held at zero, so reset masks it.
  wire swap_fire = rst_n & swap_req & ~swap_done_reg & all_expired & all_closed & ~row_cmd_valid & ~col_cmd_valid &
      (&field_met);
  wire timing_sel_next = timing_sel_reg ^ swap_fire;
  wire [`KMC_TSET_W-1:0] timing_next = timing_sel_next ? timing_set1 : timing_set0;

  always @(posedge clk) begin
    if (!rst_n || !quiet_cycle || swap_fire) begin
      quiet_reg <= {QUIET_W{1'b0}};
    end else if (!quiet_reg[QUIET_W-1]) begin
      quiet_reg <= quiet_reg + TICKS_PER_CYCLE;
    end
  end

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
