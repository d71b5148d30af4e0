// Two-stage SEC-DED (72,64) decode of the words of one data beat.
module kmc_ecc_dec #(
    parameter WORDS = 4
) (
    input  wire                clk,
    input  wire [WORDS*64-1:0] data,
    input  wire [ WORDS*8-1:0] check,
    output wire [WORDS*64-1:0] fixed_data,
    output wire [   WORDS-1:0] corrected,
    output wire [   WORDS-1:0] uncorrectable
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // H COLUMNS
  `include "kmc_ecc_columns.vh"

  reg [ WORDS*DATA_W-1:0] data_reg;
  reg [WORDS*CHECK_W-1:0] syndrome_reg;

  genvar word;
  genvar data_bit;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [ DATA_W-1:0] stored = data[word*DATA_W+:DATA_W];
      wire [CHECK_W-1:0] recomputed;
      wire [CHECK_W-1:0] syndrome = syndrome_reg[word*CHECK_W+:CHECK_W];
      wire [ DATA_W-1:0] flip;

      // SYNDROME STAGE
      kmc_ecc_enc u_enc (
          .data (stored),
          .check(recomputed)
      );

      always @(posedge clk) begin
        data_reg[word*DATA_W+:DATA_W] <= stored;
        syndrome_reg[word*CHECK_W+:CHECK_W] <= recomputed ^ check[word*CHECK_W+:CHECK_W];
      end

      // CORRECT STAGE
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_flip
        localparam [CHECK_W-1:0] H = column(data_bit);
        assign flip[data_bit] = syndrome == H;
      end

      // A weight-1 syndrome is a flipped check bit, so the data is good
      wire single_check = (syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}};
      wire nonzero = |syndrome;
      assign fixed_data[word*DATA_W+:DATA_W] = data_reg[word*DATA_W+:DATA_W] ^ flip;
      assign corrected[word] = nonzero & (single_check | (|flip));
      assign uncorrectable[word] = nonzero & ~single_check & ~(|flip);
    end
  endgenerate

endmodule
