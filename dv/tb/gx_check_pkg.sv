// Check counters and reporting

package gx_check_pkg;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned print_limit = 40;
  longint unsigned cycle = 0;

  // Set while a test plants a fault to see a checker fire
  bit expecting_failure = 1'b0;
  int unsigned expected_failures = 0;

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function automatic void pass(string text = "");
    passed++;
    if (text != "") note({"ok: ", text});
  endfunction

  function automatic void fail(string text);
    if (expecting_failure) begin
      expected_failures++;
      note({"planted fault reported: ", text});
      return;
    end
    failed++;
    if (failed <= print_limit) $display("[%0d] FAIL: %s", cycle, text);
    else if (failed == print_limit + 1) $display("[%0d] further failures are counted only", cycle);
  endfunction

  // Cover points of the testbench, counted by name
  int unsigned covered[string];

  function automatic void cover_hit(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  // Count one check, and print it only when it fails
  function automatic bit expect_true(bit condition, string text);
    if (condition) passed++;
    else fail(text);
    return condition;
  endfunction

  // Print the closing line and tell whether the run passed
  function automatic bit summary();
    foreach (covered[name]) $display("cover %s: %0d", name, covered[name]);
    $display("%0d passed, %0d failed", passed, failed);
    return (failed == 0) && (passed > 0);
  endfunction

endpackage
