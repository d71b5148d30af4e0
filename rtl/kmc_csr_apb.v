// APB access, register decode and read mux of the register file.
`include "kmc_defs.vh"

module kmc_csr_apb #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // APB
    input  wire                       apb_psel,
    input  wire                       apb_penable,
    input  wire                       apb_pwrite,
    input  wire [`KMC_APB_ADDR_W-1:0] apb_paddr,
    input  wire [`KMC_APB_DATA_W-1:0] apb_pwdata,
    input  wire [`KMC_APB_STRB_W-1:0] apb_pstrb,
    output wire [`KMC_APB_DATA_W-1:0] apb_prdata,
    output wire                       apb_pready,
    output wire                       apb_pslverr,

    // CAPTURED ACCESS
    output wire                        store_wr_table,
    output wire [    `KMC_UC_ADDR_W:0] store_index,
    output wire [ `KMC_APB_DATA_W-1:0] wdata,
    output wire [ `KMC_APB_DATA_W-1:0] byte_mask,
    output wire [`KMC_MAP_INDEX_W-1:0] map_index,
    output wire [     `KMC_PORT_W-1:0] qos_port,
    output wire                        qos_word,
    output wire                        tset_index,
    output wire [`KMC_TSET_WORD_W-1:0] tset_word,

    // WRITE STROBES
    output wire write_ctrl,
    output wire write_irq_status,
    output wire write_irq_enable,
    output wire write_uc_entry,
    output wire write_train_timeout,
    output wire write_sched0,
    output wire write_sched1,
    output wire write_ref0,
    output wire write_ref1,
    output wire write_pwr0,
    output wire write_pwr1,
    output wire write_ecc_ctrl,
    output wire write_ecc_scrub0,
    output wire write_ecc_scrub1,
    output wire write_err_info,
    output wire write_ref_err,
    output wire write_map,
    output wire write_qos,
    output wire write_tset,
    output wire write_store,
    output wire commit,
    output wire start_request,
    output wire switch_request,

    // REGISTER VALUES
    input  wire [          `KMC_MAPCFG_W-1:0] map_cfg,
    input  wire [NUM_PORTS*`KMC_QOSCFG_W-1:0] qos_shadow,
    input  wire [            `KMC_TSET_W-1:0] timing_set0,
    input  wire [            `KMC_TSET_W-1:0] timing_set1,
    input  wire                               timing_sel,
    input  wire [        `KMC_APB_DATA_W-1:0] store_rd_data,
    output wire [       `KMC_CNT_INDEX_W-1:0] cnt_index,
    input  wire                               cnt_present,
    input  wire [        `KMC_APB_DATA_W-1:0] cnt_value,
    input  wire                               ecc_enable,
    input  wire                               init_done,
    input  wire                               init_busy,
    input  wire                               init_error,
    input  wire                               switch_busy,
    input  wire                               switch_error,
    input  wire [     `KMC_SWITCH_COST_W-1:0] switch_cost,
    input  wire [             `KMC_IRQ_W-1:0] irq_status,
    input  wire [             `KMC_IRQ_W-1:0] irq_enable,
    input  wire [      `KMC_MRR_RESULT_W-1:0] mrr_result,
    input  wire [        `KMC_APB_DATA_W-1:0] uc_entry,
    input  wire [         `KMC_TIMEOUT_W-1:0] train_timeout,
    input  wire [        `KMC_SCHEDCFG_W-1:0] sched_shadow,
    input  wire [          `KMC_REFCFG_W-1:0] ref_shadow,
    input  wire [          `KMC_PWRCFG_W-1:0] pwr_shadow,
    input  wire [        `KMC_APB_DATA_W-1:0] ecc_ctrl_shadow,
    input  wire [        `KMC_APB_DATA_W-1:0] ecc_scrub0_shadow,
    input  wire [        `KMC_APB_DATA_W-1:0] ecc_scrub1_shadow,
    input  wire                               err_valid,
    input  wire                               err_overflow,
    input  wire [         `KMC_ECC_ERR_W-1:0] err_entry,
    input  wire [         `KMC_CHANNEL_W-1:0] err_channel,
    input  wire                               ref_err_valid,
    input  wire                               ref_err_overflow,
    input  wire                               ref_err_rank,
    input  wire [         `KMC_CHANNEL_W-1:0] ref_err_channel
);

  localparam NP = NUM_PORTS;
  localparam WORD_W = `KMC_APB_DATA_W;
  localparam STRB_W = `KMC_APB_STRB_W;
  localparam ADDR_W = `KMC_APB_ADDR_W;
  localparam QOS_SLOTS = 1 << `KMC_PORT_W;
  localparam IRQ_W = `KMC_IRQ_W;
  localparam CHANNEL_W = `KMC_CHANNEL_W;
  localparam CNT_INDEX_W = `KMC_CNT_INDEX_W;
  localparam OLD_COUNTERS = 6;
  localparam TIMEOUT_W = `KMC_TIMEOUT_W;
  localparam MAP_INDEX_W = `KMC_MAP_INDEX_W;
  localparam TSET_WORD_W = `KMC_TSET_WORD_W;

  // ADDRESS BLOCKS
  localparam [ADDR_W-1:0] BLOCK32_MASK = 12'hFE0;  // MAP, QOS and counter blocks
  localparam [ADDR_W-1:0] TSET_BLOCK_MASK = 12'hF80;
  localparam [ADDR_W-1:0] STORE_BLOCK_MASK = 12'hE00;
  localparam [ADDR_W-1:0] CNT_BLOCK_MASK = 12'hF80;
  localparam [ADDR_W-1:0] CNT_BLOCK = 12'h400;
  localparam [ADDR_W-1:0] WORD_MASK = 12'hFFC;

  // ADDRESS FIELDS
  localparam WORD_LSB = 2;
  localparam BLOCK32_INDEX_W = 3;  // words of a 32-byte block
  localparam QOS_PORT_LSB = WORD_LSB + 1;
  localparam TSET_INDEX_BIT = WORD_LSB + TSET_WORD_W;
  localparam STORE_ADDR_W = `KMC_UC_ADDR_W + 1;  // table select above the word index

  // FIELDS
  localparam CTRL_INIT_START = 0;
  localparam CTRL_ECC_ENABLE = 1;
  localparam COMMIT_APPLY = 0;
  localparam SWITCH_START = 0;
  localparam ERR_INFO_VALID = 31;
  localparam ERR_INFO_OVERFLOW = 30;
  localparam REF_ERR_RANK = 4;
  localparam STATUS_INIT_DONE = 0;
  localparam STATUS_INIT_BUSY = 1;
  localparam STATUS_INIT_ERROR = 2;
  localparam STATUS_TIMING_SEL = 4;
  localparam STATUS_SWITCH_BUSY = 8;
  localparam STATUS_SWITCH_ERROR = 9;
  localparam SWITCH_STATUS_BUSY = 0;
  localparam SWITCH_STATUS_ERROR = 1;
  localparam SWITCH_STATUS_COST_LSB = 16;
  localparam ERR_INFO_KIND_LSB = 8;
  localparam ERR_INFO_KIND_W = 2;
  localparam ERR_INFO_WORD_LSB = 4;
  localparam ERR_INFO_WORD_W = 3;

  // Byte lanes that must be written for a flag to take effect
  localparam FLAG_BYTE = 0;  // start, commit and switch bits
  localparam ERR_CLEAR_BYTE = 3;  // W1C valid and overflow bits

  // WL field of a timing set and the range the write datapath supports
  localparam [TSET_WORD_W-1:0] TSET_WL_WORD = 4'd7;
  localparam TSET_WL_LSB = 16;
  localparam TSET_WL_BYTE = 2;
  localparam LAT_W = 8;
  localparam [LAT_W-1:0] WL_MIN = 8'd2;
  localparam [LAT_W-1:0] WL_MAX = 8'd63;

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

  genvar lane;
  generate
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin : g_byte_mask
      assign byte_mask[lane*8+:8] = {8{strb_reg[lane]}};
    end
  endgenerate

  // DECODE
  wire in_old_cnt_block = (addr_reg & BLOCK32_MASK) == `KMC_REG_CNT0;
  wire in_cnt_block = (addr_reg & CNT_BLOCK_MASK) == CNT_BLOCK;

  assign map_index = addr_reg[WORD_LSB+:MAP_INDEX_W];
  assign qos_port = addr_reg[QOS_PORT_LSB+:`KMC_PORT_W];
  assign qos_word = addr_reg[WORD_LSB];
  assign tset_index = addr_reg[TSET_INDEX_BIT];
  assign tset_word = addr_reg[WORD_LSB+:TSET_WORD_W];
  assign cnt_index  = in_cnt_block ? addr_reg[WORD_LSB+:CNT_INDEX_W] :
      {{(CNT_INDEX_W - BLOCK32_INDEX_W) {1'b0}}, addr_reg[WORD_LSB+:BLOCK32_INDEX_W]};

  wire in_map_block = (addr_reg & BLOCK32_MASK) == `KMC_REG_MAP0;
  wire in_qos_block = (addr_reg & BLOCK32_MASK) == `KMC_REG_QOS0;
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
                    qos_shadow[p*`KMC_QOSCFG_W +: `KMC_QOSCFG_W];
        assign qos_present[p] = 1'b1;
      end else begin : g_absent
        assign qos_shadow_slots[p*`KMC_QOSCFG_W+:`KMC_QOSCFG_W] = {`KMC_QOSCFG_W{1'b0}};
        assign qos_present[p] = 1'b0;
      end
    end
  endgenerate

  wire [`KMC_TSET_W-1:0] tset_selected = tset_index ? timing_set1 : timing_set0;

  wire [LAT_W-1:0] wl_written = wdata_reg[TSET_WL_LSB+:LAT_W];
  wire wl_refused = (tset_word == TSET_WL_WORD) & strb_reg[TSET_WL_BYTE] &
        ((wl_written < WL_MIN) | (wl_written > WL_MAX));

  // READ MUX AND ACCESS CHECK
  reg reg_listed;
  reg reg_read_only;
  reg reg_locked;
  reg [WORD_W-1:0] read_value;
  wire shadow_word = addr_reg[WORD_LSB];  // word of a two-word shadow

  always @(*) begin
    reg_listed    = 1'b1;
    reg_read_only = 1'b0;
    reg_locked    = 1'b0;
    read_value    = {WORD_W{1'b0}};
    if (in_map_block) begin
      read_value = map_cfg[map_index*WORD_W+:WORD_W];
      reg_locked = init_done;
    end else if (in_qos_block) begin
      read_value = qos_shadow_slots[{qos_port, qos_word}*WORD_W+:WORD_W];
      reg_listed = qos_present[qos_port];
    end else if (in_old_cnt_block | in_cnt_block) begin
      read_value    = cnt_value;
      reg_read_only = 1'b1;
      reg_listed    = cnt_present & (in_cnt_block | (cnt_index < OLD_COUNTERS));
    end else if (in_tset_block) begin
      read_value = tset_selected[tset_word*WORD_W+:WORD_W];
      reg_locked = (init_done & (tset_index == timing_sel)) | wl_refused;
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
          read_value[CTRL_ECC_ENABLE] = ecc_enable;
        end
        `KMC_REG_STATUS: begin
          read_value[STATUS_INIT_DONE] = init_done;
          read_value[STATUS_INIT_BUSY] = init_busy;
          read_value[STATUS_INIT_ERROR] = init_error;
          read_value[STATUS_TIMING_SEL] = timing_sel;
          read_value[STATUS_SWITCH_BUSY] = switch_busy;
          read_value[STATUS_SWITCH_ERROR] = switch_error;
          reg_read_only = 1'b1;
        end
        `KMC_REG_IRQ_STATUS: begin
          read_value[IRQ_W-1:0] = irq_status;
        end
        `KMC_REG_IRQ_ENABLE: begin
          read_value[IRQ_W-1:0] = irq_enable;
        end
        `KMC_REG_MRR_RESULT: begin
          read_value[`KMC_MRR_RESULT_W-1:0] = mrr_result;
          reg_read_only    = 1'b1;
        end
        `KMC_REG_UC_ENTRY: begin
          read_value = uc_entry;
        end
        `KMC_REG_TRAIN_TIMEOUT: begin
          read_value[TIMEOUT_W-1:0] = train_timeout;
        end
        `KMC_REG_SCHED0, `KMC_REG_SCHED1: begin
          read_value = sched_shadow[shadow_word*WORD_W+:WORD_W];
        end
        `KMC_REG_REF0, `KMC_REG_REF1: begin
          read_value = ref_shadow[shadow_word*WORD_W+:WORD_W];
        end
        `KMC_REG_PWR0, `KMC_REG_PWR1: begin
          read_value = pwr_shadow[shadow_word*WORD_W+:WORD_W];
        end
        `KMC_REG_COMMIT, `KMC_REG_SWITCH_CTRL: begin
          read_value = {WORD_W{1'b0}};
        end
        `KMC_REG_SWITCH_STATUS: begin
          read_value[SWITCH_STATUS_BUSY] = switch_busy;
          read_value[SWITCH_STATUS_ERROR] = switch_error;
          read_value[SWITCH_STATUS_COST_LSB+:`KMC_SWITCH_COST_W] = switch_cost;
          reg_read_only = 1'b1;
        end
        `KMC_REG_ECC_CTRL: begin
          read_value = ecc_ctrl_shadow;
        end
        `KMC_REG_ECC_SCRUB0: begin
          read_value = ecc_scrub0_shadow;
        end
        `KMC_REG_ECC_SCRUB1: begin
          read_value = ecc_scrub1_shadow;
        end
        `KMC_REG_ECC_ERR_ADDR: begin
          read_value[`KMC_ECC_LOG_RANK:0] = err_entry[`KMC_ECC_LOG_RANK:0];
          reg_read_only = 1'b1;
        end
        `KMC_REG_ECC_ERR_INFO: begin
          read_value[ERR_INFO_VALID] = err_valid;
          read_value[ERR_INFO_OVERFLOW] = err_overflow;
          read_value[ERR_INFO_KIND_LSB+:ERR_INFO_KIND_W] = err_entry[`KMC_ECC_LOG_KIND];
          read_value[ERR_INFO_WORD_LSB+:ERR_INFO_WORD_W] = err_entry[`KMC_ECC_LOG_WORD];
          read_value[CHANNEL_W-1:0] = err_channel;
        end
        `KMC_REG_REF_ERR: begin
          read_value[ERR_INFO_VALID] = ref_err_valid;
          read_value[ERR_INFO_OVERFLOW] = ref_err_overflow;
          read_value[REF_ERR_RANK] = ref_err_rank;
          read_value[CHANNEL_W-1:0] = ref_err_channel;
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
  wire write_commit = write_ok & (addr_reg == `KMC_REG_COMMIT);
  wire write_switch_ctrl = write_ok & (addr_reg == `KMC_REG_SWITCH_CTRL);
  wire err_clear_lane = strb_reg[ERR_CLEAR_BYTE];

  assign write_ctrl          = write_ok & (addr_reg == `KMC_REG_CTRL);
  assign write_irq_status    = write_ok & (addr_reg == `KMC_REG_IRQ_STATUS);
  assign write_irq_enable    = write_ok & (addr_reg == `KMC_REG_IRQ_ENABLE);
  assign write_uc_entry      = write_ok & (addr_reg == `KMC_REG_UC_ENTRY);
  assign write_train_timeout = write_ok & (addr_reg == `KMC_REG_TRAIN_TIMEOUT);
  assign write_sched0        = write_ok & (addr_reg == `KMC_REG_SCHED0);
  assign write_sched1        = write_ok & (addr_reg == `KMC_REG_SCHED1);
  assign write_ref0          = write_ok & (addr_reg == `KMC_REG_REF0);
  assign write_ref1          = write_ok & (addr_reg == `KMC_REG_REF1);
  assign write_pwr0          = write_ok & (addr_reg == `KMC_REG_PWR0);
  assign write_pwr1          = write_ok & (addr_reg == `KMC_REG_PWR1);
  assign write_ecc_ctrl      = write_ok & (addr_reg == `KMC_REG_ECC_CTRL);
  assign write_ecc_scrub0    = write_ok & (addr_reg == `KMC_REG_ECC_SCRUB0);
  assign write_ecc_scrub1    = write_ok & (addr_reg == `KMC_REG_ECC_SCRUB1);
  assign write_err_info      = write_ok & (addr_reg == `KMC_REG_ECC_ERR_INFO) & err_clear_lane;
  assign write_ref_err       = write_ok & (addr_reg == `KMC_REG_REF_ERR) & err_clear_lane;
  assign write_map           = write_ok & in_map_block;
  assign write_qos           = write_ok & in_qos_block;
  assign write_tset          = write_ok & in_tset_block;
  assign write_store         = write_ok & in_store_block;

  assign commit              = write_commit & strb_reg[FLAG_BYTE] & wdata_reg[COMMIT_APPLY];
  assign start_request       = write_ctrl & strb_reg[FLAG_BYTE] & wdata_reg[CTRL_INIT_START];
  assign switch_request      = write_switch_ctrl & strb_reg[FLAG_BYTE] & wdata_reg[SWITCH_START];

  // STORE ADDRESS
  // The store address is taken from the bus in the setup cycle, because
  // kmc_init registers its read and answers one cycle later.
  wire [STORE_ADDR_W-1:0] store_addr = (apb_psel & ~apb_penable) ? apb_paddr[WORD_LSB+:STORE_ADDR_W] :
      addr_reg[WORD_LSB+:STORE_ADDR_W];

  // OUTPUTS
  assign apb_pready     = pready_reg & rst_n;
  assign apb_pslverr    = pslverr_reg;
  assign apb_prdata     = prdata_reg;
  assign store_wr_table = store_addr[`KMC_UC_ADDR_W];
  assign store_index    = {1'b0, store_addr[`KMC_UC_ADDR_W-1:0]};
  assign wdata          = wdata_reg;

endmodule
