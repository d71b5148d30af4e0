// MR address of each PHY slot as the PHY sees it, zero unless the slot holds an MRW or MRR.
`include "kmc_defs.vh"

module mutant6_observe (
    input  wire [           `KMC_SLOTS-1:0] valid,
    input  wire [`KMC_SLOTS*`KMC_CMD_W-1:0] kind,
    input  wire [`KMC_SLOTS*`KMC_MRA_W-1:0] mra,
    output wire [`KMC_SLOTS*`KMC_MRA_W-1:0] mra_seen
);

  localparam CMD_W = `KMC_CMD_W;
  localparam MRA_W = `KMC_MRA_W;

  genvar slot;
  generate
    for (slot = 0; slot < `KMC_SLOTS; slot = slot + 1) begin : g_slot
      wire mode_register = (kind[slot*CMD_W+:CMD_W] == `KMC_CMD_MRW) | (kind[slot*CMD_W+:CMD_W] == `KMC_CMD_MRR);
      assign mra_seen[slot*MRA_W+:MRA_W] = (valid[slot] & mode_register) ? mra[slot*MRA_W+:MRA_W] : {MRA_W{1'b0}};
    end
  endgenerate

endmodule

bind kmc_bank_slots mutant6_observe observe (
    .valid   (phy_cmd_valid),
    .kind    (phy_cmd_type),
    .mra     (phy_cmd_mra),
    .mra_seen()
);
