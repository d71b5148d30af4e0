// Burst splitter: turns AXI address transfers into one run of beats per line visit.
`include "kmc_defs.vh"

module kmc_axi_port_split #(
    parameter USER_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire accept_enable,
    input wire accept_hold,

    // AXI ADDRESS CHANNEL
    input  wire [  `KMC_ID_W-1:0] s_axi_axid,
    input  wire [`KMC_ADDR_W-1:0] s_axi_axaddr,
    input  wire [ `KMC_LEN_W-1:0] s_axi_axlen,
    input  wire [            2:0] s_axi_axsize,
    input  wire [            1:0] s_axi_axburst,
    input  wire [ `KMC_QOS_W-1:0] s_axi_axqos,
    input  wire                   s_axi_axurgent,
    input  wire [     USER_W-1:0] s_axi_axuser,
    input  wire                   s_axi_axvalid,
    output wire                   s_axi_axready,

    // RUNS, ONE PER LINE VISIT
    output wire                        run_valid,
    output wire [`KMC_LINE_ADDR_W-1:0] run_line,
    output wire [                 5:0] run_offset,
    output wire [                 2:0] run_size,
    output wire [                 5:0] run_last_beat,  // beats in the run minus one
    output wire                        run_burst_end,
    output wire                        run_keep,       // the last run visits this line again
    output wire                        run_repeat,     // second visit of the first run's line
    output wire [       `KMC_ID_W-1:0] run_id,
    output wire [      `KMC_QOS_W-1:0] run_qos,
    output wire                        run_urgent,
    output wire [          USER_W-1:0] run_user,
    input  wire                        run_take
);

  localparam OFFSET_W = 6;
  localparam SPAN_W = OFFSET_W + 1;
  localparam LEFT_W = `KMC_LEN_W + 1;
  localparam WRAP_W = 9;
  localparam LINE_W = `KMC_LINE_ADDR_W;

  // PENDING ADDRESS
  reg                   pend_valid_reg;
  reg [  `KMC_ID_W-1:0] pend_id_reg;  // masked by pend_valid_reg
  reg [`KMC_ADDR_W-1:0] pend_addr_reg;
  reg [ `KMC_LEN_W-1:0] pend_len_reg;
  reg [            2:0] pend_size_reg;
  reg [            1:0] pend_burst_reg;
  reg [ `KMC_QOS_W-1:0] pend_qos_reg;  // masked by pend_valid_reg
  reg                   pend_urgent_reg;  // masked by pend_valid_reg
  reg [     USER_W-1:0] pend_user_reg;  // masked by pend_valid_reg

  // BURST BEING SPLIT
  reg                   burst_valid_reg;
  reg [  `KMC_ID_W-1:0] burst_id_reg;  // masked by burst_valid_reg
  reg [`KMC_ADDR_W-1:0] burst_addr_reg;
  reg [     LEFT_W-1:0] burst_left_reg;
  reg [            2:0] burst_size_reg;
  reg [            1:0] burst_type_reg;
  reg [     WRAP_W-1:0] burst_wrap_reg;
  reg                   burst_keep_reg;  // first line visited again at the end
  reg [ `KMC_QOS_W-1:0] burst_qos_reg;  // masked by burst_valid_reg
  reg                   burst_urgent_reg;  // masked by burst_valid_reg
  reg [     USER_W-1:0] burst_user_reg;  // masked by burst_valid_reg

  // RUN SHAPE
  // The run length minus one and the burst end flag of the split state are
  // registered beside it, because the port wrapper and both buffers take
  // them late in the cycle. A run has at most 64 beats. A WRAP window of at
  // most a line never leaves the line, so the whole burst is one run.
  function automatic [OFFSET_W:0] run_shape;  // {burst end, beats minus one}
    input [1:0] burst_type;
    input [2:0] size;
    input [WRAP_W-OFFSET_W-1:0] wrap_lines;  // wrap window in whole lines
    input [OFFSET_W-1:0] at;
    input [LEFT_W-1:0] left;
    reg [SPAN_W-1:0] bound_span;
    reg [SPAN_W-1:0] bound_beats;
    reg ends;
    begin
      bound_span = {1'b1, {OFFSET_W{1'b0}}} - {1'b0, at & ~shape_mask(size)};
      bound_beats = bound_span >> size;
      ends = ((burst_type == `KMC_BURST_WRAP) && (wrap_lines == {(WRAP_W - OFFSET_W) {1'b0}})) ||
          (left <= {{(LEFT_W - SPAN_W) {1'b0}}, bound_beats});
      if (burst_type == `KMC_BURST_FIXED) begin
        run_shape = {left == {{(LEFT_W - 1) {1'b0}}, 1'b1}, {OFFSET_W{1'b0}}};
      end else if (ends) begin
        run_shape = {1'b1, left[OFFSET_W-1:0] - 1'b1};
      end else begin
        run_shape = {1'b0, bound_beats[OFFSET_W-1:0] - 1'b1};
      end
    end
  endfunction

  // Sizes above 32 bytes are illegal on this bus, so the top bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [OFFSET_W-1:0] shape_mask;
    input [2:0] size;
    reg [SPAN_W-1:0] size_bytes;
    begin
      size_bytes = {{(SPAN_W - 1) {1'b0}}, 1'b1} << size;
      shape_mask = size_bytes[OFFSET_W-1:0] - 1'b1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axi_axready = rst_n & accept_enable & ~pend_valid_reg & ~accept_hold;
  wire address_fire = s_axi_axvalid & s_axi_axready;

  // RUN OF THE CURRENT BURST
  reg [OFFSET_W-1:0] last_beat_reg;
  reg burst_end_reg;
  reg keep_reg;
  reg repeat_reg;

  wire is_fixed = (burst_type_reg == `KMC_BURST_FIXED);
  wire is_wrap = (burst_type_reg == `KMC_BURST_WRAP);
  wire [OFFSET_W-1:0] offset = burst_addr_reg[OFFSET_W-1:0];
  wire [OFFSET_W-1:0] size_mask = shape_mask(burst_size_reg);
  wire wrap_in_half = is_wrap & (burst_wrap_reg[WRAP_W-1:OFFSET_W-1] == {(WRAP_W - OFFSET_W + 1) {1'b0}});
  wire [SPAN_W-1:0] span = {1'b1, {OFFSET_W{1'b0}}} - {1'b0, offset & ~size_mask};
  wire burst_end = burst_end_reg;

  // NEXT ADDRESS
  wire [WRAP_W-1:0] aligned_low = burst_addr_reg[WRAP_W-1:0] & ~{{(WRAP_W - OFFSET_W) {1'b0}}, size_mask};
  wire [WRAP_W-1:0] wrapped_low = (aligned_low + {{(WRAP_W - SPAN_W) {1'b0}}, span}) & burst_wrap_reg;
  wire [WRAP_W-1:0] window_low = burst_addr_reg[WRAP_W-1:0] & ~burst_wrap_reg;
  wire [LINE_W-1:0] next_line = burst_addr_reg[`KMC_ADDR_W-1:OFFSET_W] + 1'b1;

  reg [`KMC_ADDR_W-1:0] next_addr;
  always @(*) begin
    if (is_fixed) begin
      next_addr = burst_addr_reg;
    end else if (is_wrap) begin
      next_addr = {burst_addr_reg[`KMC_ADDR_W-1:WRAP_W], wrapped_low | window_low};
    end else begin
      next_addr = {next_line, {OFFSET_W{1'b0}}};
    end
  end

  // BURST LOAD
  wire advance = run_take & burst_valid_reg;
  wire burst_free = ~burst_valid_reg | (advance & burst_end);
  wire load_burst = burst_free & (pend_valid_reg | address_fire);
  wire to_pend = address_fire & ~burst_free;

  wire [`KMC_ID_W-1:0] load_id = pend_valid_reg ? pend_id_reg : s_axi_axid;
  wire [`KMC_ADDR_W-1:0] load_addr = pend_valid_reg ? pend_addr_reg : s_axi_axaddr;
  wire [`KMC_LEN_W-1:0] load_len = pend_valid_reg ? pend_len_reg : s_axi_axlen;
  wire [2:0] load_size = pend_valid_reg ? pend_size_reg : s_axi_axsize;
  wire [1:0] load_burst_type = pend_valid_reg ? pend_burst_reg : s_axi_axburst;
  wire [`KMC_QOS_W-1:0] load_qos = pend_valid_reg ? pend_qos_reg : s_axi_axqos;
  wire load_urgent = pend_valid_reg ? pend_urgent_reg : s_axi_axurgent;
  wire [USER_W-1:0] load_user = pend_valid_reg ? pend_user_reg : s_axi_axuser;

  // Wrap window in bytes minus one. A legal WRAP burst is at most 16 beats of
  // 32 bytes, so only the low bits are kept.
  wire [LEFT_W-1:0] load_beats = {1'b0, load_len} + 1'b1;
  wire [LEFT_W+SPAN_W-1:0] load_window = {{SPAN_W{1'b0}}, load_beats} << load_size;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEFT_W+SPAN_W-1:0] load_wrap = load_window - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Left after the run: the run is last_beat_reg + 1 beats
  wire [LEFT_W-1:0] advance_left = burst_left_reg + ~{{(LEFT_W - OFFSET_W) {1'b0}}, last_beat_reg};
  wire [OFFSET_W:0] load_shape = run_shape(
      load_burst_type, load_size, load_wrap[WRAP_W-1:OFFSET_W], load_addr[OFFSET_W-1:0], load_beats
  );

  // A WRAP window of several lines that starts inside a line ends in that
  // same line, so its first and last runs share one line request.
  wire [OFFSET_W-1:0] load_start = load_addr[OFFSET_W-1:0] & ~shape_mask(load_size);
  wire load_keep = (load_burst_type == `KMC_BURST_WRAP) &&
      (load_wrap[WRAP_W-1:OFFSET_W] != {(WRAP_W - OFFSET_W) {1'b0}}) &&
      (load_start != {OFFSET_W{1'b0}});

  wire [OFFSET_W:0] advance_shape = run_shape(
      burst_type_reg,
      burst_size_reg,
      burst_wrap_reg[WRAP_W-1:OFFSET_W],
      next_addr[OFFSET_W-1:0],
      advance_left
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg  <= 1'b0;
      burst_valid_reg <= 1'b0;
    end else begin
      if (to_pend) begin
        pend_valid_reg <= 1'b1;
      end else if (burst_free) begin
        pend_valid_reg <= 1'b0;
      end
      if (burst_free) begin
        burst_valid_reg <= pend_valid_reg | address_fire;
      end
    end
  end

  // Split state
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_addr_reg  <= {`KMC_ADDR_W{1'b0}};
      pend_len_reg   <= {`KMC_LEN_W{1'b0}};
      pend_size_reg  <= 3'd0;
      pend_burst_reg <= 2'd0;
      burst_addr_reg <= {`KMC_ADDR_W{1'b0}};
      burst_left_reg <= {LEFT_W{1'b0}};
      burst_size_reg <= 3'd0;
      burst_type_reg <= 2'd0;
      burst_wrap_reg <= {WRAP_W{1'b0}};
      burst_keep_reg <= 1'b0;
      last_beat_reg  <= {OFFSET_W{1'b0}};
      burst_end_reg  <= 1'b0;
      keep_reg       <= 1'b0;
      repeat_reg     <= 1'b0;
    end else begin
      if (to_pend) begin
        pend_addr_reg  <= s_axi_axaddr;
        pend_len_reg   <= s_axi_axlen;
        pend_size_reg  <= s_axi_axsize;
        pend_burst_reg <= s_axi_axburst;
      end
      if (load_burst) begin
        burst_addr_reg <= load_addr;
        burst_left_reg <= load_beats;
        burst_size_reg <= load_size;
        burst_type_reg <= load_burst_type;
        burst_wrap_reg <= load_wrap[WRAP_W-1:0];
        burst_keep_reg <= load_keep;
        {burst_end_reg, last_beat_reg} <= load_shape;
        keep_reg <= load_keep;
        repeat_reg <= 1'b0;
      end else if (advance) begin
        burst_addr_reg <= next_addr;
        burst_left_reg <= advance_left;
        {burst_end_reg, last_beat_reg} <= advance_shape;
        keep_reg <= 1'b0;
        repeat_reg <= burst_keep_reg & advance_shape[OFFSET_W];
      end
    end
  end

  // Run fields
  always @(posedge clk) begin
    if (to_pend) begin
      pend_id_reg     <= s_axi_axid;
      pend_qos_reg    <= s_axi_axqos;
      pend_urgent_reg <= s_axi_axurgent;
      pend_user_reg   <= s_axi_axuser;
    end
    if (load_burst) begin
      burst_id_reg     <= load_id;
      burst_qos_reg    <= load_qos;
      burst_urgent_reg <= load_urgent;
      burst_user_reg   <= load_user;
    end
  end

  // RUN OUTPUT
  // A window inside one half is given from its start. Its beats all fall in
  // that half, and the half is all that the W buffer and the reorder buffer
  // take from a beat offset, so the order inside the window is free to them.

  assign run_valid     = burst_valid_reg;
  assign run_line      = burst_addr_reg[`KMC_ADDR_W-1:OFFSET_W];
  assign run_offset    = wrap_in_half ? (offset & ~burst_wrap_reg[OFFSET_W-1:0]) : offset;
  assign run_size      = burst_size_reg;
  assign run_last_beat = last_beat_reg;
  assign run_burst_end = burst_end;
  assign run_keep      = keep_reg;
  assign run_repeat    = repeat_reg;
  assign run_id        = burst_id_reg;
  assign run_qos       = burst_qos_reg;
  assign run_urgent    = burst_urgent_reg;
  assign run_user      = burst_user_reg;

endmodule
