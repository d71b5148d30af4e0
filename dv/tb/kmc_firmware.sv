`include "kmc_defs.vh"

module kmc_firmware #(
    parameter int NUM_PORTS    = 4,
    parameter int NUM_CHANNELS = 2
) (
    input  logic        irq,
`include "kmc_apb_master_ports.svh"
);

  kmc_apb_driver u_apb (.*);

  // REGISTER FIELDS
  localparam bit [11:0] REG_MAP = `KMC_REG_MAP0;
  localparam bit [11:0] REG_QOS_RATE0 = 12'h064;
  localparam int CTRL_INIT_START = 0;
  localparam int CTRL_ECC_ENABLE = 1;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_INIT_BUSY = 1;
  localparam int STATUS_INIT_ERROR = 2;
  localparam int STATUS_TIMING_SEL = 4;
  localparam int IRQ_INIT_DONE = 0;
  localparam int IRQ_TRAIN_TIMEOUT = 1;
  localparam int IRQ_ECC_UNCORRECTED = 3;
  localparam int IRQ_ECC_CORRECTED = 2;
  localparam int IRQ_SWITCH_DONE = 4;
  localparam int IRQ_SWITCH_ERROR = 5;
  localparam int IRQ_REF_OVERRUN = 6;
  localparam int STATUS_SWITCH_BUSY = 8;
  localparam int STATUS_SWITCH_ERROR = 9;
  localparam int SWITCH_STATUS_BUSY = 0;
  localparam int SWITCH_STATUS_ERROR = 1;
  localparam int SWITCH_STATUS_COST = 16;
  localparam int ERR_INFO_VALID = 31;
  localparam int ERR_INFO_OVERFLOW = 30;
  localparam int ERR_INFO_KIND = 8;
  localparam int ERR_INFO_WORD = 4;
  localparam int ERR_INFO_CHANNEL = 0;
  localparam bit [11:0] REG_REF_ERR = 12'h0B4;
  localparam int REF_ERR_VALID = 31;
  localparam int REF_ERR_OVERFLOW = 30;
  localparam int REF_ERR_RANK = 4;
  localparam int REF_ERR_CHANNEL = 0;

  // COUNTER BLOCK, INDEX n AT REG_CNT_BLOCK + 4n
  localparam bit [11:0] REG_CNT_BLOCK = 12'h400;
  localparam int CNT_RD = 0;
  localparam int CNT_WR = 1;
  localparam int CNT_REF = 2;
  localparam int CNT_ECC_CORR = 3;
  localparam int CNT_ECC_UNCORR = 4;
  localparam int CNT_DECERR = 5;
  localparam int CNT_REFAB = 6;
  localparam int CNT_REFPB = 7;
  localparam int CNT_REFP2B = 8;
  localparam int CNT_REF_POSTPONED = 9;
  localparam int CNT_REF_PULLIN = 10;
  localparam int CNT_PDE = 11;
  localparam int CNT_SRE = 12;
  localparam int CNT_SWITCH_DONE = 13;
  localparam int CNT_SWITCH_REFUSED = 14;
  localparam int CNT_TRAIN_TIMEOUT = 15;
  localparam int CNT_ECC_POISON = 16;
  localparam int CNT_SCRUB_CORR = 17;
  localparam int CNT_SCRUB_DROP = 18;
  localparam int CNT_REF_OVERRUN = 19;
  localparam int CNT_PORT_RD = 24;  // plus 2 x port
  localparam int CNT_PORT_WR = 25;
  localparam bit [11:0] REG_ECC_SCRUB0 = 12'h0AC;
  localparam bit [11:0] REG_ECC_SCRUB1 = 12'h0B0;

  localparam int UC_INIT = 0;
  localparam int UC_SWITCH_PRE = 16;
  localparam int UC_SWITCH_POST = 24;
  localparam int UC_TRAINING = 32;
  localparam int MRW_ENTRIES = 8;
  localparam int MRW_SKIPPED = 5;  // entry left without its valid bit
  localparam int INIT_TRAIN_STEP = 1;

  typedef struct {
    int rcd, rppb, rpab, ras, rc, rrd, faw, rtp;
    int ccd_s, ccd_l, wtr_s, wtr_l, wr, rtw, ccd_r, mrd;
    int mrw, mrr, xp, cke, rfcab, rfcpb, xsr, sr;
    int pbr2pbr, pbr2act, wl, rl, refi, refipb, refip2b, gran, point;
  } timing_t;

  // SETTINGS
  timing_t   timing[2];
  bit [31:0] map_word[8];
  bit [31:0] qos_ctrl[4];
  bit [31:0] qos_rate[4];
  bit [31:0] sched0;
  bit [31:0] sched1;
  bit [31:0] ref0;
  bit [31:0] ref1;
  bit [31:0] pwr0;
  bit [31:0] pwr1;
  bit [31:0] pwr0_active;
  bit [31:0] pwr1_active;
  bit [31:0] ecc_ctrl;
  bit [31:0] ucode[64];
  bit [31:0] mrw_table[2][32];
  bit [31:0] uc_entry;
  bit [31:0] train_timeout;
  bit        ecc_enable;
  int        init_wait;
  bit        allow_refresh_overload;  // a test that means to overrun refresh

  // PROGRESS SEEN BY THE TESTBENCH
  bit        init_started;
  bit        init_done;
  longint    init_cycles;
  int        errors;

  // TIMING SETS
  function automatic timing_t fast_point();
    timing_t t;
    t.rcd = 21;
    t.rppb = 21;
    t.rpab = 24;
    t.ras = 49;
    t.rc = 70;
    t.rrd = 6;
    t.faw = 23;
    t.rtp = 9;
    t.ccd_s = 4;
    t.ccd_l = 8;
    t.wtr_s = 8;
    t.wtr_l = 14;
    t.wr = 36;
    t.rtw = 18;
    t.ccd_r = 8;
    t.mrd = 16;
    t.mrw = 12;
    t.mrr = 8;
    t.xp = 9;
    t.cke = 5;
    t.rfcab = 322;
    t.rfcpb = 161;
    t.xsr = 330;
    t.sr = 17;
    t.pbr2pbr = 104;
    t.pbr2act = 9;
    // WL and RL count controller cycles, not ticks. 6 and 12 cycles of
    // 1.739 ns are 10.4 ns and 20.9 ns, the usual LPDDR5X write and read
    // latency from command to data.
    t.wl = 6;
    t.rl = 12;
    t.refi = 4492;
    t.refipb = 561;
    t.refip2b = 1123;
    t.gran = `KMC_REFGRAN_PB;
    t.point = 0;
    return t;
  endfunction

  // 4266 MT/s, tick 1.875 ns. Minimum times are rounded up to whole ticks and refresh intervals
  // down, so the set is never looser than the device in nanoseconds.
  function automatic timing_t slow_point();
    timing_t t;
    t.rcd = 10;
    t.rppb = 10;
    t.rpab = 12;
    t.ras = 23;
    t.rc = 33;
    t.rrd = 4;
    t.faw = 11;
    t.rtp = 4;
    t.ccd_s = 4;
    t.ccd_l = 4;
    t.wtr_s = 4;
    t.wtr_l = 7;
    t.wr = 19;
    t.rtw = 12;
    t.ccd_r = 6;
    t.mrd = 8;
    t.mrw = 6;
    t.mrr = 6;
    t.xp = 5;
    t.cke = 3;
    t.rfcab = 150;
    t.rfcpb = 75;
    t.xsr = 154;
    t.sr = 8;
    t.pbr2pbr = 48;
    t.pbr2act = 4;
    t.wl = 4;
    t.rl = 7;
    t.refi = 2083;
    t.refipb = 260;
    t.refip2b = 520;
    t.gran = `KMC_REFGRAN_PB;
    t.point = 1;
    return t;
  endfunction

  // Controller clock period of each operating point (575 MHz and 266.7 MHz)
  function automatic int period_ps(int point);
    return point == 1 ? 3750 : 1739;
  endfunction

  // Refresh intervals cut as far as the refresh rule allows at the fast
  // point, so refresh limits are reached in a short run
  function automatic void short_refresh(int set);
    timing[set].refi = 2246;
    timing[set].refipb = 480;
    timing[set].refip2b = 561;
  endfunction

  // REFRESH RULE
  // At the 4x rate each interval must hold the service time of one
  // refresh plus 16 ticks: the larger of the spacing between refreshes of
  // a rank and the close of an open target (tRAS, tWR or tRTP, then tRP).
  function automatic int refresh_service(int set);
    timing_t t;
    int close;
    int spacing;
    t = timing[set];
    close = t.ras;
    if (t.wr > close) close = t.wr;
    if (t.rtp > close) close = t.rtp;
    close += t.gran == `KMC_REFGRAN_AB ? t.rpab : t.rppb;
    spacing = t.gran == `KMC_REFGRAN_AB ? t.rfcab : t.pbr2pbr;
    return (spacing > close ? spacing : close) + 16;
  endfunction

  function automatic int refresh_interval(int set);
    timing_t t;
    t = timing[set];
    return t.gran == `KMC_REFGRAN_AB ? t.refi : t.gran == `KMC_REFGRAN_PB ? t.refipb : t.refip2b;
  endfunction

  function automatic bit refresh_legal(int set);
    return refresh_interval(set) >= 4 * refresh_service(set);
  endfunction

  // A set that breaks the rule is never programmed, unless the test
  // allows it to provoke refresh overruns.
  function automatic void check_refresh_rule(int set);
    if (refresh_legal(set)) return;
    if (allow_refresh_overload) begin
      $display("[%0t] FW NOTE timing set %0d breaks the refresh rule (interval %0d, 4 x %0d needed), allowed by the test",
               $time, set, refresh_interval(set), refresh_service(set));
      return;
    end
    $fatal(1, "TEST FAILED: firmware refuses timing set %0d: refresh interval %0d ticks, at least 4 x %0d needed",
           set, refresh_interval(set), refresh_service(set));
  endfunction

  function automatic bit [511:0] image(int set);
    bit [511:0] v;
    timing_t t;
    t = timing[set];
    v = '0;
    v[`KMC_T_RCD] = 8'(t.rcd);
    v[`KMC_T_RPPB] = 8'(t.rppb);
    v[`KMC_T_RPAB] = 8'(t.rpab);
    v[`KMC_T_RAS] = 8'(t.ras);
    v[`KMC_T_RC] = 8'(t.rc);
    v[`KMC_T_RRD] = 8'(t.rrd);
    v[`KMC_T_FAW] = 8'(t.faw);
    v[`KMC_T_RTP] = 8'(t.rtp);
    v[`KMC_T_CCDS] = 8'(t.ccd_s);
    v[`KMC_T_CCDL] = 8'(t.ccd_l);
    v[`KMC_T_WTRS] = 8'(t.wtr_s);
    v[`KMC_T_WTRL] = 8'(t.wtr_l);
    v[`KMC_T_WR] = 8'(t.wr);
    v[`KMC_T_RTW] = 8'(t.rtw);
    v[`KMC_T_CCDR] = 8'(t.ccd_r);
    v[`KMC_T_MRD] = 8'(t.mrd);
    v[`KMC_T_MRW] = 8'(t.mrw);
    v[`KMC_T_MRR] = 8'(t.mrr);
    v[`KMC_T_XP] = 8'(t.xp);
    v[`KMC_T_CKE] = 8'(t.cke);
    v[`KMC_T_RFCAB] = 12'(t.rfcab);
    v[`KMC_T_RFCPB] = 12'(t.rfcpb);
    v[`KMC_T_XSR] = 12'(t.xsr);
    v[`KMC_T_SR] = 12'(t.sr);
    v[`KMC_T_PBR2PBR] = 8'(t.pbr2pbr);
    v[`KMC_T_PBR2ACT] = 8'(t.pbr2act);
    v[`KMC_T_WL] = 8'(t.wl);
    v[`KMC_T_RL] = 8'(t.rl);
    v[`KMC_T_REFI] = 16'(t.refi);
    v[`KMC_T_REFIPB] = 16'(t.refipb);
    v[`KMC_T_REFIP2B] = 16'(t.refip2b);
    v[`KMC_T_REFGRAN] = 2'(t.gran);
    v[`KMC_T_POINT] = 2'(t.point);
    return v;
  endfunction

  // ADDRESS MAP
  // Channel interleaves lines, then the line column, bank group, bank, rank
  // and row from low to high. Bank and channel bits are hashed with row bits
  // only, which keeps the map bijective.
  function automatic void default_map();
    int pos;
    int row_pos;
    int row_bits;
    pos = 6;
    if (NUM_CHANNELS > 1) begin
      map_word[0][5:0] = 6'(pos);
      pos++;
    end else begin
      map_word[0][5:0] = 6'd39;
    end
    map_word[1][29:24] = 6'(pos);
    pos += 5;
    map_word[0][21:16] = 6'(pos);
    map_word[0][29:24] = 6'(pos + 1);
    map_word[1][5:0] = 6'(pos + 2);
    map_word[1][13:8] = 6'(pos + 3);
    map_word[0][13:8] = 6'(pos + 4);
    row_pos = pos + 5;
    row_bits = 16;
    map_word[1][21:16] = 6'(row_pos);
    map_word[2] = '0;
    map_word[2][4:0] = 5'(row_bits);
    map_word[2][13:8] = 6'(row_pos + row_bits);
    map_word[3] = NUM_CHANNELS > 1 ? row_hash(row_pos, 'h0F) : 32'h0;
    map_word[4] = row_hash(row_pos, 'h11);
    map_word[5] = row_hash(row_pos, 'h22);
    map_word[6] = row_hash(row_pos, 'h44);
    map_word[7] = row_hash(row_pos, 'h88);
  endfunction

  function automatic bit [31:0] row_hash(int row_pos, bit [15:0] row_mask);
    return 32'(row_mask) << (row_pos - 8);
  endfunction

  function automatic bit [255:0] map_image();
    bit [255:0] v;
    /* verilator unroll_disable */
    for (int i = 0; i < 8; i++) v[32*i+:32] = map_word[i];
    return v;
  endfunction

  function automatic int cap_log2();
    return int'(map_word[2][13:8]);
  endfunction

  function automatic void set_cap_log2(int cap);
    map_word[2][13:8] = 6'(cap);
  endfunction

  // MICROCODE
  function automatic bit [31:0] uc(bit [3:0] op, bit [27:0] operand);
    return {op, operand};
  endfunction

  function automatic bit [31:0] uc_wait(int cycles);
    return uc(`KMC_UC_OP_WAIT, 28'(cycles));
  endfunction

  function automatic bit [31:0] uc_mrwtbl(int first, int count);
    return uc(`KMC_UC_OP_MRWTBL, 28'((count << 8) | first));
  endfunction

  function automatic bit [31:0] uc_rank_op(bit [3:0] op, bit [1:0] ranks, int addr, int data);
    return uc(op, 28'((int'(ranks) << 24) | (addr << 8) | data));
  endfunction

  function automatic void default_microcode();
    foreach (ucode[i]) ucode[i] = uc(`KMC_UC_OP_END, 28'h0);
    ucode[UC_INIT+0] = uc(`KMC_UC_OP_WAITPHY, 28'h0);
    ucode[UC_INIT+1] = uc(`KMC_UC_OP_RESET, 28'h1);
    ucode[UC_INIT+2] = uc_wait(init_wait);
    ucode[UC_INIT+3] = uc_mrwtbl(0, MRW_ENTRIES);
    ucode[UC_INIT+4] = uc_rank_op(`KMC_UC_OP_MRR, 2'b11, 4, 0);
    ucode[UC_INIT+5] = uc(`KMC_UC_OP_TRAIN, 28'(INIT_TRAIN_STEP));
    ucode[UC_INIT+6] = uc(`KMC_UC_OP_WAITPHY, 28'h0);
    ucode[UC_INIT+7] = uc(`KMC_UC_OP_END, 28'h0);
    ucode[UC_SWITCH_PRE+0] = uc_mrwtbl(0, MRW_ENTRIES);
    ucode[UC_SWITCH_PRE+1] = uc(`KMC_UC_OP_END, 28'h0);
    ucode[UC_SWITCH_POST+0] = uc(`KMC_UC_OP_TRAIN, 28'h2);
    ucode[UC_SWITCH_POST+1] = uc(`KMC_UC_OP_END, 28'h0);
    ucode[UC_TRAINING+0] = uc(`KMC_UC_OP_TRAIN, 28'h3);
    ucode[UC_TRAINING+1] = uc(`KMC_UC_OP_END, 28'h0);
    uc_entry = 32'((UC_TRAINING << 24) | (UC_SWITCH_POST << 16) | (UC_SWITCH_PRE << 8) | UC_INIT);
  endfunction

  function automatic void default_mrw_tables();
    bit [7:0] addr[MRW_ENTRIES] = '{8'd1, 8'd2, 8'd3, 8'd10, 8'd11, 8'd12, 8'd13, 8'd14};
    bit [7:0] data[2][MRW_ENTRIES] = '{
        '{8'h34, 8'h3F, 8'h31, 8'h40, 8'h44, 8'h4D, 8'h08, 8'h4D},
        '{8'h14, 8'h1B, 8'h31, 8'h40, 8'h33, 8'h4D, 8'h08, 8'h4D}
    };
    foreach (mrw_table[p, i]) mrw_table[p][i] = '0;
    /* verilator unroll_disable */
    for (int p = 0; p < 2; p++)
      for (int i = 0; i < MRW_ENTRIES; i++)
        mrw_table[p][i] = {i != MRW_SKIPPED, 5'b0, 2'b11, 8'h0, addr[i], data[p][i]};
  endfunction

  // DEFAULTS
  function automatic void defaults(bit with_ecc);
    timing[0] = fast_point();
    timing[1] = slow_point();
    default_map();
    /* verilator unroll_disable */
    for (int p = 0; p < 4; p++) begin
      qos_ctrl[p] = qos_word(12, 4, 64, `KMC_QOS_MODE_OFF, 1'b1);
      qos_rate[p] = rate_word(512, 64);
    end
    sched0 = sched_word(20, 8, 0);
    sched1 = {16'd800, 16'd400};
    ref0 = ref_word(1'b1, 8, 8, 1'b1);
    ref1 = 32'd8000;
    pwr0 = '0;
    pwr1 = '0;
    ecc_ctrl = '0;
    init_wait = 64;
    default_microcode();
    default_mrw_tables();
    train_timeout = 32'd20000;
    ecc_enable = with_ecc;
    allow_refresh_overload = 1'b0;
  endfunction

  function automatic bit [31:0] qos_word(int hi_min, int mid_min, int age_limit, bit [1:0] mode,
                                         bit urgent_en);
    return 32'((int'(urgent_en) << 20) | (int'(mode) << 16) | (age_limit << 8) | (mid_min << 4) |
               hi_min);
  endfunction

  function automatic bit [31:0] rate_word(int rate, int burst);
    return 32'((burst << 16) | rate);
  endfunction

  function automatic bit [31:0] sched_word(int wm_high, int wm_low, int idle_close);
    return 32'((idle_close << 16) | (wm_low << 8) | wm_high);
  endfunction

  function automatic bit [31:0] ref_word(bit enable, int postpone, int pullin, bit mr4_enable);
    return 32'((int'(mr4_enable) << 12) | (pullin << 8) | (postpone << 4) | int'(enable));
  endfunction

  // REGISTER ACCESS
  task automatic write_reg(bit [11:0] addr, bit [31:0] data);
    bit error;
    u_apb.write(addr, data, error);
    if (error) begin
      errors++;
      $display("[%0t] FW ERROR write 0x%08x to 0x%03x ended with PSLVERR", $time, data, addr);
    end
  endtask

  task automatic write_refused(bit [11:0] addr, bit [31:0] data);
    bit error;
    u_apb.write(addr, data, error);
    if (!error) begin
      errors++;
      $display("[%0t] FW ERROR write 0x%08x to 0x%03x was accepted, PSLVERR expected", $time,
               data, addr);
    end
  endtask

  task automatic read_reg(bit [11:0] addr, output bit [31:0] data);
    bit error;
    u_apb.read(addr, data, error);
    if (error) begin
      errors++;
      $display("[%0t] FW ERROR read of 0x%03x ended with PSLVERR", $time, addr);
    end
  endtask

  task automatic check_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    read_reg(addr, data);
    if ((data & mask) != (expected & mask)) begin
      errors++;
      $display("[%0t] FW ERROR register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)",
               $time, addr, data, expected, mask);
    end
  endtask

  task automatic commit();
    write_reg(`KMC_REG_COMMIT, 32'h1);
    pwr0_active = pwr0;
    pwr1_active = pwr1;
  endtask

  // PROGRAMMING
  // Register images are gathered in lists first and written by one loop,
  // which keeps the simulator from expanding every access in place.
  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit        check;
  } reg_access_t;

  function automatic void add(ref reg_access_t list[$], input bit [11:0] addr,
                              input bit [31:0] data, input bit check = 1'b1);
    reg_access_t entry;
    entry.addr = addr;
    entry.data = data;
    entry.check = check;
    list.push_back(entry);
  endfunction

  function automatic void add_timing(ref reg_access_t list[$], input int set);
    bit [511:0] v;
    v = image(set);
    /* verilator unroll_disable */
    for (int w = 0; w < 11; w++) add(list, (set == 0 ? `KMC_REG_TSET0 : `KMC_REG_TSET1) + 12'(4 * w), v[32*w+:32]);
  endfunction

  function automatic void add_settings(ref reg_access_t list[$]);
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) begin
      add(list, `KMC_REG_QOS0 + 12'(8 * p), qos_ctrl[p]);
      add(list, REG_QOS_RATE0 + 12'(8 * p), qos_rate[p]);
    end
    add(list, `KMC_REG_SCHED0, sched0);
    add(list, `KMC_REG_SCHED1, sched1);
    add(list, `KMC_REG_REF0, ref0 & ~32'((1 << `KMC_REF_ENABLE) | (1 << `KMC_REF_MR4_EN)));
    add(list, `KMC_REG_REF1, ref1);
    add(list, `KMC_REG_PWR0, pwr0);
    add(list, `KMC_REG_PWR1, pwr1);
    add(list, `KMC_REG_ECC_CTRL, ecc_ctrl);
  endfunction

  function automatic void add_microcode(ref reg_access_t list[$]);
    /* verilator unroll_disable */
    for (int i = 0; i < 64; i++) add(list, `KMC_REG_UCODE + 12'(4 * i), ucode[i]);
    /* verilator unroll_disable */
    for (int p = 0; p < 2; p++)
      for (int i = 0; i < 32; i++)
        add(list, (p == 0 ? `KMC_REG_MRWTBL0 : `KMC_REG_MRWTBL1) + 12'(4 * i), mrw_table[p][i]);
    add(list, `KMC_REG_UC_ENTRY, uc_entry);
    add(list, `KMC_REG_TRAIN_TIMEOUT, train_timeout);
  endfunction

  task automatic write_list(reg_access_t list[$]);
    foreach (list[i]) write_reg(list[i].addr, list[i].data);
  endtask

  task automatic check_list(reg_access_t list[$]);
    foreach (list[i]) if (list[i].check) check_reg(list[i].addr, list[i].data);
  endtask

  task automatic configure();
    reg_access_t list[$];
    check_refresh_rule(0);
    check_refresh_rule(1);
    check_reg(`KMC_REG_ID, `KMC_ID_VALUE);
    check_reg(`KMC_REG_STATUS, 32'h0, 32'h7);
    add_timing(list, 0);
    add_timing(list, 1);
    /* verilator unroll_disable */
    for (int i = 0; i < 8; i++) add(list, REG_MAP + 12'(4 * i), map_word[i]);
    add_settings(list);
    add_microcode(list);
    add(list, `KMC_REG_IRQ_ENABLE, 32'((1 << IRQ_INIT_DONE) | (1 << IRQ_TRAIN_TIMEOUT)));
    add(list, `KMC_REG_CTRL, 32'(int'(ecc_enable) << CTRL_ECC_ENABLE));
    write_list(list);
    check_list(list);
    commit();
  endtask

  // Start the init routine and wait for its interrupt, then confirm it in STATUS.
  task automatic run_init(int timeout = 200000);
    bit [31:0] status;
    longint start;
    int waited;
    write_reg(`KMC_REG_CTRL, 32'((int'(ecc_enable) << CTRL_ECC_ENABLE) | (1 << CTRL_INIT_START)));
    init_started = 1'b1;
    start = kmc_axi_pkg::cycle;
    waited = 0;
    while (irq !== 1'b1 && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (irq !== 1'b1) $fatal(1, "TEST FAILED: no init_done interrupt within %0d cycles", timeout);
    @(posedge clk);
    read_reg(`KMC_REG_STATUS, status);
    if (!status[STATUS_INIT_DONE] || status[STATUS_INIT_ERROR] || status[STATUS_TIMING_SEL]) begin
      errors++;
      $display("[%0t] FW ERROR STATUS 0x%08x after init", $time, status);
    end
    check_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_INIT_DONE), 32'(1 << IRQ_INIT_DONE));
    write_reg(`KMC_REG_IRQ_STATUS, 32'(1 << IRQ_INIT_DONE));
    @(posedge clk);
    if (irq !== 1'b0) begin
      errors++;
      $display("[%0t] FW ERROR irq still high after IRQ_STATUS.init_done was cleared", $time);
    end
    init_done = 1'b1;
    init_cycles = kmc_axi_pkg::cycle - start;
    $display("[%0t] FW init done in %0d cycles", $time, init_cycles);
  endtask

  // Refresh and MR4 polling are enabled only once the DRAM is out of reset
  // and initialized, because the controller starts both at COMMIT.
  task automatic bring_up();
    configure();
    run_init();
    write_reg(`KMC_REG_REF0, ref0);
    commit();
  endtask

  // Live changes go to the shadows and take effect together at COMMIT.
  task automatic set_refresh(bit enable, int postpone, int pullin, bit mr4_enable,
                             int poll_interval, bit apply = 1'b1);
    ref0 = ref_word(enable, postpone, pullin, mr4_enable);
    ref1 = 32'(poll_interval);
    write_reg(`KMC_REG_REF0, ref0);
    write_reg(`KMC_REG_REF1, ref1);
    if (apply) commit();
  endtask

  task automatic set_sched(int wm_high, int wm_low, int idle_close, int rd_cap, int wr_cap,
                           bit apply = 1'b1);
    sched0 = sched_word(wm_high, wm_low, idle_close);
    sched1 = 32'((wr_cap << 16) | rd_cap);
    write_reg(`KMC_REG_SCHED0, sched0);
    write_reg(`KMC_REG_SCHED1, sched1);
    if (apply) commit();
  endtask

  task automatic set_qos(int port, bit [31:0] ctrl, bit [31:0] rate, bit apply = 1'b1);
    qos_ctrl[port] = ctrl;
    qos_rate[port] = rate;
    write_reg(`KMC_REG_QOS0 + 12'(8 * port), ctrl);
    write_reg(REG_QOS_RATE0 + 12'(8 * port), rate);
    if (apply) commit();
  endtask

  // POWER AND FREQUENCY SWITCH
  task automatic set_power(int pd_idle, int sr_idle, bit pd_enable, bit sr_enable,
                           bit sw_sr_request, bit apply = 1'b1);
    pwr0 = 32'((sr_idle << 16) | pd_idle);
    pwr1 = 32'((int'(sw_sr_request) << 2) | (int'(sr_enable) << 1) | int'(pd_enable));
    write_reg(`KMC_REG_PWR0, pwr0);
    write_reg(`KMC_REG_PWR1, pwr1);
    if (apply) commit();
  endtask

  // The inactive set is the only one writable after initialization.
  task automatic load_timing(int set);
    reg_access_t list[$];
    check_refresh_rule(set);
    add_timing(list, set);
    write_list(list);
    check_list(list);
  endtask

  task automatic start_switch();
    write_reg(`KMC_REG_SWITCH_CTRL, 32'h1);
  endtask

  task automatic switch_status(output bit busy, output bit error, output int cost);
    bit [31:0] value;
    read_reg(`KMC_REG_SWITCH_STATUS, value);
    busy = value[0];
    error = value[1];
    cost = int'(value[31:16]);
  endtask

  // Scrub rate and row range are shadowed like the other live settings.
  task automatic set_scrub(bit enable, int interval, int first_row, int last_row, bit apply = 1'b1);
    ecc_ctrl = 32'((interval << 8) | int'(enable));
    write_reg(`KMC_REG_ECC_CTRL, ecc_ctrl);
    write_reg(REG_ECC_SCRUB0, 32'(first_row));
    write_reg(REG_ECC_SCRUB1, 32'(last_row));
    if (apply) commit();
  endtask

  task automatic forget();
    init_started = 1'b0;
    init_done = 1'b0;
    pwr0_active = '0;
    pwr1_active = '0;
  endtask

  initial begin
    init_started = 1'b0;
    init_done = 1'b0;
    errors = 0;
    defaults(1'b0);
  end

endmodule
