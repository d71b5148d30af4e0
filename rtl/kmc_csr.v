// APB4 register file with shadowed settings, timing sets, counters and interrupt.
`include "kmc_defs.vh"

module kmc_csr #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input wire clk,
    input wire rst_n,

    // APB
    input  wire                       apb_psel,
    input  wire                       apb_penable,
    input  wire                       apb_pwrite,
    input  wire [`KMC_APB_ADDR_W-1:0] apb_paddr,
    input  wire [               31:0] apb_pwdata,
    input  wire [                3:0] apb_pstrb,
    output wire [               31:0] apb_prdata,
    output wire                       apb_pready,
    output wire                       apb_pslverr,
    output wire                       irq,

    // CONFIGURATION
    output wire [          `KMC_MAPCFG_W-1:0] map_cfg,
    output wire                               ecc_enable,
    output wire [          `KMC_ECCCFG_W-1:0] ecc_cfg,
    output wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_cfg,
    output wire [        `KMC_SCHEDCFG_W-1:0] sched_cfg,
    output wire [          `KMC_REFCFG_W-1:0] ref_cfg,
    output wire [            `KMC_TSET_W-1:0] timing_set0,
    output wire [            `KMC_TSET_W-1:0] timing_set1,
    input  wire                               timing_sel,

    // MICROCODE ENGINE
    output wire                    init_start,
    output wire [            31:0] uc_entry,
    output wire [            23:0] train_timeout,
    output wire                    store_wr_valid,
    output wire                    store_wr_table,
    output wire [`KMC_UC_ADDR_W:0] store_index,
    output wire [            31:0] store_wr_data,
    input  wire [            31:0] store_rd_data,
    input  wire                    init_busy,
    input  wire                    init_done,
    input  wire                    init_error,
    input  wire                    ev_train_timeout,
    input  wire [            15:0] mrr_result,

    // EVENTS
    input wire [NUM_CHANNELS-1:0] ev_rd,
    input wire [NUM_CHANNELS-1:0] ev_wr,
    input wire [NUM_CHANNELS-1:0] ev_ref,
    input wire [   NUM_PORTS-1:0] ev_decerr,
    input wire [              NUM_CHANNELS*3-1:0] ev_ecc_corr,
    input wire [              NUM_CHANNELS*3-1:0] ev_ecc_uncorr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Poison and scrub events have no counter in this register map yet
    input wire [                NUM_CHANNELS-1:0] ev_ecc_poison,
    input wire [                NUM_CHANNELS-1:0] ev_scrub_corr,
    input wire [                NUM_CHANNELS-1:0] ev_scrub_drop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                NUM_CHANNELS-1:0] ecc_log_valid,
    input wire [NUM_CHANNELS*`KMC_ECC_LOG_W-1:0] ecc_log
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam WORD_W = 32;
  localparam STRB_W = 4;
  localparam ADDR_W = `KMC_APB_ADDR_W;
  localparam QOS_SLOTS = 1 << `KMC_PORT_W;
  localparam MAP_WORDS = `KMC_MAPCFG_W / WORD_W;
  localparam EVENT_W = 3;
  localparam IRQ_W = 6;
  localparam TIMEOUT_W = 24;

  // ADDRESS BLOCKS
  localparam [ADDR_W-1:0] BLOCK32_MASK = 12'hFE0;  // MAP, QOS and counter blocks
  localparam [ADDR_W-1:0] TSET_BLOCK_MASK = 12'hF80;
  localparam [ADDR_W-1:0] STORE_BLOCK_MASK = 12'hE00;
  localparam [ADDR_W-1:0] WORD_MASK = 12'hFFC;
  localparam CNT_RD = 0;
  localparam CNT_WR = 1;
  localparam CNT_REF = 2;
  localparam CNT_ECC_CORR = 3;
  localparam CNT_ECC_UNCORR = 4;
  localparam CNT_DECERR = 5;

  // FIELDS
  localparam CTRL_INIT_START = 0;
  localparam CTRL_ECC_ENABLE = 1;
  localparam COMMIT_APPLY = 0;
  localparam SWITCH_START = 0;
  localparam IRQ_INIT_DONE = 0;
  localparam IRQ_TRAIN_TIMEOUT = 1;
  localparam IRQ_ECC_CORR = 2;
  localparam IRQ_ECC_UNCORR = 3;
  localparam IRQ_SWITCH_DONE = 4;
  localparam IRQ_SWITCH_ERROR = 5;

  // WRITABLE BITS
  localparam [WORD_W-1:0] UC_ENTRY_MASK = 32'h3F3F_3F3F;
  localparam [WORD_W-1:0] ECC_CTRL_MASK = 32'hFFFF_FF01;
  localparam [WORD_W-1:0] ECC_SCRUB_MASK = 32'h0003_FFFF;
  localparam ECC_EVENT_W = 4;
  localparam [`KMC_MAPCFG_W-1:0] MAP_MASK = {
    {5{32'hFFFF_FFFF}}, 32'h0000_3F1F, 32'h3F3F_3F3F, 32'h3F3F_3F3F
  };
  localparam [`KMC_QOSCFG_W-1:0] QOS_MASK = {32'h0FFF_0FFF, 32'h0013_FFFF};
  localparam [`KMC_SCHEDCFG_W-1:0] SCHED_MASK = {32'hFFFF_FFFF, 32'hFFFF_3F3F};
  localparam [`KMC_REFCFG_W-1:0] REF_MASK = {32'hFFFF_FFFF, 32'h0000_1FF1};
  localparam [2*WORD_W-1:0] PWR_MASK = {32'h0000_0007, 32'hFFFF_FFFF};
  localparam [`KMC_TSET_W-1:0] TSET_MASK = {
    {5{32'h0000_0000}},
    32'h0000_0003,
    32'h0003_FFFF,
    {2{32'hFFFF_FFFF}},
    {2{32'h0FFF_0FFF}},
    {5{32'hFFFF_FFFF}}
  };

  // TRAIN_TIMEOUT leaves reset at its largest value because zero would
  // time out every training step in its first cycle.
  localparam [TIMEOUT_W-1:0] TRAIN_TIMEOUT_RESET = {TIMEOUT_W{1'b1}};

  // APB ACCESS
  // The setup phase registers the address, the first access cycle decodes,
  // writes and reads, and the second answers from registers, so PREADY is
  // low for exactly one cycle of every access.
  reg              access_reg;
  reg              pready_reg;
  reg              pslverr_reg;
  reg [WORD_W-1:0] prdata_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg              write_reg;
  reg [WORD_W-1:0] wdata_reg;
  reg [STRB_W-1:0] strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg <= 1'b0;
      pready_reg <= 1'b0;
      addr_reg   <= {ADDR_W{1'b0}};
      write_reg  <= 1'b0;
      wdata_reg  <= {WORD_W{1'b0}};
      strb_reg   <= {STRB_W{1'b0}};
    end else begin
      access_reg <= apb_psel & ~apb_penable;
      pready_reg <= access_reg;
      if (apb_psel & ~apb_penable) begin
        addr_reg  <= apb_paddr & WORD_MASK;
        write_reg <= apb_pwrite;
        wdata_reg <= apb_pwdata;
        strb_reg  <= apb_pstrb;
      end
    end
  end

  wire [WORD_W-1:0] byte_mask = {
    {8{strb_reg[3]}}, {8{strb_reg[2]}}, {8{strb_reg[1]}}, {8{strb_reg[0]}}
  };

  function [WORD_W-1:0] merge_word;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [WORD_W-1:0] mask;
    begin
      merge_word = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // REGISTER STATE
  reg ecc_enable_reg;
  reg init_start_reg;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg init_done_seen_reg;
  reg switch_error_reg;
  reg [WORD_W-1:0] uc_entry_reg;
  reg [TIMEOUT_W-1:0] train_timeout_reg;
  reg [`KMC_MAPCFG_W-1:0] map_reg;
  reg [NP*`KMC_QOSCFG_W-1:0] qos_shadow_reg;
  reg [NP*`KMC_QOSCFG_W-1:0] qos_active_reg;
  reg [`KMC_SCHEDCFG_W-1:0] sched_shadow_reg;
  reg [`KMC_SCHEDCFG_W-1:0] sched_active_reg;
  reg [`KMC_REFCFG_W-1:0] ref_shadow_reg;
  reg [`KMC_REFCFG_W-1:0] ref_active_reg;
  reg [2*WORD_W-1:0] pwr_shadow_reg;
  reg [WORD_W-1:0] ecc_ctrl_shadow_reg;
  reg [2*WORD_W-1:0] ecc_scrub_shadow_reg;
  reg [2*WORD_W-1:0] ecc_scrub_active_reg;
  reg [WORD_W-1:0] cnt_ecc_corr_reg;
  reg [WORD_W-1:0] cnt_ecc_uncorr_reg;
  reg [WORD_W-1:0] ecc_err_addr_reg;
  reg [WORD_W-1:0] ecc_err_info_reg;
  reg [`KMC_TSET_W-1:0] tset0_reg;
  reg [`KMC_TSET_W-1:0] tset1_reg;
  reg [WORD_W-1:0] cnt_rd_reg;
  reg [WORD_W-1:0] cnt_wr_reg;
  reg [WORD_W-1:0] cnt_ref_reg;
  reg [WORD_W-1:0] cnt_decerr_reg;
  reg store_wr_valid_reg;
  reg [WORD_W-1:0] store_wr_data_reg;

  // Nothing reads the active power and ECC settings until kmc_pwr and
  // kmc_ecc are connected, but COMMIT must still apply them.
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *) reg [2*WORD_W-1:0] pwr_active_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD_W-1:0] ecc_ctrl_active_reg;

  // DECODE
  wire [2:0] map_index = addr_reg[4:2];
  wire [`KMC_PORT_W-1:0] qos_port = addr_reg[4:3];
  wire qos_word = addr_reg[2];
  wire [2:0] cnt_index = addr_reg[4:2];
  wire tset_index = addr_reg[6];
  wire [3:0] tset_word = addr_reg[5:2];

  wire in_map_block = (addr_reg & BLOCK32_MASK) == `KMC_REG_MAP0;
  wire in_qos_block = (addr_reg & BLOCK32_MASK) == `KMC_REG_QOS0;
  wire in_cnt_block = (addr_reg & BLOCK32_MASK) == `KMC_REG_CNT0;
  wire in_tset_block = (addr_reg & TSET_BLOCK_MASK) == `KMC_REG_TSET0;
  wire in_store_block = (addr_reg & STORE_BLOCK_MASK) == `KMC_REG_UCODE;

  // Ports beyond NUM_PORTS read as absent
  wire [QOS_SLOTS*`KMC_QOSCFG_W-1:0] qos_shadow_slots;
  wire [QOS_SLOTS-1:0] qos_present;

  genvar p;
  generate
    for (p = 0; p < QOS_SLOTS; p = p + 1) begin : g_qos_slot
      if (p < NP) begin : g_present
        assign qos_shadow_slots[p*`KMC_QOSCFG_W +: `KMC_QOSCFG_W] =
                    qos_shadow_reg[p*`KMC_QOSCFG_W +: `KMC_QOSCFG_W];
        assign qos_present[p] = 1'b1;
      end else begin : g_absent
        assign qos_shadow_slots[p*`KMC_QOSCFG_W+:`KMC_QOSCFG_W] = {`KMC_QOSCFG_W{1'b0}};
        assign qos_present[p] = 1'b0;
      end
    end
  endgenerate

  wire [`KMC_TSET_W-1:0] tset_selected = tset_index ? tset1_reg : tset0_reg;
  wire                   ecc_enable_value = ecc_enable_reg & (ECC_PRESENT != 0);

  // READ MUX AND ACCESS CHECK
  reg                    reg_listed;
  reg                    reg_read_only;
  reg                    reg_locked;
  reg  [     WORD_W-1:0] read_value;

  always @(*) begin
    reg_listed    = 1'b1;
    reg_read_only = 1'b0;
    reg_locked    = 1'b0;
    read_value    = {WORD_W{1'b0}};
    if (in_map_block) begin
      read_value = map_reg[map_index*WORD_W+:WORD_W];
      reg_locked = init_done;
    end else if (in_qos_block) begin
      read_value = qos_shadow_slots[{qos_port, qos_word}*WORD_W+:WORD_W];
      reg_listed = qos_present[qos_port];
    end else if (in_cnt_block) begin
      reg_read_only = 1'b1;
      case (cnt_index)
        CNT_RD:         read_value = cnt_rd_reg;
        CNT_WR:         read_value = cnt_wr_reg;
        CNT_REF:        read_value = cnt_ref_reg;
        CNT_ECC_CORR:   read_value = cnt_ecc_corr_reg;
        CNT_ECC_UNCORR: read_value = cnt_ecc_uncorr_reg;
        CNT_DECERR:     read_value = cnt_decerr_reg;
        default:        reg_listed = 1'b0;
      endcase
    end else if (in_tset_block) begin
      read_value = tset_selected[tset_word*WORD_W+:WORD_W];
      reg_locked = init_done & (tset_index == timing_sel);
    end else if (in_store_block) begin
      read_value = store_rd_data;
      reg_locked = init_busy;
    end else begin
      case (addr_reg)
        `KMC_REG_ID: begin
          read_value    = `KMC_ID_VALUE;
          reg_read_only = 1'b1;
        end
        `KMC_REG_CTRL: begin
          read_value[CTRL_ECC_ENABLE] = ecc_enable_value;
        end
        `KMC_REG_STATUS: begin
          read_value[0] = init_done;
          read_value[1] = init_busy;
          read_value[2] = init_error;
          read_value[4] = timing_sel;
          read_value[9] = switch_error_reg;
          reg_read_only = 1'b1;
        end
        `KMC_REG_COMMIT: begin
          read_value = {WORD_W{1'b0}};
        end
        `KMC_REG_IRQ_STATUS: begin
          read_value[IRQ_W-1:0] = irq_status_reg;
        end
        `KMC_REG_IRQ_ENABLE: begin
          read_value[IRQ_W-1:0] = irq_enable_reg;
        end
        `KMC_REG_MRR_RESULT: begin
          read_value[15:0] = mrr_result;
          reg_read_only    = 1'b1;
        end
        `KMC_REG_UC_ENTRY: begin
          read_value = uc_entry_reg;
        end
        `KMC_REG_TRAIN_TIMEOUT: begin
          read_value[TIMEOUT_W-1:0] = train_timeout_reg;
        end
        `KMC_REG_SCHED0: begin
          read_value = sched_shadow_reg[0+:WORD_W];
        end
        `KMC_REG_SCHED1: begin
          read_value = sched_shadow_reg[WORD_W+:WORD_W];
        end
        `KMC_REG_REF0: begin
          read_value = ref_shadow_reg[0+:WORD_W];
        end
        `KMC_REG_REF1: begin
          read_value = ref_shadow_reg[WORD_W+:WORD_W];
        end
        `KMC_REG_PWR0: begin
          read_value = pwr_shadow_reg[0+:WORD_W];
        end
        `KMC_REG_PWR1: begin
          read_value = pwr_shadow_reg[WORD_W+:WORD_W];
        end
        `KMC_REG_SWITCH_CTRL: begin
          read_value = {WORD_W{1'b0}};
        end
        `KMC_REG_SWITCH_STATUS: begin
          read_value[1] = switch_error_reg;
          reg_read_only = 1'b1;
        end
        `KMC_REG_ECC_CTRL: begin
          read_value = ecc_ctrl_shadow_reg;
        end
        `KMC_REG_ECC_ERR_ADDR: begin
          read_value = ecc_err_addr_reg;
          reg_read_only = 1'b1;
        end
        `KMC_REG_ECC_ERR_INFO: begin
          read_value = ecc_err_info_reg;
          reg_read_only = 1'b1;
        end
        `KMC_REG_ECC_SCRUB0: begin
          read_value = ecc_scrub_shadow_reg[0+:WORD_W];
        end
        `KMC_REG_ECC_SCRUB1: begin
          read_value = ecc_scrub_shadow_reg[WORD_W+:WORD_W];
        end
        default: begin
          reg_listed = 1'b0;
        end
      endcase
    end
  end

  wire access_error = ~reg_listed | (write_reg & (reg_read_only | reg_locked));
  wire write_ok = access_reg & write_reg & ~access_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      pslverr_reg <= 1'b0;
      prdata_reg  <= {WORD_W{1'b0}};
    end else if (access_reg) begin
      pslverr_reg <= access_error;
      prdata_reg  <= (write_reg | access_error) ? {WORD_W{1'b0}} : read_value;
    end
  end

  // WRITE STROBES
  wire write_ctrl = write_ok & (addr_reg == `KMC_REG_CTRL);
  wire write_commit = write_ok & (addr_reg == `KMC_REG_COMMIT);
  wire write_irq_status = write_ok & (addr_reg == `KMC_REG_IRQ_STATUS);
  wire write_irq_enable = write_ok & (addr_reg == `KMC_REG_IRQ_ENABLE);
  wire write_uc_entry = write_ok & (addr_reg == `KMC_REG_UC_ENTRY);
  wire write_train_timeout = write_ok & (addr_reg == `KMC_REG_TRAIN_TIMEOUT);
  wire write_sched0 = write_ok & (addr_reg == `KMC_REG_SCHED0);
  wire write_sched1 = write_ok & (addr_reg == `KMC_REG_SCHED1);
  wire write_ref0 = write_ok & (addr_reg == `KMC_REG_REF0);
  wire write_ref1 = write_ok & (addr_reg == `KMC_REG_REF1);
  wire write_pwr0 = write_ok & (addr_reg == `KMC_REG_PWR0);
  wire write_pwr1 = write_ok & (addr_reg == `KMC_REG_PWR1);
  wire write_switch_ctrl = write_ok & (addr_reg == `KMC_REG_SWITCH_CTRL);
  wire write_ecc_ctrl = write_ok & (addr_reg == `KMC_REG_ECC_CTRL);
  wire write_ecc_scrub0 = write_ok & (addr_reg == `KMC_REG_ECC_SCRUB0);
  wire write_ecc_scrub1 = write_ok & (addr_reg == `KMC_REG_ECC_SCRUB1);
  wire write_map = write_ok & in_map_block;
  wire write_qos = write_ok & in_qos_block;
  wire write_tset = write_ok & in_tset_block;
  wire write_store = write_ok & in_store_block;

  wire commit = write_commit & strb_reg[0] & wdata_reg[COMMIT_APPLY];
  wire start_request = write_ctrl & strb_reg[0] & wdata_reg[CTRL_INIT_START];
  wire switch_request = write_switch_ctrl & strb_reg[0] & wdata_reg[SWITCH_START];

  // CONTROL AND STATUS
  // init_start is dropped while the engine is busy or after initialization,
  // and SWITCH_CTRL.start is always refused until a switch sequencer exists.
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_enable_reg     <= 1'b0;
      init_start_reg     <= 1'b0;
      switch_error_reg   <= 1'b0;
      uc_entry_reg       <= {WORD_W{1'b0}};
      train_timeout_reg  <= TRAIN_TIMEOUT_RESET;
      store_wr_valid_reg <= 1'b0;
      store_wr_data_reg  <= {WORD_W{1'b0}};
    end else begin
      if (write_ctrl & strb_reg[0] & ~init_done) begin
        ecc_enable_reg <= wdata_reg[CTRL_ECC_ENABLE];
      end
      init_start_reg <= start_request & ~init_busy & ~init_done;
      if (switch_request) begin
        switch_error_reg <= 1'b1;
      end
      if (write_uc_entry) begin
        uc_entry_reg <= merge_word(uc_entry_reg, wdata_reg, byte_mask) & UC_ENTRY_MASK;
      end
      if (write_train_timeout) begin
        train_timeout_reg <= (train_timeout_reg & ~byte_mask[TIMEOUT_W-1:0]) |
                    (wdata_reg[TIMEOUT_W-1:0] & byte_mask[TIMEOUT_W-1:0]);
      end
      store_wr_valid_reg <= write_store;
      if (write_store) begin
        store_wr_data_reg <= merge_word(store_rd_data, wdata_reg, byte_mask);
      end
    end
  end

  // INTERRUPTS
  // A new event wins over a W1C of the same bit in the same cycle.
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear = write_irq_status ? (wdata_reg[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) :
        {IRQ_W{1'b0}};

  assign irq_set[IRQ_INIT_DONE] = init_done & ~init_done_seen_reg;
  assign irq_set[IRQ_TRAIN_TIMEOUT] = ev_train_timeout;
  assign irq_set[IRQ_ECC_CORR] = |ev_ecc_corr;
  assign irq_set[IRQ_ECC_UNCORR] = |ecc_log_valid;
  assign irq_set[IRQ_SWITCH_DONE] = 1'b0;
  assign irq_set[IRQ_SWITCH_ERROR] = switch_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg     <= {IRQ_W{1'b0}};
      irq_enable_reg     <= {IRQ_W{1'b0}};
      irq_reg            <= 1'b0;
      init_done_seen_reg <= 1'b0;
    end else begin
      irq_status_reg     <= (irq_status_reg & ~irq_clear) | irq_set;
      init_done_seen_reg <= init_done;
      if (write_irq_enable) begin
        irq_enable_reg <= (irq_enable_reg & ~byte_mask[IRQ_W-1:0]) |
                    (wdata_reg[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // ADDRESS MAP
  genvar w;
  generate
    for (w = 0; w < MAP_WORDS; w = w + 1) begin : g_map
      always @(posedge clk) begin
        if (!rst_n) begin
          map_reg[w*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (write_map & (map_index == w)) begin
          map_reg[w*WORD_W+:WORD_W] <= merge_word(map_reg[w*WORD_W+:WORD_W], wdata_reg, byte_mask) &
              MAP_MASK[w*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  // TIMING SETS
  generate
    for (w = 0; w < `KMC_TSET_WORDS; w = w + 1) begin : g_tset
      always @(posedge clk) begin
        if (!rst_n) begin
          tset0_reg[w*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          tset1_reg[w*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (write_tset & (tset_word == w)) begin
          if (tset_index) begin
            tset1_reg[w*WORD_W+:WORD_W] <= merge_word(tset1_reg[w*WORD_W+:WORD_W], wdata_reg,
                                                      byte_mask) & TSET_MASK[w*WORD_W+:WORD_W];
          end else begin
            tset0_reg[w*WORD_W+:WORD_W] <= merge_word(tset0_reg[w*WORD_W+:WORD_W], wdata_reg,
                                                      byte_mask) & TSET_MASK[w*WORD_W+:WORD_W];
          end
        end
      end
    end
  endgenerate

  // QOS SHADOWS AND ACTIVE COPIES
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_qos
      for (w = 0; w < 2; w = w + 1) begin : g_word
        localparam LSB = p * `KMC_QOSCFG_W + w * WORD_W;

        always @(posedge clk) begin
          if (!rst_n) begin
            qos_shadow_reg[LSB+:WORD_W] <= {WORD_W{1'b0}};
            qos_active_reg[LSB+:WORD_W] <= {WORD_W{1'b0}};
          end else begin
            if (write_qos & (qos_port == p) & (qos_word == w)) begin
              qos_shadow_reg[LSB+:WORD_W] <= merge_word(qos_shadow_reg[LSB+:WORD_W], wdata_reg,
                                                        byte_mask) & QOS_MASK[w*WORD_W+:WORD_W];
            end
            if (commit) begin
              qos_active_reg[LSB+:WORD_W] <= qos_shadow_reg[LSB+:WORD_W];
            end
          end
        end
      end
    end
  endgenerate

  // OTHER SHADOWS AND ACTIVE COPIES
  always @(posedge clk) begin
    if (!rst_n) begin
      sched_shadow_reg    <= {`KMC_SCHEDCFG_W{1'b0}};
      ref_shadow_reg      <= {`KMC_REFCFG_W{1'b0}};
      pwr_shadow_reg      <= {2 * WORD_W{1'b0}};
      ecc_ctrl_shadow_reg <= {WORD_W{1'b0}};
      sched_active_reg    <= {`KMC_SCHEDCFG_W{1'b0}};
      ref_active_reg      <= {`KMC_REFCFG_W{1'b0}};
      pwr_active_reg      <= {2 * WORD_W{1'b0}};
      ecc_ctrl_active_reg <= {WORD_W{1'b0}};
      ecc_scrub_shadow_reg <= {2 * WORD_W{1'b0}};
      ecc_scrub_active_reg <= {2 * WORD_W{1'b0}};
    end else begin
      if (write_ecc_scrub0) begin
        ecc_scrub_shadow_reg[0+:WORD_W] <=
            merge_word(ecc_scrub_shadow_reg[0+:WORD_W], wdata_reg, byte_mask) & ECC_SCRUB_MASK;
      end
      if (write_ecc_scrub1) begin
        ecc_scrub_shadow_reg[WORD_W+:WORD_W] <=
            merge_word(ecc_scrub_shadow_reg[WORD_W+:WORD_W], wdata_reg, byte_mask) & ECC_SCRUB_MASK;
      end
      if (write_sched0) begin
        sched_shadow_reg[0+:WORD_W] <=
            merge_word(sched_shadow_reg[0+:WORD_W], wdata_reg, byte_mask) & SCHED_MASK[0+:WORD_W];
      end
      if (write_sched1) begin
        sched_shadow_reg[WORD_W+:WORD_W] <= merge_word(sched_shadow_reg[WORD_W+:WORD_W], wdata_reg,
                                                       byte_mask) & SCHED_MASK[WORD_W+:WORD_W];
      end
      if (write_ref0) begin
        ref_shadow_reg[0+:WORD_W] <= merge_word(ref_shadow_reg[0+:WORD_W], wdata_reg, byte_mask) &
            REF_MASK[0+:WORD_W];
      end
      if (write_ref1) begin
        ref_shadow_reg[WORD_W+:WORD_W] <= merge_word(ref_shadow_reg[WORD_W+:WORD_W], wdata_reg,
                                                     byte_mask) & REF_MASK[WORD_W+:WORD_W];
      end
      if (write_pwr0) begin
        pwr_shadow_reg[0+:WORD_W] <= merge_word(pwr_shadow_reg[0+:WORD_W], wdata_reg, byte_mask) &
            PWR_MASK[0+:WORD_W];
      end
      if (write_pwr1) begin
        pwr_shadow_reg[WORD_W+:WORD_W] <= merge_word(pwr_shadow_reg[WORD_W+:WORD_W], wdata_reg,
                                                     byte_mask) & PWR_MASK[WORD_W+:WORD_W];
      end
      if (write_ecc_ctrl) begin
        ecc_ctrl_shadow_reg <= merge_word(ecc_ctrl_shadow_reg, wdata_reg, byte_mask) &
            ECC_CTRL_MASK;
      end

      if (commit) begin
        sched_active_reg    <= sched_shadow_reg;
        ref_active_reg      <= ref_shadow_reg;
        pwr_active_reg      <= pwr_shadow_reg;
        ecc_ctrl_active_reg <= ecc_ctrl_shadow_reg;
        ecc_scrub_active_reg <= ecc_scrub_shadow_reg;
      end
    end
  end

  // EVENT COUNTERS
  // Per-cycle event counts are registered before the add to keep the
  // popcount out of the 32-bit carry path, so a counter trails its events
  // by two cycles.
  reg [EVENT_W-1:0] rd_events;
  reg [EVENT_W-1:0] wr_events;
  reg [EVENT_W-1:0] ref_events;
  reg [EVENT_W-1:0] decerr_events;
  reg [EVENT_W-1:0] rd_events_reg;
  reg [EVENT_W-1:0] wr_events_reg;
  reg [EVENT_W-1:0] ref_events_reg;
  reg [EVENT_W-1:0] decerr_events_reg;
  integer i;

  always @(*) begin
    rd_events     = {EVENT_W{1'b0}};
    wr_events     = {EVENT_W{1'b0}};
    ref_events    = {EVENT_W{1'b0}};
    decerr_events = {EVENT_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      rd_events  = rd_events + {{(EVENT_W - 1) {1'b0}}, ev_rd[i]};
      wr_events  = wr_events + {{(EVENT_W - 1) {1'b0}}, ev_wr[i]};
      ref_events = ref_events + {{(EVENT_W - 1) {1'b0}}, ev_ref[i]};
    end
    for (i = 0; i < NP; i = i + 1) begin
      decerr_events = decerr_events + {{(EVENT_W - 1) {1'b0}}, ev_decerr[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_events_reg     <= {EVENT_W{1'b0}};
      wr_events_reg     <= {EVENT_W{1'b0}};
      ref_events_reg    <= {EVENT_W{1'b0}};
      decerr_events_reg <= {EVENT_W{1'b0}};
      cnt_rd_reg        <= {WORD_W{1'b0}};
      cnt_wr_reg        <= {WORD_W{1'b0}};
      cnt_ref_reg       <= {WORD_W{1'b0}};
      cnt_decerr_reg    <= {WORD_W{1'b0}};
    end else begin
      rd_events_reg     <= rd_events;
      wr_events_reg     <= wr_events;
      ref_events_reg    <= ref_events;
      decerr_events_reg <= decerr_events;
      cnt_rd_reg        <= cnt_rd_reg + {{(WORD_W - EVENT_W) {1'b0}}, rd_events_reg};
      cnt_wr_reg        <= cnt_wr_reg + {{(WORD_W - EVENT_W) {1'b0}}, wr_events_reg};
      cnt_ref_reg       <= cnt_ref_reg + {{(WORD_W - EVENT_W) {1'b0}}, ref_events_reg};
      cnt_decerr_reg    <= cnt_decerr_reg + {{(WORD_W - EVENT_W) {1'b0}}, decerr_events_reg};
    end
  end

  // ECC COUNTERS AND ERROR LOG
  // The log keeps the entry of the lowest channel when two log together
  reg [ECC_EVENT_W-1:0] ecc_corr_events;
  reg [ECC_EVENT_W-1:0] ecc_uncorr_events;
  reg [ECC_EVENT_W-1:0] ecc_corr_events_reg;
  reg [ECC_EVENT_W-1:0] ecc_uncorr_events_reg;
  reg [`KMC_ECC_LOG_W-1:0] log_pick;
  reg [1:0] log_channel;

  always @(*) begin
    ecc_corr_events = {ECC_EVENT_W{1'b0}};
    ecc_uncorr_events = {ECC_EVENT_W{1'b0}};
    log_pick = {`KMC_ECC_LOG_W{1'b0}};
    log_channel = 2'd0;
    for (i = NC - 1; i >= 0; i = i - 1) begin
      ecc_corr_events = ecc_corr_events + {1'b0, ev_ecc_corr[i*3+:3]};
      ecc_uncorr_events = ecc_uncorr_events + {1'b0, ev_ecc_uncorr[i*3+:3]};
      if (ecc_log_valid[i]) begin
        log_pick = ecc_log[i*`KMC_ECC_LOG_W+:`KMC_ECC_LOG_W];
        log_channel = i[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_events_reg   <= {ECC_EVENT_W{1'b0}};
      ecc_uncorr_events_reg <= {ECC_EVENT_W{1'b0}};
      cnt_ecc_corr_reg      <= {WORD_W{1'b0}};
      cnt_ecc_uncorr_reg    <= {WORD_W{1'b0}};
      ecc_err_addr_reg      <= {WORD_W{1'b0}};
      ecc_err_info_reg      <= {WORD_W{1'b0}};
    end else begin
      ecc_corr_events_reg   <= ecc_corr_events;
      ecc_uncorr_events_reg <= ecc_uncorr_events;
      cnt_ecc_corr_reg <= cnt_ecc_corr_reg + {{(WORD_W - ECC_EVENT_W) {1'b0}}, ecc_corr_events_reg};
      cnt_ecc_uncorr_reg <= cnt_ecc_uncorr_reg + {{(WORD_W - ECC_EVENT_W) {1'b0}}, ecc_uncorr_events_reg};
      if (|ecc_log_valid) begin
        ecc_err_addr_reg <= {4'd0, log_pick[`KMC_ECC_LOG_RANK:0]};
        ecc_err_info_reg <= {1'b1, 21'd0, log_pick[`KMC_ECC_LOG_KIND], 1'b0,
                             log_pick[`KMC_ECC_LOG_WORD], 2'b00, log_channel};
      end
    end
  end

  // OUTPUTS
  assign ecc_cfg = {
    ecc_scrub_active_reg[WORD_W+:WORD_W], ecc_scrub_active_reg[0+:WORD_W], ecc_ctrl_active_reg
  };
  assign apb_pready     = pready_reg & rst_n;
  assign apb_pslverr    = pslverr_reg;
  assign apb_prdata     = prdata_reg;
  assign irq            = irq_reg;
  assign map_cfg        = map_reg;
  assign ecc_enable     = ecc_enable_value;
  assign qos_cfg        = qos_active_reg;
  assign sched_cfg      = sched_active_reg;
  assign ref_cfg        = ref_active_reg;
  assign timing_set0    = tset0_reg;
  assign timing_set1    = tset1_reg;
  assign init_start     = init_start_reg;
  assign uc_entry       = uc_entry_reg;
  assign train_timeout  = train_timeout_reg;
  assign store_wr_valid = store_wr_valid_reg;
  assign store_wr_table = addr_reg[8];
  assign store_index    = {1'b0, addr_reg[7:2]};
  assign store_wr_data  = store_wr_data_reg;

endmodule
