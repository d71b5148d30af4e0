// Read reorder buffer with per-ID ordering queues and the R channel.
`include "kmc_defs.vh"

module kmc_axi_port_rob #(
    parameter NUM_CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    // SLOT ALLOCATION
    output reg  [           NUM_CHANNELS-1:0] slot_available,
    output reg  [NUM_CHANNELS*`KMC_TAG_W-1:0] slot_pick,
    input  wire                               alloc_valid,
    input  wire [             `KMC_TAG_W-1:0] alloc_slot,
    input  wire                               alloc_decerr,
    input  wire [                        5:0] alloc_offset,
    input  wire [                        2:0] alloc_size,
    input  wire [                        5:0] alloc_last_beat,
    input  wire                               alloc_burst_end,
    input  wire                               alloc_keep,
    input  wire                               alloc_repeat,
    input  wire [              `KMC_ID_W-1:0] alloc_id,

    // RETURNS FROM THE CHANNELS
    input wire [            NUM_CHANNELS-1:0] ret_valid,
    input wire [ NUM_CHANNELS*`KMC_TAG_W-1:0] ret_tag,
    input wire [            NUM_CHANNELS-1:0] ret_beat,
    input wire [NUM_CHANNELS*`KMC_RESP_W-1:0] ret_resp,
    input wire [NUM_CHANNELS*`KMC_DATA_W-1:0] ret_data,

    // AXI READ DATA
    output wire [  `KMC_ID_W-1:0] s_axi_rid,
    output wire [`KMC_DATA_W-1:0] s_axi_rdata,
    output wire [`KMC_RESP_W-1:0] s_axi_rresp,
    output wire                   s_axi_rlast,
    output wire                   s_axi_rvalid,
    input  wire                   s_axi_rready
);

  localparam TAG_W = `KMC_TAG_W;
  localparam SLOTS = 1 << TAG_W;
  localparam CHANNEL_W = (NUM_CHANNELS > 1) ? 1 : 0;
  localparam LOCAL_W = TAG_W - CHANNEL_W;
  localparam SLOTS_PER_CHANNEL = 1 << LOCAL_W;
  localparam RAM_DEPTH = SLOTS_PER_CHANNEL * `KMC_BEATS_PER_LINE;
  localparam RAM_ADDR_W = LOCAL_W + 1;
  localparam QUEUES = 8;
  localparam QUEUE_W = 3;
  localparam COUNT_W = TAG_W + 1;
  localparam OFFSET_W = 6;
  localparam HALF_BIT = 5;
  localparam R_WIDTH = `KMC_ID_W + `KMC_RESP_W + 1 + `KMC_DATA_W;
  localparam R_BODY_ADDR_W = 1;
  localparam [R_BODY_ADDR_W:0] R_CREDIT = 2;

  // SLOT STATE
  reg [SLOTS-1:0] allocated_reg;
  reg [SLOTS-1:0] released_reg;  // beats sent on R, slot waits for its last return
  reg [SLOTS-1:0] present0_reg;  // beat 0 (bytes 0 to 31) in the RAM
  reg [SLOTS-1:0] present1_reg;
  reg [SLOTS-1:0] slot_ready_reg;  // first beat of the slot can leave
  reg [`KMC_RESP_W-1:0] resp0_reg[0:SLOTS-1];  // masked by present0_reg
  reg [`KMC_RESP_W-1:0] resp1_reg[0:SLOTS-1];  // masked by present1_reg
  reg [SLOTS-1:0] desc_decerr_reg;
  reg [SLOTS-1:0] desc_end_reg;  // last run of its burst
  reg [SLOTS-1:0] desc_keep_reg;  // line read again by the last run of its burst
  reg [OFFSET_W-1:0] desc_offset_reg[0:SLOTS-1];
  reg [2:0] desc_size_reg[0:SLOTS-1];
  reg [OFFSET_W-1:0] desc_last_beat_reg[0:SLOTS-1];
  reg [`KMC_ID_W-1:0] desc_id_reg[0:SLOTS-1];  // masked by allocated_reg
  reg [TAG_W-1:0] next_reg[0:SLOTS-1];
  reg [TAG_W-1:0] next_data_reg[0:SLOTS-1];  // slot holding the data of the next run
  reg [TAG_W-1:0] keep_slot_reg;  // first run of the burst being split, if kept

  // ORDERING QUEUES
  reg [TAG_W-1:0] head_reg[0:QUEUES-1];
  reg [TAG_W-1:0] head_data_reg[0:QUEUES-1];
  reg [TAG_W-1:0] tail_reg[0:QUEUES-1];
  reg [COUNT_W-1:0] count_reg[0:QUEUES-1];
  reg [COUNT_W-1:0] bursts_reg[0:QUEUES-1];

  // RELEASE STATE
  reg locked_reg;
  reg [QUEUE_W-1:0] lock_queue_reg;
  reg [QUEUE_W-1:0] last_queue_reg;
  reg [OFFSET_W-1:0] beat_reg;
  reg [OFFSET_W-1:0] offset_reg;

  // STAGE 1
  reg s1_valid_reg;
  reg [NUM_CHANNELS-1:0] s1_channel_reg;  // masked by s1_valid_reg
  reg [`KMC_ID_W-1:0] s1_id_reg;  // masked by s1_valid_reg
  reg [`KMC_RESP_W-1:0] s1_resp_reg;  // masked by s1_valid_reg
  reg s1_last_reg;  // masked by s1_valid_reg
  wire [`KMC_DATA_W-1:0] ram_data[0:NUM_CHANNELS-1];

  integer c;
  integer q;
  integer i;
  integer k;
  /* verilator lint_off UNUSEDSIGNAL */
  integer slot_number;  // only the tag bits are used
  /* verilator lint_on UNUSEDSIGNAL */

  // FREE SLOT PICK PER CHANNEL
  always @(*) begin
    slot_number = 0;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      slot_available[c] = 1'b0;
      slot_pick[c*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      for (i = SLOTS_PER_CHANNEL - 1; i >= 0; i = i - 1) begin
        if (!allocated_reg[c*SLOTS_PER_CHANNEL+i]) begin
          slot_available[c] = 1'b1;
          slot_number = c * SLOTS_PER_CHANNEL + i;
          slot_pick[c*TAG_W+:TAG_W] = slot_number[TAG_W-1:0];
        end
      end
    end
  end

  // RETURN MATCH
  function automatic ret_hit;
    input [TAG_W-1:0] slot;
    input half;
    input [NUM_CHANNELS-1:0] valid;
    input [NUM_CHANNELS*TAG_W-1:0] tags;
    input [NUM_CHANNELS-1:0] beats;
    integer n;
    begin
      ret_hit = 1'b0;
      for (n = 0; n < NUM_CHANNELS; n = n + 1) begin
        if (valid[n] && tags[n*TAG_W+:TAG_W] == slot && beats[n] == half) begin
          ret_hit = 1'b1;
        end
      end
    end
  endfunction

  // SLOT READY VECTOR
  // The release pick reads only registers. A return therefore makes its slot
  // ready one cycle later, and the beat is read from the RAM instead of being
  // bypassed, which the fall-through of the R queue below pays back.
  reg [SLOTS-1:0] hit0;
  reg [SLOTS-1:0] hit1;
  reg [SLOTS-1:0] slot_ready_next;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      hit0[i] = ret_hit(i[TAG_W-1:0], 1'b0, ret_valid, ret_tag, ret_beat);
      hit1[i] = ret_hit(i[TAG_W-1:0], 1'b1, ret_valid, ret_tag, ret_beat);
      slot_ready_next[i] = desc_decerr_reg[i] | (desc_offset_reg[i][HALF_BIT] ?
                (present1_reg[i] | hit1[i]) : (present0_reg[i] | hit0[i]));
    end
    if (alloc_valid) begin
      slot_ready_next[alloc_slot] = alloc_decerr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ready_reg <= {SLOTS{1'b0}};
    end else begin
      slot_ready_reg <= slot_ready_next;
    end
  end

  function automatic [NUM_CHANNELS-1:0] slot_channel;
    input [TAG_W-1:0] slot;
    integer n;
    begin
      for (n = 0; n < NUM_CHANNELS; n = n + 1) begin
        slot_channel[n] = (CHANNEL_W == 0) || (slot[TAG_W-1] == n[0]);
      end
    end
  endfunction

  // HEADS READY TO START A BURST
  // A burst whose last run is not yet allocated may only start when no other
  // queue holds slots. Otherwise its next run can wait for a slot that only a
  // release in another queue would free, and the release is locked on it.
  reg [QUEUES-1:0] nonempty;
  reg [QUEUES-1:0] head_ready;

  always @(*) begin
    for (q = 0; q < QUEUES; q = q + 1) begin
      nonempty[q] = (count_reg[q] != {COUNT_W{1'b0}});
    end
    for (q = 0; q < QUEUES; q = q + 1) begin
      head_ready[q] = nonempty[q]
                & ((bursts_reg[q] != {COUNT_W{1'b0}}) | ((nonempty & ~(1 << q)) == {QUEUES{1'b0}}))
                & slot_ready_reg[head_reg[q]];
    end
  end

  // ROUND ROBIN QUEUE PICK
  // The first ready queue after the last one picked, found with and without
  // the wrap in parallel.
  reg [ QUEUES-1:0] after_last;
  reg [ QUEUES-1:0] lower_after;
  reg [ QUEUES-1:0] lower_ready;
  reg [ QUEUES-1:0] pick_onehot;
  reg [QUEUE_W-1:0] pick_queue;

  always @(*) begin
    for (q = 0; q < QUEUES; q = q + 1) begin
      after_last[q] = head_ready[q] & (q[QUEUE_W-1:0] > last_queue_reg);
    end
    for (q = 0; q < QUEUES; q = q + 1) begin
      lower_after[q] = 1'b0;
      lower_ready[q] = 1'b0;
      for (k = 0; k < q; k = k + 1) begin
        lower_after[q] = lower_after[q] | after_last[k];
        lower_ready[q] = lower_ready[q] | head_ready[k];
      end
    end
    pick_onehot = (|after_last) ? (after_last & ~lower_after) : (head_ready & ~lower_ready);
    pick_queue  = (|head_ready) ? {QUEUE_W{1'b0}} : last_queue_reg;
    for (q = 0; q < QUEUES; q = q + 1) begin
      pick_queue = pick_queue | ({QUEUE_W{pick_onehot[q]}} & q[QUEUE_W-1:0]);
    end
  end

  // BEAT RELEASE
  // A repeat run has its own slot in the queue, but its data, presence,
  // response and decode error are those of the slot of the first run.
  wire [QUEUE_W-1:0] select_queue = locked_reg ? lock_queue_reg : pick_queue;
  wire [TAG_W-1:0] select_slot = head_reg[select_queue];
  wire [TAG_W-1:0] select_data_slot = head_data_reg[select_queue];
  wire first_beat = (beat_reg == {OFFSET_W{1'b0}});
  wire [OFFSET_W-1:0] beat_offset = first_beat ? desc_offset_reg[select_slot] : offset_reg;
  wire select_half = beat_offset[HALF_BIT];
  wire select_decerr = desc_decerr_reg[select_data_slot];
  wire select_present = select_half ? present1_reg[select_data_slot] : present0_reg[select_data_slot];
  wire [NUM_CHANNELS-1:0] select_channel = slot_channel(select_data_slot);

  wire [R_BODY_ADDR_W:0] r_count;
  wire [R_BODY_ADDR_W:0] r_pending = r_count + {{R_BODY_ADDR_W{1'b0}}, s1_valid_reg};
  wire r_credit = (r_pending <= R_CREDIT);

  // A new burst starts from a head already known to be ready
  wire locked_ready = nonempty[lock_queue_reg] & (select_decerr | select_present);
  wire issue = r_credit & (locked_reg ? locked_ready : (head_ready != {QUEUES{1'b0}}));
  wire run_end = (beat_reg == desc_last_beat_reg[select_slot]);
  wire release_pop = issue & run_end;

  wire select_end = desc_end_reg[select_slot];
  wire [2:0] select_size = desc_size_reg[select_slot];
  // Sizes above 32 bytes are illegal, so the top bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OFFSET_W:0] step_wide = {{OFFSET_W{1'b0}}, 1'b1} << select_size;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFFSET_W-1:0] step = step_wide[OFFSET_W-1:0];
  wire [OFFSET_W-1:0] next_offset = (beat_offset & ~(step - 1'b1)) + step;

  wire [`KMC_RESP_W-1:0] select_resp = select_decerr ? `KMC_RESP_DECERR :
      select_half ? resp1_reg[select_data_slot] : resp0_reg[select_data_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg     <= 1'b0;
      lock_queue_reg <= {QUEUE_W{1'b0}};
      last_queue_reg <= {QUEUE_W{1'b0}};
      beat_reg       <= {OFFSET_W{1'b0}};
      offset_reg     <= {OFFSET_W{1'b0}};
    end else if (issue) begin
      lock_queue_reg <= select_queue;
      offset_reg     <= next_offset;
      if (!locked_reg) begin
        last_queue_reg <= select_queue;
      end
      if (run_end) begin
        beat_reg   <= {OFFSET_W{1'b0}};
        locked_reg <= ~select_end;
      end else begin
        beat_reg   <= beat_reg + 1'b1;
        locked_reg <= 1'b1;
      end
    end
  end

  // QUEUE AND SLOT UPDATE
  wire [QUEUE_W-1:0] push_queue = alloc_id[QUEUE_W-1:0];
  wire [TAG_W-1:0] alloc_data_slot = alloc_repeat ? keep_slot_reg : alloc_slot;
  wire push_nonempty = nonempty[push_queue];
  reg [QUEUES-1:0] push_hit;
  reg [QUEUES-1:0] pop_hit;

  always @(*) begin
    for (q = 0; q < QUEUES; q = q + 1) begin
      push_hit[q] = alloc_valid && (push_queue == q[QUEUE_W-1:0]);
      pop_hit[q]  = release_pop && (select_queue == q[QUEUE_W-1:0]);
    end
  end

  // A slot is freed once its run has left on R and both beats of the line
  // have returned, because the channel always returns the whole line.
  wire [SLOTS-1:0] slot_free = released_reg & (desc_decerr_reg | (present0_reg & present1_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      allocated_reg <= {SLOTS{1'b0}};
      released_reg  <= {SLOTS{1'b0}};
      for (q = 0; q < QUEUES; q = q + 1) begin
        count_reg[q]  <= {COUNT_W{1'b0}};
        bursts_reg[q] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        count_reg[q] <= count_reg[q] + {{(COUNT_W - 1) {1'b0}}, push_hit[q]}
                    - {{(COUNT_W - 1) {1'b0}}, pop_hit[q]};
        bursts_reg[q] <= bursts_reg[q] + {{(COUNT_W - 1) {1'b0}}, push_hit[q] & alloc_burst_end}
                    - {{(COUNT_W - 1) {1'b0}}, pop_hit[q] & select_end};
      end
      allocated_reg <= allocated_reg & ~slot_free;
      released_reg  <= released_reg & ~slot_free;
      // A kept slot is released with the repeat run that reads it last
      if (release_pop && !desc_keep_reg[select_slot]) begin
        released_reg[select_slot]      <= 1'b1;
        released_reg[select_data_slot] <= 1'b1;
      end
      if (alloc_valid) begin
        allocated_reg[alloc_slot] <= 1'b1;
        released_reg[alloc_slot]  <= 1'b0;
      end
    end
  end

  // When the only entry leaves as a new one arrives, the new one is the head
  always @(posedge clk) begin
    if (!rst_n) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        head_reg[q]      <= {TAG_W{1'b0}};
        head_data_reg[q] <= {TAG_W{1'b0}};
        tail_reg[q]      <= {TAG_W{1'b0}};
      end
    end else begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        if (push_hit[q]) begin
          tail_reg[q] <= alloc_slot;
        end
        if (pop_hit[q]) begin
          if (push_hit[q] && count_reg[q] == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
            head_reg[q]      <= alloc_slot;
            head_data_reg[q] <= alloc_data_slot;
          end else begin
            head_reg[q]      <= next_reg[head_reg[q]];
            head_data_reg[q] <= next_data_reg[head_reg[q]];
          end
        end else if (push_hit[q] && !nonempty[q]) begin
          head_reg[q]      <= alloc_slot;
          head_data_reg[q] <= alloc_data_slot;
        end
      end
    end
  end

  // Present bits are cleared at allocation, never by a return. A repeat slot
  // gets no returns of its own, so it is allocated present and is freed as
  // soon as it is released.
  always @(posedge clk) begin
    if (!rst_n) begin
      present0_reg <= {SLOTS{1'b0}};
      present1_reg <= {SLOTS{1'b0}};
    end else begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (ret_valid[c]) begin
          if (ret_beat[c]) begin
            present1_reg[ret_tag[c*TAG_W+:TAG_W]] <= 1'b1;
          end else begin
            present0_reg[ret_tag[c*TAG_W+:TAG_W]] <= 1'b1;
          end
        end
      end
      if (alloc_valid) begin
        present0_reg[alloc_slot] <= alloc_repeat;
        present1_reg[alloc_slot] <= alloc_repeat;
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (ret_valid[c]) begin
        if (ret_beat[c]) begin
          resp1_reg[ret_tag[c*TAG_W+:TAG_W]] <= ret_resp[c*`KMC_RESP_W+:`KMC_RESP_W];
        end else begin
          resp0_reg[ret_tag[c*TAG_W+:TAG_W]] <= ret_resp[c*`KMC_RESP_W+:`KMC_RESP_W];
        end
      end
    end
    if (alloc_valid) begin
      desc_id_reg[alloc_slot] <= alloc_id;
    end
  end

  // SLOT DESCRIPTORS
  // The ready vector reloads from the descriptors of free slots as well, so
  // they are reset to keep it known.
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_decerr_reg <= {SLOTS{1'b0}};
      desc_end_reg    <= {SLOTS{1'b0}};
      desc_keep_reg   <= {SLOTS{1'b0}};
      keep_slot_reg   <= {TAG_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        desc_offset_reg[i]    <= {OFFSET_W{1'b0}};
        desc_size_reg[i]      <= 3'd0;
        desc_last_beat_reg[i] <= {OFFSET_W{1'b0}};
        next_reg[i]           <= {TAG_W{1'b0}};
        next_data_reg[i]      <= {TAG_W{1'b0}};
      end
    end else if (alloc_valid) begin
      desc_decerr_reg[alloc_slot]    <= alloc_decerr;
      desc_end_reg[alloc_slot]       <= alloc_burst_end;
      desc_keep_reg[alloc_slot]      <= alloc_keep;
      desc_offset_reg[alloc_slot]    <= alloc_offset;
      desc_size_reg[alloc_slot]      <= alloc_size;
      desc_last_beat_reg[alloc_slot] <= alloc_last_beat;
      if (alloc_keep) begin
        keep_slot_reg <= alloc_slot;
      end
      if (push_nonempty) begin
        next_reg[tail_reg[push_queue]]      <= alloc_slot;
        next_data_reg[tail_reg[push_queue]] <= alloc_data_slot;
      end
    end
  end

  // REORDER RAM, ONE PER CHANNEL
  genvar g;
  generate
    for (g = 0; g < NUM_CHANNELS; g = g + 1) begin : g_ram
      kmc_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (`KMC_DATA_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_ram (
          .clk           (clk),
          .wr_enable     (ret_valid[g]),
          .wr_addr       ({ret_tag[g*TAG_W+:LOCAL_W], ret_beat[g]}),
          .wr_data       (ret_data[g*`KMC_DATA_W+:`KMC_DATA_W]),
          .wr_byte_enable({`KMC_STRB_W{1'b1}}),
          .rd_enable     (issue & select_channel[g]),
          .rd_addr       ({select_data_slot[LOCAL_W-1:0], select_half}),
          .rd_data       (ram_data[g])
      );
    end
  endgenerate

  // STAGE 1
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_channel_reg <= select_channel;
      s1_id_reg      <= desc_id_reg[select_slot];
      s1_resp_reg    <= select_resp;
      s1_last_reg    <= run_end & select_end;
    end
  end

  reg [`KMC_DATA_W-1:0] s1_data;
  always @(*) begin
    s1_data = {`KMC_DATA_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (s1_channel_reg[c]) begin
        s1_data = ram_data[c];
      end
    end
  end

  // R OUTPUT QUEUE
  // Stage 1 drives R directly while the queue is empty, and moves into the
  // queue only when R stalls. R data therefore comes from the RAM output
  // through two mux levels, within the output budget.
  wire [R_WIDTH-1:0] s1_beat = {s1_id_reg, s1_resp_reg, s1_last_reg, s1_data};
  wire [R_WIDTH-1:0] r_head;
  wire r_head_valid;
  wire r_pop = r_head_valid & s_axi_rready;
  wire r_push = s1_valid_reg & (r_head_valid | ~s_axi_rready);

  kmc_axi_port_fifo #(
      .WIDTH      (R_WIDTH),
      .BODY_ADDR_W(R_BODY_ADDR_W)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (r_push),
      .push_data (s1_beat),
      .pop       (r_pop),
      .head_valid(r_head_valid),
      .head_data (r_head),
      .count     (r_count)
  );

  wire [R_WIDTH-1:0] r_beat = r_head_valid ? r_head : s1_beat;

  assign s_axi_rvalid = r_head_valid | s1_valid_reg;
  assign s_axi_rdata  = r_beat[`KMC_DATA_W-1:0];
  assign s_axi_rlast  = r_beat[`KMC_DATA_W];
  assign s_axi_rresp  = r_beat[`KMC_DATA_W+1+:`KMC_RESP_W];
  assign s_axi_rid    = r_beat[`KMC_DATA_W+1+`KMC_RESP_W+:`KMC_ID_W];

endmodule
