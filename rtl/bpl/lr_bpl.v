// Burst planner
module lr_bpl #(
    parameter integer NPORT  = 4,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    co,
    asg_plan_start,
    asg_plan_port,
    asg_plan_kind,
    asg_plan_bank,
    asg_plan_frame,
    asg_gr_valid,
    asg_gr_data,
    asg_plan_end,
    csr_pcfg,
    bpl_busy,
    bpl_wr_en,
    bpl_wr_port,
    bpl_wr_kind,
    bpl_wr_addr,
    bpl_wr_data,
    bpl_done,
    bpl_done_port,
    bpl_done_kind,
    bpl_done_len,
    bpl_done_ok
);

`include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NPORT-1:0] co;

  // plan from lr_asg
  input wire asg_plan_start;
  input wire [LR_PORT_W-1:0] asg_plan_port;
  input wire asg_plan_kind;
  input wire asg_plan_bank;
  input wire [LR_FNUM_W-1:0] asg_plan_frame;
  input wire asg_gr_valid;
  input wire [LR_GR_W-1:0] asg_gr_data;
  input wire asg_plan_end;
  input wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
  output wire bpl_busy;

  // descriptor writes into the region lr_map assigns to the kind
  output wire bpl_wr_en;
  output wire [LR_PORT_W-1:0] bpl_wr_port;
  output wire bpl_wr_kind;
  output wire [LR_GIDX_W-1:0] bpl_wr_addr;
  output wire [LR_ME_W-1:0] bpl_wr_data;
  output wire bpl_done;
  output wire [LR_PORT_W-1:0] bpl_done_port;
  output wire bpl_done_kind;
  output wire [LR_GCNT_W-1:0] bpl_done_len;
  output wire bpl_done_ok;

endmodule
