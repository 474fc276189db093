// Burst planner checks
module lr_bpl_sva #(
    parameter integer NPORT = 4,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256,
    parameter integer GL_DEPTH = 1024,
    parameter integer LINK_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] co,
    input logic asg_plan_start,
    input logic [1:0] asg_plan_port,
    input logic asg_plan_kind,
    input logic asg_gr_valid,
    input logic [56:0] asg_gr_data,
    input logic asg_plan_end,
    input logic bpl_busy,
    input logic bpl_wr_en,
    input logic [8:0] bpl_wr_addr,
    input logic [54:0] bpl_wr_data,
    input logic bpl_done,
    input logic bpl_done_kind,
    input logic [9:0] bpl_done_len,
    input logic bpl_done_ok,
    input logic [1:0] plan_state,
    input logic [1:0] plan_port,
    input logic plan_kind,
    input logic skip,
    input logic ram_write,
    input logic ram_read,
    input logic [LINK_W:0] free_entries,
    input logic write_first,
    input logic [9:0] write_overhead,
    input logic [3:0] walk_state,
    input logic [9:0] walk_count,
    input logic move_past,
    input logic place_whole,
    input logic [16:0] room,
    input logic [2:0] layout_state,
    input logic [16:0] layout_end,
    input logic [16:0] layout_eighth_start,
    input logic [85:0] plan_windows,
    input logic window_overlap,
    input logic window_fit
);

  localparam integer FRAME_WORDS = 38880;
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_INGEST = 2'd1;
  localparam [3:0] W_REC = 4'd4;
  localparam [3:0] W_OPEN = 4'd5;
  localparam [3:0] W_PLACE = 4'd6;
  localparam [3:0] W_XDONE = 4'd10;
  localparam [2:0] L_CLUSTER = 3'd1;

  // plan windows, valid ones packed to the front
  logic [1:0] win_valid;
  logic [33:0] win_start;
  logic [33:0] win_end;
  always_comb begin
    int slot;
    win_valid = 2'b00;
    win_start = '0;
    win_end = '0;
    slot = 0;
    for (int w = 0; w < 2; w++) begin
      if (plan_windows[w*43]) begin
        win_valid[slot] = 1'b1;
        win_start[slot*17+:17] = {1'b0, plan_windows[w*43+11+:16]};
        win_end[slot*17+:17] = {1'b0, plan_windows[w*43+11+:16]} + {1'b0, plan_windows[w*43+27+:16]};
        slot++;
      end
    end
  end

  // descriptor fields
  logic [15:0] write_start;
  logic [15:0] write_size;
  logic write_window;
  assign write_start  = bpl_wr_data[25:10];
  assign write_size   = bpl_wr_data[41:26];
  assign write_window = bpl_wr_data[54];

  // cut-off of the plan's port
  logic co_plan;
  assign co_plan = co[plan_port];

  // input protocol
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) asg_plan_start |-> !bpl_busy)
  else $error("asg_plan_start while bpl_busy");
  a_record_in_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
    asg_gr_valid |-> (plan_state == T_INGEST) || skip || asg_plan_start)
  else $error("grant record outside a plan");
  a_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) asg_gr_valid |-> !asg_gr_data[56])
  else $error("window grant record, not planned in this release");
  a_anchor_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
    asg_gr_valid && asg_gr_data[53:52] == 2'd0 |-> asg_gr_data[51:36] == 16'd0)
  else $error("anchored words without a spread");

  // The windows of a plan must be inside the frame, at least one word long,
  // in ascending start order and apart, as lr_qwn accepts them.
  logic windows_ok;
  always_comb begin
    windows_ok = 1'b1;
    for (int w = 0; w < 2; w++) begin
      if (win_valid[w] && (win_end[w*17+:17] <= win_start[w*17+:17] || win_end[w*17+:17] > FRAME_WORDS))
        windows_ok = 1'b0;
    end
    if (win_valid[1] && (!win_valid[0] || win_start[17+:17] < win_end[0+:17])) windows_ok = 1'b0;
  end
  a_window_rules :
  assert property (@(posedge clk) disable iff (!rst_n) plan_state != T_IDLE |-> windows_ok)
  else $error("quiet windows out of order, overlapping or outside the frame");

  // plan end
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bpl_done |=> !bpl_done)
  else $error("bpl_done longer than one cycle");
  a_busy_falls :
  assert property (@(posedge clk) disable iff (!rst_n) bpl_busy ##1 !bpl_busy |-> $past(bpl_done))
  else $error("bpl_busy fell without bpl_done");
  a_abort_length :
  assert property (@(posedge clk) disable iff (!rst_n) bpl_done && !bpl_done_ok |-> bpl_done_len == 0)
  else $error("aborted plan with a length");
  a_fallback_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) bpl_done && bpl_done_kind |-> bpl_done_ok)
  else $error("fallback-kind plan aborted");
  a_abort_at_co :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_state != T_IDLE && plan_kind == 1'b0 && co_plan |=> bpl_done && !bpl_done_ok)
  else $error("map-kind plan not aborted at co");
  a_no_write_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) bpl_wr_en |-> plan_state != T_IDLE)
  else $error("descriptor write outside a plan");

  // limits, asserted rather than trimmed
  a_grant_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(walk_count) <= NGRANT && 32'(bpl_done_len) <= NGRANT)
  else $error("more than %0d descriptors", NGRANT);
  a_list_space :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_entries) <= GL_DEPTH)
  else $error("grant list overflow");
  a_list_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ram_read))
  else $error("grant list written and read in one cycle");
  a_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpl_wr_en |-> 32'(write_start) + 32'(write_size) <= FRAME_WORDS && write_size != 0)
  else $error("descriptor at %0d size %0d crosses the frame end", write_start, write_size);
  a_overhead_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpl_wr_en && write_first |-> write_start >= 16'(write_overhead))
  else $error("burst overhead before word 0");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bpl_busy, bpl_wr_en, bpl_done}))
  else $error("planner control unknown");

  // windows of the whole map, checked at the end of the plan
  logic [15:0] map_start[NGRANT];
  logic [15:0] map_size[NGRANT];
  logic map_first[NGRANT];
  logic [9:0] map_overhead[NGRANT];
  logic map_checked;
  logic map_order_ok;
  logic map_window_ok;
  integer map_bursts;
  integer map_failed_index;
  integer window_writes;
  logic map_windows_planned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_writes <= 0;
    end else if (asg_plan_start && !bpl_busy) begin
      window_writes <= 0;
    end else if (bpl_wr_en && write_window) begin
      window_writes <= window_writes + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (bpl_wr_en) begin
      map_start[bpl_wr_addr] <= write_start;
      map_size[bpl_wr_addr] <= write_size;
      map_first[bpl_wr_addr] <= write_first;
      map_overhead[bpl_wr_addr] <= write_overhead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_checked <= 1'b0;
      map_order_ok <= 1'b1;
      map_window_ok <= 1'b1;
      map_bursts <= 0;
      map_failed_index <= -1;
    end else begin
      map_checked <= 1'b0;
      if (bpl_done && bpl_done_ok) begin
        automatic integer prev_end = 0;
        automatic integer bursts = 0;
        automatic logic   order_ok = 1'b1;
        automatic logic   window_ok = 1'b1;
        automatic integer failed = -1;
        for (int i = 0; i < NGRANT; i++) begin
          if (i < bpl_done_len) begin
            if (i > 0 && map_start[i] <= map_start[i-1]) begin
              order_ok = 1'b0;
              if (failed < 0) failed = i;
            end
            if (map_first[i]) begin
              bursts++;
              if (32'(map_start[i]) < prev_end + 32'(map_overhead[i])) begin
                window_ok = 1'b0;
                if (failed < 0) failed = i;
              end
            end else if (i == 0 || 32'(map_start[i]) != prev_end) begin
              window_ok = 1'b0;
              if (failed < 0) failed = i;
            end
            prev_end = 32'(map_start[i]) + 32'(map_size[i]);
          end
        end
        map_checked <= 1'b1;
        map_windows_planned <= window_writes == 32'(win_valid[0]) + 32'(win_valid[1]);
        map_order_ok <= order_ok;
        map_window_ok <= window_ok;
        map_bursts <= bursts;
        map_failed_index <= failed;
      end
    end
  end

  a_map_order :
  assert property (@(posedge clk) disable iff (!rst_n) map_checked |-> map_order_ok)
  else $error("start words not strictly increasing at entry %0d", map_failed_index);
  a_map_windows :
  assert property (@(posedge clk) disable iff (!rst_n) map_checked |-> map_window_ok)
  else $error("burst windows overlap at entry %0d", map_failed_index);
  a_window_grants :
  assert property (@(posedge clk) disable iff (!rst_n) map_checked |-> map_windows_planned)
  else $error("a quiet window without its grant");
  a_burst_limit :
  assert property (@(posedge clk) disable iff (!rst_n) map_checked |-> map_bursts <= NBURST)
  else $error("%0d burst windows, more than %0d", map_bursts, NBURST);

  // cover points, counted and reported at the end of the run
  integer n_split = 0;
  integer n_split_at_edge = 0;
  integer n_move_past = 0;
  integer n_collision = 0;
  integer n_abort = 0;
  integer n_empty = 0;
  integer n_full_grants = 0;
  integer n_full_bursts = 0;
  integer n_fetch_race = 0;

  // The walk passes an obstacle three cycles after the previous one, the
  // soonest it can, and uses the entry fetched from the obstacle macro.
  logic [2:0] obstacle_history;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) obstacle_history <= 3'b000;
    else obstacle_history <= {obstacle_history[1:0], walk_state == W_XDONE};
  end
  wire fetch_race = walk_state == W_XDONE && obstacle_history == 3'b100;

  c_split :
  cover property (@(posedge clk) walk_state == W_PLACE && !place_whole && room != 0);
  c_split_at_edge :
  cover property (@(posedge clk) walk_state == W_PLACE && !place_whole && room == 0);
  c_move_past :
  cover property (@(posedge clk) (walk_state == W_REC || walk_state == W_OPEN) && move_past && room != 0);
  c_cluster_collision :
  cover property (@(posedge clk) layout_state == L_CLUSTER && layout_end > layout_eighth_start);
  c_abort :
  cover property (@(posedge clk) bpl_done && !bpl_done_ok);
  c_empty :
  cover property (@(posedge clk) bpl_done && bpl_done_ok && bpl_done_len == 0);
  c_full_grants :
  cover property (@(posedge clk) bpl_done && 32'(bpl_done_len) == NGRANT);
  c_full_bursts :
  cover property (@(posedge clk) map_checked && map_bursts == NBURST);
  c_fetch_race :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_race);

  // cover points of the test plan
  localparam [2:0] L_WINDOW = 3'd3;
  cp_co_plan :
  cover property (@(posedge clk) disable iff (!rst_n) bpl_done && !bpl_done_ok && bpl_done_kind == 1'b0);
  cp_split_burst :
  cover property (@(posedge clk) disable iff (!rst_n) walk_state == W_PLACE && !place_whole && room != 0);
  cp_move_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      (walk_state == W_REC || walk_state == W_OPEN) && move_past && room != 0);
  cp_cluster_chain :
  cover property (@(posedge clk) disable iff (!rst_n) layout_state == L_CLUSTER && layout_end > layout_eighth_start);
  cp_window_before :
  cover property (@(posedge clk) disable iff (!rst_n) layout_state == L_WINDOW && window_overlap && window_fit);
  cp_window_after :
  cover property (@(posedge clk) disable iff (!rst_n) layout_state == L_WINDOW && window_overlap && !window_fit);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (walk_state == W_PLACE && !place_whole && room != 0) n_split <= n_split + 1;
      if (walk_state == W_PLACE && !place_whole && room == 0)
        n_split_at_edge <= n_split_at_edge + 1;
      if ((walk_state == W_REC || walk_state == W_OPEN) && move_past && room != 0)
        n_move_past <= n_move_past + 1;
      if (layout_state == L_CLUSTER && layout_end > layout_eighth_start)
        n_collision <= n_collision + 1;
      if (bpl_done && !bpl_done_ok) n_abort <= n_abort + 1;
      if (bpl_done && bpl_done_ok && bpl_done_len == 0) n_empty <= n_empty + 1;
      if (bpl_done && 32'(bpl_done_len) == NGRANT) n_full_grants <= n_full_grants + 1;
      if (map_checked && map_bursts == NBURST) n_full_bursts <= n_full_bursts + 1;
      if (fetch_race) n_fetch_race <= n_fetch_race + 1;
    end
  end

  final begin
    $display(
        "lr_bpl_sva cover: split %0d, split at obstacle start %0d, move past %0d, collision %0d, abort %0d, empty %0d, %0d grants %0d, %0d bursts %0d, obstacle three cycles after the last %0d",
        n_split, n_split_at_edge, n_move_past, n_collision, n_abort, n_empty, NGRANT, n_full_grants,
        NBURST, n_full_bursts, n_fetch_race);
  end

endmodule

bind lr_bpl lr_bpl_sva #(
    .NPORT(NPORT),
    .NGRANT(NGRANT),
    .NBURST(NBURST),
    .GL_DEPTH(GL_DEPTH),
    .LINK_W(LINK_W)
) u_bpl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .co(co),
    .asg_plan_start(asg_plan_start),
    .asg_plan_port(asg_plan_port),
    .asg_plan_kind(asg_plan_kind),
    .asg_gr_valid(asg_gr_valid),
    .asg_gr_data(asg_gr_data),
    .asg_plan_end(asg_plan_end),
    .bpl_busy(bpl_busy),
    .bpl_wr_en(bpl_wr_en),
    .bpl_wr_addr(bpl_wr_addr),
    .bpl_wr_data(bpl_wr_data),
    .bpl_done(bpl_done),
    .bpl_done_kind(bpl_done_kind),
    .bpl_done_len(bpl_done_len),
    .bpl_done_ok(bpl_done_ok),
    .plan_state(st_q),
    .plan_port(plan_port_q),
    .plan_kind(plan_kind_q),
    .skip(skip_q),
    .ram_write(ing_ram_we),
    .ram_read(walk_ram_rd),
    .free_entries(ing_free),
    .write_first(walk_wr_first),
    .write_overhead(walk_wr_oh),
    .walk_state(u_walk.st_q),
    .walk_count(u_walk.count_q),
    .move_past(u_walk.move_past),
    .place_whole(u_walk.place_whole),
    .room(u_walk.avail_q),
    .layout_state(u_layout.st_q),
    .layout_end(u_layout.prev_end_q),
    .layout_eighth_start(u_layout.eighth_start[u_layout.eighth_q]),
    .plan_windows(plan_win_q),
    .window_overlap(u_layout.overlap),
    .window_fit(u_layout.fit)
);
