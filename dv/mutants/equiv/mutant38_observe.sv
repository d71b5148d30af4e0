// Bank field of each PHY slot as the PHY sees it, zero without a command in the slot.
`include "kmc_defs.vh"

module mutant38_observe (
    input  wire [            `KMC_SLOTS-1:0] valid,
    input  wire [`KMC_SLOTS*`KMC_BANK_W-1:0] bank,
    output wire [`KMC_SLOTS*`KMC_BANK_W-1:0] bank_seen
);

  localparam BANK_W = `KMC_BANK_W;

  genvar slot;
  generate
    for (slot = 0; slot < `KMC_SLOTS; slot = slot + 1) begin : g_slot
      assign bank_seen[slot*BANK_W+:BANK_W] = valid[slot] ? bank[slot*BANK_W+:BANK_W] : {BANK_W{1'b0}};
    end
  endgenerate

endmodule

bind kmc_bank_slots mutant38_observe observe (
    .valid    (phy_cmd_valid),
    .bank     (phy_cmd_bank),
    .bank_seen()
);
