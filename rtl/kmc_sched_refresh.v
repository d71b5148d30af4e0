// Refresh targets and the next refresh step of each rank.
`include "kmc_defs.vh"

module kmc_sched_refresh (
    input wire traffic_hold,

    // REFRESH REQUESTS
    input wire [            `KMC_RANKS-1:0] ref_req,
    input wire [            `KMC_RANKS-1:0] ref_urgent,
    input wire [ `KMC_RANKS*`KMC_CMD_W-1:0] ref_type,
    input wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_bank,

    // BANK STATE
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_open,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] hit_pending,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] pre_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] refpb_ok,
    input wire [           `KMC_RANKS-1:0] prea_ok,
    input wire [           `KMC_RANKS-1:0] refab_ok,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] bank_mask,
    input wire [           `KMC_RANKS-1:0] rank_mask,
    input wire [           `KMC_RANKS-1:0] actref_mask,

    // STEPS
    output wire [ `KMC_RANKS*`KMC_BANKS-1:0] urgent_block,
    output wire [            `KMC_RANKS-1:0] ref_do_prea,
    output wire [            `KMC_RANKS-1:0] ref_do_pre,
    output wire [            `KMC_RANKS-1:0] ref_do_ref,
    output wire [`KMC_RANKS*`KMC_BANK_W-1:0] ref_pre_bank
);

  localparam NR = `KMC_RANKS;
  localparam NBR = `KMC_BANKS;
  localparam NB = NR * NBR;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam INDEX_W = RANK_W + BANK_W;
  localparam CMD_W = `KMC_CMD_W;
  localparam PAIR_W = BANK_W - 1;

  // TARGET BANKS
  wire [NB-1:0] ref_target;

  genvar b, r;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_ref_target
      localparam integer RANK = b >> BANK_W;
      localparam [INDEX_W-1:0] INDEX = b;
      localparam [BANK_W-1:0] BANK = INDEX[BANK_W-1:0];
      wire [ CMD_W-1:0] rtype = ref_type[RANK*CMD_W+:CMD_W];
      wire [BANK_W-1:0] rbank = ref_bank[RANK*BANK_W+:BANK_W];
      assign ref_target[b] = (rtype == `KMC_CMD_REFAB) | ((rtype == `KMC_CMD_REFPB) & (rbank == BANK)) |
                ((rtype == `KMC_CMD_REFP2B) & (rbank[PAIR_W-1:0] == BANK[PAIR_W-1:0]));
      assign urgent_block[b] = ref_req[RANK] & ref_urgent[RANK] & ref_target[b];
    end
  endgenerate

  // STEP PER RANK
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ref
      localparam [RANK_W-1:0] RANK = r;
      wire [CMD_W-1:0] rtype = ref_type[r*CMD_W+:CMD_W];
      wire [BANK_W-1:0] rbank = ref_bank[r*BANK_W+:BANK_W];
      wire [INDEX_W-1:0] single = {RANK, rbank};
      wire [INDEX_W-1:0] pair_low = {RANK, 1'b0, rbank[PAIR_W-1:0]};
      wire [INDEX_W-1:0] pair_high = {RANK, 1'b1, rbank[PAIR_W-1:0]};
      wire [NBR-1:0] open_target = bank_open[r*NBR+:NBR] & ref_target[r*NBR+:NBR];
      wire [NBR-1:0] pre_target = open_target & pre_ok[r*NBR+:NBR] & ~bank_mask[r*NBR+:NBR];
      wire has_open = |open_target;
      wire hits = |(open_target & hit_pending[r*NBR+:NBR]);
      wire allowed = ref_req[r] & (ref_urgent[r] | ~traffic_hold);
      wire pre_allowed = allowed & has_open & (ref_urgent[r] | ~hits);
      wire is_ab = (rtype == `KMC_CMD_REFAB);
      wire is_p2b = (rtype == `KMC_CMD_REFP2B);
      wire ref_flag = is_ab ? (refab_ok[r] & ~rank_mask[r]) :
                is_p2b ? (refpb_ok[pair_low] & refpb_ok[pair_high] & ~bank_mask[pair_low] &
                          ~bank_mask[pair_high] & ~actref_mask[r]) :
                (refpb_ok[single] & ~bank_mask[single] & ~actref_mask[r]);
      reg [BANK_W-1:0] first_open;
      integer k;

      always @* begin
        first_open = {BANK_W{1'b0}};
        for (k = NBR - 1; k >= 0; k = k - 1) begin
          if (pre_target[k]) first_open = k[BANK_W-1:0];
        end
      end

      assign ref_do_prea[r] = pre_allowed & is_ab & prea_ok[r] & ~rank_mask[r];
      assign ref_do_pre[r] = pre_allowed & ~is_ab & (|pre_target);
      assign ref_do_ref[r] = allowed & ~has_open & ref_flag;
      assign ref_pre_bank[r*BANK_W+:BANK_W] = first_open;
    end
  endgenerate

endmodule
