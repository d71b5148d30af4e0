// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
`include "kmc_defs.vh"

module tb_kmc_init #(
    parameter NUM_CHANNELS = 2
);

  localparam NC = NUM_CHANNELS;
  localparam int unsigned MAX_CYCLES = 3_000_000;
  localparam int unsigned LOG_DEPTH = 1 << 16;

  // DUT SIGNALS
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            start = 1'b0;
  logic [    31:0] uc_entry = '0;
  logic [    23:0] train_timeout = 24'hFF_FFFF;
  logic [     1:0] point = '0;
  logic            run_req = 1'b0;
  logic [     5:0] run_entry = '0;
  logic [  NC-1:0] run_channels = '1;
  logic            store_wr_valid = 1'b0;
  logic            store_wr_table = 1'b0;
  logic [     6:0] store_index = '0;
  logic [    31:0] store_wr_data = '0;
  wire  [    31:0] store_rd_data;
  wire  [  NC-1:0] maint_valid;
  wire  [     3:0] maint_type;
  wire             maint_rank;
  wire  [     3:0] maint_bank;
  wire  [     7:0] maint_mra;
  wire  [     7:0] maint_mrd;
  logic [  NC-1:0] maint_ready = '0;
  logic [  NC-1:0] mrr_valid = '0;
  logic [NC*8-1:0] mrr_data = '0;
  wire  [  NC-1:0] train_req_channel;
  wire             train_req = |train_req_channel;
  wire  [     3:0] train_step;
  logic [  NC-1:0] train_ack = '0;
  logic [  NC-1:0] phy_ready = '0;
  wire             dram_reset_n;
  wire             busy;
  wire             done;
  wire             error;
  wire             ev_train_timeout;
  wire  [    15:0] mrr_result;

  kmc_init #(
      .NUM_CHANNELS(NC)
  ) dut (
      .train_req(train_req_channel),
      .*
  );

  always #1 clk = ~clk;

`include "kmc_unit_bookkeeping.svh"

  int unsigned routines = 0;
  int unsigned commands_checked = 0;
  int unsigned timeouts_seen = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // INSTRUCTION ENCODING
  localparam logic [3:0] OP_END = 0, OP_WAIT = 1, OP_RESET = 2, OP_MRWTBL = 3, OP_MRWIMM = 4;
  localparam logic [3:0] OP_MRR = 5, OP_TRAIN = 6, OP_WAITPHY = 7, OP_CALL = 8, OP_RET = 9;
  localparam logic [3:0] OP_CMD = 10;
  localparam logic [3:0] C_MRW = 13, C_MRR = 14, C_PREA = 5, C_REFAB = 6, C_SRE = 11;
  localparam logic [3:0] C_SRX = 12, C_PDE = 9, C_PDX = 10;

  // Spare bits are filled with noise to show that they are ignored
  bit noise = 0;

  function automatic logic [31:0] spare(input logic [31:0] mask);
    return noise ? ($urandom & mask) : 32'h0;
  endfunction

  function automatic logic [31:0] i_end();
    return {OP_END, 28'h0} | spare(32'h0FFF_FFFF);
  endfunction
  function automatic logic [31:0] i_wait(input int n);
    return {OP_WAIT, 4'h0, 24'(n)} | spare(32'h0F00_0000);
  endfunction
  function automatic logic [31:0] i_reset(input bit level);
    return {OP_RESET, 27'h0, level} | spare(32'h0FFF_FFFE);
  endfunction
  function automatic logic [31:0] i_mrwtbl(input int first, input int count);
    return {OP_MRWTBL, 14'h0, 6'(count), 3'h0, 5'(first)} | spare(32'h0FFF_C0E0);
  endfunction
  function automatic logic [31:0] i_mrwimm(input logic [1:0] mask, input logic [7:0] mra,
                                           input logic [7:0] mrd);
    return {OP_MRWIMM, 2'h0, mask, 8'h0, mra, mrd} | spare(32'h0CFF_0000);
  endfunction
  function automatic logic [31:0] i_mrr(input logic [1:0] mask, input logic [7:0] mra);
    return {OP_MRR, 2'h0, mask, 8'h0, mra, 8'h0} | spare(32'h0CFF_00FF);
  endfunction
  function automatic logic [31:0] i_train(input logic [3:0] step);
    return {OP_TRAIN, 24'h0, step} | spare(32'h0FFF_FFF0);
  endfunction
  function automatic logic [31:0] i_waitphy();
    return {OP_WAITPHY, 28'h0} | spare(32'h0FFF_FFFF);
  endfunction
  function automatic logic [31:0] i_call(input int target);
    return {OP_CALL, 22'h0, 6'(target)} | spare(32'h0FFF_FFC0);
  endfunction
  function automatic logic [31:0] i_ret();
    return {OP_RET, 28'h0} | spare(32'h0FFF_FFFF);
  endfunction
  function automatic logic [31:0] i_cmd(input logic [1:0] mask, input logic [3:0] code);
    return {OP_CMD, 2'h0, mask, 20'h0, code} | spare(32'h0CFF_FFF0);
  endfunction
  function automatic logic [31:0] i_entry(input bit valid, input logic [1:0] mask,
                                          input logic [7:0] mra, input logic [7:0] mrd);
    return {valid, 5'h0, mask, 8'h0, mra, mrd} | spare(32'h7CFF_0000);
  endfunction

  // MODEL OF THE STORE
  logic [31:0] m_ucode[64];
  logic [31:0] m_table[64];  // index {point, entry}, fields only

  function automatic logic [31:0] entry_fields(input logic [31:0] word);
    return word & 32'h8300_FFFF;
  endfunction

  task automatic model_store_reset();
    for (int i = 0; i < 64; i++) begin
      m_ucode[i] = '0;
      m_table[i] = '0;
    end
  endtask

  task automatic store_write(input bit table_sel, input int index, input logic [31:0] data);
    store_wr_valid = 1'b1;
    store_wr_table = table_sel;
    store_index    = 7'(index);
    store_wr_data  = data;
    if (table_sel) m_table[index] = entry_fields(data);
    else m_ucode[index] = data;
    tick();
    store_wr_valid = 1'b0;
    store_wr_data  = $urandom;
  endtask

  task automatic check_store();
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < 64; i++) begin
        store_wr_table = 1'(t);
        store_index    = 7'(i);
        tick();
        check(store_rd_data === (t ? m_table[i] : m_ucode[i]), $sformatf(
              "store read table %0d index %0d: 0x%08h, expected 0x%08h",
              t,
              i,
              store_rd_data,
              t ? m_table[i] : m_ucode[i]
              ));
      end
    end
  endtask

  // EXPECTED STEPS
  typedef enum {
    S_IDLE,
    S_CMD,
    S_TRAIN,
    S_RESET,
    S_WAITPHY,
    S_END
  } step_kind_t;

  typedef struct {
    step_kind_t kind;
    int         cycles;
    bit         continued;  // next rank of the same instruction or entry
    logic [3:0] ctype;
    bit         rank;
    logic [7:0] mra;
    logic [7:0] mrd;
    logic [3:0] step;
    bit         level;
  } step_t;

  step_t steps[$];
  logic [5:0] m_return = '0;

  function automatic step_t idle_step(input int cycles);
    step_t s;
    s.kind   = S_IDLE;
    s.cycles = cycles;
    return s;
  endfunction

  task automatic push_commands(input logic [1:0] mask, input logic [3:0] ctype,
                               input logic [7:0] mra, input logic [7:0] mrd);
    bit first = 1;
    if (mask == 0) begin
      steps.push_back(idle_step(1));
      return;
    end
    for (int r = 0; r < 2; r++) begin
      if (mask[r]) begin
        step_t s;
        s.kind = S_CMD;
        s.continued = !first;
        s.ctype = ctype;
        s.rank = 1'(r);
        s.mra = mra;
        s.mrd = mrd;
        steps.push_back(s);
        first = 0;
      end
    end
  endtask

  // Walk the routine as the microcode section of the specification reads
  task automatic interpret(input int entry, input bit table_point);
    int pc = entry;
    int guard = 0;
    steps.delete();
    forever begin
      logic [31:0] word = m_ucode[pc];
      int next = (pc + 1) % 64;
      step_t s;
      if (++guard > 2000) fail("model routine does not end");
      case (word[31:28])
        OP_END: begin
          s.kind = S_END;
          steps.push_back(s);
          return;
        end
        OP_WAIT: steps.push_back(idle_step(word[23:0] > 1 ? int'(word[23:0]) : 1));
        OP_RESET: begin
          s.kind  = S_RESET;
          s.level = word[0];
          steps.push_back(s);
        end
        OP_MRWTBL: begin
          int count = word[13:8];
          if (count == 0) steps.push_back(idle_step(1));
          for (int k = 0; k < count; k++) begin
            logic [31:0] e = m_table[{table_point, 5'((word[4:0]+k)%32)}];
            if (e[31]) push_commands(e[25:24], C_MRW, e[15:8], e[7:0]);
            else steps.push_back(idle_step(1));
          end
        end
        OP_MRWIMM: push_commands(word[25:24], C_MRW, word[15:8], word[7:0]);
        OP_MRR: push_commands(word[25:24], C_MRR, word[15:8], 8'h0);
        OP_TRAIN: begin
          s.kind = S_TRAIN;
          s.step = word[3:0];
          steps.push_back(s);
        end
        OP_WAITPHY: begin
          s.kind = S_WAITPHY;
          steps.push_back(s);
        end
        OP_CALL: begin
          m_return = 6'(pc + 1);
          next = word[5:0];
          steps.push_back(idle_step(1));
        end
        OP_RET: begin
          next = m_return;
          steps.push_back(idle_step(1));
        end
        OP_CMD: begin
          logic [3:0] code = word[3:0];
          if (code inside {C_PREA, C_REFAB, C_SRE, C_SRX, C_PDE, C_PDX})
            push_commands(word[25:24], code, 8'h0, 8'h0);
          else steps.push_back(idle_step(1));
        end
        default: steps.push_back(idle_step(1));
      endcase
      pc = next;
    end
  endtask

  // FAKE CHANNELS AND PHY
  // Every signal is driven and logged at the falling edge, so log entry t
  // holds what the DUT sees and shows in cycle t.
  typedef struct packed {
    logic [NC-1:0]   valid;
    logic [NC-1:0]   ready;
    logic [3:0]      ctype;
    logic            rank;
    logic [3:0]      bank;
    logic [7:0]      mra;
    logic [7:0]      mrd;
    logic [NC-1:0]   mrr_valid;
    logic [NC*8-1:0] mrr_data;
    logic            train_req;
    logic [3:0]      train_step;
    logic [NC-1:0]   train_ack;
    logic [NC-1:0]   phy_ready;
    logic            dram_reset_n;
    logic            busy;
    logic            done;
    logic            error;
    logic            timeout;
    logic [15:0]     mrr_result;
  } sample_t;

  sample_t log_mem               [LOG_DEPTH];
  bit      channels_on = 0;
  int      accept_max = 4;
  int      mrr_max = 8;
  int      ack_max = 12;
  int      ack_slow_percent = 0;
  int      ack_slow = 40;
  int      phy_flip_percent = 10;

  int      accept_wait           [       NC];
  bit      accept_armed          [       NC];
  int      mrr_due               [       NC];
  bit      ack_done              [       NC];
  int      ack_wait              [       NC];
  bit      ack_armed             [       NC];

  task automatic channels_reset();
    for (int c = 0; c < NC; c++) begin
      accept_armed[c] = 0;
      mrr_due[c] = -1;
      ack_done[c] = 0;
      ack_armed[c] = 0;
    end
    maint_ready = '0;
    mrr_valid   = '0;
    train_ack   = '0;
  endtask

  always @(negedge clk) begin
    sample_t s;
    if (channels_on && rst_n) begin
      for (int c = 0; c < NC; c++) begin
        // Maintenance accept after a random delay, stray ready while idle
        maint_ready[c] = 1'b0;
        if (maint_valid[c]) begin
          if (!accept_armed[c]) begin
            accept_armed[c] = 1;
            accept_wait[c]  = $urandom_range(accept_max);
          end
          if (accept_wait[c] == 0) begin
            maint_ready[c]  = 1'b1;
            accept_armed[c] = 0;
            if (maint_type == C_MRR) mrr_due[c] = cycle + $urandom_range(mrr_max, 1);
          end else begin
            accept_wait[c]--;
          end
        end else begin
          maint_ready[c] = ($urandom_range(4) == 0);
        end

        // MRR data
        mrr_valid[c] = 1'b0;
        if (mrr_due[c] == int'(cycle)) begin
          mrr_valid[c] = 1'b1;
          mrr_data[c*8+:8] = $urandom;
          mrr_due[c] = -1;
        end else begin
          mrr_data[c*8+:8] = $urandom;
        end

        // Training acknowledge
        train_ack[c] = 1'b0;
        if (!train_req) begin
          ack_done[c]  = 0;
          ack_armed[c] = 0;
        end else if (!ack_done[c]) begin
          if (!ack_armed[c]) begin
            ack_armed[c] = 1;
            ack_wait[c] = ($urandom_range(99) < ack_slow_percent) ?
                $urandom_range(ack_slow, ack_slow / 2) : $urandom_range(ack_max);
          end
          if (ack_wait[c] == 0) begin
            train_ack[c] = 1'b1;
            ack_done[c]  = 1;
          end else begin
            ack_wait[c]--;
          end
        end

        if ($urandom_range(99) < phy_flip_percent) phy_ready[c] = !phy_ready[c];
      end
    end

    s.valid = maint_valid;
    s.ready = maint_ready;
    s.ctype = maint_type;
    s.rank = maint_rank;
    s.bank = maint_bank;
    s.mra = maint_mra;
    s.mrd = maint_mrd;
    s.mrr_valid = mrr_valid;
    s.mrr_data = mrr_data;
    s.train_req = train_req;
    s.train_step = train_step;
    s.train_ack = train_ack;
    s.phy_ready = phy_ready;
    s.dram_reset_n = dram_reset_n;
    s.busy = busy;
    s.done = done;
    s.error = error;
    s.timeout = ev_train_timeout;
    s.mrr_result = mrr_result;
    log_mem[cycle%LOG_DEPTH] = s;
  end

  // ROUTINE CHECK
  // Every observable step lands at a fixed distance from the end of the
  // step that last waited: two cycles plus the cycles of the steps between.
  logic [15:0] m_mrr_result;
  bit          m_error;
  bit          m_done;

  function automatic sample_t at(input int t);
    return log_mem[t%LOG_DEPTH];
  endfunction

  task automatic check_routine(input int start_cycle, input int end_cycle, input bit init_run);
    int base = start_cycle;
    int extra = 0;
    int handshakes[NC];
    int train_rises = 0;
    int timeouts = 0;
    int expected_timeouts = 0;
    int expected_commands = 0;
    int last_level_cycle = start_cycle;
    bit level = log_mem[start_cycle%LOG_DEPTH].dram_reset_n;

    foreach (steps[i]) begin
      step_t s = steps[i];
      case (s.kind)
        S_IDLE: extra += s.cycles;

        S_CMD: begin
          int present = s.continued ? base + 1 : base + extra + 2;
          int done_cycle = present;
          int data_cycle = present;
          sample_t p = at(present);
          sample_t previous = at(present - 1);
          if (s.continued && extra != 0) fail("model: gap inside a command group");
          check(p.valid == m_channels && (previous.valid & ~previous.ready) == '0, $sformatf(
                "command %0d not presented at cycle %0d", i, present));
          check(
              p.ctype == s.ctype && p.rank == s.rank && p.bank == 0 &&
                          p.mra == s.mra && p.mrd == s.mrd,
              $sformatf(
              "command %0d fields: type %0d rank %0d mra %02h mrd %02h",
              i,
              p.ctype,
              p.rank,
              p.mra,
              p.mrd
              ));
          for (int c = 0; c < NC; c++) begin
            int t = present;
            if (!m_channels[c]) continue;
            while (!(log_mem[t%LOG_DEPTH].valid[c] && log_mem[t%LOG_DEPTH].ready[c])) begin
              check(log_mem[t%LOG_DEPTH].valid[c], "maint_valid dropped before ready");
              t++;
              if (t > end_cycle) fail("command never accepted");
            end
            if (t > done_cycle) done_cycle = t;
            if (s.ctype == C_MRR) begin
              int d = t + 1;
              while (!log_mem[d%LOG_DEPTH].mrr_valid[c]) begin
                d++;
                if (d > end_cycle) fail("MRR data missing");
              end
              m_mrr_result[c*8+:8] = log_mem[d%LOG_DEPTH].mrr_data[c*8+:8];
              if (d > data_cycle) data_cycle = d;
            end
          end
          base = (s.ctype == C_MRR) ? data_cycle + 1 : done_cycle;
          if (s.ctype == C_MRR) begin
            check(log_mem[(base+1)%LOG_DEPTH].mrr_result == m_mrr_result, $sformatf(
                  "MRR_RESULT 0x%04h after command %0d", log_mem[(base+1)%LOG_DEPTH].mrr_result, i
                  ));
          end
          extra = 0;
          expected_commands++;
          commands_checked++;
        end

        S_TRAIN: begin
          int rise = base + extra + 2;
          int last_ack = rise;
          check(
              log_mem[rise % LOG_DEPTH].train_req && !log_mem[(rise - 1) % LOG_DEPTH].train_req &&
                          log_mem[rise % LOG_DEPTH].train_step == s.step,
              $sformatf("training step %0d not raised at cycle %0d", s.step, rise));
          for (int c = 0; c < NC; c++) begin
            int t = rise;
            if (!m_channels[c]) continue;
            while (!log_mem[t%LOG_DEPTH].train_ack[c]) begin
              t++;
              if (t > end_cycle) fail("training never acknowledged");
            end
            if (t > last_ack) last_ack = t;
          end
          for (int t = rise; t <= last_ack; t++) begin
            check(log_mem[t%LOG_DEPTH].train_req, "train_req dropped before every acknowledge");
          end
          check(!log_mem[(last_ack+1)%LOG_DEPTH].train_req,
                "train_req not lowered after the last ack");
          if (last_ack >= rise + int'(train_timeout)) begin
            expected_timeouts++;
            m_error = 1;
            check(log_mem[(rise+train_timeout+1)%LOG_DEPTH].timeout, $sformatf(
                  "no timeout pulse at cycle %0d", rise + train_timeout + 1));
          end
          train_rises++;
          base  = last_ack;
          extra = 0;
        end

        S_RESET: begin
          int begin_cycle = base + extra + 1;
          check(log_mem[(begin_cycle+1)%LOG_DEPTH].dram_reset_n == s.level, $sformatf(
                "dram_reset_n not %0d at cycle %0d", s.level, begin_cycle + 1));
          for (int t = last_level_cycle; t <= begin_cycle; t++) begin
            check(log_mem[t%LOG_DEPTH].dram_reset_n == level, "dram_reset_n changed without RESET");
          end
          level = s.level;
          last_level_cycle = begin_cycle + 1;
          base = begin_cycle;
          extra = 0;
        end

        S_WAITPHY: begin
          int t = base + extra + 1;
          while (log_mem[t%LOG_DEPTH].phy_ready != {NC{1'b1}}) begin
            t++;
            if (t > end_cycle) fail("PHY never ready");
          end
          base  = t;
          extra = 0;
        end

        S_END: begin
          int last = base + extra + 1;
          check(last + 1 == end_cycle, $sformatf(
                "routine ended at cycle %0d, expected %0d", end_cycle, last + 1));
          for (int t = start_cycle + 1; t <= last; t++) begin
            check(log_mem[t%LOG_DEPTH].busy, "busy dropped inside the routine");
            check(log_mem[t%LOG_DEPTH].done == m_done, "done changed inside the routine");
          end
          if (init_run) m_done = 1;
          check(log_mem[(last+1)%LOG_DEPTH].done == m_done, "done after END");
        end
      endcase
    end

    // Nothing beyond the expected steps
    for (int c = 0; c < NC; c++) handshakes[c] = 0;
    for (int t = start_cycle; t <= end_cycle; t++) begin
      for (int c = 0; c < NC; c++)
      handshakes[c] += log_mem[t%LOG_DEPTH].valid[c] && log_mem[t%LOG_DEPTH].ready[c];
      if (log_mem[t%LOG_DEPTH].timeout) timeouts++;
      if (t > start_cycle && log_mem[t%LOG_DEPTH].train_req && !log_mem[(t-1)%LOG_DEPTH].train_req)
        train_rises--;
    end
    for (int t = last_level_cycle; t <= end_cycle; t++) begin
      check(log_mem[t%LOG_DEPTH].dram_reset_n == level,
            "dram_reset_n changed after the last RESET");
    end
    for (int c = 0; c < NC; c++) begin
      int expected = m_channels[c] ? expected_commands : 0;
      check(handshakes[c] == expected, $sformatf(
            "channel %0d accepted %0d commands, expected %0d", c, handshakes[c], expected));
    end
    check(train_rises == 0, "extra training requests");
    check(timeouts == expected_timeouts, $sformatf(
          "%0d timeout pulses, expected %0d", timeouts, expected_timeouts));
    check(log_mem[end_cycle%LOG_DEPTH].error == m_error, "error flag");
    check(log_mem[end_cycle%LOG_DEPTH].mrr_result == m_mrr_result, "MRR_RESULT at the end");
    timeouts_seen += timeouts;
  endtask

  // Start a routine with start (init) or run_req and wait for its end
  // A routine started by run_req runs on the channels of run_channels
  logic [NC-1:0] m_channels = '1;

  task automatic run_routine(input int entry, input bit init_run, input int limit = 200000,
                             input logic [NC-1:0] channels = '1);
    int start_cycle;
    int end_cycle;
    m_channels = init_run ? '1 : channels;
    run_channels = channels;
    point = $urandom_range(1);
    interpret(entry, point[0]);
    if (init_run) begin
      start = 1'b1;
      uc_entry = {$urandom, 6'(entry)};
    end else begin
      run_req   = 1'b1;
      run_entry = 6'(entry);
    end
    start_cycle = cycle;
    tick();
    start = 1'b0;
    run_req = 1'b0;
    uc_entry = $urandom;
    run_entry = $urandom;
    run_channels = $urandom;
    while (busy) begin
      tick();
      if (int'(cycle) - start_cycle > limit)
        fail($sformatf(
             "routine at %0d does not end, pc %0d instr %08h", entry, dut.pc_reg, dut.instr_reg));
    end
    end_cycle = cycle;
    if (end_cycle - start_cycle > LOG_DEPTH - 4) fail("routine longer than the log");
    tick(2);
    check(!busy && maint_valid == '0 && !train_req, "engine idle after END");
    check_routine(start_cycle, end_cycle, init_run);
    routines++;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    channels_on = 0;
    start = 1'b0;
    run_req = 1'b0;
    store_wr_valid = 1'b0;
    channels_reset();
    repeat (cycles) begin
      tick();
      check(
          !busy && !done && !train_req && maint_valid == '0 && !dram_reset_n &&
                  !ev_train_timeout && !error && mrr_result == '0,
          "outputs in reset");
    end
    model_store_reset();
    m_mrr_result = '0;
    m_error = 0;
    m_done = 0;
    m_return = '0;
    rst_n = 1'b1;
  endtask

  // PROGRAMS
  task automatic load_table_random(input int valid_percent);
    for (int i = 0; i < 64; i++) begin
      store_write(1, i, i_entry($urandom_range(99) < valid_percent, $urandom, $urandom, $urandom));
    end
  endtask

  // One routine with every opcode, a call and every raw command
  task automatic program_every_opcode(input int entry);
    int sub = (entry + 40) % 64;
    int pc = entry;
    logic [31:0] words[$] = '{
        i_reset(1'b0),
        i_wait(0),
        i_wait(1),
        i_wait(7),
        i_waitphy(),
        i_reset(1'b1),
        i_wait(3),
        i_mrwtbl(30, 5),
        i_mrwimm(2'b11, 8'h0D, 8'h5A),
        i_mrwimm(2'b01, 8'h01, 8'h02),
        i_mrwimm(2'b10, 8'h03, 8'h04),
        i_mrwimm(2'b00, 8'h05, 8'h06),
        i_mrr(2'b11, 8'h04),
        i_call(sub),
        i_train(4'h3),
        i_train(4'hC),
        i_cmd(2'b11, C_PREA),
        i_cmd(2'b01, C_REFAB),
        i_cmd(2'b10, C_SRE),
        i_cmd(2'b11, C_SRX),
        i_cmd(2'b11, C_PDE),
        i_cmd(2'b01, C_PDX),
        i_cmd(2'b11, C_MRW),
        i_cmd(2'b11, 4'h1),
        {4'hB, 28'h0},
        i_mrwtbl(0, 0),
        i_mrr(2'b01, 8'h08),
        i_end()
    };
    logic [31:0] sub_words[$] = '{i_mrwimm(2'b11, 8'h10, 8'h20), i_waitphy(), i_ret()};
    foreach (words[i]) store_write(0, (entry + i) % 64, words[i]);
    foreach (sub_words[i]) store_write(0, (sub + i) % 64, sub_words[i]);
  endtask

  // Random routine: a main body with calls into one subroutine
  task automatic program_random(input int entry);
    int main_length = $urandom_range(24, 1);
    int sub_length = $urandom_range(6, 1);
    int sub = (entry + main_length + 1 + $urandom_range(8)) % 64;
    for (int i = 0; i < main_length; i++) begin
      store_write(0, (entry + i) % 64, random_instruction(1, sub));
    end
    store_write(0, (entry + main_length) % 64, i_end());
    for (int i = 0; i < sub_length; i++) begin
      store_write(0, (sub + i) % 64, random_instruction(0, sub));
    end
    store_write(0, (sub + sub_length) % 64, i_ret());
  endtask

  function automatic logic [31:0] random_instruction(input bit allow_call, input int sub);
    int pick = $urandom_range(99);
    if (pick < 10) return i_wait($urandom_range(99) < 80 ? $urandom_range(6) : $urandom_range(60));
    if (pick < 16) return i_reset($urandom);
    if (pick < 30)
      return i_mrwtbl(
          $urandom_range(31), $urandom_range(99) < 90 ? $urandom_range(6) : $urandom_range(63)
      );
    if (pick < 48) return i_mrwimm($urandom, $urandom, $urandom);
    if (pick < 60) return i_mrr($urandom, $urandom);
    if (pick < 68) return i_train($urandom);
    if (pick < 74) return i_waitphy();
    if (pick < 80 && allow_call) return i_call(sub);
    if (pick < 92)
      return i_cmd(
          $urandom,
          $urandom_range(
              99
          ) < 80 ? (($urandom_range(
              5
          ) == 0) ? C_PREA : ($urandom_range(
              4
          ) == 0) ? C_REFAB : ($urandom_range(
              3
          ) == 0) ? C_SRE : ($urandom_range(
              2
          ) == 0) ? C_SRX : ($urandom_range(
              1) == 0) ? C_PDE : C_PDX) : 4'($urandom)
      );
    if (pick < 96) return {4'($urandom_range(15, 11)), 28'($urandom)};
    return i_wait(0);
  endfunction

  // DIRECTED CASES
  task automatic test_store_access();
    check_store();
    for (int i = 0; i < 200; i++) store_write($urandom, $urandom_range(63), $urandom);
    check_store();
  endtask

  task automatic test_every_opcode();
    channels_on = 1;
    load_table_random(70);
    store_write(1, 30, i_entry(1, 2'b11, 8'h0B, 8'h01));
    store_write(1, 31, i_entry(0, 2'b11, 8'h0C, 8'h02));
    store_write(1, 0, i_entry(1, 2'b10, 8'h0E, 8'h03));
    store_write(1, 62, i_entry(1, 2'b01, 8'h0B, 8'h11));
    store_write(1, 32, i_entry(1, 2'b00, 8'h0F, 8'h12));
    program_every_opcode(5);
    check_store();
    train_timeout = 24'hFF_FFFF;
    run_routine(5, 1);
    check(done, "done after the init routine");
    // done stays high and a second routine by run_req keeps it
    program_every_opcode(50);
    run_routine(50, 0);
    check(done, "done kept after run_req");
  endtask

  task automatic test_timeouts();
    channels_on = 1;
    for (int t = 0; t < 6; t++) store_write(0, t, i_train(4'(t)));
    store_write(0, 6, i_end());

    // Slow acknowledges: timeout at the limit, engine keeps waiting
    ack_slow_percent = 100;
    ack_slow = 40;
    train_timeout = 5;
    run_routine(0, 1);
    check(error, "init_error after training timeout");

    // Zero limit and limits around the acknowledge times
    ack_slow_percent = 0;
    ack_max = 6;
    for (int limit = 0; limit < 8; limit++) begin
      train_timeout = limit;
      run_routine(0, 0);
    end
    train_timeout = 24'hFF_FFFF;
  endtask

  task automatic test_random(input int count);
    for (int n = 0; n < count; n++) begin
      int entry = $urandom_range(63);
      noise = $urandom;
      accept_max = $urandom_range(99) < 20 ? 0 : $urandom_range(8);
      mrr_max = $urandom_range(10, 1);
      ack_max = $urandom_range(15);
      ack_slow_percent = $urandom_range(99) < 30 ? 20 : 0;
      train_timeout = $urandom_range(99) < 50 ? $urandom_range(20) : 24'hFF_FFFF;
      phy_flip_percent = $urandom_range(30, 2);
      if ($urandom_range(3) == 0) load_table_random($urandom_range(100));
      program_random(entry);
      channels_on = 1;
      if (done && NC > 1 && $urandom_range(2) == 0) begin
        logic [NC-1:0] subset = $urandom_range(1, (1 << NC) - 1);
        run_routine(entry, 1'b0, 200000, subset);
      end else begin
        run_routine(entry, !done);
      end
      if ($urandom_range(9) == 0) begin
        do_reset($urandom_range(3, 1));
        channels_on = 1;
        load_table_random(70);
      end
    end
    noise = 0;
  endtask

  // Reset while a long routine runs, then use the engine at once
  task automatic test_reset_mid_routine();
    for (int round = 0; round < 20; round++) begin
      int entry = $urandom_range(63);
      channels_on = 1;
      load_table_random(80);
      program_random(entry);
      point = $urandom_range(1);
      start = 1'b1;
      uc_entry = entry;
      tick();
      start = 1'b0;
      tick($urandom_range(60, 1));
      do_reset($urandom_range(2, 1));

      // First cycle after reset: a store write, then start the empty store
      store_write(0, 9, i_mrwimm(2'b01, 8'h33, 8'h44));
      check_store();
      store_write(0, 10, i_end());
      channels_on = 1;
      run_routine(9, 1);
      check(done, "done after the routine that follows reset");
    end
  endtask

  // Routine start in the cycle a store write lands
  // run_req rises with the write of the routine's first word and stays up.
  // The engine must hold the start for that cycle, and the routine must
  // then run the new word.
  task automatic test_run_meets_store();
    channels_on = 1;
    for (int round = 0; round < 16; round++) begin
      int land_cycle;
      int entry = $urandom_range(63);
      logic [7:0] address = $urandom;
      logic [31:0] old_word = i_mrwimm(2'b01, address, 8'hA3);
      logic [31:0] new_word = i_mrwimm(2'($urandom_range(3, 1)), address, 8'h5C);
      store_write(0, entry, old_word);
      store_write(0, (entry + 1) % 64, i_end());
      tick($urandom_range(3));

      store_wr_valid = 1'b1;
      store_wr_table = 1'b0;
      store_index    = 7'(entry);
      store_wr_data  = new_word;
      m_ucode[entry] = new_word;
      run_req        = 1'b1;
      run_entry      = 6'(entry);
      run_channels   = '1;
      land_cycle     = cycle;
      tick();
      store_wr_valid = 1'b0;
      store_wr_data  = $urandom;

      // The busy flag is read back from the log after the routine, so that
      // the bound checker sees a wrong start first
      run_routine(entry, 0);
      check(!at(land_cycle + 1).busy, "routine started in the cycle a store write landed");
    end
  endtask

  task automatic test_reset_first_cycle_start();
    do_reset(2);
    channels_on = 1;
    run_routine(0, 1);
    check(done, "done after a routine of one END");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_kmc_init: channels %0d seed %0d", NC, seed);

    do_reset(4);
    test_store_access();
    do_reset(3);
    test_reset_first_cycle_start();
    do_reset(2);
    test_every_opcode();
    do_reset(2);
    test_timeouts();
    do_reset(2);
    load_table_random(70);
    test_random(1000);
    test_reset_mid_routine();
    test_run_meets_store();

    if (checks == 0 || commands_checked == 0 || timeouts_seen == 0) fail("nothing was checked");
    $display("cycles: %0d, checks: %0d, routines: %0d, commands: %0d, timeouts: %0d", cycle,
             checks, routines, commands_checked, timeouts_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
