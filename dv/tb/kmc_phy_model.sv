`include "kmc_defs.vh"

module kmc_phy_model #(
    parameter int CHANNEL = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  1:0] cmd_valid,
    input  logic [  7:0] cmd_type,
    input  logic [  1:0] cmd_rank,
    input  logic [  7:0] cmd_bank,
    input  logic [ 35:0] cmd_row,
    input  logic [  9:0] cmd_col,
    input  logic [ 15:0] cmd_mra,
    input  logic [ 15:0] cmd_mrd,
    input  logic         wr_valid,
    input  logic [255:0] wr_data,
    input  logic [ 31:0] wr_mask,
    output logic         rd_valid,
    output logic [255:0] rd_data,
    input  logic         train_req,
    input  logic [  3:0] train_step,
    output logic         train_ack,
    output logic         train_phy_req,
    input  logic         freq_req,
    input  logic [  1:0] freq_point,
    output logic         freq_ack,
    input  logic         dram_reset_n,
    output logic         ready
);

  // PETRI NET
  import "DPI-C" function int petri_reset(input int channel);
  import "DPI-C" function void petri_set_timing(
    input int channel,
    input bit [`KMC_TSET_W-1:0] image
  );
  import "DPI-C" function int petri_fire(
    input int channel,
    input longint cycle,
    input int slot,
    input int kind,
    input int rank,
    input int bank
  );
  import "DPI-C" function string petri_error(input int channel);
  import "DPI-C" function int petri_rank_state(
    input int channel,
    input int rank
  );
  import "DPI-C" function void petri_set_refresh_limits(
    input int channel,
    input int postpone
  );
  import "DPI-C" function void petri_set_refresh_pullin(
    input int channel,
    input int pullin
  );
  import "DPI-C" function int petri_refresh_debt(
    input int channel,
    input int rank
  );
  import "DPI-C" function int petri_refresh_age(
    input int channel,
    input int rank,
    input int bank
  );
  import "DPI-C" function void petri_set_refresh_rate(
    input int channel,
    input int rank,
    input int code
  );
  import "DPI-C" function int petri_advance(
    input int channel,
    input longint cycle
  );
  import "DPI-C" function int petri_stat_commands(
    input int channel,
    input int kind
  );
  import "DPI-C" function real petri_stat_refresh(
    input int channel,
    input int rank,
    input int bank
  );
  import "DPI-C" function void petri_set_tick(
    input int  channel,
    input real tick_ns
  );
  import "DPI-C" function void petri_switch(
    input int channel,
    input longint cycle,
    input bit [`KMC_TSET_W-1:0] image,
    input real tick_ns
  );

  localparam int LINE_W = 2 * `KMC_DATA_W;
  localparam int KEY_W = `KMC_RANK_W + `KMC_BANK_W + `KMC_ROW_W + `KMC_LCOL_W;
  localparam int STATE_OPEN = 1;
  localparam int STATE_POWER_DOWN = 2;
  localparam int STATE_SELF_REFRESH = 4;
  localparam int POINTS = 4;
  localparam int MR4 = 4;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    key_t   key;
    logic   beat;
    longint order;
  } write_beat_t;

  typedef struct {
    longint due;
    key_t key;
    line_t data;
    longint writes_before;
    bit mr4;
    int rank;
  } read_t;

  // SETTINGS
  // The testbench reads timing_image and last_error through the hierarchy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`KMC_TSET_W-1:0] timing_image;
  string last_error;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned write_latency;
  int unsigned read_latency;
  int unsigned train_latency = 20;
  int unsigned freq_latency = 50;
  int unsigned ready_delay = 16;
  bit stop_on_error = 1'b1;
  bit fill_zero = 1'b0;

  // OPERATING POINTS
  // The timing image and tick length of each point, taken by the net at the clock change.
  logic [`KMC_TSET_W-1:0] point_image[POINTS];
  real point_tick_ns[POINTS];
  bit [POINTS-1:0] point_known;
  longint freq_requested_at;
  longint clock_changed_at;
  int unsigned switches;

  // DEVICE STATE
  line_t memory[key_t];
  line_t flipped[key_t];  // injected bit errors not yet overwritten
  logic [`KMC_ROW_W-1:0] open_row[`KMC_RANKS][`KMC_BANKS];
  logic [7:0] mode_register[`KMC_RANKS][256];
  write_beat_t expected_write[longint];
  read_t reads[$];
  read_t current_read;
  bit second_beat;
  longint writes_issued;
  // The cycle count runs through resets, so the net never sees time go back.
  /* verilator lint_off PROCASSINIT */
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */

  int error_count;
  int unsigned train_count;
  int unsigned freq_count;
  int unsigned ready_count;
  logic [3:0] train_step_held;
  logic [1:0] freq_point_held;
  bit train_lower_due;
  bit freq_lower_due;
  bit rate_due;
  int rate_rank;
  int rate_code;
  int unsigned phy_train_requests;
  int unsigned phy_train_served;

  // ADDRESSING AND BLANK DATA
  function automatic key_t line_key(
      input logic [`KMC_RANK_W-1:0] rank, input logic [`KMC_BANK_W-1:0] bank,
      input logic [`KMC_ROW_W-1:0] row, input logic [`KMC_LCOL_W-1:0] col);
    return {rank, bank, row, col};
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] value);  /*verilator no_inline_task*/
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Kept out of line, because every call site would otherwise get its own unrolled copy
  function automatic line_t hashed_line(input key_t key);  /*verilator no_inline_task*/
    line_t line;
    for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = mix({key, i[3:0]});
    return line;
  endfunction

  // Never-written lines read as word i = mix({key, i}), or as zeros after set_fill_zero
  // (zero data with zero check bytes is a clean SEC-DED codeword).
  function automatic line_t blank_line(input key_t key);
    return fill_zero ? '0 : hashed_line(key);
  endfunction

  // The testbench functions take int coordinates and use only the field widths.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t line_pattern(input int rank, input int bank, input int row,
                                         input int col);
    return blank_line(
        line_key(`KMC_RANK_W'(rank), `KMC_BANK_W'(bank), `KMC_ROW_W'(row), `KMC_LCOL_W'(col)));
  endfunction

  function automatic line_t read_line(input key_t key);
    return memory.exists(key) ? memory[key] : blank_line(key);
  endfunction

  // ERRORS
  function automatic void fail(input string message);
    error_count++;
    last_error = message;
    if (stop_on_error) begin
      $error("kmc_phy_model channel %0d: %s", CHANNEL, message);
      $display("TEST FAILED: channel %0d: %s", CHANNEL, message);
      $fatal(1, "protocol error on channel %0d", CHANNEL);
    end else begin
      $display("kmc_phy_model channel %0d: %s", CHANNEL, message);
    end
  endfunction

  // TASKS FOR THE TESTBENCH
  function automatic void set_timing(input logic [`KMC_TSET_W-1:0] image);
    timing_image  = image;
    write_latency = int'(image[`KMC_T_WL]);
    read_latency  = int'(image[`KMC_T_RL]);
    petri_set_timing(CHANNEL, image);
  endfunction

  function automatic void set_point(input int point, input logic [`KMC_TSET_W-1:0] image,
                                    input real tick_ns);
    point_image[point] = image;
    point_tick_ns[point] = tick_ns;
    point_known[point] = 1'b1;
  endfunction

  function automatic void set_tick(input real tick_ns);
    petri_set_tick(CHANNEL, tick_ns);
  endfunction

  function automatic void set_refresh_limits(input int postpone);
    petri_set_refresh_limits(CHANNEL, postpone);
  endfunction

  function automatic void set_refresh_pullin(input int pullin);
    petri_set_refresh_pullin(CHANNEL, pullin);
  endfunction

  function automatic int refresh_debt(input int rank);
    return petri_refresh_debt(CHANNEL, rank);
  endfunction

  function automatic int refresh_age(input int rank, input int bank);
    return petri_refresh_age(CHANNEL, rank, bank);
  endfunction

  function automatic void set_mr4(input logic [7:0] value);
    for (int r = 0; r < `KMC_RANKS; r++) mode_register[r][MR4] = value;
  endfunction

  function automatic void set_train_latency(input int unsigned cycles);
    train_latency = cycles;
  endfunction

  function automatic void set_freq_latency(input int unsigned cycles);
    freq_latency = cycles;
  endfunction

  function automatic void set_ready_delay(input int unsigned cycles);
    ready_delay = cycles;
  endfunction

  function automatic void set_stop_on_error(input bit stop);
    stop_on_error = stop;
  endfunction

  function automatic void set_fill_zero(input bit zero);
    fill_zero = zero;
  endfunction

  function automatic void request_phy_training();
    phy_train_requests++;
  endfunction

  // A negative or repeated bit1 flips a single bit
  function automatic void flip_bits(input int rank, input int bank, input int row, input int col,
                                    input int bit0, input int bit1);
    key_t  key;
    line_t line;
    line_t mask;
    key = line_key(`KMC_RANK_W'(rank), `KMC_BANK_W'(bank), `KMC_ROW_W'(row), `KMC_LCOL_W'(col));
    line = read_line(key);
    mask = flipped.exists(key) ? flipped[key] : '0;
    line[bit0] = ~line[bit0];
    mask[bit0] = ~mask[bit0];
    if (bit1 >= 0 && bit1 != bit0) begin
      line[bit1] = ~line[bit1];
      mask[bit1] = ~mask[bit1];
    end
    memory[key] = line;
    flipped[key] = mask;
  endfunction

  // An injected error is live until a WR overwrites its byte. Data word w of
  // line column c has its check byte at byte 8 x (c mod 8) + w of line column
  // 28 + c / 8.
  function automatic bit error_live(input int rank, input int bank, input int row, input int col,
                                    input int word);
    key_t data_key;
    key_t check_key;
    int   check_bit;
    data_key = line_key(`KMC_RANK_W'(rank), `KMC_BANK_W'(bank), `KMC_ROW_W'(row), `KMC_LCOL_W'(col));
    check_key = line_key(`KMC_RANK_W'(rank), `KMC_BANK_W'(bank), `KMC_ROW_W'(row),
                         `KMC_LCOL_W'(28 + col / 8));
    check_bit = 8 * (8 * (col % 8) + word);
    if (flipped.exists(data_key) && flipped[data_key][64*word+:64] != '0) return 1'b1;
    return flipped.exists(check_key) && flipped[check_key][check_bit+:8] != '0;
  endfunction

  function automatic line_t stored_line(input int rank, input int bank, input int row, input int col);
    return read_line(
        line_key(`KMC_RANK_W'(rank), `KMC_BANK_W'(bank), `KMC_ROW_W'(row), `KMC_LCOL_W'(col)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int stat_commands(input int kind);
    return petri_stat_commands(CHANNEL, kind);
  endfunction

  function automatic real stat_refresh(input int rank, input int bank);
    return petri_stat_refresh(CHANNEL, rank, bank);
  endfunction

  function automatic string stats();
    static
    string
    names[15] = '{
        "NOP",
        "ACT",
        "RD",
        "WR",
        "PRE",
        "PREA",
        "REFAB",
        "REFPB",
        "REFP2B",
        "PDE",
        "PDX",
        "SRE",
        "SRX",
        "MRW",
        "MRR"
    };
    string text;
    real worst;
    text = $sformatf("channel %0d commands:", CHANNEL);
    for (int k = 1; k < 15; k++) text = {text, $sformatf(" %s %0d", names[k], stat_commands(k))};
    worst = 0.0;
    for (int r = 0; r < `KMC_RANKS; r++)
    for (int b = 0; b < `KMC_BANKS; b++) if (stat_refresh(r, b) > worst) worst = stat_refresh(r, b);
    return {text, $sformatf(", worst refresh age %0.3f of the deadline", worst)};
  endfunction

  assign train_phy_req = rst_n && phy_train_requests != phy_train_served;

  // COMMANDS
  function automatic void take_command(input int slot);
    int kind, rank, bank, mra;
    logic [`KMC_ROW_W-1:0] row;
    logic [`KMC_LCOL_W-1:0] col;
    key_t key;
    read_t read;
    kind = int'(cmd_type[slot*4+:4]);
    rank = int'(cmd_rank[slot]);
    bank = int'(cmd_bank[slot*4+:4]);
    row  = cmd_row[slot*`KMC_ROW_W+:`KMC_ROW_W];
    col  = cmd_col[slot*`KMC_LCOL_W+:`KMC_LCOL_W];
    mra  = int'(cmd_mra[slot*8+:8]);

    if (dram_reset_n !== 1'b1)
      fail($sformatf("command %0d at cycle %0d while DRAM is in reset", kind, cycle));
    if (petri_fire(CHANNEL, cycle, slot, kind, rank, bank) != 0) fail(petri_error(CHANNEL));

    key = line_key(`KMC_RANK_W'(rank), `KMC_BANK_W'(bank), open_row[rank][bank], col);
    case (kind)
      int'(`KMC_CMD_ACT): open_row[rank][bank] = row;
      int'(`KMC_CMD_WR): begin
        for (int beat = 0; beat < 2; beat++) begin
          if (expected_write.exists(cycle + longint'(write_latency) + longint'(beat)))
            fail($sformatf("write data of the WR at cycle %0d overlaps an earlier WR", cycle));
          expected_write[cycle+longint'(write_latency)+longint'(beat)] = '{
              key,
              beat[0],
              writes_issued
          };
        end
        writes_issued++;
      end
      int'(`KMC_CMD_RD), int'(`KMC_CMD_MRR): begin
        read.due = cycle + longint'(read_latency);
        read.key = key;
        read.writes_before = writes_issued;
        read.rank = rank;
        read.mr4 = kind == int'(`KMC_CMD_MRR) && mra == MR4;
        if (kind == int'(`KMC_CMD_RD)) begin
          read.data = read_line(key);
        end else begin
          read.data = '0;
          read.data[7:0] = mode_register[rank][mra];
          read.writes_before = -1;
        end
        reads.push_back(read);
      end
      int'(`KMC_CMD_MRW): mode_register[rank][mra] = cmd_mrd[slot*8+:8];
      default: ;
    endcase
  endfunction

  // WRITE DATA
  // Reads issued after this WR but before its data arrived took their line early, so the
  // beat is merged into them too.
  function automatic void take_write_beat(input write_beat_t expected);
    line_t line;
    line = read_line(expected.key);
    for (int i = 0; i < `KMC_STRB_W; i++)
    if (!wr_mask[i]) line[expected.beat*`KMC_DATA_W+i*8+:8] = wr_data[i*8+:8];
    memory[expected.key] = line;
    if (flipped.exists(expected.key))
      for (int i = 0; i < `KMC_STRB_W; i++)
      if (!wr_mask[i]) flipped[expected.key][expected.beat*`KMC_DATA_W+i*8+:8] = '0;
    foreach (reads[i])
    if (reads[i].key == expected.key && reads[i].writes_before > expected.order)
      for (int b = 0; b < `KMC_STRB_W; b++)
      if (!wr_mask[b]) reads[i].data[expected.beat*`KMC_DATA_W+b*8+:8] = wr_data[b*8+:8];
    if (second_beat && current_read.key == expected.key &&
        current_read.writes_before > expected.order)
      fail($sformatf("read data of line %h left before the write data of an older WR", expected.key
           ));
  endfunction

  // The testbench calls this in the cycle in which the clock changes, once every channel has
  // acknowledged. The net and the write and read latencies take the new point's set there,
  // while every rank is in self-refresh and no command can issue.
  function automatic void change_clock(input logic [1:0] point);
    if (!point_known[point]) return;
    petri_switch(CHANNEL, cycle, point_image[point], point_tick_ns[point]);
    timing_image = point_image[point];
    write_latency = int'(point_image[point][`KMC_T_WL]);
    read_latency = int'(point_image[point][`KMC_T_RL]);
    clock_changed_at = cycle;
    switches++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // DRAM reset loses the contents and the protocol state
    if (dram_reset_n !== 1'b1) begin
      memory.delete();
      flipped.delete();
      void'(petri_reset(CHANNEL));
    end else if (rst_n) begin
      if (petri_advance(CHANNEL, cycle) != 0) fail(petri_error(CHANNEL));
    end

    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_data <= '0;
      train_ack <= 1'b0;
      freq_ack <= 1'b0;
      ready <= 1'b0;
      phy_train_served <= phy_train_requests;
      ready_count <= 0;
      train_count <= 0;
      freq_count <= 0;
      train_lower_due <= 1'b0;
      freq_lower_due <= 1'b0;
      rate_due <= 1'b0;
      second_beat <= 1'b0;
      reads.delete();
      expected_write.delete();
    end else begin
      if (rate_due) petri_set_refresh_rate(CHANNEL, rate_rank, rate_code);
      rate_due <= 1'b0;

      // Commands and write data of this cycle. The PHY is relocking while freq_req is high.
      for (int s = 0; s < `KMC_SLOTS; s++) begin
        if (cmd_valid[s] === 1'b1 && freq_req === 1'b1 && !freq_lower_due)
          fail($sformatf("command %0d at cycle %0d while freq_req is high", int'(cmd_type[s*4+:4]),
                         cycle));
        if (cmd_valid[s] === 1'b1) take_command(s);
      end

      if (expected_write.exists(cycle)) begin
        if (wr_valid !== 1'b1)
          fail($sformatf(
               "write data beat %0d missing at cycle %0d", expected_write[cycle].beat, cycle));
        else take_write_beat(expected_write[cycle]);
        expected_write.delete(cycle);
      end else if (wr_valid === 1'b1) begin
        fail($sformatf("write data at cycle %0d belongs to no WR", cycle));
      end

      // Read data in command order
      rd_valid <= 1'b0;
      rd_data  <= '0;
      if (second_beat) begin
        rd_valid <= 1'b1;
        rd_data <= current_read.data[`KMC_DATA_W+:`KMC_DATA_W];
        second_beat <= 1'b0;
      end else if (reads.size() != 0 && reads[0].due <= cycle + 1) begin
        current_read <= reads[0];
        rd_valid <= 1'b1;
        rd_data <= reads[0].data[0+:`KMC_DATA_W];
        second_beat <= 1'b1;
        if (reads[0].mr4) begin
          rate_due  <= 1'b1;
          rate_rank <= reads[0].rank;
          rate_code <= int'(reads[0].data[1:0]);
        end
        void'(reads.pop_front());
      end

      // PHY ready after its own calibration
      if (ready_count + 1 >= ready_delay) ready <= 1'b1;
      else ready_count <= ready_count + 1;

      // Training handshake
      train_ack <= 1'b0;
      if (train_lower_due) begin
        if (train_req === 1'b1)
          fail($sformatf("train_req still high at cycle %0d, one cycle after its acknowledge", cycle
               ));
        train_lower_due <= 1'b0;
      end else if (train_ack) begin
        train_lower_due <= 1'b1;
      end else if (train_req === 1'b1) begin
        if (train_count == 0) begin
          train_step_held <= train_step;
          for (int r = 0; r < `KMC_RANKS; r++)
          if ((petri_rank_state(CHANNEL, r) & (STATE_OPEN | STATE_POWER_DOWN | STATE_SELF_REFRESH)) != 0)
            fail($sformatf("train_req at cycle %0d with rank %0d not awake and closed", cycle, r));
        end else if (train_step !== train_step_held)
          fail($sformatf("train_step changed at cycle %0d while train_req was high", cycle));
        if (train_count + 1 >= train_latency) begin
          train_ack <= 1'b1;
          phy_train_served <= phy_train_requests;
          train_count <= 0;
        end else begin
          train_count <= train_count + 1;
        end
      end

      // Frequency change handshake, with every rank in self-refresh
      freq_ack <= 1'b0;
      if (freq_lower_due) begin
        if (freq_req === 1'b1)
          fail($sformatf("freq_req still high at cycle %0d, one cycle after its acknowledge", cycle
               ));
        freq_lower_due <= 1'b0;
      end else if (freq_ack) begin
        freq_lower_due <= 1'b1;
      end else if (freq_req === 1'b1) begin
        if (freq_count == 0) begin
          freq_point_held <= freq_point;
          freq_requested_at = cycle;
          if (|point_known && !point_known[freq_point])
            fail($sformatf("freq_req at cycle %0d to point %0d, which has no timing set", cycle,
                           freq_point));
          for (int r = 0; r < `KMC_RANKS; r++)
          if ((petri_rank_state(CHANNEL, r) & STATE_SELF_REFRESH) == 0)
            fail($sformatf("freq_req at cycle %0d while rank %0d is not in self-refresh", cycle, r
                 ));
        end else if (freq_point !== freq_point_held) begin
          fail($sformatf("freq_point changed at cycle %0d while freq_req was high", cycle));
        end
        if (freq_count + 1 >= freq_latency) begin
          freq_ack   <= 1'b1;
          freq_count <= 0;
        end else begin
          freq_count <= freq_count + 1;
        end
      end
    end
  end

endmodule
