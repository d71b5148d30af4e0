`include "kmc_defs.vh"

module kmc_bank_formal (
    input wire                   clk,
    input wire [`KMC_TSET_W-1:0] timing_set0,
    input wire [`KMC_TSET_W-1:0] timing_set1,
    input wire                   swap_req,
    input wire                   row_cmd_valid,
    input wire [ `KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank_free,
    input wire                   row_cmd_bank_low,
    input wire [ `KMC_ROW_W-1:0] row_cmd_row,
    input wire                   col_cmd_valid,
    input wire                   col_cmd_write,
    input wire [`KMC_RANK_W-1:0] col_cmd_rank_free,
    input wire                   col_cmd_bank_low,
    input wire [`KMC_LCOL_W-1:0] col_cmd_lcol,
    input wire [`KMC_CTAG_W-1:0] col_cmd_ctag
);

  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam NR = `KMC_RANKS;
  localparam BANK_W = `KMC_BANK_W;
  localparam [7:0] SHORT_MAX = 8'd12;
  localparam [7:0] FAW_MAX = 8'd24;
  localparam [11:0] REF_MAX = 12'd16;

  // RESET
  // Reset is held for two cycles, because the active set is loaded through
  // the select flop, which is itself unknown before the first reset cycle.
  reg [1:0] reset_count = 2'd0;
  always @(posedge clk) if (reset_count != 2'd2) reset_count <= reset_count + 2'd1;
  wire rst_n = reset_count == 2'd2;
  wire started = rst_n;

  // REDUCED SIZE
  // Rank 0 and banks 0 and 4 only, so the other banks never hold a token.
  // The two banks sit in bank groups 0 and 1, which gives the column
  // relations a same-group and an other-group case. The rank proof takes
  // bank 0 of both ranks instead, for the rank-to-rank relations, because
  // both ranks with two banks each take several times as long.
`ifdef KMC_RANK_PROOF
  localparam RANKS_USED = 2;
  localparam BANKS_USED = 1;
  localparam [NB-1:0] TRACKED = 'h0001_0001;
`else
  localparam RANKS_USED = 1;
  localparam BANKS_USED = 2;
  localparam [NB-1:0] TRACKED = 'h11;
`endif
  localparam BANK_STRIDE = 4;
  wire [`KMC_RANK_W-1:0] row_cmd_rank = RANKS_USED > 1 ? row_cmd_rank_free : {`KMC_RANK_W{1'b0}};
  wire [`KMC_RANK_W-1:0] col_cmd_rank = RANKS_USED > 1 ? col_cmd_rank_free : {`KMC_RANK_W{1'b0}};
  wire row_bank_bit = BANKS_USED > 1 ? row_cmd_bank_low : 1'b0;
  wire col_bank_bit = BANKS_USED > 1 ? col_cmd_bank_low : 1'b0;
  wire [BANK_W-1:0] row_cmd_bank = BANK_STRIDE * row_bank_bit;
  wire [BANK_W-1:0] col_cmd_bank = BANK_STRIDE * col_bank_bit;
  wire [`KMC_RANK_W+BANK_W-1:0] row_index = {row_cmd_rank, row_cmd_bank};
  wire [`KMC_RANK_W+BANK_W-1:0] col_index = {col_cmd_rank, col_cmd_bank};

  wire swap_done;
  wire timing_sel;
  wire [`KMC_TSET_W-1:0] timing_active;
  wire [NB-1:0] act_ok;
  wire [NB-1:0] pre_ok;
  wire [NB-1:0] rd_ok;
  wire [NB-1:0] wr_ok;
  wire [NB-1:0] refpb_ok;
  wire [NR-1:0] prea_ok;
  wire [NR-1:0] refab_ok;
  wire [NR-1:0] mrw_ok;
  wire [NR-1:0] mrr_ok;
  wire [NR-1:0] pde_ok;
  wire [NR-1:0] pdx_ok;
  wire [NR-1:0] sre_ok;
  wire [NR-1:0] srx_ok;
  wire [NB-1:0] bank_open;
  wire [NB*`KMC_ROW_W-1:0] bank_row;
  wire [NR-1:0] rank_pd;
  wire [NR-1:0] rank_sr;
  wire rd_issue_valid;
  wire rd_issue_mrr;
  wire [`KMC_CTAG_W-1:0] rd_issue_ctag;
  wire wr_issue_valid;
  wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot;
  wire ev_ref;
  wire [`KMC_SLOTS-1:0] phy_cmd_valid;
  wire [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type;
  wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank;
  wire [`KMC_SLOTS*BANK_W-1:0] phy_cmd_bank;
  wire [`KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row;
  wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col;
  wire [`KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra;
  wire [`KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd;

  kmc_bank dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_set0   (timing_set0),
      .timing_set1   (timing_set1),
      .swap_req      (swap_req),
      .swap_done     (swap_done),
      .timing_sel    (timing_sel),
      .timing_active (timing_active),
      .row_cmd_valid (row_cmd_valid),
      .row_cmd_type  (row_cmd_type),
      .row_cmd_rank  (row_cmd_rank),
      .row_cmd_bank  (row_cmd_bank),
      .row_cmd_row   (row_cmd_row),
      .row_cmd_mra   ({`KMC_MRA_W{1'b0}}),
      .row_cmd_mrd   ({`KMC_MRD_W{1'b0}}),
      .row_cmd_ctag  ({`KMC_CTAG_W{1'b0}}),
      .col_cmd_valid (col_cmd_valid),
      .col_cmd_write (col_cmd_write),
      .col_cmd_rank  (col_cmd_rank),
      .col_cmd_bank  (col_cmd_bank),
      .col_cmd_lcol  (col_cmd_lcol),
      .col_cmd_ctag  (col_cmd_ctag),
      .act_ok        (act_ok),
      .pre_ok        (pre_ok),
      .rd_ok         (rd_ok),
      .wr_ok         (wr_ok),
      .refpb_ok      (refpb_ok),
      .prea_ok       (prea_ok),
      .refab_ok      (refab_ok),
      .mrw_ok        (mrw_ok),
      .mrr_ok        (mrr_ok),
      .pde_ok        (pde_ok),
      .pdx_ok        (pdx_ok),
      .sre_ok        (sre_ok),
      .srx_ok        (srx_ok),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .rank_pd       (rank_pd),
      .rank_sr       (rank_sr),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_mrr  (rd_issue_mrr),
      .rd_issue_ctag (rd_issue_ctag),
      .wr_issue_valid(wr_issue_valid),
      .wr_issue_slot (wr_issue_slot),
      .ev_ref        (ev_ref),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_type  (phy_cmd_type),
      .phy_cmd_rank  (phy_cmd_rank),
      .phy_cmd_bank  (phy_cmd_bank),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_mra   (phy_cmd_mra),
      .phy_cmd_mrd   (phy_cmd_mrd)
  );

  kmc_bank_prop #(
      .NUM_RANKS  (RANKS_USED),
      .NUM_BANKS  (BANKS_USED),
      .AGE_W      (6),
      .BANK_STRIDE(BANK_STRIDE)
  ) prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .swap_done    (swap_done),
      .bank_open    (bank_open),
      .rank_pd      (rank_pd),
      .rank_sr      (rank_sr),
      .timing_active(timing_active),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd_type (phy_cmd_type),
      .phy_cmd_rank (phy_cmd_rank),
      .phy_cmd_bank (phy_cmd_bank)
  );

  // INDUCTION HELPERS
  // Banks outside the reduced set stay closed, and so does every bank of a
  // rank in power-down or self-refresh.
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((bank_open & ~TRACKED) == {NB{1'b0}});
      assert (!(rank_pd[0] || rank_sr[0]) || bank_open[`KMC_BANKS-1:0] == {`KMC_BANKS{1'b0}});
      assert (!(rank_pd[1] || rank_sr[1]) || bank_open[NB-1:`KMC_BANKS] == {`KMC_BANKS{1'b0}});
    end
  end

  // SWAP HELD FOR AN OPEN BANK
  reg swap_asked_open;

  always @(posedge clk) begin
    if (!rst_n || swap_done) swap_asked_open <= 1'b0;
    else if (swap_req && bank_open != {NB{1'b0}}) swap_asked_open <= 1'b1;
  end

  always @(posedge clk) if (rst_n) f_swap_held: cover (swap_done && swap_asked_open);

  // PREVIOUS CYCLE
  reg [NB-1:0] act_q;
  reg [NB-1:0] pre_q;
  reg [NB-1:0] rd_q;
  reg [NB-1:0] wr_q;
  reg [NB-1:0] refpb_q;
  reg [NR-1:0] prea_q;
  reg [NR-1:0] refab_q;
  reg [NR-1:0] mrw_q;
  reg [NR-1:0] mrr_q;
  reg [NR-1:0] pde_q;
  reg [NR-1:0] pdx_q;
  reg [NR-1:0] sre_q;
  reg [NR-1:0] srx_q;
  reg prev_row_valid;
  reg [`KMC_CMD_W-1:0] prev_row_type;
  reg [`KMC_RANK_W-1:0] prev_row_rank;
  reg prev_row_bank;
  reg prev_col_valid;
  reg [`KMC_RANK_W-1:0] prev_col_rank;
  reg prev_col_bank;
  reg [`KMC_TSET_W-1:0] prev_set0;
  reg [`KMC_TSET_W-1:0] prev_set1;

  always @(posedge clk) begin
    act_q <= act_ok;
    pre_q <= pre_ok;
    rd_q <= rd_ok;
    wr_q <= wr_ok;
    refpb_q <= refpb_ok;
    prea_q <= prea_ok;
    refab_q <= refab_ok;
    mrw_q <= mrw_ok;
    mrr_q <= mrr_ok;
    pde_q <= pde_ok;
    pdx_q <= pdx_ok;
    sre_q <= sre_ok;
    srx_q <= srx_ok;
    prev_row_valid <= rst_n & row_cmd_valid;
    prev_row_type <= row_cmd_type;
    prev_row_rank <= row_cmd_rank;
    prev_row_bank <= row_bank_bit;
    prev_col_valid <= rst_n & col_cmd_valid;
    prev_col_rank <= col_cmd_rank;
    prev_col_bank <= col_bank_bit;
    prev_set0 <= timing_set0;
    prev_set1 <= timing_set1;
  end

  // PICK RULES OF THE SCHEDULER
  // REFP2B to bank 0 or 4 also covers bank 8 or 12, so its scope meets
  // another pick's exactly when the low bank bits match.
  wire row_act = row_cmd_type == `KMC_CMD_ACT;
  wire row_refbank = row_cmd_type == `KMC_CMD_REFPB || row_cmd_type == `KMC_CMD_REFP2B;
  wire row_bankop = row_act || row_refbank || row_cmd_type == `KMC_CMD_PRE;
  wire row_actlike = row_act || row_refbank;
  wire row_rankwide = row_cmd_type == `KMC_CMD_PREA || row_cmd_type == `KMC_CMD_REFAB ||
      row_cmd_type == `KMC_CMD_PDE || row_cmd_type == `KMC_CMD_PDX || row_cmd_type == `KMC_CMD_SRE ||
      row_cmd_type == `KMC_CMD_SRX || row_cmd_type == `KMC_CMD_MRW || row_cmd_type == `KMC_CMD_MRR;
  wire prev_rankwide = prev_row_type == `KMC_CMD_PREA || prev_row_type == `KMC_CMD_REFAB ||
      prev_row_type == `KMC_CMD_PDE || prev_row_type == `KMC_CMD_PDX || prev_row_type == `KMC_CMD_SRE ||
      prev_row_type == `KMC_CMD_SRX || prev_row_type == `KMC_CMD_MRW || prev_row_type == `KMC_CMD_MRR;
  wire prev_actlike = prev_row_type == `KMC_CMD_ACT || prev_row_type == `KMC_CMD_REFPB ||
      prev_row_type == `KMC_CMD_REFP2B;
  wire prev_bankop = prev_actlike || prev_row_type == `KMC_CMD_PRE;
  reg row_flag;

  always @(*) begin
    case (row_cmd_type)
      `KMC_CMD_ACT:  row_flag = act_q[row_index];
      `KMC_CMD_PRE:  row_flag = pre_q[row_index];
      `KMC_CMD_PREA: row_flag = prea_q[row_cmd_rank];
      `KMC_CMD_REFAB: row_flag = refab_q[row_cmd_rank];
      `KMC_CMD_REFPB: row_flag = refpb_q[row_index];
      `KMC_CMD_REFP2B: row_flag = refpb_q[row_index] && refpb_q[8+row_index];
      `KMC_CMD_PDE:  row_flag = pde_q[row_cmd_rank];
      `KMC_CMD_PDX:  row_flag = pdx_q[row_cmd_rank];
      `KMC_CMD_SRE:  row_flag = sre_q[row_cmd_rank];
      `KMC_CMD_SRX:  row_flag = srx_q[row_cmd_rank];
      `KMC_CMD_MRW:  row_flag = mrw_q[row_cmd_rank];
      `KMC_CMD_MRR:  row_flag = mrr_q[row_cmd_rank];
      default:       row_flag = 1'b0;
    endcase
  end

  wire col_flag = col_cmd_write ? wr_q[col_index] : rd_q[col_index];

  // The flags of the previous cycle cannot see the pick placed then, so a
  // pick also keeps clear of it, as the scheduler masks do. The masks are
  // per rank, except that an MRR and a column pick never follow or share a
  // cycle with each other, because both use the data bus.
  wire row_mrr = row_cmd_type == `KMC_CMD_MRR;
  wire prev_mrr = prev_row_valid && prev_row_type == `KMC_CMD_MRR;
  wire row_clash = prev_row_valid && prev_row_rank == row_cmd_rank &&
      (prev_rankwide || row_rankwide || (prev_actlike && row_actlike) ||
       (prev_bankop && prev_row_bank == row_bank_bit));
  wire row_after_col = prev_col_valid && prev_col_rank == row_cmd_rank &&
      (row_rankwide || prev_col_bank == row_bank_bit);
  wire mrr_clash = row_mrr && (prev_col_valid || prev_mrr);
  wire col_clash = prev_col_valid || prev_mrr ||
      (prev_row_valid && prev_row_rank == col_cmd_rank &&
       (prev_rankwide || (prev_bankop && prev_row_bank == col_bank_bit)));
  wire pair_clash = row_cmd_valid && col_cmd_valid && (row_act || row_mrr ||
      (row_cmd_rank == col_cmd_rank && (row_rankwide || (row_bankop && row_bank_bit == col_bank_bit))));

  always @(posedge clk) begin
    if (rst_n) begin
      // A row pick is placed only under its ready flag, outside the mask
      assume (!row_cmd_valid || (row_flag && !row_clash && !row_after_col && !mrr_clash));
      // A column pick likewise, and never in the cycle after another
      assume (!col_cmd_valid || (col_flag && !col_clash));
      // ACT fills both ticks, and a row pick never shares its bank or rank
      assume (!pair_clash);
    end else begin
      // Nothing is picked during reset
      assume (!row_cmd_valid && !col_cmd_valid);
    end
  end

  // TIMING SETS
  // Short timings keep every interval within the induction depth.
  always @(posedge clk) begin
    assume (timing_set0[`KMC_T_RCD] <= SHORT_MAX && timing_set1[`KMC_T_RCD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RPPB] <= SHORT_MAX && timing_set1[`KMC_T_RPPB] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RPAB] <= SHORT_MAX && timing_set1[`KMC_T_RPAB] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RAS] <= SHORT_MAX && timing_set1[`KMC_T_RAS] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RC] <= SHORT_MAX && timing_set1[`KMC_T_RC] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RRD] <= SHORT_MAX && timing_set1[`KMC_T_RRD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_FAW] <= FAW_MAX && timing_set1[`KMC_T_FAW] <= FAW_MAX);
    assume (timing_set0[`KMC_T_RTP] <= SHORT_MAX && timing_set1[`KMC_T_RTP] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_CCDS] <= SHORT_MAX && timing_set1[`KMC_T_CCDS] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_CCDL] <= SHORT_MAX && timing_set1[`KMC_T_CCDL] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_WTRS] <= SHORT_MAX && timing_set1[`KMC_T_WTRS] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_WTRL] <= SHORT_MAX && timing_set1[`KMC_T_WTRL] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RTW] <= SHORT_MAX && timing_set1[`KMC_T_RTW] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_CCDR] <= SHORT_MAX && timing_set1[`KMC_T_CCDR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_WR] <= SHORT_MAX && timing_set1[`KMC_T_WR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_CKE] <= SHORT_MAX && timing_set1[`KMC_T_CKE] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_XP] <= SHORT_MAX && timing_set1[`KMC_T_XP] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_SR] <= {4'd0, SHORT_MAX} && timing_set1[`KMC_T_SR] <= {4'd0, SHORT_MAX});
    assume (timing_set0[`KMC_T_XSR] <= {4'd0, SHORT_MAX} && timing_set1[`KMC_T_XSR] <= {4'd0, SHORT_MAX});
    assume (timing_set0[`KMC_T_RFCAB] <= REF_MAX && timing_set1[`KMC_T_RFCAB] <= REF_MAX);
    assume (timing_set0[`KMC_T_RFCPB] <= REF_MAX && timing_set1[`KMC_T_RFCPB] <= REF_MAX);
    assume (timing_set0[`KMC_T_PBR2ACT] <= SHORT_MAX && timing_set1[`KMC_T_PBR2ACT] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_PBR2PBR] <= SHORT_MAX && timing_set1[`KMC_T_PBR2PBR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRD] <= SHORT_MAX && timing_set1[`KMC_T_MRD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRW] <= SHORT_MAX && timing_set1[`KMC_T_MRW] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRR] <= SHORT_MAX && timing_set1[`KMC_T_MRR] <= SHORT_MAX);
    if (started) begin
      // Only the inactive set is written, and never while a swap is asked
      assume (timing_sel || timing_set0 == prev_set0);
      assume (!timing_sel || timing_set1 == prev_set1);
      assume (!swap_req || (timing_set0 == prev_set0 && timing_set1 == prev_set1));
    end
  end

endmodule
