  // KMC_SCHED OUTPUTS
  wire [    `KMC_RANKS-1:0] ref_grant;
  wire                      ref_mrr_grant;
  wire                      maint_ready;

  // ROW AND COLUMN PICKS
  wire                      row_cmd_valid;
  wire [    `KMC_CMD_W-1:0] row_cmd_type;
  wire [   `KMC_RANK_W-1:0] row_cmd_rank;
  wire [   `KMC_BANK_W-1:0] row_cmd_bank;
  wire [    `KMC_ROW_W-1:0] row_cmd_row;
  wire [    `KMC_MRA_W-1:0] row_cmd_mra;
  wire [    `KMC_MRD_W-1:0] row_cmd_mrd;
  wire [   `KMC_CTAG_W-1:0] row_cmd_ctag;
  wire                      col_cmd_valid;
  wire                      col_cmd_write;
  wire [   `KMC_RANK_W-1:0] col_cmd_rank;
  wire [   `KMC_BANK_W-1:0] col_cmd_bank;
  wire [   `KMC_LCOL_W-1:0] col_cmd_lcol;
  wire [   `KMC_CTAG_W-1:0] col_cmd_ctag;
  wire [`KMC_RDQ_IDX_W-1:0] col_cmd_index;
