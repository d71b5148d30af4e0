`include "kmc_defs.vh"

module kmc_sched_prop (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             traffic_hold,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] act_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] rd_ok,
    input logic [`KMC_RANKS*`KMC_BANKS-1:0] wr_ok,
    input logic [           `KMC_RANKS-1:0] prea_ok,
    input logic [           `KMC_RANKS-1:0] pde_ok,
    input logic [           `KMC_RANKS-1:0] pdx_ok,
    input logic [           `KMC_RANKS-1:0] sre_ok,
    input logic [           `KMC_RANKS-1:0] srx_ok,
    input logic                             row_cmd_valid,
    input logic [           `KMC_CMD_W-1:0] row_cmd_type,
    input logic [          `KMC_RANK_W-1:0] row_cmd_rank,
    input logic [          `KMC_BANK_W-1:0] row_cmd_bank,
    input logic                             col_cmd_valid,
    input logic                             col_cmd_write,
    input logic [          `KMC_RANK_W-1:0] col_cmd_rank,
    input logic [          `KMC_BANK_W-1:0] col_cmd_bank
);

  localparam int NB = `KMC_RANKS * `KMC_BANKS;
  localparam int INDEX_W = `KMC_RANK_W + `KMC_BANK_W;

  // FLAGS AND PICKS ONE CYCLE BACK
  logic [NB-1:0] act_q, pre_q, rd_q, wr_q;
  logic [`KMC_RANKS-1:0] prea_q, pde_q, pdx_q, sre_q, srx_q;
  logic hold_q, valid_q;
  logic prev_row_valid, prev_col_valid;
  logic [`KMC_CMD_W-1:0] prev_row_type;
  logic [`KMC_RANK_W-1:0] prev_row_rank, prev_col_rank;
  logic [`KMC_BANK_W-1:0] prev_row_bank, prev_col_bank;

  always_ff @(posedge clk) begin
    act_q <= act_ok;
    pre_q <= pre_ok;
    rd_q <= rd_ok;
    wr_q <= wr_ok;
    prea_q <= prea_ok;
    pde_q <= pde_ok;
    pdx_q <= pdx_ok;
    sre_q <= sre_ok;
    srx_q <= srx_ok;
    hold_q <= traffic_hold;
    valid_q <= rst_n;
    prev_row_valid <= rst_n && row_cmd_valid;
    prev_row_type <= row_cmd_type;
    prev_row_rank <= row_cmd_rank;
    prev_row_bank <= row_cmd_bank;
    prev_col_valid <= rst_n && col_cmd_valid;
    prev_col_rank <= col_cmd_rank;
    prev_col_bank <= col_cmd_bank;
  end

  // ROW PICK CLASSES
  wire [INDEX_W-1:0] row_index = {row_cmd_rank, row_cmd_bank};
  wire [INDEX_W-1:0] col_index = {col_cmd_rank, col_cmd_bank};
  wire is_act = row_cmd_valid && row_cmd_type == `KMC_CMD_ACT;
  wire is_pre = row_cmd_valid && row_cmd_type == `KMC_CMD_PRE;
  wire is_prea = row_cmd_valid && row_cmd_type == `KMC_CMD_PREA;
  wire is_entry = row_cmd_valid && (row_cmd_type == `KMC_CMD_PDE || row_cmd_type == `KMC_CMD_SRE);
  wire is_exit = row_cmd_valid && (row_cmd_type == `KMC_CMD_PDX || row_cmd_type == `KMC_CMD_SRX);
  function automatic logic rankwide(input logic [`KMC_CMD_W-1:0] kind);
    return kind == `KMC_CMD_PREA || kind == `KMC_CMD_REFAB || kind == `KMC_CMD_PDE ||
        kind == `KMC_CMD_PDX || kind == `KMC_CMD_SRE || kind == `KMC_CMD_SRX ||
        kind == `KMC_CMD_MRW || kind == `KMC_CMD_MRR;
  endfunction

  function automatic logic actref(input logic [`KMC_CMD_W-1:0] kind);
    return kind == `KMC_CMD_ACT || kind == `KMC_CMD_REFPB || kind == `KMC_CMD_REFP2B;
  endfunction

  // Banks a row command names, a pair for REFP2B
  function automatic logic covers(input logic [`KMC_CMD_W-1:0] kind, input logic [`KMC_BANK_W-1:0] named,
                                  input logic [`KMC_BANK_W-1:0] bank);
    if (kind == `KMC_CMD_REFP2B) return named[`KMC_BANK_W-2:0] == bank[`KMC_BANK_W-2:0];
    return (kind == `KMC_CMD_ACT || kind == `KMC_CMD_PRE || kind == `KMC_CMD_REFPB) && named == bank;
  endfunction

  wire prev_same_rank = prev_row_valid && prev_row_rank == row_cmd_rank;
  wire prev_on_rank = prev_same_rank && rankwide(prev_row_type);
  wire prev_on_bank = prev_same_rank && covers(prev_row_type, prev_row_bank, row_cmd_bank);
  wire prev_col_on_bank = prev_col_valid && {prev_col_rank, prev_col_bank} == row_index;
  wire col_after_row = prev_row_valid && prev_row_rank == col_cmd_rank &&
      (rankwide(prev_row_type) || covers(prev_row_type, prev_row_bank, col_cmd_bank));
  wire col_after_col = prev_col_valid || (prev_row_valid && prev_row_type == `KMC_CMD_MRR);

  // ARCS OF THE PICKS
  // A pick needs the flag of the cycle before, and the bank or rank of the
  // pick placed then must not be touched again.
  wire act_enabled = !is_act || (act_q[row_index] && !prev_on_rank && !prev_on_bank && !prev_col_on_bank &&
      !(prev_same_rank && actref(prev_row_type)));
  wire pre_enabled = !is_pre || (pre_q[row_index] && !prev_on_rank && !prev_on_bank && !prev_col_on_bank);
  wire prea_enabled = !is_prea || (prea_q[row_cmd_rank] && !prev_same_rank &&
      !(prev_col_valid && prev_col_rank == row_cmd_rank));
  wire entry_enabled = !is_entry || (!prev_same_rank && !(prev_col_valid && prev_col_rank == row_cmd_rank) &&
      (row_cmd_type == `KMC_CMD_PDE ? pde_q[row_cmd_rank] : sre_q[row_cmd_rank]));
  wire exit_enabled = !is_exit || (!prev_same_rank && !(prev_col_valid && prev_col_rank == row_cmd_rank) &&
      (row_cmd_type == `KMC_CMD_PDX ? pdx_q[row_cmd_rank] : srx_q[row_cmd_rank]));
  wire col_enabled = !col_cmd_valid || ((col_cmd_write ? wr_q[col_index] : rd_q[col_index]) &&
      !col_after_col && !col_after_row);
  // The switch hold stops every ACT and column pick from the next cycle on
  wire hold_kept = !valid_q || !hold_q || (!is_act && !col_cmd_valid);

  // Concurrent form for simulation
`ifndef FORMAL
  p_act_enabled: assert property (@(posedge clk) disable iff (!rst_n) act_enabled);
  p_pre_enabled: assert property (@(posedge clk) disable iff (!rst_n) pre_enabled);
  p_prea_enabled: assert property (@(posedge clk) disable iff (!rst_n) prea_enabled);
  p_entry_enabled: assert property (@(posedge clk) disable iff (!rst_n) entry_enabled);
  p_exit_enabled: assert property (@(posedge clk) disable iff (!rst_n) exit_enabled);
  p_col_enabled: assert property (@(posedge clk) disable iff (!rst_n) col_enabled);
  p_hold_kept: assert property (@(posedge clk) disable iff (!rst_n) hold_kept);

  p_seen_act: cover property (@(posedge clk) disable iff (!rst_n) is_act);
  p_seen_pre: cover property (@(posedge clk) disable iff (!rst_n) is_pre);
  p_seen_prea: cover property (@(posedge clk) disable iff (!rst_n) is_prea);
  p_seen_entry: cover property (@(posedge clk) disable iff (!rst_n) is_entry);
  p_seen_exit: cover property (@(posedge clk) disable iff (!rst_n) is_exit);
  p_seen_col: cover property (@(posedge clk) disable iff (!rst_n) col_cmd_valid);
  p_seen_hold: cover property (@(posedge clk) disable iff (!rst_n) valid_q && hold_q && row_cmd_valid);
`endif

  // Immediate form for formal
  always @(posedge clk) begin
    if (rst_n) begin
      f_act_enabled: assert (act_enabled);
      f_pre_enabled: assert (pre_enabled);
      f_prea_enabled: assert (prea_enabled);
      f_entry_enabled: assert (entry_enabled);
      f_exit_enabled: assert (exit_enabled);
      f_col_enabled: assert (col_enabled);
      f_hold_kept: assert (hold_kept);
`ifdef FORMAL
      f_seen_act: cover (is_act);
      f_seen_pre: cover (is_pre);
      f_seen_prea: cover (is_prea);
      f_seen_entry: cover (is_entry);
      f_seen_exit: cover (is_exit);
      f_seen_col: cover (col_cmd_valid);
      f_seen_hold: cover (valid_q && hold_q && row_cmd_valid);
`endif
    end
  end

endmodule

`ifndef FORMAL
bind kmc_sched kmc_sched_prop u_kmc_sched_prop (.*);
`endif
