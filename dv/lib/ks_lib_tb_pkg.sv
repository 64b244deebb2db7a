// Library testbench bookkeeping

package ks_lib_tb_pkg;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // Record one scenario and print its outcome
  function automatic void report(string name, int unsigned errors);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endfunction

  // Print the closing line of a run
  function automatic void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

endpackage
