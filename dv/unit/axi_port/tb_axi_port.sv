`include "kmc_defs.vh"

module tb_axi_port;

  parameter int NUM_CHANNELS = 2;
  parameter int ECC_PRESENT = 1;

  localparam int NC = NUM_CHANNELS;
  localparam int REQ_W = `KMC_REQ_W;
  localparam int CAP_LOG2 = 22;
  localparam int WINDOW_BYTES = 16384;
  localparam int MAX_SPAN = 8192;
  localparam int RANDOM_WINDOWS = 12;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;

  `include "kmc_axi_port_dut.svh"

  // STANDALONE MAP UNDER TEST
  logic [  `KMC_ADDR_W-1:0] map_addr;
  logic [`KMC_MAPCFG_W-1:0] map_test_cfg;
  logic                     map_ecc;
  logic                     map_channel;
  logic [  `KMC_RANK_W-1:0] map_rank;
  logic [  `KMC_BANK_W-1:0] map_bank;
  logic [   `KMC_ROW_W-1:0] map_row;
  logic [  `KMC_LCOL_W-1:0] map_lcol;
  logic                     map_decerr;

  kmc_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ECC_PRESENT (ECC_PRESENT)
  ) u_map_check (
      .addr      (map_addr),
      .map_cfg   (map_test_cfg),
      .ecc_enable(map_ecc),
      .channel   (map_channel),
      .rank      (map_rank),
      .bank      (map_bank),
      .row       (map_row),
      .lcol      (map_lcol),
      .decerr    (map_decerr)
  );

  // BOOKKEEPING
  int unsigned checks = 0;
  longint unsigned cycle = 0;
  int errors = 0;

  function automatic void fail(string text);
    $display("TEST FAILED: %s (cycle %0d, time %0t, reset %b)", text, cycle, $time, rst_n);
    $fatal(1, "TEST FAILED");
  endfunction

  `define CHECK(condition, text) begin checks++; if (!(condition)) fail(text); end

  // MAP MODEL
  typedef struct packed {
    bit        channel;
    bit        rank;
    bit [3:0]  bank;
    bit [17:0] row;
    bit [4:0]  lcol;
    bit        decerr;
  } map_result_t;

  // Static methods keep Verilator from inlining the models at every call
  class Model;
    static function bit addr_bit(longint unsigned addr, int position);
      if (position >= 40) return 1'b0;
      return addr[position];
    endfunction

    static function bit hash(longint unsigned addr, bit [31:0] mask);
      bit [31:0] upper = addr[39:8];
      return ^(upper & mask);
    endfunction

    static function map_result_t map(longint unsigned addr, bit [255:0] cfg, bit ecc_on,
                                     int channels, int ecc_present);
      map_result_t m;
      int row_bits = int'(cfg[68:64]);
      int cap = int'(cfg[77:72]);
      bit channel_bit = addr_bit(addr, int'(cfg[5:0])) ^ hash(addr, cfg[127:96]);
      m.channel = (channels > 1) ? channel_bit : 1'b0;
      m.rank = addr_bit(addr, int'(cfg[13:8]));
      m.bank[2] = addr_bit(addr, int'(cfg[21:16])) ^ hash(addr, cfg[159:128]);
      m.bank[3] = addr_bit(addr, int'(cfg[29:24])) ^ hash(addr, cfg[191:160]);
      m.bank[0] = addr_bit(addr, int'(cfg[37:32])) ^ hash(addr, cfg[223:192]);
      m.bank[1] = addr_bit(addr, int'(cfg[45:40])) ^ hash(addr, cfg[255:224]);
      m.row = '0;
      for (int i = 0; i < 18; i++) begin
        if (i < row_bits) m.row[i] = addr_bit(addr, int'(cfg[53:48]) + i);
      end
      for (int i = 0; i < 5; i++) m.lcol[i] = addr_bit(addr, int'(cfg[61:56]) + i);
      m.decerr = 1'b0;
      if (cap < 40 && (addr >> cap) != 0) m.decerr = 1'b1;
      if (ecc_present != 0 && ecc_on && m.lcol >= 28) m.decerr = 1'b1;
      return m;
    endfunction

    static function longint unsigned line_key(map_result_t m);
      return {35'd0, m.channel, m.rank, m.bank, m.row, m.lcol};
    endfunction

    static function bit [7:0] init_byte(longint unsigned key, int index);
      longint unsigned h = (key + 1) * 64'h9E37_79B9_7F4A_7C15 + longint'(index) * 64'hC2B2_AE3D_27D4_EB4F;
      h = h ^ (h >> 29);
      return h[47:40];
    endfunction

    // AXI address of beat i
    static function longint unsigned beat_address(longint unsigned start, int size, int len,
                                                  int kind, int i);
      longint unsigned bytes = 64'd1 << size;
      longint unsigned aligned = start & ~(bytes - 1);
      longint unsigned window;
      longint unsigned base;
      if (kind == 0) return start;
      if (kind == 1) return (i == 0) ? start : aligned + longint'(i) * bytes;
      window = longint'(len) * bytes;
      base   = start & ~(window - 1);
      return base + ((aligned - base + longint'(i) * bytes) % window);
    endfunction

    static function bit [31:0] active_lanes(longint unsigned beat_addr, int size);
      longint unsigned bytes = 64'd1 << size;
      int low = int'(beat_addr % 32);
      int high = int'((beat_addr & ~(bytes - 1)) % 32) + int'(bytes) - 1;
      bit [31:0] lanes = '0;
      for (int l = low; l <= high; l++) lanes[l] = 1'b1;
      return lanes;
    endfunction
  endclass

  function automatic map_result_t map_model(longint unsigned addr, bit [255:0] cfg, bit ecc_on);
    return Model::map(addr, cfg, ecc_on, NC, ECC_PRESENT);
  endfunction

  function automatic longint unsigned line_key(map_result_t m);
    return Model::line_key(m);
  endfunction

  function automatic bit [7:0] init_byte(longint unsigned key, int index);
    return Model::init_byte(key, index);
  endfunction

  // TEST MAP CONFIGURATION
  function automatic bit [255:0] port_map_config();
    bit [255:0] cfg = '0;
    int lcol_pos = 6;
    int first = 11;
    if (NC > 1) begin
      cfg[5:0] = 6'(first);
      first++;
    end
    cfg[61:56] = 6'(lcol_pos);
    cfg[21:16] = 6'(first);
    cfg[29:24] = 6'(first + 1);
    cfg[37:32] = 6'(first + 2);
    cfg[45:40] = 6'(first + 3);
    cfg[13:8]  = 6'(first + 4);
    cfg[53:48] = 6'(first + 5);
    cfg[68:64] = 5'(CAP_LOG2 - (first + 5));
    cfg[77:72] = 6'(CAP_LOG2);
    // Hash masks use row bits only, which keeps the map one to one
    for (int field = 0; field < 5; field++) begin
      bit [31:0] mask = '0;
      for (int b = first + 5; b < CAP_LOG2; b++) mask[b-8] = 1'($urandom_range(0, 1));
      cfg[96+32*field+:32] = mask;
    end
    return cfg;
  endfunction

  // BURST AND LINE REQUEST RECORDS
  // A Run is one line request: every line a burst touches, once, or one per
  // beat for FIXED bursts. Its first and last beats need not be neighbours,
  // because a WRAP window that starts inside a line comes back to that line.
  typedef class Burst;

  class Run;
    Burst owner;
    int first_beat;
    int last_beat;
    longint unsigned line_addr;
    map_result_t map;
    bit slverr;
    bit done;
    bit [63:0] mask;
    bit [511:0] data;
  endclass

  class Burst;
    int number;
    bit is_write;
    bit [7:0] id;
    longint unsigned addr;
    int len;
    int size;
    int kind;
    bit [3:0] qos;
    bit urgent;
    bit lock;
    int window;
    longint unsigned beat_addr[];
    bit [255:0] wdata[];
    bit [31:0] wstrb[];
    bit [255:0] expect_data[];
    bit [31:0] expect_lanes[];
    int beat_run[];
    Run runs[$];
    int beats_seen;

    static function Burst create(bit is_write, int window, longint unsigned addr, int kind,
                                 int size, int len);
      Burst b = new;
      b.is_write = is_write;
      b.window = window;
      b.kind = kind;
      b.size = size;
      b.len = len;
      b.addr = addr;
      b.id = 8'($urandom_range(0, 15));
      b.qos = 4'($urandom);
      b.urgent = $urandom_range(0, 99) < 20;
      b.lock = $urandom_range(0, 99) < 10;
      if (is_write) begin
        b.wdata = new[len];
        b.wstrb = new[len];
        for (int i = 0; i < len; i++) begin
          longint unsigned a = Model::beat_address(addr, size, len, kind, i);
          bit [31:0] lanes = Model::active_lanes(a, size);
          for (int w = 0; w < 8; w++) b.wdata[i][w*32+:32] = $urandom;
          b.wstrb[i] = ($urandom_range(0, 99) < 70) ? lanes : (lanes & 32'($urandom));
        end
      end
      return b;
    endfunction
  endclass

  // Address channel fields of a burst in the order of the AR and AW ports
  function automatic logic [66:0] address_fields(Burst b);
    return {b.id, b.addr[39:0], 8'(b.len - 1), 3'(b.size), 2'(b.kind), b.lock, b.qos, b.urgent};
  endfunction

  // REFERENCE MEMORY AND CHANNEL STORE
  bit [7:0] ref_mem[longint unsigned];
  bit [7:0] store[longint unsigned];  // key * 64 + byte
  bit [255:0] config_now;

  function automatic bit [7:0] ref_byte(longint unsigned addr);
    map_result_t m;
    if (ref_mem.exists(addr)) return ref_mem[addr];
    m = map_model(addr, config_now, ecc_enable);
    return init_byte(line_key(m), int'(addr % 64));
  endfunction

  function automatic bit [7:0] store_byte(longint unsigned key, int index);
    longint unsigned slot = key * 64 + longint'(index);
    if (store.exists(slot)) return store[slot];
    return init_byte(key, index);
  endfunction

  // DRIVER QUEUES AND EXPECTATIONS
  Burst ar_queue[$];
  Burst aw_queue[$];
  bit [255:0] w_data_queue[$];
  bit [31:0] w_strb_queue[$];
  bit w_last_queue[$];
  Burst reads_by_id[int][$];
  Burst writes_by_id[int][$];
  Run expect_rd[NC][$];
  Run expect_wr[NC][$];
  int reads_out[int];
  int writes_out[int];
  int outstanding = 0;
  int burst_number = 0;

  // KNOBS
  bit debug = $test$plusargs("debug");
  int p_arvalid = 80;
  int p_awvalid = 80;
  int p_wvalid = 80;
  int p_rready = 80;
  int p_bready = 80;
  int p_rdgrant = 60;
  int p_wrgrant = 60;
  int p_return = 80;
  int ret_delay_max = 12;
  int wdone_delay_max = 8;
  int slverr_pct = 3;
  bit in_order_returns = 0;

  // Build the runs and the expectations of a burst and queue it
  function automatic void issue(Burst b);
    Run r;
    b.number = burst_number++;
    b.beat_addr = new[b.len];
    b.beat_run = new[b.len];
    for (int i = 0; i < b.len; i++) begin
      int line_run = -1;
      b.beat_addr[i] = Model::beat_address(b.addr, b.size, b.len, b.kind, i);
      if (b.kind != 0) begin
        foreach (b.runs[k]) if (b.runs[k].line_addr == (b.beat_addr[i] & ~64'd63)) line_run = k;
      end
      if (line_run < 0) begin
        r = new;
        r.owner = b;
        r.first_beat = i;
        r.line_addr = b.beat_addr[i] & ~64'd63;
        r.map = map_model(r.line_addr, config_now, ecc_enable);
        r.mask = '0;
        r.data = '0;
        b.runs.push_back(r);
        line_run = b.runs.size() - 1;
      end
      b.runs[line_run].last_beat = i;
      b.beat_run[i] = line_run;
    end

    if (b.is_write) begin
      for (int i = 0; i < b.len; i++) begin
        bit [31:0] lanes = Model::active_lanes(b.beat_addr[i], b.size);
        longint unsigned chunk = b.beat_addr[i] & ~64'd31;
        int half = int'(b.beat_addr[i][5]);
        r = b.runs[b.beat_run[i]];
        for (int l = 0; l < 32; l++) begin
          if (b.wstrb[i][l]) begin
            `CHECK(lanes[l], "testbench strobe outside its beat");
            r.mask[half*32+l] = 1'b1;
            r.data[(half*32+l)*8+:8] = b.wdata[i][l*8+:8];
            if (!r.map.decerr) ref_mem[chunk+longint'(l)] = b.wdata[i][l*8+:8];
          end
        end
        w_data_queue.push_back(b.wdata[i]);
        w_strb_queue.push_back(b.wstrb[i]);
        w_last_queue.push_back(i == b.len - 1);
      end
      // A write line is requested once its last beat is in, and read lines
      // at their first beat
      for (int i = 0; i < b.len; i++) begin
        r = b.runs[b.beat_run[i]];
        if (r.last_beat == i && !r.map.decerr) expect_wr[r.map.channel].push_back(r);
      end
      aw_queue.push_back(b);
      writes_by_id[int'(b.id)].push_back(b);
      writes_out[b.window]++;
    end else begin
      b.expect_data  = new[b.len];
      b.expect_lanes = new[b.len];
      for (int i = 0; i < b.len; i++) begin
        longint unsigned chunk = b.beat_addr[i] & ~64'd31;
        b.expect_lanes[i] = Model::active_lanes(b.beat_addr[i], b.size);
        for (int l = 0; l < 32; l++) b.expect_data[i][l*8+:8] = ref_byte(chunk + longint'(l));
      end
      foreach (b.runs[k])
      if (!b.runs[k].map.decerr) expect_rd[b.runs[k].map.channel].push_back(b.runs[k]);
      ar_queue.push_back(b);
      reads_by_id[int'(b.id)].push_back(b);
      reads_out[b.window]++;
    end
    foreach (b.runs[k]) if (b.runs[k].map.decerr) decerr_lines++;
    outstanding++;
  endfunction

  // FAKE CHANNEL STATE
  class ReadLine;
    Run run;
    int tag;
    longint unsigned due[2];
    bit sent[2];
  endclass

  class WriteDone;
    Run run;
    int tag;
    longint unsigned due;
  endclass

  class Beat;
    Run run;
    int half;
    longint unsigned when;
  endclass

  ReadLine pending_reads[NC][$];
  WriteDone pending_done[NC][$];
  Beat expect_beats[NC][$];
  bit read_tag_busy[32];
  bit write_tag_busy[NC][8];
  bit granted_write_last[NC];

  // LATENCY PROBES
  bit probe = 0;
  longint unsigned probe_ar_edge;
  longint unsigned probe_req_edge;
  longint unsigned probe_ret_edge;
  longint unsigned probe_r_edge;
  bit probe_ar_seen;
  bit probe_req_seen;
  bit probe_ret_seen;
  bit probe_r_seen;

  // THROUGHPUT COUNTERS
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned decerr_lines = 0;
  longint unsigned decerr_events = 0;
  longint unsigned read_grants = 0;
  longint unsigned write_grants = 0;

  // R CHECK STATE
  bit first_after_reset = 0;
  int first_cycle_accesses = 0;
  int slverr_lines = 0;
  bit r_in_burst = 0;
  bit [7:0] r_burst_id;

  function automatic void flush_all();
    send_queue.delete();
    ar_queue.delete();
    aw_queue.delete();
    w_data_queue.delete();
    w_strb_queue.delete();
    w_last_queue.delete();
    reads_by_id.delete();
    writes_by_id.delete();
    reads_out.delete();
    writes_out.delete();
    for (int c = 0; c < NC; c++) begin
      expect_rd[c].delete();
      expect_wr[c].delete();
      pending_reads[c].delete();
      pending_done[c].delete();
      expect_beats[c].delete();
      granted_write_last[c] = 0;
      for (int t = 0; t < 8; t++) write_tag_busy[c][t] = 0;
    end
    for (int t = 0; t < 32; t++) read_tag_busy[t] = 0;
    ref_mem.delete();
    store.delete();
    outstanding = 0;
    r_in_burst = 0;
    decerr_lines = 0;
    decerr_events = 0;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Check one granted request against the next expected run of its channel
  function automatic Run match_request(bit is_write, int c, bit [REQ_W-1:0] req);
    Run r;
    if (is_write) begin
      `CHECK(expect_wr[c].size() != 0, "unexpected write request");
      r = expect_wr[c].pop_front();
    end else begin
      `CHECK(expect_rd[c].size() != 0, "unexpected read request");
      r = expect_rd[c].pop_front();
    end
    `CHECK(req[`KMC_REQ_WRITE] == is_write, "request write flag");
    `CHECK(req[`KMC_REQ_RANK] == r.map.rank, "request rank");
    `CHECK(req[`KMC_REQ_BANK] == r.map.bank, "request bank");
    `CHECK(req[`KMC_REQ_ROW] == r.map.row, "request row");
    `CHECK(req[`KMC_REQ_LCOL] == r.map.lcol, $sformatf(
           "request line column %0d, expected %0d for line %0h of burst %0d (kind %0d, %0d x %0d bytes at %0h)",
           req[`KMC_REQ_LCOL], r.map.lcol, r.line_addr, r.owner.number, r.owner.kind, r.owner.len,
           1 << r.owner.size, r.owner.addr));
    `CHECK(req[`KMC_REQ_QOS] == r.owner.qos, "request QoS");
    `CHECK(req[`KMC_REQ_URGENT] == r.owner.urgent, "request urgent");
    if (is_write) begin
      `CHECK(
          req[`KMC_REQ_MASK] == r.mask,
          $sformatf(
              "write line mask %h, expected %h, burst %0d kind %0d size %0d len %0d addr %h beats %0d..%0d",
              req[`KMC_REQ_MASK], r.mask, r.owner.number, r.owner.kind, r.owner.size, r.owner.len,
              r.owner.addr, r.first_beat, r.last_beat))
    end else begin
      `CHECK(req[`KMC_REQ_MASK] == '1, "read line mask")
    end
    return r;
  endfunction

  // CYCLE MACHINE
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      `CHECK(!awready && !wready && !arready, "ready asserted in reset");
      // Valids follow the queues in reset, so a transfer can start in the first cycle after it
      arvalid <= ar_queue.size() != 0;
      if (ar_queue.size() != 0) begin
        automatic Burst b = ar_queue[0];
        {arid, araddr, arlen, arsize, arburst, arlock, arqos, arurgent} <= address_fields(b);
      end
      awvalid <= aw_queue.size() != 0;
      if (aw_queue.size() != 0) begin
        automatic Burst b = aw_queue[0];
        {awid, awaddr, awlen, awsize, awburst, awlock, awqos, awurgent} <= address_fields(b);
      end
      wvalid <= w_data_queue.size() != 0;
      if (w_data_queue.size() != 0) begin
        wdata <= w_data_queue[0];
        wstrb <= w_strb_queue[0];
        wlast <= w_last_queue[0];
      end
      ret_valid <= '0;
      wdone_valid <= '0;
      rdreq_ready <= '0;
      wrreq_ready <= '0;
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      if (!accept_enable)
        `CHECK(!awready && !wready && !arready, "ready asserted before init done");
      if (first_after_reset && accept_enable) begin
        `CHECK(arready && awready, "not ready in the first cycle after reset");
        `CHECK(arvalid && awvalid, "no access offered in the first cycle after reset");
        first_after_reset = 0;
        first_cycle_accesses++;
      end

      // AR
      if (arvalid && arready) begin
        if (probe) begin
          probe_ar_edge = cycle;
          probe_ar_seen = 1;
        end
        void'(ar_queue.pop_front());
      end
      if (!arvalid || arready) begin
        if (ar_queue.size() != 0 && chance(p_arvalid)) begin
          automatic Burst b = ar_queue[0];
          arvalid <= 1'b1;
          {arid, araddr, arlen, arsize, arburst, arlock, arqos, arurgent} <= address_fields(b);
        end else begin
          arvalid <= 1'b0;
        end
      end

      // AW
      if (awvalid && awready) void'(aw_queue.pop_front());
      if (!awvalid || awready) begin
        if (aw_queue.size() != 0 && chance(p_awvalid)) begin
          automatic Burst b = aw_queue[0];
          awvalid <= 1'b1;
          {awid, awaddr, awlen, awsize, awburst, awlock, awqos, awurgent} <= address_fields(b);
        end else begin
          awvalid <= 1'b0;
        end
      end

      // W
      if (wvalid && wready) begin
        w_beats++;
        void'(w_data_queue.pop_front());
        void'(w_strb_queue.pop_front());
        void'(w_last_queue.pop_front());
      end
      if (!wvalid || wready) begin
        if (w_data_queue.size() != 0 && chance(p_wvalid)) begin
          wvalid <= 1'b1;
          wdata  <= w_data_queue[0];
          wstrb  <= w_strb_queue[0];
          wlast  <= w_last_queue[0];
        end else begin
          wvalid <= 1'b0;
        end
      end

      // R
      if (rvalid && rready) begin
        Burst b;
        Run r;
        bit [1:0] want;
        int i;
        r_beats++;
        if (probe && !probe_r_seen) begin
          probe_r_edge = cycle;
          probe_r_seen = 1;
        end
        if (r_in_burst) `CHECK(rid == r_burst_id, "R bursts of different IDs interleaved");
        `CHECK(reads_by_id.exists(int'(rid)) && reads_by_id[int'(rid)].size() != 0,
               "R beat for an ID with no read");
        b = reads_by_id[int'(rid)][0];
        i = b.beats_seen;
        r = b.runs[b.beat_run[i]];
        want = r.map.decerr ? `KMC_RESP_DECERR : (r.slverr ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY);
        `CHECK(rresp == want, $sformatf(
               "RRESP of burst %0d beat %0d is %0d, expected %0d", b.number, i, rresp, want));
        if (!r.map.decerr) begin
          for (int l = 0; l < 32; l++) begin
            if (b.expect_lanes[i][l]) begin
              `CHECK(rdata[l*8+:8] == b.expect_data[i][l*8+:8], $sformatf(
                     "RDATA of burst %0d beat %0d lane %0d addr %0h", b.number, i, l, b.beat_addr[i]
                     ));
            end
          end
        end
        `CHECK(rlast == (i == b.len - 1), $sformatf("RLAST of burst %0d beat %0d", b.number, i));
        b.beats_seen++;
        r_in_burst = !rlast;
        r_burst_id = rid;
        if (rlast) begin
          void'(reads_by_id[int'(rid)].pop_front());
          reads_out[b.window]--;
          outstanding--;
        end
      end
      rready <= chance(p_rready);

      // B
      if (bvalid && bready) begin
        Burst b;
        automatic bit any_decerr = 0;
        automatic bit any_slverr = 0;
        bit [1:0] want;
        `CHECK(writes_by_id.exists(int'(bid)) && writes_by_id[int'(bid)].size() != 0,
               "B for an ID with no write");
        b = writes_by_id[int'(bid)].pop_front();
        foreach (b.runs[k]) begin
          if (b.runs[k].map.decerr) any_decerr = 1;
          else
            `CHECK(b.runs[k].done, $sformatf(
                   "B of burst %0d before its line %0d was done", b.number, k));
          if (b.runs[k].slverr) any_slverr = 1;
        end
        want = any_decerr ? `KMC_RESP_DECERR : (any_slverr ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY);
        `CHECK(bresp == want, $sformatf(
               "BRESP of burst %0d is %0d, expected %0d", b.number, bresp, want));
        writes_out[b.window]--;
        outstanding--;
      end
      bready <= chance(p_bready);

      // EVENTS AND HINTS
      decerr_events += ev_decerr;
      `CHECK(wake == (arvalid || awvalid), "wake is not ARVALID or AWVALID")

      for (int c = 0; c < NC; c++) begin
        automatic bit [REQ_W-1:0] rq = rdreq_data[c*REQ_W+:REQ_W];
        automatic bit [REQ_W-1:0] wq = wrreq_data[c*REQ_W+:REQ_W];

        // READ GRANT
        if (rdreq_valid[c] && rdreq_ready[c]) begin
          automatic ReadLine line = new;
          automatic int tag = int'(rq[`KMC_REQ_TAG]);
          read_grants++;
          if (probe && !probe_req_seen) begin
            probe_req_edge = cycle;
            probe_req_seen = 1;
          end
          line.run = match_request(0, c, rq);
          line.tag = tag;
          `CHECK(!read_tag_busy[tag], "read tag reused while outstanding");
          if (NC > 1) `CHECK((tag >> 4) == c, "read tag outside its channel half");
          read_tag_busy[tag] = 1;
          if (debug)
            $display(
                "%0d read grant ch %0d tag %0d burst %0d", cycle, c, tag, line.run.owner.number
            );
          line.run.slverr = chance(slverr_pct);
          slverr_lines += line.run.slverr;
          line.due[0] = cycle + longint'($urandom_range(0, ret_delay_max));
          line.due[1] = cycle + longint'($urandom_range(0, ret_delay_max));
          if (in_order_returns) begin
            line.due[0] = cycle;
            line.due[1] = cycle + 1;
          end
          pending_reads[c].push_back(line);
        end else if (rdreq_valid[c] && probe && !probe_req_seen) begin
          probe_req_edge = cycle;
          probe_req_seen = 1;
        end

        // WRITE GRANT
        granted_write_last[c] = wrreq_valid[c] && wrreq_ready[c];
        if (granted_write_last[c]) begin
          automatic Run r = match_request(1, c, wq);
          automatic int tag = int'(wq[`KMC_REQ_TAG]);
          automatic Beat beat0 = new;
          automatic Beat beat1 = new;
          automatic WriteDone d = new;
          write_grants++;
          `CHECK(tag < 8, "write tag beyond the line buffer");
          `CHECK(!write_tag_busy[c][tag&7], "write tag reused before its done");
          write_tag_busy[c][tag&7] = 1;
          beat0.run = r;
          beat0.half = 0;
          beat0.when = cycle + 2;
          beat1.run = r;
          beat1.half = 1;
          beat1.when = cycle + 3;
          expect_beats[c].push_back(beat0);
          expect_beats[c].push_back(beat1);
          d.run = r;
          d.tag = tag;
          d.due = cycle + 1 + longint'($urandom_range(0, wdone_delay_max));
          pending_done[c].push_back(d);
        end

        // WRITE BEATS
        if (expect_beats[c].size() != 0 && expect_beats[c][0].when == cycle) begin
          automatic Beat beat = expect_beats[c].pop_front();
          automatic longint unsigned key = line_key(beat.run.map);
          `CHECK(wd_valid[c], "write beat missing");
          `CHECK(wd_strb[c*32+:32] == beat.run.mask[beat.half*32+:32], "write beat strobes");
          for (int l = 0; l < 32; l++) begin
            if (beat.run.mask[beat.half*32+l]) begin
              `CHECK(wd_data[c*256+l*8+:8] == beat.run.data[(beat.half*32+l)*8+:8],
                     "write beat data");
              store[key*64+longint'(beat.half*32+l)] = wd_data[c*256+l*8+:8];
            end
          end
        end else begin
          `CHECK(!wd_valid[c], "write beat outside its cycle");
          `CHECK(wd_data[c*256+:256] == '0 && wd_strb[c*32+:32] == '0, "idle write beat not zero");
        end

        // GRANTS FOR THE NEXT CYCLE
        rdreq_ready[c] <= chance(p_rdgrant);
        wrreq_ready[c] <= granted_write_last[c] ? 1'b0 : chance(p_wrgrant);

        // READ RETURN, ONE BEAT A CYCLE
        ret_valid[c]   <= 1'b0;
        if (pending_reads[c].size() != 0 && chance(p_return)) begin
          automatic int choice[$];
          foreach (pending_reads[c][k]) begin
            for (int h = 0; h < 2; h++) begin
              if (!pending_reads[c][k].sent[h] && pending_reads[c][k].due[h] <= cycle)
                choice.push_back(k * 2 + h);
            end
            if (in_order_returns && choice.size() != 0) break;
          end
          if (choice.size() != 0) begin
            automatic
            int
            pick = in_order_returns ? choice[0] : choice[$urandom_range(
                0, choice.size()-1
            )];
            automatic ReadLine line = pending_reads[c][pick/2];
            automatic int half = pick % 2;
            automatic longint unsigned key = line_key(line.run.map);
            bit [255:0] beat_data;
            for (int l = 0; l < 32; l++) beat_data[l*8+:8] = store_byte(key, half * 32 + l);
            ret_valid[c] <= 1'b1;
            if (debug) $display("%0d ret ch %0d tag %0d beat %0d", cycle, c, line.tag, half);
            ret_tag[c*5+:5] <= 5'(line.tag);
            ret_beat[c] <= 1'(half);
            ret_resp[c*2+:2] <= line.run.slverr ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
            ret_data[c*256+:256] <= beat_data;
            if (probe && !probe_ret_seen) begin
              probe_ret_edge = cycle;
              probe_ret_seen = 1;
            end
            line.sent[half] = 1;
            if (line.sent[0] && line.sent[1]) begin
              read_tag_busy[line.tag] = 0;
              pending_reads[c].delete(pick / 2);
            end
          end
        end

        // WRITE DONE
        wdone_valid[c] <= 1'b0;
        foreach (pending_done[c][k]) begin
          if (pending_done[c][k].due <= cycle) begin
            automatic WriteDone d = pending_done[c][k];
            automatic bit slverr = chance(slverr_pct);
            wdone_valid[c] <= 1'b1;
            wdone_tag[c*5+:5] <= 5'(d.tag);
            wdone_resp[c*2+:2] <= slverr ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
            if (slverr) begin
              d.run.slverr = 1;
              slverr_lines++;
            end
            d.run.done = 1;
            write_tag_busy[c][d.tag] = 0;
            pending_done[c].delete(k);
            break;
          end
        end
      end
    end
  end

  // GENERATION
  longint unsigned window_base[$];

  function automatic bit window_free(int window, bit is_write);
    if (is_write) return !reads_out.exists(window) || reads_out[window] == 0;
    return !writes_out.exists(window) || writes_out[window] == 0;
  endfunction

  function automatic Burst make_burst(bit is_write, int window, int kind, int size, int len,
                                      longint unsigned offset);
    return Burst::create(is_write, window, window_base[window] + offset, kind, size, len);
  endfunction

  function automatic Burst random_burst(bit is_write, int window);
    int kind;
    int size;
    int len;
    longint unsigned offset;
    int pick = $urandom_range(0, 99);
    kind = (pick < 70) ? 1 : ((pick < 85) ? 2 : 0);
    size = chance(60) ? 5 : $urandom_range(0, 5);
    if (kind == 2) begin
      len = 2 << $urandom_range(0, 3);
      offset = longint'($urandom_range(0, MAX_SPAN - 1)) & ~((64'd1 << size) - 1);
    end else if (kind == 0) begin
      len = $urandom_range(1, 16);
      offset = longint'($urandom_range(0, MAX_SPAN - 1));
    end else begin
      int pick_len = $urandom_range(0, 99);
      len = (pick_len < 50) ? $urandom_range(1, 4) :
          ((pick_len < 90) ? $urandom_range(5, 32) : $urandom_range(33, 256));
      offset = chance(50) ? (longint'($urandom_range(0, MAX_SPAN / 64 - 1)) * 64) :
          longint'($urandom_range(0, MAX_SPAN - 1));
    end
    return make_burst(is_write, window, kind, size, len, offset);
  endfunction

  // Bursts are issued in order, each once its window has no traffic of the other direction
  Burst send_queue[$];

  function automatic void send(Burst b);
    send_queue.push_back(b);
  endfunction

  always @(posedge clk) begin
    while (send_queue.size() != 0 && window_free(send_queue[0].window, send_queue[0].is_write)
        ) begin issue(send_queue.pop_front());
        end
  end

  task automatic wait_idle(int limit);
    int guard = 0;
    while (outstanding != 0 || send_queue.size() != 0 || ar_queue.size() != 0 || aw_queue.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > limit)
        fail($sformatf("traffic did not drain, %0d bursts outstanding", outstanding));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic do_reset(int length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    `CHECK(!rvalid && !bvalid, "response valid in reset");
    `CHECK(rdreq_valid == '0 && wrreq_valid == '0 && wd_valid == '0, "request valid in reset");
    flush_all();
    send(make_burst(0, 0, 1, 5, 4, 128));
    send(make_burst(1, 1, 1, 5, 4, 128));
    while (ar_queue.size() == 0 || aw_queue.size() == 0) @(posedge clk);
    @(posedge clk);
    first_after_reset = 1;
    rst_n <= 1'b1;
  endtask

  // MAP CHECK
  task automatic map_check(int vectors);
    for (int v = 0; v < vectors; v++) begin
      map_result_t m;
      if (v % 64 == 0) begin
        for (int w = 0; w < 8; w++) map_test_cfg[w*32+:32] = $urandom;
        if (chance(80)) begin
          for (int f = 0; f < 8; f++) map_test_cfg[f*8+:6] = 6'($urandom_range(0, 45));
          map_test_cfg[68:64] = 5'($urandom_range(0, 20));
          map_test_cfg[77:72] = 6'($urandom_range(8, 42));
        end
        map_ecc = chance(50);
      end
      map_addr = 40'({$urandom, $urandom});
      if (chance(50)) map_addr = map_addr >> $urandom_range(0, 39);
      #1;
      m = map_model(map_addr, map_test_cfg, map_ecc);
      `CHECK(
          map_channel == m.channel && map_rank == m.rank && map_bank == m.bank && map_row == m.row
                  && map_lcol == m.lcol && map_decerr == m.decerr,
          $sformatf(
          "kmc_map at %0h: got %0d %0d %0h %0h %0h %0d, expected %0d %0d %0h %0h %0h %0d",
          map_addr,
          map_channel,
          map_rank,
          map_bank,
          map_row,
          map_lcol,
          map_decerr,
          m.channel,
          m.rank,
          m.bank,
          m.row,
          m.lcol,
          m.decerr
          ));
    end
  endtask

  // DIRECTED CASES
  task automatic directed(int window);
    int kinds[2] = '{0, 1};
    // Every WRAP length and size, from every aligned start in a line
    for (int size = 0; size <= 5; size++) begin
      for (int n = 0; n < 4; n++) begin
        int len = 2 << n;
        for (int start = 0; start < 128; start += (1 << size) * ((size < 3) ? 5 : 1)) begin
          send(make_burst(1, window, 2, size, len, 64 * 3 + longint'(start)));
          send(make_burst(0, window, 2, size, len, 64 * 3 + longint'(start)));
        end
      end
    end
    // Unaligned and narrow INCR and FIXED bursts around line ends
    foreach (kinds[k]) begin
      for (int size = 0; size <= 5; size++) begin
        for (int start = 0; start < 70; start += 7) begin
          int len = (kinds[k] == 0) ? 4 : 9;
          send(make_burst(1, window, kinds[k], size, len, 64 * 20 + 29 + longint'(start)));
          send(make_burst(0, window, kinds[k], size, len, 64 * 20 + 29 + longint'(start)));
        end
      end
    end
    // Longest INCR burst, unaligned, crossing ECC holes
    send(make_burst(1, window, 1, 5, 256, 17));
    send(make_burst(0, window, 1, 5, 256, 17));
    send(make_burst(0, window, 1, 0, 256, 64 * 27 + 3));
    wait_idle(200000);
  endtask

  // WRAP bursts inside one line, each started in the middle of its window
  task automatic wrap_in_line(int window);
    longint unsigned reads_before;
    longint unsigned writes_before;
    for (int size = 0; size <= 5; size++) begin
      for (int n = 0; n < 4; n++) begin
        int len = 2 << n;
        int span = len << size;
        longint unsigned start = 64 * 7 + ((span < 64) ? 32 : 0) + span / 2;
        if (span > 64) continue;
        reads_before = read_grants;
        writes_before = write_grants;
        send(make_burst(1, window, 2, size, len, start));
        send(make_burst(0, window, 2, size, len, start));
        wait_idle(20000);
        `CHECK(read_grants - reads_before == 1 && write_grants - writes_before == 1, $sformatf(
               "WRAP of %0d beats of %0d bytes at line offset %0d gave %0d read and %0d write requests",
               len, 1 << size, start % 64, read_grants - reads_before, write_grants - writes_before));
      end
    end
  endtask

  // WRAP windows of several lines from every aligned start. A window that
  // starts inside a line visits that line at both ends, and the line must
  // still be one request. The last windows of a row hold ECC holes.
  task automatic wrap_across_lines(int window);
    for (int size = 3; size <= 5; size++) begin
      for (int n = 0; n < 4; n++) begin
        int len = 2 << n;
        int span = len << size;
        longint unsigned bases[2] = '{1024, 2048 - longint'(span)};
        if (span <= 64) continue;
        foreach (bases[k]) begin
          for (int start = 0; start < span; start += 1 << size) begin
            longint unsigned reads_before = read_grants;
            longint unsigned writes_before = write_grants;
            longint unsigned decerr_before = decerr_events;
            int lines = 0;
            int holes = 0;
            for (int line = 0; line < span / 64; line++) begin
              if (map_model(window_base[window] + bases[k] + longint'(line * 64), config_now, ecc_enable).decerr)
                holes++;
              else lines++;
            end
            send(make_burst(1, window, 2, size, len, bases[k] + longint'(start)));
            send(make_burst(0, window, 2, size, len, bases[k] + longint'(start)));
            wait_idle(20000);
            `CHECK(read_grants - reads_before == lines && write_grants - writes_before == lines
                   && decerr_events - decerr_before == 2 * holes, $sformatf(
                   "WRAP of %0d beats of %0d bytes at window offset %0d gave %0d read and %0d write requests and %0d decode errors, expected %0d, %0d and %0d",
                   len, 1 << size, start, read_grants - reads_before, write_grants - writes_before,
                   decerr_events - decerr_before, lines, lines, 2 * holes));
          end
        end
      end
    end
  endtask

  // Same ID on both channels, and across the capacity limit
  task automatic directed_order();
    Burst b;
    for (int i = 0; i < 16; i++) begin
      b = make_burst(0, 0, 1, 5, 2 + (i % 4) * 2, longint'(i) * 64 * 5);
      b.id = 8'h5A;
      send(b);
    end
    for (int i = 0; i < 4; i++) begin
      b = make_burst(1, RANDOM_WINDOWS, 1, 5, 64, longint'(8192 - 1024 + i * 64));
      b.id = 8'h33;
      send(b);
      b = make_burst(0, RANDOM_WINDOWS, 1, 5, 64, longint'(8192 - 1024 + i * 64));
      b.id = 8'h33;
      send(b);
    end
    wait_idle(200000);
  endtask

  // IDLE LATENCY
  task automatic latency_probe(int window);
    Burst b;
    int saved[9] = '{
        p_arvalid,
        p_rready,
        p_rdgrant,
        p_return,
        ret_delay_max,
        p_awvalid,
        p_wvalid,
        p_bready,
        p_wrgrant
    };
    p_arvalid = 100;
    p_rready = 100;
    p_rdgrant = 100;
    p_return = 100;
    ret_delay_max = 0;
    in_order_returns = 1;
    repeat (8) @(posedge clk);
    for (int t = 0; t < 4; t++) begin
      probe_ar_seen = 0;
      probe_req_seen = 0;
      probe_ret_seen = 0;
      probe_r_seen = 0;
      probe = 1;
      b = make_burst(0, window, 1, 5, 2, longint'(t) * 4096);
      send(b);
      wait_idle(2000);
      probe = 0;
      `CHECK(probe_ar_seen && probe_req_seen && probe_ret_seen && probe_r_seen,
             "latency probe missed an event");
      `CHECK(b.runs[0].map.decerr || probe_req_edge - probe_ar_edge == 2, $sformatf(
             "AR accept to request at the FIFO head took %0d edges, expected 2",
             probe_req_edge - probe_ar_edge
             ));
      `CHECK(probe_r_edge - probe_ret_edge == 3, $sformatf(
             "return to RVALID took %0d edges, expected 3", probe_r_edge - probe_ret_edge));
    end
    in_order_returns = 0;
    {p_arvalid, p_rready, p_rdgrant, p_return, ret_delay_max, p_awvalid, p_wvalid, p_bready, p_wrgrant} =
            {
      saved[0], saved[1], saved[2], saved[3], saved[4], saved[5], saved[6], saved[7], saved[8]
    };
  endtask

  // STREAMING RATES
  task automatic throughput(int window);
    longint unsigned start_cycle;
    longint unsigned start_beats;
    real rate;
    p_arvalid = 100;
    p_awvalid = 100;
    p_wvalid = 100;
    p_rready = 100;
    p_bready = 100;
    p_rdgrant = 100;
    p_wrgrant = 100;
    p_return = 100;
    ret_delay_max = 0;
    wdone_delay_max = 0;
    in_order_returns = 1;

    for (int i = 0; i < 64; i++) send(make_burst(1, window, 1, 5, 16, longint'(i % 16) * 512));
    start_beats = w_beats;
    while (w_beats == start_beats) @(posedge clk);
    start_cycle = cycle;
    start_beats = w_beats;
    while (send_queue.size() != 0 || w_data_queue.size() != 0) @(posedge clk);
    rate = real'(w_beats - start_beats) / real'(cycle - start_cycle);
    $display("write beats per cycle: %0.3f", rate);
    `CHECK(rate > 0.9, $sformatf("full-line writes at %0.3f beats per cycle", rate));
    wait_idle(20000);

    for (int i = 0; i < 64; i++) begin
      Burst b = make_burst(0, window, 1, 5, 16, longint'(i % 16) * 512);
      b.id = 8'(i % 3);
      send(b);
    end
    start_beats = r_beats;
    while (r_beats == start_beats) @(posedge clk);
    start_cycle = cycle;
    start_beats = r_beats;
    repeat (600) @(posedge clk);
    rate = real'(r_beats - start_beats) / real'(cycle - start_cycle);
    $display("read beats per cycle: %0.3f", rate);
    `CHECK(rate > 0.9, $sformatf("reads at %0.3f beats per cycle", rate));
    wait_idle(20000);
    in_order_returns = 0;
  endtask

  task automatic random_traffic(int bursts, int reset_at);
    for (int n = 0; n < bursts; n++) begin
      int window = $urandom_range(0, RANDOM_WINDOWS + 1);
      bit is_write = chance(50);
      // Follow the direction already in flight in the window, to keep conflicts rare
      if (writes_out.exists(window) && writes_out[window] != 0) is_write = 1;
      else if (reads_out.exists(window) && reads_out[window] != 0) is_write = 0;
      if (n == reset_at) begin
        repeat ($urandom_range(0, 20)) @(posedge clk);
        do_reset(3);
      end
      send(random_burst(is_write, window));
      while (send_queue.size() + ar_queue.size() + aw_queue.size() > 6) @(posedge clk);
      if (chance(10)) begin
        p_rready  = $urandom_range(10, 100);
        p_bready  = $urandom_range(10, 100);
        p_rdgrant = $urandom_range(10, 100);
        p_wrgrant = $urandom_range(10, 100);
        p_wvalid  = $urandom_range(30, 100);
        p_arvalid = $urandom_range(30, 100);
        p_awvalid = $urandom_range(30, 100);
      end
    end
    wait_idle(400000);
  endtask

  // MAIN
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    accept_enable = 1'b0;
    ecc_enable = 1'b1;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    rdreq_ready = '0;
    wrreq_ready = '0;
    ret_valid = '0;
    wdone_valid = '0;
    ret_tag = '0;
    ret_beat = '0;
    ret_resp = '0;
    ret_data = '0;
    wdone_tag = '0;
    wdone_resp = '0;
    map_test_cfg = '0;
    map_addr = '0;
    map_ecc = 1'b0;

    map_check(20000);

    // Working windows inside the capacity, one across its end, one beyond it
    for (int w = 0; w < RANDOM_WINDOWS; w++)
    window_base.push_back(longint'(w * 11 + 3) * WINDOW_BYTES);
    window_base.push_back((64'd1 << CAP_LOG2) - MAX_SPAN);
    window_base.push_back((64'd1 << CAP_LOG2) + 64'd1 * 1024 * 1024);
    config_now = port_map_config();
    map_cfg = config_now;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic offered before initialization has ended
    send(make_burst(0, 0, 1, 5, 2, 0));
    send(make_burst(1, 1, 1, 5, 2, 0));
    repeat (30) @(posedge clk);
    `CHECK(ar_queue.size() == 1 && aw_queue.size() == 1 && w_data_queue.size() == 2,
           "transfer accepted before init done");
    accept_enable <= 1'b1;
    wait_idle(5000);

    latency_probe(2);
    wrap_in_line(3);
    wrap_across_lines(3);
    directed(3);
    directed_order();
    throughput(4);
    random_traffic(1500, 700);

    if (ECC_PRESENT != 0) begin
      ecc_enable <= 1'b0;
      @(posedge clk);
      directed(5);
      random_traffic(300, -1);
    end

    `CHECK(decerr_lines != 0 && slverr_lines != 0, "no error line was exercised");
    `CHECK(first_cycle_accesses != 0, "no access in the first cycle after reset");
    repeat (4) @(posedge clk);
    `CHECK(decerr_events == decerr_lines, $sformatf(
           "%0d decode-error events for %0d lines", decerr_events, decerr_lines));
    if (checks == 0) fail("nothing was checked");
    $display("checks %0d, bursts %0d, R beats %0d, W beats %0d, error lines %0d DECERR %0d SLVERR",
             checks, burst_number, r_beats, w_beats, decerr_lines, slverr_lines);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  longint unsigned last_progress;
  always @(posedge clk) begin
    if (!rst_n || (rvalid && rready) || (bvalid && bready) || outstanding == 0)
      last_progress = cycle;
    if (cycle - last_progress > 50000)
      fail($sformatf("no response for 50000 cycles, %0d bursts outstanding", outstanding));
  end

endmodule
