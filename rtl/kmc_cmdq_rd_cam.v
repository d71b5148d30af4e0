// Entries of the read CAM of one command queue.
`include "kmc_defs.vh"

module kmc_cmdq_rd_cam #(
    parameter CIDX_W = 5
) (
    input wire clk,
    input wire rst_n,

    // INSERT
    input wire [`KMC_RDQ_DEPTH-1:0] alloc,
    input wire [`KMC_RDQ_DEPTH-1:0] extra,
    input wire [   `KMC_RANK_W-1:0] ins_rank,
    input wire [   `KMC_BANK_W-1:0] ins_bank,
    input wire [    `KMC_ROW_W-1:0] ins_row,
    input wire [   `KMC_LCOL_W-1:0] ins_lcol,
    input wire                      ins_urgent,
    input wire [   `KMC_CTAG_W-1:0] ins_ctag,
    input wire [               1:0] ins_kind,
    input wire [        CIDX_W-1:0] ins_cidx,
    input wire                      ins_hit,
    input wire                      ins_wait,
    input wire [`KMC_WRQ_IDX_W-1:0] ins_wait_slot,
    input wire                      ins_fwd,
    input wire                      ins_fill_wait,
    input wire [`KMC_WRQ_IDX_W-1:0] ins_target,
    input wire                      extra_wait,
    input wire [`KMC_WRQ_IDX_W-1:0] extra_wait_slot,
    input wire [   `KMC_LCOL_W-1:0] extra_lcol,
    input wire [        CIDX_W-1:0] extra_cidx,

    // RELEASE AND WAIT EVENTS
    input wire [`KMC_RDQ_DEPTH-1:0] picked,
    input wire [`KMC_RDQ_DEPTH-1:0] fwd_done,
    input wire [`KMC_RDQ_DEPTH-1:0] fwd_cancel,
    input wire                      wr_pick_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_pick_slot,
    input wire                      retire_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] retire_slot,
    input wire                      fill_pick_valid,
    input wire [        CIDX_W-1:0] fill_pick_cidx,

    // ROW COMMAND
    input wire                   row_cmd_valid,
    input wire [ `KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [ `KMC_ROW_W-1:0] row_cmd_row,

    // ENTRY STATE
    output reg  [            `KMC_RDQ_DEPTH-1:0] rd_valid_reg,
    output reg  [            `KMC_RDQ_DEPTH-1:0] rd_ready_reg,
    output reg  [            `KMC_RDQ_DEPTH-1:0] rd_hit_reg,
    output reg  [            `KMC_RDQ_DEPTH-1:0] rd_urgent_reg,
    output reg  [`KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rd_rank_reg,
    output reg  [`KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rd_bank_reg,
    output reg  [ `KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rd_row_reg,
    output reg  [`KMC_RDQ_DEPTH*`KMC_LCOL_W-1:0] rd_lcol_reg,
    output reg  [`KMC_RDQ_DEPTH*`KMC_CTAG_W-1:0] rd_ctag_reg,
    output wire [            `KMC_RDQ_DEPTH-1:0] rd_match,
    output wire [            `KMC_RDQ_DEPTH-1:0] rd_fwd_live,
    output wire [            `KMC_RDQ_DEPTH-1:0] rd_valid_next,

    // QUEUE SUMMARY
    input  wire [            `KMC_WRQ_DEPTH-1:0] wr_valid_kept,
    input  wire [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wr_rank,
    input  wire [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wr_bank,
    input  wire [     `KMC_RANKS*`KMC_BANKS-1:0] busy_add,
    output reg  [     `KMC_RANKS*`KMC_BANKS-1:0] bank_busy_reg,
    output reg                                   rd_wait_wr_reg,

    // SELECTED ENTRIES
    input  wire [`KMC_RDQ_DEPTH-1:0] pick_select,
    output wire [               1:0] pick_kind,
    output wire [        CIDX_W-1:0] pick_cidx,
    output wire [   `KMC_RANK_W-1:0] pick_rank,
    output wire [   `KMC_BANK_W-1:0] pick_bank,
    output wire [    `KMC_ROW_W-1:0] pick_row,
    output wire [   `KMC_LCOL_W-1:0] pick_lcol,
    output wire [`KMC_WRQ_IDX_W-1:0] pick_target,
    input  wire [`KMC_RDQ_DEPTH-1:0] fwd_done_select,
    output wire [               1:0] fwd_done_kind,
    output wire [        CIDX_W-1:0] fwd_done_cidx
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam RB_W = RANK_W + BANK_W;
  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam LINE_W = RB_W + ROW_W + LCOL_W;
  localparam ISSUE_W = 2 + CIDX_W + LINE_W + WI;
  localparam [1:0] KIND_FILL = 2'd2;

  reg [`KMC_RDQ_DEPTH*2-1:0] rd_kind_reg;
  reg [`KMC_RDQ_DEPTH*`KMC_WRQ_IDX_W-1:0] rd_wait_slot_reg;
  reg [`KMC_RDQ_DEPTH-1:0] rd_wait_reg;
  reg [`KMC_RDQ_DEPTH-1:0] rd_fwd_reg;
  reg [RDQ-1:0] rd_fill_wait_reg;  // waits for the pick of its check-byte fill
  reg [RDQ*CIDX_W-1:0] rd_cidx_reg;
  reg [RDQ*WI-1:0] rd_target_reg;

  wire [RDQ-1:0] insert = alloc | extra;
  wire [RDQ-1:0] rd_release = rd_valid_reg & (picked | fwd_done);
  wire [RDQ-1:0] hit_kept;
  wire [RDQ-1:0] wait_kept;
  wire [RDQ-1:0] fill_wait_kept;
  wire [NB*RDQ-1:0] bank_live_oh;  // bank-major
  wire [NB*WRQ-1:0] wr_bank_live_oh;  // bank-major

  assign rd_fwd_live = rd_fwd_reg & ~fwd_cancel;

  // ROW HITS
  kmc_cmdq_hit #(
      .DEPTH(RDQ)
  ) u_hit (
      .hit      (rd_hit_reg),
      .rank     (rd_rank_reg),
      .bank     (rd_bank_reg),
      .row      (rd_row_reg),
      .cmd_valid(row_cmd_valid),
      .cmd_type (row_cmd_type),
      .cmd_rank (row_cmd_rank),
      .cmd_bank (row_cmd_bank),
      .cmd_row  (row_cmd_row),
      .hit_next (hit_kept)
  );

  // PER ENTRY
  genvar i;
  genvar b;
  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_entry
      wire [  WI-1:0] wait_slot = rd_wait_slot_reg[i*WI+:WI];
      wire [RB_W-1:0] entry_rb = {rd_rank_reg[i*RANK_W+:RANK_W], rd_bank_reg[i*BANK_W+:BANK_W]};

      assign rd_match[i] = {entry_rb, rd_row_reg[i*ROW_W+:ROW_W], rd_lcol_reg[i*LCOL_W+:LCOL_W]} ==
          {ins_rank, ins_bank, ins_row, ins_lcol};
      assign wait_kept[i] = rd_valid_reg[i] & ~rd_release[i] & rd_wait_reg[i] &
          ~(wr_pick_valid & (wr_pick_slot == wait_slot)) & ~(retire_valid & (retire_slot == wait_slot));
      assign fill_wait_kept[i] = rd_fill_wait_reg[i] &
          ~(fill_pick_valid && rd_cidx_reg[i*CIDX_W+:CIDX_W] == fill_pick_cidx);

      for (b = 0; b < NB; b = b + 1) begin : g_bank
        assign bank_live_oh[b*RDQ+i] = rd_valid_reg[i] & ~rd_release[i] & (entry_rb == b[RB_W-1:0]);
      end
    end

    for (i = 0; i < WRQ; i = i + 1) begin : g_write
      wire [RB_W-1:0] entry_rb = {wr_rank[i*RANK_W+:RANK_W], wr_bank[i*BANK_W+:BANK_W]};

      for (b = 0; b < NB; b = b + 1) begin : g_bank
        assign wr_bank_live_oh[b*WRQ+i] = wr_valid_kept[i] & (entry_rb == b[RB_W-1:0]);
      end
    end
  endgenerate

  // QUEUE SUMMARY
  // The bank-busy flags of both CAMs and the read wait on older writes are
  // registered here rather than in kmc_cmdq, because the release of an entry
  // settles too late to leave its CAM in the same cycle. The write CAM sends
  // the entries it keeps, and the insert and a lost merge add their banks by
  // busy_add. An alloc or extra strobe is set exactly when its insert is.
  reg [NB-1:0] bank_busy_next;
  integer n;
  always @(*) begin
    for (n = 0; n < NB; n = n + 1) begin
      bank_busy_next[n] = |bank_live_oh[n*RDQ+:RDQ] | |wr_bank_live_oh[n*WRQ+:WRQ] | busy_add[n];
    end
  end
  wire rd_wait_wr_next = |wait_kept | (|alloc & ins_wait) | (|extra & extra_wait);

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_reg  <= {NB{1'b0}};
      rd_wait_wr_reg <= 1'b0;
    end else begin
      bank_busy_reg  <= bank_busy_next;
      rd_wait_wr_reg <= rd_wait_wr_next;
    end
  end

  // NEXT STATE
  wire [RDQ-1:0] wait_next = (alloc & {RDQ{ins_wait}}) | (extra & {RDQ{extra_wait}}) | (~insert & wait_kept);
  wire [RDQ-1:0] fwd_next = (alloc & {RDQ{ins_fwd}}) | (~insert & rd_fwd_live);
  wire [RDQ-1:0] fill_wait_next = (alloc & {RDQ{ins_fill_wait}}) | (~insert & fill_wait_kept);
  wire [RDQ-1:0] hit_next = (insert & {RDQ{ins_hit}}) | (~insert & hit_kept);
  assign rd_valid_next = insert | (rd_valid_reg & ~rd_release);
  wire [RDQ-1:0] ready_next = rd_valid_next & ~wait_next & ~fwd_next & ~fill_wait_next;

  // CONTROL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg     <= {RDQ{1'b0}};
      rd_ready_reg     <= {RDQ{1'b0}};
      rd_fwd_reg       <= {RDQ{1'b0}};
      rd_wait_reg      <= {RDQ{1'b0}};
      rd_fill_wait_reg <= {RDQ{1'b0}};
    end else begin
      rd_valid_reg     <= rd_valid_next;
      rd_ready_reg     <= ready_next;
      rd_fwd_reg       <= fwd_next;
      rd_wait_reg      <= wait_next;
      rd_fill_wait_reg <= fill_wait_next;
    end
    rd_hit_reg <= hit_next;
  end

  // ENTRY FIELDS
  // A fill beside its read copies the line of the read, with the line
  // column of its check bytes.
  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_fields
      always @(posedge clk) begin
        if (insert[i]) begin
          rd_wait_slot_reg[i*WI+:WI] <= alloc[i] ? ins_wait_slot : extra_wait_slot;
          rd_urgent_reg[i] <= ins_urgent;
          rd_rank_reg[i*RANK_W+:RANK_W] <= ins_rank;
          rd_bank_reg[i*BANK_W+:BANK_W] <= ins_bank;
          rd_row_reg[i*ROW_W+:ROW_W] <= ins_row;
          rd_lcol_reg[i*LCOL_W+:LCOL_W] <= alloc[i] ? ins_lcol : extra_lcol;
          rd_ctag_reg[i*CTAG_W+:CTAG_W] <= alloc[i] ? ins_ctag : {{(CTAG_W - CIDX_W) {1'b0}}, extra_cidx};
          rd_kind_reg[i*2+:2] <= alloc[i] ? ins_kind : KIND_FILL;
          rd_cidx_reg[i*CIDX_W+:CIDX_W] <= alloc[i] ? ins_cidx : extra_cidx;
        end
        if (alloc[i]) begin
          rd_target_reg[i*WI+:WI] <= ins_target;
        end
      end
    end
  endgenerate

  // SELECTED ENTRIES
  reg [ISSUE_W-1:0] pick_fields;
  reg [2+CIDX_W-1:0] fwd_done_fields;
  integer k;
  always @(*) begin
    pick_fields = {ISSUE_W{1'b0}};
    fwd_done_fields = {(2 + CIDX_W) {1'b0}};
    for (k = 0; k < RDQ; k = k + 1) begin
      pick_fields = pick_fields | ({ISSUE_W{pick_select[k]}} & {rd_kind_reg[k*2+:2],
          rd_cidx_reg[k*CIDX_W+:CIDX_W], rd_rank_reg[k*RANK_W+:RANK_W], rd_bank_reg[k*BANK_W+:BANK_W],
          rd_row_reg[k*ROW_W+:ROW_W], rd_lcol_reg[k*LCOL_W+:LCOL_W], rd_target_reg[k*WI+:WI]});
      fwd_done_fields = fwd_done_fields |
          ({(2 + CIDX_W) {fwd_done_select[k]}} & {rd_kind_reg[k*2+:2], rd_cidx_reg[k*CIDX_W+:CIDX_W]});
    end
  end

  assign {pick_kind, pick_cidx, pick_rank, pick_bank, pick_row, pick_lcol, pick_target} = pick_fields;
  assign {fwd_done_kind, fwd_done_cidx} = fwd_done_fields;

endmodule
