// Assignment model of one port
module lr_asg_tb_model #(
    parameter integer MDL_NALLOC = 1024,
    parameter integer MDL_NONU   = 256,
    parameter integer MDL_NGRANT = 512,
    parameter integer MDL_NBURST = 256
);

  `include "lr_defs.vh"
  `include "lr_model_asg.svh"

endmodule
