// Map region, emission and replay checks
module lr_map_sva #(
    parameter integer NPORT = 4,
    parameter integer GD_W  = 47,
    parameter integer RP_W  = 61,
    parameter integer NRAM  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] co,
    input logic [NPORT-1:0] gd_valid,
    input logic [NPORT-1:0] gd_ready,
    input logic [NPORT*GD_W-1:0] gd_data,
    input logic [NPORT-1:0] emit_req,
    input logic [NPORT-1:0] emit_start,
    input logic [NPORT-1:0] start_slot,
    input logic [NPORT-1:0] emit_busy,
    input logic [2*NPORT-1:0] emit_region,
    input logic [NPORT-1:0] rp_start,
    input logic [NPORT-1:0] rp_busy,
    input logic [2*NPORT-1:0] rp_region,
    input logic [NPORT-1:0] rp_slot,
    input logic [NPORT-1:0] rp_rd_gnt,
    input logic [NRAM-1:0] wr_hit,
    input logic [NRAM-1:0] emit_hit,
    input logic [NRAM-1:0] rp_hit
);

  // one emission start per cycle, for the filter write
  a_start_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(emit_start) <= 1);

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_port
      // note whether the replay of the port has read its region yet
      logic rp_read_q;
      int start_wait_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) rp_read_q <= 1'b0;
        else if (rp_start[gport]) rp_read_q <= 1'b0;
        else if (rp_rd_gnt[gport]) rp_read_q <= 1'b1;
      end
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) start_wait_q <= 0;
        else if (emit_req[gport] && !emit_start[gport]) start_wait_q <= start_wait_q + 1;
        else start_wait_q <= 0;
      end

      // a start waits for the other ports' starts at most once each
      a_start_wait :
      assert property (@(posedge clk) disable iff (!rst_n) start_wait_q < NPORT);
      a_start_grant :
      assert property (@(posedge clk) disable iff (!rst_n) emit_start[gport] |-> emit_req[gport]);

      // no filter write into the slot of a replay that has begun to read
      a_filter_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          emit_start[gport] && rp_busy[gport] && rp_slot[gport] == start_slot[gport] |-> !rp_read_q);

      // one access per region RAM of a port and cycle
      a_ram_one :
      assert property (@(posedge clk) disable iff (!rst_n)
          $countones({|wr_hit[4*gport+:4], |emit_hit[4*gport+:4], |rp_hit[4*gport+:4]}) <= 1);

      // nothing offered in the cut-off cycle
      a_gd_co :
      assert property (@(posedge clk) disable iff (!rst_n) co[gport] |-> !gd_valid[gport]);

      // the cut-off withdraws an end-of-map that the framer has not yet taken
      cp_co_emit_eom :
      cover property (@(posedge clk) disable iff (!rst_n)
          gd_valid[gport] && gd_data[gport*GD_W+GD_W-1] && !gd_ready[gport] ##1 co[gport]);

      // no write into a region in emission or in replay
      a_write_emit :
      assert property (@(posedge clk) disable iff (!rst_n)
          emit_busy[gport] |-> !wr_hit[4*gport+emit_region[2*gport+:2]]);
      a_write_replay :
      assert property (@(posedge clk) disable iff (!rst_n)
          rp_busy[gport] |-> !wr_hit[4*gport+rp_region[2*gport+:2]]);
    end
  endgenerate

endmodule

bind lr_map lr_map_sva #(
    .NPORT(NPORT),
    .GD_W (LR_GD_W),
    .RP_W (LR_RP_W),
    .NRAM (NRAM)
) u_lr_map_sva (
    .clk(clk),
    .rst_n(rst_n),
    .co(co),
    .gd_valid(gd_valid),
    .gd_ready(gd_ready),
    .gd_data(gd_data),
    .emit_req(emit_req),
    .emit_start(emit_start),
    .start_slot(start_slot),
    .emit_busy(emit_busy),
    .emit_region(emit_region),
    .rp_start(rp_start),
    .rp_busy(rp_busy),
    .rp_region(rp_region),
    .rp_slot(rp_slot),
    .rp_rd_gnt(rp_rd_gnt),
    .wr_hit(wr_hit),
    .emit_hit(emit_hit),
    .rp_hit(rp_hit)
);

// Cut-off verdict and emission checks of one port
module lr_map_port_sva (
    input logic clk,
    input logic rst_n,
    input logic co,
    input logic emit_start,
    input logic emit_busy,
    input logic emit_eom,
    input logic co_valid,
    input logic fb_pending,
    input logic built_waiting
);

  // track one emission from its start to its end-of-map or cut-off
  logic emitting_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) emitting_q <= 1'b0;
    else if (co) emitting_q <= 1'b0;
    else if (emit_start) emitting_q <= 1'b1;
    else if (emit_eom) emitting_q <= 1'b0;
  end

  // one end-of-map per emitted map and nothing outside an emission
  a_emit_start :
  assert property (@(posedge clk) disable iff (!rst_n) emit_start |-> !emitting_q && !emit_busy);
  a_emit_inside :
  assert property (@(posedge clk) disable iff (!rst_n) emit_eom |-> emitting_q);
  a_emit_end :
  assert property (@(posedge clk) disable iff (!rst_n) emit_eom |=> !emitting_q);

  // the fallback start is never still waiting at the next cut-off
  a_fb_start_co :
  assert property (@(posedge clk) disable iff (!rst_n) co |-> !fb_pending);

  // one verdict per cut-off
  a_co_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) co |=> co_valid);
  a_co_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) co_valid |-> $past(co));

  // cover points of the test plan
  cp_co_emit :
  cover property (@(posedge clk) disable iff (!rst_n) co && emitting_q);
  cp_wait_emission :
  cover property (@(posedge clk) disable iff (!rst_n) co && built_waiting);

endmodule

bind lr_map_port lr_map_port_sva u_lr_map_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .co(co),
    .emit_start(emit_start),
    .emit_busy(emit_busy),
    .emit_eom(emit_eom),
    .co_valid(co_valid),
    .fb_pending(map_fb_start_q),
    .built_waiting(map_pend_q && !map_pend_started_q && emit_busy)
);

// Shared reader checks
module lr_map_pipe_sva #(
    parameter integer NPORT = 4,
    parameter integer ME_W  = 55
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] stop,
    input logic [NPORT-1:0] start,
    input logic [NPORT-1:0] busy,
    input logic [NPORT-1:0] out_valid,
    input logic [NPORT-1:0] out_ready,
    input logic [NPORT*ME_W-1:0] out_entry,
    input logic [NPORT-1:0] out_last,
    input logic [NPORT-1:0] hold_valid,
    input logic s1_valid,
    input logic [NPORT-1:0] s1_onehot,
    input logic [NPORT-1:0] rd_gnt,
    input logic s1_push,
    input logic s1_drop,
    input logic [NPORT-1:0] kept,
    input logic [NPORT-1:0] close
);

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_port
      // note whether the region of the port had an entry to read
      logic read_any_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) read_any_q <= 1'b0;
        else if (start[gport]) read_any_q <= 1'b0;
        else if (s1_valid && s1_onehot[gport]) read_any_q <= 1'b1;
      end

      // a record holds until accepted, unless the port is stopped
      a_out_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[gport] && !out_ready[gport] && !stop[gport] |=> out_valid[gport] &&
          $stable(out_entry[gport*ME_W+:ME_W]) && $stable(out_last[gport]));
      a_out_busy :
      assert property (@(posedge clk) disable iff (!rst_n) out_valid[gport] |-> busy[gport]);

      // a kept entry lands only where there is room, and a dropped one is
      // read only while the output is refused
      a_push_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          s1_push && s1_onehot[gport] && hold_valid[gport] |-> !out_valid[gport] || out_ready[gport]);
      a_drop_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          s1_drop && s1_onehot[gport] |-> hold_valid[gport] && out_valid[gport] && !out_ready[gport]);
      a_read_busy :
      assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[gport] |-> busy[gport] && !stop[gport]);

      // the last record leaves nothing behind
      a_last_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[gport] && out_last[gport] |-> !hold_valid[gport]);

      // every entry of a non-empty region is filtered
      cp_onu_filter_empty :
      cover property (@(posedge clk) disable iff (!rst_n)
          close[gport] && !kept[gport] && read_any_q);
    end
  endgenerate

endmodule

bind lr_map_pipe lr_map_pipe_sva #(
    .NPORT(NPORT),
    .ME_W (ENTRY_W)
) u_lr_map_pipe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .stop(stop),
    .start(start),
    .busy(pipe_busy_q),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_entry(out_entry),
    .out_last(out_last),
    .hold_valid(pipe_hold_valid_q),
    .s1_valid(pipe_s1_valid_q),
    .s1_onehot({{(NPORT - 1) {1'b0}}, pipe_s1_valid_q} << pipe_s1_port_q),
    .s1_push(s1_push),
    .s1_drop(s1_drop),
    .rd_gnt(rd_gnt),
    .kept(pipe_kept_q),
    .close(close)
);
