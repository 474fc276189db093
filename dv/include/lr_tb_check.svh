// Testbench check counters
//
// Included inside a testbench module. Every test ends through tb_finish,
// which fails a test that made no check.

integer tb_checks = 0;
integer tb_errors = 0;

// count one check and report a failure
task automatic tb_check(input bit condition, input string message);
  begin
    tb_checks = tb_checks + 1;
    if (!condition) begin
      tb_errors = tb_errors + 1;
      $display("ERROR %0t: %s", $time, message);
    end
  end
endtask

// report a failure without a condition
task automatic tb_error(input string message);
  begin
    tb_checks = tb_checks + 1;
    tb_errors = tb_errors + 1;
    $display("ERROR %0t: %s", $time, message);
  end
endtask

// print the verdict and end the simulation
task automatic tb_finish;
  begin
    if (tb_checks == 0) begin
      $display("TEST FAILED: no check was made");
    end else if (tb_errors != 0) begin
      $display("TEST FAILED: %0d of %0d checks failed", tb_errors, tb_checks);
    end else begin
      $display("TEST PASSED: %0d checks", tb_checks);
    end
    $finish;
  end
endtask
