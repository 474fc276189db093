// Four-pass assignment engine
module lr_asg #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    init_done,
    asg_init_done,
    job_start,
    job_port,
    job_kind,
    job_bank,
    job_frame,
    job_dba_tag,
    job_dba_first,
    job_abort,
    asg_busy,
    asg_pass,
    asg_pass1_done,
    asg_job_done,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_bank,
    asg_p1_index,
    csr_p1_cfg,
    rpt_p1_demand,
    tme_p1_demand,
    csr_pcfg,
    map_co_valid,
    map_co_used,
    bpl_busy,
    asg_plan_start,
    asg_plan_port,
    asg_plan_kind,
    asg_plan_bank,
    asg_plan_frame,
    asg_gr_valid,
    asg_gr_data,
    asg_plan_end
);

`include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire asg_init_done;

  // job from lr_arb
  input wire job_start;
  input wire [LR_PORT_W-1:0] job_port;
  input wire job_kind;
  input wire job_bank;
  input wire [LR_FNUM_W-1:0] job_frame;
  input wire [LR_DTAG_W-1:0] job_dba_tag;
  input wire job_dba_first;
  input wire job_abort;
  output wire asg_busy;
  output wire [2:0] asg_pass;
  output wire asg_pass1_done;
  output wire asg_job_done;

  // pass 1 reads
  output wire asg_p1_rd;
  output wire [LR_PORT_W-1:0] asg_p1_port;
  output wire asg_p1_bank;
  output wire [LR_ALLOC_W-1:0] asg_p1_index;
  input wire [LR_CFG_W-1:0] csr_p1_cfg;
  input wire [LR_OCC_W-1:0] rpt_p1_demand;
  input wire [LR_OCC_W-1:0] tme_p1_demand;
  input wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;

  // map use at cut-off
  input wire [NPORT-1:0] map_co_valid;
  input wire [NPORT-1:0] map_co_used;

  // grant records to lr_bpl
  input wire bpl_busy;
  output wire asg_plan_start;
  output wire [LR_PORT_W-1:0] asg_plan_port;
  output wire asg_plan_kind;
  output wire asg_plan_bank;
  output wire [LR_FNUM_W-1:0] asg_plan_frame;
  output wire asg_gr_valid;
  output wire [LR_GR_W-1:0] asg_gr_data;
  output wire asg_plan_end;

endmodule
