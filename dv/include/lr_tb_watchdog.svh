// Testbench cycle watchdog
//
// Included inside a testbench module after lr_tb_check.svh. The module must
// have a clock named clk.

// stop a hung test after a number of clock cycles, +watchdog=N or the default
task automatic run_watchdog(int default_limit);
  int limit;
  if (!$value$plusargs("watchdog=%d", limit)) limit = default_limit;
  repeat (limit) @(posedge clk);
  tb_error($sformatf("watchdog: %0d cycles", limit));
  tb_finish();
endtask
