`ifndef KMC_ECC_TB_SVH
`define KMC_ECC_TB_SVH

// GRANT, PIN AND INTERNAL REQUEST SIGNALS
// Both groups take CIDX_W and WI from the testbench.
`define KMC_ECC_GRANT_SIGNALS \
  logic grant_valid = 1'b0; \
  logic [`KMC_PORT_W-1:0] grant_port = '0; \
  logic [`KMC_REQ_W-1:0] grant_req = '0; \
  logic ecc_wait; \
  logic [CIDX_W-1:0] ecc_index; \
  logic ecc_block; \
  logic ecc_fill_now; \
  logic ecc_fill_taken = 1'b0; \
  logic pin_wr_valid = 1'b0; \
  logic [CIDX_W-1:0] pin_wr_index = '0; \
  logic unpin_fwd_valid = 1'b0; \
  logic [CIDX_W-1:0] unpin_fwd_index = '0; \
  logic pin_drop_valid = 1'b0; \
  logic [CIDX_W-1:0] pin_drop_index = '0; \
  logic fill_pick_valid = 1'b0; \
  logic [CIDX_W-1:0] fill_pick_index = '0; \
  logic int_valid; \
  logic [`KMC_REQ_W-1:0] int_req; \
  logic [1:0] int_kind; \
  logic int_wait; \
  logic [WI-1:0] int_target;

// WRITE-BACK, SCRUB AND CHECK-BYTE SIGNALS
`define KMC_ECC_BACK_SIGNALS \
  logic [WI-1:0] int_slot = '0; \
  logic rmw_req_valid = 1'b0; \
  logic [WI-1:0] rmw_req_slot = '0; \
  logic [CIDX_W-1:0] rmw_req_index = '0; \
  logic [`KMC_RANK_W-1:0] rmw_req_rank = '0; \
  logic [`KMC_BANK_W-1:0] rmw_req_bank = '0; \
  logic [`KMC_ROW_W-1:0] rmw_req_row = '0; \
  logic [`KMC_LCOL_W-1:0] rmw_req_lcol = '0; \
  logic rmw_done_valid = 1'b0; \
  logic [WI-1:0] rmw_done_slot = '0; \
  logic scrub_valid; \
  logic [WI-1:0] scrub_slot; \
  logic scrub_keep; \
  logic scrub_beat_valid = 1'b0; \
  logic scrub_beat_bad = 1'b0; \
  logic scrub_beat_fixed = 1'b0; \
  logic ib_valid; \
  logic ib_half; \
  logic [WI-1:0] ib_slot; \
  logic [`KMC_DATA_W-1:0] ib_data; \
  logic [`KMC_STRB_W-1:0] ib_mask; \
  logic ib_ready = 1'b1; \
  logic look_valid = 1'b0; \
  logic [CIDX_W-1:0] look_index = '0; \
  logic [2:0] look_sub = '0; \
  logic [63:0] look_check; \
  logic fill_valid = 1'b0; \
  logic [CIDX_W-1:0] fill_index = '0; \
  logic fill_half = 1'b0; \
  logic [`KMC_DATA_W-1:0] fill_data = '0; \
  logic upd_valid = 1'b0; \
  logic [CIDX_W-1:0] upd_index = '0; \
  logic [2:0] upd_sub = '0; \
  logic [63:0] upd_check = '0; \
  logic [7:0] upd_words = '0; \
  logic upd_ready;

// CHECKS
// The testbench declares checks and errors.
`define CHECK(cond, what) \
  begin \
    checks++; \
    if (!(cond)) begin \
      errors++; \
      $display("ERROR %0t: %s", $time, what); \
    end \
  end

`endif
