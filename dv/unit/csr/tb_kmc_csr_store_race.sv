`include "kmc_defs.vh"

module tb_kmc_csr_store_race;

  localparam NP = 1;
  localparam NC = 1;
  localparam [`KMC_APB_ADDR_W-1:0] UCODE = `KMC_REG_UCODE;

  // Routine: word 0 and word 1 both call word 3, an MRW, so one run
  // executes word 3 twice
  localparam [7:0] MR_ADDRESS = 8'h21;
  localparam [7:0] OLD_DATA = 8'hA3;
  localparam [7:0] NEW_DATA = 8'h55;
  localparam [5:0] SUB_WORD = 6'd3;

  function automatic logic [31:0] op_call(logic [5:0] target);
    return {`KMC_UC_OP_CALL, 22'd0, target};
  endfunction

  function automatic logic [31:0] op_mrw(logic [7:0] data);
    return {`KMC_UC_OP_MRWIMM, 2'b00, 2'b01, 8'd0, MR_ADDRESS, data};
  endfunction

  localparam [31:0] OP_RET = {`KMC_UC_OP_RET, 28'd0};
  localparam [31:0] OP_END = {`KMC_UC_OP_END, 28'd0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // APB
  logic                       psel = 1'b0;
  logic                       penable = 1'b0;
  logic                       pwrite = 1'b0;
  logic [`KMC_APB_ADDR_W-1:0] paddr = '0;
  logic [               31:0] pwdata = '0;
  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;

  // CSR TO ENGINE
  logic                       init_start;
  logic [               31:0] uc_entry;
  logic [               23:0] train_timeout;
  logic                       store_wr_valid;
  logic                       store_wr_table;
  logic [   `KMC_UC_ADDR_W:0] store_index;
  logic [               31:0] store_wr_data;
  logic [               31:0] store_rd_data;
  logic                       init_busy;
  logic                       init_done;
  logic                       init_error;
  logic                       ev_train_timeout;
  logic [               15:0] mrr_result;

  // ENGINE
  logic                       run_req = 1'b0;
  logic [             NC-1:0] maint_valid;
  logic [     `KMC_CMD_W-1:0] maint_type;
  logic [     `KMC_MRA_W-1:0] maint_mra;
  logic [     `KMC_MRD_W-1:0] maint_mrd;

  kmc_csr #(
      .NUM_PORTS   (NP),
      .NUM_CHANNELS(NC),
      .ECC_PRESENT (0)
  ) u_csr (
      .apb_psel        (psel),
      .apb_penable     (penable),
      .apb_pwrite      (pwrite),
      .apb_paddr       (paddr),
      .apb_pwdata      (pwdata),
      .apb_pstrb       (4'hF),
      .apb_prdata      (prdata),
      .apb_pready      (pready),
      .apb_pslverr     (pslverr),
      .irq             (),
      .map_cfg         (),
      .ecc_enable      (),
      .qos_cfg         (),
      .sched_cfg       (),
      .ref_cfg         (),
      .timing_set0     (),
      .timing_set1     (),
      .timing_sel      (1'b0),
      .ev_rd           ('0),
      .ev_wr           ('0),
      .ev_ref          ('0),
      .ev_decerr       ('0),
      .pwr_cfg         (),
      .switch_start    (),
      .switch_busy     (1'b0),
      .switch_done     (1'b0),
      .switch_refused  (1'b0),
      .switch_cost     (16'd0),
      .ecc_cfg         (),
      .ev_ecc_corr     ('0),
      .ev_ecc_uncorr   ('0),
      .ev_ecc_poison   ('0),
      .ev_scrub_corr   ('0),
      .ev_scrub_drop   ('0),
      .ecc_log_valid   ('0),
      .ecc_log         ('0),
      .ev_ref_postponed('0),
      .ev_ref_pullin   ('0),
      .ev_ref_overrun  ('0),
      .slot0_valid     ('0),
      .slot0_type      ('0),
      .grant_valid     ('0),
      .grant_port      ('0),
      .grant_write     ('0),
      .*
  );

  kmc_init #(
      .NUM_CHANNELS(NC)
  ) u_init (
      .start       (init_start),
      .point       (2'd0),
      .run_entry   (6'd0),
      .run_channels(1'b1),
      .maint_rank  (),
      .maint_bank  (),
      .maint_ready (1'b1),
      .mrr_valid   (1'b0),
      .mrr_data    ('0),
      .train_req   (),
      .train_step  (),
      .train_ack   (1'b0),
      .phy_ready   (1'b1),
      .dram_reset_n(),
      .busy        (init_busy),
      .done        (init_done),
      .error       (init_error),
      .*
  );

  // MRW LOG
  logic [7:0] mrw_data[$];

  always @(posedge clk) begin
    if (rst_n && maint_valid[0] && maint_type == `KMC_CMD_MRW && maint_mra == MR_ADDRESS) begin
      mrw_data.push_back(maint_mrd);
    end
  end

  // APB WRITE
  // Inputs change one time unit after the edge. The routine request can be
  // raised for the access cycle of the write.
  bit write_error;

  task automatic apb_write(input logic [`KMC_APB_ADDR_W-1:0] address, input logic [31:0] data,
                           input bit run_in_access);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = data;
    @(posedge clk);
    #1;
    penable = 1'b1;
    if (run_in_access) run_req = 1'b1;
    @(posedge clk);
    #1;
    run_req = 1'b0;
    while (!pready) begin
      @(posedge clk);
      #1;
    end
    write_error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Program the store with the engine idle
    apb_write(UCODE + 12'h000, op_call(SUB_WORD), 1'b0);
    apb_write(UCODE + 12'h004, op_call(SUB_WORD), 1'b0);
    apb_write(UCODE + 12'h008, OP_END, 1'b0);
    apb_write(UCODE + 12'h00C, op_mrw(OLD_DATA), 1'b0);
    apb_write(UCODE + 12'h010, OP_RET, 1'b0);
    if (write_error) begin
      $display("TEST FAILED: store write with the engine idle ended with PSLVERR");
      $finish;
    end

    // Rewrite the called word while a routine starts in the access cycle
    apb_write(UCODE + 12'h00C, op_mrw(NEW_DATA), 1'b1);
    repeat (40) @(posedge clk);

    // One routine must see one version of the store. A write that was
    // refused leaves the old word, and one that was taken before the start
    // gives the new word to both calls.
    $display("rewrite ended with PSLVERR %0b, routine busy %0b, MRW data %p", write_error,
             init_busy, mrw_data);
    if (mrw_data.size() != 2) begin
      $display("TEST FAILED: expected two MRWs, saw %0d", mrw_data.size());
    end else if (mrw_data[0] != mrw_data[1]) begin
      $display("TEST FAILED: one routine executed word %0d as %h and then as %h", SUB_WORD,
               mrw_data[0], mrw_data[1]);
    end else if (write_error && mrw_data[0] != OLD_DATA) begin
      $display("TEST FAILED: a refused write changed the routine");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
