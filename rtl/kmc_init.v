// Microcode engine for DRAM initialization, mode-register tables and training steps.
`include "kmc_defs.vh"

module kmc_init #(
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input wire                      start,
    input wire [              23:0] train_timeout,
    // Only the init entry and the tables of points 0 and 1 are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [              31:0] uc_entry,
    input wire [               1:0] point,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      run_req,
    input wire [`KMC_UC_ADDR_W-1:0] run_entry,
    input wire [  NUM_CHANNELS-1:0] run_channels,

    // STORE ACCESS
    input  wire                    store_wr_valid,
    input  wire                    store_wr_table,
    // The top index bit is spare, both arrays have 64 words
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KMC_UC_ADDR_W:0] store_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            31:0] store_wr_data,
    output wire [            31:0] store_rd_data,

    // MAINTENANCE COMMANDS
    output wire [           NUM_CHANNELS-1:0] maint_valid,
    output wire [             `KMC_CMD_W-1:0] maint_type,
    output wire [            `KMC_RANK_W-1:0] maint_rank,
    output wire [            `KMC_BANK_W-1:0] maint_bank,
    output wire [             `KMC_MRA_W-1:0] maint_mra,
    output wire [             `KMC_MRD_W-1:0] maint_mrd,
    input  wire [           NUM_CHANNELS-1:0] maint_ready,
    input  wire [           NUM_CHANNELS-1:0] mrr_valid,
    input  wire [NUM_CHANNELS*`KMC_MRD_W-1:0] mrr_data,

    // PHY
    output wire [NUM_CHANNELS-1:0] train_req,
    output wire [             3:0] train_step,
    input  wire [NUM_CHANNELS-1:0] train_ack,
    input  wire [NUM_CHANNELS-1:0] phy_ready,
    output wire                    dram_reset_n,

    // STATUS
    output wire        busy,
    output wire        done,
    output wire        error,
    output wire        ev_train_timeout,
    output wire [15:0] mrr_result
);

  localparam NC = NUM_CHANNELS;
  localparam WORD_W = 32;
  localparam ADDR_W = `KMC_UC_ADDR_W;
  localparam TIMEOUT_W = 24;
  localparam WAIT_W = 24;
  localparam STEP_W = 4;
  localparam RANK_MASK_W = 2;
  localparam ENTRY_W = 5;
  localparam COUNT_W = 6;
  localparam TABLE_DEPTH = `KMC_MRW_POINTS * `KMC_MRWTBL_DEPTH;
  localparam RESULT_CHANNELS = 2;

  // MRW TABLE ENTRY, PACKED
  localparam MRW_W = 1 + RANK_MASK_W + `KMC_MRA_W + `KMC_MRD_W;
  localparam MRW_VALID = MRW_W - 1;
  localparam MRW_MASK_LSB = `KMC_MRA_W + `KMC_MRD_W;

  // STORE
  // Both arrays are flops with a read port for the CSR and one for the
  // engine. A write lands one cycle after its APB access cycle. It is
  // dropped if the engine is busy by then, and kmc_csr answers it with
  // PSLVERR, so a routine never sees a word change under it.
  reg     [WORD_W-1:0] ucode_reg                            [0:`KMC_UC_DEPTH-1];
  reg     [ MRW_W-1:0] mrw_table_reg                        [  0:TABLE_DEPTH-1];
  wire    [ADDR_W-1:0] store_word = store_index[ADDR_W-1:0];
  wire                 store_write;
  integer              i;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `KMC_UC_DEPTH; i = i + 1) begin
        ucode_reg[i] <= {WORD_W{1'b0}};
      end
      for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
        mrw_table_reg[i] <= {MRW_W{1'b0}};
      end
    end else if (store_write) begin
      if (store_wr_table) begin
        mrw_table_reg[store_word] <= {
          store_wr_data[`KMC_MRW_VALID],
          store_wr_data[`KMC_MRW_RANKMASK],
          store_wr_data[`KMC_UC_MRA],
          store_wr_data[`KMC_UC_MRD]
        };
      end else begin
        ucode_reg[store_word] <= store_wr_data;
      end
    end
  end

  function [WORD_W-1:0] unpack_entry;
    input [MRW_W-1:0] entry;
    begin
      unpack_entry = {WORD_W{1'b0}};
      unpack_entry[`KMC_MRW_VALID] = entry[MRW_VALID];
      unpack_entry[`KMC_MRW_RANKMASK] = entry[MRW_MASK_LSB+:RANK_MASK_W];
      unpack_entry[`KMC_UC_MRA] = entry[`KMC_MRD_W+:`KMC_MRA_W];
      unpack_entry[`KMC_UC_MRD] = entry[0+:`KMC_MRD_W];
    end
  endfunction

  // The read is registered to keep the word select off the output. kmc_csr
  // presents the address in the APB setup cycle, so the word is ready in
  // the access cycle.
  reg [WORD_W-1:0] store_rd_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_rd_data_reg <= {WORD_W{1'b0}};
    end else if (store_wr_table) begin
      store_rd_data_reg <= unpack_entry(mrw_table_reg[store_word]);
    end else begin
      store_rd_data_reg <= ucode_reg[store_word];
    end
  end

  assign store_rd_data = store_rd_data_reg;

  // ENGINE STATE
  reg busy_reg;
  reg done_reg;
  reg init_run_reg;  // routine was started by start
  reg [NC-1:0] channels_reg;  // channels the routine runs on
  reg [ADDR_W-1:0] pc_reg;
  // Wait and table counts are taken from the fetched word into counters
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORD_W-1:0] instr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ADDR_W-1:0] return_reg;
  reg [WAIT_W-1:0] wait_count_reg;
  reg [ENTRY_W-1:0] entry_index_reg;
  reg [COUNT_W-1:0] entries_left_reg;
  reg [RANK_MASK_W-1:0] rank_issued_reg;
  reg [NC-1:0] mrr_seen_reg;
  reg [NC*`KMC_MRD_W-1:0] mrr_result_reg;
  reg dram_reset_n_reg;
  reg error_reg;

  // DECODE
  wire [3:0] opcode = instr_reg[`KMC_UC_OP];
  wire op_end = opcode == `KMC_UC_OP_END;
  wire op_wait = opcode == `KMC_UC_OP_WAIT;
  wire op_reset = opcode == `KMC_UC_OP_RESET;
  wire op_mrwtbl = opcode == `KMC_UC_OP_MRWTBL;
  wire op_mrwimm = opcode == `KMC_UC_OP_MRWIMM;
  wire op_mrr = opcode == `KMC_UC_OP_MRR;
  wire op_train = opcode == `KMC_UC_OP_TRAIN;
  wire op_call = opcode == `KMC_UC_OP_CALL;
  wire op_ret = opcode == `KMC_UC_OP_RET;
  wire op_cmd = opcode == `KMC_UC_OP_CMD;
  wire op_command = op_mrwtbl | op_mrwimm | op_mrr | op_cmd;

  // CMD passes only the rank-wide maintenance commands
  wire [`KMC_CMD_W-1:0] raw_command = instr_reg[`KMC_UC_CMD];
  wire raw_allowed = (raw_command == `KMC_CMD_PREA) | (raw_command == `KMC_CMD_REFAB) |
        (raw_command == `KMC_CMD_SRE) | (raw_command == `KMC_CMD_SRX) |
        (raw_command == `KMC_CMD_PDE) | (raw_command == `KMC_CMD_PDX);

  wire [MRW_W-1:0] table_entry = mrw_table_reg[{point[0], entry_index_reg}];
  wire entry_valid = table_entry[MRW_VALID];
  wire [RANK_MASK_W-1:0] entry_ranks = table_entry[MRW_MASK_LSB+:RANK_MASK_W];
  wire [RANK_MASK_W-1:0] instr_ranks = instr_reg[`KMC_UC_RANKMASK];

  // RANK SEQUENCE
  reg [RANK_MASK_W-1:0] command_ranks;

  always @(*) begin
    command_ranks = {RANK_MASK_W{1'b0}};
    if (op_mrwtbl) begin
      command_ranks = (entry_valid & (entries_left_reg != {COUNT_W{1'b0}})) ? entry_ranks :
                {RANK_MASK_W{1'b0}};
    end else if (op_mrwimm | op_mrr) begin
      command_ranks = instr_ranks;
    end else if (op_cmd) begin
      command_ranks = raw_allowed ? instr_ranks : {RANK_MASK_W{1'b0}};
    end
  end

  wire [RANK_MASK_W-1:0] ranks_left = command_ranks & ~rank_issued_reg;
  wire issue_rank = ~ranks_left[0];

  // COMMAND SLOT
  reg [NC-1:0] maint_valid_reg;
  reg [`KMC_CMD_W-1:0] maint_type_reg;
  reg [`KMC_RANK_W-1:0] maint_rank_reg;
  reg [`KMC_MRA_W-1:0] maint_mra_reg;
  reg [`KMC_MRD_W-1:0] maint_mrd_reg;

  wire slot_free = ~|(maint_valid_reg & ~maint_ready);
  wire mrr_complete = &mrr_seen_reg;
  wire command_step = busy_reg & op_command & slot_free & (~op_mrr | mrr_complete);
  wire issue = command_step & (ranks_left != {RANK_MASK_W{1'b0}});
  wire group_done = command_step & (ranks_left == {RANK_MASK_W{1'b0}});
  wire last_entry = entries_left_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire entry_advance = op_mrwtbl & group_done & ~last_entry;

  // TRAINING HANDSHAKE
  reg train_req_reg;
  reg [STEP_W-1:0] train_step_reg;
  reg [NC-1:0] ack_seen_reg;
  reg [TIMEOUT_W-1:0] train_count_reg;
  reg timed_out_reg;
  reg ev_timeout_reg;

  wire all_acked = &(ack_seen_reg | train_ack | ~channels_reg);
  wire train_raise = busy_reg & op_train & ~train_req_reg;
  wire train_finish = busy_reg & op_train & train_req_reg & all_acked;
  wire train_expire = train_req_reg & ~&(ack_seen_reg | ~channels_reg) & ~timed_out_reg &
        (train_count_reg == train_timeout);

  // INSTRUCTION COMPLETION
  reg instr_done;

  always @(*) begin
    case (opcode)
      `KMC_UC_OP_WAIT:    instr_done = wait_count_reg[WAIT_W-1:1] == {(WAIT_W - 1) {1'b0}};
      `KMC_UC_OP_MRWTBL:  instr_done = group_done & last_entry;
      `KMC_UC_OP_MRWIMM:  instr_done = group_done;
      `KMC_UC_OP_MRR:     instr_done = group_done;
      `KMC_UC_OP_CMD:     instr_done = group_done;
      `KMC_UC_OP_TRAIN:   instr_done = train_req_reg & all_acked;
      `KMC_UC_OP_WAITPHY: instr_done = &phy_ready;
      default:            instr_done = 1'b1;
    endcase
  end

  // FETCH
  // The next instruction is read from the store as the current one ends,
  // so an instruction that waits on nothing takes one cycle.
  wire start_accept = start & ~busy_reg;
  // A routine is held in the cycle that a store write lands, because its
  // first fetch would read the word before the write.
  wire run_accept = run_req & ~busy_reg & ~start & ~store_wr_valid;
  wire stop = busy_reg & op_end;
  wire step = busy_reg & instr_done & ~op_end;
  wire fetch = start_accept | run_accept | step;
  reg [ADDR_W-1:0] fetch_addr;

  always @(*) begin
    if (start_accept) begin
      fetch_addr = uc_entry[ADDR_W-1:0];
    end else if (run_accept) begin
      fetch_addr = run_entry;
    end else if (op_call) begin
      fetch_addr = instr_reg[`KMC_UC_TARGET];
    end else if (op_ret) begin
      fetch_addr = return_reg;
    end else begin
      fetch_addr = pc_reg + 1'b1;
    end
  end

  wire [WORD_W-1:0] fetch_word = ucode_reg[fetch_addr];

  assign store_write = store_wr_valid & ~busy_reg;

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= 1'b0;
      done_reg         <= 1'b0;
      init_run_reg     <= 1'b0;
      channels_reg     <= {NC{1'b1}};
      pc_reg           <= {ADDR_W{1'b0}};
      instr_reg        <= {WORD_W{1'b0}};
      return_reg       <= {ADDR_W{1'b0}};
      wait_count_reg   <= {WAIT_W{1'b0}};
      entry_index_reg  <= {ENTRY_W{1'b0}};
      entries_left_reg <= {COUNT_W{1'b0}};
      rank_issued_reg  <= {RANK_MASK_W{1'b0}};
      dram_reset_n_reg <= 1'b0;
    end else begin
      if (start_accept | run_accept) begin
        busy_reg     <= 1'b1;
        init_run_reg <= start_accept;
        channels_reg <= start_accept ? {NC{1'b1}} : run_channels;
      end else if (stop) begin
        busy_reg <= 1'b0;
        if (init_run_reg) begin
          done_reg <= 1'b1;
        end
      end

      if (busy_reg & op_call) begin
        return_reg <= pc_reg + 1'b1;
      end

      if (busy_reg & op_reset) begin
        dram_reset_n_reg <= instr_reg[`KMC_UC_RESET_VAL];
      end

      if (fetch) begin
        pc_reg           <= fetch_addr;
        instr_reg        <= fetch_word;
        wait_count_reg   <= fetch_word[`KMC_UC_WAIT];
        entry_index_reg  <= fetch_word[`KMC_UC_TBL_FIRST];
        entries_left_reg <= fetch_word[`KMC_UC_TBL_COUNT];
        rank_issued_reg  <= {RANK_MASK_W{1'b0}};
      end else begin
        if (busy_reg & op_wait) begin
          wait_count_reg <= wait_count_reg - 1'b1;
        end
        if (entry_advance) begin
          entry_index_reg  <= entry_index_reg + 1'b1;
          entries_left_reg <= entries_left_reg - 1'b1;
          rank_issued_reg  <= {RANK_MASK_W{1'b0}};
        end else if (issue) begin
          rank_issued_reg[issue_rank] <= 1'b1;
        end
      end
    end
  end

  // MAINTENANCE PORT
  always @(posedge clk) begin
    if (!rst_n) begin
      maint_valid_reg <= {NC{1'b0}};
      maint_type_reg  <= `KMC_CMD_NOP;
      maint_rank_reg  <= {`KMC_RANK_W{1'b0}};
      maint_mra_reg   <= {`KMC_MRA_W{1'b0}};
      maint_mrd_reg   <= {`KMC_MRD_W{1'b0}};
    end else if (issue) begin
      maint_valid_reg <= channels_reg;
      maint_rank_reg  <= issue_rank;
      if (op_mrwtbl) begin
        maint_type_reg <= `KMC_CMD_MRW;
        maint_mra_reg  <= table_entry[`KMC_MRD_W+:`KMC_MRA_W];
        maint_mrd_reg  <= table_entry[0+:`KMC_MRD_W];
      end else if (op_mrwimm) begin
        maint_type_reg <= `KMC_CMD_MRW;
        maint_mra_reg  <= instr_reg[`KMC_UC_MRA];
        maint_mrd_reg  <= instr_reg[`KMC_UC_MRD];
      end else if (op_mrr) begin
        maint_type_reg <= `KMC_CMD_MRR;
        maint_mra_reg  <= instr_reg[`KMC_UC_MRA];
        maint_mrd_reg  <= {`KMC_MRD_W{1'b0}};
      end else begin
        maint_type_reg <= raw_command;
        maint_mra_reg  <= {`KMC_MRA_W{1'b0}};
        maint_mrd_reg  <= {`KMC_MRD_W{1'b0}};
      end
    end else begin
      maint_valid_reg <= maint_valid_reg & ~maint_ready;
    end
  end

  // MRR RESULTS
  // Each MRR waits for one result per channel. The first result of a
  // channel after the command is the one kept.
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_result
      always @(posedge clk) begin
        if (!rst_n) begin
          mrr_seen_reg[c] <= 1'b1;
          mrr_result_reg[c*`KMC_MRD_W+:`KMC_MRD_W] <= {`KMC_MRD_W{1'b0}};
        end else if (fetch) begin
          mrr_seen_reg[c] <= 1'b1;
        end else if (issue & op_mrr) begin
          mrr_seen_reg[c] <= ~channels_reg[c];
        end else if (busy_reg & op_mrr & mrr_valid[c] & ~mrr_seen_reg[c]) begin
          mrr_seen_reg[c] <= 1'b1;
          mrr_result_reg[c*`KMC_MRD_W+:`KMC_MRD_W] <= mrr_data[c*`KMC_MRD_W+:`KMC_MRD_W];
        end
      end
    end

    if (NC < RESULT_CHANNELS) begin : g_result_pad
      assign mrr_result = {{((RESULT_CHANNELS - NC) * `KMC_MRD_W) {1'b0}}, mrr_result_reg};
    end else begin : g_result_full
      assign mrr_result = mrr_result_reg;
    end
  endgenerate

  // TRAINING
  // The step times out in its cycle train_timeout (counted from 0 when
  // train_req rises) unless every channel acknowledged in an earlier cycle.
  // It flags the error once and keeps waiting, because the PHY may still
  // finish the step.
  always @(posedge clk) begin
    if (!rst_n) begin
      train_req_reg   <= 1'b0;
      train_step_reg  <= {STEP_W{1'b0}};
      ack_seen_reg    <= {NC{1'b0}};
      train_count_reg <= {TIMEOUT_W{1'b0}};
      timed_out_reg   <= 1'b0;
      ev_timeout_reg  <= 1'b0;
      error_reg       <= 1'b0;
    end else begin
      ev_timeout_reg <= train_expire;
      if (train_expire) begin
        timed_out_reg <= 1'b1;
        error_reg     <= 1'b1;
      end

      if (train_raise) begin
        train_req_reg   <= 1'b1;
        train_step_reg  <= instr_reg[`KMC_UC_TRAIN_STEP];
        ack_seen_reg    <= {NC{1'b0}};
        train_count_reg <= {TIMEOUT_W{1'b0}};
        timed_out_reg   <= 1'b0;
      end else if (train_finish) begin
        train_req_reg <= 1'b0;
      end else if (train_req_reg) begin
        ack_seen_reg <= ack_seen_reg | train_ack;
        if (~timed_out_reg) begin
          train_count_reg <= train_count_reg + 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  assign maint_valid      = maint_valid_reg;
  assign maint_type       = maint_type_reg;
  assign maint_rank       = maint_rank_reg;
  assign maint_bank       = {`KMC_BANK_W{1'b0}};
  assign maint_mra        = maint_mra_reg;
  assign maint_mrd        = maint_mrd_reg;
  // Each channel sees its request drop in the cycle after its own acknowledge
  assign train_req        = {NUM_CHANNELS{train_req_reg}} & ~ack_seen_reg & channels_reg;
  assign train_step       = train_step_reg;
  assign dram_reset_n     = dram_reset_n_reg;
  assign busy             = busy_reg;
  assign done             = done_reg;
  assign error            = error_reg;
  assign ev_train_timeout = ev_timeout_reg;

endmodule
