// RAM testbench top
//
// Included inside a RAM testbench module after lr_tb_check.svh and its
// localparam NCONFIG, the number of checker instances.

reg clk = 1'b0;
wire [NCONFIG-1:0] done;
integer compares[0:NCONFIG-1];
integer errors[0:NCONFIG-1];

always #1 clk = ~clk;

// check every configuration compared enough reads
task automatic check_configs;
  integer index;
  begin
    for (index = 0; index < NCONFIG; index = index + 1) begin
      $display("configuration %0d: %0d reads compared, %0d mismatches", index, compares[index],
               errors[index]);
      tb_check(compares[index] > 2000, "too few reads compared");
      tb_check(errors[index] == 0, "read data mismatch");
    end
  end
endtask
