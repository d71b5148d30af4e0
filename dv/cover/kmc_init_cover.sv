module kmc_init_cover (
    input logic clk,
    input logic rst_n,
    input logic train_expire
);

  // TRAINING ACKNOWLEDGE PAST ITS LIMIT
  training_timeout: cover property (@(posedge clk) rst_n && train_expire);

endmodule

bind kmc_init kmc_init_cover u_kmc_init_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .train_expire(train_expire)
);
