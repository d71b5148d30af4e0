`include "kmc_defs.vh"

module kmc_axi_port_chk #(
    parameter int NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic accept_enable,

    // AXI
    input logic [  `KMC_ID_W-1:0] s_axi_awid,
    input logic [ `KMC_LEN_W-1:0] s_axi_awlen,
    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic                   s_axi_wlast,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic [  `KMC_ID_W-1:0] s_axi_bid,
    input logic [`KMC_RESP_W-1:0] s_axi_bresp,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic [  `KMC_ID_W-1:0] s_axi_arid,
    input logic [ `KMC_LEN_W-1:0] s_axi_arlen,
    input logic                   s_axi_arvalid,
    input logic                   s_axi_arready,
    input logic [  `KMC_ID_W-1:0] s_axi_rid,
    input logic [`KMC_DATA_W-1:0] s_axi_rdata,
    input logic [`KMC_RESP_W-1:0] s_axi_rresp,
    input logic                   s_axi_rlast,
    input logic                   s_axi_rvalid,
    input logic                   s_axi_rready,

    // CHANNEL SIDE
    input logic [            NUM_CHANNELS-1:0] rdreq_valid,
    input logic [ NUM_CHANNELS*`KMC_REQ_W-1:0] rdreq_data,
    input logic [            NUM_CHANNELS-1:0] rdreq_ready,
    input logic [            NUM_CHANNELS-1:0] wrreq_valid,
    input logic [ NUM_CHANNELS*`KMC_REQ_W-1:0] wrreq_data,
    input logic [            NUM_CHANNELS-1:0] wrreq_ready,
    input logic [            NUM_CHANNELS-1:0] wd_valid,
    input logic [NUM_CHANNELS*`KMC_DATA_W-1:0] wd_data,
    input logic [NUM_CHANNELS*`KMC_STRB_W-1:0] wd_strb,
    input logic [            NUM_CHANNELS-1:0] ret_valid,
    input logic [ NUM_CHANNELS*`KMC_TAG_W-1:0] ret_tag,
    input logic [            NUM_CHANNELS-1:0] ret_beat,
    input logic [            NUM_CHANNELS-1:0] wdone_valid,
    input logic [ NUM_CHANNELS*`KMC_TAG_W-1:0] wdone_tag,

    // INTERNAL STATE
    input logic                  rob_alloc_valid,
    input logic [`KMC_TAG_W-1:0] rob_alloc_slot,
    input logic [          31:0] rob_allocated,
    input logic [          31:0] rob_present0,
    input logic [          31:0] rob_present1,
    input logic [          31:0] rob_released,
    input logic                  rob_alloc_repeat,
    input logic [`KMC_TAG_W-1:0] rob_keep_slot,
    input logic                  wbuf_run_take,
    input logic [           2:0] wbuf_entry_pick,
    input logic [           7:0] wbuf_entry_alloc,
    input logic [           7:0] wbuf_entry_done,
    input logic [           7:0] wbuf_entry_sent,
    input logic                  wbuf_run_repeat,
    input logic [           2:0] wbuf_keep_entry,
    input logic                  rd_line_decerr,
    input logic                  wr_line_decerr,
    input logic [`KMC_DECERR_EV_W-1:0] ev_decerr
);

  localparam int TAG_W = `KMC_TAG_W;
  localparam int AR_DEPTH = 256;
  localparam int AW_DEPTH = 64;
  localparam int AR_PTR_W = 8;
  localparam int AW_PTR_W = 6;

  wire ar_fire = s_axi_arvalid & s_axi_arready;
  wire aw_fire = s_axi_awvalid & s_axi_awready;
  wire w_fire = s_axi_wvalid & s_axi_wready;
  wire r_fire = s_axi_rvalid & s_axi_rready;
  wire b_fire = s_axi_bvalid & s_axi_bready;

  // HANDSHAKES
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);
  a_ready_before_init :
  assert property (@(posedge clk) !accept_enable |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);
  a_valid_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axi_rvalid && !s_axi_bvalid && rdreq_valid == '0
                                              && wrreq_valid == '0 && wd_valid == '0);
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
                     && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid
                     && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      a_rdreq_stable :
      assert property (@(posedge clk) disable iff (!rst_n) rdreq_valid[c] && !rdreq_ready[c] |=> rdreq_valid[c]
                             && $stable(
          rdreq_data[c*`KMC_REQ_W+:`KMC_REQ_W]
      ));
      a_wrreq_stable :
      assert property (@(posedge clk) disable iff (!rst_n) wrreq_valid[c] && !wrreq_ready[c] |=> wrreq_valid[c]
                             && $stable(
          wrreq_data[c*`KMC_REQ_W+:`KMC_REQ_W]
      ));
      a_wd_idle_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !wd_valid[c] |-> wd_data[c*`KMC_DATA_W+:`KMC_DATA_W] == '0
                             && wd_strb[c*`KMC_STRB_W+:`KMC_STRB_W] == '0);
      a_no_back_to_back_write_grant :
      assert property (@(posedge clk) disable iff (!rst_n) wrreq_valid[c] && wrreq_ready[c] |=> !(wrreq_valid[c]
                             && wrreq_ready[c]));
      a_ret_slot_allocated :
      assert property (@(posedge clk) disable iff (!rst_n) ret_valid[c] |->
                             rob_allocated[ret_tag[c*TAG_W+:TAG_W]]);
      a_ret_beat_once :
      assert property (@(posedge clk) disable iff (!rst_n) ret_valid[c] |-> !(ret_beat[c]
                             ? rob_present1[ret_tag[c*TAG_W+:TAG_W]] : rob_present0[ret_tag[c*TAG_W+:TAG_W]]));
      a_wdone_entry_live :
      assert property (@(posedge clk) disable iff (!rst_n) wdone_valid[c] |->
                             wbuf_entry_alloc[wdone_tag[c*TAG_W+:3]] && !wbuf_entry_done[wdone_tag[c*TAG_W+:3]]
                             && wdone_tag[c*TAG_W+3+:TAG_W-3] == '0);
    end
  endgenerate

  // SLOTS AND ENTRIES
  a_rob_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc_valid |-> !rob_allocated[rob_alloc_slot]);
  a_wbuf_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_run_take |-> !wbuf_entry_alloc[wbuf_entry_pick]);

  // A repeat run finds the line of its first run still held
  a_rob_kept_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc_valid && rob_alloc_repeat |->
                     rob_allocated[rob_keep_slot] && !rob_released[rob_keep_slot]);
  a_wbuf_kept_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_run_take && wbuf_run_repeat |->
                     wbuf_entry_alloc[wbuf_keep_entry] && !wbuf_entry_sent[wbuf_keep_entry]);

  // DECODE ERROR EVENTS
  // Every failed line is reported in the cycle after it fails
  logic [`KMC_DECERR_EV_W-1:0] decerr_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decerr_due <= '0;
    end else begin
      decerr_due <= `KMC_DECERR_EV_W'(rd_line_decerr) + `KMC_DECERR_EV_W'(wr_line_decerr);
    end
  end

  a_decerr_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ev_decerr == decerr_due);

  // OUTSTANDING READS IN ACCEPT ORDER
  logic [ AR_DEPTH-1:0] ar_live;
  logic [`KMC_ID_W-1:0] ar_id         [AR_DEPTH];
  logic [          8:0] ar_beats      [AR_DEPTH];
  logic [ AR_PTR_W-1:0] ar_tail;
  logic                 r_in_burst;
  logic [ AR_PTR_W-1:0] r_entry;
  logic [          8:0] r_count;

  // Oldest live read of the R beat's ID, searched from the tail backwards
  logic                 r_match;
  logic [ AR_PTR_W-1:0] r_match_entry;
  always_comb begin
    r_match = 1'b0;
    r_match_entry = '0;
    for (int k = 1; k <= AR_DEPTH; k++) begin
      automatic logic [AR_PTR_W-1:0] e = ar_tail + AR_PTR_W'(k);
      if (!r_match && ar_live[e] && ar_id[e] == s_axi_rid) begin
        r_match = 1'b1;
        r_match_entry = e;
      end
    end
  end

  wire [AR_PTR_W-1:0] r_current = r_in_burst ? r_entry : r_match_entry;
  wire r_known = r_in_burst | r_match;
  wire r_last_due = (r_count == ar_beats[r_current] - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_live    <= '0;
      ar_tail    <= '0;
      r_in_burst <= 1'b0;
      r_count    <= '0;
    end else begin
      if (r_fire) begin
        r_in_burst <= ~s_axi_rlast;
        r_entry    <= r_current;
        r_count    <= s_axi_rlast ? 9'd0 : r_count + 1'b1;
        if (s_axi_rlast) ar_live[r_current] <= 1'b0;
      end
      if (ar_fire) begin
        ar_live[ar_tail]  <= 1'b1;
        ar_id[ar_tail]    <= s_axi_arid;
        ar_beats[ar_tail] <= {1'b0, s_axi_arlen} + 9'd1;
        ar_tail           <= ar_tail + 1'b1;
      end
    end
  end

  a_r_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> r_known);
  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && r_in_burst |-> s_axi_rid == ar_id[r_entry]);
  a_rlast_once :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> s_axi_rlast == r_last_due);
  a_ar_list :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_live[ar_tail]);

  // OUTSTANDING WRITES IN ACCEPT ORDER
  logic [ AW_DEPTH-1:0] aw_live;
  logic [`KMC_ID_W-1:0] aw_id         [AW_DEPTH];
  logic [ AW_PTR_W-1:0] aw_tail;
  logic                 b_match;
  logic [ AW_PTR_W-1:0] b_match_entry;

  always_comb begin
    b_match = 1'b0;
    b_match_entry = '0;
    for (int k = 1; k <= AW_DEPTH; k++) begin
      automatic logic [AW_PTR_W-1:0] e = aw_tail + AW_PTR_W'(k);
      if (!b_match && aw_live[e] && aw_id[e] == s_axi_bid) begin
        b_match = 1'b1;
        b_match_entry = e;
      end
    end
  end

  // W beats are accepted in AW order, so their lengths queue up
  logic [         8:0] w_len_queue[AW_DEPTH];
  logic [AW_PTR_W-1:0] w_head;
  logic [AW_PTR_W-1:0] w_tail;
  logic [         8:0] w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_live <= '0;
      aw_tail <= '0;
      w_head  <= '0;
      w_tail  <= '0;
      w_count <= '0;
    end else begin
      if (b_fire && b_match) aw_live[b_match_entry] <= 1'b0;
      if (aw_fire) begin
        aw_live[aw_tail]    <= 1'b1;
        aw_id[aw_tail]      <= s_axi_awid;
        aw_tail             <= aw_tail + 1'b1;
        w_len_queue[w_tail] <= {1'b0, s_axi_awlen} + 9'd1;
        w_tail              <= w_tail + 1'b1;
      end
      if (w_fire) begin
        w_count <= s_axi_wlast ? 9'd0 : w_count + 1'b1;
        if (s_axi_wlast) w_head <= w_head + 1'b1;
      end
    end
  end

  a_b_has_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_match);
  a_aw_list :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_live[aw_tail]);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_head != w_tail);
  a_wlast_matches_awlen :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> s_axi_wlast == (w_count == w_len_queue[w_head] - 1'b1));

  // IMMEDIATE FORMS
  logic                    past_valid = 1'b0;  // the first edge has no past
  logic                    past_r_stall;
  logic                    past_b_stall;
  logic [   `KMC_ID_W-1:0] past_rid;
  logic [ `KMC_DATA_W-1:0] past_rdata;
  logic [ `KMC_RESP_W-1:0] past_rresp;
  logic                    past_rlast;
  logic [   `KMC_ID_W-1:0] past_bid;
  logic [ `KMC_RESP_W-1:0] past_bresp;
  logic                    past_reset;
  logic [NUM_CHANNELS-1:0] past_write_grant;

  always_ff @(posedge clk) begin
    past_valid       <= 1'b1;
    past_reset       <= !rst_n;
    past_r_stall     <= rst_n && s_axi_rvalid && !s_axi_rready;
    past_b_stall     <= rst_n && s_axi_bvalid && !s_axi_bready;
    past_rid         <= s_axi_rid;
    past_rdata       <= s_axi_rdata;
    past_rresp       <= s_axi_rresp;
    past_rlast       <= s_axi_rlast;
    past_bid         <= s_axi_bid;
    past_bresp       <= s_axi_bresp;
    past_write_grant <= rst_n ? (wrreq_valid & wrreq_ready) : '0;
  end

  always @(posedge clk) begin
    if (!rst_n || !accept_enable) begin
      assert (!s_axi_awready && !s_axi_wready && !s_axi_arready);
    end
    if (past_valid && past_reset) begin
      assert (!s_axi_rvalid && !s_axi_bvalid && rdreq_valid == '0 && wrreq_valid == '0 && wd_valid == '0);
    end
    if (rst_n && past_valid && past_r_stall) begin
      assert (s_axi_rvalid && s_axi_rid == past_rid && s_axi_rdata == past_rdata && s_axi_rresp == past_rresp
                    && s_axi_rlast == past_rlast);
    end
    if (rst_n && past_valid && past_b_stall) begin
      assert (s_axi_bvalid && s_axi_bid == past_bid && s_axi_bresp == past_bresp);
    end
    if (rst_n) begin
      assert (((wrreq_valid & wrreq_ready) & past_write_grant) == '0);
      assert (!rob_alloc_valid || !rob_allocated[rob_alloc_slot]);
      assert (!wbuf_run_take || !wbuf_entry_alloc[wbuf_entry_pick]);
      assert (!(rob_alloc_valid && rob_alloc_repeat)
              || (rob_allocated[rob_keep_slot] && !rob_released[rob_keep_slot]));
      assert (!(wbuf_run_take && wbuf_run_repeat)
              || (wbuf_entry_alloc[wbuf_keep_entry] && !wbuf_entry_sent[wbuf_keep_entry]));
      assert (ev_decerr == decerr_due);
      assert (!r_fire || (r_known && s_axi_rlast == r_last_due));
      assert (!(r_fire && r_in_burst) || s_axi_rid == ar_id[r_entry]);
      assert (!ar_fire || !ar_live[ar_tail]);
      assert (!b_fire || b_match);
      assert (!aw_fire || !aw_live[aw_tail]);
      assert (!w_fire || (w_head != w_tail && s_axi_wlast == (w_count == w_len_queue[w_head] - 1'b1)));
      for (int n = 0; n < NUM_CHANNELS; n++) begin
        assert (wd_valid[n] || (wd_data[n*`KMC_DATA_W+:`KMC_DATA_W] == '0
                                        && wd_strb[n*`KMC_STRB_W+:`KMC_STRB_W] == '0));
        assert (!ret_valid[n] || (rob_allocated[ret_tag[n*TAG_W+:TAG_W]] && !(ret_beat[n]
                        ? rob_present1[ret_tag[n*TAG_W+:TAG_W]] : rob_present0[ret_tag[n*TAG_W+:TAG_W]])));
        assert (!wdone_valid[n] || (wbuf_entry_alloc[wdone_tag[n*TAG_W+:3]]
                                            && !wbuf_entry_done[wdone_tag[n*TAG_W+:3]]));
      end
    end
  end

endmodule

module kmc_axi_port_fifo_chk #(
    parameter int BODY_ADDR_W = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push,
    input logic                 pop,
    input logic                 head_valid,
    input logic [BODY_ADDR_W:0] count
);

  localparam int CAPACITY = (1 << BODY_ADDR_W) + 1;

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count != CAPACITY);
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != 0));

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(push && !pop) || count != CAPACITY);
      assert (!pop || head_valid);
      assert (head_valid == (count != 0));
    end
  end

endmodule

bind kmc_axi_port_fifo kmc_axi_port_fifo_chk #(
    .BODY_ADDR_W(BODY_ADDR_W)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .count     (count)
);

bind kmc_axi_port kmc_axi_port_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_port_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .accept_enable   (accept_enable),
    .s_axi_awid      (s_axi_awid),
    .s_axi_awlen     (s_axi_awlen),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_wlast     (s_axi_wlast),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_bid       (s_axi_bid),
    .s_axi_bresp     (s_axi_bresp),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_bready    (s_axi_bready),
    .s_axi_arid      (s_axi_arid),
    .s_axi_arlen     (s_axi_arlen),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_rid       (s_axi_rid),
    .s_axi_rdata     (s_axi_rdata),
    .s_axi_rresp     (s_axi_rresp),
    .s_axi_rlast     (s_axi_rlast),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_rready    (s_axi_rready),
    .rdreq_valid     (rdreq_valid),
    .rdreq_data      (rdreq_data),
    .rdreq_ready     (rdreq_ready),
    .wrreq_valid     (wrreq_valid),
    .wrreq_data      (wrreq_data),
    .wrreq_ready     (wrreq_ready),
    .wd_valid        (wd_valid),
    .wd_data         (wd_data),
    .wd_strb         (wd_strb),
    .ret_valid       (ret_valid),
    .ret_tag         (ret_tag),
    .ret_beat        (ret_beat),
    .wdone_valid     (wdone_valid),
    .wdone_tag       (wdone_tag),
    .rob_alloc_valid (rd_push),
    .rob_alloc_slot  (rd_slot),
    .rob_allocated   (u_rob.allocated_reg),
    .rob_present0    (u_rob.present0_reg),
    .rob_present1    (u_rob.present1_reg),
    .rob_released    (u_rob.released_reg),
    .rob_alloc_repeat(rd_run_repeat),
    .rob_keep_slot   (u_rob.keep_slot_reg),
    .wbuf_run_take   (wr_run_take),
    .wbuf_entry_pick (u_wbuf.entry_pick),
    .wbuf_entry_alloc(u_wbuf.entry_alloc_reg),
    .wbuf_entry_done (u_wbuf.entry_done_reg),
    .wbuf_entry_sent (u_wbuf.entry_sent_reg),
    .wbuf_run_repeat (wr_run_repeat),
    .wbuf_keep_entry (u_wbuf.keep_entry_reg),
    .rd_line_decerr  (rd_line_decerr),
    .wr_line_decerr  (line_take & wr_decerr),
    .ev_decerr       (ev_decerr)
);
