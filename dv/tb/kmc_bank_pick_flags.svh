  // FLAGS AND PICKS OF THE PREVIOUS CYCLE
  logic [`KMC_RANKS*`KMC_BANKS-1:0] act_q;
  logic [`KMC_RANKS*`KMC_BANKS-1:0] pre_q;
  logic [`KMC_RANKS*`KMC_BANKS-1:0] rd_q;
  logic [`KMC_RANKS*`KMC_BANKS-1:0] wr_q;
  logic [`KMC_RANKS*`KMC_BANKS-1:0] refpb_q;
  logic [           `KMC_RANKS-1:0] prea_q;
  logic [           `KMC_RANKS-1:0] refab_q;
  logic [           `KMC_RANKS-1:0] mrw_q;
  logic [           `KMC_RANKS-1:0] mrr_q;
  logic [           `KMC_RANKS-1:0] pde_q;
  logic [           `KMC_RANKS-1:0] pdx_q;
  logic [           `KMC_RANKS-1:0] sre_q;
  logic [           `KMC_RANKS-1:0] srx_q;
  logic                             prev_row_valid;
  logic [           `KMC_CMD_W-1:0] prev_row_type;
  logic [          `KMC_RANK_W-1:0] prev_row_rank;
  logic [          `KMC_BANK_W-1:0] prev_row_bank;
  logic                             prev_col_valid;
  logic [          `KMC_RANK_W-1:0] prev_col_rank;
  logic [          `KMC_BANK_W-1:0] prev_col_bank;

  always_ff @(posedge clk) begin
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
    prev_row_bank <= row_cmd_bank;
    prev_col_valid <= rst_n & col_cmd_valid;
    prev_col_rank <= col_cmd_rank;
    prev_col_bank <= col_cmd_bank;
  end

  // READY FLAG OF EACH PICK
  // REFP2B names the low bank of its pair and needs the flags of both banks.
  wire [`KMC_RANK_W+`KMC_BANK_W-1:0] row_index = {row_cmd_rank, row_cmd_bank};
  wire [`KMC_RANK_W+`KMC_BANK_W-1:0] pair_low = {row_cmd_rank, 1'b0, row_cmd_bank[`KMC_BANK_W-2:0]};
  wire [`KMC_RANK_W+`KMC_BANK_W-1:0] pair_high = {row_cmd_rank, 1'b1, row_cmd_bank[`KMC_BANK_W-2:0]};
  wire [`KMC_RANK_W+`KMC_BANK_W-1:0] col_index = {col_cmd_rank, col_cmd_bank};
  logic row_flag;

  always_comb begin
    case (row_cmd_type)
      `KMC_CMD_ACT:    row_flag = act_q[row_index];
      `KMC_CMD_PRE:    row_flag = pre_q[row_index];
      `KMC_CMD_PREA:   row_flag = prea_q[row_cmd_rank];
      `KMC_CMD_REFAB:  row_flag = refab_q[row_cmd_rank];
      `KMC_CMD_REFPB:  row_flag = refpb_q[row_index];
      `KMC_CMD_REFP2B: row_flag = !row_cmd_bank[`KMC_BANK_W-1] && refpb_q[pair_low] && refpb_q[pair_high];
      `KMC_CMD_PDE:    row_flag = pde_q[row_cmd_rank];
      `KMC_CMD_PDX:    row_flag = pdx_q[row_cmd_rank];
      `KMC_CMD_SRE:    row_flag = sre_q[row_cmd_rank];
      `KMC_CMD_SRX:    row_flag = srx_q[row_cmd_rank];
      `KMC_CMD_MRW:    row_flag = mrw_q[row_cmd_rank];
      `KMC_CMD_MRR:    row_flag = mrr_q[row_cmd_rank];
      default:         row_flag = 1'b0;
    endcase
  end

  wire col_flag = col_cmd_write ? wr_q[col_index] : rd_q[col_index];
