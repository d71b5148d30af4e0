module tb_kmc_ram_1r1w;

  // One wrapper of each kind: 64x64 tiles (the check-byte cache), 32x46
  // tiles whose bytes straddle the tile edges, 128x64 tiles, and flops with
  // a partial top byte
  localparam int CONFIGS = 4;
  localparam int DEPTHS[CONFIGS] = '{64, 32, 128, 16};
  localparam int WIDTHS[CONFIGS] = '{256, 256, 64, 60};
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int seed;
  int checks[CONFIGS];
  int errors[CONFIGS];
  int merges[CONFIGS];  // writes with some bytes off
  int collisions[CONFIGS];  // read and write of one word in a cycle

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  genvar c;
  generate
    for (c = 0; c < CONFIGS; c++) begin : g_config
      localparam int DEPTH = DEPTHS[c];
      localparam int WIDTH = WIDTHS[c];
      localparam int BYTES = (WIDTH + 7) / 8;
      localparam int ADDR_W = $clog2(DEPTH);

      logic wr_enable = 1'b0;
      logic [ADDR_W-1:0] wr_addr = '0;
      logic [WIDTH-1:0] wr_data = '0;
      logic [BYTES-1:0] wr_byte_enable = '0;
      logic rd_enable = 1'b0;
      logic [ADDR_W-1:0] rd_addr = '0;
      logic [WIDTH-1:0] rd_data;

      kmc_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) dut (
          .clk           (clk),
          .wr_enable     (wr_enable),
          .wr_addr       (wr_addr),
          .wr_data       (wr_data),
          .wr_byte_enable(wr_byte_enable),
          .rd_enable     (rd_enable),
          .rd_addr       (rd_addr),
          .rd_data       (rd_data)
      );

      // REFERENCE
      logic [WIDTH-1:0] image[DEPTH];
      logic [WIDTH-1:0] expected;
      bit expected_known = 0;
      int filled = 0;

      function automatic logic [WIDTH-1:0] random_word();
        logic [WIDTH-1:0] word;
        for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom();
        return word;
      endfunction

      // STIMULUS
      // The first DEPTH cycles write every word in full, because the array
      // starts from random contents. Reads only start after that.
      always @(negedge clk) begin
        automatic bit filling = filled < DEPTH;
        wr_enable = filling || ($urandom_range(0, 99) < 60);
        wr_addr = filling ? ADDR_W'(filled) : ADDR_W'($urandom_range(0, DEPTH - 1));
        wr_data = random_word();
        case ($urandom_range(0, 3))
          0: wr_byte_enable = '1;
          1: wr_byte_enable = BYTES'(1) << $urandom_range(0, BYTES - 1);
          default: for (int b = 0; b < BYTES; b++) wr_byte_enable[b] = 1'($urandom_range(0, 1));
        endcase
        if (filling) begin
          wr_byte_enable = '1;
          filled++;
        end
        rd_enable = !filling && ($urandom_range(0, 99) < 70);
        rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      end

      // CHECK AND UPDATE
      // A read returns the word as it was before a write in the same cycle,
      // and the output holds while no read is enabled.
      always @(posedge clk) begin
        if (rd_enable) begin
          expected = image[rd_addr];
          expected_known = 1;
          if (wr_enable && wr_addr == rd_addr) collisions[c]++;
        end
        if (wr_enable) begin
          for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
            if (wr_byte_enable[bit_index/8]) image[wr_addr][bit_index] = wr_data[bit_index];
          end
          if (wr_byte_enable != '1) merges[c]++;
        end
        #1;
        if (expected_known) begin
          checks[c]++;
          if (rd_data !== expected) begin
            errors[c]++;
            if (errors[c] <= 10) begin
              $display("ERROR %0t: %0dx%0d read %h, expected %h", $time, DEPTH, WIDTH, rd_data, expected);
            end
          end
        end
      end
    end
  endgenerate

  initial begin
    int total_errors = 0;
    bit thin = 0;
    repeat (CYCLES) @(posedge clk);
    #2;
    for (int n = 0; n < CONFIGS; n++) begin
      $display("%0dx%0d: checks %0d, masked writes %0d, read-write collisions %0d, errors %0d", DEPTHS[n],
               WIDTHS[n], checks[n], merges[n], collisions[n], errors[n]);
      total_errors += errors[n];
      if (checks[n] < CYCLES / 2 || merges[n] < CYCLES / 4 || collisions[n] < CYCLES / 40) thin = 1;
    end
    if (thin) $display("ERROR: too few checks, masked writes or collisions");
    if (total_errors == 0 && !thin) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
