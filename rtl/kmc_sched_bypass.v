// ACT for a request that arrives in an idle bank, ahead of its lookup.
`include "kmc_defs.vh"

module kmc_sched_bypass (
    input wire clk,
    input wire rst_n,

    // NEW ENTRIES
    input wire [            `KMC_RDQ_DEPTH-1:0] rd_fresh,
    input wire [`KMC_RDQ_DEPTH*`KMC_RANK_W-1:0] rdq_rank,
    input wire [`KMC_RDQ_DEPTH*`KMC_BANK_W-1:0] rdq_bank,
    input wire [ `KMC_RDQ_DEPTH*`KMC_ROW_W-1:0] rdq_row,
    input wire [            `KMC_WRQ_DEPTH-1:0] wr_fresh,
    input wire [`KMC_WRQ_DEPTH*`KMC_RANK_W-1:0] wrq_rank,
    input wire [`KMC_WRQ_DEPTH*`KMC_BANK_W-1:0] wrq_bank,
    input wire [ `KMC_WRQ_DEPTH*`KMC_ROW_W-1:0] wrq_row,

    // BANKS
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] ready_busy,
    input wire [`KMC_RANKS*`KMC_BANKS-1:0] act_go,

    // MAINTENANCE COMMAND WAITING
    input wire                   maint_rank_hold,
    input wire                   maint_bank_hold,
    input wire [`KMC_RANK_W-1:0] maint_rank,
    input wire [`KMC_BANK_W-1:0] maint_bank,

    // ACT
    output wire                   go,
    output wire [`KMC_RANK_W-1:0] rank,
    output wire [`KMC_BANK_W-1:0] bank,
    output wire [ `KMC_ROW_W-1:0] row
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam RANK_W = `KMC_RANK_W;
  localparam BANK_W = `KMC_BANK_W;
  localparam INDEX_W = RANK_W + BANK_W;
  localparam ROW_W = `KMC_ROW_W;
  localparam FIELD_W = INDEX_W + ROW_W;

  // Banks with a ready entry in the previous cycle, which leaves out the new
  // entry itself. An entry that is not ready does not stop the bypass,
  // because a read waiting for its check-byte fill would otherwise hold the
  // fill back by one cycle when the fill comes from the internal queue.
  reg [NB-1:0] busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {NB{1'b0}};
    end else begin
      busy_reg <= ready_busy;
    end
  end

  wire [RDQ*FIELD_W-1:0] rd_field;
  wire [WRQ*FIELD_W-1:0] wr_field;
  wire [FIELD_W-1:0] rd_selected;
  wire [FIELD_W-1:0] wr_selected;

  genvar i;
  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_rd_field
      assign rd_field[i*FIELD_W+:FIELD_W] = {
        rdq_rank[i*RANK_W+:RANK_W], rdq_bank[i*BANK_W+:BANK_W], rdq_row[i*ROW_W+:ROW_W]
      };
    end
    for (i = 0; i < WRQ; i = i + 1) begin : g_wr_field
      assign wr_field[i*FIELD_W+:FIELD_W] = {
        wrq_rank[i*RANK_W+:RANK_W], wrq_bank[i*BANK_W+:BANK_W], wrq_row[i*ROW_W+:ROW_W]
      };
    end
  endgenerate

  kmc_sched_select #(
      .DEPTH(RDQ),
      .WIDTH(FIELD_W)
  ) u_rd_select (
      .winner  (rd_fresh),
      .field   (rd_field),
      .selected(rd_selected)
  );

  kmc_sched_select #(
      .DEPTH(WRQ),
      .WIDTH(FIELD_W)
  ) u_wr_select (
      .winner  (wr_fresh),
      .field   (wr_field),
      .selected(wr_selected)
  );

  // SAME ROW FOR EVERY NEW ENTRY
  // The fields are OR-ed over the new entries, so the bypass is taken only
  // when the AND over them gives the same bank and row. A read that brings
  // its check-byte fill inserts two entries to one row.
  reg [FIELD_W-1:0] rd_common;
  reg [FIELD_W-1:0] wr_common;
  integer entry_loop;

  always @* begin
    rd_common = {FIELD_W{1'b1}};
    wr_common = {FIELD_W{1'b1}};
    for (entry_loop = 0; entry_loop < RDQ; entry_loop = entry_loop + 1) begin
      rd_common = rd_common & (rd_field[entry_loop*FIELD_W+:FIELD_W] | {FIELD_W{~rd_fresh[entry_loop]}});
    end
    for (entry_loop = 0; entry_loop < WRQ; entry_loop = entry_loop + 1) begin
      wr_common = wr_common & (wr_field[entry_loop*FIELD_W+:FIELD_W] | {FIELD_W{~wr_fresh[entry_loop]}});
    end
  end

  wire rd_single = (|rd_fresh) & (rd_common == rd_selected);
  wire wr_single = (|wr_fresh) & (wr_common == wr_selected);

  // IDLE BANK CHECK
  // Each entry looks up its own bank, beside the select of the new entries
  // and not behind it. While every new entry names one bank, the OR over
  // them is the flag of that bank. The maintenance block arrives late, so
  // each entry compares with the command instead of indexing a bank vector.
  wire [NB-1:0] idle_go = act_go & ~busy_reg;
  wire [RDQ-1:0] rd_idle;
  wire [WRQ-1:0] wr_idle;

  generate
    for (i = 0; i < RDQ; i = i + 1) begin : g_rd_idle
      wire [INDEX_W-1:0] index = rd_field[i*FIELD_W+ROW_W+:INDEX_W];
      wire held = (maint_rank == index[BANK_W+:RANK_W]) &
                (maint_rank_hold | (maint_bank_hold & (maint_bank == index[BANK_W-1:0])));
      assign rd_idle[i] = idle_go[index] & ~held;
    end
    for (i = 0; i < WRQ; i = i + 1) begin : g_wr_idle
      wire [INDEX_W-1:0] index = wr_field[i*FIELD_W+ROW_W+:INDEX_W];
      wire held = (maint_rank == index[BANK_W+:RANK_W]) &
                (maint_rank_hold | (maint_bank_hold & (maint_bank == index[BANK_W-1:0])));
      assign wr_idle[i] = idle_go[index] & ~held;
    end
  endgenerate

  wire rd_go = rd_single & (|(rd_fresh & rd_idle));
  wire wr_go = wr_single & (|(wr_fresh & wr_idle));
  wire [FIELD_W-1:0] taken = rd_go ? rd_selected : wr_selected;

  assign go = rd_go | wr_go;
  assign {rank, bank, row} = taken;

endmodule
