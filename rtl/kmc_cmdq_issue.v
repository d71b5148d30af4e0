// Registered B responses, check-byte pins and issue information of one command queue.
`include "kmc_defs.vh"

module kmc_cmdq_issue #(
    parameter CIDX_W = 5
) (
    input wire clk,
    input wire rst_n,

    // INSERT
    input wire                      ins_port_write,
    input wire                      ins_rmw,
    input wire [   `KMC_PORT_W-1:0] ins_port,
    input wire [    `KMC_TAG_W-1:0] ins_tag,
    input wire [   `KMC_RANK_W-1:0] ins_rank,
    input wire [   `KMC_BANK_W-1:0] ins_bank,
    input wire [    `KMC_ROW_W-1:0] ins_row,
    input wire [   `KMC_LCOL_W-1:0] ins_lcol,
    input wire [`KMC_WRQ_IDX_W-1:0] wr_open_index,
    input wire                      ecc_on,
    input wire [        CIDX_W-1:0] ecc_index,
    input wire                      pm_commit,

    // PICKED ENTRIES
    input wire                      pick_read,
    input wire                      pick_write,
    input wire                      fill_pick_now,
    input wire [               1:0] rd_pick_kind,
    input wire [        CIDX_W-1:0] rd_pick_cidx,
    input wire [   `KMC_RANK_W-1:0] rd_pick_rank,
    input wire [   `KMC_BANK_W-1:0] rd_pick_bank,
    input wire [    `KMC_ROW_W-1:0] rd_pick_row,
    input wire [   `KMC_LCOL_W-1:0] rd_pick_lcol,
    input wire [`KMC_WRQ_IDX_W-1:0] rd_pick_target,
    input wire                      wr_pick_ecc,
    input wire [        CIDX_W-1:0] wr_pick_cidx,
    input wire [               2:0] wr_pick_sub,

    // B OF READ-MODIFY-WRITE WRITES
    input  wire [`KMC_WRQ_DEPTH-1:0] wr_bsend_reg,
    output wire                      bsend_fire,
    input  wire [   `KMC_PORT_W-1:0] bsend_port,
    input  wire [    `KMC_TAG_W-1:0] bsend_tag,
    input  wire                      bsend_poison,

    // OUTPUTS
    output wire                      wdone_valid,
    output wire [   `KMC_PORT_W-1:0] wdone_port,
    output wire [    `KMC_TAG_W-1:0] wdone_tag,
    output wire [   `KMC_RESP_W-1:0] wdone_resp,
    output wire                      pin_wr_valid,
    output wire [        CIDX_W-1:0] pin_wr_index,
    output wire                      pin_drop_valid,
    output wire [        CIDX_W-1:0] pin_drop_index,
    output wire                      fill_pick_valid,
    output wire [        CIDX_W-1:0] fill_pick_index,
    output wire                      rmw_req_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] rmw_req_slot,
    output wire [        CIDX_W-1:0] rmw_req_index,
    output wire [   `KMC_RANK_W-1:0] rmw_req_rank,
    output wire [   `KMC_BANK_W-1:0] rmw_req_bank,
    output wire [    `KMC_ROW_W-1:0] rmw_req_row,
    output wire [   `KMC_LCOL_W-1:0] rmw_req_lcol,
    output wire [               1:0] rd_issue_kind,
    output wire [        CIDX_W-1:0] rd_issue_index,
    output wire [   `KMC_RANK_W-1:0] rd_issue_rank,
    output wire [   `KMC_BANK_W-1:0] rd_issue_bank,
    output wire [    `KMC_ROW_W-1:0] rd_issue_row,
    output wire [   `KMC_LCOL_W-1:0] rd_issue_lcol,
    output wire [`KMC_WRQ_IDX_W-1:0] rd_issue_target,
    output wire                      wr_issue_ecc,
    output wire [        CIDX_W-1:0] wr_issue_index,
    output wire [               2:0] wr_issue_sub
);

  localparam [1:0] KIND_PLAIN = 2'd0;

  reg                       wdone_valid_reg;
  reg  [   `KMC_PORT_W-1:0] wdone_port_reg;
  reg  [    `KMC_TAG_W-1:0] wdone_tag_reg;
  reg  [   `KMC_RESP_W-1:0] wdone_resp_reg;
  reg                       pin_wr_valid_reg;
  reg  [        CIDX_W-1:0] pin_wr_index_reg;
  reg                       pin_drop_valid_reg;
  reg  [        CIDX_W-1:0] pin_drop_index_reg;
  reg                       fill_pick_valid_reg;
  reg  [        CIDX_W-1:0] fill_pick_index_reg;
  reg                       rmw_req_valid_reg;
  reg  [`KMC_WRQ_IDX_W-1:0] rmw_req_slot_reg;
  reg  [        CIDX_W-1:0] rmw_req_index_reg;
  reg  [   `KMC_RANK_W-1:0] rmw_req_rank_reg;
  reg  [   `KMC_BANK_W-1:0] rmw_req_bank_reg;
  reg  [    `KMC_ROW_W-1:0] rmw_req_row_reg;
  reg  [   `KMC_LCOL_W-1:0] rmw_req_lcol_reg;
  reg  [               1:0] rd_issue_kind_reg;
  reg  [        CIDX_W-1:0] rd_issue_index_reg;
  reg  [   `KMC_RANK_W-1:0] rd_issue_rank_reg;
  reg  [   `KMC_BANK_W-1:0] rd_issue_bank_reg;
  reg  [    `KMC_ROW_W-1:0] rd_issue_row_reg;
  reg  [   `KMC_LCOL_W-1:0] rd_issue_lcol_reg;
  reg  [`KMC_WRQ_IDX_W-1:0] rd_issue_target_reg;
  reg                       wr_issue_ecc_reg;
  reg  [        CIDX_W-1:0] wr_issue_index_reg;
  reg  [               2:0] wr_issue_sub_reg;

  // B RESPONSES
  // A plain write is done in G + 1. The B of a read-modify-write write goes
  // once its merge is done, in a cycle without a plain one, lowest entry
  // first, as the write CAM selects it.
  wire                      wdone_now = ins_port_write & ~ins_rmw;
  assign bsend_fire = ~wdone_now & |wr_bsend_reg;

  // REGISTERS
  // Every port write pins its check-byte line in G + 1, a merging one too,
  // because the merge may still lose the race and need its own entry. The
  // spare pin of a merge that commits is given back in G + 2. The pins then
  // come from registers only, and a write that lost its merge holds its line
  // from the same cycle as any other write.
  always @(posedge clk) begin
    if (!rst_n) begin
      wdone_valid_reg     <= 1'b0;
      pin_wr_valid_reg    <= 1'b0;
      pin_drop_valid_reg  <= 1'b0;
      fill_pick_valid_reg <= 1'b0;
      rmw_req_valid_reg   <= 1'b0;
      rd_issue_kind_reg   <= KIND_PLAIN;
      wr_issue_ecc_reg    <= 1'b0;
    end else begin
      wdone_valid_reg     <= wdone_now | bsend_fire;
      pin_wr_valid_reg    <= ecc_on & ins_port_write;
      pin_drop_valid_reg  <= pin_wr_valid_reg & pm_commit;
      fill_pick_valid_reg <= fill_pick_now;
      rmw_req_valid_reg   <= ins_rmw;
      rd_issue_kind_reg   <= pick_read ? rd_pick_kind : KIND_PLAIN;
      wr_issue_ecc_reg    <= pick_write & wr_pick_ecc;
    end
    wdone_port_reg      <= wdone_now ? ins_port : bsend_port;
    wdone_tag_reg       <= wdone_now ? ins_tag : bsend_tag;
    wdone_resp_reg      <= (~wdone_now & bsend_poison) ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
    pin_wr_index_reg    <= ecc_index;
    pin_drop_index_reg  <= pin_wr_index_reg;
    fill_pick_index_reg <= rd_pick_cidx;
    rmw_req_slot_reg    <= wr_open_index;
    rmw_req_index_reg   <= ecc_index;
    rmw_req_rank_reg    <= ins_rank;
    rmw_req_bank_reg    <= ins_bank;
    rmw_req_row_reg     <= ins_row;
    rmw_req_lcol_reg    <= ins_lcol;
    rd_issue_index_reg  <= rd_pick_cidx;
    rd_issue_rank_reg   <= rd_pick_rank;
    rd_issue_bank_reg   <= rd_pick_bank;
    rd_issue_row_reg    <= rd_pick_row;
    rd_issue_lcol_reg   <= rd_pick_lcol;
    rd_issue_target_reg <= rd_pick_target;
    wr_issue_index_reg  <= wr_pick_cidx;
    wr_issue_sub_reg    <= wr_pick_sub;
  end

  // OUTPUTS
  assign wdone_valid = wdone_valid_reg;
  assign wdone_port = wdone_port_reg;
  assign wdone_tag = wdone_tag_reg;
  assign wdone_resp = wdone_resp_reg;
  assign pin_wr_valid = pin_wr_valid_reg;
  assign pin_wr_index = pin_wr_index_reg;
  assign pin_drop_valid = pin_drop_valid_reg;
  assign pin_drop_index = pin_drop_index_reg;
  assign fill_pick_valid = fill_pick_valid_reg;
  assign fill_pick_index = fill_pick_index_reg;
  assign rmw_req_valid = rmw_req_valid_reg;
  assign rmw_req_slot = rmw_req_slot_reg;
  assign rmw_req_index = rmw_req_index_reg;
  assign rmw_req_rank = rmw_req_rank_reg;
  assign rmw_req_bank = rmw_req_bank_reg;
  assign rmw_req_row = rmw_req_row_reg;
  assign rmw_req_lcol = rmw_req_lcol_reg;
  assign rd_issue_kind = rd_issue_kind_reg;
  assign rd_issue_index = rd_issue_index_reg;
  assign rd_issue_rank = rd_issue_rank_reg;
  assign rd_issue_bank = rd_issue_bank_reg;
  assign rd_issue_row = rd_issue_row_reg;
  assign rd_issue_lcol = rd_issue_lcol_reg;
  assign rd_issue_target = rd_issue_target_reg;
  assign wr_issue_ecc = wr_issue_ecc_reg;
  assign wr_issue_index = wr_issue_index_reg;
  assign wr_issue_sub = wr_issue_sub_reg;

endmodule
