`include "kmc_defs.vh"

// Check-byte cache invariants
module kmc_ecc_chk #(
    parameter NUM_PORTS = 4,
    parameter CIDX_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [2*NUM_PORTS*(`KMC_RANK_W+`KMC_BANK_W+`KMC_ROW_W+`KMC_LCOL_W)-1:0] arb_head_line,
    input logic grant_valid,
    input logic [`KMC_PORT_W-1:0] grant_port,
    input logic [`KMC_REQ_W-1:0] grant_req,
    input logic alloc,
    input logic [CIDX_W-1:0] victim_reg,
    input logic [(1<<CIDX_W)-1:0] tag_valid_reg,
    input logic [(1<<CIDX_W)*(`KMC_RANK_W+`KMC_BANK_W+`KMC_ROW_W+2)-1:0] tag_reg,
    input logic [(1<<CIDX_W)*64-1:0] valid_reg,
    input logic [(1<<CIDX_W)*64-1:0] dirty_reg,
    input logic [(1<<CIDX_W)*7-1:0] pin_reg,
    input logic [(1<<CIDX_W)-1:0] fill_queued_reg,
    input logic [(1<<CIDX_W)-1:0] fill_flight_reg,
    input logic [(1<<CIDX_W)*7-1:0] pin_next,
    input logic fill_valid,
    input logic [CIDX_W-1:0] fill_index,
    input logic fill_half,
    input logic [31:0] wr_lanes,
    input logic fill_pick_valid,
    input logic [CIDX_W-1:0] fill_pick_index,
    input logic look_valid,
    input logic [CIDX_W-1:0] look_index,
    input logic [2:0] look_sub,
    input logic [(1<<CIDX_W)-1:0] wb_pending_reg,
    input logic snap_read,
    input logic snap_half,
    input logic [CIDX_W-1:0] snap_index,
    input logic pin_wr_valid,
    input logic [CIDX_W-1:0] pin_wr_index,
    input logic [(1<<CIDX_W)-1:0] wb_launch_vec
);

  localparam ENTRIES = 1 << CIDX_W;
  localparam TAG_W = `KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + 2;
  localparam PIN_W = 7;

  // PROPERTIES
  logic unique_tags;
  logic dirty_valid;
  logic pin_sane;
  always_comb begin
    unique_tags = 1'b1;
    dirty_valid = 1'b1;
    pin_sane = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      if ((dirty_reg[a*64+:64] & ~valid_reg[a*64+:64]) != '0) dirty_valid = 1'b0;
      // A pin that wraps below zero shows as a count above every possible user
      if (pin_next[a*PIN_W+:PIN_W] > 7'd96) pin_sane = 1'b0;
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (tag_valid_reg[a] && tag_valid_reg[b] && tag_reg[a*TAG_W+:TAG_W] == tag_reg[b*TAG_W+:TAG_W])
          unique_tags = 1'b0;
      end
    end
  end

  // The lookup of a grant was made a cycle ahead from the FIFO head that
  // the arbiter then granted, so the granted line must be that head
  localparam LINE_W = `KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + `KMC_LCOL_W;
  logic [2*NUM_PORTS*LINE_W-1:0] head_line_reg;
  logic head_known_reg;
  always_ff @(posedge clk) begin
    head_line_reg  <= arb_head_line;
    head_known_reg <= rst_n;
  end
  wire [LINE_W-1:0] granted_head = head_line_reg[((grant_req[`KMC_REQ_WRITE] ? NUM_PORTS : 0) + grant_port)*LINE_W+:LINE_W];
  wire grant_from_head = !grant_valid || !head_known_reg || grant_port >= NUM_PORTS ||
        granted_head == {grant_req[`KMC_REQ_RANK], grant_req[`KMC_REQ_BANK], grant_req[`KMC_REQ_ROW],
                         grant_req[`KMC_REQ_LCOL]};
  wire victim_free = !alloc || !tag_valid_reg[victim_reg] ||
        (pin_reg[victim_reg*PIN_W+:PIN_W] == '0 && !fill_queued_reg[victim_reg] &&
         !fill_flight_reg[victim_reg] && dirty_reg[victim_reg*64+:64] == '0 && !wb_pending_reg[victim_reg]);
  // The write-back RAM reads only entries whose write-back is under way
  wire snap_pending = !snap_read || wb_pending_reg[snap_index];
  wire fill_only_invalid = !fill_valid ||
        ((wr_lanes & valid_reg[fill_index*64+fill_half*32+:32]) == '0);
  wire fill_expected = !fill_valid || fill_flight_reg[fill_index];
  wire fill_pick_expected = !fill_pick_valid || fill_queued_reg[fill_pick_index];
  wire look_pinned = !look_valid || pin_reg[look_index*PIN_W+:PIN_W] != '0;
  // The entry of a write pin that is still on its way is neither taken nor
  // written back, since pin_reg counts it only from the next cycle
  wire pin_kept = !pin_wr_valid ||
        (!(alloc && victim_reg == pin_wr_index) && !wb_launch_vec[pin_wr_index]);
  wire look_filled = !look_valid || (&valid_reg[look_index*64+look_sub*8+:8]) || fill_flight_reg[look_index];

  a_unique_tags : assert property (@(posedge clk) disable iff (!rst_n) unique_tags);
  a_dirty_valid : assert property (@(posedge clk) disable iff (!rst_n) dirty_valid);
  a_pin_sane : assert property (@(posedge clk) disable iff (!rst_n) pin_sane);
  a_victim_free : assert property (@(posedge clk) disable iff (!rst_n) victim_free);
  a_fill_only_invalid : assert property (@(posedge clk) disable iff (!rst_n) fill_only_invalid);
  a_fill_expected : assert property (@(posedge clk) disable iff (!rst_n) fill_expected);
  a_fill_pick_expected : assert property (@(posedge clk) disable iff (!rst_n) fill_pick_expected);
  a_look_pinned : assert property (@(posedge clk) disable iff (!rst_n) look_pinned);
  a_look_filled : assert property (@(posedge clk) disable iff (!rst_n) (look_filled));
  a_snap_pending : assert property (@(posedge clk) disable iff (!rst_n) snap_pending);
  a_grant_from_head : assert property (@(posedge clk) disable iff (!rst_n) grant_from_head);
  a_pin_kept : assert property (@(posedge clk) disable iff (!rst_n) pin_kept);

  always @(posedge clk) begin
    if (rst_n) begin
      f_unique_tags : assert (unique_tags);
      f_dirty_valid : assert (dirty_valid);
      f_pin_sane : assert (pin_sane);
      f_victim_free : assert (victim_free);
      f_fill_only_invalid : assert (fill_only_invalid);
      f_fill_expected : assert (fill_expected);
      f_fill_pick_expected : assert (fill_pick_expected);
      f_look_pinned : assert (look_pinned);
      f_look_filled : assert (look_filled);
      f_snap_pending : assert (snap_pending);
      f_grant_from_head : assert (grant_from_head);
      f_pin_kept : assert (pin_kept);
    end
  end

endmodule

// Deferred check-byte updates of the datapath
module kmc_dp_ecc_chk #(
    parameter CIDX_W = 5,
    parameter SEQ_W = 9,
    parameter READS_IN_FLIGHT = 128
) (
    input logic clk,
    input logic rst_n,
    input logic look_valid,
    input logic upd_valid,
    input logic upd_ready,
    input logic [5:0] updq_count,
    input logic [4:0] head,
    input logic [SEQ_W-1:0] updq_after_reg[0:31],
    input logic [SEQ_W-1:0] look_seq_reg,
    input logic [SEQ_W-1:0] rd_seq_reg
);

  // A lookup may meet at most one update of a write issued before its read,
  // the head, which enters the cache in the same cycle. A second one would
  // be late, because the PHY returned the reads closer than they issued.
  wire [5:0] pending = updq_count;
  wire [SEQ_W-1:0] second_lag = look_seq_reg - updq_after_reg[head+5'd1];
  wire head_late = look_valid && upd_valid && !upd_ready;
  wire second_late = look_valid && pending >= 6'd2 && !second_lag[SEQ_W-1];
  wire [SEQ_W-1:0] reads_ahead = rd_seq_reg - look_seq_reg;
  wire reads_sane = reads_ahead <= SEQ_W'(READS_IN_FLIGHT);
  wire updq_sane = pending <= 6'd32;

  a_head_in_time : assert property (@(posedge clk) disable iff (!rst_n) !head_late);
  a_second_in_time : assert property (@(posedge clk) disable iff (!rst_n) !second_late);
  a_reads_sane : assert property (@(posedge clk) disable iff (!rst_n) reads_sane);
  a_updq_sane : assert property (@(posedge clk) disable iff (!rst_n) updq_sane);

  always @(posedge clk) begin
    if (rst_n) begin
      f_head_in_time : assert (!head_late);
      f_second_in_time : assert (!second_late);
      f_reads_sane : assert (reads_sane);
      f_updq_sane : assert (updq_sane);
    end
  end

endmodule

// Scrubber
module kmc_ecc_scrub_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state_reg,
    input logic [`KMC_LCOL_W-1:0] lcol_reg,
    input logic look_req,
    input logic wb_req_valid,
    input logic read_req_valid,
    input logic our_merge,
    input logic keep,
    input logic raced_reg,
    input logic bad_reg,
    input logic fixed_reg,
    input logic unpin_valid,
    input logic ev_scrub_corr,
    input logic ev_scrub_drop
);

  localparam [2:0] STATE_MERGE = 3'd5;

  // A scrub never touches the check-byte columns
  wire data_column = !(look_req || wb_req_valid || read_req_valid) || lcol_reg < `KMC_ECC_LCOL_FIRST;
  // Corrected data is written back only from a clean read of the line
  // that no later write reached
  wire keep_allowed = !(our_merge && keep) || (fixed_reg && !bad_reg && !raced_reg);
  wire merge_in_flight = !our_merge || state_reg == STATE_MERGE;
  // The pin of a scrub is released here only when its write-back never issues
  wire unpin_on_drop = !unpin_valid || (our_merge && !keep);
  wire one_event = !(ev_scrub_corr && ev_scrub_drop);

  a_data_column : assert property (@(posedge clk) disable iff (!rst_n) data_column);
  a_keep_allowed : assert property (@(posedge clk) disable iff (!rst_n) keep_allowed);
  a_merge_in_flight : assert property (@(posedge clk) disable iff (!rst_n) merge_in_flight);
  a_unpin_on_drop : assert property (@(posedge clk) disable iff (!rst_n) unpin_on_drop);
  a_one_event : assert property (@(posedge clk) disable iff (!rst_n) one_event);

  always @(posedge clk) begin
    if (rst_n) begin
      f_data_column : assert (data_column);
      f_keep_allowed : assert (keep_allowed);
      f_merge_in_flight : assert (merge_in_flight);
      f_unpin_on_drop : assert (unpin_on_drop);
      f_one_event : assert (one_event);
    end
  end

endmodule

// Reserved entries of the command queue seen by the scrubber
module kmc_cmdq_scrub_chk (
    input logic clk,
    input logic rst_n,
    input logic int_fire,
    input logic int_scrub_wb,
    input logic int_is_write,
    input logic [1:0] int_kind,
    input logic [`KMC_WRQ_IDX_W-1:0] wr_res_index,
    input logic [`KMC_RDQ_IDX_W-1:0] rd_res_index
);

  localparam [1:0] KIND_FILL = 2'd2;

  // The last reserved write entry is kept for check-byte write-backs and the
  // last reserved read entry for fills
  wire wr_kept = !(int_fire && int_scrub_wb) || wr_res_index != `KMC_WRQ_IDX_W'(`KMC_WRQ_DEPTH - 1);
  wire rd_kept = !(int_fire && !int_is_write && int_kind != KIND_FILL) ||
        rd_res_index != `KMC_RDQ_IDX_W'(`KMC_RDQ_DEPTH - 1);

  a_wr_kept : assert property (@(posedge clk) disable iff (!rst_n) wr_kept);
  a_rd_kept : assert property (@(posedge clk) disable iff (!rst_n) rd_kept);

  always @(posedge clk) begin
    if (rst_n) begin
      f_wr_kept : assert (wr_kept);
      f_rd_kept : assert (rd_kept);
    end
  end

endmodule

bind kmc_ecc kmc_ecc_chk #(.NUM_PORTS(NUM_PORTS), .CIDX_W(CIDX_W)) u_kmc_ecc_chk (.*);
bind kmc_ecc_scrub kmc_ecc_scrub_chk u_kmc_ecc_scrub_chk (.*);
bind kmc_cmdq kmc_cmdq_scrub_chk u_kmc_cmdq_scrub_chk (.*);
bind kmc_dp_ecc kmc_dp_ecc_chk #(.CIDX_W(CIDX_W)) u_kmc_dp_ecc_chk (.*);
