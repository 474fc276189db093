// Register file, shadow banks and commit
module lr_csr #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256
) (
    clk,
    rst_n,
    init_done,
    csr_init_done,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    fs,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_bank,
    asg_p1_index,
    csr_p1_cfg,
    cfg_req,
    cfg_gnt,
    arb_bank_use,
    bpl_done,
    bpl_done_port,
    bpl_done_kind,
    bpl_done_ok,
    csr_fbj_req,
    csr_bank,
    csr_flip,
    csr_frame_num,
    csr_dba_tag,
    csr_dba_first,
    csr_pcfg,
    csr_onu_en,
    csr_ev_valid,
    csr_ev_data
);

`include "lr_defs.vh"
`include "lr_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire csr_init_done;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LR_PADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire [NPORT-1:0] fs;

  // pass 1 reads, data LR_P1_LAT cycles after the request
  input wire asg_p1_rd;
  input wire [LR_PORT_W-1:0] asg_p1_port;
  input wire asg_p1_bank;
  input wire [LR_ALLOC_W-1:0] asg_p1_index;
  output wire [LR_CFG_W-1:0] csr_p1_cfg;

  // slice arbitration
  output wire [NPORT*LR_CFG_NREQ-1:0] cfg_req;
  input wire [NPORT*LR_CFG_NREQ-1:0] cfg_gnt;
  input wire [2*NPORT-1:0] arb_bank_use;

  // fallback build completion
  input wire bpl_done;
  input wire [LR_PORT_W-1:0] bpl_done_port;
  input wire bpl_done_kind;
  input wire bpl_done_ok;
  output wire [NPORT-1:0] csr_fbj_req;

  // frame state and port configuration
  output wire [NPORT-1:0] csr_bank;
  output wire [NPORT-1:0] csr_flip;
  output wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;
  output wire [NPORT*LR_DTAG_W-1:0] csr_dba_tag;
  output wire [NPORT-1:0] csr_dba_first;
  output wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
  output wire [NPORT*NONU-1:0] csr_onu_en;

  // events
  output wire [NPORT-1:0] csr_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] csr_ev_data;

endmodule
