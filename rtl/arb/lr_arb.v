// Job queue and slice arbiters
module lr_arb #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    init_done,
    fs,
    co,
    csr_bank,
    csr_frame_num,
    csr_dba_tag,
    csr_dba_first,
    csr_fbj_req,
    rpt_fs_ready,
    map_replay_busy,
    bpl_busy,
    asg_busy,
    asg_pass,
    asg_pass1_done,
    asg_job_done,
    job_start,
    job_port,
    job_kind,
    job_bank,
    job_frame,
    job_dba_tag,
    job_dba_first,
    job_abort,
    arb_fs_release,
    arb_bank_use,
    cfg_req,
    cfg_gnt,
    rpt_req,
    rpt_gnt
);

`include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // port strobes, registered at the top
  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  // frame state from lr_csr, valid from the cycle after fs
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;
  input wire [NPORT*LR_DTAG_W-1:0] csr_dba_tag;
  input wire [NPORT-1:0] csr_dba_first;
  input wire [NPORT-1:0] csr_fbj_req;

  // start conditions
  input wire [NPORT-1:0] rpt_fs_ready;
  input wire [NPORT-1:0] map_replay_busy;
  input wire bpl_busy;

  // engine status
  input wire asg_busy;
  input wire [2:0] asg_pass;
  input wire asg_pass1_done;
  input wire asg_job_done;

  // job to the engine
  output wire job_start;
  output wire [LR_PORT_W-1:0] job_port;
  output wire job_kind;
  output wire job_bank;
  output wire [LR_FNUM_W-1:0] job_frame;
  output wire [LR_DTAG_W-1:0] job_dba_tag;
  output wire job_dba_first;
  output wire job_abort;

  // barrier release and bank use
  output wire [NPORT-1:0] arb_fs_release;
  output wire [2*NPORT-1:0] arb_bank_use;

  // slice arbitration
  input wire [NPORT*LR_CFG_NREQ-1:0] cfg_req;
  output wire [NPORT*LR_CFG_NREQ-1:0] cfg_gnt;
  input wire [NPORT*LR_RPT_NREQ-1:0] rpt_req;
  output wire [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;

endmodule
