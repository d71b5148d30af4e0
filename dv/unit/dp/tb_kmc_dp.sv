`include "kmc_defs.vh"
`include "kmc_dp_tb.svh"

module tb_kmc_dp;

  localparam SLOTS = `KMC_WRQ_DEPTH;
  localparam ENTRIES = `KMC_RDQ_DEPTH;
  localparam BEAT_W = `KMC_DATA_W;
  localparam LINE_W = 2 * `KMC_DATA_W;
  localparam LINE_BYTES = `KMC_LINE_BYTES;
  localparam WL_MIN = 2;
  localparam WL_MAX = 63;
  localparam RL_MAX = 63;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] write_latency;
  logic wd_valid;
  logic [`KMC_DATA_W-1:0] wd_data;
  logic [`KMC_STRB_W-1:0] wd_strb;
  logic wbuf_valid;
  logic [`KMC_WRQ_IDX_W-1:0] wbuf_slot;
  logic wbuf_merge;
  logic wbuf_lost;
  logic merge_done_valid;
  logic [`KMC_WRQ_IDX_W-1:0] merge_done_slot;
  logic wr_issue_valid;
  logic [`KMC_WRQ_IDX_W-1:0] wr_issue_slot;
  logic wr_done_valid;
  logic [`KMC_WRQ_IDX_W-1:0] wr_done_slot;
  logic rd_issue_mrr;
  logic fwd_valid;
  logic [`KMC_WRQ_IDX_W-1:0] fwd_slot;
  logic [`KMC_RDQ_IDX_W-1:0] fwd_entry;
  logic [`KMC_CTAG_W-1:0] fwd_ctag;
  logic fwd_done_valid;
  logic [`KMC_WRQ_IDX_W-1:0] fwd_done_slot;
  logic [`KMC_RDQ_IDX_W-1:0] fwd_done_entry;
  logic mrr_valid;
  logic [`KMC_CTAG_W-1:0] mrr_ctag;
  logic [`KMC_MRD_W-1:0] mrr_data;
  logic phy_wr_valid;
  logic [`KMC_DATA_W-1:0] phy_wr_data;
  logic [`KMC_STRB_W-1:0] phy_wr_mask;
  `KMC_DP_READ_SIGNALS

  always #5 clk = ~clk;

  kmc_dp #(
      .NUM_PORTS(4)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_latency   (write_latency),
      .wd_valid        (wd_valid),
      .wd_data         (wd_data),
      .wd_strb         (wd_strb),
      .wbuf_valid      (wbuf_valid),
      .wbuf_slot       (wbuf_slot),
      .wbuf_merge      (wbuf_merge),
      .wbuf_lost       (wbuf_lost),
      .merge_done_valid(merge_done_valid),
      .merge_done_slot (merge_done_slot),
      .wr_issue_valid  (wr_issue_valid),
      .wr_issue_slot   (wr_issue_slot),
      .wr_done_valid   (wr_done_valid),
      .wr_done_slot    (wr_done_slot),
      .rd_issue_mrr    (rd_issue_mrr),
      .fwd_valid       (fwd_valid),
      .fwd_slot        (fwd_slot),
      .fwd_entry       (fwd_entry),
      .fwd_ctag        (fwd_ctag),
      .fwd_done_valid  (fwd_done_valid),
      .fwd_done_slot   (fwd_done_slot),
      .fwd_done_entry  (fwd_done_entry),
      .mrr_valid       (mrr_valid),
      .mrr_ctag        (mrr_ctag),
      .mrr_data        (mrr_data),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_data     (phy_wr_data),
      .phy_wr_mask     (phy_wr_mask),
      `KMC_DP_READ_PORTS,
      `KMC_DP_NO_ECC_READS,
      `KMC_DP_NO_ECC_WRITES
  );

  // =====================================================================
  // MODEL OF THE WRITE BUFFER
  // =====================================================================

  typedef enum {
    SLOT_FREE,
    SLOT_QUEUED,
    SLOT_ISSUED
  } slot_state_t;

  slot_state_t slot_state[SLOTS];
  logic [LINE_W-1:0] slot_data[SLOTS];
  logic [LINE_BYTES-1:0] slot_mask[SLOTS];
  int slot_merges[SLOTS];  // merges whose merge_done is still owed
  longint slot_issue_ok[SLOTS];  // first cycle a WR may issue
  longint slot_fwd_ok[SLOTS];  // first cycle a forward may be sent
  int slot_forwards[SLOTS];
  longint slot_issue_cycle[SLOTS];
  int slot_wl[SLOTS];

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [`KMC_STRB_W-1:0] mask;
  } wr_beat_t;
  wr_beat_t expect_wr[longint];

  // Write beats in progress, the second beat of a pair
  bit pair_second;
  int pair_slot;
  bit pair_merge;
  bit pair_lost;  // first beat named a merge target, the line goes to pair_slot
  logic [LINE_W-1:0] pair_data;
  logic [LINE_BYTES-1:0] pair_strb;
  longint write_next_ok;
  longint wr_issue_last;

  // =====================================================================
  // MODEL OF READS AND THE PHY
  // =====================================================================

  typedef struct {
    longint cycle;
    logic [BEAT_W-1:0] data;
  } phy_beat_t;
  phy_beat_t phy_queue[$];
  longint phy_last_cycle;

  typedef struct {
    bit mrr;
    bit second;
    logic [`KMC_CTAG_W-1:0] ctag;
    logic [BEAT_W-1:0] data;
  } ret_expect_t;
  ret_expect_t expect_phy_ret[longint];

  typedef struct {
    int slot;
    int entry;
    logic [`KMC_CTAG_W-1:0] ctag;
    logic [LINE_W-1:0] data;
  } fwd_t;
  fwd_t fwd_queue[$];
  fwd_t fwd_done_queue[$];
  bit fwd_second;
  bit entry_busy[ENTRIES];

  // Reads in issue order, waiting for their PHY beats
  typedef struct {
    bit mrr;
    logic [`KMC_CTAG_W-1:0] ctag;
  } read_t;
  read_t read_queue[$];
  int read_beat;
  longint rd_issue_last;

  // =====================================================================
  // SCOREBOARD STATE
  // =====================================================================

  longint cycle;
  int rl;
  int checks;
  int errors;
  int count_wr_lines;
  int count_merges;
  int count_reads;
  int count_mrrs;
  int count_forwards;
  int count_late_merges;
  int count_lost;
  int count_lost_late;
  int count_bypass;
  int count_fwd_hold;
  int count_tagq_peak;
  bit traffic_on;
  int write_rate;
  int merge_rate;
  int lost_rate;
  int issue_rate;
  int read_rate;
  int fwd_rate;
  int phy_gap_rate;

  `include "kmc_check.svh"

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int w = 0; w < LINE_W / 32; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  function automatic void clear_model();
    for (int s = 0; s < SLOTS; s++) begin
      slot_state[s] = SLOT_FREE;
      slot_merges[s] = 0;
      slot_forwards[s] = 0;
    end
    for (int e = 0; e < ENTRIES; e++) entry_busy[e] = 1'b0;
    expect_wr.delete();
    expect_phy_ret.delete();
    phy_queue.delete();
    fwd_queue.delete();
    fwd_done_queue.delete();
    read_queue.delete();
    pair_second = 1'b0;
    fwd_second = 1'b0;
    read_beat = 0;
    write_next_ok = 0;
    wr_issue_last = -10;
    rd_issue_last = -10;
    phy_last_cycle = 0;
  endfunction

  function automatic bit idle();
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] == SLOT_ISSUED || slot_merges[s] != 0 || slot_forwards[s] != 0) return 1'b0;
    end
    return !pair_second && phy_queue.size() == 0 && read_queue.size() == 0 &&
            fwd_queue.size() == 0 && fwd_done_queue.size() == 0 && expect_phy_ret.size() == 0;
  endfunction

  // =====================================================================
  // OUTPUT CHECKS, CYCLE c
  // =====================================================================

  task automatic check_outputs();
    // Write beats to the PHY
    if (expect_wr.exists(cycle)) begin
      check(phy_wr_valid, "write beat missing");
      check(phy_wr_mask == expect_wr[cycle].mask, $sformatf(
            "write mask %h, expected %h", phy_wr_mask, expect_wr[cycle].mask));
      for (int b = 0; b < `KMC_STRB_W; b++) begin
        if (!expect_wr[cycle].mask[b] && phy_wr_data[b*8+:8] !== expect_wr[cycle].data[b*8+:8]) begin
          fail($sformatf(
               "write byte %0d is %h, expected %h",
               b,
               phy_wr_data[b*8+:8],
               expect_wr[cycle].data[b*8+:8]
               ));
        end
      end
      expect_wr.delete(cycle);
    end else begin
      check(!phy_wr_valid, "unexpected write beat");
    end

    // Completions
    if (wr_done_valid) begin
      int s = wr_done_slot;
      check(slot_state[s] == SLOT_ISSUED, $sformatf("wr_done for slot %0d not issued", s));
      check(
          cycle >= slot_issue_cycle[s] + slot_wl[s] + 1 &&
                  cycle <= slot_issue_cycle[s] + slot_wl[s] + 4,
          $sformatf("wr_done of slot %0d at WR + %0d", s, cycle - slot_issue_cycle[s]));
      slot_state[s] = SLOT_FREE;
    end
    if (merge_done_valid) begin
      int s = merge_done_slot;
      check(slot_merges[s] > 0, $sformatf("merge_done for slot %0d without a merge", s));
      if (slot_merges[s] > 0) slot_merges[s]--;
      // Merge-pending clears now, the entry is ready next cycle
      if (slot_merges[s] == 0) begin
        slot_issue_ok[s] = cycle + 3;
        slot_fwd_ok[s]   = cycle + 2;
      end
    end
    if (fwd_done_valid) begin
      if (fwd_done_queue.size() == 0) begin
        fail("fwd_done before both beats returned");
      end else begin
        fwd_t f = fwd_done_queue.pop_front();
        check(fwd_done_slot == f.slot && fwd_done_entry == f.entry, $sformatf(
              "fwd_done slot %0d entry %0d, expected %0d %0d",
              fwd_done_slot,
              fwd_done_entry,
              f.slot,
              f.entry
              ));
        slot_forwards[f.slot]--;
        entry_busy[f.entry] = 1'b0;
      end
    end

    // Returns: PHY data two cycles after its beat, else a forwarded beat
    if (expect_phy_ret.exists(cycle) && !expect_phy_ret[cycle].mrr) begin
      ret_expect_t e = expect_phy_ret[cycle];
      check(
          ret_valid && ret_beat == e.second && {ret_port, ret_tag} == e.ctag &&
                  ret_resp == `KMC_RESP_OKAY && ret_data == e.data,
          $sformatf("read return ctag %h beat %0d wrong", e.ctag, e.second));
      check(!mrr_valid, "MRR result on a read beat");
    end else begin
      if (expect_phy_ret.exists(cycle) && !expect_phy_ret[cycle].second) begin
        ret_expect_t e = expect_phy_ret[cycle];
        check(mrr_valid && mrr_ctag == e.ctag && mrr_data == e.data[`KMC_MRD_W-1:0], $sformatf(
              "MRR result for ctag %h wrong", e.ctag));
      end else begin
        check(!mrr_valid, "unexpected MRR result");
      end
      if (ret_valid) begin
        if (fwd_queue.size() == 0) begin
          fail("return beat with nothing expected");
        end else begin
          fwd_t f = fwd_queue[0];
          check(
              ret_beat == fwd_second && {ret_port, ret_tag} == f.ctag &&
                          ret_resp == `KMC_RESP_OKAY && ret_data == f.data[fwd_second*BEAT_W+:BEAT_W],
              $sformatf("forwarded beat %0d of slot %0d wrong", fwd_second, f.slot));
          if (fwd_second) begin
            fwd_done_queue.push_back(fwd_queue.pop_front());
          end
          fwd_second = !fwd_second;
        end
      end
    end
    expect_phy_ret.delete(cycle);
  endtask

  // =====================================================================
  // STIMULUS FOR CYCLE c + 1
  // =====================================================================

  task automatic drive_idle();
    wd_valid <= 1'b0;
    wbuf_valid <= 1'b0;
    wd_data <= 'x;
    wd_strb <= 'x;
    wbuf_slot <= 'x;
    wbuf_merge <= 1'b0;
    wbuf_lost <= 1'b0;
    wr_issue_valid <= 1'b0;
    wr_issue_slot <= 'x;
    rd_issue_valid <= 1'b0;
    rd_issue_mrr <= 1'b0;
    rd_issue_ctag <= 'x;
    fwd_valid <= 1'b0;
    fwd_slot <= 'x;
    fwd_entry <= 'x;
    fwd_ctag <= 'x;
    phy_rd_valid <= 1'b0;
    phy_rd_data <= 'x;
  endtask

  function automatic int pick_slot(slot_state_t state, bit need_full, bit for_issue, longint next);
    int candidates[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] != state) continue;
      if (pair_second && pair_slot == s) continue;
      if (need_full && slot_mask[s] != '1) continue;
      if (for_issue && (slot_merges[s] != 0 || slot_forwards[s] != 0 || next < slot_issue_ok[s]))
        continue;
      if (need_full && (slot_merges[s] != 0 || next < slot_fwd_ok[s])) continue;
      candidates.push_back(s);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic drive(longint next);
    int saved_write_rate = write_rate;
    int saved_read_rate = read_rate;
    drive_idle();

    // Traffic in the first cycle after a reset
    if (first_after_reset && traffic_on) begin
      write_rate = 100;
      read_rate  = 100;
    end

    // Write beats: the second beat of a pair, or a new line or merge
    if (pair_second) begin
      wd_valid <= 1'b1;
      wbuf_valid <= 1'b1;
      wbuf_slot <= pair_slot;
      wbuf_merge <= pair_merge;
      wbuf_lost <= pair_lost;
      wd_data <= pair_data[BEAT_W+:BEAT_W];
      wd_strb <= pair_strb[`KMC_STRB_W+:`KMC_STRB_W];
      pair_second = 1'b0;
    end else if (traffic_on && next >= write_next_ok && $urandom_range(99) < write_rate) begin
      int s;
      int target = -1;
      // Nothing is queued for a merge right after a reset
      bit merge = $urandom_range(99) < merge_rate && !first_after_reset;
      s = merge ? pick_slot(SLOT_QUEUED, 1'b0, 1'b0, next) : pick_slot(SLOT_FREE, 1'b0, 1'b0, next);
      // A merge that loses its race names its target with the first beat
      // only. The line takes a free slot named with the second beat.
      if (merge && s >= 0 && slot_forwards[s] != 0) s = -1;
      if (merge && s >= 0 && $urandom_range(99) < lost_rate) begin
        target = s;
        merge = 1'b0;
        s = pick_slot(SLOT_FREE, 1'b0, 1'b0, next);
      end
      if (s >= 0) begin
        logic [LINE_W-1:0] data = random_line();
        logic [LINE_BYTES-1:0] strb;
        case ($urandom_range(
            3
        ))
          0: strb = '1;
          1: strb = {$urandom, $urandom};
          2: strb = {$urandom, $urandom} & {$urandom, $urandom};
          default: strb = merge ? {$urandom, $urandom} : '1;
        endcase
        pair_slot   = s;
        pair_merge  = merge;
        pair_lost   = target >= 0;
        pair_data   = data;
        pair_strb   = strb;
        pair_second = 1'b1;
        wd_valid <= 1'b1;
        wbuf_valid <= 1'b1;
        wbuf_slot <= pair_lost ? target : s;
        wbuf_merge <= merge | pair_lost;
        wd_data <= data[0+:BEAT_W];
        wd_strb <= strb[0+:`KMC_STRB_W];
        // The arbiter never grants writes in consecutive cycles
        write_next_ok = next + 2 + ($urandom_range(3) == 0 ? $urandom_range(4) : 0);
        if (merge) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (strb[b]) slot_data[s][b*8+:8] = data[b*8+:8];
          end
          slot_mask[s] |= strb;
          slot_merges[s]++;
          count_merges++;
        end else begin
          slot_data[s] = data;
          slot_mask[s] = strb;
          slot_state[s] = SLOT_QUEUED;
          // Entry visible in the cycle of beat 0, picked and
          // placed in the next two. After a lost merge the entry is
          // written one cycle later.
          slot_issue_ok[s] = next + (pair_lost ? 3 : 2);
          slot_fwd_ok[s] = next + (pair_lost ? 2 : 1);
          count_wr_lines++;
          if (pair_lost) count_lost++;
        end
      end
    end

    // WR on the PHY
    if (traffic_on && next >= wr_issue_last + 2 && $urandom_range(99) < issue_rate) begin
      int s = pick_slot(SLOT_QUEUED, 1'b0, 1'b1, next);
      if (s >= 0) begin
        wr_issue_valid <= 1'b1;
        wr_issue_slot  <= s;
        wr_issue_last = next;
        slot_state[s] = SLOT_ISSUED;
        slot_issue_cycle[s] = next;
        slot_wl[s] = write_latency;
        for (int h = 0; h < 2; h++) begin
          wr_beat_t w;
          w.data = slot_data[s][h*BEAT_W+:BEAT_W];
          w.mask = ~slot_mask[s][h*`KMC_STRB_W+:`KMC_STRB_W];
          expect_wr[next+write_latency+h] = w;
        end
      end
    end

    // RD or MRR on the PHY, its beats scheduled at RL
    if (traffic_on && next >= rd_issue_last + 2 && $urandom_range(99) < read_rate) begin
      read_t r;
      phy_beat_t beat;
      longint first;
      bit gaps;
      r.mrr  = $urandom_range(4) == 0;
      r.ctag = $urandom;
      read_queue.push_back(r);
      rd_issue_valid <= 1'b1;
      rd_issue_mrr   <= r.mrr;
      rd_issue_ctag  <= r.ctag;
      rd_issue_last = next;
      // PHY gaps only while it is not behind, so reads in flight stay bounded
      gaps = phy_queue.size() < 4 && $urandom_range(99) < phy_gap_rate;
      first = next + rl + (gaps ? $urandom_range(3) : 0);
      if (first <= phy_last_cycle) first = phy_last_cycle + 1;
      beat.cycle = first;
      beat.data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      phy_queue.push_back(beat);
      beat.cycle = first + 1 + (gaps ? $urandom_range(2) : 0);
      beat.data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      phy_queue.push_back(beat);
      phy_last_cycle = beat.cycle;
      if (r.mrr) count_mrrs++;
      else count_reads++;
    end

    if (phy_queue.size() > 0 && phy_queue[0].cycle == next) begin
      phy_beat_t beat = phy_queue.pop_front();
      read_t r = read_queue[0];
      ret_expect_t e;
      e.mrr = r.mrr;
      e.second = read_beat == 1;
      e.ctag = r.ctag;
      e.data = beat.data;
      expect_phy_ret[next+2] = e;
      phy_rd_valid <= 1'b1;
      phy_rd_data  <= beat.data;
      if (read_beat == 1) void'(read_queue.pop_front());
      read_beat = 1 - read_beat;
    end

    // Forward from a full queued line
    if (traffic_on && $urandom_range(99) < fwd_rate) begin
      int s = pick_slot(SLOT_QUEUED, 1'b1, 1'b0, next);
      int e = -1;
      for (int k = 0; k < 8; k++) begin
        int t = $urandom_range(ENTRIES - 1);
        if (!entry_busy[t]) e = t;
      end
      if (s >= 0 && e >= 0 && !(pair_second && pair_slot == s)) begin
        fwd_t f;
        f.slot  = s;
        f.entry = e;
        f.ctag  = $urandom;
        f.data  = slot_data[s];
        fwd_queue.push_back(f);
        slot_forwards[s]++;
        entry_busy[e] = 1'b1;
        fwd_valid <= 1'b1;
        fwd_slot  <= s;
        fwd_entry <= e;
        fwd_ctag  <= f.ctag;
        count_forwards++;
      end
    end

    if (first_after_reset && traffic_on) begin
      check(wbuf_valid_next_set(), "no write in the first cycle after reset");
      write_rate = saved_write_rate;
      read_rate  = saved_read_rate;
    end
    first_after_reset = 1'b0;
  endtask

  function automatic bit wbuf_valid_next_set();
    return pair_second && rd_issue_last == cycle + 1;
  endfunction

  // =====================================================================
  // CLOCKED PROCESS
  // =====================================================================

  bit in_reset;
  int reset_cycles;
  bit first_after_reset;

  always @(posedge clk) begin
    if (!in_reset) begin
      check_outputs();
      if (dut.u_write.g_half[0].beat_wait_reg || dut.u_write.g_half[1].beat_wait_reg) count_late_merges++;
      if (dut.u_write.g_half[0].beat_wait_reg && wbuf_lost) count_lost_late++;
      if (dut.u_write.g_half[0].bypass_valid_reg || dut.u_write.g_half[1].bypass_valid_reg) count_bypass++;
      if (dut.u_read.fwd_hold_valid_reg) count_fwd_hold++;
      if (read_queue.size() > count_tagq_peak) count_tagq_peak = read_queue.size();
    end
    if (reset_cycles > 0) begin
      reset_cycles--;
      in_reset = 1'b1;
      rst_n <= 1'b0;
      drive_idle();
      clear_model();
      first_after_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      rst_n <= 1'b1;
      drive(cycle + 1);
    end
    cycle++;
  end

  // =====================================================================
  // TEST SEQUENCE
  // =====================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    traffic_on = 1'b0;
    while (!idle() || pair_second) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) begin
        fail("traffic did not drain");
        break;
      end
    end
    wait_cycles(4);
    // Retire the queued lines without issuing them
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] == SLOT_QUEUED && slot_forwards[s] == 0) slot_state[s] = SLOT_FREE;
    end
  endtask

  task automatic run_phase(int wl, int read_latency, int cycles);
    write_latency <= wl;
    rl = read_latency;
    @(posedge clk);
    traffic_on = 1'b1;
    wait_cycles(cycles);
    drain();
  endtask

  task automatic set_rates(int w, int m, int i, int r, int f, int g);
    write_rate = w;
    merge_rate = m;
    lost_rate = m / 2;
    issue_rate = i;
    read_rate = r;
    fwd_rate = f;
    phy_gap_rate = g;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    errors = 0;
    traffic_on = 1'b0;
    write_latency = WL_MIN;
    rl = 8;
    clear_model();
    for (int s = 0; s < SLOTS; s++) begin
      slot_mask[s] = '0;
      slot_data[s] = '0;
      slot_issue_ok[s] = 0;
      slot_fwd_ok[s] = 0;
    end
    set_rates(0, 0, 0, 0, 0, 0);
    in_reset = 1'b1;
    reset_cycles = 3;

    wait_cycles(6);

    // Line writes and WRs at the shortest WL
    set_rates(100, 0, 100, 0, 0, 0);
    run_phase(WL_MIN, 8, 300);

    // Merges, back to back into few slots, WRs colliding with them
    set_rates(100, 80, 60, 0, 0, 0);
    run_phase(WL_MIN, 8, 600);
    run_phase(3, 8, 600);
    run_phase(7, 8, 600);

    // Reads and MRRs at the longest RL, one every two cycles
    set_rates(0, 0, 0, 100, 0, 0);
    run_phase(WL_MIN, RL_MAX, 400);

    // Forwards competing with PHY data
    set_rates(60, 20, 30, 100, 80, 0);
    run_phase(5, 12, 1000);
    set_rates(60, 20, 30, 70, 80, 30);
    run_phase(11, 4, 1000);

    // Random mix with random WL and RL
    for (int p = 0; p < 24; p++) begin
      set_rates($urandom_range(30, 100), $urandom_range(60), $urandom_range(20, 100),
                $urandom_range(100), $urandom_range(80), $urandom_range(40));
      run_phase($urandom_range(WL_MIN, WL_MAX), $urandom_range(2, RL_MAX), $urandom_range(300, 1500
                ));
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    set_rates(100, 50, 60, 100, 60, 20);
    write_latency <= 4;
    rl = 6;
    traffic_on = 1'b1;
    wait_cycles(333);
    reset_cycles = 4;
    wait_cycles(4);
    run_phase(4, 6, 600);

    if (count_wr_lines == 0 || count_merges == 0 || count_reads == 0 || count_mrrs == 0 ||
            count_forwards == 0)
      fail("a kind of traffic never ran");
    if (count_late_merges == 0) fail("no merge read collided with a write-out");
    if (count_lost == 0 || count_lost_late == 0) fail("no lost merge, or none held by a write-out");
    if (count_bypass == 0) fail("no back-to-back merge needed the bypass");
    if (count_fwd_hold == 0) fail("no forwarded beat waited for PHY data");
    if (count_tagq_peak < 30) fail($sformatf("tag FIFO peak only %0d", count_tagq_peak));

    $display(
        "lines %0d merges %0d lost %0d (%0d held) reads %0d mrrs %0d forwards %0d late merges %0d bypass %0d held beats %0d tag peak %0d",
        count_wr_lines, count_merges, count_lost, count_lost_late, count_reads, count_mrrs, count_forwards,
        count_late_merges,
        count_bypass, count_fwd_hold, count_tagq_peak);
    $display("checks %0d errors %0d", checks, errors);
    if (errors != 0 || checks == 0)
      $fatal(1, "TEST FAILED: %0d errors, %0d checks", errors, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
