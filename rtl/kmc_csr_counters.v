// Event and error counters of the register file, two pipeline stages deep.
`include "kmc_defs.vh"

module kmc_csr_counters #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    // CHANNEL EVENTS
    input wire [            NUM_CHANNELS-1:0] ev_rd,
    input wire [            NUM_CHANNELS-1:0] ev_wr,
    input wire [            NUM_CHANNELS-1:0] ev_ref,
    input wire [ NUM_CHANNELS*`KMC_RANKS-1:0] ev_ref_postponed,
    input wire [            NUM_CHANNELS-1:0] ev_ref_pullin,
    input wire [ NUM_CHANNELS*`KMC_RANKS-1:0] ev_ref_overrun,
    input wire [          NUM_CHANNELS*3-1:0] ev_ecc_corr,
    input wire [          NUM_CHANNELS*3-1:0] ev_ecc_uncorr,
    input wire [            NUM_CHANNELS-1:0] ev_ecc_poison,
    input wire [            NUM_CHANNELS-1:0] ev_scrub_corr,
    input wire [            NUM_CHANNELS-1:0] ev_scrub_drop,
    input wire [            NUM_CHANNELS-1:0] slot0_valid,
    input wire [ NUM_CHANNELS*`KMC_CMD_W-1:0] slot0_type,
    input wire [            NUM_CHANNELS-1:0] grant_valid,
    input wire [NUM_CHANNELS*`KMC_PORT_W-1:0] grant_port,
    input wire [            NUM_CHANNELS-1:0] grant_write,

    // BLOCK EVENTS
    input wire [NUM_PORTS*`KMC_DECERR_EV_W-1:0] ev_decerr,
    input wire                                  ev_train_timeout,
    input wire                                  ev_switch_done,
    input wire                                  ev_switch_refused,

    // READ PORT
    input  wire [ 4:0] read_index,
    output wire        read_present,
    output reg  [31:0] read_value
);

  localparam NP = NUM_PORTS;
  localparam NC = NUM_CHANNELS;
  localparam WORD_W = 32;
  localparam INC_W = 4;  // holds the largest sum, four words on each of two channels

  // COUNTER INDEX, OFFSET 0x400 + 4n
  localparam INDEX_W = 5;
  localparam COUNTERS = 1 << INDEX_W;
  localparam CNT_RD = 0;
  localparam CNT_WR = 1;
  localparam CNT_REF = 2;
  localparam CNT_ECC_CORR = 3;
  localparam CNT_ECC_UNCORR = 4;
  localparam CNT_DECERR = 5;
  localparam CNT_REFAB = 6;
  localparam CNT_REFPB = 7;
  localparam CNT_REFP2B = 8;
  localparam CNT_REF_POSTPONED = 9;
  localparam CNT_REF_PULLIN = 10;
  localparam CNT_PDE = 11;
  localparam CNT_SRE = 12;
  localparam CNT_SWITCH_DONE = 13;
  localparam CNT_SWITCH_REFUSED = 14;
  localparam CNT_TRAIN_TIMEOUT = 15;
  localparam CNT_ECC_POISON = 16;
  localparam CNT_SCRUB_CORR = 17;
  localparam CNT_SCRUB_DROP = 18;
  localparam CNT_REF_OVERRUN = 19;
  localparam CNT_LAST_EVENT = 19;
  localparam CNT_PORT_RD = 24;
  localparam CNT_PORT_WR = 25;

  // INCREMENTS OF THIS CYCLE
  reg [COUNTERS*INC_W-1:0] increment;
  reg [`KMC_CMD_W-1:0] kind;
  reg [`KMC_PORT_W-1:0] port;
  integer c;

  function [INC_W-1:0] bit_inc;
    input flag;
    begin
      bit_inc = {{(INC_W - 1) {1'b0}}, flag};
    end
  endfunction

  always @(*) begin
    increment = {COUNTERS * INC_W{1'b0}};

    for (c = 0; c < NC; c = c + 1) begin
      kind = slot0_type[c*`KMC_CMD_W+:`KMC_CMD_W];
      port = grant_port[c*`KMC_PORT_W+:`KMC_PORT_W];

      increment[CNT_RD*INC_W+:INC_W] = increment[CNT_RD*INC_W+:INC_W] + bit_inc(ev_rd[c]);
      increment[CNT_WR*INC_W+:INC_W] = increment[CNT_WR*INC_W+:INC_W] + bit_inc(ev_wr[c]);
      increment[CNT_REF*INC_W+:INC_W] = increment[CNT_REF*INC_W+:INC_W] + bit_inc(ev_ref[c]);
      increment[CNT_ECC_CORR*INC_W+:INC_W] = increment[CNT_ECC_CORR*INC_W+:INC_W] +
          {1'b0, ev_ecc_corr[c*3+:3]};
      increment[CNT_ECC_UNCORR*INC_W+:INC_W] = increment[CNT_ECC_UNCORR*INC_W+:INC_W] +
          {1'b0, ev_ecc_uncorr[c*3+:3]};

      increment[CNT_REFAB*INC_W+:INC_W] = increment[CNT_REFAB*INC_W+:INC_W] +
          bit_inc(slot0_valid[c] & (kind == `KMC_CMD_REFAB));
      increment[CNT_REFPB*INC_W+:INC_W] = increment[CNT_REFPB*INC_W+:INC_W] +
          bit_inc(slot0_valid[c] & (kind == `KMC_CMD_REFPB));
      increment[CNT_REFP2B*INC_W+:INC_W] = increment[CNT_REFP2B*INC_W+:INC_W] +
          bit_inc(slot0_valid[c] & (kind == `KMC_CMD_REFP2B));
      increment[CNT_PDE*INC_W+:INC_W] = increment[CNT_PDE*INC_W+:INC_W] +
          bit_inc(slot0_valid[c] & (kind == `KMC_CMD_PDE));
      increment[CNT_SRE*INC_W+:INC_W] = increment[CNT_SRE*INC_W+:INC_W] +
          bit_inc(slot0_valid[c] & (kind == `KMC_CMD_SRE));

      increment[CNT_REF_POSTPONED*INC_W+:INC_W] =
          increment[CNT_REF_POSTPONED*INC_W+:INC_W] + bit_inc(ev_ref_postponed[c*`KMC_RANKS]) +
          bit_inc(ev_ref_postponed[c*`KMC_RANKS+1]);
      increment[CNT_REF_PULLIN*INC_W+:INC_W] = increment[CNT_REF_PULLIN*INC_W+:INC_W] +
          bit_inc(ev_ref_pullin[c]);
      increment[CNT_ECC_POISON*INC_W+:INC_W] = increment[CNT_ECC_POISON*INC_W+:INC_W] +
          bit_inc(ev_ecc_poison[c]);
      increment[CNT_SCRUB_CORR*INC_W+:INC_W] = increment[CNT_SCRUB_CORR*INC_W+:INC_W] +
          bit_inc(ev_scrub_corr[c]);
      increment[CNT_SCRUB_DROP*INC_W+:INC_W] = increment[CNT_SCRUB_DROP*INC_W+:INC_W] +
          bit_inc(ev_scrub_drop[c]);
      increment[CNT_REF_OVERRUN*INC_W+:INC_W] = increment[CNT_REF_OVERRUN*INC_W+:INC_W] +
          bit_inc(ev_ref_overrun[c*`KMC_RANKS]) + bit_inc(ev_ref_overrun[c*`KMC_RANKS+1]);

      increment[(CNT_PORT_RD+2*port)*INC_W+:INC_W] =
          increment[(CNT_PORT_RD+2*port)*INC_W+:INC_W] +
          bit_inc(grant_valid[c] & ~grant_write[c]);
      increment[(CNT_PORT_WR+2*port)*INC_W+:INC_W] =
          increment[(CNT_PORT_WR+2*port)*INC_W+:INC_W] +
          bit_inc(grant_valid[c] & grant_write[c]);
    end

    for (c = 0; c < NP; c = c + 1) begin
      increment[CNT_DECERR*INC_W+:INC_W] = increment[CNT_DECERR*INC_W+:INC_W] +
          {{(INC_W - `KMC_DECERR_EV_W) {1'b0}}, ev_decerr[c*`KMC_DECERR_EV_W+:`KMC_DECERR_EV_W]};
    end

    increment[CNT_TRAIN_TIMEOUT*INC_W+:INC_W] = bit_inc(ev_train_timeout);
    increment[CNT_SWITCH_DONE*INC_W+:INC_W] = bit_inc(ev_switch_done);
    increment[CNT_SWITCH_REFUSED*INC_W+:INC_W] = bit_inc(ev_switch_refused);
  end

  // COUNTERS
  // The increments are registered before the add so that the sums stay out
  // of the carry path. A counter therefore shows an event two cycles late.
  function counter_present;
    input integer index;
    begin
      if (index >= CNT_PORT_RD) begin
        counter_present = ((index - CNT_PORT_RD) / 2) < NP;
      end else begin
        counter_present = index <= CNT_LAST_EVENT;
      end
    end
  endfunction

  wire [COUNTERS*WORD_W-1:0] count;
  wire [COUNTERS-1:0] present;

  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_counter
      if (counter_present(n)) begin : g_present
        reg [ INC_W-1:0] increment_reg;
        reg [WORD_W-1:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            increment_reg <= {INC_W{1'b0}};
            count_reg     <= {WORD_W{1'b0}};
          end else begin
            increment_reg <= increment[n*INC_W+:INC_W];
            count_reg     <= count_reg + {{(WORD_W - INC_W) {1'b0}}, increment_reg};
          end
        end

        assign count[n*WORD_W+:WORD_W] = count_reg;
        assign present[n] = 1'b1;
      end else begin : g_absent
        assign count[n*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        assign present[n] = 1'b0;
      end
    end
  endgenerate

  // READ MUX
  always @(*) begin
    read_value = count[read_index*WORD_W+:WORD_W];
  end

  assign read_present = present[read_index];

endmodule
