// Fields of the one-hot winner of a queue pick.
module kmc_sched_select #(
    parameter DEPTH = 64,
    parameter WIDTH = 8
) (
    input  wire [      DEPTH-1:0] winner,
    input  wire [DEPTH*WIDTH-1:0] field,
    output reg  [      WIDTH-1:0] selected
);

  integer entry_loop;

  always @* begin
    selected = {WIDTH{1'b0}};
    for (entry_loop = 0; entry_loop < DEPTH; entry_loop = entry_loop + 1) begin
      selected = selected | ({WIDTH{winner[entry_loop]}} & field[entry_loop*WIDTH+:WIDTH]);
    end
  end

endmodule
