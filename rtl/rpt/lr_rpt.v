// Status ingest and report table
module lr_rpt #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    init_done,
    rpt_init_done,
    fs,
    co,
    st_valid,
    st_ready,
    st_data,
    rpt_fs_ready,
    arb_fs_release,
    map_rp_valid,
    rpt_rp_ready,
    map_rp_data,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_index,
    rpt_p1_demand,
    rpt_req,
    rpt_gnt,
    csr_pcfg,
    csr_bank,
    csr_frame_num,
    rpt_burst_valid,
    rpt_burst_data,
    rpt_used_valid,
    rpt_used_data
);

`include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire rpt_init_done;

  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  // status streams from the upstream framers
  input wire [NPORT-1:0] st_valid;
  output wire [NPORT-1:0] st_ready;
  input wire [NPORT*LR_ST_W-1:0] st_data;

  // barriers
  output wire [NPORT-1:0] rpt_fs_ready;
  input wire [NPORT-1:0] arb_fs_release;

  // replayed grants
  input wire [NPORT-1:0] map_rp_valid;
  output wire [NPORT-1:0] rpt_rp_ready;
  input wire [NPORT*LR_RP_W-1:0] map_rp_data;

  // pass 1 demand, LR_P1_LAT cycles after the request
  input wire asg_p1_rd;
  input wire [LR_PORT_W-1:0] asg_p1_port;
  input wire [LR_ALLOC_W-1:0] asg_p1_index;
  output wire [LR_OCC_W-1:0] rpt_p1_demand;

  // slice arbitration
  output wire [NPORT*LR_RPT_NREQ-1:0] rpt_req;
  input wire [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;

  // port configuration and frame state
  input wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;

  // burst records and used words, one per cycle with no backpressure
  output wire [NPORT-1:0] rpt_burst_valid;
  output wire [NPORT*LR_ST_W-1:0] rpt_burst_data;
  output wire [NPORT-1:0] rpt_used_valid;
  output wire [NPORT*(LR_ALLOC_W+LR_WORD_W)-1:0] rpt_used_data;

endmodule
