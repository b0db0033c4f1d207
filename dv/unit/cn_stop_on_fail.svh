// Ends a unit testbench at its first failing check when run with +stop_on_fail.
`ifndef CN_STOP_ON_FAIL_SVH
`define CN_STOP_ON_FAIL_SVH

`define CN_STOP_ON_FAIL(passed, failed) \
  if ($test$plusargs("stop_on_fail")) begin \
    $display("%0d passed, %0d failed", passed, failed); \
    $finish; \
  end

`endif
