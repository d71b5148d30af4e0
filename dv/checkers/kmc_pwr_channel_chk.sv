`include "kmc_defs.vh"

module kmc_pwr_channel_chk (
    input logic clk,
    input logic rst_n,
    input logic own_valid,
    input logic entry,
    input logic job_sleep,
    input logic job_keep,
    input logic init_done,
    input logic hold,
    input logic [`KMC_RANKS-1:0] rank_pd,
    input logic [`KMC_RANKS-1:0] rank_sr,
    input logic [`KMC_RANKS-1:0] ref_due,
    input logic init_valid,
    input logic maint_valid,
    input logic [`KMC_CMD_W-1:0] maint_type,
    input logic [`KMC_RANK_W-1:0] maint_rank,
    input logic [`KMC_BANK_W-1:0] maint_bank,
    input logic [`KMC_MRA_W-1:0] maint_mra,
    input logic [`KMC_MRD_W-1:0] maint_mrd,
    input logic maint_ready
);

  localparam FIELDS_W = `KMC_CMD_W + `KMC_RANK_W + `KMC_BANK_W + `KMC_MRA_W + `KMC_MRD_W;

  wire [FIELDS_W-1:0] fields = {maint_type, maint_rank, maint_bank, maint_mra, maint_mrd};
  wire held = maint_valid && !maint_ready;

  logic past_valid;
  logic past_held;
  logic past_taken;
  logic past_entry;
  logic past_yield;
  logic [`KMC_RANKS-1:0] past_due;
  logic [FIELDS_W-1:0] past_fields;

  // A command of ours other than PDX and SRX that the scheduler holds
  // behind a due refresh of its rank
  wire wakes = maint_type inside {`KMC_CMD_PDX, `KMC_CMD_SRX};
  wire yield = own_valid && !maint_ready && ref_due[maint_rank] && !wakes;

  always_ff @(posedge clk) begin
    past_valid  <= rst_n;
    past_held   <= held;
    past_taken  <= maint_valid && maint_ready;
    past_entry  <= own_valid && entry;
    past_yield  <= yield;
    past_due    <= ref_due;
    past_fields <= fields;
  end

  wire first = maint_valid && !past_held;
  wire after_prea = past_taken && past_entry && past_fields[FIELDS_W-1-:`KMC_CMD_W] == `KMC_CMD_PREA &&
      past_fields[FIELDS_W-1-`KMC_CMD_W-:`KMC_RANK_W] == maint_rank;

  // Commands of the channel are held until taken, except one of ours that
  // waits behind a due refresh, which is withdrawn in the next cycle. Ours
  // never overlap the microcode engine's.
  wire stable = !past_held || past_yield || (maint_valid && fields == past_fields);
  wire withdrawn = !past_yield || (!own_valid && !maint_ready);
  // No command of ours but PDX and SRX is presented for a rank whose
  // refresh was due when it was loaded
  wire loaded_free = !(own_valid && first && !wakes && past_due[maint_rank]);
  wire no_overlap = !(own_valid && init_valid);

  // Our commands match the rank's power state, and PDE or SRE directly
  // follows the PREA that opened the entry, except the switch's SRE
  wire own_state = !own_valid ||
      (maint_type == `KMC_CMD_PDX ? rank_pd[maint_rank] :
       maint_type == `KMC_CMD_SRX ? rank_sr[maint_rank] :
       !rank_pd[maint_rank] && !rank_sr[maint_rank]);
  wire own_kind = !own_valid || maint_type inside {`KMC_CMD_PREA, `KMC_CMD_PDE, `KMC_CMD_PDX,
      `KMC_CMD_SRE, `KMC_CMD_SRX};
  wire entry_chained = !(own_valid && first && maint_type inside {`KMC_CMD_PDE, `KMC_CMD_SRE}) ||
      after_prea || (maint_type == `KMC_CMD_SRE && job_sleep);

  // Nothing of ours while the microcode engine may drive the channel, and an
  // idle entry only under its own hold
  wire engine_free = !own_valid || (init_done && !job_keep);
  wire entry_held = !(own_valid && (entry || (maint_type inside {`KMC_CMD_PDE, `KMC_CMD_SRE} && !job_sleep))) || hold;

  a_stable : assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> stable);
  a_withdrawn : assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> withdrawn);
  a_loaded_free : assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> loaded_free);
  a_no_overlap : assert property (@(posedge clk) disable iff (!rst_n) no_overlap);
  a_own_state : assert property (@(posedge clk) disable iff (!rst_n) own_state);
  a_own_kind : assert property (@(posedge clk) disable iff (!rst_n) own_kind);
  a_entry_chained : assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> entry_chained);
  a_engine_free : assert property (@(posedge clk) disable iff (!rst_n) engine_free);
  a_entry_held : assert property (@(posedge clk) disable iff (!rst_n) entry_held);

  always @(posedge clk) begin
    if (rst_n) begin
      f_no_overlap : assert (no_overlap);
      f_own_state : assert (own_state);
      f_own_kind : assert (own_kind);
      f_engine_free : assert (engine_free);
      f_entry_held : assert (entry_held);
      if (past_valid) begin
        f_stable : assert (stable);
        f_withdrawn : assert (withdrawn);
        f_loaded_free : assert (loaded_free);
        f_entry_chained : assert (entry_chained);
      end
    end
  end

endmodule

bind kmc_pwr_channel kmc_pwr_channel_chk u_kmc_pwr_channel_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .own_valid  (valid_reg),
    .entry      (entry_reg),
    .job_sleep  (job_sleep),
    .job_keep   (job_keep),
    .init_done  (init_done),
    .hold       (hold_reg),
    .rank_pd    (rank_pd),
    .rank_sr    (rank_sr),
    .ref_due    (ref_due),
    .init_valid (init_valid),
    .maint_valid(maint_valid),
    .maint_type (maint_type),
    .maint_rank (maint_rank),
    .maint_bank (maint_bank),
    .maint_mra  (maint_mra),
    .maint_mrd  (maint_mrd),
    .maint_ready(maint_ready)
);
