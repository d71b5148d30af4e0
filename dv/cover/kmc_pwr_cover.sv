`include "kmc_defs.vh"

module kmc_pwr_cover #(
    parameter NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state,
    input logic switch_job,
    input logic refuse,
    input logic busy,
    input logic init_done,
    input logic [NUM_CHANNELS*`KMC_RANKS-1:0] rank_pending,
    input logic [NUM_CHANNELS*`KMC_RANKS-1:0] rank_pd,
    input logic [NUM_CHANNELS*`KMC_RANKS-1:0] rank_sr,
    input logic [NUM_CHANNELS-1:0] phy_train_phy_req
);

  // Job states of kmc_pwr
  localparam [3:0] JOB_IDLE = 4'd0;
  localparam [3:0] JOB_WAKE = 4'd1;
  localparam [3:0] JOB_CLOSE = 4'd2;
  localparam [3:0] JOB_RUN = 4'd3;
  localparam [3:0] JOB_ROUTINE = 4'd4;
  localparam [3:0] JOB_SLEEP = 4'd5;
  localparam [3:0] JOB_FREQ = 4'd6;
  localparam [3:0] JOB_SWAP = 4'd7;
  localparam [3:0] JOB_EXIT = 4'd8;
  localparam [3:0] JOB_RESUME = 4'd9;

  wire pending = |rank_pending;
  wire switching = rst_n && switch_job && state != JOB_IDLE;

  // SWITCH STEPS WITH TRAFFIC QUEUED
  wake_pending: cover property (@(posedge clk) switching && state == JOB_WAKE && pending);
  close_pending: cover property (@(posedge clk) switching && state == JOB_CLOSE && pending);
  run_pending: cover property (@(posedge clk) switching && state == JOB_RUN && pending);
  routine_pending: cover property (@(posedge clk) switching && state == JOB_ROUTINE && pending);
  sleep_pending: cover property (@(posedge clk) switching && state == JOB_SLEEP && pending);
  freq_pending: cover property (@(posedge clk) switching && state == JOB_FREQ && pending);
  swap_pending: cover property (@(posedge clk) switching && state == JOB_SWAP && pending);
  exit_pending: cover property (@(posedge clk) switching && state == JOB_EXIT && pending);
  resume_pending: cover property (@(posedge clk) switching && state == JOB_RESUME && pending);

  // SWITCH STEPS WITH EMPTY QUEUES
  wake_empty: cover property (@(posedge clk) switching && state == JOB_WAKE && !pending);
  close_empty: cover property (@(posedge clk) switching && state == JOB_CLOSE && !pending);
  run_empty: cover property (@(posedge clk) switching && state == JOB_RUN && !pending);
  routine_empty: cover property (@(posedge clk) switching && state == JOB_ROUTINE && !pending);
  sleep_empty: cover property (@(posedge clk) switching && state == JOB_SLEEP && !pending);
  freq_empty: cover property (@(posedge clk) switching && state == JOB_FREQ && !pending);
  swap_empty: cover property (@(posedge clk) switching && state == JOB_SWAP && !pending);
  exit_empty: cover property (@(posedge clk) switching && state == JOB_EXIT && !pending);
  resume_empty: cover property (@(posedge clk) switching && state == JOB_RESUME && !pending);

  // TRAINING REQUESTS
  // A request counts in the cycle a channel raises train_phy_req.
  logic [NUM_CHANNELS-1:0] train_prev = '0;

  always @(posedge clk) train_prev <= phy_train_phy_req;

  wire train_new = rst_n && init_done && |(phy_train_phy_req & ~train_prev);
  wire ranks_awake = !(|rank_pd) && !(|rank_sr);

  train_while_idle: cover property (@(posedge clk) train_new && state == JOB_IDLE && ranks_awake && !pending);
  train_in_power_down: cover property (@(posedge clk) train_new && |rank_pd);
  train_in_switch: cover property (@(posedge clk) train_new && switching);

  // REFUSED SWITCH STARTS
  refused_while_busy: cover property (@(posedge clk) rst_n && refuse && busy);
  refused_before_init: cover property (@(posedge clk) rst_n && refuse && !init_done);

endmodule

bind kmc_pwr kmc_pwr_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_kmc_pwr_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .state            (state_reg),
    .switch_job       (switch_job_reg),
    .refuse           (refuse),
    .busy             (busy),
    .init_done        (init_done),
    .rank_pending     (rank_pending),
    .rank_pd          (rank_pd),
    .rank_sr          (rank_sr),
    .phy_train_phy_req(phy_train_phy_req)
);
