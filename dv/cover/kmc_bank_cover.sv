`include "kmc_defs.vh"

module kmc_bank_cover (
    input logic clk,
    input logic rst_n,
    input logic timing_sel,
    input logic [`KMC_SLOTS-1:0] phy_cmd_valid,
    input logic [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    input logic [`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank
);

  localparam CMD_W = `KMC_CMD_W;
  localparam RANK_W = `KMC_RANK_W;

  function automatic logic placed(input logic [CMD_W-1:0] kind);
    placed = 1'b0;
    for (int slot = 0; slot < `KMC_SLOTS; slot++) begin
      if (phy_cmd_valid[slot] && phy_cmd_type[slot*CMD_W+:CMD_W] == kind) placed = 1'b1;
    end
  endfunction

  function automatic logic placed_rank(input logic [CMD_W-1:0] kind, input logic [RANK_W-1:0] rank);
    placed_rank = 1'b0;
    for (int slot = 0; slot < `KMC_SLOTS; slot++) begin
      if (phy_cmd_valid[slot] && phy_cmd_type[slot*CMD_W+:CMD_W] == kind &&
          phy_cmd_rank[slot*RANK_W+:RANK_W] == rank)
        placed_rank = 1'b1;
    end
  endfunction

  // COMMANDS UNDER TIMING SET 0
  act_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_ACT));
  rd_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_RD));
  wr_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_WR));
  pre_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_PRE));
  prea_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_PREA));
  refab_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_REFAB));
  refpb_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_REFPB));
  refp2b_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_REFP2B));
  pde_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_PDE));
  pdx_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_PDX));
  sre_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_SRE));
  srx_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_SRX));
  mrw_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_MRW));
  mrr_set0: cover property (@(posedge clk) rst_n && !timing_sel && placed(`KMC_CMD_MRR));

  // COMMANDS UNDER TIMING SET 1
  act_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_ACT));
  rd_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_RD));
  wr_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_WR));
  pre_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_PRE));
  prea_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_PREA));
  refab_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_REFAB));
  refpb_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_REFPB));
  refp2b_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_REFP2B));
  pde_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_PDE));
  pdx_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_PDX));
  sre_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_SRE));
  srx_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_SRX));
  mrw_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_MRW));
  mrr_set1: cover property (@(posedge clk) rst_n && timing_sel && placed(`KMC_CMD_MRR));

  // POWER-DOWN AND SELF-REFRESH PER RANK
  pd_entry_rank0: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_PDE, 1'b0));
  pd_exit_rank0: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_PDX, 1'b0));
  sr_entry_rank0: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_SRE, 1'b0));
  sr_exit_rank0: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_SRX, 1'b0));
  pd_entry_rank1: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_PDE, 1'b1));
  pd_exit_rank1: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_PDX, 1'b1));
  sr_entry_rank1: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_SRE, 1'b1));
  sr_exit_rank1: cover property (@(posedge clk) rst_n && placed_rank(`KMC_CMD_SRX, 1'b1));

endmodule

bind kmc_bank kmc_bank_cover u_kmc_bank_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .timing_sel   (timing_sel),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd_type (phy_cmd_type),
    .phy_cmd_rank (phy_cmd_rank)
);
