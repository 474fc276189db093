// Map region roles, cut-off and replay requests of one port
module lr_map_port (
    clk,
    rst_n,
    fs,
    co,
    done,
    done_kind,
    done_len,
    done_ok,
    done_bank,
    flip,
    frame_num,
    build_region,
    standby_region,
    emit_req,
    emit_start,
    emit_start_region,
    emit_start_len,
    emit_busy,
    emit_region,
    emit_eom,
    emit_slot,
    start_slot,
    rp_start,
    rp_start_region,
    rp_start_len,
    rp_busy,
    rp_region,
    rp_tag,
    rp_bank,
    rp_slot,
    replay_busy,
    co_valid,
    co_used,
    ev_valid,
    ev_data,
    standby_busy,
    bank_busy
);

  `include "lr_defs.vh"

  localparam integer NREGION = 4;

  integer region;

  input wire clk;
  input wire rst_n;
  input wire fs;
  input wire co;

  // registered plan ends of this port
  input wire done;
  input wire done_kind;
  input wire [LR_GCNT_W-1:0] done_len;
  input wire done_ok;
  input wire done_bank;

  // configuration
  input wire flip;
  input wire [LR_FNUM_W-1:0] frame_num;

  // regions that the planner writes
  output wire [1:0] build_region;
  output wire [1:0] standby_region;

  // emission
  output wire emit_req;
  input wire emit_start;
  output wire [1:0] emit_start_region;
  output wire [LR_GCNT_W-1:0] emit_start_len;
  input wire emit_busy;
  input wire [1:0] emit_region;
  input wire emit_eom;
  output wire emit_slot;
  output wire start_slot;

  // replay
  output wire rp_start;
  output wire [1:0] rp_start_region;
  output wire [LR_GCNT_W-1:0] rp_start_len;
  input wire rp_busy;
  input wire [1:0] rp_region;
  output wire [LR_FTAG_W-1:0] rp_tag;
  output wire rp_bank;
  output wire rp_slot;
  output wire replay_busy;

  // verdict, events and region use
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
  reg [1:0] map_fb_region_q;
  reg map_ev_valid_q;
  reg map_ev_late_q;
  reg [LR_FTAG_W-1:0] map_ev_tag_q;

  // emission and its filter slot
  reg map_emit_fb_q;
  reg map_slot_q;

  // replay request of the last cut-off and one queued behind it
  reg map_rp_new_q;
  reg [1:0] map_rp_new_region_q;
  reg [LR_FTAG_W-1:0] map_rp_new_tag_q;
  reg map_rp_wait_q;
  reg [1:0] map_rp_wait_region_q;
  reg [LR_FTAG_W-1:0] map_rp_wait_tag_q;
  reg [LR_FTAG_W-1:0] map_rp_tag_q;
  reg map_rp_bank_q;
  reg map_rp_slot_q;
  reg map_rp_new_slot_q;
  reg map_rp_wait_slot_q;

  wire [1:0] map_fb_active;
  wire [1:0] map_fb_standby;
  wire map_used;

  assign map_fb_active = {1'b1, map_fb_act_q};
  assign map_fb_standby = {1'b1, ~map_fb_act_q};
  assign build_region = {1'b0, map_build_q};
  assign standby_region = map_fb_standby;

  // A map counts only if its end-of-map went out at least two cycles before
  // co, which is before the edge that sampled the cut-off pin.
  assign map_used = map_pend_q && map_sent_late_q;

  // Ask to start the fallback after a missed cut-off, else a pending map
  // when free. The start waits for the shared filter write, so the fallback
  // region is the one taken at the cut-off.
  assign emit_req = map_fb_start_q || (map_pend_q && !map_pend_started_q && !emit_busy && !co);
  assign emit_start_region = map_fb_start_q ? map_fb_region_q : map_pend_region_q;
  assign emit_start_len = map_len_q[emit_start_region];

  // Each emission takes the other filter slot of the port. A replay reads
  // the slot of the emission that sent its map, the next one for a fallback.
  assign emit_slot = map_slot_q;
  assign start_slot = ~map_slot_q;

  // start the replay of the last cut-off, or the one queued behind a replay
  assign rp_start = !rp_busy && (map_rp_wait_q || map_rp_new_q);
  assign rp_start_region = map_rp_wait_q ? map_rp_wait_region_q : map_rp_new_region_q;
  assign rp_start_len = map_len_q[rp_start_region];
  assign rp_tag = map_rp_tag_q;
  assign rp_bank = map_rp_bank_q;
  assign rp_slot = map_rp_slot_q;

  assign replay_busy = co || map_rp_new_q || map_rp_wait_q || rp_busy;

  // keep the standby region free of new writes while it is read
  assign standby_busy = (emit_busy && emit_region == map_fb_standby) ||
      (map_fb_start_q && map_fb_region_q == map_fb_standby) ||
      (rp_busy && rp_region == map_fb_standby) ||
      (map_rp_new_q && map_rp_new_region_q == map_fb_standby) ||
      (map_rp_wait_q && map_rp_wait_region_q == map_fb_standby);

  // banks of the regions that are pending, sent or replayed
  reg [1:0] map_bank_busy_c;
  always @(*) begin
    map_bank_busy_c = 2'b00;
    if (map_pend_q) map_bank_busy_c[map_bank_q[map_pend_region_q]] = 1'b1;
    if (co) map_bank_busy_c[map_bank_q[map_used?map_pend_region_q : map_fb_active]] = 1'b1;
    if (map_fb_start_q) map_bank_busy_c[map_bank_q[map_fb_region_q]] = 1'b1;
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
      map_slot_q <= 1'b0;
    end else begin
      // swap the fallback regions with the configuration banks
      if (flip) begin
        map_fb_act_q <= ~map_fb_act_q;
      end

      // take a finished plan
      if (done && done_kind == LR_JOB_FALLBACK && done_ok) begin
        map_len_q[map_fb_standby]  <= done_len;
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
        map_slot_q <= ~map_slot_q;
        if (!map_fb_start_q) begin
          map_pend_started_q <= 1'b1;
        end
      end
      if (emit_eom && !map_emit_fb_q) begin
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
      map_fb_region_q <= 2'd0;
      map_ev_valid_q <= 1'b0;
      map_ev_late_q <= 1'b0;
      map_ev_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_new_q <= 1'b0;
      map_rp_new_region_q <= 2'd0;
      map_rp_new_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_wait_q <= 1'b0;
      map_rp_wait_region_q <= 2'd0;
      map_rp_wait_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_tag_q <= {LR_FTAG_W{1'b0}};
      map_rp_bank_q <= 1'b0;
      map_rp_slot_q <= 1'b0;
      map_rp_new_slot_q <= 1'b0;
      map_rp_wait_slot_q <= 1'b0;
    end else begin
      map_co_valid_q <= co;
      map_co_used_q  <= co && map_used;
      if (co && !map_used) begin
        map_fb_start_q  <= 1'b1;
        map_fb_region_q <= map_fb_active;
      end else if (emit_start) begin
        map_fb_start_q <= 1'b0;
      end
      map_ev_valid_q <= co && !map_used;
      if (co) begin
        map_ev_late_q <= map_pend_q;
        map_ev_tag_q  <= frame_num[LR_FTAG_W-1:0] + 1'b1;
      end

      // take the new replay with the slot of the emission that sent its map
      map_rp_new_q <= co;
      if (co) begin
        map_rp_new_region_q <= map_used ? map_pend_region_q : map_fb_active;
        map_rp_new_tag_q <= frame_num[LR_FTAG_W-1:0] + 1'b1;
        map_rp_new_slot_q <= map_used ? map_slot_q : ~map_slot_q;
      end

      // queue the new replay behind a running one
      if (map_rp_new_q && (rp_busy || map_rp_wait_q)) begin
        map_rp_wait_q <= 1'b1;
        map_rp_wait_region_q <= map_rp_new_region_q;
        map_rp_wait_tag_q <= map_rp_new_tag_q;
        map_rp_wait_slot_q <= map_rp_new_slot_q;
      end else if (rp_start && map_rp_wait_q) begin
        map_rp_wait_q <= 1'b0;
      end
      if (rp_start) begin
        map_rp_tag_q  <= map_rp_wait_q ? map_rp_wait_tag_q : map_rp_new_tag_q;
        map_rp_bank_q <= map_bank_q[rp_start_region];
        map_rp_slot_q <= map_rp_wait_q ? map_rp_wait_slot_q : map_rp_new_slot_q;
      end
    end
  end

  // fields that this port passes over
  wire map_unused = &{1'b0, frame_num[LR_FNUM_W-1:LR_FTAG_W]};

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
