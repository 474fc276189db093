// Monitoring checks

// Expected-burst queues of every port
module lr_mon_fifo_sva #(
    parameter int NPORT = 4,
    parameter int DEPTH = 1024,
    parameter int CNT_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic [1:0] fifo_push_port,
    input logic fifo_read,
    input logic [1:0] fifo_read_port,
    input logic fifo_pop,
    input logic [NPORT*CNT_W-1:0] fifo_count
);

  // no push into a full region, no pop of an empty one
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> int'(fifo_count[fifo_push_port*CNT_W+:CNT_W]) < DEPTH);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop |-> fifo_count[fifo_read_port*CNT_W+:CNT_W] != '0);
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_read |-> fifo_count[fifo_read_port*CNT_W+:CNT_W] != '0);
  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fifo_push || int'(fifo_push_port) < NPORT) && (!fifo_read || int'(fifo_read_port) < NPORT));

endmodule

bind lr_mon_fifo lr_mon_fifo_sva #(
    .NPORT(NPORT),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_lr_mon_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_push_port(fifo_push_port),
    .fifo_read(fifo_read),
    .fifo_read_port(fifo_read_port),
    .fifo_pop(fifo_pop),
    .fifo_count(fifo_count)
);

// Shared matcher
module lr_mon_match_sva #(
    parameter int NPORT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state_q,
    input logic op_rec_q,
    input logic [1:0] op_port_q,
    input logic [NPORT-1:0] rec_valid_q,
    input logic [NPORT*3-1:0] marks_pending,
    input logic [NPORT-1:0] fs_mark,
    input logic [NPORT-1:0] rp_ready,
    input logic [NPORT-1:0] burst_ready,
    input logic [NPORT-1:0] push_valid_q,
    input logic [NPORT-1:0] push_gnt,
    input logic [NPORT-1:0] match_gnt,
    input logic pop,
    input logic ev_valid,
    input logic [31:0] ev_data,
    input logic alarm_ev_valid,
    input logic [31:0] alarm_ev_data
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_CMP = 2'd2;

  // one operation at a time, started only when idle
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_gnt));
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (|match_gnt) |-> state_q == ST_IDLE);
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push_gnt) && (push_gnt & ~push_valid_q) == '0);

  // a port waits for its own push before it is served
  a_push_first :
  assert property (@(posedge clk) disable iff (!rst_n) (match_gnt & push_valid_q) == '0);

  // a head leaves the queue only after its compare
  a_pop_cmp :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> state_q == ST_CMP);

  // event codes of the two channels
  a_ev_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> ev_data[3:0] inside {4'd6, 4'd7, 4'd8});
  a_alarm_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_ev_valid |-> alarm_ev_data[3:0] == 4'd9);

  generate
    for (genvar p = 0; p < NPORT; p++) begin : g_port
      // records wait for every pending mark and for the record held
      a_burst_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          burst_ready[p] |-> !rec_valid_q[p] && marks_pending[p*3+:3] == 3'd0);

      // the replay waits while a record waits or walks the queue
      a_replay_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rec_valid_q[p] || (state_q != ST_IDLE && op_rec_q && op_port_q == p)) |-> !rp_ready[p]);

      // marks are never lost
      a_marks_room :
      assert property (@(posedge clk) disable iff (!rst_n) fs_mark[p] |-> marks_pending[p*3+:3] != 3'd7);

      c_replay_held :
      cover property (@(posedge clk) disable iff (!rst_n)
          state_q != ST_IDLE && op_rec_q && op_port_q == p && !rp_ready[p]);
    end
  endgenerate

  c_all_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) (&(rec_valid_q | push_valid_q)));

  // cover points of the test plan
  cp_burst_missing :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && ev_data[3:0] == 4'd6);
  cp_burst_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && ev_data[3:0] == 4'd8);
  cp_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) alarm_ev_valid);

endmodule

bind lr_mon_match lr_mon_match_sva #(
    .NPORT(NPORT)
) u_lr_mon_match_sva (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .op_rec_q(op_rec_q),
    .op_port_q(op_port_q),
    .rec_valid_q(rec_valid_q),
    .marks_pending(marks_pending_q),
    .fs_mark(fs_mark),
    .rp_ready(rp_ready),
    .burst_ready(burst_ready),
    .push_valid_q(push_valid_q),
    .push_gnt(push_gnt),
    .match_gnt(match_gnt),
    .pop(pop),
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

  // one counter read at a time, acknowledged two cycles after it is taken
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> !rd_wait_q);
  a_read_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rd_wait_q |-> !rd_ack);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (|rd_take) |=> ##1 rd_ack);

  // one update per kind and cycle, never with a counter read of that kind
  a_one_granted :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue[NPORT-1:0]) && !(rd_take[0] && |issue[NPORT-1:0]));
  a_one_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(issue[2*NPORT-1:NPORT]) && !(rd_take[1] && |issue[2*NPORT-1:NPORT]));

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
    .rd_take(rd_take),
    .rp_ready(rp_ready),
    .used_ready(used_ready)
);

// Events, sweep and the counter window
module lr_mon_top_sva #(
    parameter int NPORT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic run_en,
    input logic [NPORT-1:0] mon_ev_valid,
    input logic [NPORT-1:0] mon_alarm_ev_valid,
    input logic ur_req,
    input logic [1:0] ur_state_q,
    input logic mon_ur_done,
    input logic [NPORT-1:0] mon_rp_ready,
    input logic [NPORT-1:0] mon_used_ready,
    input logic [NPORT-1:0] mon_burst_ready
);

  // one event per channel and cycle from the shared matcher
  a_ev_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(mon_ev_valid) && $onehot0(mon_alarm_ev_valid));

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
    .mon_ev_valid(mon_ev_valid),
    .mon_alarm_ev_valid(mon_alarm_ev_valid),
    .ur_req(ur_req),
    .ur_state_q(ur_state_q),
    .mon_ur_done(mon_ur_done),
    .mon_rp_ready(mon_rp_ready),
    .mon_used_ready(mon_used_ready),
    .mon_burst_ready(mon_burst_ready)
);
