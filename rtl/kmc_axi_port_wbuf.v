// Write line buffer, write beats to the channels and per-ID write responses.
`include "kmc_defs.vh"

module kmc_axi_port_wbuf #(
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire accept_enable,

    // BURST TABLE
    input  wire                 aw_fire,
    input  wire [`KMC_ID_W-1:0] aw_id,
    output reg                  burst_available,
    output reg  [          2:0] burst_pick,

    // RUNS FROM THE WRITE SPLITTER
    input  wire                        run_valid,
    input  wire [`KMC_LINE_ADDR_W-1:0] run_line,
    input  wire [                 5:0] run_offset,
    input  wire [                 2:0] run_size,
    input  wire [                 5:0] run_last_beat,
    input  wire                        run_burst_end,
    input  wire                        run_keep,
    input  wire                        run_repeat,
    input  wire [      `KMC_QOS_W-1:0] run_qos,
    input  wire                        run_urgent,
    input  wire [                 2:0] run_burst,
    output wire                        run_take,

    // AXI WRITE DATA
    input  wire [`KMC_DATA_W-1:0] s_axi_wdata,
    input  wire [`KMC_STRB_W-1:0] s_axi_wstrb,
    input  wire                   s_axi_wvalid,
    output wire                   s_axi_wready,

    // FILLED LINES TO THE MAP STAGE
    output wire                        line_valid,
    output wire [`KMC_LINE_ADDR_W-1:0] line_addr,
    output wire [                 2:0] line_entry,
    output wire [      `KMC_QOS_W-1:0] line_qos,
    output wire                        line_urgent,
    output wire [`KMC_LINE_MASK_W-1:0] line_mask,
    input  wire                        line_take,
    input  wire                        line_decerr,

    // GRANTED LINES AND THEIR BEATS
    input  wire [            NUM_CHANNELS-1:0] grant_valid,
    input  wire [          NUM_CHANNELS*3-1:0] grant_entry,
    output wire [            NUM_CHANNELS-1:0] wd_valid,
    output wire [NUM_CHANNELS*`KMC_DATA_W-1:0] wd_data,
    output wire [NUM_CHANNELS*`KMC_STRB_W-1:0] wd_strb,

    // LINES DONE
    input wire [            NUM_CHANNELS-1:0] wdone_valid,
    input wire [ NUM_CHANNELS*`KMC_TAG_W-1:0] wdone_tag,
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] wdone_resp,

    // AXI WRITE RESPONSE
    output wire [  `KMC_ID_W-1:0] s_axi_bid,
    output wire [`KMC_RESP_W-1:0] s_axi_bresp,
    output wire                   s_axi_bvalid,
    input  wire                   s_axi_bready
);

  localparam ENTRIES = 8;
  localparam ENTRY_W = 3;
  localparam BURSTS = 8;
  localparam BURST_W = 3;
  localparam PENDING_W = 4;
  localparam OFFSET_W = 6;
  localparam HALF_BIT = 5;
  localparam LINE_W = `KMC_LINE_ADDR_W;
  localparam LINE_BITS = `KMC_LINE_BYTES * 8;
  localparam DONE_W = `KMC_QOS_W + 1 + ENTRY_W + LINE_W;
  localparam DONE_BODY_ADDR_W = 3;

  // LINE ENTRIES
  reg [ENTRIES-1:0] entry_alloc_reg;
  reg [ENTRIES-1:0] entry_sent_reg;
  reg [ENTRIES-1:0] entry_done_reg;
  reg [BURST_W-1:0] entry_burst_reg[0:ENTRIES-1];
  wire [ENTRIES*`KMC_LINE_MASK_W-1:0] entry_mask;
  wire [ENTRIES*LINE_BITS-1:0] entry_data;

  // FILL REGISTER
  reg fill_valid_reg;
  reg [ENTRY_W-1:0] fill_entry_reg;
  reg [OFFSET_W-1:0] fill_offset_reg;
  reg [2:0] fill_size_reg;
  reg [OFFSET_W-1:0] fill_remaining_reg;  // beats still to come minus one
  reg [LINE_W-1:0] fill_line_reg;  // masked by fill_valid_reg
  reg [`KMC_QOS_W-1:0] fill_qos_reg;  // masked by fill_valid_reg
  reg fill_urgent_reg;  // masked by fill_valid_reg
  reg fill_keep_reg;  // line waits for the repeat run of its burst
  reg [ENTRY_W-1:0] keep_entry_reg;  // entry of the last kept line

  // BURST TABLE
  reg [BURSTS-1:0] burst_valid_reg;
  reg [BURSTS-1:0] burst_split_done_reg;
  reg [BURSTS-1:0] burst_decerr_reg;
  reg [BURSTS-1:0] burst_slverr_reg;
  reg [`KMC_ID_W-1:0] burst_id_reg[0:BURSTS-1];
  reg [BURSTS-1:0] burst_dep_reg[0:BURSTS-1];
  reg [PENDING_W-1:0] burst_pending_reg[0:BURSTS-1];
  reg [BURST_W-1:0] last_burst_reg;

  // B OUTPUT
  reg b_valid_reg;
  reg [`KMC_ID_W-1:0] b_id_reg;  // masked by b_valid_reg
  reg [`KMC_RESP_W-1:0] b_resp_reg;  // masked by b_valid_reg

  integer e;
  integer b;
  integer c;
  integer n;

  // LOWEST FREE SLOT
  // The burst table is as deep as the entry table, so this search serves both.
  function automatic [ENTRY_W:0] first_free;
    input [ENTRIES-1:0] used;
    integer slot;
    begin
      first_free = {(ENTRY_W + 1) {1'b0}};
      for (slot = ENTRIES - 1; slot >= 0; slot = slot - 1) begin
        if (!used[slot]) first_free = {1'b1, slot[ENTRY_W-1:0]};
      end
    end
  endfunction

  // ENTRY PICK
  reg [ENTRY_W-1:0] entry_pick;
  reg entry_available;

  always @(*) begin
    {entry_available, entry_pick} = first_free(entry_alloc_reg);
  end

  // FILL
  assign s_axi_wready = rst_n & accept_enable & fill_valid_reg;
  wire w_fire = s_axi_wvalid & s_axi_wready;
  wire fill_complete = w_fire & (fill_remaining_reg == {OFFSET_W{1'b0}});
  wire fill_free = ~fill_valid_reg | fill_complete;
  assign run_take = fill_free & run_valid & entry_available;

  // A repeat run fills the entry of its burst's first run and takes none of
  // its own. It still waits for a free entry, which keeps run_take as it is
  // and costs a wait only while all eight entries are taken.
  wire entry_start = run_take & ~run_repeat;

  wire fill_half = fill_offset_reg[HALF_BIT];
  // Sizes above 32 bytes are illegal, so the top bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OFFSET_W:0] step_wide = {{OFFSET_W{1'b0}}, 1'b1} << fill_size_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFFSET_W-1:0] step = step_wide[OFFSET_W-1:0];
  wire [OFFSET_W-1:0] next_offset = (fill_offset_reg & ~(step - 1'b1)) + step;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else if (fill_free) begin
      fill_valid_reg <= run_take;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_entry_reg     <= {ENTRY_W{1'b0}};
      fill_offset_reg    <= {OFFSET_W{1'b0}};
      fill_size_reg      <= 3'd0;
      fill_remaining_reg <= {OFFSET_W{1'b0}};
      fill_keep_reg      <= 1'b0;
      keep_entry_reg     <= {ENTRY_W{1'b0}};
    end else if (run_take) begin
      fill_entry_reg     <= run_repeat ? keep_entry_reg : entry_pick;
      fill_offset_reg    <= run_offset;
      fill_size_reg      <= run_size;
      fill_remaining_reg <= run_last_beat;
      fill_keep_reg      <= run_keep;
      if (run_keep) begin
        keep_entry_reg <= entry_pick;
      end
    end else if (w_fire) begin
      fill_offset_reg    <= next_offset;
      fill_remaining_reg <= fill_remaining_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (run_take) begin
      fill_line_reg   <= run_line;
      fill_qos_reg    <= run_qos;
      fill_urgent_reg <= run_urgent;
    end
  end

  // LINE DATA AND MASK
  // Every byte of a line keeps its own enable in plain registers. As one
  // array written lane by lane, the buffer would get a write port per lane,
  // which the synthesis memory passes do not finish in reasonable time.
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (!rst_n) begin
        entry_burst_reg[e] <= {BURST_W{1'b0}};
      end else if (entry_start && entry_pick == e[ENTRY_W-1:0]) begin
        entry_burst_reg[e] <= run_burst;
      end
    end
  end

  wire [`KMC_LINE_MASK_W-1:0] lane_bytes = fill_half ? {s_axi_wstrb, {`KMC_STRB_W{1'b0}}} :
                                                        {{`KMC_STRB_W{1'b0}}, s_axi_wstrb};
  wire [LINE_BITS-1:0] lane_data = {2{s_axi_wdata}};
  wire [LINE_BITS-1:0] lane_bits;

  genvar line_entry_index;
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `KMC_LINE_MASK_W; byte_index = byte_index + 1) begin : g_byte
      assign lane_bits[byte_index*8+:8] = {8{lane_bytes[byte_index]}};
    end

    for (
        line_entry_index = 0; line_entry_index < ENTRIES; line_entry_index = line_entry_index + 1
    ) begin : g_line
      wire start = entry_start & (entry_pick == line_entry_index);
      wire fill = w_fire & (fill_entry_reg == line_entry_index);
      reg [`KMC_LINE_MASK_W-1:0] mask_reg;  // masked by entry_alloc_reg
      reg [LINE_BITS-1:0] data_reg;  // masked by entry_alloc_reg

      always @(posedge clk) begin
        if (start) begin
          mask_reg <= {`KMC_LINE_MASK_W{1'b0}};
        end else if (fill) begin
          mask_reg <= mask_reg | lane_bytes;
          data_reg <= (data_reg & ~lane_bits) | (lane_data & lane_bits);
        end
      end

      assign entry_mask[line_entry_index*`KMC_LINE_MASK_W+:`KMC_LINE_MASK_W] = mask_reg;
      assign entry_data[line_entry_index*LINE_BITS+:LINE_BITS] = data_reg;
    end
  endgenerate

  // FILLED LINES
  wire [DONE_W-1:0] done_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DONE_BODY_ADDR_W:0] done_count;  // never full, one place per entry
  /* verilator lint_on UNUSEDSIGNAL */

  kmc_axi_port_fifo #(
      .WIDTH      (DONE_W),
      .BODY_ADDR_W(DONE_BODY_ADDR_W)
  ) u_filled (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fill_complete & ~fill_keep_reg),
      .push_data ({fill_qos_reg, fill_urgent_reg, fill_entry_reg, fill_line_reg}),
      .pop       (line_take),
      .head_valid(line_valid),
      .head_data (done_head),
      .count     (done_count)
  );

  assign line_addr   = done_head[LINE_W-1:0];
  assign line_entry  = done_head[LINE_W+:ENTRY_W];
  assign line_urgent = done_head[LINE_W+ENTRY_W];
  assign line_qos    = done_head[LINE_W+ENTRY_W+1+:`KMC_QOS_W];
  assign line_mask   = entry_mask[line_entry*`KMC_LINE_MASK_W+:`KMC_LINE_MASK_W];

  // BEATS TO THE CHANNELS
  reg [NUM_CHANNELS-1:0] first_valid_reg;
  reg [NUM_CHANNELS-1:0] second_valid_reg;
  reg [ENTRY_W-1:0] first_entry_reg[0:NUM_CHANNELS-1];
  reg [ENTRY_W-1:0] second_entry_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] wd_valid_reg;
  reg [`KMC_DATA_W-1:0] wd_data_reg[0:NUM_CHANNELS-1];
  reg [`KMC_STRB_W-1:0] wd_strb_reg[0:NUM_CHANNELS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg  <= {NUM_CHANNELS{1'b0}};
      second_valid_reg <= {NUM_CHANNELS{1'b0}};
      wd_valid_reg     <= {NUM_CHANNELS{1'b0}};
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        wd_data_reg[c] <= {`KMC_DATA_W{1'b0}};
        wd_strb_reg[c] <= {`KMC_STRB_W{1'b0}};
      end
    end else begin
      first_valid_reg  <= grant_valid;
      second_valid_reg <= first_valid_reg;
      wd_valid_reg     <= first_valid_reg | second_valid_reg;
      // Idle beats are zero because the top level ORs the ports together
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (first_valid_reg[c]) begin
          wd_data_reg[c] <= entry_data[first_entry_reg[c]*LINE_BITS+:`KMC_DATA_W];
          wd_strb_reg[c] <= entry_mask[first_entry_reg[c]*`KMC_LINE_MASK_W+:`KMC_STRB_W];
        end else if (second_valid_reg[c]) begin
          wd_data_reg[c] <= entry_data[second_entry_reg[c]*LINE_BITS+`KMC_DATA_W+:`KMC_DATA_W];
          wd_strb_reg[c] <= entry_mask[second_entry_reg[c]*`KMC_LINE_MASK_W+`KMC_STRB_W+:`KMC_STRB_W];
        end else begin
          wd_data_reg[c] <= {`KMC_DATA_W{1'b0}};
          wd_strb_reg[c] <= {`KMC_STRB_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (!rst_n) begin
        first_entry_reg[c]  <= {ENTRY_W{1'b0}};
        second_entry_reg[c] <= {ENTRY_W{1'b0}};
      end else begin
        first_entry_reg[c]  <= grant_entry[c*ENTRY_W+:ENTRY_W];
        second_entry_reg[c] <= first_entry_reg[c];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_CHANNELS; g = g + 1) begin : g_wd
      assign wd_valid[g] = wd_valid_reg[g];
      assign wd_data[g*`KMC_DATA_W+:`KMC_DATA_W] = wd_data_reg[g];
      assign wd_strb[g*`KMC_STRB_W+:`KMC_STRB_W] = wd_strb_reg[g];
    end
  endgenerate

  // ENTRY STATE
  // An entry stays allocated until its beats were sent and its done came
  // back, so a done tag always names the line that was sent.
  wire drop_line = line_take & line_decerr;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_alloc_reg <= {ENTRIES{1'b0}};
      entry_sent_reg  <= {ENTRIES{1'b0}};
      entry_done_reg  <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (entry_start && entry_pick == e[ENTRY_W-1:0]) begin
          entry_alloc_reg[e] <= 1'b1;
          entry_sent_reg[e]  <= 1'b0;
          entry_done_reg[e]  <= 1'b0;
        end else if (entry_sent_reg[e] && entry_done_reg[e]) begin
          entry_alloc_reg[e] <= 1'b0;
          entry_sent_reg[e]  <= 1'b0;
          entry_done_reg[e]  <= 1'b0;
        end else begin
          if (drop_line && line_entry == e[ENTRY_W-1:0]) begin
            entry_sent_reg[e] <= 1'b1;
            entry_done_reg[e] <= 1'b1;
          end
          for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
            if (second_valid_reg[c] && second_entry_reg[c] == e[ENTRY_W-1:0]) begin
              entry_sent_reg[e] <= 1'b1;
            end
            if (wdone_valid[c] && wdone_tag[c*`KMC_TAG_W+:ENTRY_W] == e[ENTRY_W-1:0]) begin
              entry_done_reg[e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // BURST PICK
  always @(*) begin
    {burst_available, burst_pick} = first_free(burst_valid_reg);
  end

  // RESPONSE PICK
  reg [ BURSTS-1:0] eligible;
  reg [BURST_W-1:0] response_pick;
  reg [BURST_W-1:0] rotated;

  always @(*) begin
    for (b = 0; b < BURSTS; b = b + 1) begin
      eligible[b] = burst_valid_reg[b] & burst_split_done_reg[b]
                & (burst_pending_reg[b] == {PENDING_W{1'b0}})
                & (burst_dep_reg[b] == {BURSTS{1'b0}});
    end
    response_pick = last_burst_reg;
    for (b = BURSTS - 1; b >= 0; b = b - 1) begin
      rotated = last_burst_reg + 1'b1 + b[BURST_W-1:0];
      if (eligible[rotated]) begin
        response_pick = rotated;
      end
    end
  end

  wire b_load = (~b_valid_reg | s_axi_bready) & (eligible != {BURSTS{1'b0}});
  reg [BURSTS-1:0] retire;

  always @(*) begin
    for (b = 0; b < BURSTS; b = b + 1) begin
      retire[b] = b_load && (response_pick == b[BURST_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg    <= 1'b0;
      last_burst_reg <= {BURST_W{1'b0}};
    end else if (b_load) begin
      b_valid_reg    <= 1'b1;
      last_burst_reg <= response_pick;
    end else if (s_axi_bready) begin
      b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_id_reg <= burst_id_reg[response_pick];
      if (burst_decerr_reg[response_pick]) begin
        b_resp_reg <= `KMC_RESP_DECERR;
      end else if (burst_slverr_reg[response_pick]) begin
        b_resp_reg <= `KMC_RESP_SLVERR;
      end else begin
        b_resp_reg <= `KMC_RESP_OKAY;
      end
    end
  end

  assign s_axi_bvalid = b_valid_reg;
  assign s_axi_bid    = b_id_reg;
  assign s_axi_bresp  = b_resp_reg;

  // BURST STATE
  reg [PENDING_W-1:0] done_lines[0:BURSTS-1];
  reg [BURSTS-1:0] slverr_seen;
  reg [BURSTS-1:0] decerr_seen;
  reg [`KMC_RESP_W-1:0] resp;

  always @(*) begin
    for (b = 0; b < BURSTS; b = b + 1) begin
      done_lines[b]  = {PENDING_W{1'b0}};
      slverr_seen[b] = 1'b0;
      decerr_seen[b] = drop_line && (entry_burst_reg[line_entry] == b[BURST_W-1:0]);
      if (decerr_seen[b]) begin
        done_lines[b] = done_lines[b] + 1'b1;
      end
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        resp = wdone_resp[c*`KMC_RESP_W+:`KMC_RESP_W];
        if (wdone_valid[c]
                    && entry_burst_reg[wdone_tag[c*`KMC_TAG_W+:ENTRY_W]] == b[BURST_W-1:0]) begin
          done_lines[b] = done_lines[b] + 1'b1;
          if (resp == `KMC_RESP_SLVERR) begin
            slverr_seen[b] = 1'b1;
          end
          if (resp == `KMC_RESP_DECERR) begin
            decerr_seen[b] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_reg <= {BURSTS{1'b0}};
    end else begin
      for (b = 0; b < BURSTS; b = b + 1) begin
        if (aw_fire && burst_pick == b[BURST_W-1:0]) begin
          burst_valid_reg[b] <= 1'b1;
        end else if (retire[b]) begin
          burst_valid_reg[b] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BURSTS; b = b + 1) begin
      if (!rst_n) begin
        burst_id_reg[b]         <= {`KMC_ID_W{1'b0}};
        burst_split_done_reg[b] <= 1'b0;
        burst_decerr_reg[b]     <= 1'b0;
        burst_slverr_reg[b]     <= 1'b0;
        burst_pending_reg[b]    <= {PENDING_W{1'b0}};
        burst_dep_reg[b]        <= {BURSTS{1'b0}};
      end else if (aw_fire && burst_pick == b[BURST_W-1:0]) begin
        burst_id_reg[b]         <= aw_id;
        burst_split_done_reg[b] <= 1'b0;
        burst_decerr_reg[b]     <= 1'b0;
        burst_slverr_reg[b]     <= 1'b0;
        burst_pending_reg[b]    <= {PENDING_W{1'b0}};
        for (n = 0; n < BURSTS; n = n + 1) begin
          burst_dep_reg[b][n] <= burst_valid_reg[n] & ~retire[n] & (burst_id_reg[n] == aw_id);
        end
      end else begin
        burst_pending_reg[b] <= burst_pending_reg[b]
                    + {{(PENDING_W - 1) {1'b0}}, entry_start && run_burst == b[BURST_W-1:0]}
                    - done_lines[b];
        if (run_take && run_burst == b[BURST_W-1:0] && run_burst_end) begin
          burst_split_done_reg[b] <= 1'b1;
        end
        if (decerr_seen[b]) begin
          burst_decerr_reg[b] <= 1'b1;
        end
        if (slverr_seen[b]) begin
          burst_slverr_reg[b] <= 1'b1;
        end
        for (n = 0; n < BURSTS; n = n + 1) begin
          if (retire[n]) begin
            burst_dep_reg[b][n] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
