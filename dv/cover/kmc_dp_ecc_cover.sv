`include "kmc_defs.vh"

module kmc_dp_ecc_cover (
    input logic clk,
    input logic rst_n,
    input logic ecc_on,
    input logic s2_valid,
    input logic [`KMC_DATA_W-1:0] s2_data,
    input logic [31:0] s2_check,
    input logic s3_valid,
    input logic s3_rmw,
    input logic s3_scrub,
    input logic [3:0] corrected,
    input logic [3:0] uncorrectable
);

  import "DPI-C" function int kmc_secded_syndrome(input longint unsigned data, input byte unsigned check);

  // A word whose syndrome is the poison pattern was written poisoned. The
  // syndrome is taken at the decoder input and lines up with its output one
  // cycle later.
  logic [3:0] poisoned = '0;

  always @(posedge clk) begin
    for (int word = 0; word < 4; word++) begin
      poisoned[word] <= s2_valid && kmc_secded_syndrome(s2_data[word*64+:64], s2_check[word*8+:8]) == 3;
    end
  end

  wire beat = rst_n && ecc_on && s3_valid;
  wire kind_read = beat && !s3_rmw;
  wire kind_partial = beat && s3_rmw && !s3_scrub;
  wire kind_scrub = beat && s3_scrub;

  wire clean = !(|corrected) && !(|uncorrectable);
  wire fixed = |corrected && !(|uncorrectable);
  wire failed = |(uncorrectable & ~poisoned);
  wire poison = |(uncorrectable & poisoned);

  // OUTCOME AGAINST REQUEST KIND
  read_clean: cover property (@(posedge clk) kind_read && clean);
  read_corrected: cover property (@(posedge clk) kind_read && fixed);
  read_uncorrectable: cover property (@(posedge clk) kind_read && failed);
  read_poisoned: cover property (@(posedge clk) kind_read && poison);
  partial_clean: cover property (@(posedge clk) kind_partial && clean);
  partial_corrected: cover property (@(posedge clk) kind_partial && fixed);
  partial_uncorrectable: cover property (@(posedge clk) kind_partial && failed);
  partial_poisoned: cover property (@(posedge clk) kind_partial && poison);
  scrub_clean: cover property (@(posedge clk) kind_scrub && clean);
  scrub_corrected: cover property (@(posedge clk) kind_scrub && fixed);
  scrub_uncorrectable: cover property (@(posedge clk) kind_scrub && failed);
  scrub_poisoned: cover property (@(posedge clk) kind_scrub && poison);

endmodule

bind kmc_dp_ecc kmc_dp_ecc_cover u_kmc_dp_ecc_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ecc_on       (ecc_on),
    .s2_valid     (s2_valid_reg),
    .s2_data      (s2_data_reg),
    .s2_check     (s2_check),
    .s3_valid     (s3_valid_reg),
    .s3_rmw       (s3_rmw_reg),
    .s3_scrub     (s3_scrub),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
