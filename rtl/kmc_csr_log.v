// Error log register that holds its first entry and flags every entry it loses.
module kmc_csr_log #(
    parameter SOURCES = 2,
    parameter ENTRY_W = 8
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES, LOWEST SOURCE FIRST
    input wire [        SOURCES-1:0] log_valid,
    input wire [SOURCES*ENTRY_W-1:0] log_entry,
    input wire [        SOURCES-1:0] log_lost,   // the source dropped another entry of its own

    // SOFTWARE CLEAR
    input wire clear_valid,
    input wire clear_overflow,

    // HELD ENTRY
    output wire               held_valid,
    output wire               held_overflow,
    output wire [ENTRY_W-1:0] held_entry
);

  // LOWEST SOURCE
  reg [ENTRY_W-1:0] first_entry;
  reg any;
  reg several;
  integer source;

  always @(*) begin
    first_entry = {ENTRY_W{1'b0}};
    any         = 1'b0;
    several     = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (log_valid[source]) begin
        if (any) begin
          several = 1'b1;
        end else begin
          first_entry = log_entry[source*ENTRY_W+:ENTRY_W];
        end
        any = 1'b1;
      end
    end
  end

  // HOLD AND OVERFLOW
  // A new entry wins over a clear in the same cycle, both for valid and for
  // overflow.
  reg valid_reg;
  reg overflow_reg;
  reg [ENTRY_W-1:0] entry_reg;

  wire log_free = ~valid_reg | clear_valid;
  wire dropped = |(log_valid & log_lost);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= 1'b0;
      overflow_reg <= 1'b0;
      entry_reg    <= {ENTRY_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~clear_valid) | any;
      overflow_reg <= (overflow_reg & ~clear_overflow) | (any & (~log_free | several)) | dropped;
      if (any & log_free) begin
        entry_reg <= first_entry;
      end
    end
  end

  assign held_valid    = valid_reg;
  assign held_overflow = overflow_reg;
  assign held_entry    = entry_reg;

endmodule
