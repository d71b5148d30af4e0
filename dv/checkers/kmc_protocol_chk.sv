`include "kmc_defs.vh"

module kmc_protocol_chk #(
    parameter int NUM_RANKS = 2,
    parameter int NUM_BANKS = 16,
    parameter bit FATAL = 1'b1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `KMC_SLOTS-1:0] cmd_valid,
    input logic [ `KMC_SLOTS*`KMC_CMD_W-1:0] cmd_type,
    input logic [`KMC_SLOTS*`KMC_RANK_W-1:0] cmd_rank,
    input logic [`KMC_SLOTS*`KMC_BANK_W-1:0] cmd_bank,
    input logic                              dram_reset_n = 1'b1,
    // Only the protocol fields of the timing set are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           `KMC_TSET_W-1:0] timing,
    /* verilator lint_on UNUSEDSIGNAL */
    // PWR0 and REF0 fields for the reachability bounds
    input logic                              quiet     = 1'b0,  // ports idle, nothing open
    input logic                              pd_enable = 1'b0,
    input logic                              sr_enable = 1'b0,
    input logic [                      15:0] pd_idle   = '1,
    input logic [                      15:0] sr_idle   = '1,
    input logic [                       3:0] postpone  = '1
);

  // AGES AND STAMP PLACES
  // Every stamp place of the Petri net is an age counter in ticks here, saturating at AGE_MAX,
  // which also stands for a place that never held a token.
  localparam int AGE_W = 16;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int GROUPS = 4;
  localparam int WINDOW = 4;
  localparam int BANK_STAMPS = NUM_RANKS * NUM_BANKS;
  localparam int RANK_STAMPS = 20;

  localparam int S_ACT = 0;
  localparam int S_PRE = BANK_STAMPS;
  localparam int S_RD = 2 * BANK_STAMPS;
  localparam int S_WR = 3 * BANK_STAMPS;
  localparam int S_REF = 4 * BANK_STAMPS;
  localparam int S_RANK = 5 * BANK_STAMPS;
  localparam int S_READ = S_RANK + NUM_RANKS * RANK_STAMPS;
  localparam int STAMPS = S_READ + 1;

  localparam int R_PREA = 0;  // offsets within a rank's stamps
  localparam int R_PRE = 1;
  localparam int R_ACT = 2;
  localparam int R_RD_GROUP = 3;
  localparam int R_WR_GROUP = 7;
  localparam int R_COLUMN = 11;
  localparam int R_REFAB = 12;
  localparam int R_REFPB = 13;
  localparam int R_MRW = 14;
  localparam int R_MRR = 15;
  localparam int R_PDE = 16;
  localparam int R_PDX = 17;
  localparam int R_SRE = 18;
  localparam int R_SRX = 19;

  // RELATIONS, NAMED AS THE NET'S ARCS
  localparam int I_BUS_ACT = 0;
  localparam int I_SLOT = 1;
  localparam int I_IN_POWER_DOWN = 2;
  localparam int I_IN_SELF_REFRESH = 3;
  localparam int I_ACT_BANK_CLOSED = 4;
  localparam int I_COL_BANK_OPEN = 5;
  localparam int I_PRE_BANK_OPEN = 6;
  localparam int I_REF_BANK_CLOSED = 7;
  localparam int I_RANK_CLOSED = 8;
  localparam int I_PDX_NEEDS_PD = 9;
  localparam int I_SRX_NEEDS_SR = 10;
  localparam int I_TRC = 11;
  localparam int I_TRCD = 12;
  localparam int I_TRAS = 13;
  localparam int I_TRPPB = 14;
  localparam int I_TRPAB = 15;
  localparam int I_TRTP = 16;
  localparam int I_TWR = 17;
  localparam int I_TRRD = 18;
  localparam int I_TFAW = 19;
  localparam int I_TCCD_L = 20;
  localparam int I_TCCD_S = 21;
  localparam int I_TRTW = 22;
  localparam int I_TWTR_L = 23;
  localparam int I_TWTR_S = 24;
  localparam int I_TCCD_R = 25;
  localparam int I_TRFCAB = 26;
  localparam int I_TRFCPB = 27;
  localparam int I_TPBR2ACT = 28;
  localparam int I_TPBR2PBR = 29;
  localparam int I_TMRW = 30;
  localparam int I_TMRD = 31;
  localparam int I_TMRR = 32;
  localparam int I_TCKE = 33;
  localparam int I_TXP = 34;
  localparam int I_TSR = 35;
  localparam int I_TXSR = 36;
  localparam int I_BAD_COMMAND = 37;
  localparam int I_PD_REACHABLE = 38;
  localparam int I_SR_REACHABLE = 39;
  localparam int I_ENTRY_DATA_IDLE = 40;
  localparam int I_IN_DRAM_RESET = 41;
  localparam int RELATIONS = 42;

  typedef logic [STAMPS-1:0][AGE_W-1:0] ages_t;
  typedef logic [NUM_RANKS-1:0][WINDOW-1:0][AGE_W-1:0] window_t;
  typedef logic [RELATIONS-1:0] relations_t;

  typedef struct packed {
    logic                   valid;
    logic [`KMC_CMD_W-1:0]  kind;
    logic [`KMC_RANK_W-1:0] rank;
    logic [`KMC_BANK_W-1:0] bank;
  } command_t;

  typedef struct packed {
    logic [BANK_STAMPS-1:0] open;
    logic [NUM_RANKS-1:0]   power_down;
    logic [NUM_RANKS-1:0]   self_refresh;
  } state_t;

  // HELPERS
  // Functions take whole commands and the whole timing image and read only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int rank_stamp(input int rank, input int offset);
    return S_RANK + rank * RANK_STAMPS + offset;
  endfunction

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + 1'b1;
  endfunction

  function automatic logic below(input logic [AGE_W-1:0] age, input logic [11:0] need);
    return age < AGE_W'(need);
  endfunction

  function automatic int banks_of(input logic [`KMC_CMD_W-1:0] kind);
    case (kind)
      `KMC_CMD_ACT, `KMC_CMD_RD, `KMC_CMD_WR, `KMC_CMD_PRE, `KMC_CMD_REFPB: return NUM_BANKS;
      `KMC_CMD_REFP2B: return NUM_BANKS / 2;
      `KMC_CMD_PREA, `KMC_CMD_REFAB, `KMC_CMD_PDE, `KMC_CMD_PDX, `KMC_CMD_SRE, `KMC_CMD_SRX,
      `KMC_CMD_MRW, `KMC_CMD_MRR:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic logic known(input command_t command);
    return command.valid && int'(command.rank) < NUM_RANKS && banks_of(command.kind) != 0 &&
        (banks_of(command.kind) == 1 || int'(command.bank) < banks_of(command.kind));
  endfunction

  function automatic logic refreshes(input command_t command, input int bank);
    if (command.kind == `KMC_CMD_REFPB) return int'(command.bank) == bank;
    if (command.kind == `KMC_CMD_REFP2B) return int'(command.bank) == bank % (NUM_BANKS / 2);
    return 1'b0;
  endfunction

  // PRODUCTION: which stamp places a command marks
  function automatic logic [STAMPS-1:0] produce(input command_t command);
    logic [STAMPS-1:0] marks;
    int rank, bank, group;
    marks = '0;
    if (known(command)) begin
      rank  = int'(command.rank);
      bank  = int'(command.bank);
      group = int'(command.bank[3:2]);
      case (command.kind)
        `KMC_CMD_ACT: begin
          marks[S_ACT+rank*NUM_BANKS+bank] = 1'b1;
          marks[rank_stamp(rank, R_ACT)]   = 1'b1;
        end
        `KMC_CMD_RD: begin
          marks[S_RD+rank*NUM_BANKS+bank]           = 1'b1;
          marks[rank_stamp(rank, R_RD_GROUP+group)] = 1'b1;
          marks[rank_stamp(rank, R_COLUMN)]         = 1'b1;
          marks[S_READ]                             = 1'b1;
        end
        `KMC_CMD_WR: begin
          marks[S_WR+rank*NUM_BANKS+bank]           = 1'b1;
          marks[rank_stamp(rank, R_WR_GROUP+group)] = 1'b1;
          marks[rank_stamp(rank, R_COLUMN)]         = 1'b1;
        end
        `KMC_CMD_MRR: begin
          for (int g = 0; g < GROUPS; g++) marks[rank_stamp(rank, R_RD_GROUP+g)] = 1'b1;
          marks[rank_stamp(rank, R_MRR)]    = 1'b1;
          marks[rank_stamp(rank, R_COLUMN)] = 1'b1;
          marks[S_READ]                     = 1'b1;
        end
        `KMC_CMD_PRE: begin
          marks[S_PRE+rank*NUM_BANKS+bank] = 1'b1;
          marks[rank_stamp(rank, R_PRE)]   = 1'b1;
        end
        `KMC_CMD_REFPB, `KMC_CMD_REFP2B: begin
          for (int b = 0; b < NUM_BANKS; b++)
          if (refreshes(command, b)) marks[S_REF+rank*NUM_BANKS+b] = 1'b1;
          marks[rank_stamp(rank, R_REFPB)] = 1'b1;
        end
        `KMC_CMD_PREA:  marks[rank_stamp(rank, R_PREA)] = 1'b1;
        `KMC_CMD_REFAB: marks[rank_stamp(rank, R_REFAB)] = 1'b1;
        `KMC_CMD_MRW:   marks[rank_stamp(rank, R_MRW)] = 1'b1;
        `KMC_CMD_PDE:   marks[rank_stamp(rank, R_PDE)] = 1'b1;
        `KMC_CMD_PDX:   marks[rank_stamp(rank, R_PDX)] = 1'b1;
        `KMC_CMD_SRE:   marks[rank_stamp(rank, R_SRE)] = 1'b1;
        `KMC_CMD_SRX:   marks[rank_stamp(rank, R_SRX)] = 1'b1;
        default:        ;
      endcase
    end
    return marks;
  endfunction

  // STATE PLACES
  function automatic state_t fire_state(input state_t state, input command_t command);
    state_t next;
    int rank;
    next = state;
    rank = int'(command.rank);
    if (known(command)) begin
      case (command.kind)
        `KMC_CMD_ACT: next.open[rank*NUM_BANKS+int'(command.bank)] = 1'b1;
        `KMC_CMD_PRE: next.open[rank*NUM_BANKS+int'(command.bank)] = 1'b0;
        `KMC_CMD_PREA: for (int b = 0; b < NUM_BANKS; b++) next.open[rank*NUM_BANKS+b] = 1'b0;
        `KMC_CMD_PDE: next.power_down[rank] = 1'b1;
        `KMC_CMD_PDX: next.power_down[rank] = 1'b0;
        `KMC_CMD_SRE: next.self_refresh[rank] = 1'b1;
        `KMC_CMD_SRX: next.self_refresh[rank] = 1'b0;
        default: ;
      endcase
    end
    return next;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT COMMANDS
  command_t command[`KMC_SLOTS];
  always_comb begin
    for (int s = 0; s < `KMC_SLOTS; s++) begin
      command[s].valid = cmd_valid[s];
      command[s].kind  = cmd_type[s*`KMC_CMD_W+:`KMC_CMD_W];
      command[s].rank  = cmd_rank[s*`KMC_RANK_W+:`KMC_RANK_W];
      command[s].bank  = cmd_bank[s*`KMC_BANK_W+:`KMC_BANK_W];
    end
  end

  // REGISTERED NET
  ages_t age_reg;  // ages at tick 0 of the cycle
  window_t window_reg;  // ages of the last four ACTs per rank, youngest first
  state_t state_reg;
  logic act_in_slot1_reg;  // an ACT in slot 1 also holds the next tick

  // The net as each slot sees it. Slot 1 sees slot 0 of its own cycle.
  ages_t age_view[`KMC_SLOTS];
  window_t window_view[`KMC_SLOTS];
  state_t state_view[`KMC_SLOTS];
  logic bus_taken[`KMC_SLOTS];
  logic [STAMPS-1:0] marks[`KMC_SLOTS];
  ages_t age_next;
  window_t window_next;
  state_t state_next;
  relations_t violation;

  function automatic logic opens_window(input command_t slot, input int rank);
    return known(slot) && slot.kind == `KMC_CMD_ACT && int'(slot.rank) == rank;
  endfunction

  always_comb begin
    for (int s = 0; s < `KMC_SLOTS; s++) marks[s] = produce(command[s]);

    age_view[0] = age_reg;
    window_view[0] = window_reg;
    state_view[0] = state_reg;
    bus_taken[0] = act_in_slot1_reg;
    bus_taken[1] = command[0].valid && command[0].kind == `KMC_CMD_ACT;
    state_view[1] = fire_state(state_reg, command[0]);
    state_next = fire_state(state_view[1], command[1]);

    for (int i = 0; i < STAMPS; i++) begin
      age_view[1][i] = marks[0][i] ? AGE_W'(1) : older(age_reg[i]);
      age_next[i]    = marks[1][i] ? AGE_W'(1) : older(age_view[1][i]);
    end

    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int w = 0; w < WINDOW; w++) window_view[1][r][w] = older(window_reg[r][w]);
      if (opens_window(command[0], r)) begin
        for (int w = WINDOW - 1; w > 0; w--) window_view[1][r][w] = older(window_reg[r][w-1]);
        window_view[1][r][0] = AGE_W'(1);
      end
      for (int w = 0; w < WINDOW; w++) window_next[r][w] = older(window_view[1][r][w]);
      if (opens_window(command[1], r)) begin
        for (int w = WINDOW - 1; w > 0; w--) window_next[r][w] = older(window_view[1][r][w-1]);
        window_next[r][0] = AGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_reg          <= {STAMPS{AGE_MAX}};
      window_reg       <= {(NUM_RANKS * WINDOW) {AGE_MAX}};
      state_reg        <= '0;
      act_in_slot1_reg <= 1'b0;
    end else begin
      age_reg          <= age_next;
      window_reg       <= window_next;
      state_reg        <= state_next;
      act_in_slot1_reg <= command[1].valid && command[1].kind == `KMC_CMD_ACT;
    end
  end

  // ENABLING
  // A bit of a young vector is set while that stamp's token is younger than the relation.
  // The command of the slot then selects the bits of its bank, group or rank. Every relation
  // takes its interval from the timing input, the set in force at the later command, and
  // stamps keep their ages across a switch.
  for (genvar s = 0; s < `KMC_SLOTS; s++) begin : tick
    logic [BANK_STAMPS-1:0] young_rc, young_rcd, young_ras, young_rrd, young_rppb;
    logic [BANK_STAMPS-1:0] young_rtp, young_wr, young_rfcpb, young_pbr2act;
    logic [NUM_RANKS-1:0] young_rpab, young_rppb_rank, young_rrd_rank, young_faw, young_ccdr;
    logic [NUM_RANKS-1:0] young_rfcab, young_pbr2pbr, young_mrw, young_mrd, young_mrr;
    logic [NUM_RANKS-1:0] young_cke, young_xp, young_sr, young_xsr;
    logic [NUM_RANKS*GROUPS-1:0] young_rd_ccdl, young_rd_ccds, young_wr_ccdl, young_wr_ccds;
    logic [NUM_RANKS*GROUPS-1:0] young_wtrl, young_wtrs;
    logic young_rtw;
    relations_t broken;

    always_comb begin
      for (int i = 0; i < BANK_STAMPS; i++) begin
        young_rc[i]      = below(age_view[s][S_ACT+i], 12'(timing[`KMC_T_RC]));
        young_rcd[i]     = below(age_view[s][S_ACT+i], 12'(timing[`KMC_T_RCD]));
        young_ras[i]     = below(age_view[s][S_ACT+i], 12'(timing[`KMC_T_RAS]));
        young_rrd[i]     = below(age_view[s][S_ACT+i], 12'(timing[`KMC_T_RRD]));
        young_rppb[i]    = below(age_view[s][S_PRE+i], 12'(timing[`KMC_T_RPPB]));
        young_rtp[i]     = below(age_view[s][S_RD+i], 12'(timing[`KMC_T_RTP]));
        young_wr[i]      = below(age_view[s][S_WR+i], 12'(timing[`KMC_T_WR]));
        young_rfcpb[i]   = below(age_view[s][S_REF+i], 12'(timing[`KMC_T_RFCPB]));
        young_pbr2act[i] = below(age_view[s][S_REF+i], 12'(timing[`KMC_T_PBR2ACT]));
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        young_rpab[r] = below(age_view[s][rank_stamp(r, R_PREA)], 12'(timing[`KMC_T_RPAB]));
        young_rppb_rank[r] = below(age_view[s][rank_stamp(r, R_PRE)], 12'(timing[`KMC_T_RPPB]));
        young_rrd_rank[r] = below(age_view[s][rank_stamp(r, R_ACT)], 12'(timing[`KMC_T_RRD]));
        young_faw[r] = below(window_view[s][r][WINDOW-1], 12'(timing[`KMC_T_FAW]));
        young_ccdr[r] = below(age_view[s][rank_stamp(r, R_COLUMN)], 12'(timing[`KMC_T_CCDR]));
        young_rfcab[r] = below(age_view[s][rank_stamp(r, R_REFAB)], timing[`KMC_T_RFCAB]);
        young_pbr2pbr[r] = below(age_view[s][rank_stamp(r, R_REFPB)], 12'(timing[`KMC_T_PBR2PBR]));
        young_mrw[r] = below(age_view[s][rank_stamp(r, R_MRW)], 12'(timing[`KMC_T_MRW]));
        young_mrd[r] = below(age_view[s][rank_stamp(r, R_MRW)], 12'(timing[`KMC_T_MRD]));
        young_mrr[r] = below(age_view[s][rank_stamp(r, R_MRR)], 12'(timing[`KMC_T_MRR]));
        young_cke[r] = below(age_view[s][rank_stamp(r, R_PDE)], 12'(timing[`KMC_T_CKE]));
        young_xp[r] = below(age_view[s][rank_stamp(r, R_PDX)], 12'(timing[`KMC_T_XP]));
        young_sr[r] = below(age_view[s][rank_stamp(r, R_SRE)], timing[`KMC_T_SR]);
        young_xsr[r] = below(age_view[s][rank_stamp(r, R_SRX)], timing[`KMC_T_XSR]);
        for (int g = 0; g < GROUPS; g++) begin
          young_rd_ccdl[r*GROUPS+g] =
              below(age_view[s][rank_stamp(r, R_RD_GROUP+g)], 12'(timing[`KMC_T_CCDL]));
          young_rd_ccds[r*GROUPS+g] =
              below(age_view[s][rank_stamp(r, R_RD_GROUP+g)], 12'(timing[`KMC_T_CCDS]));
          young_wr_ccdl[r*GROUPS+g] =
              below(age_view[s][rank_stamp(r, R_WR_GROUP+g)], 12'(timing[`KMC_T_CCDL]));
          young_wr_ccds[r*GROUPS+g] =
              below(age_view[s][rank_stamp(r, R_WR_GROUP+g)], 12'(timing[`KMC_T_CCDS]));
          young_wtrl[r*GROUPS+g] =
              below(age_view[s][rank_stamp(r, R_WR_GROUP+g)], 12'(timing[`KMC_T_WTRL]));
          young_wtrs[r*GROUPS+g] =
              below(age_view[s][rank_stamp(r, R_WR_GROUP+g)], 12'(timing[`KMC_T_WTRS]));
        end
      end
      young_rtw = below(age_view[s][S_READ], 12'(timing[`KMC_T_RTW]));
    end

    logic [NUM_BANKS-1:0] this_bank, refreshed, open_banks;
    logic [GROUPS-1:0] this_group;
    logic [NUM_RANKS-1:0] this_rank;
    logic [NUM_BANKS-1:0] rrd_banks, rppb_banks, rtp_banks, wr_banks, pbr2act_banks;
    logic [GROUPS-1:0] rd_ccdl, rd_ccds, wr_ccdl, wr_ccds, wtrl, wtrs;
    logic is_act, is_rd, is_wr, is_mrr, is_pre, is_prea, is_refpb, is_refab;
    logic is_pde, is_pdx, is_sre, is_srx, is_mrw, in_bank;

    always_comb begin
      int rank, bank;
      rank = int'(command[s].rank) % NUM_RANKS;
      bank = (banks_of(command[s].kind) == 1) ? 0 : int'(command[s].bank) % NUM_BANKS;
      in_bank = known(command[s]);

      this_bank = '0;
      this_bank[bank] = 1'b1;
      this_group = '0;
      this_group[bank>>2] = 1'b1;
      this_rank = '0;
      this_rank[rank] = 1'b1;
      refreshed = '0;
      for (int b = 0; b < NUM_BANKS; b++) refreshed[b] = refreshes(command[s], b);

      open_banks = state_view[s].open[rank*NUM_BANKS+:NUM_BANKS];
      rrd_banks = young_rrd[rank*NUM_BANKS+:NUM_BANKS];
      rppb_banks = young_rppb[rank*NUM_BANKS+:NUM_BANKS];
      rtp_banks = young_rtp[rank*NUM_BANKS+:NUM_BANKS];
      wr_banks = young_wr[rank*NUM_BANKS+:NUM_BANKS];
      pbr2act_banks = young_pbr2act[rank*NUM_BANKS+:NUM_BANKS];
      rd_ccdl = young_rd_ccdl[rank*GROUPS+:GROUPS];
      rd_ccds = young_rd_ccds[rank*GROUPS+:GROUPS];
      wr_ccdl = young_wr_ccdl[rank*GROUPS+:GROUPS];
      wr_ccds = young_wr_ccds[rank*GROUPS+:GROUPS];
      wtrl = young_wtrl[rank*GROUPS+:GROUPS];
      wtrs = young_wtrs[rank*GROUPS+:GROUPS];

      is_act = in_bank && command[s].kind == `KMC_CMD_ACT;
      is_rd = in_bank && command[s].kind == `KMC_CMD_RD;
      is_wr = in_bank && command[s].kind == `KMC_CMD_WR;
      is_mrr = in_bank && command[s].kind == `KMC_CMD_MRR;
      is_pre = in_bank && command[s].kind == `KMC_CMD_PRE;
      is_prea = in_bank && command[s].kind == `KMC_CMD_PREA;
      is_refpb = in_bank && (command[s].kind == `KMC_CMD_REFPB ||
                             command[s].kind == `KMC_CMD_REFP2B);
      is_refab = in_bank && command[s].kind == `KMC_CMD_REFAB;
      is_pde = in_bank && command[s].kind == `KMC_CMD_PDE;
      is_pdx = in_bank && command[s].kind == `KMC_CMD_PDX;
      is_sre = in_bank && command[s].kind == `KMC_CMD_SRE;
      is_srx = in_bank && command[s].kind == `KMC_CMD_SRX;
      is_mrw = in_bank && command[s].kind == `KMC_CMD_MRW;

      broken = '0;
      broken[I_BAD_COMMAND] = command[s].valid && !in_bank;

      // Bus and rank-wide arcs
      broken[I_BUS_ACT] = in_bank && bus_taken[s];
      broken[I_SLOT] = in_bank && ((is_rd || is_wr) ? (s != 1) : (s != 0));
      broken[I_IN_POWER_DOWN] = in_bank && !is_pdx && state_view[s].power_down[rank];
      broken[I_IN_SELF_REFRESH] = in_bank && !is_srx && state_view[s].self_refresh[rank];
      broken[I_TRFCAB] = in_bank && young_rfcab[rank];
      broken[I_TMRR] = in_bank && young_mrr[rank];
      broken[I_TXP] = in_bank && young_xp[rank];
      broken[I_TXSR] = in_bank && young_xsr[rank];
      broken[I_TMRW] = is_mrw && young_mrw[rank];
      broken[I_TMRD] = in_bank && !is_mrw && young_mrd[rank];

      // Bank state
      broken[I_ACT_BANK_CLOSED] = is_act && |(open_banks & this_bank);
      broken[I_COL_BANK_OPEN] = (is_rd || is_wr) && !(|(open_banks & this_bank));
      broken[I_PRE_BANK_OPEN] = is_pre && !(|(open_banks & this_bank));
      broken[I_REF_BANK_CLOSED] = is_refpb && |(open_banks & refreshed);
      broken[I_RANK_CLOSED] = (is_refab || is_pde || is_sre) && |open_banks;
      broken[I_PDX_NEEDS_PD] = is_pdx && !state_view[s].power_down[rank];
      broken[I_SRX_NEEDS_SR] = is_srx && !state_view[s].self_refresh[rank];

      // Row timing
      broken[I_TRC] = is_act && |(young_rc[rank*NUM_BANKS+:NUM_BANKS] & this_bank);
      broken[I_TRCD] = (is_rd || is_wr) && |(young_rcd[rank*NUM_BANKS+:NUM_BANKS] & this_bank);
      broken[I_TRAS] = (is_pre && |(young_ras[rank*NUM_BANKS+:NUM_BANKS] & this_bank)) ||
          (is_prea && |young_ras[rank*NUM_BANKS+:NUM_BANKS]);
      broken[I_TRRD] = (is_act && |(rrd_banks & ~this_bank)) || (is_refpb && young_rrd_rank[rank]);
      broken[I_TFAW] = is_act && young_faw[rank];
      broken[I_TRPPB] = ((is_act || is_refpb) && |(rppb_banks & (is_act ? this_bank : refreshed))) ||
          (is_refab && young_rppb_rank[rank]);
      broken[I_TRPAB] = (is_act || is_refpb || is_refab) && young_rpab[rank];
      broken[I_TRTP] = (is_pre && |(rtp_banks & this_bank)) || (is_prea && |rtp_banks);
      broken[I_TWR] = (is_pre && |(wr_banks & this_bank)) || (is_prea && |wr_banks);
      broken[I_TRFCPB] = is_act && |(young_rfcpb[rank*NUM_BANKS+:NUM_BANKS] & this_bank);
      broken[I_TPBR2ACT] = is_act && |(pbr2act_banks & ~this_bank);
      broken[I_TPBR2PBR] = is_refpb && young_pbr2pbr[rank];

      // Column timing. An MRR counts as a read in every bank group of its rank.
      broken[I_TCCD_L] = (is_rd && |(rd_ccdl & this_group)) || (is_wr && |(wr_ccdl & this_group)) ||
          (is_mrr && |rd_ccdl);
      broken[I_TCCD_S] = (is_rd && |(rd_ccds & ~this_group)) || (is_wr && |(wr_ccds & ~this_group));
      broken[I_TWTR_L] = (is_rd && |(wtrl & this_group)) || (is_mrr && |wtrl);
      broken[I_TWTR_S] = is_rd && |(wtrs & ~this_group);
      broken[I_TRTW] = is_wr && young_rtw;
      broken[I_TCCD_R] = (is_rd || is_wr || is_mrr) && |(young_ccdr & ~this_rank);

      // Power states
      broken[I_TCKE] = is_pdx && young_cke[rank];
      broken[I_TSR] = is_srx && young_sr[rank];
    end
  end

  // REACHABILITY OF POWER-DOWN AND SELF-REFRESH
  // The dead-lock analysis of the reference document (DRAMPyML: A Formal Description of DRAM
  // Protocols with Timed Petri Nets, section on formal analysis) keeps power-down and
  // self-refresh reachable. Here every rank must have entered them within the bound once the
  // ports are quiet and the last ACT, RD or WR has issued.
  // The bounds of the specification (Power-down and self-refresh), in cycles.
  function automatic logic [31:0] half_up(input logic [31:0] ticks);
    return (ticks + 1) >> 1;
  endfunction

  logic [31:0] settle;
  logic [31:0] pd_bound;
  logic [31:0] sr_bound;

  always_comb begin
    logic [31:0] refresh;
    refresh = 32'(timing[`KMC_T_RFCAB]);
    if (32'(timing[`KMC_T_PBR2PBR]) > refresh) refresh = 32'(timing[`KMC_T_PBR2PBR]);
    settle = 32'(timing[`KMC_T_WL]) + 32'd2 + (32'(postpone) + 32'd1) * half_up(refresh) +
        half_up(32'(timing[`KMC_T_WR]) + 32'(timing[`KMC_T_RPAB]) + 32'(timing[`KMC_T_MRR]) +
                32'(timing[`KMC_T_CKE]) + 32'(timing[`KMC_T_XP]) + 32'(timing[`KMC_T_XSR])) + 32'd64;
    pd_bound = 32'(pd_idle == '0 ? 16'd1 : pd_idle) + settle;
    sr_bound = 32'(sr_idle == '0 ? 16'd1 : sr_idle) + settle;
  end

  logic [31:0] quiet_cycles_reg;
  logic [31:0] pd_bound_reg;
  logic [31:0] sr_bound_reg;
  logic pd_enable_reg;
  logic sr_enable_reg;
  logic [NUM_RANKS-1:0] pd_reached_reg;  // in power-down or self-refresh since the count began
  logic [NUM_RANKS-1:0] sr_reached_reg;
  logic traffic_command;
  logic restart;
  relations_t unreachable;

  always_comb begin
    traffic_command = 1'b0;
    for (int s = 0; s < `KMC_SLOTS; s++)
    if (known(command[s]) && (command[s].kind == `KMC_CMD_ACT || command[s].kind == `KMC_CMD_RD ||
                              command[s].kind == `KMC_CMD_WR))
      traffic_command = 1'b1;
    restart = !quiet || traffic_command || pd_bound != pd_bound_reg || sr_bound != sr_bound_reg ||
        pd_enable != pd_enable_reg || sr_enable != sr_enable_reg;
    unreachable = '0;
    unreachable[I_PD_REACHABLE] = pd_enable && !restart && quiet_cycles_reg == pd_bound &&
        !(&pd_reached_reg);
    unreachable[I_SR_REACHABLE] = sr_enable && !restart && quiet_cycles_reg == sr_bound &&
        !(&sr_reached_reg);
  end

  always_ff @(posedge clk) begin
    pd_bound_reg <= pd_bound;
    sr_bound_reg <= sr_bound;
    pd_enable_reg <= pd_enable;
    sr_enable_reg <= sr_enable;
    if (!rst_n || restart) begin
      quiet_cycles_reg <= '0;
      pd_reached_reg   <= '0;
      sr_reached_reg   <= '0;
    end else begin
      if (quiet_cycles_reg != '1) quiet_cycles_reg <= quiet_cycles_reg + 1'b1;
      pd_reached_reg <= pd_reached_reg | state_next.power_down | state_next.self_refresh;
      sr_reached_reg <= sr_reached_reg | state_next.self_refresh;
    end
  end

  // DATA IDLE AT POWER-DOWN AND SELF-REFRESH ENTRY
  // The channel's data is taken as in flight from a RD to the last beat at the longest read
  // latency (RL + 1) and from a WR to its last beat (WL + 1), because the PHY may return read
  // data as late as RL. PDE and SRE must see no data in flight, and neither may the PREA
  // that goes before them, which is the last command to the rank.
  logic [8:0] data_busy_reg;  // cycles of the channel's data still to come
  logic [8:0] data_busy_next;
  logic [NUM_RANKS-1:0] prea_busy_reg;  // last command to the rank was a PREA with data in flight
  logic [NUM_RANKS-1:0] prea_busy_next;
  relations_t entry_broken;

  always_comb begin
    data_busy_next = data_busy_reg == '0 ? '0 : data_busy_reg - 1'b1;
    prea_busy_next = prea_busy_reg;
    entry_broken = '0;
    for (int s = 0; s < `KMC_SLOTS; s++) begin
      if (known(command[s])) begin
        if ((command[s].kind == `KMC_CMD_PDE || command[s].kind == `KMC_CMD_SRE) &&
            (data_busy_reg != '0 || prea_busy_reg[command[s].rank]))
          entry_broken[I_ENTRY_DATA_IDLE] = 1'b1;
        prea_busy_next[command[s].rank] = command[s].kind == `KMC_CMD_PREA && data_busy_reg != '0;
      end
    end
    for (int s = 0; s < `KMC_SLOTS; s++) begin
      if (known(command[s]) && command[s].kind == `KMC_CMD_RD &&
          data_busy_next < 9'(timing[`KMC_T_RL]) + 9'd1)
        data_busy_next = 9'(timing[`KMC_T_RL]) + 9'd1;
      if (known(command[s]) && command[s].kind == `KMC_CMD_WR &&
          data_busy_next < 9'(timing[`KMC_T_WL]) + 9'd1)
        data_busy_next = 9'(timing[`KMC_T_WL]) + 9'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_busy_reg <= '0;
      prea_busy_reg <= '0;
    end else begin
      data_busy_reg <= data_busy_next;
      prea_busy_reg <= prea_busy_next;
    end
  end

  // NO COMMAND WHILE THE DRAM IS IN RESET
  // Any command counts, known or not. The rule also holds in reset from its second cycle,
  // because the first sample of a reset still shows the slots from before it.
  /* verilator lint_off PROCASSINIT */
  logic reset_held_reg = 1'b0;  // rst_n low at the previous edge, never reset
  /* verilator lint_on PROCASSINIT */
  relations_t reset_broken;

  always_ff @(posedge clk) reset_held_reg <= !rst_n;

  always_comb begin
    reset_broken = '0;
    reset_broken[I_IN_DRAM_RESET] = (rst_n || reset_held_reg) && |cmd_valid && !dram_reset_n;
  end

  assign violation = tick[0].broken | tick[1].broken | unreachable | entry_broken | reset_broken;

  // REPORTING
  int unsigned concurrent_fails[RELATIONS];
  int unsigned immediate_fails [RELATIONS];

  function automatic void report(input int unsigned index, input bit immediate, input string name);
    if (index >= RELATIONS) return;
    if (immediate) immediate_fails[index]++;
    else concurrent_fails[index]++;
    if (FATAL) $error("%m: %s violated, slot 0 %p, slot 1 %p", name, command[0], command[1]);
    else if (!immediate) $display("%m: %s violated at %0t", name, $time);
  endfunction

  `define KMC_PROTOCOL_PROPERTY(name, index) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !violation[index]) \
    else report(index, 1'b0, `"name`");

  `KMC_PROTOCOL_PROPERTY(bus_act, I_BUS_ACT)
  `KMC_PROTOCOL_PROPERTY(slot, I_SLOT)
  `KMC_PROTOCOL_PROPERTY(in_power_down, I_IN_POWER_DOWN)
  `KMC_PROTOCOL_PROPERTY(in_self_refresh, I_IN_SELF_REFRESH)
  `KMC_PROTOCOL_PROPERTY(act_bank_closed, I_ACT_BANK_CLOSED)
  `KMC_PROTOCOL_PROPERTY(col_bank_open, I_COL_BANK_OPEN)
  `KMC_PROTOCOL_PROPERTY(pre_bank_open, I_PRE_BANK_OPEN)
  `KMC_PROTOCOL_PROPERTY(ref_bank_closed, I_REF_BANK_CLOSED)
  `KMC_PROTOCOL_PROPERTY(rank_closed, I_RANK_CLOSED)
  `KMC_PROTOCOL_PROPERTY(pdx_needs_pd, I_PDX_NEEDS_PD)
  `KMC_PROTOCOL_PROPERTY(srx_needs_sr, I_SRX_NEEDS_SR)
  `KMC_PROTOCOL_PROPERTY(tRC, I_TRC)
  `KMC_PROTOCOL_PROPERTY(tRCD, I_TRCD)
  `KMC_PROTOCOL_PROPERTY(tRAS, I_TRAS)
  `KMC_PROTOCOL_PROPERTY(tRPpb, I_TRPPB)
  `KMC_PROTOCOL_PROPERTY(tRPab, I_TRPAB)
  `KMC_PROTOCOL_PROPERTY(tRTP, I_TRTP)
  `KMC_PROTOCOL_PROPERTY(tWR, I_TWR)
  `KMC_PROTOCOL_PROPERTY(tRRD, I_TRRD)
  `KMC_PROTOCOL_PROPERTY(tFAW, I_TFAW)
  `KMC_PROTOCOL_PROPERTY(tCCD_L, I_TCCD_L)
  `KMC_PROTOCOL_PROPERTY(tCCD_S, I_TCCD_S)
  `KMC_PROTOCOL_PROPERTY(tRTW, I_TRTW)
  `KMC_PROTOCOL_PROPERTY(tWTR_L, I_TWTR_L)
  `KMC_PROTOCOL_PROPERTY(tWTR_S, I_TWTR_S)
  `KMC_PROTOCOL_PROPERTY(tCCD_R, I_TCCD_R)
  `KMC_PROTOCOL_PROPERTY(tRFCab, I_TRFCAB)
  `KMC_PROTOCOL_PROPERTY(tRFCpb, I_TRFCPB)
  `KMC_PROTOCOL_PROPERTY(tpbR2act, I_TPBR2ACT)
  `KMC_PROTOCOL_PROPERTY(tpbR2pbR, I_TPBR2PBR)
  `KMC_PROTOCOL_PROPERTY(tMRW, I_TMRW)
  `KMC_PROTOCOL_PROPERTY(tMRD, I_TMRD)
  `KMC_PROTOCOL_PROPERTY(tMRR, I_TMRR)
  `KMC_PROTOCOL_PROPERTY(tCKE, I_TCKE)
  `KMC_PROTOCOL_PROPERTY(tXP, I_TXP)
  `KMC_PROTOCOL_PROPERTY(tSR, I_TSR)
  `KMC_PROTOCOL_PROPERTY(tXSR, I_TXSR)
  `KMC_PROTOCOL_PROPERTY(bad_command, I_BAD_COMMAND)
  `KMC_PROTOCOL_PROPERTY(entry_data_idle, I_ENTRY_DATA_IDLE)

  power_down_reachable: assert property (@(posedge clk) disable iff (!rst_n)
      pd_enable && !restart && quiet_cycles_reg == pd_bound |-> &pd_reached_reg)
  else report(I_PD_REACHABLE, 1'b0, "power_down_reachable");

  self_refresh_reachable: assert property (@(posedge clk) disable iff (!rst_n)
      sr_enable && !restart && quiet_cycles_reg == sr_bound |-> &sr_reached_reg)
  else report(I_SR_REACHABLE, 1'b0, "self_refresh_reachable");

  in_dram_reset: assert property (@(posedge clk) !violation[I_IN_DRAM_RESET])
  else report(I_IN_DRAM_RESET, 1'b0, "in_dram_reset");

  `undef KMC_PROTOCOL_PROPERTY

  // IMMEDIATE FORM FOR FORMAL
  `define KMC_PROTOCOL_ASSERT(name, index) \
  name: assert (!violation[index]) else report(index, 1'b1, `"name`");

  always @(posedge clk) begin : immediate
    `KMC_PROTOCOL_ASSERT(in_dram_reset, I_IN_DRAM_RESET)
    if (rst_n) begin
      `KMC_PROTOCOL_ASSERT(bus_act, I_BUS_ACT)
      `KMC_PROTOCOL_ASSERT(slot, I_SLOT)
      `KMC_PROTOCOL_ASSERT(in_power_down, I_IN_POWER_DOWN)
      `KMC_PROTOCOL_ASSERT(in_self_refresh, I_IN_SELF_REFRESH)
      `KMC_PROTOCOL_ASSERT(act_bank_closed, I_ACT_BANK_CLOSED)
      `KMC_PROTOCOL_ASSERT(col_bank_open, I_COL_BANK_OPEN)
      `KMC_PROTOCOL_ASSERT(pre_bank_open, I_PRE_BANK_OPEN)
      `KMC_PROTOCOL_ASSERT(ref_bank_closed, I_REF_BANK_CLOSED)
      `KMC_PROTOCOL_ASSERT(rank_closed, I_RANK_CLOSED)
      `KMC_PROTOCOL_ASSERT(pdx_needs_pd, I_PDX_NEEDS_PD)
      `KMC_PROTOCOL_ASSERT(srx_needs_sr, I_SRX_NEEDS_SR)
      `KMC_PROTOCOL_ASSERT(tRC, I_TRC)
      `KMC_PROTOCOL_ASSERT(tRCD, I_TRCD)
      `KMC_PROTOCOL_ASSERT(tRAS, I_TRAS)
      `KMC_PROTOCOL_ASSERT(tRPpb, I_TRPPB)
      `KMC_PROTOCOL_ASSERT(tRPab, I_TRPAB)
      `KMC_PROTOCOL_ASSERT(tRTP, I_TRTP)
      `KMC_PROTOCOL_ASSERT(tWR, I_TWR)
      `KMC_PROTOCOL_ASSERT(tRRD, I_TRRD)
      `KMC_PROTOCOL_ASSERT(tFAW, I_TFAW)
      `KMC_PROTOCOL_ASSERT(tCCD_L, I_TCCD_L)
      `KMC_PROTOCOL_ASSERT(tCCD_S, I_TCCD_S)
      `KMC_PROTOCOL_ASSERT(tRTW, I_TRTW)
      `KMC_PROTOCOL_ASSERT(tWTR_L, I_TWTR_L)
      `KMC_PROTOCOL_ASSERT(tWTR_S, I_TWTR_S)
      `KMC_PROTOCOL_ASSERT(tCCD_R, I_TCCD_R)
      `KMC_PROTOCOL_ASSERT(tRFCab, I_TRFCAB)
      `KMC_PROTOCOL_ASSERT(tRFCpb, I_TRFCPB)
      `KMC_PROTOCOL_ASSERT(tpbR2act, I_TPBR2ACT)
      `KMC_PROTOCOL_ASSERT(tpbR2pbR, I_TPBR2PBR)
      `KMC_PROTOCOL_ASSERT(tMRW, I_TMRW)
      `KMC_PROTOCOL_ASSERT(tMRD, I_TMRD)
      `KMC_PROTOCOL_ASSERT(tMRR, I_TMRR)
      `KMC_PROTOCOL_ASSERT(tCKE, I_TCKE)
      `KMC_PROTOCOL_ASSERT(tXP, I_TXP)
      `KMC_PROTOCOL_ASSERT(tSR, I_TSR)
      `KMC_PROTOCOL_ASSERT(tXSR, I_TXSR)
      `KMC_PROTOCOL_ASSERT(bad_command, I_BAD_COMMAND)
      `KMC_PROTOCOL_ASSERT(entry_data_idle, I_ENTRY_DATA_IDLE)
      `KMC_PROTOCOL_ASSERT(power_down_reachable, I_PD_REACHABLE)
      `KMC_PROTOCOL_ASSERT(self_refresh_reachable, I_SR_REACHABLE)
    end
  end

  `undef KMC_PROTOCOL_ASSERT

endmodule
