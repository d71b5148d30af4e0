    // PICKS INTO THE BANK UNIT
    logic row_cmd_valid = 1'b0;
    logic [CMD_W-1:0] row_cmd_type = '0;
    logic [`KMC_RANK_W-1:0] row_cmd_rank = '0;
    logic [`KMC_BANK_W-1:0] row_cmd_bank = '0;
    logic [ROW_W-1:0] row_cmd_row = '0;
    logic [`KMC_MRA_W-1:0] row_cmd_mra = '0;
    logic [`KMC_MRD_W-1:0] row_cmd_mrd = '0;
    logic [`KMC_CTAG_W-1:0] row_cmd_ctag = '0;
    logic col_cmd_valid = 1'b0;
    logic col_cmd_write = 1'b0;
    logic [`KMC_RANK_W-1:0] col_cmd_rank = '0;
    logic [`KMC_BANK_W-1:0] col_cmd_bank = '0;
    logic [`KMC_LCOL_W-1:0] col_cmd_lcol = '0;
    logic [`KMC_CTAG_W-1:0] col_cmd_ctag = '0;
