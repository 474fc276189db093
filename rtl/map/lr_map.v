// Map regions, emission and replay
module lr_map #(
    parameter integer NPORT  = 4,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512
) (
    clk,
    rst_n,
    fs,
    co,
    bpl_wr_en,
    bpl_wr_port,
    bpl_wr_kind,
    bpl_wr_addr,
    bpl_wr_data,
    bpl_done,
    bpl_done_port,
    bpl_done_kind,
    bpl_done_len,
    bpl_done_ok,
    csr_flip,
    csr_onu_en,
    csr_frame_num,
    gd_valid,
    gd_ready,
    gd_data,
    map_rp_valid,
    map_rp_ready,
    map_rp_data,
    map_replay_busy,
    map_co_valid,
    map_co_used,
    map_ev_valid,
    map_ev_data
);

`include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  // descriptor writes from lr_bpl
  input wire bpl_wr_en;
  input wire [LR_PORT_W-1:0] bpl_wr_port;
  input wire bpl_wr_kind;
  input wire [LR_GIDX_W-1:0] bpl_wr_addr;
  input wire [LR_ME_W-1:0] bpl_wr_data;
  input wire bpl_done;
  input wire [LR_PORT_W-1:0] bpl_done_port;
  input wire bpl_done_kind;
  input wire [LR_GCNT_W-1:0] bpl_done_len;
  input wire bpl_done_ok;

  // configuration
  input wire [NPORT-1:0] csr_flip;
  input wire [NPORT*NONU-1:0] csr_onu_en;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;

  // grant descriptor streams
  output wire [NPORT-1:0] gd_valid;
  input wire [NPORT-1:0] gd_ready;
  output wire [NPORT*LR_GD_W-1:0] gd_data;

  // replay of the used map
  output wire [NPORT-1:0] map_rp_valid;
  input wire [NPORT-1:0] map_rp_ready;
  output wire [NPORT*LR_RP_W-1:0] map_rp_data;
  output wire [NPORT-1:0] map_replay_busy;

  // cut-off verdict and events
  output wire [NPORT-1:0] map_co_valid;
  output wire [NPORT-1:0] map_co_used;
  output wire [NPORT-1:0] map_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] map_ev_data;

endmodule
