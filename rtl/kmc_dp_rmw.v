// Read-modify-write merge of corrected read data into write slots, and the poison bits of every slot.
`include "kmc_defs.vh"

module kmc_dp_rmw (
    input wire clk,
    input wire rst_n,

    // CORRECTED BEATS OF READ-MODIFY-WRITE READS
    input wire                      beat_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] beat_slot,
    input wire                      beat_half,
    input wire [   `KMC_DATA_W-1:0] beat_data,
    input wire [               3:0] beat_bad,
    input wire                      scrub_valid,
    input wire [`KMC_WRQ_IDX_W-1:0] scrub_slot,

    // WRITE BUFFER PORTS
    input  wire [                                1:0] read_busy,
    input  wire [                                1:0] write_busy,
    input  wire [`KMC_BEATS_PER_LINE*`KMC_DATA_W-1:0] ram_rd_data,
    input  wire [`KMC_BEATS_PER_LINE*`KMC_STRB_W-1:0] slot_mask,
    output wire [                                1:0] rmw_read,
    output wire [                                1:0] rmw_write,
    output wire [                 `KMC_WRQ_IDX_W-1:0] rmw_slot,
    output wire [                    `KMC_DATA_W-1:0] rmw_data,
    output wire [                    `KMC_STRB_W-1:0] rmw_mask,
    output wire                                       rmw_done_valid,
    output wire [                 `KMC_WRQ_IDX_W-1:0] rmw_done_slot,
    output wire                                       rmw_done_poison,

    // OTHER WRITES TO THE BUFFER
    input wire [                                   1:0] port_write,
    input wire [`KMC_BEATS_PER_LINE*`KMC_WRQ_IDX_W-1:0] port_slot,
    input wire [                                   1:0] port_merge,
    input wire [   `KMC_BEATS_PER_LINE*`KMC_STRB_W-1:0] port_strb,
    input wire [                                   1:0] ib_write,
    input wire [                    `KMC_WRQ_IDX_W-1:0] ib_slot,

    // POISON LOOKUPS
    input  wire [`KMC_WRQ_IDX_W-1:0] upd_slot,
    output wire [               7:0] upd_poison,
    input  wire [`KMC_WRQ_IDX_W-1:0] fwd_slot,
    input  wire                      fwd_half,
    output wire                      fwd_poison
);

  localparam SLOTS = `KMC_WRQ_DEPTH;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam BEAT_W = `KMC_DATA_W;
  localparam BEAT_BYTES = `KMC_STRB_W;
  localparam WORDS = 4;
  localparam BEATQ_DEPTH = 8;  // four lines, the most read-modify-writes in flight
  localparam BEATQ_PTR_W = 3;
  localparam BEATQ_W = SLOT_W + 1 + BEAT_W + WORDS;

  localparam [1:0] STATE_READ = 2'd0;
  localparam [1:0] STATE_MERGE = 2'd1;
  localparam [1:0] STATE_WRITE = 2'd2;

  integer i;

  // BEAT QUEUE
  reg [BEATQ_W-1:0] beatq_reg[0:BEATQ_DEPTH-1];  // masked by beatq_empty
  wire [BEATQ_PTR_W-1:0] beatq_wr_addr;
  wire [BEATQ_PTR_W-1:0] beatq_rd_addr;
  wire beatq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire beatq_full;  // at most four lines in flight
  wire [BEATQ_PTR_W:0] beatq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATQ_W-1:0] head = beatq_reg[beatq_rd_addr];
  wire [SLOT_W-1:0] head_slot = head[BEATQ_W-1-:SLOT_W];
  wire head_half = head[BEAT_W+WORDS];
  wire [BEAT_W-1:0] head_data = head[WORDS+:BEAT_W];
  wire [WORDS-1:0] head_bad = head[WORDS-1:0];

  // MERGE ENGINE
  // One beat at a time: read the slot half, keep the bytes the writes own,
  // then write it back whole
  reg [1:0] state_reg;
  reg [BEAT_W-1:0] merged_reg;  // masked by state_reg
  reg [WORDS-1:0] kept_bad_reg;  // masked by state_reg
  reg [BEAT_BYTES-1:0] touched_mask_reg;  // masked by state_reg

  wire read_go = ~beatq_empty & (state_reg == STATE_READ) & ~read_busy[head_half];
  wire write_go = (state_reg == STATE_WRITE) & ~write_busy[head_half];
  wire [BEAT_BYTES-1:0] head_mask = slot_mask[head_half*BEAT_BYTES+:BEAT_BYTES];
  wire [BEAT_W-1:0] old_data = ram_rd_data[head_half*BEAT_W+:BEAT_W];

  // Only words the write touched are completed. Untouched words keep their
  // mask bits clear, so the PHY leaves them and their check bytes alone.
  // The scrub slot ignores its stale mask and takes the whole corrected line.
  wire head_scrub = scrub_valid & (head_slot == scrub_slot);
  reg [BEAT_W-1:0] merged;
  reg [WORDS-1:0] kept_bad;
  reg [BEAT_BYTES-1:0] touched_mask;
  always @(*) begin
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      merged[i*8+:8] = (head_mask[i] & ~head_scrub) ? old_data[i*8+:8] : head_data[i*8+:8];
    end
    for (i = 0; i < WORDS; i = i + 1) begin
      kept_bad[i] = head_bad[i] & |head_mask[i*8+:8] & ~&head_mask[i*8+:8] & ~head_scrub;
      touched_mask[i*8+:8] = {8{|head_mask[i*8+:8] | head_scrub}};
    end
  end

  kmc_fifo_ptr #(
      .ADDR_W(BEATQ_PTR_W)
  ) u_beatq_ptr (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (beat_valid),
      .pop    (write_go),
      .wr_addr(beatq_wr_addr),
      .rd_addr(beatq_rd_addr),
      .empty  (beatq_empty),
      .full   (beatq_full),
      .count  (beatq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_READ;
    end else begin
      case (state_reg)
        STATE_READ:  if (read_go) state_reg <= STATE_MERGE;
        STATE_MERGE: state_reg <= STATE_WRITE;
        STATE_WRITE: if (write_go) state_reg <= STATE_READ;
        default:     state_reg <= STATE_READ;
      endcase
    end
    if (beat_valid) begin
      beatq_reg[beatq_wr_addr] <= {beat_slot, beat_half, beat_data, beat_bad};
    end
    if (state_reg == STATE_MERGE) begin
      merged_reg <= merged;
      kept_bad_reg <= kept_bad;
      touched_mask_reg <= touched_mask;
    end
  end

  assign rmw_read  = read_go ? (head_half ? 2'b10 : 2'b01) : 2'b00;
  assign rmw_write = write_go ? (head_half ? 2'b10 : 2'b01) : 2'b00;
  assign rmw_slot  = head_slot;
  assign rmw_data  = merged_reg;
  assign rmw_mask  = touched_mask_reg;

  // POISON BITS
  // A word is poisoned when its read was uncorrectable and the merge kept
  // some of its bytes. A later write of the whole word clears it.
  reg [2*WORDS-1:0] poison_reg[0:SLOTS-1];
  reg done_valid_reg;
  reg [SLOT_W-1:0] done_slot_reg;  // masked by done_valid_reg
  reg done_poison_reg;  // masked by done_valid_reg

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_poison
      wire [SLOT_W-1:0] slot = port_slot[half*SLOT_W+:SLOT_W];
      wire [BEAT_BYTES-1:0] strb = port_strb[half*BEAT_BYTES+:BEAT_BYTES];
      reg [WORDS-1:0] whole;
      always @(*) begin
        for (i = 0; i < WORDS; i = i + 1) begin
          whole[i] = &strb[i*8+:8];
        end
      end
      always @(posedge clk) begin
        if (!rst_n) begin
          for (i = 0; i < SLOTS; i = i + 1) begin
            poison_reg[i][half*WORDS+:WORDS] <= {WORDS{1'b0}};
          end
        end else if (port_write[half]) begin
          poison_reg[slot][half*WORDS+:WORDS] <= port_merge[half] ?
              (poison_reg[slot][half*WORDS+:WORDS] & ~whole) : {WORDS{1'b0}};
        end else if (rmw_write[half]) begin
          poison_reg[head_slot][half*WORDS+:WORDS] <= kept_bad_reg;
        end else if (ib_write[half]) begin
          poison_reg[ib_slot][half*WORDS+:WORDS] <= {WORDS{1'b0}};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= write_go & head_half;
    end
    done_slot_reg   <= head_slot;
    done_poison_reg <= |kept_bad_reg | |poison_reg[head_slot][WORDS-1:0];
  end

  assign rmw_done_valid = done_valid_reg;
  assign rmw_done_slot = done_slot_reg;
  assign rmw_done_poison = done_poison_reg;
  assign upd_poison = poison_reg[upd_slot];
  assign fwd_poison = |poison_reg[fwd_slot][fwd_half*WORDS+:WORDS];

endmodule
