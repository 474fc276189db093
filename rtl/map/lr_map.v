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

  localparam integer ADDR_W = $clog2(NGRANT);
  localparam integer PORT_W = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer NRAM = 4 * NPORT;
  localparam integer EMIT_W = LR_GD_EOM;

  // per-port region control
  wire [2*NPORT-1:0] build_region;
  wire [2*NPORT-1:0] standby_region;
  wire [NPORT-1:0] emit_req;
  wire [NPORT-1:0] emit_start;
  wire [2*NPORT-1:0] emit_start_region;
  wire [NPORT*LR_GCNT_W-1:0] emit_start_len;
  wire [NPORT-1:0] emit_busy;
  wire [2*NPORT-1:0] emit_region;
  wire [NPORT-1:0] emit_eom;
  wire [NPORT-1:0] emit_slot;
  wire [NPORT-1:0] start_slot;
  wire [NPORT-1:0] rp_start;
  wire [2*NPORT-1:0] rp_start_region;
  wire [NPORT*LR_GCNT_W-1:0] rp_start_len;
  wire [NPORT-1:0] rp_busy;
  wire [2*NPORT-1:0] rp_region;
  wire [NPORT*LR_FTAG_W-1:0] rp_tag;
  wire [NPORT-1:0] rp_bank;
  wire [NPORT-1:0] rp_slot;

  // shared readers
  wire emit_rd_req;
  wire [NPORT-1:0] emit_rd_gnt;
  wire [PORT_W-1:0] emit_rd_port;
  wire [1:0] emit_rd_region;
  wire [ADDR_W-1:0] emit_rd_addr;
  wire [PORT_W-1:0] emit_s1_port;
  wire [NPORT-1:0] emit_valid;
  wire [NPORT-1:0] emit_ready;
  wire [NPORT*EMIT_W-1:0] emit_entry;
  wire [NPORT-1:0] emit_last;
  wire rp_rd_req;
  wire [NPORT-1:0] rp_rd_gnt;
  wire [PORT_W-1:0] rp_rd_port;
  wire [1:0] rp_rd_region;
  wire [ADDR_W-1:0] rp_rd_addr;
  wire [PORT_W-1:0] rp_s1_port;
  wire [NPORT*LR_ME_W-1:0] rp_entry;
  wire [NPORT-1:0] rp_last;

  // Region RAMs, one per port with its four regions. A planner write takes
  // the RAM of its port first, then the emission, then the replay, and a
  // reader asks only for ports whose RAM is free for it.
  wire [1:0] wr_region = (map_wr_kind_q == LR_JOB_MAP) ? build_region[2*map_wr_port_q[PORT_W-1:0]+:2] :
      standby_region[2*map_wr_port_q[PORT_W-1:0]+:2];
  wire [NRAM-1:0] wr_hit = {{(NRAM - 1) {1'b0}}, map_wr_en_q} << {map_wr_port_q[PORT_W-1:0], wr_region};
  wire [NRAM-1:0] emit_hit = {{(NRAM - 1) {1'b0}}, emit_rd_req} << {emit_rd_port, emit_rd_region};
  wire [NRAM-1:0] rp_hit = {{(NRAM - 1) {1'b0}}, rp_rd_req} << {rp_rd_port, rp_rd_region};
  wire [NPORT-1:0] port_wr = {{(NPORT - 1) {1'b0}}, map_wr_en_q} << map_wr_port_q[PORT_W-1:0];
  wire [NPORT*LR_ME_W-1:0] ram_rdata;

  genvar gram;
  generate
    for (gram = 0; gram < NPORT; gram = gram + 1) begin : g_region
      lr_spram #(
          .DEPTH(4 * NGRANT),
          .WIDTH(LR_ME_W)
      ) u_region (
          .clk(clk),
          .ram_ce(port_wr[gram] || emit_rd_gnt[gram] || rp_rd_gnt[gram]),
          .ram_we(port_wr[gram]),
          .ram_addr(port_wr[gram] ? {wr_region, map_wr_addr_q[ADDR_W-1:0]} :
                    (emit_rd_gnt[gram] ? {emit_rd_region, emit_rd_addr} : {rp_rd_region, rp_rd_addr})),
          .ram_wdata(map_wr_data_q),
          .ram_rdata(ram_rdata[gram*LR_ME_W+:LR_ME_W])
      );
    end
  endgenerate

  wire [LR_ME_W-1:0] emit_rdata = ram_rdata[emit_s1_port*LR_ME_W+:LR_ME_W];
  wire [LR_ME_W-1:0] rp_rdata = ram_rdata[rp_s1_port*LR_ME_W+:LR_ME_W];

  // Start one emission per cycle, round robin among the ports that ask,
  // because the enables of the port are written into its filter slot in the
  // start cycle. The emission and the replay each read their own copy of the
  // filter RAM with the region read.
  lr_arb_rr #(
      .NREQ(NPORT)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .rr_block(1'b0),
      .rr_req(emit_req),
      .rr_gnt(emit_start)
  );

  reg [PORT_W-1:0] start_port;
  integer port;
  always @(*) begin
    start_port = {PORT_W{1'b0}};
    for (port = 0; port < NPORT; port = port + 1) begin
      if (emit_start[port]) start_port = port[PORT_W-1:0];
    end
  end

  wire filter_we = |emit_start;
  wire [PORT_W:0] filter_waddr = {start_port, start_slot[start_port]};
  wire [NONU-1:0] filter_wdata = csr_onu_en[start_port*NONU+:NONU];
  wire [NONU-1:0] emit_filter;
  wire [NONU-1:0] rp_filter;

  lr_tpram #(
      .DEPTH(2 * NPORT),
      .WIDTH(NONU)
  ) u_emit_filter (
      .clk(clk),
      .ram_re(emit_rd_req),
      .ram_raddr({emit_rd_port, emit_slot[emit_rd_port]}),
      .ram_rdata(emit_filter),
      .ram_we(filter_we),
      .ram_waddr(filter_waddr),
      .ram_wdata(filter_wdata)
  );

  // Select the replay's filter row straight from the one-hot grant.
  reg [PORT_W:0] rp_filter_raddr;
  always @(*) begin
    rp_filter_raddr = {(PORT_W + 1) {1'b0}};
    for (port = 0; port < NPORT; port = port + 1) begin
      if (rp_rd_gnt[port]) rp_filter_raddr = rp_filter_raddr | {port[PORT_W-1:0], rp_slot[port]};
    end
  end

  lr_tpram #(
      .DEPTH(2 * NPORT),
      .WIDTH(NONU)
  ) u_rp_filter (
      .clk(clk),
      .ram_re(rp_rd_req),
      .ram_raddr(rp_filter_raddr),
      .ram_rdata(rp_filter),
      .ram_we(filter_we),
      .ram_waddr(filter_waddr),
      .ram_wdata(filter_wdata)
  );

  // emission, nothing of a stopped map offered in the cut-off cycle
  lr_map_pipe #(
      .NPORT  (NPORT),
      .NONU   (NONU),
      .NGRANT (NGRANT),
      .ENTRY_W(EMIT_W)
  ) u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .start(emit_start),
      .start_region(emit_start_region),
      .start_len(emit_start_len),
      .stop(co),
      .wait_filter({NPORT{1'b0}}),
      .busy(emit_busy),
      .region(emit_region),
      .ram_block(port_wr),
      .rd_req(emit_rd_req),
      .rd_gnt(emit_rd_gnt),
      .rd_port(emit_rd_port),
      .rd_region(emit_rd_region),
      .rd_addr(emit_rd_addr),
      .s1_port(emit_s1_port),
      .ram_rdata(emit_rdata),
      .filter(emit_filter),
      .out_valid(emit_valid),
      .out_ready(emit_ready),
      .out_entry(emit_entry),
      .out_last(emit_last)
  );

  assign gd_valid   = emit_valid & ~co;
  assign emit_ready = gd_ready & ~co;
  assign emit_eom   = emit_valid & emit_ready & emit_last;

  // replay, waiting for the filter write of a fallback start
  lr_map_pipe #(
      .NPORT  (NPORT),
      .NONU   (NONU),
      .NGRANT (NGRANT),
      .ENTRY_W(LR_ME_W)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .start(rp_start),
      .start_region(rp_start_region),
      .start_len(rp_start_len),
      .stop({NPORT{1'b0}}),
      .wait_filter(emit_req),
      .busy(rp_busy),
      .region(rp_region),
      .ram_block(port_wr | emit_rd_gnt),
      .rd_req(rp_rd_req),
      .rd_gnt(rp_rd_gnt),
      .rd_port(rp_rd_port),
      .rd_region(rp_rd_region),
      .rd_addr(rp_rd_addr),
      .s1_port(rp_s1_port),
      .ram_rdata(rp_rdata),
      .filter(rp_filter),
      .out_valid(map_rp_valid),
      .out_ready(map_rp_ready),
      .out_entry(rp_entry),
      .out_last(rp_last)
  );

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_port
      assign gd_data[gport*LR_GD_W+:LR_GD_W] = {
        emit_last[gport], emit_entry[gport*EMIT_W+:EMIT_W]
      };
      assign map_rp_data[gport*LR_RP_W+:LR_RP_W] = {
        rp_bank[gport],
        rp_last[gport],
        rp_tag[gport*LR_FTAG_W+:LR_FTAG_W],
        rp_entry[gport*LR_ME_W+:LR_ME_W]
      };

      lr_map_port u_port (
          .clk(clk),
          .rst_n(rst_n),
          .fs(fs[gport]),
          .co(co[gport]),
          .done(map_done_q && map_done_port_q == gport),
          .done_kind(map_done_kind_q),
          .done_len(map_done_len_q),
          .done_ok(map_done_ok_q),
          .done_bank(map_done_bank_q),
          .flip(csr_flip[gport]),
          .frame_num(csr_frame_num[gport*LR_FNUM_W+:LR_FNUM_W]),
          .build_region(build_region[2*gport+:2]),
          .standby_region(standby_region[2*gport+:2]),
          .emit_req(emit_req[gport]),
          .emit_start(emit_start[gport]),
          .emit_start_region(emit_start_region[2*gport+:2]),
          .emit_start_len(emit_start_len[gport*LR_GCNT_W+:LR_GCNT_W]),
          .emit_busy(emit_busy[gport]),
          .emit_region(emit_region[2*gport+:2]),
          .emit_eom(emit_eom[gport]),
          .emit_slot(emit_slot[gport]),
          .start_slot(start_slot[gport]),
          .rp_start(rp_start[gport]),
          .rp_start_region(rp_start_region[2*gport+:2]),
          .rp_start_len(rp_start_len[gport*LR_GCNT_W+:LR_GCNT_W]),
          .rp_busy(rp_busy[gport]),
          .rp_region(rp_region[2*gport+:2]),
          .rp_tag(rp_tag[gport*LR_FTAG_W+:LR_FTAG_W]),
          .rp_bank(rp_bank[gport]),
          .rp_slot(rp_slot[gport]),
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

  // entry bits that the framer does not take
  wire map_unused = &{1'b0, map_wr_port_q, map_wr_addr_q, wr_hit, emit_hit, rp_hit};

endmodule
