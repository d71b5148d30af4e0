`include "kmc_defs.vh"

module tb_top #(
    parameter int NUM_PORTS    = 4,
    parameter int NUM_CHANNELS = 2,
    parameter int ECC_PRESENT  = 1
);
  import kmc_axi_pkg::*;

  localparam int STALL_LIMIT = 40000;

  // CLOCK AND RESET
  // The controller clock follows the DRAM clock, so its period is that of the point in force.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   clock_period_ps = 1739;
  always begin
    #(real'(clock_period_ps - clock_period_ps / 2) / 1000.0) clk = 1'b1;
    #(real'(clock_period_ps / 2) / 1000.0) clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                                               irq;
  logic [                    NUM_PORTS*`KMC_ID_W-1:0] s_axi_awid;
  logic [                  NUM_PORTS*`KMC_ADDR_W-1:0] s_axi_awaddr;
  logic [                   NUM_PORTS*`KMC_LEN_W-1:0] s_axi_awlen;
  logic [                            NUM_PORTS*3-1:0] s_axi_awsize;
  logic [                            NUM_PORTS*2-1:0] s_axi_awburst;
  logic [                              NUM_PORTS-1:0] s_axi_awlock;
  logic [                            NUM_PORTS*4-1:0] s_axi_awcache;
  logic [                            NUM_PORTS*3-1:0] s_axi_awprot;
  logic [                   NUM_PORTS*`KMC_QOS_W-1:0] s_axi_awqos;
  logic [                              NUM_PORTS-1:0] s_axi_awurgent;
  logic [                              NUM_PORTS-1:0] s_axi_awvalid;
  logic [                              NUM_PORTS-1:0] s_axi_awready;
  logic [                  NUM_PORTS*`KMC_DATA_W-1:0] s_axi_wdata;
  logic [                  NUM_PORTS*`KMC_STRB_W-1:0] s_axi_wstrb;
  logic [                              NUM_PORTS-1:0] s_axi_wlast;
  logic [                              NUM_PORTS-1:0] s_axi_wvalid;
  logic [                              NUM_PORTS-1:0] s_axi_wready;
  logic [                    NUM_PORTS*`KMC_ID_W-1:0] s_axi_bid;
  logic [                  NUM_PORTS*`KMC_RESP_W-1:0] s_axi_bresp;
  logic [                              NUM_PORTS-1:0] s_axi_bvalid;
  logic [                              NUM_PORTS-1:0] s_axi_bready;
  logic [                    NUM_PORTS*`KMC_ID_W-1:0] s_axi_arid;
  logic [                  NUM_PORTS*`KMC_ADDR_W-1:0] s_axi_araddr;
  logic [                   NUM_PORTS*`KMC_LEN_W-1:0] s_axi_arlen;
  logic [                            NUM_PORTS*3-1:0] s_axi_arsize;
  logic [                            NUM_PORTS*2-1:0] s_axi_arburst;
  logic [                              NUM_PORTS-1:0] s_axi_arlock;
  logic [                            NUM_PORTS*4-1:0] s_axi_arcache;
  logic [                            NUM_PORTS*3-1:0] s_axi_arprot;
  logic [                   NUM_PORTS*`KMC_QOS_W-1:0] s_axi_arqos;
  logic [                              NUM_PORTS-1:0] s_axi_arurgent;
  logic [                              NUM_PORTS-1:0] s_axi_arvalid;
  logic [                              NUM_PORTS-1:0] s_axi_arready;
  logic [                    NUM_PORTS*`KMC_ID_W-1:0] s_axi_rid;
  logic [                  NUM_PORTS*`KMC_DATA_W-1:0] s_axi_rdata;
  logic [                  NUM_PORTS*`KMC_RESP_W-1:0] s_axi_rresp;
  logic [                              NUM_PORTS-1:0] s_axi_rlast;
  logic [                              NUM_PORTS-1:0] s_axi_rvalid;
  logic [                              NUM_PORTS-1:0] s_axi_rready;
  logic                                               apb_psel;
  logic                                               apb_penable;
  logic                                               apb_pwrite;
  logic [                     `KMC_APB_ADDR_W-1:0]    apb_paddr;
  logic [                                     31:0]   apb_pwdata;
  logic [                                      3:0]   apb_pstrb;
  logic [                                      2:0]   apb_pprot;
  logic [                                     31:0]   apb_prdata;
  logic                                               apb_pready;
  logic                                               apb_pslverr;
  logic [             NUM_CHANNELS*`KMC_SLOTS-1:0]    phy_cmd_valid;
  logic [  NUM_CHANNELS*`KMC_SLOTS*`KMC_CMD_W-1:0]    phy_cmd_type;
  logic [ NUM_CHANNELS*`KMC_SLOTS*`KMC_RANK_W-1:0]    phy_cmd_rank;
  logic [ NUM_CHANNELS*`KMC_SLOTS*`KMC_BANK_W-1:0]    phy_cmd_bank;
  logic [  NUM_CHANNELS*`KMC_SLOTS*`KMC_ROW_W-1:0]    phy_cmd_row;
  logic [ NUM_CHANNELS*`KMC_SLOTS*`KMC_LCOL_W-1:0]    phy_cmd_col;
  logic [  NUM_CHANNELS*`KMC_SLOTS*`KMC_MRA_W-1:0]    phy_cmd_mra;
  logic [  NUM_CHANNELS*`KMC_SLOTS*`KMC_MRD_W-1:0]    phy_cmd_mrd;
  logic [                      NUM_CHANNELS-1:0]      phy_wr_valid;
  logic [           NUM_CHANNELS*`KMC_DATA_W-1:0]     phy_wr_data;
  logic [           NUM_CHANNELS*`KMC_STRB_W-1:0]     phy_wr_mask;
  logic [                      NUM_CHANNELS-1:0]      phy_rd_valid;
  logic [           NUM_CHANNELS*`KMC_DATA_W-1:0]     phy_rd_data;
  logic [                      NUM_CHANNELS-1:0]      phy_train_req;
  logic [                    NUM_CHANNELS*4-1:0]      phy_train_step;
  logic [                      NUM_CHANNELS-1:0]      phy_train_ack;
  logic [                      NUM_CHANNELS-1:0]      phy_train_phy_req;
  logic [                      NUM_CHANNELS-1:0]      phy_freq_req;
  logic [                    NUM_CHANNELS*2-1:0]      phy_freq_point;
  logic [                      NUM_CHANNELS-1:0]      phy_freq_ack;
  logic [                      NUM_CHANNELS-1:0]      phy_dram_reset_n;
  logic [                      NUM_CHANNELS-1:0]      phy_ready;

  // DUT
  kmc_dut #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_dut (
      .*
  );

  // AXI MASTERS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    kmc_axi_master #(
        .PORT(p)
    ) u_master (
        .clk     (clk),
        .rst_n   (rst_n),
        .awid    (s_axi_awid[p*8+:8]),
        .awaddr  (s_axi_awaddr[p*40+:40]),
        .awlen   (s_axi_awlen[p*8+:8]),
        .awsize  (s_axi_awsize[p*3+:3]),
        .awburst (s_axi_awburst[p*2+:2]),
        .awlock  (s_axi_awlock[p]),
        .awcache (s_axi_awcache[p*4+:4]),
        .awprot  (s_axi_awprot[p*3+:3]),
        .awqos   (s_axi_awqos[p*4+:4]),
        .awurgent(s_axi_awurgent[p]),
        .awvalid (s_axi_awvalid[p]),
        .awready (s_axi_awready[p]),
        .wdata   (s_axi_wdata[p*256+:256]),
        .wstrb   (s_axi_wstrb[p*32+:32]),
        .wlast   (s_axi_wlast[p]),
        .wvalid  (s_axi_wvalid[p]),
        .wready  (s_axi_wready[p]),
        .bid     (s_axi_bid[p*8+:8]),
        .bresp   (s_axi_bresp[p*2+:2]),
        .bvalid  (s_axi_bvalid[p]),
        .bready  (s_axi_bready[p]),
        .arid    (s_axi_arid[p*8+:8]),
        .araddr  (s_axi_araddr[p*40+:40]),
        .arlen   (s_axi_arlen[p*8+:8]),
        .arsize  (s_axi_arsize[p*3+:3]),
        .arburst (s_axi_arburst[p*2+:2]),
        .arlock  (s_axi_arlock[p]),
        .arcache (s_axi_arcache[p*4+:4]),
        .arprot  (s_axi_arprot[p*3+:3]),
        .arqos   (s_axi_arqos[p*4+:4]),
        .arurgent(s_axi_arurgent[p]),
        .arvalid (s_axi_arvalid[p]),
        .arready (s_axi_arready[p]),
        .rid     (s_axi_rid[p*8+:8]),
        .rdata   (s_axi_rdata[p*256+:256]),
        .rresp   (s_axi_rresp[p*2+:2]),
        .rlast   (s_axi_rlast[p]),
        .rvalid  (s_axi_rvalid[p]),
        .rready  (s_axi_rready[p])
    );
  end

  // FIRMWARE AND APB
  kmc_firmware #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fw (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr),
      .irq    (irq)
  );

  // RESET RULES AT THE PORTS
  logic [31:0] reset_releases;
  logic [31:0] reset_first_apb;
  logic [31:0] reset_first_ar;
  logic [31:0] reset_first_aw;
  logic [31:0] reset_first_w;

  kmc_reset_chk #(
      .NUM_PORTS(NUM_PORTS)
  ) u_reset_chk (
      .releases (reset_releases),
      .first_apb(reset_first_apb),
      .first_ar (reset_first_ar),
      .first_aw (reset_first_aw),
      .first_w  (reset_first_w),
      .*
  );

  // PHY SETTINGS
  // The PHY models are reached through this event, because a generate block
  // cannot be indexed with a variable and the single build has one channel.
  event       phy_update;
  event       clock_change;
  bit [1:0]   clock_point;
  bit [511:0] phy_timing;
  int         phy_postpone = 8;
  int         phy_mr4[2] = '{0, 0};
  int         phy_train_latency = 20;
  int         phy_freq_latency = 40;
  int         phy_ready_delay = 30;
  bit         phy_training_request[2];
  bit         phy_fill_zero;
  bit [511:0] phy_point_image[4];
  real        phy_point_tick_ns[4];
  bit         phy_point_known[4];
  real        phy_tick_ns = 1.0;
  int         timing_active;  // set in force as the testbench sees it

  // REACHABILITY BOUNDS FOR THE PROTOCOL CHECKER
  logic       ports_quiet;
  bit         reach_pd_enable;
  bit         reach_sr_enable;
  bit  [15:0] reach_pd_idle;
  bit  [15:0] reach_sr_idle;
  bit  [ 3:0] reach_postpone;

  // PHY MONITOR STATE
  typedef struct {
    longint cycle;
    int     slot;
    int     kind;
    int     rank;
    int     bank;
    int     row;
    int     col;
    int     mra;
    int     mrd;
  } phy_cmd_t;

  bit       log_commands;
  phy_cmd_t command_log[NUM_CHANNELS][$];
  longint   rd_valid_log[NUM_CHANNELS][$];
  longint   rvalid_log[NUM_PORTS][$];
  longint   ar_accept_log[NUM_PORTS][$];
  longint   bus_busy[NUM_CHANNELS];
  longint   command_count[NUM_CHANNELS][16];

  // Refresh bookkeeping per channel and rank, in ticks at the 1x rate.
  longint   refresh_time[NUM_CHANNELS][2];
  int       refresh_rate[NUM_CHANNELS][2];
  int       refresh_commands[NUM_CHANNELS][2];
  longint   bank_refreshed_at[NUM_CHANNELS][2][16];
  longint   bank_gap_max[NUM_CHANNELS][2][16];
  int       bank_refresh_count[NUM_CHANNELS][2][16];
  int       next_target[NUM_CHANNELS][2];
  int       rotation_errors;

  // Command in slot s of channel c
  function automatic phy_cmd_t slot_command(int c, int s);
    phy_cmd_t cmd;
    cmd.cycle = cycle;
    cmd.slot = s;
    cmd.kind = int'(phy_cmd_type[(c*2+s)*4+:4]);
    cmd.rank = int'(phy_cmd_rank[c*2+s]);
    cmd.bank = int'(phy_cmd_bank[(c*2+s)*4+:4]);
    cmd.row = int'(phy_cmd_row[(c*2+s)*18+:18]);
    cmd.col = int'(phy_cmd_col[(c*2+s)*5+:5]);
    cmd.mra = int'(phy_cmd_mra[(c*2+s)*8+:8]);
    cmd.mrd = int'(phy_cmd_mrd[(c*2+s)*8+:8]);
    return cmd;
  endfunction

  // TESTBENCH ERRORS
  int       tb_errors;

  function automatic void tb_error(string text);
    tb_errors++;
    if (tb_errors <= 30) $display("[%0d] TB ERROR %s", cycle, text);
  endfunction

  // PHY MODELS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    // COMMAND SLOTS OF THE CHANNEL
    wire [            `KMC_SLOTS-1:0] cmd_valid = phy_cmd_valid[c*2+:2];
    wire [ `KMC_SLOTS*`KMC_CMD_W-1:0] cmd_type = phy_cmd_type[c*8+:8];
    wire [`KMC_SLOTS*`KMC_RANK_W-1:0] cmd_rank = phy_cmd_rank[c*2+:2];
    wire [`KMC_SLOTS*`KMC_BANK_W-1:0] cmd_bank = phy_cmd_bank[c*8+:8];

    kmc_phy_model #(
        .CHANNEL(c)
    ) u_phy (
        .cmd_row      (phy_cmd_row[c*36+:36]),
        .cmd_col      (phy_cmd_col[c*10+:10]),
        .cmd_mra      (phy_cmd_mra[c*16+:16]),
        .cmd_mrd      (phy_cmd_mrd[c*16+:16]),
        .wr_valid     (phy_wr_valid[c]),
        .wr_data      (phy_wr_data[c*256+:256]),
        .wr_mask      (phy_wr_mask[c*32+:32]),
        .rd_valid     (phy_rd_valid[c]),
        .rd_data      (phy_rd_data[c*256+:256]),
        .train_req    (phy_train_req[c]),
        .train_step   (phy_train_step[c*4+:4]),
        .train_ack    (phy_train_ack[c]),
        .train_phy_req(phy_train_phy_req[c]),
        .freq_req     (phy_freq_req[c]),
        .freq_point   (phy_freq_point[c*2+:2]),
        .freq_ack     (phy_freq_ack[c]),
        .dram_reset_n (phy_dram_reset_n[c]),
        .ready        (phy_ready[c]),
        .*
    );

    kmc_protocol_chk u_protocol_chk (
        .dram_reset_n(phy_dram_reset_n[c]),
        .timing      (phy_timing),
        .quiet       (ports_quiet),
        .pd_enable   (reach_pd_enable),
        .sr_enable   (reach_sr_enable),
        .pd_idle     (reach_pd_idle),
        .sr_idle     (reach_sr_idle),
        .postpone    (reach_postpone),
        .*
    );

    always @(clock_change) u_phy.change_clock(clock_point);

    always @(phy_update) begin
      u_phy.set_timing(phy_timing);
      u_phy.set_refresh_limits(phy_postpone);
      u_phy.set_mr4(8'(phy_mr4[c]));
      u_phy.set_fill_zero(phy_fill_zero);
      u_phy.set_train_latency(phy_train_latency);
      u_phy.set_freq_latency(phy_freq_latency);
      u_phy.set_ready_delay(phy_ready_delay);
      u_phy.set_tick(phy_tick_ns);
      for (int p = 0; p < 4; p++)
      if (phy_point_known[p]) u_phy.set_point(p, phy_point_image[p], phy_point_tick_ns[p]);
      if (phy_training_request[c]) begin
        phy_training_request[c] = 1'b0;
        u_phy.request_phy_training();
      end
    end

    // Reads and MRRs in issue order, so the MR4 value is taken when its data
    // returns: -1 for a read, else the rank of an MR4 read.
    int read_owner[$];
    bit second_beat;

    always @(posedge clk) begin
      phy_cmd_t cmd;
      if (!rst_n) begin
        read_owner.delete();
        second_beat = 1'b0;
        for (int r = 0; r < 2; r++) refresh_rate[c][r] = 1;
        age_stop(c);
      end else begin
        for (int s = 0; s < 2; s++) begin
          if (phy_cmd_valid[c*2+s]) begin
            cmd = slot_command(c, s);
            command_count[c][cmd.kind]++;
            if (log_commands) command_log[c].push_back(cmd);
            if (cmd.kind == `KMC_CMD_RD) read_owner.push_back(-1);
            if (cmd.kind == `KMC_CMD_MRR) read_owner.push_back(cmd.mra == 4 ? cmd.rank : -1);
            if (cmd.kind inside {`KMC_CMD_REFAB, `KMC_CMD_REFPB, `KMC_CMD_REFP2B})
              note_refresh(c, cmd);
            age_take(c, cmd);
            aim_phy_command(c, cmd);
            ecc_phy_command(c, cmd);
          end
        end
        if (phy_rd_valid[c]) begin
          if (log_commands) rd_valid_log[c].push_back(cycle);
          if (read_owner.size() == 0) begin
            tb_error($sformatf("channel %0d read data with no RD or MRR issued", c));
          end else if (second_beat) begin
            void'(read_owner.pop_front());
          end else if (read_owner[0] >= 0) begin
            refresh_rate[c][read_owner[0]] = rate_of(phy_rd_data[c*256+:8]);
          end
          second_beat = !second_beat;
        end
        if (phy_rd_valid[c] || phy_wr_valid[c]) bus_busy[c]++;
        for (int r = 0; r < 2; r++) refresh_time[c][r] += 2 * refresh_rate[c][r];
        age_cycle(c);
      end
    end
  end

  // FREQUENCY CHANGE
  // Once every channel's PHY has locked, the clock takes the new period, and the checkers and
  // the nets take the inactive set, which the switch makes active. Every rank is in
  // self-refresh from the first acknowledge to the swap, so no command can issue between the
  // clock change and the swap in the design.
  bit [NUM_CHANNELS-1:0] freq_locked;
  longint                clock_changed_at;
  always @(posedge clk) begin
    int point;
    int next;
    if (!rst_n) begin
      freq_locked = '0;
    end else if (|phy_freq_ack) begin
      freq_locked = freq_locked | phy_freq_ack;
      if (&freq_locked) begin
        point = int'(phy_freq_point[1:0]);
        next = 1 - timing_active;
        freq_locked = '0;
        if (u_fw.timing[next].point != point)
          tb_error($sformatf("freq_point %0d, the inactive set is for point %0d", point,
                             u_fw.timing[next].point));
        // A new granularity continues the rotation at the target holding the old pointer's
        // bank, which is known only from per-bank to per-2-bank; elsewhere the next refresh sets it.
        if (u_fw.timing[next].gran != u_fw.timing[timing_active].gran)
          foreach (next_target[c, r])
          next_target[c][r] = (u_fw.timing[timing_active].gran == `KMC_REFGRAN_PB &&
                               u_fw.timing[next].gran == `KMC_REFGRAN_P2B && next_target[c][r] >= 0)
              ? next_target[c][r] % 8 : -1;
        timing_active = next;
        phy_timing = u_fw.image(next);
        clock_period_ps = u_fw.period_ps(point);
        phy_tick_ns = real'(clock_period_ps) / 2000.0;
        clock_changed_at = cycle;
        clock_point = 2'(point);
        ->clock_change;
      end
    end
  end

  // Never-written lines read as the PHY model's fill, which is the same
  // function of rank, bank, row and column on every channel.
  export "DPI-C" function tb_unwritten_word;
  function automatic int tb_unwritten_word(int rank, int bank, int row, int lcol, int word);
    logic [511:0] line;
    line = g_channel[0].u_phy.line_pattern(rank, bank, row, lcol);
    return int'(line[32*word+:32]);
  endfunction

  function automatic int rate_of(bit [7:0] mr4);
    return mr4[1:0] == 2'd0 ? 1 : mr4[1:0] == 2'd1 ? 2 : 4;
  endfunction

  // Refreshes a command pays. A REFab outside all-bank refresh counts as one
  // rotation, but leaves the debt that the elapsed intervals give no lower
  // than -L and never raises it.
  function automatic int refresh_paid(int c, phy_cmd_t cmd);
    int     gran;
    int     interval;
    int     targets;
    int     pullin;
    longint debt;
    longint after;
    gran = u_fw.timing[timing_active].gran;
    if (cmd.kind != `KMC_CMD_REFAB || gran == `KMC_REFGRAN_AB) return 1;
    interval = gran == `KMC_REFGRAN_PB ? u_fw.timing[timing_active].refipb : u_fw.timing[timing_active].refip2b;
    targets = gran == `KMC_REFGRAN_PB ? 16 : 8;
    pullin = int'(u_fw.ref0[11:8]);
    debt = refresh_time[c][cmd.rank] / interval - refresh_commands[c][cmd.rank];
    after = debt - targets;
    if (after < -pullin) after = debt < -pullin ? debt : -pullin;
    return int'(debt - after);
  endfunction

  // Every refresh target advances in rotation; the gap per bank is kept in
  // 1x ticks for the deadline check.
  function automatic void note_refresh(int c, phy_cmd_t cmd);
    int banks[$];
    int target;
    refresh_commands[c][cmd.rank] += refresh_paid(c, cmd);
    case (cmd.kind)
      `KMC_CMD_REFAB: begin
        /* verilator unroll_disable */
        for (int b = 0; b < 16; b++) banks.push_back(b);
        target = 0;
      end
      `KMC_CMD_REFPB: begin
        banks.push_back(cmd.bank);
        target = cmd.bank;
      end
      default: begin
        banks.push_back(cmd.bank % 8);
        banks.push_back(cmd.bank % 8 + 8);
        target = cmd.bank % 8;
        if (cmd.bank >= 8) tb_error($sformatf("channel %0d REFP2B to bank %0d", c, cmd.bank));
      end
    endcase
    if (cmd.kind != `KMC_CMD_REFAB) begin
      if (next_target[c][cmd.rank] >= 0 && target != next_target[c][cmd.rank]) begin
        rotation_errors++;
        tb_error($sformatf("channel %0d rank %0d refresh to bank %0d, rotation expects %0d", c,
                           cmd.rank, cmd.bank, next_target[c][cmd.rank]));
      end
      next_target[c][cmd.rank] = (target + 1) % (cmd.kind == `KMC_CMD_REFPB ? 16 : 8);
    end
    foreach (banks[i]) begin
      int b = banks[i];
      longint gap;
      if (bank_refresh_count[c][cmd.rank][b] != 0) begin
        gap = refresh_time[c][cmd.rank] - bank_refreshed_at[c][cmd.rank][b];
        if (gap > bank_gap_max[c][cmd.rank][b]) bank_gap_max[c][cmd.rank][b] = gap;
      end
      bank_refreshed_at[c][cmd.rank][b] = refresh_time[c][cmd.rank];
      bank_refresh_count[c][cmd.rank][b]++;
    end
  endfunction

  function automatic void clear_refresh_stats();
    /* verilator unroll_disable */
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < 2; r++) begin
        refresh_commands[c][r] = 0;
        refresh_time[c][r] = 0;
        next_target[c][r] = -1;
        /* verilator unroll_disable */
        for (int b = 0; b < 16; b++) begin
          bank_refresh_count[c][r][b] = 0;
          bank_gap_max[c][r][b] = 0;
        end
      end
  endfunction

  // PORT MONITORS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_monitor
    always @(posedge clk) begin
      if (rst_n && log_commands) begin
        if (s_axi_arvalid[p] && s_axi_arready[p]) ar_accept_log[p].push_back(cycle);
        if (s_axi_rvalid[p]) rvalid_log[p].push_back(cycle);
      end
    end
  end

  // Ports with no request presented and none open
  always_comb begin
    ports_quiet = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++)
    if (s_axi_arvalid[p] || s_axi_awvalid[p] || s_axi_wvalid[p] || reads_open[p] != 0 ||
        writes_open[p] != 0)
      ports_quiet = 1'b0;
  end

  // RESET AND READY RULES
  int  reset_cycles;
  bit  axi_ready_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (|s_axi_awready || |s_axi_wready || |s_axi_arready || apb_pready))
        tb_error($sformatf("ready asserted while rst_n is low (aw %b w %b ar %b apb %b)",
                           s_axi_awready, s_axi_wready, s_axi_arready, apb_pready));
    end else begin
      reset_cycles = 0;
      if (!u_fw.init_started && (|s_axi_awready || |s_axi_wready || |s_axi_arready))
        tb_error($sformatf("AXI ready before initialization (aw %b w %b ar %b)", s_axi_awready,
                           s_axi_wready, s_axi_arready));
    end
  end

  // WATCHDOG
  // A transaction open for age_note cycles is printed once, to name the
  // request behind a later hang or checker failure.
  int     age_note = 5000;
  longint max_cycles = 3_000_000;
  longint stalled_since[NUM_PORTS];
  longint noted[NUM_PORTS];
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      txn_report();
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && cycle % 256 == 0) begin
        longint oldest = txn_oldest(p, 0);
        if (oldest >= 0 && cycle - oldest > age_note && oldest != noted[p]) begin
          noted[p] = oldest;
          void'(txn_oldest(p, 1));
        end
      end
      if (!rst_n || txn_outstanding(p) == 0 || last_response[p] > stalled_since[p])
        stalled_since[p] = cycle;
      if (cycle - stalled_since[p] > STALL_LIMIT) begin
        txn_report();
        $display("TEST FAILED: port %0d has %0d open transactions and no response for %0d cycles",
                 p, txn_outstanding(p), STALL_LIMIT);
        $fatal(1);
      end
    end
  end

`include "kmc_refresh_age.svh"
`include "kmc_tests.sv"

endmodule
