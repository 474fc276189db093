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

  // per-port region control
  wire [2*NPORT-1:0] build_region;
  wire [2*NPORT-1:0] standby_region;
  wire [NPORT-1:0] emit_start;
  wire [2*NPORT-1:0] emit_start_region;
  wire [NPORT*LR_GCNT_W-1:0] emit_start_len;
  wire [NPORT-1:0] emit_busy;
  wire [2*NPORT-1:0] emit_region;
  wire [NPORT-1:0] emit_eom;
  wire [NPORT-1:0] rp_start;
  wire [2*NPORT-1:0] rp_start_region;
  wire [NPORT*LR_GCNT_W-1:0] rp_start_len;
  wire [NPORT-1:0] rp_busy;
  wire [2*NPORT-1:0] rp_region;
  wire [NPORT*LR_FTAG_W-1:0] rp_tag;
  wire [NPORT-1:0] rp_bank;
  wire [NPORT-1:0] rp_slot;
  wire [NPORT-1:0] copy_req;
  wire [NPORT-1:0] copy_slot;

  // shared readers
  wire emit_rd_req;
  wire [PORT_W-1:0] emit_rd_port;
  wire [1:0] emit_rd_region;
  wire [ADDR_W-1:0] emit_rd_addr;
  wire [PORT_W-1:0] emit_s1_port;
  wire [NPORT-1:0] emit_valid;
  wire [NPORT-1:0] emit_ready;
  wire [NPORT*LR_ME_W-1:0] emit_entry;
  wire [NPORT-1:0] emit_last;
  wire rp_rd_req;
  wire [PORT_W-1:0] rp_rd_port;
  wire [1:0] rp_rd_region;
  wire [ADDR_W-1:0] rp_rd_addr;
  wire [PORT_W-1:0] rp_s1_port;
  wire [NPORT*LR_ME_W-1:0] rp_entry;
  wire [NPORT-1:0] rp_last;

  // Region RAMs, one per port with its four regions. A planner write wins
  // the RAM of its port, and a reader whose turn it meets waits for its next
  // turn. The two readers never meet, because they serve different ports.
  wire [1:0] wr_region = (map_wr_kind_q == LR_JOB_MAP) ? build_region[2*map_wr_port_q[PORT_W-1:0]+:2] :
      standby_region[2*map_wr_port_q[PORT_W-1:0]+:2];
  wire [NRAM-1:0] wr_hit = {{(NRAM - 1) {1'b0}}, map_wr_en_q} << {map_wr_port_q[PORT_W-1:0], wr_region};
  wire [NRAM-1:0] emit_hit = {{(NRAM - 1) {1'b0}}, emit_rd_req} << {emit_rd_port, emit_rd_region};
  wire [NRAM-1:0] rp_hit = {{(NRAM - 1) {1'b0}}, rp_rd_req} << {rp_rd_port, rp_rd_region};
  reg [NRAM-1:0] wr_block;
  reg [NRAM-1:0] emit_block;
  wire [NPORT*LR_ME_W-1:0] ram_rdata;

  genvar gram;
  generate
    for (gram = 0; gram < NPORT; gram = gram + 1) begin : g_region
      wire port_wr = |wr_hit[4*gram+:4];
      wire port_emit = |emit_hit[4*gram+:4];
      wire port_rp = |rp_hit[4*gram+:4];

      always @(*) begin
        wr_block[4*gram+:4]   = {4{port_wr}};
        emit_block[4*gram+:4] = {4{port_emit}};
      end

      lr_spram #(
          .DEPTH(4 * NGRANT),
          .WIDTH(LR_ME_W)
      ) u_region (
          .clk(clk),
          .ram_ce(port_wr || port_emit || port_rp),
          .ram_we(port_wr),
          .ram_addr(port_wr ? {wr_region, map_wr_addr_q[ADDR_W-1:0]} :
                    (port_emit ? {emit_rd_region, emit_rd_addr} : {rp_rd_region, rp_rd_addr})),
          .ram_wdata(map_wr_data_q),
          .ram_rdata(ram_rdata[gram*LR_ME_W+:LR_ME_W])
      );
    end
  endgenerate

  wire [LR_ME_W-1:0] emit_rdata = ram_rdata[emit_s1_port*LR_ME_W+:LR_ME_W];
  wire [LR_ME_W-1:0] rp_rdata = ram_rdata[rp_s1_port*LR_ME_W+:LR_ME_W];

  // Take the enables of a port when its emission starts. The filter of a
  // replay is copied from there into its slot of the replay filter RAM, in
  // the emission's next turn at the port, and the replay waits for it.
  reg [NONU-1:0] map_snap_q[0:NPORT-1];
  reg [NPORT-1:0] map_copy_q;
  reg [NPORT-1:0] map_copy_slot_q;
  wire [NONU-1:0] emit_filter = map_snap_q[emit_s1_port];
  wire copy_now = map_copy_q[emit_s1_port];
  wire [NONU-1:0] rp_filter;
  wire [NPORT-1:0] rp_wait_filter = map_copy_q & ~(map_copy_slot_q ^ rp_slot);
  integer port;

  always @(posedge clk) begin
    for (port = 0; port < NPORT; port = port + 1) begin
      if (emit_start[port]) begin
        map_snap_q[port] <= csr_onu_en[port*NONU+:NONU];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_copy_q <= {NPORT{1'b0}};
      map_copy_slot_q <= {NPORT{1'b0}};
    end else begin
      for (port = 0; port < NPORT; port = port + 1) begin
        if (copy_req[port]) begin
          map_copy_q[port] <= 1'b1;
          map_copy_slot_q[port] <= copy_slot[port];
        end else if (copy_now && emit_s1_port == port[PORT_W-1:0]) begin
          map_copy_q[port] <= 1'b0;
        end
      end
    end
  end

  lr_tpram #(
      .DEPTH(2 * NPORT),
      .WIDTH(NONU)
  ) u_filter (
      .clk(clk),
      .ram_re(rp_rd_req),
      .ram_raddr({rp_rd_port, rp_slot[rp_rd_port]}),
      .ram_rdata(rp_filter),
      .ram_we(copy_now),
      .ram_waddr({emit_s1_port, map_copy_slot_q[emit_s1_port]}),
      .ram_wdata(emit_filter)
  );

  // emission, nothing of a stopped map offered in the cut-off cycle
  lr_map_pipe #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .OFFSET(0)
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
      .ram_block(wr_block),
      .rd_req(emit_rd_req),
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

  // replay, half a turn behind the emission so that both never read one port
  lr_map_pipe #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .OFFSET(NPORT / 2)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .start(rp_start),
      .start_region(rp_start_region),
      .start_len(rp_start_len),
      .stop({NPORT{1'b0}}),
      .wait_filter(rp_wait_filter),
      .busy(rp_busy),
      .region(rp_region),
      .ram_block(wr_block | emit_block),
      .rd_req(rp_rd_req),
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
        emit_last[gport], emit_entry[gport*LR_ME_W+:LR_GD_EOM]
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
          .emit_start(emit_start[gport]),
          .emit_start_region(emit_start_region[2*gport+:2]),
          .emit_start_len(emit_start_len[gport*LR_GCNT_W+:LR_GCNT_W]),
          .emit_busy(emit_busy[gport]),
          .emit_region(emit_region[2*gport+:2]),
          .emit_eom(emit_eom[gport]),
          .rp_start(rp_start[gport]),
          .rp_start_region(rp_start_region[2*gport+:2]),
          .rp_start_len(rp_start_len[gport*LR_GCNT_W+:LR_GCNT_W]),
          .rp_busy(rp_busy[gport]),
          .rp_region(rp_region[2*gport+:2]),
          .rp_tag(rp_tag[gport*LR_FTAG_W+:LR_FTAG_W]),
          .rp_bank(rp_bank[gport]),
          .rp_slot(rp_slot[gport]),
          .copy_req(copy_req[gport]),
          .copy_slot(copy_slot[gport]),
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
  wire map_unused = &{1'b0, emit_entry, map_wr_port_q, map_wr_addr_q};

endmodule
