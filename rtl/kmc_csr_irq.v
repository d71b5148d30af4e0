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
    output wire [`KMC_ECC_ERR_W-1:0] err_entry,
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
  // The lowest channel is kept when several log in one cycle. An entry
  // whose beat held further uncorrectable words sets overflow even when it
  // is kept.
  localparam ECC_ENTRY_W = CHANNEL_W + `KMC_ECC_ERR_W;

  wire [NC*ECC_ENTRY_W-1:0] ecc_entries;
  wire [NC-1:0] ecc_more;
  wire [ECC_ENTRY_W-1:0] ecc_held;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_ecc_source
      localparam [CHANNEL_W-1:0] CHANNEL = c;
      wire [`KMC_ECC_LOG_W-1:0] entry = ecc_log[c*`KMC_ECC_LOG_W+:`KMC_ECC_LOG_W];
      assign ecc_entries[c*ECC_ENTRY_W+:ECC_ENTRY_W] = {CHANNEL, entry[`KMC_ECC_ERR_W-1:0]};
      assign ecc_more[c] = entry[`KMC_ECC_LOG_MORE];
    end
  endgenerate

  kmc_csr_log #(
      .SOURCES(NC),
      .ENTRY_W(ECC_ENTRY_W)
  ) u_ecc_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .log_valid     (ecc_log_valid),
      .log_entry     (ecc_entries),
      .log_lost      (ecc_more),
      .clear_valid   (write_err_info & wdata[ERR_INFO_VALID]),
      .clear_overflow(write_err_info & wdata[ERR_INFO_OVERFLOW]),
      .held_valid    (err_valid),
      .held_overflow (err_overflow),
      .held_entry    (ecc_held)
  );

  assign err_entry   = ecc_held[`KMC_ECC_ERR_W-1:0];
  assign err_channel = ecc_held[ECC_ENTRY_W-1-:CHANNEL_W];

  // REFRESH OVERRUN LOG
  // An overrun slot number is {channel, rank}, so the lowest slot is the
  // lowest rank of the lowest channel, and the number is the logged entry.
  localparam SLOTS = NC * `KMC_RANKS;
  localparam REF_ENTRY_W = CHANNEL_W + `KMC_RANK_W;

  wire [SLOTS*REF_ENTRY_W-1:0] overrun_entries;
  wire [REF_ENTRY_W-1:0] overrun_held;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_overrun_source
      localparam [REF_ENTRY_W-1:0] SLOT = slot;
      assign overrun_entries[slot*REF_ENTRY_W+:REF_ENTRY_W] = SLOT;
    end
  endgenerate

  kmc_csr_log #(
      .SOURCES(SLOTS),
      .ENTRY_W(REF_ENTRY_W)
  ) u_ref_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .log_valid     (ev_ref_overrun),
      .log_entry     (overrun_entries),
      .log_lost      ({SLOTS{1'b0}}),
      .clear_valid   (write_ref_err & wdata[ERR_INFO_VALID]),
      .clear_overflow(write_ref_err & wdata[ERR_INFO_OVERFLOW]),
      .held_valid    (ref_err_valid),
      .held_overflow (ref_err_overflow),
      .held_entry    (overrun_held)
  );

  assign ref_err_channel = overrun_held[REF_ENTRY_W-1-:CHANNEL_W];
  assign ref_err_rank    = overrun_held[`KMC_RANK_W-1:0];

  // OUTPUTS
  assign irq             = irq_reg;
  assign irq_status      = irq_status_reg;
  assign irq_enable      = irq_enable_reg;

endmodule
