// SEC-DED (72,64) check byte of one 64-bit word.
module kmc_ecc_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // H COLUMNS
  `include "kmc_ecc_columns.vh"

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
