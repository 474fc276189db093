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
    bpl_done_bank,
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
    map_ev_data,
    map_standby_busy,
    map_bank_busy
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
  input wire bpl_done_bank;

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
  output wire [NPORT-1:0] map_standby_busy;
  output wire [2*NPORT-1:0] map_bank_busy;

  // register the planner writes once for the fan-out to the regions
  reg map_wr_en_q;
  reg [LR_PORT_W-1:0] map_wr_port_q;
  reg map_wr_kind_q;
  reg [LR_GIDX_W-1:0] map_wr_addr_q;
  reg [LR_ME_W-1:0] map_wr_data_q;
  reg map_done_q;
  reg [LR_PORT_W-1:0] map_done_port_q;
  reg map_done_kind_q;
  reg [LR_GCNT_W-1:0] map_done_len_q;
  reg map_done_ok_q;
  reg map_done_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wr_en_q <= 1'b0;
      map_done_q  <= 1'b0;
    end else begin
      map_wr_en_q <= bpl_wr_en;
      map_done_q  <= bpl_done;
    end
  end

  always @(posedge clk) begin
    if (bpl_wr_en) begin
      map_wr_port_q <= bpl_wr_port;
      map_wr_kind_q <= bpl_wr_kind;
      map_wr_addr_q <= bpl_wr_addr;
      map_wr_data_q <= bpl_wr_data;
    end
    if (bpl_done) begin
      map_done_port_q <= bpl_done_port;
      map_done_kind_q <= bpl_done_kind;
      map_done_len_q  <= bpl_done_len;
      map_done_ok_q   <= bpl_done_ok;
      map_done_bank_q <= bpl_done_bank;
    end
  end

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_port
      lr_map_port #(
          .NONU  (NONU),
          .NGRANT(NGRANT)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .fs(fs[gport]),
          .co(co[gport]),
          .wr_en(map_wr_en_q && map_wr_port_q == gport),
          .wr_kind(map_wr_kind_q),
          .wr_addr(map_wr_addr_q),
          .wr_data(map_wr_data_q),
          .done(map_done_q && map_done_port_q == gport),
          .done_kind(map_done_kind_q),
          .done_len(map_done_len_q),
          .done_ok(map_done_ok_q),
          .done_bank(map_done_bank_q),
          .flip(csr_flip[gport]),
          .onu_en(csr_onu_en[gport*NONU+:NONU]),
          .frame_num(csr_frame_num[gport*LR_FNUM_W+:LR_FNUM_W]),
          .gd_valid(gd_valid[gport]),
          .gd_ready(gd_ready[gport]),
          .gd_data(gd_data[gport*LR_GD_W+:LR_GD_W]),
          .rp_valid(map_rp_valid[gport]),
          .rp_ready(map_rp_ready[gport]),
          .rp_data(map_rp_data[gport*LR_RP_W+:LR_RP_W]),
          .replay_busy(map_replay_busy[gport]),
          .co_valid(map_co_valid[gport]),
          .co_used(map_co_used[gport]),
          .ev_valid(map_ev_valid[gport]),
          .ev_data(map_ev_data[gport*LR_EV_W+:LR_EV_W]),
          .standby_busy(map_standby_busy[gport]),
          .bank_busy(map_bank_busy[2*gport+:2])
      );
    end
  endgenerate

endmodule
