// Remaining-tick counter of one protocol timing relation.
module kmc_bank_timer #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] value,
    output wire [WIDTH-1:0] remaining,
    output wire             expired
);

  localparam [WIDTH-1:0] TICKS_PER_CYCLE = 2;

  reg [WIDTH-1:0] count_reg;

  // A load always wins because the newest command of one relation sets
  // the latest deadline. The count is relative to slot 0 of this cycle.
  assign remaining = load ? value : count_reg;

  wire [WIDTH-1:0] count_next = (remaining > TICKS_PER_CYCLE) ? remaining - TICKS_PER_CYCLE : {WIDTH{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign expired = (count_reg == {WIDTH{1'b0}});

endmodule
