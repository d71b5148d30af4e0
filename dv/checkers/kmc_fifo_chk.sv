// Handshake and occupancy rules of every kmc_fifo_ptr.
module kmc_fifo_chk #(
    parameter ADDR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full,
    input logic [ADDR_W:0] count
);

  localparam DEPTH = 1 << ADDR_W;

  // HANDSHAKE
  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop)
  else $error("kmc_fifo_chk: pop from an empty FIFO");

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> (!push || pop))
  else $error("kmc_fifo_chk: push into a full FIFO without a pop");

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("kmc_fifo_chk: count %0d above depth %0d", count, DEPTH);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (count == 0)) && (full == (count == DEPTH)))
  else $error("kmc_fifo_chk: flags disagree with count %0d", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> count == $past(count) + $past(push) - $past(pop))
  else $error("kmc_fifo_chk: count moved by other than push minus pop");

endmodule

bind kmc_fifo_ptr kmc_fifo_chk #(.ADDR_W(ADDR_W)) u_kmc_fifo_chk (.*);
