// Request FIFO with a registered head and a bypass into the head when empty.
module kmc_axi_port_fifo #(
    parameter WIDTH       = 8,
    parameter BODY_ADDR_W = 2
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 push,
    input  wire [    WIDTH-1:0] push_data,
    input  wire                 pop,
    output wire                 head_valid,
    output wire [    WIDTH-1:0] head_data,
    output wire [BODY_ADDR_W:0] count
);

  localparam BODY_DEPTH = 1 << BODY_ADDR_W;

  reg head_valid_reg;
  reg [WIDTH-1:0] head_data_reg;  // masked by head_valid_reg
  reg [WIDTH-1:0] body[0:BODY_DEPTH-1];  // masked by body_empty
  wire [BODY_ADDR_W-1:0] body_wr_addr;
  wire [BODY_ADDR_W-1:0] body_rd_addr;
  wire body_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire body_full;  // the users keep room from count
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BODY_ADDR_W:0] body_count;

  // HEAD AND BODY MOVES
  wire head_load = pop | ~head_valid_reg;
  wire body_to_head = head_load & ~body_empty;
  wire push_to_head = head_load & body_empty & push;
  wire push_to_body = push & ~push_to_head;

  kmc_fifo_ptr #(
      .ADDR_W(BODY_ADDR_W)
  ) u_body_ptr (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (push_to_body),
      .pop    (body_to_head),
      .wr_addr(body_wr_addr),
      .rd_addr(body_rd_addr),
      .empty  (body_empty),
      .full   (body_full),
      .count  (body_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else if (head_load) begin
      head_valid_reg <= ~body_empty | push;
    end
  end

  always @(posedge clk) begin
    if (body_to_head) begin
      head_data_reg <= body[body_rd_addr];
    end else if (push_to_head) begin
      head_data_reg <= push_data;
    end
    if (push_to_body) begin
      body[body_wr_addr] <= push_data;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_data  = head_data_reg;
  assign count      = {{BODY_ADDR_W{1'b0}}, head_valid_reg} + body_count;

endmodule
