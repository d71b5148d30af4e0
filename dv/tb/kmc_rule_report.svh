  // REPORTING
  int unsigned concurrent_fails[RULES];
  int unsigned immediate_fails [RULES];

  function automatic void report(input int unsigned index, input bit immediate);
    if (index >= RULES) return;
    if (immediate) immediate_fails[index]++;
    else concurrent_fails[index]++;
    if (FATAL) $error("%m: %s rule %s broken", RULE_KIND, RULE_NAMES[index]);
    else if (!immediate) $display("%m: %s rule %s broken at %0t", RULE_KIND, RULE_NAMES[index], $time);
  endfunction

  // CONCURRENT FORM
  // A rule marked in CHECKED_IN_RESET has no disable, so it holds while rst_n is low as well.
  for (genvar i = 0; i < RULES; i++) begin : rule
    if (CHECKED_IN_RESET[i]) begin : in_reset
      kept : assert property (@(posedge clk) !broken[i])
      else report(i, 1'b0);
    end else begin : out_of_reset
      kept : assert property (@(posedge clk) disable iff (!rst_n) !broken[i])
      else report(i, 1'b0);
    end
  end

  // IMMEDIATE FORM FOR FORMAL
  always @(posedge clk) begin : immediate
    for (int i = 0; i < RULES; i++) begin
      if (rst_n || CHECKED_IN_RESET[i]) begin
        kept : assert (!broken[i])
        else report(i, 1'b1);
      end
    end
  end
