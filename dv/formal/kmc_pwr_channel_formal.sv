`include "kmc_defs.vh"

module kmc_pwr_channel_formal (
    input wire                             clk,
    input wire [                     15:0] pd_idle,
    input wire [                     15:0] sr_idle,
    input wire                             pd_enable,
    input wire                             sr_enable,
    input wire                             sw_sr_request,
    input wire                             init_done,
    input wire                             wake,
    input wire                             job_wake,
    input wire                             job_close,
    input wire                             job_sleep,
    input wire                             job_exit,
    input wire                             job_keep,
    input wire                             job_pay,
    input wire [           `KMC_RANKS-1:0] rank_pending,
    input wire [           `KMC_RANKS-1:0] rank_ready,
    input wire [           `KMC_RANKS-1:0] ref_owed,
    input wire [           `KMC_RANKS-1:0] ref_due,
    input wire [           `KMC_RANKS-1:0] ref_due_soon,
    input wire [           `KMC_RANKS-1:0] poll_waiting,
    input wire [           `KMC_SLOTS-1:0] phy_cmd_valid,
    input wire [`KMC_SLOTS*`KMC_CMD_W-1:0] phy_cmd_type,
    input wire                             init_valid,
    input wire [           `KMC_CMD_W-1:0] init_type,
    input wire [          `KMC_RANK_W-1:0] init_rank,
    input wire                             maint_ready
);

  localparam NR = `KMC_RANKS;
  localparam CMD_W = `KMC_CMD_W;
  localparam LATENCY = 2;  // RL and WL of the PHY model, in cycles

  // RESET
  reg [1:0] reset_count = 2'd0;
  always @(posedge clk) if (reset_count != 2'd2) reset_count <= reset_count + 2'd1;
  wire rst_n = reset_count == 2'd2;

  // PHY DATA
  // Two beats per read or write, returned LATENCY cycles after the command.
  wire rd_command = (phy_cmd_valid[1] && phy_cmd_type[CMD_W+:CMD_W] == `KMC_CMD_RD) ||
      (phy_cmd_valid[0] && phy_cmd_type[0+:CMD_W] == `KMC_CMD_MRR);
  wire wr_command = phy_cmd_valid[1] && phy_cmd_type[CMD_W+:CMD_W] == `KMC_CMD_WR;
  reg [LATENCY:0] rd_delay_reg;
  reg [LATENCY:0] wr_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_delay_reg <= {(LATENCY + 1) {1'b0}};
      wr_delay_reg <= {(LATENCY + 1) {1'b0}};
    end else begin
      rd_delay_reg <= {rd_delay_reg[LATENCY-1:0], rd_command};
      wr_delay_reg <= {wr_delay_reg[LATENCY-1:0], wr_command};
    end
  end

  wire phy_rd_valid = rd_delay_reg[LATENCY] | rd_delay_reg[LATENCY-1];
  wire phy_wr_valid = wr_delay_reg[LATENCY] | wr_delay_reg[LATENCY-1];

  // RANK STATES AS KMC_BANK KEEPS THEM
  wire maint_valid;
  wire [CMD_W-1:0] maint_type;
  wire [`KMC_RANK_W-1:0] maint_rank;
  wire [`KMC_BANK_W-1:0] maint_bank;
  wire [`KMC_MRA_W-1:0] maint_mra;
  wire [`KMC_MRD_W-1:0] maint_mrd;
  wire init_ready;
  wire step_done;
  wire entry_hold;
  wire [NR-1:0] ref_pay;
  reg [NR-1:0] rank_pd;
  reg [NR-1:0] rank_sr;
  wire placed = maint_valid && maint_ready;
  integer r;

  always @(posedge clk) begin
    if (!rst_n) begin
      rank_pd <= {NR{1'b0}};
      rank_sr <= {NR{1'b0}};
    end else if (placed) begin
      for (r = 0; r < NR; r = r + 1) begin
        if (maint_rank == r) begin
          if (maint_type == `KMC_CMD_PDE) rank_pd[r] <= 1'b1;
          if (maint_type == `KMC_CMD_PDX) rank_pd[r] <= 1'b0;
          if (maint_type == `KMC_CMD_SRE) rank_sr[r] <= 1'b1;
          if (maint_type == `KMC_CMD_SRX) rank_sr[r] <= 1'b0;
        end
      end
    end
  end

  kmc_pwr_channel dut (
      .init_bank({`KMC_BANK_W{1'b0}}),
      .init_mra ({`KMC_MRA_W{1'b0}}),
      .init_mrd ({`KMC_MRD_W{1'b0}}),
      .*
  );

  kmc_pwr_channel_prop prop (.*);

  // INTERFACE RULES
  wire [4:0] job = {job_wake, job_close, job_sleep, job_exit, job_keep};
  reg prev_ready;
  reg prev_rd;
  reg prev_wr;
  reg prev_step_done;
  reg [4:0] prev_job;
  reg [35:0] prev_settings;
  wire [35:0] settings = {pd_idle, sr_idle, pd_enable, sr_enable, sw_sr_request, init_done};

  // Hold two cycles back, as the scheduler's pick register and PHY slot see it
  wire job_hold = job_wake || job_close || job_sleep || job_exit || job_keep;
  reg [1:0] hold_hist;
  reg [1:0] keep_hist;

  always @(posedge clk) begin
    hold_hist      <= {hold_hist[0], rst_n && (entry_hold || job_hold)};
    keep_hist      <= {keep_hist[0], rst_n && job_keep};
  end

  always @(posedge clk) begin
    prev_ready <= rst_n && maint_ready;
    prev_rd <= rst_n && rd_command;
    prev_wr <= rst_n && wr_command;
    prev_step_done <= step_done;
    prev_job <= rst_n ? job : 5'd0;
    prev_settings <= settings;
  end

  always @(posedge clk) begin
    // The scheduler acknowledges only a presented request, and skips the
    // cycle after an acknowledge
    assume (!maint_ready || (maint_valid && !prev_ready));
    // A line holds the data bus for two cycles, and MRR never shares a cycle with a column command
    assume (!(rd_command && (prev_rd || wr_command)) && !(wr_command && prev_wr));
    assume (!(phy_cmd_valid[1] && phy_cmd_valid[0] && phy_cmd_type[0+:CMD_W] == `KMC_CMD_MRR));
    // No RD or WR is picked while traffic is held, and no MR4 poll either.
    // Only a routine may read a mode register under the hold, within its step.
    assume (!(phy_cmd_valid[1] && hold_hist[1]));
    assume (!(phy_cmd_valid[0] && phy_cmd_type[0+:CMD_W] == `KMC_CMD_MRR && hold_hist[1] &&
              !(keep_hist[1] && job_keep)));
    // The engine waits for the data of its MRR, so a routine step ends with
    // no read data to come
    assume (!(prev_job[0] && !job_keep) || rd_delay_reg == '0);
    // The microcode engine drives only PREA, REFAB, power and MRW commands
    assume (!init_valid || init_type == `KMC_CMD_PREA || init_type == `KMC_CMD_PDE ||
            init_type == `KMC_CMD_PDX || init_type == `KMC_CMD_SRE || init_type == `KMC_CMD_SRX ||
            init_type == `KMC_CMD_MRW || init_type == `KMC_CMD_REFAB);
    // At most one job step at a time. A job opens with the wake step, and
    // the sequencer moves on only once the step is done.
    assume ((job_wake + job_close + job_sleep + job_exit + job_keep) <= 3'd1);
    assume (prev_job != 5'd0 || job == 5'd0 || job_wake);
    assume (prev_job == 5'd0 || prev_step_done || job == prev_job);
    // Training and switches start only once initialization has ended
    assume (init_done || job == 5'd0);
    // The microcode engine drives the channel only within a job's routine step
    assume (!init_valid || !init_done || job_keep);
    // PWR0 and PWR1 are held, and initialization has ended, for the whole run
    if (rst_n) assume (settings == prev_settings);
    // kmc_ref forms ref_due_soon from the same terms as ref_due and more
    assume ((ref_due & ~ref_due_soon) == '0);
    // Short idle times keep the bound within reach of the proof
    assume (pd_idle <= 16'd3 && sr_idle <= 16'd6);
  end

endmodule
