// PHY command slot registers and the reports of issued commands.
`include "kmc_defs.vh"

module kmc_bank_slots (
    input wire clk,
    input wire rst_n,

    // PICK REGISTERS OF THE SCHEDULER
    input wire                   row_cmd_valid,
    input wire [ `KMC_CMD_W-1:0] row_cmd_type,
    input wire [`KMC_RANK_W-1:0] row_cmd_rank,
    input wire [`KMC_BANK_W-1:0] row_cmd_bank,
    input wire [ `KMC_ROW_W-1:0] row_cmd_row,
    input wire [ `KMC_MRA_W-1:0] row_cmd_mra,
    input wire [ `KMC_MRD_W-1:0] row_cmd_mrd,
    input wire [`KMC_CTAG_W-1:0] row_cmd_ctag,
    input wire                   col_cmd_valid,
    input wire                   col_cmd_write,
    input wire [`KMC_RANK_W-1:0] col_cmd_rank,
    input wire [`KMC_BANK_W-1:0] col_cmd_bank,
    input wire [`KMC_LCOL_W-1:0] col_cmd_lcol,
    input wire [`KMC_CTAG_W-1:0] col_cmd_ctag,

    // DECODED PICKS
    input wire col_rd,
    input wire col_wr,
    input wire row_mrr,
    input wire row_refab,
    input wire row_refbank,

    // ISSUED COLUMN COMMANDS
    output wire                      rd_issue_valid,
    output wire                      rd_issue_mrr,
    output wire [   `KMC_CTAG_W-1:0] rd_issue_ctag,
    output wire                      wr_issue_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    output wire                      ev_ref,

    // PHY COMMAND SLOTS
    output wire [            `KMC_SLOTS-1:0] phy_cmd_valid,
    output wire [ `KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    output wire [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    output wire [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank,
    output wire [ `KMC_SLOTS*`KMC_ROW_W-1:0] phy_cmd_row,
    output wire [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col,
    output wire [ `KMC_SLOTS*`KMC_MRA_W-1:0] phy_cmd_mra,
    output wire [ `KMC_SLOTS*`KMC_MRD_W-1:0] phy_cmd_mrd
);

  localparam SLOT_ROW = 0;
  localparam SLOT_COL = 1;

  reg [            `KMC_SLOTS-1:0] phy_valid_reg;
  reg [ `KMC_SLOTS*`KMC_CMD_W-1:0] phy_type_reg;
  reg [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_rank_reg;
  reg [`KMC_SLOTS*`KMC_BANK_W-1:0] phy_bank_reg;
  reg [ `KMC_SLOTS*`KMC_ROW_W-1:0] phy_row_reg;
  reg [`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_col_reg;
  reg [ `KMC_SLOTS*`KMC_MRA_W-1:0] phy_mra_reg;
  reg [ `KMC_SLOTS*`KMC_MRD_W-1:0] phy_mrd_reg;
  reg                              rd_issue_valid_reg;
  reg                              rd_issue_mrr_reg;
  reg [           `KMC_CTAG_W-1:0] rd_issue_ctag_reg;
  reg                              wr_issue_valid_reg;
  reg [        `KMC_WRQ_IDX_W-1:0] wr_issue_slot_reg;
  reg                              ev_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_valid_reg      <= {`KMC_SLOTS{1'b0}};
      phy_type_reg       <= {(`KMC_SLOTS * `KMC_CMD_W) {1'b0}};
      phy_rank_reg       <= {(`KMC_SLOTS * `KMC_RANK_W) {1'b0}};
      phy_bank_reg       <= {(`KMC_SLOTS * `KMC_BANK_W) {1'b0}};
      phy_row_reg        <= {(`KMC_SLOTS * `KMC_ROW_W) {1'b0}};
      phy_col_reg        <= {(`KMC_SLOTS * `KMC_LCOL_W) {1'b0}};
      phy_mra_reg        <= {(`KMC_SLOTS * `KMC_MRA_W) {1'b0}};
      phy_mrd_reg        <= {(`KMC_SLOTS * `KMC_MRD_W) {1'b0}};
      rd_issue_valid_reg <= 1'b0;
      rd_issue_mrr_reg   <= 1'b0;
      rd_issue_ctag_reg  <= {`KMC_CTAG_W{1'b0}};
      wr_issue_valid_reg <= 1'b0;
      wr_issue_slot_reg  <= {`KMC_WRQ_IDX_W{1'b0}};
      ev_ref_reg         <= 1'b0;
    end else begin
      phy_valid_reg <= {col_cmd_valid, row_cmd_valid};

      phy_type_reg[SLOT_ROW*`KMC_CMD_W+:`KMC_CMD_W] <= row_cmd_valid ? row_cmd_type : `KMC_CMD_NOP;
      phy_rank_reg[SLOT_ROW*`KMC_RANK_W+:`KMC_RANK_W] <= row_cmd_rank;
      phy_bank_reg[SLOT_ROW*`KMC_BANK_W+:`KMC_BANK_W] <= row_cmd_bank;
      phy_row_reg[SLOT_ROW*`KMC_ROW_W+:`KMC_ROW_W] <= row_cmd_row;
      phy_col_reg[SLOT_ROW*`KMC_LCOL_W+:`KMC_LCOL_W] <= {`KMC_LCOL_W{1'b0}};
      phy_mra_reg[SLOT_ROW*`KMC_MRA_W+:`KMC_MRA_W] <= row_cmd_mra;
      phy_mrd_reg[SLOT_ROW*`KMC_MRD_W+:`KMC_MRD_W] <= row_cmd_mrd;

      phy_type_reg[SLOT_COL*`KMC_CMD_W+:`KMC_CMD_W] <= !col_cmd_valid ? `KMC_CMD_NOP :
                col_cmd_write ? `KMC_CMD_WR : `KMC_CMD_RD;
      phy_rank_reg[SLOT_COL*`KMC_RANK_W+:`KMC_RANK_W] <= col_cmd_rank;
      phy_bank_reg[SLOT_COL*`KMC_BANK_W+:`KMC_BANK_W] <= col_cmd_bank;
      phy_row_reg[SLOT_COL*`KMC_ROW_W+:`KMC_ROW_W] <= {`KMC_ROW_W{1'b0}};
      phy_col_reg[SLOT_COL*`KMC_LCOL_W+:`KMC_LCOL_W] <= col_cmd_lcol;
      phy_mra_reg[SLOT_COL*`KMC_MRA_W+:`KMC_MRA_W] <= {`KMC_MRA_W{1'b0}};
      phy_mrd_reg[SLOT_COL*`KMC_MRD_W+:`KMC_MRD_W] <= {`KMC_MRD_W{1'b0}};

      rd_issue_valid_reg <= col_rd | row_mrr;
      rd_issue_mrr_reg <= row_mrr;
      rd_issue_ctag_reg <= row_mrr ? row_cmd_ctag : col_cmd_ctag;
      wr_issue_valid_reg <= col_wr;
      wr_issue_slot_reg <= col_cmd_ctag[`KMC_WRQ_IDX_W-1:0];
      ev_ref_reg <= row_refab | row_refbank;
    end
  end

  assign phy_cmd_valid  = phy_valid_reg;
  assign phy_cmd_type   = phy_type_reg;
  assign phy_cmd_rank   = phy_rank_reg;
  assign phy_cmd_bank   = phy_bank_reg;
  assign phy_cmd_row    = phy_row_reg;
  assign phy_cmd_col    = phy_col_reg;
  assign phy_cmd_mra    = phy_mra_reg;
  assign phy_cmd_mrd    = phy_mrd_reg;
  assign rd_issue_valid = rd_issue_valid_reg;
  assign rd_issue_mrr   = rd_issue_mrr_reg;
  assign rd_issue_ctag  = rd_issue_ctag_reg;
  assign wr_issue_valid = wr_issue_valid_reg;
  assign wr_issue_slot  = wr_issue_slot_reg;
  assign ev_ref         = ev_ref_reg;

endmodule
