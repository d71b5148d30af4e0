// Interrupt status and enable, and the ECC error log.
`include "kmc_defs.vh"

module kmc_csr_irq #(
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    // WRITE ACCESS
    input wire [31:0] wdata,
    input wire [ 5:0] byte_mask,
    input wire        write_irq_status,
    input wire        write_irq_enable,
    input wire        write_err_info,

    // EVENTS
    input wire                                   init_done,
    input wire                                   ev_train_timeout,
    input wire [             NUM_CHANNELS*3-1:0] ev_ecc_corr,
    input wire [             NUM_CHANNELS*3-1:0] ev_ecc_uncorr,
    input wire [               NUM_CHANNELS-1:0] ecc_log_valid,
    input wire [NUM_CHANNELS*`KMC_ECC_LOG_W-1:0] ecc_log,
    input wire                                   switch_done,
    input wire                                   switch_refused,

    // STATUS
    output wire                      irq,
    output wire [               5:0] irq_status,
    output wire [               5:0] irq_enable,
    output wire                      err_valid,
    output wire                      err_overflow,
    output wire [`KMC_ECC_LOG_W-1:0] err_entry,
    output wire [               1:0] err_channel
);

  localparam NC = NUM_CHANNELS;
  localparam IRQ_W = 6;
  localparam CHANNEL_W = 2;

  // FIELDS
  localparam IRQ_INIT_DONE = 0;
  localparam IRQ_TRAIN_TIMEOUT = 1;
  localparam IRQ_ECC_CORR = 2;
  localparam IRQ_ECC_UNCORR = 3;
  localparam IRQ_SWITCH_DONE = 4;
  localparam IRQ_SWITCH_ERROR = 5;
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

  // OUTPUTS
  assign irq          = irq_reg;
  assign irq_status   = irq_status_reg;
  assign irq_enable   = irq_enable_reg;
  assign err_valid    = err_valid_reg;
  assign err_overflow = err_overflow_reg;
  assign err_entry    = err_entry_reg;
  assign err_channel  = err_channel_reg;

endmodule
