// Write data buffer of one channel, with beat merging and write-out to the PHY.
`include "kmc_defs.vh"

module kmc_dp_write #(
    parameter LAT_W = 8  // width of the WL field of a timing set
) (
    input wire clk,
    input wire rst_n,
    input wire [LAT_W-1:0] write_latency,

    // PORT BEATS
    input  wire                      wd_valid,
    input  wire [   `KMC_DATA_W-1:0] wd_data,
    input  wire [   `KMC_STRB_W-1:0] wd_strb,
    input  wire                      wbuf_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] wbuf_slot,
    input  wire                      wbuf_merge,
    input  wire                      wbuf_lost,
    output wire                      merge_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] merge_done_slot,

    // ISSUED WRITES
    input  wire                      wr_issue_valid,
    input  wire [`KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    output wire                      wr_out_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] wr_out_slot,
    output wire                      phy_wr_valid,
    output wire [   `KMC_DATA_W-1:0] phy_wr_data,
    output wire [   `KMC_STRB_W-1:0] phy_wr_mask,

    // ECC WRITE-BACK BEATS
    input  wire                      ib_valid,
    input  wire                      ib_half,
    input  wire [`KMC_WRQ_IDX_W-1:0] ib_slot,
    input  wire [   `KMC_DATA_W-1:0] ib_data,
    input  wire [   `KMC_STRB_W-1:0] ib_mask,
    output wire                      ib_ready,
    output wire                      int_done_valid,
    output wire [`KMC_WRQ_IDX_W-1:0] int_done_slot,

    // SHARED BUFFER PORTS, HALF h IN FIELD h
    input  wire [               `KMC_BEATS_PER_LINE-1:0] rmw_read,
    input  wire [               `KMC_BEATS_PER_LINE-1:0] rmw_write,
    input  wire [                    `KMC_WRQ_IDX_W-1:0] rmw_slot,
    input  wire [                       `KMC_DATA_W-1:0] rmw_data,
    input  wire [                       `KMC_STRB_W-1:0] rmw_mask,
    input  wire [               `KMC_BEATS_PER_LINE-1:0] fwd_want,
    input  wire [                    `KMC_WRQ_IDX_W-1:0] fwd_head_slot,
    input  wire [                    `KMC_WRQ_IDX_W-1:0] upd_slot,
    output wire [               `KMC_BEATS_PER_LINE-1:0] wo_read,
    output wire [               `KMC_BEATS_PER_LINE-1:0] merge_read,
    output wire [               `KMC_BEATS_PER_LINE-1:0] port_write,
    output wire [               `KMC_BEATS_PER_LINE-1:0] ib_write,
    output wire [`KMC_BEATS_PER_LINE*`KMC_WRQ_IDX_W-1:0] port_slot,
    output wire [               `KMC_BEATS_PER_LINE-1:0] port_merge,
    output wire [   `KMC_BEATS_PER_LINE*`KMC_STRB_W-1:0] port_strb,
    output wire [   `KMC_BEATS_PER_LINE*`KMC_STRB_W-1:0] slot_mask_of_upd,
    output wire [   `KMC_BEATS_PER_LINE*`KMC_STRB_W-1:0] slot_mask_of_rmw,
    output wire [   `KMC_BEATS_PER_LINE*`KMC_DATA_W-1:0] ram_rd_data,
    output wire [               `KMC_BEATS_PER_LINE-1:0] ram_wr_en,
    output wire [`KMC_BEATS_PER_LINE*`KMC_WRQ_IDX_W-1:0] ram_wr_addr,
    output wire [   `KMC_BEATS_PER_LINE*`KMC_DATA_W-1:0] ram_wr_data
);

  localparam BEAT_W = `KMC_DATA_W;
  localparam BEAT_BYTES = `KMC_STRB_W;
  localparam HALVES = `KMC_BEATS_PER_LINE;
  localparam SLOTS = `KMC_WRQ_DEPTH;
  localparam SLOT_W = `KMC_WRQ_IDX_W;

  // Write latency range in cycles. The first half of a line is read from
  // the buffer WL - 2 cycles after its WR, so 2 is the shortest WL.
  localparam WL_MIN = 2;
  localparam WL_MAX = 63;
  localparam WO_DEPTH = WL_MAX - WL_MIN;

  // BUFFER PORTS PER HALF
  wire [HALVES-1:0] ram_rd_en;
  wire [HALVES*SLOT_W-1:0] ram_rd_addr;
  wire [HALVES*SLOT_W-1:0] wo_read_slot;
  wire [HALVES*BEAT_BYTES-1:0] wo_mask;
  wire [HALVES-1:0] merge_write;

  // =====================================================================
  // WRITE-OUT SCHEDULE
  // =====================================================================

  // Delay line of WRs waiting for the read of their first half. Stage 0
  // is read in the current cycle. A WR is inserted at stage WL - 3, or is
  // read at once when WL is 2. The stage is decoded from WL by one compare
  // each rather than by a shifter, because a WR of WL 2 reads the buffer in
  // its own cycle.
  wire [WO_DEPTH:0] wo_insert;

  reg [WO_DEPTH-1:0] wo_wait_valid_reg;
  reg [SLOT_W-1:0] wo_wait_slot_reg[0:WO_DEPTH-1];

  genvar stage;
  generate
    for (stage = 0; stage <= WO_DEPTH; stage = stage + 1) begin : g_wo_insert
      localparam [LAT_W-1:0] STAGE_LAT = WL_MIN + stage;
      assign wo_insert[stage] = wr_issue_valid & (write_latency == STAGE_LAT);
    end

    for (stage = 0; stage < WO_DEPTH; stage = stage + 1) begin : g_wo_wait
      wire shift_valid;
      wire [SLOT_W-1:0] shift_slot;

      if (stage == WO_DEPTH - 1) begin : g_top
        assign shift_valid = 1'b0;
        assign shift_slot  = wr_issue_slot;
      end else begin : g_mid
        assign shift_valid = wo_wait_valid_reg[stage+1];
        assign shift_slot  = wo_wait_slot_reg[stage+1];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          wo_wait_valid_reg[stage] <= 1'b0;
        end else begin
          wo_wait_valid_reg[stage] <= wo_insert[stage+1] | shift_valid;
        end
        wo_wait_slot_reg[stage] <= wo_insert[stage+1] ? wr_issue_slot : shift_slot;
      end
    end
  endgenerate

  // Half 0 is read in the cycle a WR leaves the delay line, half 1 one
  // cycle later
  wire wo_first = wo_insert[0] | wo_wait_valid_reg[0];
  wire [SLOT_W-1:0] wo_first_slot = wo_wait_valid_reg[0] ? wo_wait_slot_reg[0] : wr_issue_slot;
  reg wo_second_reg;
  reg [SLOT_W-1:0] wo_second_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wo_second_reg <= 1'b0;
    end else begin
      wo_second_reg <= wo_first;
    end
    wo_second_slot_reg <= wo_first_slot;
  end

  assign wo_read = {wo_second_reg, wo_first};
  assign wo_read_slot = {wo_second_slot_reg, wo_first_slot};

  // Buffer output stage
  reg wo_out_valid_reg;
  reg wo_out_half_reg;
  reg [SLOT_W-1:0] wo_out_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wo_out_valid_reg <= 1'b0;
    end else begin
      wo_out_valid_reg <= wo_first | wo_second_reg;
    end
    wo_out_half_reg <= wo_second_reg;
    wo_out_slot_reg <= wo_second_reg ? wo_second_slot_reg : wo_first_slot;
  end

  // PHY write registers
  reg phy_wr_valid_reg;
  reg [BEAT_W-1:0] phy_wr_data_reg;
  reg [BEAT_BYTES-1:0] phy_wr_mask_reg;
  reg wr_done_valid_reg;
  reg [SLOT_W-1:0] wr_done_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_wr_valid_reg  <= 1'b0;
      wr_done_valid_reg <= 1'b0;
    end else begin
      phy_wr_valid_reg  <= wo_out_valid_reg;
      wr_done_valid_reg <= wo_out_valid_reg & wo_out_half_reg;
    end
    phy_wr_data_reg  <= ram_rd_data[wo_out_half_reg*BEAT_W+:BEAT_W];
    phy_wr_mask_reg  <= ~wo_mask[wo_out_half_reg*BEAT_BYTES+:BEAT_BYTES];
    wr_done_slot_reg <= wo_out_slot_reg;
  end

  assign phy_wr_valid = phy_wr_valid_reg;
  assign phy_wr_data  = phy_wr_data_reg;
  assign phy_wr_mask  = phy_wr_mask_reg;
  assign wr_out_valid = wr_done_valid_reg;
  assign wr_out_slot  = wr_done_slot_reg;

  // =====================================================================
  // WRITE-IN AND MERGE
  // =====================================================================

  // Beats come in pairs, so the second is the one after a first
  wire beat_in = wbuf_valid & wd_valid;
  reg  in_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_second_reg <= 1'b0;
    end else begin
      in_second_reg <= beat_in & ~in_second_reg;
    end
  end

  reg merge_done_valid_reg;
  reg [SLOT_W-1:0] merge_done_slot_reg;

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half

      // Byte mask of every slot for this half
      reg [BEAT_BYTES-1:0] slot_mask_reg[0:SLOTS-1];

      // Beat waiting for its buffer write. A merge beat whose read
      // collides with a write-out read waits one more cycle. The next
      // cycle is always free because write-outs and beats of one half
      // are at least two cycles apart. The write of a held beat has a
      // register of its own, so port_write leaves the unit from a flop.
      reg beat_write_reg;
      reg beat_wait_reg;
      reg beat_merge_reg;
      reg [SLOT_W-1:0] beat_slot_reg;
      reg [BEAT_W-1:0] beat_data_reg;
      reg [BEAT_BYTES-1:0] beat_strb_reg;

      // Bypass of a buffer write to the slot being read for a merge
      reg bypass_valid_reg;
      reg [BEAT_W-1:0] bypass_data_reg;

      // A first beat whose merge lost its race is rewritten unmerged to
      // the slot that comes with the second beat, while it is held here
      wire lost = (half == 0) & wbuf_lost;
      wire [SLOT_W-1:0] write_slot = lost ? wbuf_slot : beat_slot_reg;
      wire write_merge = beat_merge_reg & ~lost;

      wire arrive = beat_in & (in_second_reg == half);
      wire read_now = arrive & wbuf_merge & ~wo_read[half];
      wire read_late = beat_wait_reg & ~lost;
      wire [SLOT_W-1:0] merge_slot = read_late ? beat_slot_reg : wbuf_slot;
      wire write = beat_write_reg;
      wire [BEAT_W-1:0] old_data = bypass_valid_reg ? bypass_data_reg :
                ram_rd_data[half*BEAT_W+:BEAT_W];
      reg [BEAT_W-1:0] merged;
      integer byte_index;

      always @(*) begin
        for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
          merged[byte_index*8+:8] = beat_strb_reg[byte_index] ?
                        beat_data_reg[byte_index*8+:8] : old_data[byte_index*8+:8];
        end
      end

      assign merge_read[half] = read_now | read_late;
      assign merge_write[half] = write & write_merge;

      // Read port, write-out first
      assign ram_rd_en[half] = wo_read[half] | merge_read[half] | rmw_read[half] | fwd_want[half];
      assign ram_rd_addr[half*SLOT_W+:SLOT_W] = wo_read[half] ?
                wo_read_slot[half*SLOT_W+:SLOT_W] : merge_read[half] ? merge_slot :
                rmw_read[half] ? rmw_slot : fwd_head_slot;

      // Write-back beats of the ECC unit take the write port when beats of
      // the ports leave it free
      assign port_write[half] = write;
      assign port_slot[half*SLOT_W+:SLOT_W] = write_slot;
      assign port_merge[half] = write_merge;
      assign port_strb[half*BEAT_BYTES+:BEAT_BYTES] = beat_strb_reg;
      assign ib_write[half] = ib_valid & (ib_half == half) & ~write & ~rmw_write[half];
      assign ram_wr_en[half] = write | rmw_write[half] | ib_write[half];
      assign ram_wr_addr[half*SLOT_W+:SLOT_W] = write ? write_slot : rmw_write[half] ? rmw_slot : ib_slot;
      assign ram_wr_data[half*BEAT_W+:BEAT_W] = write ? (write_merge ? merged : beat_data_reg) :
                rmw_write[half] ? rmw_data : ib_data;

      always @(posedge clk) begin
        if (!rst_n) begin
          beat_write_reg   <= 1'b0;
          beat_wait_reg    <= 1'b0;
          bypass_valid_reg <= 1'b0;
        end else begin
          beat_write_reg   <= (arrive | beat_wait_reg) & ~(arrive & wbuf_merge & wo_read[half]);
          beat_wait_reg    <= arrive & wbuf_merge & wo_read[half];
          bypass_valid_reg <= merge_read[half] & write & (write_slot == merge_slot);
        end
        if (arrive) begin
          beat_merge_reg <= wbuf_merge;
          beat_slot_reg  <= wbuf_slot;
          beat_data_reg  <= wd_data;
          beat_strb_reg  <= wd_strb;
        end else if (lost) begin
          beat_merge_reg <= 1'b0;
          beat_slot_reg  <= wbuf_slot;
        end
        bypass_data_reg <= ram_wr_data[half*BEAT_W+:BEAT_W];
      end

      always @(posedge clk) begin
        if (write) begin
          slot_mask_reg[write_slot] <= write_merge ? (slot_mask_reg[write_slot] | beat_strb_reg) : beat_strb_reg;
        end else if (rmw_write[half]) begin
          slot_mask_reg[rmw_slot] <= rmw_mask;
        end else if (ib_write[half]) begin
          slot_mask_reg[ib_slot] <= ib_mask;
        end
      end

      assign wo_mask[half*BEAT_BYTES+:BEAT_BYTES] = slot_mask_reg[wo_out_slot_reg];
      assign slot_mask_of_upd[half*BEAT_BYTES+:BEAT_BYTES] = slot_mask_reg[upd_slot];
      assign slot_mask_of_rmw[half*BEAT_BYTES+:BEAT_BYTES] = slot_mask_reg[rmw_slot];

      kmc_ram_1r1w #(
          .DEPTH (SLOTS),
          .WIDTH (BEAT_W),
          .ADDR_W(SLOT_W)
      ) u_ram (
          .clk           (clk),
          .wr_enable     (ram_wr_en[half]),
          .wr_addr       (ram_wr_addr[half*SLOT_W+:SLOT_W]),
          .wr_data       (ram_wr_data[half*BEAT_W+:BEAT_W]),
          .wr_byte_enable({BEAT_BYTES{1'b1}}),
          .rd_enable     (ram_rd_en[half]),
          .rd_addr       (ram_rd_addr[half*SLOT_W+:SLOT_W]),
          .rd_data       (ram_rd_data[half*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // A merge is done once its second half is written
  always @(posedge clk) begin
    if (!rst_n) begin
      merge_done_valid_reg <= 1'b0;
    end else begin
      merge_done_valid_reg <= merge_write[HALVES-1];
    end
    merge_done_slot_reg <= ram_wr_addr[(HALVES-1)*SLOT_W+:SLOT_W];
  end

  assign merge_done_valid = merge_done_valid_reg;
  assign merge_done_slot  = merge_done_slot_reg;

  // Internal write data is in its slot once the second half is written
  reg int_done_valid_reg;
  reg [SLOT_W-1:0] int_done_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_done_valid_reg <= 1'b0;
    end else begin
      int_done_valid_reg <= ib_write[HALVES-1];
    end
    int_done_slot_reg <= ib_slot;
  end

  assign ib_ready = ~port_write[ib_half] & ~rmw_write[ib_half];
  assign int_done_valid = int_done_valid_reg;
  assign int_done_slot = int_done_slot_reg;

endmodule
