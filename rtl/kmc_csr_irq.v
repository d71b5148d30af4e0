// Interrupt status and enable, and the ECC and refresh error logs.
`include "kmc_defs.vh"

module kmc_csr_irq #(
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    // WRITE ACCESS
    input wire [31:0] wdata,
    input wire [ 6:0] byte_mask,
    input wire        write_irq_status,
    input wire        write_irq_enable,
    input wire        write_err_info,
    input wire        write_ref_err,

    // EVENTS
    input wire                                   init_done,
    input wire                                   ev_train_timeout,
    input wire [             NUM_CHANNELS*3-1:0] ev_ecc_corr,
    input wire [             NUM_CHANNELS*3-1:0] ev_ecc_uncorr,
    input wire [               NUM_CHANNELS-1:0] ecc_log_valid,
    input wire [NUM_CHANNELS*`KMC_ECC_LOG_W-1:0] ecc_log,
    input wire                                   switch_done,
    input wire                                   switch_refused,
    input wire [    NUM_CHANNELS*`KMC_RANKS-1:0] ev_ref_overrun,

    // STATUS
    output wire                      irq,
    output wire [               6:0] irq_status,
    output wire [               6:0] irq_enable,
    output wire                      err_valid,
    output wire                      err_overflow,
    output wire [`KMC_ECC_LOG_W-1:0] err_entry,
    output wire [               1:0] err_channel,
    output wire                      ref_err_valid,
    output wire                      ref_err_overflow,
    output wire                      ref_err_rank,
    output wire [               1:0] ref_err_channel
);

  localparam NC = NUM_CHANNELS;
  localparam IRQ_W = 7;
  localparam CHANNEL_W = 2;

  // FIELDS
  localparam IRQ_INIT_DONE = 0;
  localparam IRQ_TRAIN_TIMEOUT = 1;
  localparam IRQ_ECC_CORR = 2;
  localparam IRQ_ECC_UNCORR = 3;
  localparam IRQ_SWITCH_DONE = 4;
  localparam IRQ_SWITCH_ERROR = 5;
  localparam IRQ_REF_OVERRUN = 6;
  localparam ERR_INFO_VALID = 31;
  localparam ERR_INFO_OVERFLOW = 30;

  // REGISTER STATE
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg init_done_seen_reg;

  reg err_valid_reg;
  reg err_overflow_reg;
  reg [`KMC_ECC_LOG_W-1:0] err_entry_reg;
  reg [CHANNEL_W-1:0] err_channel_reg;

  reg ref_err_valid_reg;
  reg ref_err_overflow_reg;
  reg ref_err_rank_reg;
  reg [CHANNEL_W-1:0] ref_err_channel_reg;

  // INTERRUPTS
  // A new event wins over a W1C of the same bit in the same cycle.
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear = write_irq_status ? (wdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) :
        {IRQ_W{1'b0}};

  assign irq_set[IRQ_INIT_DONE] = init_done & ~init_done_seen_reg;
  assign irq_set[IRQ_TRAIN_TIMEOUT] = ev_train_timeout;
  assign irq_set[IRQ_ECC_CORR] = |ev_ecc_corr;
  assign irq_set[IRQ_ECC_UNCORR] = (|ecc_log_valid) | (|ev_ecc_uncorr);
  assign irq_set[IRQ_SWITCH_DONE] = switch_done;
  assign irq_set[IRQ_SWITCH_ERROR] = switch_refused;
  assign irq_set[IRQ_REF_OVERRUN] = |ev_ref_overrun;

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
                    (wdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // ECC ERROR LOG
  // The first entry is held until software clears ERR_INFO.valid, and the
  // lowest channel wins when several log in one cycle. Every entry that is
  // not kept sets ERR_INFO.overflow. A new entry wins over a clear.
  reg [CHANNEL_W-1:0] log_channel;
  reg [`KMC_ECC_LOG_W-1:0] log_entry;
  reg log_any;
  reg log_several;
  integer c;

  always @(*) begin
    log_channel = {CHANNEL_W{1'b0}};
    log_entry   = {`KMC_ECC_LOG_W{1'b0}};
    log_any     = 1'b0;
    log_several = 1'b0;
    for (c = 0; c < NC; c = c + 1) begin
      if (ecc_log_valid[c]) begin
        if (log_any) begin
          log_several = 1'b1;
        end else begin
          log_channel = c[CHANNEL_W-1:0];
          log_entry   = ecc_log[c*`KMC_ECC_LOG_W+:`KMC_ECC_LOG_W];
        end
        log_any = 1'b1;
      end
    end
  end

  wire clear_valid = write_err_info & wdata[ERR_INFO_VALID];
  wire clear_overflow = write_err_info & wdata[ERR_INFO_OVERFLOW];
  wire log_free = ~err_valid_reg | clear_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg    <= 1'b0;
      err_overflow_reg <= 1'b0;
      err_entry_reg    <= {`KMC_ECC_LOG_W{1'b0}};
      err_channel_reg  <= {CHANNEL_W{1'b0}};
    end else begin
      err_valid_reg <= (err_valid_reg & ~clear_valid) | log_any;
      err_overflow_reg <= (err_overflow_reg & ~clear_overflow) |
          (log_any & (~log_free | log_several));
      if (log_any & log_free) begin
        err_entry_reg   <= log_entry;
        err_channel_reg <= log_channel;
      end
    end
  end

  // REFRESH OVERRUN LOG
  // Same rules as the ECC log, with the lowest rank of the lowest channel
  // kept when several ranks overrun in one cycle.
  reg [CHANNEL_W-1:0] overrun_channel;
  reg overrun_rank;
  reg overrun_any;
  reg overrun_several;
  integer slot;

  always @(*) begin
    overrun_channel = {CHANNEL_W{1'b0}};
    overrun_rank    = 1'b0;
    overrun_any     = 1'b0;
    overrun_several = 1'b0;
    for (slot = 0; slot < NC * `KMC_RANKS; slot = slot + 1) begin
      if (ev_ref_overrun[slot]) begin
        if (overrun_any) begin
          overrun_several = 1'b1;
        end else begin
          overrun_channel = slot[CHANNEL_W:1];
          overrun_rank    = slot[0];
        end
        overrun_any = 1'b1;
      end
    end
  end

  wire ref_clear_valid = write_ref_err & wdata[ERR_INFO_VALID];
  wire ref_clear_overflow = write_ref_err & wdata[ERR_INFO_OVERFLOW];
  wire ref_log_free = ~ref_err_valid_reg | ref_clear_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_err_valid_reg    <= 1'b0;
      ref_err_overflow_reg <= 1'b0;
      ref_err_rank_reg     <= 1'b0;
      ref_err_channel_reg  <= {CHANNEL_W{1'b0}};
    end else begin
      ref_err_valid_reg <= (ref_err_valid_reg & ~ref_clear_valid) | overrun_any;
      ref_err_overflow_reg <= (ref_err_overflow_reg & ~ref_clear_overflow) |
          (overrun_any & (~ref_log_free | overrun_several));
      if (overrun_any & ref_log_free) begin
        ref_err_rank_reg    <= overrun_rank;
        ref_err_channel_reg <= overrun_channel;
      end
    end
  end

  // OUTPUTS
  assign irq              = irq_reg;
  assign irq_status       = irq_status_reg;
  assign irq_enable       = irq_enable_reg;
  assign err_valid        = err_valid_reg;
  assign err_overflow     = err_overflow_reg;
  assign err_entry        = err_entry_reg;
  assign err_channel      = err_channel_reg;
  assign ref_err_valid    = ref_err_valid_reg;
  assign ref_err_overflow = ref_err_overflow_reg;
  assign ref_err_rank     = ref_err_rank_reg;
  assign ref_err_channel  = ref_err_channel_reg;

endmodule
