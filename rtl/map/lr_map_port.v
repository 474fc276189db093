// Map regions and cut-off of one port
module lr_map_port #(
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512
) (
    clk,
    rst_n,
    fs,
    co,
    wr_en,
    wr_kind,
    wr_addr,
    wr_data,
    done,
    done_kind,
    done_len,
    done_ok,
    done_bank,
    flip,
    onu_en,
    frame_num,
    gd_valid,
    gd_ready,
    gd_data,
    rp_valid,
    rp_ready,
    rp_data,
    replay_busy,
    co_valid,
    co_used,
    ev_valid,
    ev_data,
    standby_busy,
    bank_busy
);

  `include "lr_defs.vh"

  localparam integer ADDR_W = $clog2(NGRANT);
  localparam integer NREGION = 4;

  input wire clk;
  input wire rst_n;
  input wire fs;
  input wire co;

  // registered descriptor writes of this port
  input wire wr_en;
  input wire wr_kind;
  input wire [LR_GIDX_W-1:0] wr_addr;
  input wire [LR_ME_W-1:0] wr_data;
  input wire done;
  input wire done_kind;
  input wire [LR_GCNT_W-1:0] done_len;
  input wire done_ok;
  input wire done_bank;

  // configuration
  input wire flip;
  input wire [NONU-1:0] onu_en;
  input wire [LR_FNUM_W-1:0] frame_num;

  // grant descriptors
  output wire gd_valid;
  input wire gd_ready;
  output wire [LR_GD_W-1:0] gd_data;

  // replay
  output wire rp_valid;
  input wire rp_ready;
  output wire [LR_RP_W-1:0] rp_data;
  output wire replay_busy;

  // verdict, events and standby use
  output wire co_valid;
  output wire co_used;
  output wire ev_valid;
  output wire [LR_EV_W-1:0] ev_data;
  output wire standby_busy;
  output wire [1:0] bank_busy;

  // region roles and lengths
  reg map_fb_act_q;
  reg map_build_q;
  reg [LR_GCNT_W-1:0] map_len_q[0:NREGION-1];
  reg [NREGION-1:0] map_bank_q;

  // pending map of the current frame
  reg map_armed_q;
  reg map_pend_q;
  reg [1:0] map_pend_region_q;
  reg map_pend_started_q;
  reg map_sent_q;
  reg map_sent_late_q;

  // verdict, fallback start and event
  reg map_co_valid_q;
  reg map_co_used_q;
  reg map_fb_start_q;
  reg map_ev_valid_q;
  reg map_ev_late_q;
  reg [LR_FTAG_W-1:0] map_ev_tag_q;

  // emission
  reg map_emit_fb_q;

  // replay request of the last cut-off and one queued behind it
  reg map_rp_new_q;
  reg [1:0] map_rp_new_region_q;
  reg [LR_FTAG_W-1:0] map_rp_new_tag_q;
  reg map_rp_new_used_q;
  reg map_rp_wait_q;
  reg [1:0] map_rp_wait_region_q;
  reg [LR_FTAG_W-1:0] map_rp_wait_tag_q;
  reg [LR_FTAG_W-1:0] map_rp_tag_q;
  reg map_rp_bank_q;

  wire [1:0] map_fb_active;
  wire [1:0] map_fb_standby;
  wire [1:0] map_wr_region;
  wire map_used;

  // emitter and replay readers
  wire emit_start;
  wire [1:0] emit_start_region;
  wire emit_busy;
  wire [1:0] emit_region;
  wire [NONU-1:0] emit_filter;
  wire emit_ram_req;
  reg emit_ram_gnt;
  wire [ADDR_W-1:0] emit_ram_addr;
  reg [LR_ME_W-1:0] emit_ram_rdata;
  wire emit_valid;
  wire emit_ready;
  wire [LR_ME_W-1:0] emit_entry;
  wire emit_last;

  wire rp_start;
  wire [1:0] rp_start_region;
  wire [NONU-1:0] rp_start_filter;
  wire rp_busy;
  wire [1:0] rp_region;
  wire [NONU-1:0] rp_filter;
  wire rp_ram_req;
  reg rp_ram_gnt;
  wire [ADDR_W-1:0] rp_ram_addr;
  reg [LR_ME_W-1:0] rp_ram_rdata;
  wire [LR_ME_W-1:0] rp_entry;
  wire rp_last;

  // region RAM ports
  reg [NREGION-1:0] ram_ce;
  reg [NREGION-1:0] ram_we;
  reg [NREGION*ADDR_W-1:0] ram_addr;
  wire [NREGION*LR_ME_W-1:0] ram_rdata;
  integer region, ram_region;

  assign map_fb_active = {1'b1, map_fb_act_q};
  assign map_fb_standby = {1'b1, ~map_fb_act_q};
  assign map_wr_region = (wr_kind == LR_JOB_MAP) ? {1'b0, map_build_q} : map_fb_standby;

  // A map counts only if its end-of-map went out at least two cycles before
  // co, which is before the edge that sampled the cut-off pin.
  assign map_used = map_pend_q && map_sent_late_q;

  // grant each region to the write, then the emitter, then the replay
  always @(*) begin
    emit_ram_gnt = emit_ram_req;
    rp_ram_gnt   = rp_ram_req && !(emit_ram_req && emit_region == rp_region);
    for (ram_region = 0; ram_region < NREGION; ram_region = ram_region + 1) begin
      ram_ce[ram_region] = 1'b0;
      ram_we[ram_region] = 1'b0;
      ram_addr[ram_region*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
      if (wr_en && map_wr_region == ram_region[1:0]) begin
        ram_ce[ram_region] = 1'b1;
        ram_we[ram_region] = 1'b1;
        ram_addr[ram_region*ADDR_W+:ADDR_W] = wr_addr[ADDR_W-1:0];
        if (emit_region == ram_region[1:0]) emit_ram_gnt = 1'b0;
        if (rp_region == ram_region[1:0]) rp_ram_gnt = 1'b0;
      end else if (emit_ram_req && emit_region == ram_region[1:0]) begin
        ram_ce[ram_region] = 1'b1;
        ram_addr[ram_region*ADDR_W+:ADDR_W] = emit_ram_addr;
      end else if (rp_ram_req && rp_region == ram_region[1:0]) begin
        ram_ce[ram_region] = 1'b1;
        ram_addr[ram_region*ADDR_W+:ADDR_W] = rp_ram_addr;
      end
    end
  end

  genvar gregion;
  generate
    for (gregion = 0; gregion < NREGION; gregion = gregion + 1) begin : g_region
      lr_spram #(
          .DEPTH(NGRANT),
          .WIDTH(LR_ME_W)
      ) u_region (
          .clk(clk),
          .ram_ce(ram_ce[gregion]),
          .ram_we(ram_we[gregion]),
          .ram_addr(ram_addr[gregion*ADDR_W+:ADDR_W]),
          .ram_wdata(wr_data),
          .ram_rdata(ram_rdata[gregion*LR_ME_W+:LR_ME_W])
      );
    end
  endgenerate

  // return read data of each reader's ram_region
  always @(*) begin
    emit_ram_rdata = ram_rdata[emit_region*LR_ME_W+:LR_ME_W];
    rp_ram_rdata   = ram_rdata[rp_region*LR_ME_W+:LR_ME_W];
  end

  // start the fallback after a missed cut-off, else a pending map when free
  assign emit_start = map_fb_start_q || (map_pend_q && !map_pend_started_q && !emit_busy && !co);
  assign emit_start_region = map_fb_start_q ? map_fb_active : map_pend_region_q;

  lr_map_reader #(
      .NONU  (NONU),
      .NGRANT(NGRANT)
  ) u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .rd_start(emit_start),
      .rd_start_region(emit_start_region),
      .rd_start_len(map_len_q[emit_start_region]),
      .rd_start_filter(onu_en),
      .rd_stop(co),
      .rd_busy(emit_busy),
      .rd_region(emit_region),
      .rd_filter(emit_filter),
      .ram_req(emit_ram_req),
      .ram_gnt(emit_ram_gnt),
      .ram_addr(emit_ram_addr),
      .ram_rdata(emit_ram_rdata),
      .out_valid(emit_valid),
      .out_ready(emit_ready),
      .out_entry(emit_entry),
      .out_last(emit_last)
  );

  // nothing of a stopped map is offered in the cut-off cycle
  assign gd_valid = emit_valid && !co;
  assign emit_ready = gd_ready && !co;
  assign gd_data = {emit_last, emit_entry[LR_GD_EOM-1:0]};

  // start the replay of the last cut-off, or the one queued behind a replay
  assign rp_start = !rp_busy && (map_rp_wait_q || map_rp_new_q);
  assign rp_start_region = map_rp_wait_q ? map_rp_wait_region_q : map_rp_new_region_q;
  assign rp_start_filter = (!map_rp_wait_q && !map_rp_new_used_q) ? onu_en : emit_filter;

  lr_map_reader #(
      .NONU  (NONU),
      .NGRANT(NGRANT)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .rd_start(rp_start),
      .rd_start_region(rp_start_region),
      .rd_start_len(map_len_q[rp_start_region]),
      .rd_start_filter(rp_start_filter),
      .rd_stop(1'b0),
      .rd_busy(rp_busy),
      .rd_region(rp_region),
      .rd_filter(rp_filter),
      .ram_req(rp_ram_req),
      .ram_gnt(rp_ram_gnt),
      .ram_addr(rp_ram_addr),
      .ram_rdata(rp_ram_rdata),
      .out_valid(rp_valid),
      .out_ready(rp_ready),
      .out_entry(rp_entry),
      .out_last(rp_last)
  );

  assign rp_data = {map_rp_bank_q, rp_last, map_rp_tag_q, rp_entry};
  assign replay_busy = co || map_rp_new_q || map_rp_wait_q || rp_busy;

  // keep the standby region free of new writes while it is read
  assign standby_busy = (emit_busy && emit_region == map_fb_standby) ||
      (rp_busy && rp_region == map_fb_standby) ||
      (map_rp_new_q && map_rp_new_region_q == map_fb_standby) ||
      (map_rp_wait_q && map_rp_wait_region_q == map_fb_standby);

  // banks of the regions that are pending, sent or replayed
  reg [1:0] map_bank_busy_c;
  always @(*) begin
    map_bank_busy_c = 2'b00;
    if (map_pend_q) map_bank_busy_c[map_bank_q[map_pend_region_q]] = 1'b1;
    if (co) map_bank_busy_c[map_bank_q[map_used ? map_pend_region_q : map_fb_active]] = 1'b1;
    if (emit_busy) map_bank_busy_c[map_bank_q[emit_region]] = 1'b1;
    if (map_rp_new_q) map_bank_busy_c[map_bank_q[map_rp_new_region_q]] = 1'b1;
    if (map_rp_wait_q) map_bank_busy_c[map_bank_q[map_rp_wait_region_q]] = 1'b1;
    if (rp_busy) map_bank_busy_c[map_bank_q[rp_region]] = 1'b1;
  end
  assign bank_busy = map_bank_busy_c;

  // region roles, lengths and the pending map
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_fb_act_q <= 1'b0;
      map_build_q  <= 1'b0;
      for (region = 0; region < NREGION; region = region + 1) begin
        map_len_q[region] <= {LR_GCNT_W{1'b0}};
      end
      map_bank_q <= {NREGION{1'b0}};
      map_armed_q <= 1'b0;
      map_pend_q <= 1'b0;
      map_pend_region_q <= 2'd0;
      map_pend_started_q <= 1'b0;
      map_sent_q <= 1'b0;
      map_sent_late_q <= 1'b0;
      map_emit_fb_q <= 1'b0;
    end else begin
      // swap the fallback regions with the configuration banks
      if (flip) begin
        map_fb_act_q <= ~map_fb_act_q;
      end

      // take a finished plan
      if (done && done_kind == LR_JOB_FALLBACK && done_ok) begin
        map_len_q[map_fb_standby] <= done_len;
        map_bank_q[map_fb_standby] <= done_bank;
      end
      if (done && done_kind == LR_JOB_MAP && done_ok && map_armed_q && !co) begin
        map_len_q[{1'b0, map_build_q}] <= done_len;
        map_bank_q[{1'b0, map_build_q}] <= done_bank;
        map_build_q <= ~map_build_q;
        map_pend_q <= 1'b1;
        map_pend_region_q <= {1'b0, map_build_q};
        map_pend_started_q <= 1'b0;
        map_armed_q <= 1'b0;
      end

      // note the emission and its end-of-map
      if (emit_start) begin
        map_emit_fb_q <= map_fb_start_q;
        if (!map_fb_start_q) begin
          map_pend_started_q <= 1'b1;
        end
      end
      if (gd_valid && gd_ready && emit_last && !map_emit_fb_q) begin
        map_sent_q <= 1'b1;
      end
      map_sent_late_q <= map_sent_q;

      // open the frame at FS and close it at the cut-off
      if (fs) begin
        map_armed_q <= 1'b1;
      end
      if (co) begin
        map_armed_q <= 1'b0;
        map_pend_q <= 1'b0;
        map_sent_q <= 1'b0;
        map_sent_late_q <= 1'b0;
      end
    end
  end

  // verdict, fallback and replay requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_co_valid_q <= 1'b0;
      map_co_used_q <= 1'b0;
      map_fb_start_q <= 1'b0;
      map_ev_valid_q <= 1'b0;
      map_ev_late_q <= 1'b0;
      map_ev_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_new_q <= 1'b0;
      map_rp_new_region_q <= 2'd0;
      map_rp_new_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_new_used_q <= 1'b0;
      map_rp_wait_q <= 1'b0;
      map_rp_wait_region_q <= 2'd0;
      map_rp_wait_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_bank_q <= 1'b0;
    end else begin
      map_co_valid_q <= co;
      map_co_used_q  <= co && map_used;
      map_fb_start_q <= co && !map_used;
      map_ev_valid_q <= co && !map_used;
      if (co) begin
        map_ev_late_q <= map_pend_q;
        map_ev_tag_q  <= frame_num[LR_FTAG_W-1:0] + 1'b1;
      end

      // hold the new replay for one cycle so that a fallback replay samples
      // the enables together with the fallback emission
      map_rp_new_q <= co;
      if (co) begin
        map_rp_new_region_q <= map_used ? map_pend_region_q : map_fb_active;
        map_rp_new_tag_q <= frame_num[LR_FTAG_W-1:0] + 1'b1;
        map_rp_new_used_q <= map_used;
      end

      // queue the new replay behind a running one
      if (map_rp_new_q && (rp_busy || map_rp_wait_q)) begin
        map_rp_wait_q <= 1'b1;
        map_rp_wait_region_q <= map_rp_new_region_q;
        map_rp_wait_tag_q <= map_rp_new_tag_q;
      end else if (rp_start && map_rp_wait_q) begin
        map_rp_wait_q <= 1'b0;
      end
      if (rp_start) begin
        map_rp_tag_q <= map_rp_wait_q ? map_rp_wait_tag_q : map_rp_new_tag_q;
        map_rp_bank_q <= map_bank_q[rp_start_region];
      end
    end
  end

  // fields that this port passes over
  wire map_unused = &{1'b0, frame_num[LR_FNUM_W-1:LR_FTAG_W], emit_entry[LR_ME_W-1:LR_GD_EOM], rp_filter};

  assign co_valid = map_co_valid_q;
  assign co_used = map_co_used_q;
  assign ev_valid = map_ev_valid_q;
  assign ev_data = {
    {(LR_EV_W - LR_EV_AUX_LSB - 1) {1'b0}},
    map_ev_late_q,
    {LR_ALLOC_W{1'b0}},
    map_ev_tag_q,
    LR_EV_FALLBACK
  };

endmodule
