`include "kmc_defs.vh"

module kmc_dp_chk #(
    parameter NUM_PORTS = 4,
    parameter LAT_W = 8,
    parameter TAGQ_PTR_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [LAT_W-1:0] write_latency,
    input logic wd_valid,
    input logic wbuf_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] wbuf_slot,
    input logic wbuf_merge,
    input logic wbuf_lost,
    input logic merge_done_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] merge_done_slot,
    input logic wr_issue_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] wr_issue_slot,
    input logic wr_done_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] wr_done_slot,
    input logic rd_issue_valid,
    input logic fwd_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] fwd_slot,
    input logic fwd_done_valid,
    input logic [`KMC_WRQ_IDX_W-1:0] fwd_done_slot,
    input logic ret_valid,
    input logic [`KMC_PORT_W-1:0] ret_port,
    input logic phy_rd_valid,
    input logic phy_wr_valid,
    input logic fwd_hold_valid_reg,
    input logic fwd_flight_valid_reg,
    input logic phy_takes_ret,
    input logic [1:0] wo_read,
    input logic [1:0] merge_read,
    input logic [1:0] fwd_read,
    input logic [TAGQ_PTR_W:0] tagq_count
);

  localparam SLOTS = `KMC_WRQ_DEPTH;
  localparam TAGQ_DEPTH = 1 << TAGQ_PTR_W;
  localparam FWDQ_DEPTH = `KMC_RDQ_DEPTH;
  localparam WL_MIN = 2;
  localparam WL_MAX = 63;

  // REFERENCE COUNTS
  int read_beats;  // PHY beats still owed to issued reads
  int forwards;
  int merges[SLOTS];
  int slot_forwards[SLOTS];
  bit slot_issued[SLOTS];
  logic first_beat_seen;
  logic [`KMC_WRQ_IDX_W-1:0] first_slot;
  logic first_merge;
  logic wr_issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beats <= 0;
      forwards <= 0;
      first_beat_seen <= 1'b0;
      wr_issue_last <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        merges[s] <= 0;
        slot_forwards[s] <= 0;
        slot_issued[s] <= 1'b0;
      end
    end else begin
      read_beats <= read_beats + (rd_issue_valid ? 2 : 0) - (phy_rd_valid ? 1 : 0);
      forwards <= forwards + (fwd_valid ? 1 : 0) - (fwd_done_valid ? 1 : 0);
      first_beat_seen <= wbuf_valid & ~first_beat_seen;
      first_slot <= wbuf_slot;
      first_merge <= wbuf_merge;
      wr_issue_last <= wr_issue_valid;
      for (int s = 0; s < SLOTS; s++) begin
        merges[s] <= merges[s]
                    + ((wbuf_valid && first_beat_seen && wbuf_merge && int'(wbuf_slot) == s) ? 1 : 0)
                    - ((merge_done_valid && int'(merge_done_slot) == s) ? 1 : 0);
        slot_forwards[s] <= slot_forwards[s]
                    + ((fwd_valid && int'(fwd_slot) == s) ? 1 : 0)
                    - ((fwd_done_valid && int'(fwd_done_slot) == s) ? 1 : 0);
        if (wr_issue_valid && int'(wr_issue_slot) == s) begin
          slot_issued[s] <= 1'b1;
        end else if (wr_done_valid && int'(wr_done_slot) == s) begin
          slot_issued[s] <= 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  wire beat_with_slot = wd_valid == wbuf_valid;
  // A merge that lost its race names the new slot with the second beat
  wire pair_complete = !first_beat_seen ||
        (wbuf_valid && (wbuf_lost ? first_merge && !wbuf_merge :
                        wbuf_slot == first_slot && wbuf_merge == first_merge));
  wire lost_on_second = !wbuf_lost || first_beat_seen;
  // A read keeps its tag until its second beat, and a tag may enter a full
  // queue only in the cycle that the oldest read takes its second beat
  wire tagq_no_overflow = !rd_issue_valid ||
        read_beats - (phy_rd_valid ? 1 : 0) <= 2 * TAGQ_DEPTH - 2;
  wire tagq_in_step = int'(tagq_count) == (read_beats + 1) / 2;
  wire tagq_no_underflow = !phy_rd_valid || read_beats > 0;
  wire fwdq_no_overflow = !fwd_valid || forwards < FWDQ_DEPTH;
  wire fwd_done_owed = !fwd_done_valid || slot_forwards[fwd_done_slot] > 0;
  wire merge_done_owed = !merge_done_valid || merges[merge_done_slot] > 0;
  wire wr_done_owed = !wr_done_valid || slot_issued[wr_done_slot];
  wire wr_spacing = !(wr_issue_valid && wr_issue_last);
  wire wl_in_range = !wr_issue_valid || (write_latency >= WL_MIN && write_latency <= WL_MAX);
  wire issue_settled = !wr_issue_valid || merges[wr_issue_slot] == 0;
  wire issue_not_held = !wr_issue_valid || slot_forwards[wr_issue_slot] == 0;
  wire held_slot_stable = !wbuf_valid || slot_forwards[wbuf_slot] == 0;
  wire fwd_hold_room = !(fwd_hold_valid_reg && fwd_flight_valid_reg && phy_takes_ret);
  wire read_port_single = $onehot0(
      {wo_read[0], merge_read[0], fwd_read[0]}
  ) && $onehot0(
      {wo_read[1], merge_read[1], fwd_read[1]}
  );
  wire port_in_range = !ret_valid || int'(ret_port) < NUM_PORTS;

  // Concurrent form
  a_beat_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) beat_with_slot);
  a_pair_complete :
  assert property (@(posedge clk) disable iff (!rst_n) pair_complete);
  a_lost_on_second :
  assert property (@(posedge clk) disable iff (!rst_n) lost_on_second);
  a_tagq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tagq_no_overflow);
  a_tagq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) tagq_no_underflow);
  a_tagq_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) tagq_in_step);
  a_fwdq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fwdq_no_overflow);
  a_fwd_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_done_owed);
  a_merge_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) merge_done_owed);
  a_wr_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_owed);
  a_wr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) wr_spacing);
  a_wl_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wl_in_range);
  a_issue_settled :
  assert property (@(posedge clk) disable iff (!rst_n) issue_settled);
  a_issue_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) issue_not_held);
  a_held_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n) held_slot_stable);
  a_fwd_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_hold_room);
  a_read_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) read_port_single);
  a_port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) port_in_range);

  // Immediate form for formal
  always @(posedge clk) begin
    if (rst_n) begin
      f_beat_with_slot : assert (beat_with_slot);
      f_pair_complete : assert (pair_complete);
      f_lost_on_second : assert (lost_on_second);
      f_tagq_no_overflow : assert (tagq_no_overflow);
      f_tagq_no_underflow : assert (tagq_no_underflow);
      f_tagq_in_step : assert (tagq_in_step);
      f_fwdq_no_overflow : assert (fwdq_no_overflow);
      f_fwd_done_owed : assert (fwd_done_owed);
      f_merge_done_owed : assert (merge_done_owed);
      f_wr_done_owed : assert (wr_done_owed);
      f_wr_spacing : assert (wr_spacing);
      f_wl_in_range : assert (wl_in_range);
      f_issue_settled : assert (issue_settled);
      f_issue_not_held : assert (issue_not_held);
      f_held_slot_stable : assert (held_slot_stable);
      f_fwd_hold_room : assert (fwd_hold_room);
      f_read_port_single : assert (read_port_single);
      f_port_in_range : assert (port_in_range);
    end
  end

endmodule

bind kmc_dp kmc_dp_chk #(
    .NUM_PORTS(NUM_PORTS),
    .LAT_W    (LAT_W)
) u_kmc_dp_chk (
    .fwd_read            ({u_read.fwd_issue & u_read.fwd_head_second_reg,
                           u_read.fwd_issue & ~u_read.fwd_head_second_reg}),
    .fwd_hold_valid_reg  (u_read.fwd_hold_valid_reg),
    .fwd_flight_valid_reg(u_read.fwd_flight_valid_reg),
    .phy_takes_ret       (u_read.phy_takes_ret),
    .tagq_count          (u_read.tagq_count),
    .*
);
