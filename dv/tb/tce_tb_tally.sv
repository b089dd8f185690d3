// Check counts of a unit testbench, printing the first MESSAGE_LIMIT failures
/* verilator lint_off PROCASSINIT */
// Testbench state takes its declared start value before any process runs.
module tce_tb_tally #(
    parameter int MESSAGE_LIMIT = 20
);

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned messages = 0;

  function automatic void check(input bit ok, input string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      messages++;
      if (messages <= MESSAGE_LIMIT) $display("FAIL %s", text);
      else if (messages == MESSAGE_LIMIT + 1) $display("FAIL ... further failures not shown");
    end
  endfunction

  // Closing line, and the exit status of the run
  function automatic void finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  endfunction

endmodule
