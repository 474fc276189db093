// lr_rpt testbench at full size
module lr_rpt_full_tb;

  lr_rpt_tb #(
      .NPORT (4),
      .NALLOC(1024)
  ) u_tb ();

endmodule
