`include "kmc_defs.vh"

module tb_kmc_arb #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam NPC = NP * NC;
  localparam NREQ = 2 * NP;
  localparam REQ_W = `KMC_REQ_W;
  localparam RDF_W = `KMC_RDQ_IDX_W + 1;
  localparam WRF_W = `KMC_WRQ_IDX_W + 1;
  localparam LINE_TOKENS = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NP*`KMC_QOSCFG_W-1:0] qos_cfg;
  logic [NPC-1:0] rdreq_valid, rdreq_ready, wrreq_valid, wrreq_ready;
  logic [NPC*REQ_W-1:0] rdreq_data, wrreq_data;
  logic [NC*RDF_W-1:0] rd_free;
  logic [NC*WRF_W-1:0] wr_free;
  logic [NC-1:0] grant_valid;
  logic [NC*`KMC_PORT_W-1:0] grant_port;
  logic [NC*REQ_W-1:0] grant_req;

  kmc_arb #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC)
  ) dut (
      .*
  );

  always #5 clk = ~clk;

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  `include "kmc_check.svh"

  // QOS SETTINGS
  typedef struct {
    int hi_min;
    int mid_min;
    int age_limit;
    int mode;
    bit urgent_en;
    int rate;
    int burst;
  } qos_t;

  qos_t qos[NP];

  function automatic logic [`KMC_QOSCFG_W-1:0] pack_qos(qos_t q);
    logic [`KMC_QOSCFG_W-1:0] word = '0;
    word[`KMC_QOS_HI_MIN] = q.hi_min;
    word[`KMC_QOS_MID_MIN] = q.mid_min;
    word[`KMC_QOS_AGE_LIMIT] = q.age_limit;
    word[`KMC_QOS_MODE] = q.mode;
    word[`KMC_QOS_URG_EN] = q.urgent_en;
    word[`KMC_QOS_RATE] = q.rate;
    word[`KMC_QOS_BURST] = q.burst;
    return word;
  endfunction

  // The model reads the settings the DUT sees this cycle
  function automatic qos_t seen(int p);
    logic [`KMC_QOSCFG_W-1:0] word = qos_cfg[p*`KMC_QOSCFG_W+:`KMC_QOSCFG_W];
    seen.hi_min = word[`KMC_QOS_HI_MIN];
    seen.mid_min = word[`KMC_QOS_MID_MIN];
    seen.age_limit = word[`KMC_QOS_AGE_LIMIT];
    seen.mode = word[`KMC_QOS_MODE];
    seen.urgent_en = word[`KMC_QOS_URG_EN];
    seen.rate = word[`KMC_QOS_RATE];
    seen.burst = word[`KMC_QOS_BURST];
  endfunction

  function automatic void set_qos(int p, int hi, int mid, int age, int mode, bit urg, int rate,
                                  int burst);
    qos[p] = '{hi, mid, age, mode, urg, rate, burst};
  endfunction

  // PORT FIFOS, REQUESTER r = kind * NP + p OF CHANNEL c
  typedef logic [REQ_W-1:0] req_t;
  req_t fifo[NC][NREQ][$];
  int load_percent[NC][NREQ];
  int qos_value[NC][NREQ];
  int urgent_percent[NC][NREQ];

  // CHANNEL FREE COUNTS
  int rd_space[NC];
  int wr_space[NC];
  int release_percent = 50;
  bit unlimited = 1;

  // REFERENCE MODEL
  int wait_count[NC][NREQ];
  int age_limit_before[NP];  // aging compares with the limit of the previous cycle
  int last_grant[NC][4];
  longint tokens[NP];
  bit bucket_ok[NP];
  bit model_gv[NC];
  int model_port[NC];
  req_t model_req[NC];
  int granted[NC][NREQ];
  int port_grants[NP];

  function automatic void model_reset();
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NREQ; r++) wait_count[c][r] = 0;
      for (int l = 0; l < 4; l++) last_grant[c][l] = -1;
      model_gv[c]  = 0;
      model_req[c] = '0;
    end
    for (int p = 0; p < NP; p++) begin
      tokens[p] = 0;
      bucket_ok[p] = 0;
      age_limit_before[p] = 0;
    end
  endfunction

  function automatic void clear_counts();
    for (int c = 0; c < NC; c++) for (int r = 0; r < NREQ; r++) granted[c][r] = 0;
    for (int p = 0; p < NP; p++) port_grants[p] = 0;
  endfunction

  // One cycle of the model: expected winners from the inputs of this cycle
  function automatic void model_pick(output int winner[NC]);
    qos_t cfg[NP];
    for (int p = 0; p < NP; p++) cfg[p] = seen(p);
    for (int c = 0; c < NC; c++) begin
      int level[NREQ];
      bit eligible[NREQ];
      int top = -1;
      int rd_f = rd_free[c*RDF_W+:RDF_W];
      int wr_f = wr_free[c*WRF_W+:WRF_W];
      bit gw = model_gv[c] && model_req[c][`KMC_REQ_WRITE];
      bit gr = model_gv[c] && !model_req[c][`KMC_REQ_WRITE];
      winner[c] = -1;
      for (int r = 0; r < NREQ; r++) begin
        int   p = r % NP;
        bit   write = r >= NP;
        bit   valid = write ? wrreq_valid[p*NC+c] : rdreq_valid[p*NC+c];
        req_t head = write ? wrreq_data[(p*NC+c)*REQ_W+:REQ_W] : rdreq_data[(p*NC+c)*REQ_W+:REQ_W];
        int   q = head[`KMC_REQ_QOS];
        int   cls = q >= cfg[p].hi_min ? 2 : q >= cfg[p].mid_min ? 1 : 0;
        bit   empty = !bucket_ok[p];
        if (age_limit_before[p] != 0 && wait_count[c][r] >= age_limit_before[p] && cls < 2) cls++;
        if (head[`KMC_REQ_URGENT] && cfg[p].urgent_en) cls = 3;
        if (cfg[p].mode == 1 && empty) cls = 0;
        level[r] = cls;
        eligible[r] = valid && (write ? (wr_f > 0 && !gw) : (rd_f > (gr ? 1 : 0))) &&
                    !(cfg[p].mode == 2 && empty);
        if (eligible[r] && cls > top) top = cls;
      end
      if (top >= 0) begin
        for (int r = last_grant[c][top] + 1; r < NREQ && winner[c] < 0; r++)
        if (eligible[r] && level[r] == top) winner[c] = r;
        for (int r = 0; r < NREQ && winner[c] < 0; r++)
        if (eligible[r] && level[r] == top) winner[c] = r;
        last_grant[c][top] = winner[c];
      end
    end
  endfunction

  function automatic void model_update(int winner[NC]);
    int   cost[NP];
    qos_t cfg [NP];
    for (int p = 0; p < NP; p++) cfg[p] = seen(p);
    for (int p = 0; p < NP; p++) cost[p] = 0;
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NREQ; r++) begin
        int p = r % NP;
        bit write = r >= NP;
        bit valid = write ? wrreq_valid[p*NC+c] : rdreq_valid[p*NC+c];
        if (valid && winner[c] != r)
          wait_count[c][r] = wait_count[c][r] < 255 ? wait_count[c][r] + 1 : 255;
        else wait_count[c][r] = 0;
      end
      model_gv[c] = winner[c] >= 0;
      if (winner[c] >= 0) begin
        int   r = winner[c];
        int   p = r % NP;
        bit   write = r >= NP;
        req_t head = write ? wrreq_data[(p*NC+c)*REQ_W+:REQ_W] : rdreq_data[(p*NC+c)*REQ_W+:REQ_W];
        head[`KMC_REQ_WRITE] = write;
        head[`KMC_REQ_URGENT] = head[`KMC_REQ_URGENT] & cfg[p].urgent_en;
        model_req[c] = head;
        model_port[c] = p;
        cost[p]++;
        granted[c][r]++;
        port_grants[p]++;
      end
    end
    for (int p = 0; p < NP; p++) begin
      longint limit = longint'(cfg[p].burst) * LINE_TOKENS;
      age_limit_before[p] = cfg[p].age_limit;
      if (tokens[p] + cfg[p].rate >= limit) tokens[p] = limit - cost[p] * LINE_TOKENS;
      else tokens[p] = tokens[p] + cfg[p].rate - cost[p] * LINE_TOKENS;
      if (tokens[p] < -NC * LINE_TOKENS) tokens[p] = -NC * LINE_TOKENS;
      bucket_ok[p] = tokens[p] >= LINE_TOKENS;
    end
  endfunction

  // MAIN LOOP
  bit do_reset = 0;
  bit reconfigure = 0;
  int write_seen[NC];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      compare_and_step();
    end else begin
      `CHECK(rdreq_ready == '0 && wrreq_ready == '0, "ready in reset")
      model_reset();
      for (int c = 0; c < NC; c++) write_seen[c] = -5;
    end
    rst_n <= !do_reset;
    drive();
  end

  task automatic compare_and_step();
    int winner[NC];
    model_pick(winner);
    for (int c = 0; c < NC; c++) begin
      `CHECK(grant_valid[c] == model_gv[c], $sformatf("grant_valid[%0d]", c))
      if (model_gv[c]) begin
        `CHECK(
            grant_port[c*`KMC_PORT_W+:`KMC_PORT_W] == model_port[c] && grant_req[c*REQ_W+:REQ_W] == model_req[c],
            $sformatf("grant register of channel %0d", c))
      end
      for (int r = 0; r < NREQ; r++) begin
        int p = r % NP;
        bit ready = (r >= NP) ? wrreq_ready[p*NC+c] : rdreq_ready[p*NC+c];
        `CHECK(ready == (winner[c] == r), $sformatf(
               "ready of requester %0d channel %0d: dut %0d model %0d", r, c, ready, winner[c]))
      end
      // Independent of the model
      if (grant_valid[c] && grant_req[c*REQ_W+`KMC_REQ_WRITE]) begin
        `CHECK(write_seen[c] != cycle - 1, "write grants in consecutive cycles")
        write_seen[c] = cycle;
      end
    end
    model_update(winner);
    advance_fifos();
  endtask

  // FIFO AND CHANNEL STIMULUS
  task automatic advance_fifos();
    for (int c = 0; c < NC; c++) begin
      for (int p = 0; p < NP; p++) begin
        if (rdreq_valid[p*NC+c] && rdreq_ready[p*NC+c]) void'(fifo[c][p].pop_front());
        if (wrreq_valid[p*NC+c] && wrreq_ready[p*NC+c]) void'(fifo[c][NP+p].pop_front());
      end
      // Inserts consume the credit the cycle after the grant
      if (grant_valid[c]) begin
        if (grant_req[c*REQ_W+`KMC_REQ_WRITE]) wr_space[c]--;
        else rd_space[c]--;
      end
      `CHECK(rd_space[c] >= 0 && wr_space[c] >= 0, "credit overrun")
      if (unlimited) begin
        rd_space[c] = 60;
        wr_space[c] = 28;
      end else begin
        if ($urandom_range(0, 99) < release_percent && rd_space[c] < 60) rd_space[c]++;
        if ($urandom_range(0, 99) < release_percent && wr_space[c] < 28) wr_space[c]++;
      end
    end
  endtask

  task automatic drive();
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NREQ; r++) begin
        if ($urandom_range(0, 99) < load_percent[c][r] && fifo[c][r].size() < 4) begin
          req_t req = {$urandom(), $urandom(), $urandom(), $urandom()};
          req[`KMC_REQ_QOS] = qos_value[c][r] >= 0 ? qos_value[c][r] : $urandom_range(0, 15);
          req[`KMC_REQ_URGENT] = $urandom_range(0, 99) < urgent_percent[c][r];
          fifo[c][r].push_back(req);
        end
      end
      for (int p = 0; p < NP; p++) begin
        rdreq_valid[p*NC+c] <= !do_reset && fifo[c][p].size() > 0;
        wrreq_valid[p*NC+c] <= !do_reset && fifo[c][NP+p].size() > 0;
        rdreq_data[(p*NC+c)*REQ_W+:REQ_W] <= fifo[c][p].size() > 0 ? fifo[c][p][0] : '0;
        wrreq_data[(p*NC+c)*REQ_W+:REQ_W] <= fifo[c][NP+p].size() > 0 ? fifo[c][NP+p][0] : '0;
      end
      rd_free[c*RDF_W+:RDF_W] <= rd_space[c];
      wr_free[c*WRF_W+:WRF_W] <= wr_space[c];
    end
    if (reconfigure && $urandom_range(0, 99) < 5) begin
      int p = $urandom_range(0, NP - 1);
      set_qos(p, $urandom_range(0, 15), $urandom_range(0, 15), $urandom_range(0, 12),
              $urandom_range(0, 2), $urandom_range(0, 1), $urandom_range(0, 1500), $urandom_range(
              0, 6));
    end
    for (int p = 0; p < NP; p++) qos_cfg[p*`KMC_QOSCFG_W+:`KMC_QOSCFG_W] <= pack_qos(qos[p]);
  endtask

  // SCENARIOS
  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic traffic(int percent, int qos_fixed, int urgent);
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NREQ; r++) begin
        load_percent[c][r] = percent;
        qos_value[c][r] = qos_fixed;
        urgent_percent[c][r] = urgent;
      end
    end
  endtask

  task automatic all_ports(int hi, int mid, int age, int mode, bit urg, int rate, int burst);
    for (int p = 0; p < NP; p++) set_qos(p, hi, mid, age, mode, urg, rate, burst);
  endtask

  // Reads of every port on channel 0 only
  task automatic reads_on_channel0(int percent);
    traffic(0, 0, 0);
    for (int p = 0; p < NP; p++) load_percent[0][p] = percent;
  endtask

  task automatic settle();
    traffic(0, 0, 0);
    tick(100);
    clear_counts();
  endtask

  task automatic scenario_fairness();
    all_ports(8, 4, 0, 0, 0, 0, 0);
    reads_on_channel0(100);
    tick(4000);
    for (int p = 1; p < NP; p++) begin
      `CHECK(granted[0][p] - granted[0][0] <= 1 && granted[0][0] - granted[0][p] <= 1,
             "equal requesters share the channel")
    end
    settle();
  endtask

  task automatic scenario_classes();
    all_ports(8, 4, 0, 0, 0, 0, 0);
    reads_on_channel0(100);
    qos_value[0][0] = 9;
    for (int p = 1; p < NP; p++) qos_value[0][p] = 1;
    tick(2000);
    `CHECK(granted[0][0] > 1900, "high class takes the channel")
    for (int p = 1; p < NP; p++) `CHECK(granted[0][p] == 0, "low class waits behind high")
    settle();
  endtask

  task automatic scenario_aging();
    all_ports(8, 4, 6, 0, 0, 0, 0);
    reads_on_channel0(100);
    qos_value[0][0] = 5;
    for (int p = 1; p < NP; p++) qos_value[0][p] = 1;
    tick(2000);
    for (int p = 1; p < NP; p++) `CHECK(granted[0][p] > 100, "aged low-class request is raised")
    settle();
  endtask

  task automatic scenario_urgency();
    all_ports(8, 4, 0, 0, 0, 0, 0);
    qos[NP-1].urgent_en = 1;
    reads_on_channel0(100);
    qos_value[0][0] = 15;
    qos_value[0][NP-1] = 0;
    urgent_percent[0][NP-1] = 100;
    tick(1000);
    `CHECK(granted[0][NP-1] > 950, "urgent request beats high class")
    settle();
  endtask

  task automatic scenario_buckets(int mode);
    int cycles = 4000;
    int rate = 256;
    int burst = 4;
    all_ports(8, 4, 0, 0, 0, 0, 0);
    set_qos(0, 8, 4, 0, mode, 0, rate, burst);
    traffic(0, 9, 0);
    for (int c = 0; c < NC; c++) begin
      load_percent[c][0]  = 100;
      load_percent[c][NP] = 100;
      for (int p = 1; p < NP; p++) load_percent[c][p] = 100;
      for (int p = 1; p < NP; p++) qos_value[c][p] = 1;
    end
    tick(200);
    clear_counts();
    tick(cycles);
    if (mode == `KMC_QOS_MODE_THROTTLE) begin
      `CHECK(
          port_grants[0] <= cycles * rate / LINE_TOKENS + burst + NC && port_grants[0] >= cycles * rate / LINE_TOKENS - burst - NC,
          "throttled port held to its rate")
    end else begin
      `CHECK(port_grants[0] > cycles * rate / LINE_TOKENS, "demoted port keeps its rate and more")
    end
    settle();
  endtask

  task automatic scenario_credits();
    all_ports(8, 4, 0, 0, 0, 0, 0);
    unlimited = 0;
    release_percent = 20;
    for (int c = 0; c < NC; c++) begin
      rd_space[c] = 1;
      wr_space[c] = 1;
    end
    traffic(100, -1, 0);
    tick(3000);
    unlimited = 1;
    release_percent = 50;
    settle();
  endtask

  task automatic scenario_random(int cycles);
    unlimited = 0;
    release_percent = 60;
    reconfigure = 1;
    traffic(40, -1, 10);
    tick(cycles);
    reconfigure = 0;
    unlimited   = 1;
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int c = 0; c < NC; c++) begin
      rd_space[c] = 60;
      wr_space[c] = 28;
    end
    all_ports(8, 4, 0, 0, 0, 0, 0);
    traffic(0, 0, 0);
    do_reset = 1;
    tick(4);
    do_reset = 0;
    tick(2);

    if (NP > 1) begin
      scenario_fairness();
      scenario_classes();
      scenario_aging();
      scenario_urgency();
    end
    scenario_buckets(`KMC_QOS_MODE_THROTTLE);
    scenario_buckets(`KMC_QOS_MODE_DEMOTE);
    scenario_credits();
    scenario_random(20000);

    // Reset under traffic, then requests in the first cycle after it
    traffic(60, -1, 10);
    tick(300);
    do_reset = 1;
    tick(3);
    `CHECK(rdreq_ready == '0 && wrreq_ready == '0 && grant_valid == '0, "nothing granted in reset")
    do_reset = 0;
    tick(1);
    scenario_random(3000);

    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("checks %0d", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
