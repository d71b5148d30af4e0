// Included inside a testbench module that declares cycle, checks and errors.

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // The message of CHECK is formatted only when the condition fails
  `define CHECK(cond, what) \
    begin \
        checks++; \
        if (!(cond)) fail(what); \
    end
