// Read data return of one channel: read tags, PHY beats and forwarded beats.
`include "kmc_defs.vh"

module kmc_dp_read #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire ecc_on,

    // ISSUED READS
    input wire                   rd_issue_valid,
    input wire                   rd_issue_mrr,
    input wire [`KMC_CTAG_W-1:0] rd_issue_ctag,

    // PHY BEATS
    input  wire                   phy_rd_valid,
    input  wire [`KMC_DATA_W-1:0] phy_rd_data,
    output wire                   tagq_push,
    output wire                   tagq_pop,
    output wire                   rd_beat,
    output wire                   beat_valid,
    output wire                   beat_second,
    output wire                   beat_mrr,
    output wire [`KMC_CTAG_W-1:0] beat_ctag,
    output wire [`KMC_DATA_W-1:0] beat_data,

    // DECODED BEATS
    input wire                   dec_valid,
    input wire                   dec_second,
    input wire [`KMC_CTAG_W-1:0] dec_ctag,
    input wire [`KMC_DATA_W-1:0] dec_data,
    input wire [`KMC_RESP_W-1:0] dec_resp,

    // FORWARDED READS
    input  wire                                       fwd_valid,
    input  wire [                 `KMC_WRQ_IDX_W-1:0] fwd_slot,
    input  wire [                 `KMC_RDQ_IDX_W-1:0] fwd_entry,
    input  wire [                    `KMC_CTAG_W-1:0] fwd_ctag,
    output wire                                       fwd_done_valid,
    output wire [                 `KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    output wire [                 `KMC_RDQ_IDX_W-1:0] fwd_done_entry,
    input  wire [            `KMC_BEATS_PER_LINE-1:0] port_busy,
    input  wire [`KMC_BEATS_PER_LINE*`KMC_DATA_W-1:0] ram_rd_data,
    output wire [            `KMC_BEATS_PER_LINE-1:0] fwd_want,
    output wire [                 `KMC_WRQ_IDX_W-1:0] fwd_head_slot,
    output wire                                       ret_fwd_second,
    output wire [                 `KMC_WRQ_IDX_W-1:0] ret_fwd_slot,
    input  wire                                       fwd_poison,

    // RETURNS
    output wire                   ret_valid,
    output wire [`KMC_PORT_W-1:0] ret_port,
    output wire [ `KMC_TAG_W-1:0] ret_tag,
    output wire                   ret_beat,
    output wire [`KMC_RESP_W-1:0] ret_resp,
    output wire [`KMC_DATA_W-1:0] ret_data,
    output wire                   mrr_valid,
    output wire [`KMC_CTAG_W-1:0] mrr_ctag,
    output wire [ `KMC_MRD_W-1:0] mrr_data
);

  localparam BEAT_W = `KMC_DATA_W;
  localparam SLOT_W = `KMC_WRQ_IDX_W;
  localparam CTAG_W = `KMC_CTAG_W;
  localparam ENTRY_W = `KMC_RDQ_IDX_W;

  // A read holds its tag for at most RL + 2 cycles, and the data bus carries
  // one beat a cycle, so at RL 255 no more than 128 reads are in flight
  localparam TAGQ_DEPTH = 128;
  localparam TAGQ_PTR_W = 7;

  // Every read entry can be a forward
  localparam FWDQ_DEPTH = `KMC_RDQ_DEPTH;
  localparam FWDQ_PTR_W = `KMC_RDQ_IDX_W;
  localparam FWDQ_W = SLOT_W + ENTRY_W + CTAG_W;

  wire [FWDQ_W-1:0] ret_fwd_info;

  // =====================================================================
  // READ TAG FIFO
  // =====================================================================

  reg [CTAG_W-1:0] tagq_ctag_reg[0:TAGQ_DEPTH-1];  // masked by tagq_empty
  reg [TAGQ_DEPTH-1:0] tagq_mrr_reg;  // masked by tagq_empty
  reg rd_second_reg;
  wire [TAGQ_PTR_W-1:0] tagq_wr_addr;
  wire [TAGQ_PTR_W-1:0] tagq_rd_addr;
  wire tagq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire tagq_full;  // the read latency bounds the reads in flight
  wire [TAGQ_PTR_W:0] tagq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tagq_push = rd_issue_valid;

  // A PHY beat without a tag is dropped. At the bound a tag is pushed into a
  // full queue in the cycle that the oldest read takes its second beat, and
  // the entry read for that beat is the one overwritten.
  assign rd_beat   = phy_rd_valid & ~tagq_empty;
  assign tagq_pop  = rd_beat & rd_second_reg;

  kmc_fifo_ptr #(
      .ADDR_W(TAGQ_PTR_W)
  ) u_tagq_ptr (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (tagq_push),
      .pop    (tagq_pop),
      .wr_addr(tagq_wr_addr),
      .rd_addr(tagq_rd_addr),
      .empty  (tagq_empty),
      .full   (tagq_full),
      .count  (tagq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_second_reg <= 1'b0;
    end else if (rd_beat) begin
      rd_second_reg <= ~rd_second_reg;
    end
    if (tagq_push) begin
      tagq_ctag_reg[tagq_wr_addr] <= rd_issue_ctag;
      tagq_mrr_reg[tagq_wr_addr]  <= rd_issue_mrr;
    end
  end

  // PHY data register
  reg phy_beat_valid_reg;
  reg phy_beat_second_reg;
  reg phy_beat_mrr_reg;
  reg [CTAG_W-1:0] phy_beat_ctag_reg;  // masked by phy_beat_valid_reg
  reg [BEAT_W-1:0] phy_beat_data_reg;  // masked by phy_beat_valid_reg

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_beat_valid_reg  <= 1'b0;
      phy_beat_second_reg <= 1'b0;
      phy_beat_mrr_reg    <= 1'b0;
    end else begin
      phy_beat_valid_reg  <= rd_beat;
      phy_beat_second_reg <= rd_second_reg;
      phy_beat_mrr_reg    <= rd_beat & tagq_mrr_reg[tagq_rd_addr];
    end
    phy_beat_ctag_reg <= tagq_ctag_reg[tagq_rd_addr];
    phy_beat_data_reg <= phy_rd_data;
  end

  assign beat_valid  = phy_beat_valid_reg;
  assign beat_second = phy_beat_second_reg;
  assign beat_mrr    = phy_beat_mrr_reg;
  assign beat_ctag   = phy_beat_ctag_reg;
  assign beat_data   = phy_beat_data_reg;

  // Beat that takes the return register from the PHY side. With ECC on,
  // it comes out of the decoder, which drops check-byte fills.
  wire phy_takes_ret = ecc_on ? dec_valid : phy_beat_valid_reg & ~phy_beat_mrr_reg;
  wire ret_phy_second = ecc_on ? dec_second : phy_beat_second_reg;
  wire [CTAG_W-1:0] ret_phy_ctag = ecc_on ? dec_ctag : phy_beat_ctag_reg;
  wire [BEAT_W-1:0] ret_phy_data = ecc_on ? dec_data : phy_beat_data_reg;
  wire [`KMC_RESP_W-1:0] ret_phy_resp = ecc_on ? dec_resp : `KMC_RESP_OKAY;

  // =====================================================================
  // FORWARDED READS
  // =====================================================================

  reg [FWDQ_W-1:0] fwdq_reg[0:FWDQ_DEPTH-1];  // masked by fwdq_empty
  reg fwd_head_second_reg;
  wire [FWDQ_PTR_W-1:0] fwdq_wr_addr;
  wire [FWDQ_PTR_W-1:0] fwdq_rd_addr;
  wire fwdq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fwdq_full;  // one place per read entry
  wire [FWDQ_PTR_W:0] fwdq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [FWDQ_W-1:0] fwdq_head = fwdq_reg[fwdq_rd_addr];
  assign fwd_head_slot = fwdq_head[FWDQ_W-1-:SLOT_W];

  // In flight from the buffer, and a holding register for a beat that
  // lost the return register to PHY data
  reg fwd_flight_valid_reg;
  reg fwd_flight_second_reg;
  reg [FWDQ_W-1:0] fwd_flight_info_reg;  // masked by fwd_flight_valid_reg
  reg fwd_hold_valid_reg;
  reg fwd_hold_second_reg;
  reg [FWDQ_W-1:0] fwd_hold_info_reg;  // masked by fwd_hold_valid_reg
  reg [BEAT_W-1:0] fwd_hold_data_reg;  // masked by fwd_hold_valid_reg

  wire [BEAT_W-1:0] fwd_flight_data = ram_rd_data[fwd_flight_second_reg*BEAT_W+:BEAT_W];

  // Read a forwarded beat only if it is sure to find room, even when PHY
  // data takes the return register in each of the next cycles
  wire fwd_room = (~fwd_hold_valid_reg & ~fwd_flight_valid_reg) |
        (~phy_takes_ret & ~(fwd_hold_valid_reg & fwd_flight_valid_reg));
  wire fwd_ready = ~fwdq_empty & fwd_room;
  wire fwd_issue = fwd_ready & ~port_busy[fwd_head_second_reg];
  wire fwdq_pop = fwd_issue & fwd_head_second_reg;

  // The read port of the buffer serves every other reader first, so the
  // request leaves without port_busy, which arrives late from the write side
  assign fwd_want = {fwd_ready & fwd_head_second_reg, fwd_ready & ~fwd_head_second_reg};

  wire fwd_hold_load = fwd_flight_valid_reg & (phy_takes_ret | fwd_hold_valid_reg);

  kmc_fifo_ptr #(
      .ADDR_W(FWDQ_PTR_W)
  ) u_fwdq_ptr (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (fwd_valid),
      .pop    (fwdq_pop),
      .wr_addr(fwdq_wr_addr),
      .rd_addr(fwdq_rd_addr),
      .empty  (fwdq_empty),
      .full   (fwdq_full),
      .count  (fwdq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_head_second_reg   <= 1'b0;
      fwd_flight_valid_reg  <= 1'b0;
      fwd_flight_second_reg <= 1'b0;
      fwd_hold_valid_reg    <= 1'b0;
      fwd_hold_second_reg   <= 1'b0;
    end else begin
      if (fwd_issue) begin
        fwd_head_second_reg <= ~fwd_head_second_reg;
      end
      fwd_flight_valid_reg  <= fwd_issue;
      fwd_flight_second_reg <= fwd_head_second_reg;
      fwd_hold_valid_reg    <= fwd_hold_load | (fwd_hold_valid_reg & phy_takes_ret);
      if (fwd_hold_load) begin
        fwd_hold_second_reg <= fwd_flight_second_reg;
      end
    end
    if (fwd_valid) begin
      fwdq_reg[fwdq_wr_addr] <= {fwd_slot, fwd_entry, fwd_ctag};
    end
    fwd_flight_info_reg <= fwdq_head;
    if (fwd_hold_load) begin
      fwd_hold_info_reg <= fwd_flight_info_reg;
      fwd_hold_data_reg <= fwd_flight_data;
    end
  end

  // =====================================================================
  // RETURN REGISTERS
  // =====================================================================

  // PHY data first, then the held beat, then the beat just read. A
  // forward is done in the cycle after its second beat was returned.
  reg ret_valid_reg;
  reg ret_beat_reg;  // masked by ret_valid_reg
  reg [`KMC_RESP_W-1:0] ret_resp_reg;  // masked by ret_valid_reg
  reg [CTAG_W-1:0] ret_ctag_reg;  // masked by ret_valid_reg
  reg [BEAT_W-1:0] ret_data_reg;  // masked by ret_valid_reg
  reg ret_fwd_last_reg;
  reg [SLOT_W-1:0] ret_fwd_slot_reg;  // masked by ret_fwd_last_reg
  reg [ENTRY_W-1:0] ret_fwd_entry_reg;  // masked by ret_fwd_last_reg
  reg fwd_done_valid_reg;
  reg [SLOT_W-1:0] fwd_done_slot_reg;
  reg [ENTRY_W-1:0] fwd_done_entry_reg;
  reg mrr_valid_reg;
  reg [CTAG_W-1:0] mrr_ctag_reg;  // masked by mrr_valid_reg
  reg [`KMC_MRD_W-1:0] mrr_data_reg;  // masked by mrr_valid_reg

  wire ret_from_hold = ~phy_takes_ret & fwd_hold_valid_reg;
  wire ret_from_flight = ~phy_takes_ret & ~fwd_hold_valid_reg & fwd_flight_valid_reg;
  assign ret_fwd_second = fwd_hold_valid_reg ? fwd_hold_second_reg : fwd_flight_second_reg;
  assign ret_fwd_info   = fwd_hold_valid_reg ? fwd_hold_info_reg : fwd_flight_info_reg;
  assign ret_fwd_slot   = ret_fwd_info[FWDQ_W-1-:SLOT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg      <= 1'b0;
      ret_fwd_last_reg   <= 1'b0;
      fwd_done_valid_reg <= 1'b0;
      fwd_done_slot_reg  <= {SLOT_W{1'b0}};
      fwd_done_entry_reg <= {ENTRY_W{1'b0}};
      mrr_valid_reg      <= 1'b0;
    end else begin
      ret_valid_reg      <= phy_takes_ret | ret_from_hold | ret_from_flight;
      ret_fwd_last_reg   <= (ret_from_hold | ret_from_flight) & ret_fwd_second;
      fwd_done_valid_reg <= ret_fwd_last_reg;
      mrr_valid_reg      <= phy_beat_valid_reg & phy_beat_mrr_reg & ~phy_beat_second_reg;

      // The done slot and entry are known and held while no forward is
      // done, because the netlist of the occupancy count can read them
      // ahead of fwd_done_valid.
      if (ret_fwd_last_reg) begin
        fwd_done_slot_reg  <= ret_fwd_slot_reg;
        fwd_done_entry_reg <= ret_fwd_entry_reg;
      end
    end
    if (phy_takes_ret) begin
      ret_beat_reg <= ret_phy_second;
      ret_ctag_reg <= ret_phy_ctag;
      ret_data_reg <= ret_phy_data;
      ret_resp_reg <= ret_phy_resp;
    end else begin
      ret_resp_reg <= fwd_poison ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY;
      ret_beat_reg <= ret_fwd_second;
      ret_ctag_reg <= ret_fwd_info[CTAG_W-1:0];
      ret_data_reg <= fwd_hold_valid_reg ? fwd_hold_data_reg : fwd_flight_data;
    end
    ret_fwd_slot_reg  <= ret_fwd_info[FWDQ_W-1-:SLOT_W];
    ret_fwd_entry_reg <= ret_fwd_info[CTAG_W+:ENTRY_W];
    mrr_ctag_reg      <= phy_beat_ctag_reg;
    mrr_data_reg      <= phy_beat_data_reg[`KMC_MRD_W-1:0];
  end

  assign ret_valid = ret_valid_reg;
  // The port field is always zero in a one-port build
  assign ret_port = NUM_PORTS > 1 ? ret_ctag_reg[CTAG_W-1-:`KMC_PORT_W] : {`KMC_PORT_W{1'b0}};
  assign ret_tag = ret_ctag_reg[`KMC_TAG_W-1:0];
  assign ret_beat = ret_beat_reg;
  assign ret_resp = ret_resp_reg;
  assign ret_data = ret_data_reg;
  assign fwd_done_valid = fwd_done_valid_reg;
  assign fwd_done_slot = fwd_done_slot_reg;
  assign fwd_done_entry = fwd_done_entry_reg;
  assign mrr_valid = mrr_valid_reg;
  assign mrr_ctag = mrr_ctag_reg;
  assign mrr_data = mrr_data_reg;


endmodule
