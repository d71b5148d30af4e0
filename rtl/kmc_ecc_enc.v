// SEC-DED (72,64) check byte of one 64-bit word.
module kmc_ecc_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // H COLUMNS
  // Data bit j uses the j-th value of weight 3 in ascending order, and the
  // last eight bits take the smallest values of weight 5.
  function [CHECK_W-1:0] column;
    input integer bit_index;
    integer value;
    integer count;
    integer found;
    integer position;
    begin
      column = {CHECK_W{1'b0}};
      found  = 0;
      for (value = 0; value < 256; value = value + 1) begin
        count = 0;
        for (position = 0; position < CHECK_W; position = position + 1) begin
          count = count + ((value >> position) & 1);
        end
        if (count == 3 && found < 56) begin
          if (found == bit_index) column = value[CHECK_W-1:0];
          found = found + 1;
        end
      end
      for (value = 0; value < 256; value = value + 1) begin
        count = 0;
        for (position = 0; position < CHECK_W; position = position + 1) begin
          count = count + ((value >> position) & 1);
        end
        if (count == 5 && found < DATA_W) begin
          if (found == bit_index) column = value[CHECK_W-1:0];
          found = found + 1;
        end
      end
    end
  endfunction

  // PARITY TREES
  genvar check_bit;
  genvar data_bit;
  generate
    for (check_bit = 0; check_bit < CHECK_W; check_bit = check_bit + 1) begin : g_check
      wire [DATA_W-1:0] taps;
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_tap
        localparam [CHECK_W-1:0] H = column(data_bit);
        assign taps[data_bit] = H[check_bit] & data[data_bit];
      end
      assign check[check_bit] = ^taps;
    end
  endgenerate

endmodule
