    // SIZES
    localparam int NR = `KMC_RANKS;
    localparam int NBR = `KMC_BANKS;
    localparam int NB = NR * NBR;
    localparam int CMD_W = `KMC_CMD_W;
    localparam int ROW_W = `KMC_ROW_W;

    // CLOCK AND RESET
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // RESULTS
    longint cycle = 0;
    longint checks = 0;
    longint placed[16];
    int errors = 0;

    task automatic fail(string text);
        errors++;
        $display("ERROR at cycle %0d: %s", cycle, text);
        if (errors > 10) begin
            $display("TEST FAILED: too many errors");
            $fatal(1);
        end
    endtask

    // The test passes with no error and its own coverage condition met
    task automatic finish_test(bit covered);
        if (errors != 0 || !covered) begin
            $display("TEST FAILED: %0d errors", errors);
            $fatal(1);
        end
        $display("TEST PASSED");
        $finish;
    endtask
