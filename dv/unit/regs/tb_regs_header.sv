`include "kmc_defs.vh"

module tb_regs_header;

  import "DPI-C" function int regs_header_value(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int regs_header_shift_errors();
  import "DPI-C" function int regs_header_fields();

  // FIRMWARE REGISTER MAP
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  wire         psel;
  wire         penable;
  wire         pwrite;
  wire  [11:0] paddr;
  wire  [31:0] pwdata;
  wire  [ 3:0] pstrb;
  wire  [ 2:0] pprot;

  kmc_firmware #(
      .NUM_PORTS   (4),
      .NUM_CHANNELS(2)
  ) u_fw (
      .prdata (32'h0),
      .pready (1'b0),
      .pslverr(1'b0),
      .irq    (1'b0),
      .*
  );

  // The transaction model linked in for the firmware asks the PHY model for
  // unwritten data. No memory is read here, so a call is an error.
  export "DPI-C" function tb_unwritten_word;
  function automatic int tb_unwritten_word(int rank, int bank, int row, int lcol, int word);
    $fatal(1, "TEST FAILED: unexpected memory read %0d %0d %0d %0d %0d", rank, bank, row, lcol,
           word);
    return 0;
  endfunction

  // CHECKS
  int checks = 0;
  int errors = 0;

  function automatic void expect_value(input string name, input longint expected);
    int unsigned value;
    checks++;
    if (regs_header_value(name, value) == 0) begin
      errors++;
      $display("ERROR %s is not in the header table", name);
    end else if (longint'(value) != expected) begin
      errors++;
      $display("ERROR %s is 0x%08x in the header, 0x%08x expected", name, value, expected);
    end
  endfunction

  function automatic void expect_bit(input string name, input int position);
    expect_value(name, longint'(1) << position);
  endfunction

  function automatic int lowest(input bit [511:0] image);
    for (int i = 0; i < 512; i++) if (image[i]) return i;
    return -1;
  endfunction

`define MASK(NAME, RANGE, BASE) \
  begin \
    bit [511:0] image; \
    image = '0; \
    image[RANGE] = '1; \
    expect_value(NAME, longint'(32'(image >> (BASE)))); \
  end

`define BIT(NAME, POSITION, BASE) expect_bit(NAME, (POSITION) - (BASE));

`define TIMING(NAME, RANGE) \
  begin \
    bit [511:0] image; \
    int word; \
    image = '0; \
    image[RANGE] = '1; \
    word = lowest(image) / 32; \
    expect_value({"KMC_T_", NAME, "_WORD"}, word); \
    expect_value({"KMC_T_", NAME, "_MASK"}, longint'(32'(image >> (32 * word)))); \
  end

  task automatic check_offsets();
    expect_value("KMC_ID", `KMC_REG_ID);
    expect_value("KMC_CTRL", `KMC_REG_CTRL);
    expect_value("KMC_STATUS", `KMC_REG_STATUS);
    expect_value("KMC_COMMIT", `KMC_REG_COMMIT);
    expect_value("KMC_IRQ_STATUS", `KMC_REG_IRQ_STATUS);
    expect_value("KMC_IRQ_ENABLE", `KMC_REG_IRQ_ENABLE);
    expect_value("KMC_MRR_RESULT", `KMC_REG_MRR_RESULT);
    expect_value("KMC_UC_ENTRY", `KMC_REG_UC_ENTRY);
    expect_value("KMC_TRAIN_TIMEOUT", `KMC_REG_TRAIN_TIMEOUT);
    expect_value("KMC_MAP(0)", u_fw.REG_MAP);
    expect_value("KMC_MAP(7)", `KMC_REG_MAP0 + 28);
    expect_value("KMC_QOS_CTRL(0)", `KMC_REG_QOS0);
    expect_value("KMC_QOS_RATE(0)", u_fw.REG_QOS_RATE0);
    expect_value("KMC_QOS_CTRL(3)", `KMC_REG_QOS0 + 24);
    expect_value("KMC_QOS_RATE(3)", u_fw.REG_QOS_RATE0 + 24);
    expect_value("KMC_SCHED0", `KMC_REG_SCHED0);
    expect_value("KMC_SCHED1", `KMC_REG_SCHED1);
    expect_value("KMC_REF0", `KMC_REG_REF0);
    expect_value("KMC_REF1", `KMC_REG_REF1);
    expect_value("KMC_PWR0", `KMC_REG_PWR0);
    expect_value("KMC_PWR1", `KMC_REG_PWR1);
    expect_value("KMC_SWITCH_CTRL", `KMC_REG_SWITCH_CTRL);
    expect_value("KMC_SWITCH_STATUS", `KMC_REG_SWITCH_STATUS);
    expect_value("KMC_ECC_CTRL", `KMC_REG_ECC_CTRL);
    expect_value("KMC_ECC_ERR_ADDR", `KMC_REG_ECC_ERR_ADDR);
    expect_value("KMC_ECC_ERR_INFO", `KMC_REG_ECC_ERR_INFO);
    expect_value("KMC_ECC_SCRUB0", `KMC_REG_ECC_SCRUB0);
    expect_value("KMC_ECC_SCRUB1", `KMC_REG_ECC_SCRUB1);
    expect_value("KMC_REF_ERR", `KMC_REG_REF_ERR);
    expect_value("KMC_CNT_RD", `KMC_REG_CNT0 + 4 * u_fw.CNT_RD);
    expect_value("KMC_CNT_WR", `KMC_REG_CNT0 + 4 * u_fw.CNT_WR);
    expect_value("KMC_CNT_REF", `KMC_REG_CNT0 + 4 * u_fw.CNT_REF);
    expect_value("KMC_CNT_ECC_CORR", `KMC_REG_CNT0 + 4 * u_fw.CNT_ECC_CORR);
    expect_value("KMC_CNT_ECC_UNCORR", `KMC_REG_CNT0 + 4 * u_fw.CNT_ECC_UNCORR);
    expect_value("KMC_CNT_DECERR", `KMC_REG_CNT0 + 4 * u_fw.CNT_DECERR);
    expect_value("KMC_CNT(0)", u_fw.REG_CNT_BLOCK);
    expect_value("KMC_CNT(31)", u_fw.REG_CNT_BLOCK + 124);
    expect_value("KMC_TSET(0, 0)", `KMC_REG_TSET0);
    expect_value("KMC_TSET(1, 0)", `KMC_REG_TSET1);
    expect_value("KMC_TSET(1, 15)", `KMC_REG_TSET1 + 60);
    expect_value("KMC_UCODE(0)", `KMC_REG_UCODE);
    expect_value("KMC_UCODE(63)", `KMC_REG_UCODE + 252);
    expect_value("KMC_MRWTBL(0, 0)", `KMC_REG_MRWTBL0);
    expect_value("KMC_MRWTBL(1, 0)", `KMC_REG_MRWTBL1);
    expect_value("KMC_MRWTBL(1, 31)", `KMC_REG_MRWTBL1 + 124);
    expect_value("KMC_ID_VALUE", `KMC_ID_VALUE);
    expect_value("KMC_MAP_WORDS", `KMC_MAPCFG_W / 32);
    expect_value("KMC_TSET_WORDS", `KMC_TSET_WORDS);
    expect_value("KMC_UCODE_WORDS", `KMC_UC_DEPTH);
    expect_value("KMC_MRWTBL_ENTRIES", `KMC_MRWTBL_DEPTH);
  endtask

  task automatic check_control_fields();
    expect_bit("KMC_CTRL_INIT_START", u_fw.CTRL_INIT_START);
    expect_bit("KMC_CTRL_ECC_ENABLE", u_fw.CTRL_ECC_ENABLE);
    expect_bit("KMC_STATUS_INIT_DONE", u_fw.STATUS_INIT_DONE);
    expect_bit("KMC_STATUS_INIT_BUSY", u_fw.STATUS_INIT_BUSY);
    expect_bit("KMC_STATUS_INIT_ERROR", u_fw.STATUS_INIT_ERROR);
    expect_bit("KMC_STATUS_TIMING_SEL", u_fw.STATUS_TIMING_SEL);
    expect_bit("KMC_STATUS_SWITCH_BUSY", u_fw.STATUS_SWITCH_BUSY);
    expect_bit("KMC_STATUS_SWITCH_ERROR", u_fw.STATUS_SWITCH_ERROR);
    expect_bit("KMC_COMMIT_APPLY", 0);
    expect_bit("KMC_IRQ_INIT_DONE", u_fw.IRQ_INIT_DONE);
    expect_bit("KMC_IRQ_TRAIN_TIMEOUT", u_fw.IRQ_TRAIN_TIMEOUT);
    expect_bit("KMC_IRQ_ECC_CORRECTED", u_fw.IRQ_ECC_CORRECTED);
    expect_bit("KMC_IRQ_ECC_UNCORRECTED", u_fw.IRQ_ECC_UNCORRECTED);
    expect_bit("KMC_IRQ_SWITCH_DONE", u_fw.IRQ_SWITCH_DONE);
    expect_bit("KMC_IRQ_SWITCH_ERROR", u_fw.IRQ_SWITCH_ERROR);
    expect_bit("KMC_IRQ_REF_OVERRUN", u_fw.IRQ_REF_OVERRUN);
    expect_value("KMC_IRQ_ALL", 32'h7F);
    expect_bit("KMC_SWITCH_CTRL_START", 0);
    expect_bit("KMC_SWITCH_STATUS_BUSY", u_fw.SWITCH_STATUS_BUSY);
    expect_bit("KMC_SWITCH_STATUS_ERROR", u_fw.SWITCH_STATUS_ERROR);
    expect_value("KMC_SWITCH_STATUS_COST_MASK", 32'hFFFF << u_fw.SWITCH_STATUS_COST);
    expect_value("KMC_MRR_RESULT_CH0_MASK", 32'h0000_00FF);
    expect_value("KMC_MRR_RESULT_CH1_MASK", 32'h0000_FF00);
    expect_value("KMC_UC_ENTRY_INIT_MASK", 32'h0000_003F);
    expect_value("KMC_UC_ENTRY_SWITCH_PRE_MASK", 32'h0000_3F00);
    expect_value("KMC_UC_ENTRY_SWITCH_POST_MASK", 32'h003F_0000);
    expect_value("KMC_UC_ENTRY_TRAIN_MASK", 32'h3F00_0000);
    expect_value("KMC_TRAIN_TIMEOUT_CYCLES_MASK", 32'h00FF_FFFF);
  endtask

  task automatic check_settings_fields();
    // Address map
    `MASK("KMC_MAP0_CH_MASK", `KMC_MAP_CH_POS, 0)
    `MASK("KMC_MAP0_RANK_MASK", `KMC_MAP_RANK_POS, 0)
    `MASK("KMC_MAP0_BG0_MASK", `KMC_MAP_BG0_POS, 0)
    `MASK("KMC_MAP0_BG1_MASK", `KMC_MAP_BG1_POS, 0)
    `MASK("KMC_MAP1_BA0_MASK", `KMC_MAP_BA0_POS, 32)
    `MASK("KMC_MAP1_BA1_MASK", `KMC_MAP_BA1_POS, 32)
    `MASK("KMC_MAP1_ROW_MASK", `KMC_MAP_ROW_POS, 32)
    `MASK("KMC_MAP1_LCOL_MASK", `KMC_MAP_LCOL_POS, 32)
    `MASK("KMC_MAP2_ROW_BITS_MASK", `KMC_MAP_ROW_BITS, 64)
    `MASK("KMC_MAP2_CAP_LOG2_MASK", `KMC_MAP_CAP_LOG2, 64)
    expect_value("KMC_MAP_HASH_CH", lowest(512'(1) << 96) / 32);
    expect_value("KMC_MAP_HASH_BG0", 4);
    expect_value("KMC_MAP_HASH_BG1", 5);
    expect_value("KMC_MAP_HASH_BA0", 6);
    expect_value("KMC_MAP_HASH_BA1", 7);

    // QoS
    `MASK("KMC_QOS_CTRL_HI_MIN_MASK", `KMC_QOS_HI_MIN, 0)
    `MASK("KMC_QOS_CTRL_MID_MIN_MASK", `KMC_QOS_MID_MIN, 0)
    `MASK("KMC_QOS_CTRL_AGE_LIMIT_MASK", `KMC_QOS_AGE_LIMIT, 0)
    `MASK("KMC_QOS_CTRL_MODE_MASK", `KMC_QOS_MODE, 0)
    `BIT("KMC_QOS_CTRL_URGENT_EN", `KMC_QOS_URG_EN, 0)
    expect_value("KMC_QOS_MODE_OFF", `KMC_QOS_MODE_OFF);
    expect_value("KMC_QOS_MODE_DEMOTE", `KMC_QOS_MODE_DEMOTE);
    expect_value("KMC_QOS_MODE_THROTTLE", `KMC_QOS_MODE_THROTTLE);
    `MASK("KMC_QOS_RATE_RATE_MASK", `KMC_QOS_RATE, 32)
    `MASK("KMC_QOS_RATE_BURST_MASK", `KMC_QOS_BURST, 32)

    // Scheduler and refresh
    `MASK("KMC_SCHED0_WM_HIGH_MASK", `KMC_SCH_WM_HIGH, 0)
    `MASK("KMC_SCHED0_WM_LOW_MASK", `KMC_SCH_WM_LOW, 0)
    `MASK("KMC_SCHED0_IDLE_CLOSE_MASK", `KMC_SCH_IDLE_CLOSE, 0)
    `MASK("KMC_SCHED1_RD_AGE_CAP_MASK", `KMC_SCH_RD_CAP, 32)
    `MASK("KMC_SCHED1_WR_AGE_CAP_MASK", `KMC_SCH_WR_CAP, 32)
    `BIT("KMC_REF0_ENABLE", `KMC_REF_ENABLE, 0)
    `MASK("KMC_REF0_POSTPONE_MASK", `KMC_REF_POSTPONE, 0)
    `MASK("KMC_REF0_PULLIN_MASK", `KMC_REF_PULLIN, 0)
    `BIT("KMC_REF0_MR4_ENABLE", `KMC_REF_MR4_EN, 0)
    `MASK("KMC_REF1_POLL_MASK", `KMC_REF_POLL, 32)

    // Power
    `MASK("KMC_PWR0_PD_IDLE_MASK", `KMC_PWR_PD_IDLE, 0)
    `MASK("KMC_PWR0_SR_IDLE_MASK", `KMC_PWR_SR_IDLE, 0)
    `BIT("KMC_PWR1_PD_ENABLE", `KMC_PWR_PD_EN, 32)
    `BIT("KMC_PWR1_SR_ENABLE", `KMC_PWR_SR_EN, 32)
    `BIT("KMC_PWR1_SW_SR_REQUEST", `KMC_PWR_SW_SR, 32)

    // ECC settings and error log
    `BIT("KMC_ECC_CTRL_SCRUB_ENABLE", `KMC_ECC_SCRUB_EN, 0)
    `MASK("KMC_ECC_CTRL_SCRUB_INTERVAL_MASK", `KMC_ECC_SCRUB_INT, 0)
    `MASK("KMC_ECC_SCRUB0_ROW_FIRST_MASK", `KMC_ECC_ROW_FIRST, 32)
    `MASK("KMC_ECC_SCRUB1_ROW_LAST_MASK", `KMC_ECC_ROW_LAST, 64)
    `MASK("KMC_ECC_ERR_ADDR_LCOL_MASK", `KMC_ECC_LOG_LCOL, 0)
    `MASK("KMC_ECC_ERR_ADDR_ROW_MASK", `KMC_ECC_LOG_ROW, 0)
    `MASK("KMC_ECC_ERR_ADDR_BANK_MASK", `KMC_ECC_LOG_BANK, 0)
    `BIT("KMC_ECC_ERR_ADDR_RANK", `KMC_ECC_LOG_RANK, 0)
    expect_bit("KMC_ECC_ERR_INFO_VALID", u_fw.ERR_INFO_VALID);
    expect_bit("KMC_ECC_ERR_INFO_OVERFLOW", u_fw.ERR_INFO_OVERFLOW);
    expect_value("KMC_ECC_ERR_INFO_KIND_MASK", 32'h3 << u_fw.ERR_INFO_KIND);
    expect_value("KMC_ECC_ERR_INFO_WORD_MASK", 32'h7 << u_fw.ERR_INFO_WORD);
    expect_value("KMC_ECC_ERR_INFO_CHANNEL_MASK", 32'h3 << u_fw.ERR_INFO_CHANNEL);
    expect_value("KMC_ECC_KIND_READ", `KMC_ECC_KIND_READ);
    expect_value("KMC_ECC_KIND_RMW", `KMC_ECC_KIND_RMW);
    expect_value("KMC_ECC_KIND_SCRUB", `KMC_ECC_KIND_SCRUB);

    // Refresh error log
    expect_bit("KMC_REF_ERR_VALID", u_fw.REF_ERR_VALID);
    expect_bit("KMC_REF_ERR_OVERFLOW", u_fw.REF_ERR_OVERFLOW);
    expect_bit("KMC_REF_ERR_RANK", u_fw.REF_ERR_RANK);
    expect_value("KMC_REF_ERR_CHANNEL_MASK", 32'h3 << u_fw.REF_ERR_CHANNEL);
  endtask

  task automatic check_counter_index();
    expect_value("KMC_CNT_IDX_RD", u_fw.CNT_RD);
    expect_value("KMC_CNT_IDX_WR", u_fw.CNT_WR);
    expect_value("KMC_CNT_IDX_REF", u_fw.CNT_REF);
    expect_value("KMC_CNT_IDX_ECC_CORR", u_fw.CNT_ECC_CORR);
    expect_value("KMC_CNT_IDX_ECC_UNCORR", u_fw.CNT_ECC_UNCORR);
    expect_value("KMC_CNT_IDX_DECERR", u_fw.CNT_DECERR);
    expect_value("KMC_CNT_IDX_REFAB", u_fw.CNT_REFAB);
    expect_value("KMC_CNT_IDX_REFPB", u_fw.CNT_REFPB);
    expect_value("KMC_CNT_IDX_REFP2B", u_fw.CNT_REFP2B);
    expect_value("KMC_CNT_IDX_REF_POSTPONED", u_fw.CNT_REF_POSTPONED);
    expect_value("KMC_CNT_IDX_REF_PULLIN", u_fw.CNT_REF_PULLIN);
    expect_value("KMC_CNT_IDX_PDE", u_fw.CNT_PDE);
    expect_value("KMC_CNT_IDX_SRE", u_fw.CNT_SRE);
    expect_value("KMC_CNT_IDX_SWITCH_DONE", u_fw.CNT_SWITCH_DONE);
    expect_value("KMC_CNT_IDX_SWITCH_REFUSED", u_fw.CNT_SWITCH_REFUSED);
    expect_value("KMC_CNT_IDX_TRAIN_TIMEOUT", u_fw.CNT_TRAIN_TIMEOUT);
    expect_value("KMC_CNT_IDX_ECC_POISON", u_fw.CNT_ECC_POISON);
    expect_value("KMC_CNT_IDX_SCRUB_CORR", u_fw.CNT_SCRUB_CORR);
    expect_value("KMC_CNT_IDX_SCRUB_DROP", u_fw.CNT_SCRUB_DROP);
    expect_value("KMC_CNT_IDX_REF_OVERRUN", u_fw.CNT_REF_OVERRUN);
    expect_value("KMC_CNT_IDX_PORT_RD(0)", u_fw.CNT_PORT_RD);
    expect_value("KMC_CNT_IDX_PORT_WR(0)", u_fw.CNT_PORT_WR);
    expect_value("KMC_CNT_IDX_PORT_RD(3)", u_fw.CNT_PORT_RD + 6);
    expect_value("KMC_CNT_IDX_PORT_WR(3)", u_fw.CNT_PORT_WR + 6);
  endtask

  task automatic check_timing_fields();
    `TIMING("RCD", `KMC_T_RCD)
    `TIMING("RPPB", `KMC_T_RPPB)
    `TIMING("RPAB", `KMC_T_RPAB)
    `TIMING("RAS", `KMC_T_RAS)
    `TIMING("RC", `KMC_T_RC)
    `TIMING("RRD", `KMC_T_RRD)
    `TIMING("FAW", `KMC_T_FAW)
    `TIMING("RTP", `KMC_T_RTP)
    `TIMING("CCDS", `KMC_T_CCDS)
    `TIMING("CCDL", `KMC_T_CCDL)
    `TIMING("WTRS", `KMC_T_WTRS)
    `TIMING("WTRL", `KMC_T_WTRL)
    `TIMING("WR", `KMC_T_WR)
    `TIMING("RTW", `KMC_T_RTW)
    `TIMING("CCDR", `KMC_T_CCDR)
    `TIMING("MRD", `KMC_T_MRD)
    `TIMING("MRW", `KMC_T_MRW)
    `TIMING("MRR", `KMC_T_MRR)
    `TIMING("XP", `KMC_T_XP)
    `TIMING("CKE", `KMC_T_CKE)
    `TIMING("RFCAB", `KMC_T_RFCAB)
    `TIMING("RFCPB", `KMC_T_RFCPB)
    `TIMING("XSR", `KMC_T_XSR)
    `TIMING("SR", `KMC_T_SR)
    `TIMING("PBR2PBR", `KMC_T_PBR2PBR)
    `TIMING("PBR2ACT", `KMC_T_PBR2ACT)
    `TIMING("WL", `KMC_T_WL)
    `TIMING("RL", `KMC_T_RL)
    `TIMING("REFI", `KMC_T_REFI)
    `TIMING("REFIPB", `KMC_T_REFIPB)
    `TIMING("REFIP2B", `KMC_T_REFIP2B)
    `TIMING("REFGRAN", `KMC_T_REFGRAN)
    `TIMING("POINT", `KMC_T_POINT)
    expect_value("KMC_REFGRAN_AB", `KMC_REFGRAN_AB);
    expect_value("KMC_REFGRAN_PB", `KMC_REFGRAN_PB);
    expect_value("KMC_REFGRAN_P2B", `KMC_REFGRAN_P2B);
  endtask

  task automatic check_microcode_fields();
    `MASK("KMC_UC_OP_MASK", `KMC_UC_OP, 0)
    `MASK("KMC_UC_RANKS_MASK", `KMC_UC_RANKMASK, 0)
    `MASK("KMC_UC_WAIT_MASK", `KMC_UC_WAIT, 0)
    `MASK("KMC_UC_MRA_MASK", `KMC_UC_MRA, 0)
    `MASK("KMC_UC_MRD_MASK", `KMC_UC_MRD, 0)
    `MASK("KMC_UC_FIRST_MASK", `KMC_UC_TBL_FIRST, 0)
    `MASK("KMC_UC_COUNT_MASK", `KMC_UC_TBL_COUNT, 0)
    `MASK("KMC_UC_STEP_MASK", `KMC_UC_TRAIN_STEP, 0)
    `MASK("KMC_UC_TARGET_MASK", `KMC_UC_TARGET, 0)
    `MASK("KMC_UC_CMD_MASK", `KMC_UC_CMD, 0)
    expect_value("KMC_UC_OP_END", `KMC_UC_OP_END);
    expect_value("KMC_UC_OP_WAIT", `KMC_UC_OP_WAIT);
    expect_value("KMC_UC_OP_RESET", `KMC_UC_OP_RESET);
    expect_value("KMC_UC_OP_MRWTBL", `KMC_UC_OP_MRWTBL);
    expect_value("KMC_UC_OP_MRWIMM", `KMC_UC_OP_MRWIMM);
    expect_value("KMC_UC_OP_MRR", `KMC_UC_OP_MRR);
    expect_value("KMC_UC_OP_TRAIN", `KMC_UC_OP_TRAIN);
    expect_value("KMC_UC_OP_WAITPHY", `KMC_UC_OP_WAITPHY);
    expect_value("KMC_UC_OP_CALL", `KMC_UC_OP_CALL);
    expect_value("KMC_UC_OP_RET", `KMC_UC_OP_RET);
    expect_value("KMC_UC_OP_CMD", `KMC_UC_OP_CMD);
    expect_value("KMC_CMD_PREA", `KMC_CMD_PREA);
    expect_value("KMC_CMD_REFAB", `KMC_CMD_REFAB);
    expect_value("KMC_CMD_PDE", `KMC_CMD_PDE);
    expect_value("KMC_CMD_PDX", `KMC_CMD_PDX);
    expect_value("KMC_CMD_SRE", `KMC_CMD_SRE);
    expect_value("KMC_CMD_SRX", `KMC_CMD_SRX);
    `BIT("KMC_MRW_VALID", `KMC_MRW_VALID, 0)
    `MASK("KMC_MRW_RANKS_MASK", `KMC_MRW_RANKMASK, 0)
    expect_value("KMC_MRW_MRA_MASK", 32'h0000_FF00);
    expect_value("KMC_MRW_MRD_MASK", 32'h0000_00FF);
  endtask

  initial begin
    int shift_errors;
    check_offsets();
    check_control_fields();
    check_settings_fields();
    check_counter_index();
    check_timing_fields();
    check_microcode_fields();

    shift_errors = regs_header_shift_errors();
    checks += regs_header_fields();
    if (shift_errors != 0) begin
      errors += shift_errors;
      $display("ERROR %0d header fields have a shift that is not the lowest bit of their mask",
               shift_errors);
    end

    $display("regs_header: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
