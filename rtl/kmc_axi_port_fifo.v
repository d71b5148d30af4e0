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
  reg [WIDTH-1:0] body[0:BODY_DEPTH-1];  // masked by body_count_reg
  reg [BODY_ADDR_W-1:0] read_ptr_reg;
  reg [BODY_ADDR_W-1:0] write_ptr_reg;
  reg [BODY_ADDR_W:0] body_count_reg;

  // HEAD AND BODY MOVES
  wire body_empty = (body_count_reg == {(BODY_ADDR_W + 1) {1'b0}});
  wire head_load = pop | ~head_valid_reg;
  wire body_to_head = head_load & ~body_empty;
  wire push_to_head = head_load & body_empty & push;
  wire push_to_body = push & ~push_to_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      read_ptr_reg   <= {BODY_ADDR_W{1'b0}};
      write_ptr_reg  <= {BODY_ADDR_W{1'b0}};
      body_count_reg <= {(BODY_ADDR_W + 1) {1'b0}};
    end else begin
      if (head_load) begin
        head_valid_reg <= ~body_empty | push;
      end
      if (body_to_head) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (push_to_body) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (push_to_body && !body_to_head) begin
        body_count_reg <= body_count_reg + 1'b1;
      end else if (body_to_head && !push_to_body) begin
        body_count_reg <= body_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (body_to_head) begin
      head_data_reg <= body[read_ptr_reg];
    end else if (push_to_head) begin
      head_data_reg <= push_data;
    end
    if (push_to_body) begin
      body[write_ptr_reg] <= push_data;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_data  = head_data_reg;
  assign count      = {{BODY_ADDR_W{1'b0}}, head_valid_reg} + body_count_reg;

endmodule
