// Open state and row of every bank, rank power state and the per-bank timers.
`include "kmc_defs.vh"

module kmc_bank_state (
    input wire clk,
    input wire rst_n,

    // TIMINGS
    input wire [ 7:0] t_rc,
    input wire [ 7:0] t_rcd,
    input wire [ 7:0] t_ras,
    input wire [ 7:0] t_rppb,
    input wire [11:0] t_rfcpb,
    input wire [ 8:0] rtp_plus,
    input wire [ 8:0] wr_plus,

    // DECODED PICKS
    input wire row_act,
    input wire row_pre,
    input wire row_prea,
    input wire row_pde,
    input wire row_pdx,
    input wire row_sre,
    input wire row_srx,
    input wire col_rd,
    input wire col_wr,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] row_bank_sel,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] row_refreshed,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] col_bank_sel,
    input wire [`KMC_RANKS-1:0] row_rank_sel,
    input wire [`KMC_ROW_W-1:0] row_cmd_row,

    // BANK TIMERS
    output wire [`KMC_RANKS*`KMC_BANKS*8-1:0] rc_left,
    output wire [`KMC_RANKS*`KMC_BANKS*8-1:0] rcd_left,
    output wire [`KMC_RANKS*`KMC_BANKS*8-1:0] ras_left,
    output wire [`KMC_RANKS*`KMC_BANKS*8-1:0] rp_left,
    output wire [`KMC_RANKS*`KMC_BANKS*9-1:0] rtp_left,
    output wire [`KMC_RANKS*`KMC_BANKS*9-1:0] wrr_left,
    output wire [`KMC_RANKS*`KMC_BANKS*12-1:0] rfcpb_left,
    output wire bank_timers_expired,

    // STATE
    output wire [`KMC_RANKS*`KMC_BANKS-1:0] open_next,
    output wire [`KMC_RANKS-1:0] pd_next,
    output wire [`KMC_RANKS-1:0] sr_next,
    output wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    output wire [`KMC_RANKS*`KMC_BANKS*`KMC_ROW_W-1:0] bank_row,
    output wire [`KMC_RANKS-1:0] rank_pd,
    output wire [`KMC_RANKS-1:0] rank_sr
);

  localparam NR = `KMC_RANKS;
  localparam NBR = `KMC_BANKS;
  localparam NB = NR * NBR;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;

  // Timer widths. Column fields carry one extra tick for slot 1.
  localparam SHORT_W = 8;
  localparam COL_W = 9;
  localparam LONG_W = 12;

  // PER-BANK TIMERS
  wire [NB*7-1:0] bank_expired;

  genvar b;

  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank
      wire act_here = row_act & row_bank_sel[b];

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rc (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (act_here),
          .value    (t_rc),
          .remaining(rc_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+0])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rcd (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (act_here),
          .value    (t_rcd),
          .remaining(rcd_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+1])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_ras (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (act_here),
          .value    (t_ras),
          .remaining(ras_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+2])
      );

      kmc_bank_timer #(
          .WIDTH(SHORT_W)
      ) u_rp (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_pre & row_bank_sel[b]),
          .value    (t_rppb),
          .remaining(rp_left[b*SHORT_W+:SHORT_W]),
          .expired  (bank_expired[b*7+3])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_rtp (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_rd & col_bank_sel[b]),
          .value    (rtp_plus),
          .remaining(rtp_left[b*COL_W+:COL_W]),
          .expired  (bank_expired[b*7+4])
      );

      kmc_bank_timer #(
          .WIDTH(COL_W)
      ) u_wr (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (col_wr & col_bank_sel[b]),
          .value    (wr_plus),
          .remaining(wrr_left[b*COL_W+:COL_W]),
          .expired  (bank_expired[b*7+5])
      );

      kmc_bank_timer #(
          .WIDTH(LONG_W)
      ) u_rfcpb (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (row_refreshed[b]),
          .value    (t_rfcpb),
          .remaining(rfcpb_left[b*LONG_W+:LONG_W]),
          .expired  (bank_expired[b*7+6])
      );
    end
  endgenerate

  // BANK AND RANK STATE
  reg [      NB-1:0] open_reg;
  reg [NB*ROW_W-1:0] row_reg;
  reg [      NR-1:0] pd_reg;
  reg [      NR-1:0] sr_reg;

  genvar r;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_open
      localparam integer RANK = b >> BANK_W;
      assign open_next[b] = (row_act & row_bank_sel[b]) |
                (open_reg[b] & ~(row_pre & row_bank_sel[b]) & ~(row_prea & row_rank_sel[RANK]));
    end
    for (r = 0; r < NR; r = r + 1) begin : g_power
      assign pd_next[r] = (row_pde & row_rank_sel[r]) | (pd_reg[r] & ~(row_pdx & row_rank_sel[r]));
      assign sr_next[r] = (row_sre & row_rank_sel[r]) | (sr_reg[r] & ~(row_srx & row_rank_sel[r]));
    end
  endgenerate

  integer bank_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {NB{1'b0}};
      row_reg  <= {(NB * ROW_W) {1'b0}};
      pd_reg   <= {NR{1'b0}};
      sr_reg   <= {NR{1'b0}};
    end else begin
      open_reg <= open_next;
      pd_reg   <= pd_next;
      sr_reg   <= sr_next;
      for (bank_index = 0; bank_index < NB; bank_index = bank_index + 1) begin
        if (row_act && row_bank_sel[bank_index]) begin
          row_reg[bank_index*ROW_W+:ROW_W] <= row_cmd_row;
        end
      end
    end
  end

  assign bank_open           = open_reg;
  assign bank_row            = row_reg;
  assign rank_pd             = pd_reg;
  assign rank_sr             = sr_reg;
  assign bank_timers_expired = &bank_expired;

endmodule
