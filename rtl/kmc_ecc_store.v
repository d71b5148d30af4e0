// Check-byte RAM of the cache, with its write-back reads.
`include "kmc_defs.vh"

module kmc_ecc_store #(
    parameter CIDX_W    = 5,
    parameter WBQ_PTR_W = 2
) (
    input wire clk,
    input wire rst_n,

    // WRITE-BACKS POPPED FROM THE INTERNAL QUEUE
    input  wire                      wb_push,
    input  wire [        CIDX_W-1:0] wb_index,
    input  wire [`KMC_WRQ_IDX_W-1:0] wb_slot,
    output wire                      snap_read,
    output wire                      snap_half,
    output wire [        CIDX_W-1:0] snap_index,
    input  wire [   `KMC_STRB_W-1:0] snap_dirty,
    output wire                      wb_read_done,

    // WRITE-BACK BEATS INTO THE WRITE BUFFER
    output wire                      ib_valid,
    output wire                      ib_half,
    output wire [`KMC_WRQ_IDX_W-1:0] ib_slot,
    output wire [   `KMC_DATA_W-1:0] ib_data,
    output wire [   `KMC_STRB_W-1:0] ib_mask,
    input  wire                      ib_ready,

    // RETURN PATH
    input  wire                        look_valid,
    input  wire [          CIDX_W-1:0] look_index,
    input  wire [  `KMC_ECC_SUB_W-1:0] look_sub,
    output wire [`KMC_ECC_CHECK_W-1:0] look_check,
    input  wire                        fill_valid,
    input  wire [          CIDX_W-1:0] fill_index,
    input  wire                        fill_half,
    input  wire [     `KMC_DATA_W-1:0] fill_data,
    input  wire [     `KMC_STRB_W-1:0] fill_lanes,
    input  wire                        upd_valid,
    input  wire [          CIDX_W-1:0] upd_index,
    input  wire [  `KMC_ECC_SUB_W-1:0] upd_sub,
    input  wire [`KMC_ECC_CHECK_W-1:0] upd_check,
    input  wire [  `KMC_ECC_WORDS-1:0] upd_words,
    output wire                        upd_ready,
    output wire [     `KMC_STRB_W-1:0] wr_lanes
);

  localparam ENTRIES = 1 << CIDX_W;
  localparam HALF_BYTES = `KMC_STRB_W;
  localparam DATA_W = `KMC_DATA_W;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam SUB_W = `KMC_ECC_SUB_W;
  localparam HALF_SUB_W = SUB_W - 1;
  localparam HALF_LINES = 1 << HALF_SUB_W;  // data lines of one RAM row
  localparam WORDS = `KMC_ECC_WORDS;
  localparam CHECK_W = `KMC_ECC_CHECK_W;
  localparam ROW_ADDR_W = CIDX_W + 1;
  localparam WBQ_DEPTH = 1 << WBQ_PTR_W;
  localparam WBQ_W = CIDX_W + SLOT_W;
  localparam BEAT_PTR_W = 1;
  localparam BEAT_DEPTH = 1 << BEAT_PTR_W;
  localparam BEAT_W = SLOT_W + 1 + HALF_BYTES + DATA_W;

  // WRITE-BACK READS
  // A popped write-back waits here for two RAM reads in cycles without a
  // lookup. Each read takes the dirty bytes of its half as the mask and
  // clears them, and its beat leaves through a two-beat buffer.
  reg [WBQ_W-1:0] wbq_reg[0:WBQ_DEPTH-1];  // masked by wbq_empty
  wire [WBQ_PTR_W-1:0] wbq_wr_addr;
  wire [WBQ_PTR_W-1:0] wbq_rd_addr;
  wire wbq_empty;
  reg snap_half_reg;
  reg snap_done_reg;
  reg [SLOT_W-1:0] snap_slot_reg;  // masked by snap_done_reg
  reg snap_beat_half_reg;  // masked by snap_done_reg
  reg [HALF_BYTES-1:0] snap_mask_reg;  // masked by snap_done_reg
  reg [BEAT_W-1:0] beat_reg[0:BEAT_DEPTH-1];  // masked by beat_empty
  wire [BEAT_PTR_W-1:0] beat_wr_addr;
  wire [BEAT_PTR_W-1:0] beat_rd_addr;
  wire beat_empty;
  wire [BEAT_PTR_W:0] beat_count;
  wire [DATA_W-1:0] ram_out;

  wire [WBQ_W-1:0] wbq_head = wbq_reg[wbq_rd_addr];
  wire [SLOT_W-1:0] snap_slot = wbq_head[SLOT_W-1:0];
  wire beat_valid = ~beat_empty;
  wire [BEAT_W-1:0] beat_head = beat_reg[beat_rd_addr];
  wire beat_pop = beat_valid & ib_ready;
  wire [BEAT_PTR_W:0] beat_held = beat_count - {{BEAT_PTR_W{1'b0}}, beat_pop} + {{BEAT_PTR_W{1'b0}}, snap_done_reg};

  assign snap_index = wbq_head[SLOT_W+:CIDX_W];
  assign snap_read = ~wbq_empty & ~look_valid & (beat_held < BEAT_DEPTH[BEAT_PTR_W:0]);
  assign snap_half = snap_half_reg;
  assign wb_read_done = snap_read & snap_half;

  /* verilator lint_off UNUSEDSIGNAL */
  // The write-back launch keeps its own count, and the beat buffer is
  // judged from its count
  wire wbq_full;
  wire [WBQ_PTR_W:0] wbq_count;
  wire beat_full;
  /* verilator lint_on UNUSEDSIGNAL */

  kmc_fifo_ptr #(
      .ADDR_W(WBQ_PTR_W)
  ) u_wbq_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .push(wb_push),
      .pop(wb_read_done),
      .wr_addr(wbq_wr_addr),
      .rd_addr(wbq_rd_addr),
      .empty(wbq_empty),
      .full(wbq_full),
      .count(wbq_count)
  );

  kmc_fifo_ptr #(
      .ADDR_W(BEAT_PTR_W)
  ) u_beat_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .push(snap_done_reg),
      .pop(beat_pop),
      .wr_addr(beat_wr_addr),
      .rd_addr(beat_rd_addr),
      .empty(beat_empty),
      .full(beat_full),
      .count(beat_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_half_reg <= 1'b0;
      snap_done_reg <= 1'b0;
    end else begin
      if (snap_read) snap_half_reg <= ~snap_half_reg;
      snap_done_reg <= snap_read;
    end
    if (wb_push) wbq_reg[wbq_wr_addr] <= {wb_index, wb_slot};
    if (snap_read) begin
      snap_slot_reg <= snap_slot;
      snap_beat_half_reg <= snap_half;
      snap_mask_reg <= snap_dirty;
    end
    if (snap_done_reg)
      beat_reg[beat_wr_addr] <= {snap_slot_reg, snap_beat_half_reg, snap_mask_reg, ram_out};
  end

  assign ib_valid = beat_valid;
  assign ib_slot  = beat_head[1+HALF_BYTES+DATA_W+:SLOT_W];
  assign ib_half  = beat_head[HALF_BYTES+DATA_W];
  assign ib_mask  = beat_head[DATA_W+:HALF_BYTES];
  assign ib_data  = beat_head[DATA_W-1:0];

  // CACHE RAM
  // Row {entry, half} holds 32 check bytes, and the byte enables of the
  // register files let a fill or an update write only its own bytes.
  wire [ROW_ADDR_W-1:0] rd_addr = look_valid ? {look_index, look_sub[SUB_W-1]} : {snap_index, snap_half};
  wire rd_enable = look_valid | snap_read;
  wire [ROW_ADDR_W-1:0] wr_addr = fill_valid ? {fill_index, fill_half} : {upd_index, upd_sub[SUB_W-1]};
  wire [HALF_SUB_W-1:0] upd_line = upd_sub[HALF_SUB_W-1:0];
  wire [HALF_BYTES-1:0] upd_lanes = {{(HALF_BYTES - WORDS) {1'b0}}, upd_words} << (upd_line * WORDS);
  wire upd_apply = upd_valid & ~fill_valid;
  wire [DATA_W-1:0] wr_data = fill_valid ? fill_data : {HALF_LINES{upd_check}};
  wire [DATA_W-1:0] ram_row;

  assign wr_lanes  = fill_valid ? fill_lanes : upd_apply ? upd_lanes : {HALF_BYTES{1'b0}};
  assign upd_ready = ~fill_valid;

  kmc_ram_1r1w #(
      .DEPTH (2 * ENTRIES),
      .WIDTH (DATA_W),
      .ADDR_W(ROW_ADDR_W)
  ) u_ram (
      .clk           (clk),
      .wr_enable     (fill_valid | upd_apply),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_byte_enable(wr_lanes),
      .rd_enable     (rd_enable),
      .rd_addr       (rd_addr),
      .rd_data       (ram_row)
  );

  // Bypass of a write to the row being read in the same cycle, because the
  // register file returns the old row
  reg [HALF_BYTES-1:0] bypass_lanes_reg;
  reg [    DATA_W-1:0] bypass_data_reg;  // masked by bypass_lanes_reg
  reg [HALF_SUB_W-1:0] look_sub_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_lanes_reg <= {HALF_BYTES{1'b0}};
      look_sub_reg     <= {HALF_SUB_W{1'b0}};
    end else begin
      bypass_lanes_reg <= (rd_enable && rd_addr == wr_addr) ? wr_lanes : {HALF_BYTES{1'b0}};
      look_sub_reg     <= look_sub[HALF_SUB_W-1:0];
    end
    bypass_data_reg <= wr_data;
  end

  genvar lane;
  generate
    for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin : g_lane
      assign ram_out[lane*8+:8] = bypass_lanes_reg[lane] ? bypass_data_reg[lane*8+:8] : ram_row[lane*8+:8];
    end
  endgenerate

  assign look_check = ram_out[look_sub_reg*CHECK_W+:CHECK_W];

endmodule
