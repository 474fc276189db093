// Monitoring checks

// SRAM FIFO with a registered head, used by lr_mon and lr_tln
module lr_mon_fifo_sva #(
    parameter int DEPTH = 1024,
    parameter int CNT_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_pop,
    input logic head_valid_q,
    input logic rd_pending_q,
    input logic [CNT_W-1:0] ram_count_q
);

  // no overflow, no pop of an empty head, one read in flight
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> int'(ram_count_q) < DEPTH);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ram_count_q) <= DEPTH);
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> head_valid_q);
  a_read_lands_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pending_q |-> !head_valid_q || fifo_pop);

endmodule

bind lr_mon_fifo lr_mon_fifo_sva #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_lr_mon_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_pop(fifo_pop),
    .head_valid_q(head_valid_q),
    .rd_pending_q(rd_pending_q),
    .ram_count_q(ram_count_q)
);

// Matcher of one port
module lr_mon_match_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state_q,
    input logic [1:0] return_q,
    input logic [2:0] marks_pending_q,
    input logic fs_mark,
    input logic rp_ready,
    input logic burst_ready,
    input logic miss_req,
    input logic miss_done,
    input logic ev_valid,
    input logic [31:0] ev_data,
    input logic alarm_ev_valid,
    input logic [31:0] alarm_ev_data
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_REC = 2'd1;
  localparam logic [1:0] ST_MISS = 2'd3;

  // records wait for the matcher and for every pending mark
  a_burst_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_ready |-> state_q == ST_IDLE && marks_pending_q == 3'd0);

  // the replay waits while a record walks the queue
  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_REC || (state_q == ST_MISS && return_q == ST_REC)) |-> !rp_ready);

  // marks are never lost
  a_marks_room :
  assert property (@(posedge clk) disable iff (!rst_n) fs_mark |-> marks_pending_q != 3'd7);

  // a miss update is requested until it is done, and done only when asked
  a_miss_hold :
  assert property (@(posedge clk) disable iff (!rst_n) miss_req && !miss_done |=> miss_req);
  a_miss_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) miss_done |-> miss_req);

  // event codes of the two channels
  a_ev_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> ev_data[3:0] inside {4'd6, 4'd7, 4'd8});
  a_alarm_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_ev_valid |-> alarm_ev_data[3:0] == 4'd9);

  c_replay_held :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_REC && !rp_ready);
  c_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) alarm_ev_valid);

  // cover points of the test plan
  cp_burst_missing :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && ev_data[3:0] == 4'd6);
  cp_burst_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && ev_data[3:0] == 4'd8);
  cp_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) alarm_ev_valid);

endmodule

bind lr_mon_match lr_mon_match_sva u_lr_mon_match_sva (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .return_q(return_q),
    .marks_pending_q(marks_pending_q),
    .fs_mark(fs_mark),
    .rp_ready(rp_ready),
    .burst_ready(burst_ready),
    .miss_req(miss_req),
    .miss_done(miss_done),
    .ev_valid(ev_valid),
    .ev_data(ev_data),
    .alarm_ev_valid(alarm_ev_valid),
    .alarm_ev_data(alarm_ev_data)
);

// Counter update pipeline
module lr_mon_count_sva #(
    parameter int NPORT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic init_wr,
    input logic rd_start,
    input logic rd_wait_q,
    input logic rd_ack,
    input logic [2*NPORT-1:0] issue,
    input logic [1:0] wb_valid_q,
    input logic [1:0] rd_take,
    input logic [NPORT-1:0] rp_ready,
    input logic [NPORT-1:0] used_ready
);

  // nothing is taken while the slices are cleared
  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_wr |-> rp_ready == '0 && used_ready == '0 && !rd_ack);
  a_run_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run_en |-> rp_ready == '0 && used_ready == '0);

  // one counter read at a time, each acknowledged once
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> !rd_wait_q);
  a_read_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rd_wait_q |-> !rd_ack);

  // one update per kind and cycle, never with a counter read of that kind
  a_one_granted :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue[NPORT-1:0]) && !(rd_take[0] && |issue[NPORT-1:0]));
  a_one_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(issue[2*NPORT-1:NPORT]) && !(rd_take[1] && |issue[2*NPORT-1:NPORT]));
  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) (|issue[NPORT-1:0]) |=> wb_valid_q[0]);

endmodule

bind lr_mon_count lr_mon_count_sva #(
    .NPORT(NPORT)
) u_lr_mon_count_sva (
    .clk(clk),
    .rst_n(rst_n),
    .run_en(run_en),
    .init_wr(init_wr),
    .rd_start(rd_start),
    .rd_wait_q(rd_wait_q),
    .rd_ack(rd_ack),
    .issue(issue),
    .wb_valid_q(wb_valid_q),
    .rd_take(rd_take),
    .rp_ready(rp_ready),
    .used_ready(used_ready)
);

// Shared miss table and the counter window
module lr_mon_top_sva #(
    parameter int NPORT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic [NPORT-1:0] miss_gnt,
    input logic miss_busy_q,
    input logic ur_req,
    input logic [1:0] ur_state_q,
    input logic mon_ur_done,
    input logic [NPORT-1:0] mon_rp_ready,
    input logic [NPORT-1:0] mon_used_ready,
    input logic [NPORT-1:0] mon_burst_ready
);

  // one port at a time in the miss table, never during its write-back
  a_miss_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(miss_gnt));
  a_miss_busy :
  assert property (@(posedge clk) disable iff (!rst_n) miss_busy_q |-> miss_gnt == '0);

  // one counter access at a time, one done for each
  a_ur_one :
  assert property (@(posedge clk) disable iff (!rst_n) ur_req |-> ur_state_q == 2'd0);
  a_ur_done :
  assert property (@(posedge clk) disable iff (!rst_n) mon_ur_done |=> !mon_ur_done);

  // no transfer is taken during the clearing sweep
  a_sweep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run_en |-> mon_rp_ready == '0 && mon_used_ready == '0 && mon_burst_ready == '0);

endmodule

bind lr_mon lr_mon_top_sva #(
    .NPORT(NPORT)
) u_lr_mon_top_sva (
    .clk(clk),
    .rst_n(rst_n),
    .run_en(run_en),
    .miss_gnt(miss_gnt),
    .miss_busy_q(miss_busy_q),
    .ur_req(ur_req),
    .ur_state_q(ur_state_q),
    .mon_ur_done(mon_ur_done),
    .mon_rp_ready(mon_rp_ready),
    .mon_used_ready(mon_used_ready),
    .mon_burst_ready(mon_burst_ready)
);
