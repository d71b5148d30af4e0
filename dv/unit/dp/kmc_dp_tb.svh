`ifndef KMC_DP_TB_SVH
`define KMC_DP_TB_SVH

// READ SIGNALS
`define KMC_DP_READ_SIGNALS \
  logic rd_issue_valid; \
  logic [`KMC_CTAG_W-1:0] rd_issue_ctag; \
  logic ret_valid; \
  logic [`KMC_PORT_W-1:0] ret_port; \
  logic [`KMC_TAG_W-1:0] ret_tag; \
  logic ret_beat; \
  logic [`KMC_RESP_W-1:0] ret_resp; \
  logic [`KMC_DATA_W-1:0] ret_data; \
  logic phy_rd_valid; \
  logic [`KMC_DATA_W-1:0] phy_rd_data;

// READ ISSUE AND RETURN
// A group ends without a comma, so the instance puts one between groups.
`define KMC_DP_READ_PORTS \
      .rd_issue_valid  (rd_issue_valid), \
      .rd_issue_ctag   (rd_issue_ctag), \
      .ret_valid       (ret_valid), \
      .ret_port        (ret_port), \
      .ret_tag         (ret_tag), \
      .ret_beat        (ret_beat), \
      .ret_resp        (ret_resp), \
      .ret_data        (ret_data), \
      .phy_rd_valid    (phy_rd_valid), \
      .phy_rd_data     (phy_rd_data)

// NO WRITES, FORWARDS OR MRR
`define KMC_DP_NO_WRITES \
      .wd_valid        (1'b0), \
      .wd_data         ('0), \
      .wd_strb         ('0), \
      .wbuf_valid      (1'b0), \
      .wbuf_slot       ('0), \
      .wbuf_merge      (1'b0), \
      .wbuf_lost       (1'b0), \
      .merge_done_valid(), \
      .merge_done_slot (), \
      .wr_issue_valid  (1'b0), \
      .wr_issue_slot   ('0), \
      .wr_done_valid   (), \
      .wr_done_slot    (), \
      .rd_issue_mrr    (1'b0), \
      .fwd_valid       (1'b0), \
      .fwd_slot        ('0), \
      .fwd_entry       ('0), \
      .fwd_ctag        ('0), \
      .fwd_done_valid  (), \
      .fwd_done_slot   (), \
      .fwd_done_entry  (), \
      .mrr_valid       (), \
      .mrr_ctag        (), \
      .mrr_data        (), \
      .phy_wr_valid    (), \
      .phy_wr_data     (), \
      .phy_wr_mask     ()

// ECC OFF ON THE READ SIDE
`define KMC_DP_NO_ECC_READS \
      .ecc_on          (1'b0), \
      .rd_issue_kind   (2'd0), \
      .rd_issue_index  ('0), \
      .rd_issue_rank   ('0), \
      .rd_issue_bank   ('0), \
      .rd_issue_row    ('0), \
      .rd_issue_lcol   ('0), \
      .rd_issue_target ('0), \
      .look_valid      (), \
      .look_index      (), \
      .look_sub        (), \
      .look_check      (64'd0), \
      .ev_ecc_corr     (), \
      .ev_ecc_uncorr   (), \
      .ecc_log_valid   (), \
      .ecc_log         ()

// NO ECC WRITES, READ-MODIFY-WRITES OR CHECK-BYTE UPDATES
`define KMC_DP_NO_ECC_WRITES \
      .wr_issue_ecc    (1'b0), \
      .wr_issue_index  ('0), \
      .wr_issue_sub    (3'd0), \
      .ib_valid        (1'b0), \
      .ib_half         (1'b0), \
      .ib_slot         ('0), \
      .ib_data         ('0), \
      .ib_mask         ('0), \
      .ib_ready        (), \
      .int_done_valid  (), \
      .int_done_slot   (), \
      .fill_valid      (), \
      .fill_index      (), \
      .fill_half       (), \
      .fill_data       (), \
      .upd_valid       (), \
      .upd_index       (), \
      .upd_sub         (), \
      .upd_check       (), \
      .upd_words       (), \
      .upd_ready       (1'b1), \
      .ev_ecc_poison   (), \
      .rmw_done_valid  (), \
      .rmw_done_slot   (), \
      .rmw_done_poison ()

`endif
