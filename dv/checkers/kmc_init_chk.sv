// Assertions bound to kmc_init.
`include "kmc_defs.vh"

module kmc_init_chk #(
    parameter NUM_CHANNELS = 2
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [NUM_CHANNELS-1:0] maint_valid,
    input wire [  `KMC_CMD_W-1:0] maint_type,
    input wire [ `KMC_RANK_W-1:0] maint_rank,
    input wire [ `KMC_BANK_W-1:0] maint_bank,
    input wire [  `KMC_MRA_W-1:0] maint_mra,
    input wire [  `KMC_MRD_W-1:0] maint_mrd,
    input wire [NUM_CHANNELS-1:0] maint_ready,
    input wire [NUM_CHANNELS-1:0] train_req_channel,
    input wire [             3:0] train_step,
    input wire [NUM_CHANNELS-1:0] train_ack,
    input wire                    busy,
    input wire                    done,
    input wire                    ev_train_timeout,
    input wire                    dram_reset_n,
    input wire                    store_wr_valid
);

  localparam NC = NUM_CHANNELS;

  wire train_req = |train_req_channel;

  // A channel's request drops in the cycle after its own acknowledge
  a_train_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (train_req_channel & train_ack) != '0 |=> (train_req_channel & $past(train_ack)) == '0);

  wire [`KMC_CMD_W+`KMC_RANK_W+`KMC_BANK_W+`KMC_MRA_W+`KMC_MRD_W-1:0] command = {
    maint_type, maint_rank, maint_bank, maint_mra, maint_mrd
  };
  wire legal_type = (maint_type == `KMC_CMD_MRW) || (maint_type == `KMC_CMD_MRR) ||
        (maint_type == `KMC_CMD_PREA) || (maint_type == `KMC_CMD_REFAB) ||
        (maint_type == `KMC_CMD_SRE) || (maint_type == `KMC_CMD_SRX) ||
        (maint_type == `KMC_CMD_PDE) || (maint_type == `KMC_CMD_PDX);
  wire [NC-1:0] held = maint_valid & ~maint_ready;

  // CONCURRENT FORM
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_channel
      a_maint_hold :
      assert property (@(posedge clk) disable iff (!rst_n) held[c] |=> maint_valid[c] && $stable(
          command
      ));
    end
  endgenerate

  a_maint_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
        |maint_valid |-> legal_type && maint_bank == '0);
  a_maint_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |maint_valid |-> busy);
  a_train_busy :
  assert property (@(posedge clk) disable iff (!rst_n) train_req |-> busy);
  a_train_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n) train_req && $past(
      train_req
  ) |-> $stable(
      train_step
  ));
  a_store_before_routine :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_valid && !busy |=> !busy);
  a_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> done);
  a_timeout_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ev_train_timeout |=> !ev_train_timeout);
  a_reset_state :
  assert property (@(posedge clk)
        past_reset |-> !busy && !done && !train_req && maint_valid == '0 && !dram_reset_n);

  // IMMEDIATE FORM
  reg                                                                past_valid = 1'b0;
  reg                                                                past_reset = 1'b0;
  reg [                                                      NC-1:0] past_held;
  reg                                                                past_train_req;
  reg                                                                past_done;
  reg                                                                past_timeout;
  reg                                                                past_store_idle;
  reg [                                                         3:0] past_step;
  reg [`KMC_CMD_W+`KMC_RANK_W+`KMC_BANK_W+`KMC_MRA_W+`KMC_MRD_W-1:0] past_command;

  always @(posedge clk) begin
    past_valid     <= rst_n;
    past_reset     <= !rst_n;
    past_held      <= held;
    past_train_req <= train_req;
    past_done      <= done;
    past_timeout   <= ev_train_timeout;
    past_store_idle <= store_wr_valid & ~busy;
    past_step      <= train_step;
    past_command   <= command;
  end

  always @(posedge clk) begin
    if (past_reset) begin
      assert (!busy && !done && !train_req && maint_valid == '0 && !dram_reset_n);
    end
    if (rst_n) begin
      assert (maint_valid == '0 || (legal_type && maint_bank == '0));
      assert (maint_valid == '0 || busy);
      assert (!train_req || busy);
      if (past_valid) begin
        assert ((past_held & ~maint_valid) == '0);
        assert (past_held == '0 || command == past_command);
        assert (!(train_req && past_train_req) || train_step == past_step);
        assert (!past_done || done);
        assert (!past_timeout || !ev_train_timeout);
        assert (!past_store_idle || !busy);
      end
    end
  end

endmodule

bind kmc_init kmc_init_chk #(.NUM_CHANNELS(NUM_CHANNELS)) u_kmc_init_chk (
    .train_req_channel(train_req),
    .*
);
