// Background scrub of one channel, one line in flight at a time.
`include "kmc_defs.vh"

module kmc_ecc_scrub #(
    parameter CIDX_W = 5,
    parameter LINE_W = `KMC_LINE_W
) (
    input wire clk,
    input wire rst_n,
    input wire ecc_on,

    // SETTINGS
    input wire                           scrub_enable,
    input wire [`KMC_ECC_INTERVAL_W-1:0] scrub_interval,
    input wire [         `KMC_ROW_W-1:0] first_row,
    input wire [         `KMC_ROW_W-1:0] last_row,

    // CACHE LOOKUP IN A CYCLE WITHOUT A GRANT
    output wire              look_req,
    output wire [LINE_W-1:0] look_line,
    input  wire              look_taken,
    input  wire [CIDX_W-1:0] look_index,

    // WRITE-BACK ENTRY
    output wire                      wb_req_valid,
    output wire [        LINE_W-1:0] wb_req_line,
    output wire [        CIDX_W-1:0] wb_req_index,
    input  wire                      wb_req_taken,
    input  wire                      wb_slot_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] wb_slot,

    // SCRUB READ INTO THE WRITE-BACK ENTRY
    output wire                      read_req_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] read_req_slot,
    output wire [        CIDX_W-1:0] read_req_index,
    output wire [        LINE_W-1:0] read_req_line,
    input  wire                      read_req_taken,
    input  wire                      read_inserted,

    // WRITE INSERTS
    input wire              write_ins_valid,
    input wire [LINE_W-1:0] write_ins_line,

    // DECODED BEATS AND MERGE
    input  wire                      beat_valid,
    input  wire                      beat_bad,
    input  wire                      beat_fixed,
    input  wire                      merge_done_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] merge_done_slot,
    output wire                      scrub_slot_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] scrub_slot,
    output wire                      scrub_keep,

    // CACHE PIN OF A RETIRED WRITE-BACK
    output wire              unpin_valid,
    output wire [CIDX_W-1:0] unpin_index,

    // EVENTS
    output wire ev_scrub_corr,
    output wire ev_scrub_drop
);

  localparam ROW_W = `KMC_ROW_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam RANK_W = `KMC_RANK_W;
  localparam LCOL_W = `KMC_LCOL_W;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam INTERVAL_W = `KMC_ECC_INTERVAL_W;
  localparam [LCOL_W-1:0] LAST_DATA_COL = `KMC_ECC_LCOL_FIRST - 1'b1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_LOOK = 3'd1;
  localparam [STATE_W-1:0] STATE_ENTRY = 3'd2;
  localparam [STATE_W-1:0] STATE_SLOT = 3'd3;
  localparam [STATE_W-1:0] STATE_READ = 3'd4;
  localparam [STATE_W-1:0] STATE_MERGE = 3'd5;

  // LINE POINTER
  reg [RANK_W-1:0] rank_reg;
  reg [BANK_W-1:0] bank_reg;
  reg [ROW_W-1:0] row_reg;
  reg [LCOL_W-1:0] lcol_reg;

  // SCRUB IN FLIGHT
  reg [STATE_W-1:0] state_reg;
  reg [INTERVAL_W-1:0] wait_reg;
  reg [CIDX_W-1:0] index_reg;  // masked by state_reg
  reg [SLOT_W-1:0] slot_reg;  // masked by state_reg
  reg raced_reg;  // a write of the line was inserted after the scrub read
  reg read_in_reg;
  reg bad_reg;
  reg fixed_reg;
  reg corr_reg;
  reg drop_reg;

  wire [LINE_W-1:0] line;

  assign line[`KMC_LINE_RANK] = rank_reg;
  assign line[`KMC_LINE_BANK] = bank_reg;
  assign line[`KMC_LINE_ROW]  = row_reg;
  assign line[`KMC_LINE_LCOL] = lcol_reg;
  wire rate_due = wait_reg >= scrub_interval;
  wire start = ecc_on & scrub_enable & rate_due & (state_reg == STATE_IDLE);
  wire our_merge = merge_done_valid & (state_reg == STATE_MERGE) & (merge_done_slot == slot_reg);

  // The internal port inserts only in cycles without a grant, so a write
  // seen from the cycle after the read's insert is younger than the read
  wire raced_now = read_in_reg & write_ins_valid & (write_ins_line == line);
  wire keep = ~bad_reg & ~raced_reg & ~raced_now & fixed_reg;

  // Column first, then bank, rank and row, so a row stays open for 28 reads
  wire last_col = lcol_reg == LAST_DATA_COL;
  wire last_bank = &bank_reg;
  wire last_rank = &rank_reg;
  // A last row below the first one scrubs the first row alone
  wire [ROW_W-1:0] end_row = (last_row < first_row) ? first_row : last_row;
  wire row_wrap = (row_reg >= end_row) | (row_reg < first_row);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= STATE_IDLE;
      wait_reg    <= {INTERVAL_W{1'b0}};
      rank_reg    <= {RANK_W{1'b0}};
      bank_reg    <= {BANK_W{1'b0}};
      row_reg     <= {ROW_W{1'b0}};
      lcol_reg    <= {LCOL_W{1'b0}};
      raced_reg   <= 1'b0;
      read_in_reg <= 1'b0;
      bad_reg     <= 1'b0;
      fixed_reg   <= 1'b0;
      corr_reg    <= 1'b0;
      drop_reg    <= 1'b0;
    end else begin
      corr_reg <= our_merge & keep;
      drop_reg <= our_merge & ~keep & (fixed_reg | bad_reg);

      // Rate timer
      if (start) wait_reg <= {INTERVAL_W{1'b0}};
      else if (!rate_due) wait_reg <= wait_reg + 1'b1;

      case (state_reg)
        STATE_IDLE:  if (start) state_reg <= STATE_LOOK;
        STATE_LOOK:  if (look_taken) state_reg <= STATE_ENTRY;
        STATE_ENTRY: if (wb_req_taken) state_reg <= STATE_SLOT;
        STATE_SLOT:  if (wb_slot_valid) state_reg <= STATE_READ;
        STATE_READ:  if (read_req_taken) state_reg <= STATE_MERGE;
        STATE_MERGE: if (our_merge) state_reg <= STATE_IDLE;
        default:     state_reg <= STATE_IDLE;
      endcase

      if (state_reg == STATE_IDLE) begin
        raced_reg   <= 1'b0;
        read_in_reg <= 1'b0;
        bad_reg     <= 1'b0;
        fixed_reg   <= 1'b0;
      end else begin
        raced_reg   <= raced_reg | raced_now;
        read_in_reg <= read_in_reg | read_inserted;
        bad_reg     <= bad_reg | (beat_valid & beat_bad);
        fixed_reg   <= fixed_reg | (beat_valid & beat_fixed);
      end

      // Next line after the merge
      if (our_merge) begin
        lcol_reg <= last_col ? {LCOL_W{1'b0}} : lcol_reg + 1'b1;
        if (last_col) bank_reg <= bank_reg + 1'b1;
        if (last_col && last_bank) rank_reg <= rank_reg + 1'b1;
        if (last_col && last_bank && last_rank) row_reg <= row_wrap ? first_row : row_reg + 1'b1;
      end else if (start && (row_reg < first_row || row_reg > end_row)) begin
        row_reg  <= first_row;
        rank_reg <= {RANK_W{1'b0}};
        bank_reg <= {BANK_W{1'b0}};
        lcol_reg <= {LCOL_W{1'b0}};
      end
    end

    if (look_taken) index_reg <= look_index;
    if (wb_slot_valid && state_reg == STATE_SLOT) slot_reg <= wb_slot;
  end

  assign look_req = state_reg == STATE_LOOK;
  assign look_line = line;
  assign wb_req_valid = state_reg == STATE_ENTRY;
  assign wb_req_line = line;
  assign wb_req_index = index_reg;
  assign read_req_valid = state_reg == STATE_READ;
  assign read_req_slot = slot_reg;
  assign read_req_index = index_reg;
  assign read_req_line = line;
  assign scrub_slot_valid = state_reg == STATE_MERGE;
  // A write-back that is not kept never issues, so nothing else releases
  // the cache entry it pinned at the lookup
  assign unpin_valid = our_merge & ~keep;
  assign unpin_index = index_reg;
  assign scrub_slot = slot_reg;
  assign scrub_keep = keep;
  assign ev_scrub_corr = corr_reg;
  assign ev_scrub_drop = drop_reg;

endmodule
