// Job queue and slice arbiter checks
module lr_arb_sva #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer FILL   = 9
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [NPORT-1:0] fs,
    input logic [NPORT-1:0] co,
    input logic [NPORT-1:0] rpt_fs_ready,
    input logic [NPORT-1:0] map_replay_busy,
    input logic [NPORT-1:0] map_standby_busy,
    input logic bpl_busy,
    input logic asg_busy,
    input logic [2:0] asg_pass,
    input logic job_start,
    input logic [1:0] job_port,
    input logic job_kind,
    input logic job_abort,
    input logic arb_running_q,
    input logic [1:0] arb_run_port_q,
    input logic [NPORT-1:0] arb_fs_release,
    input logic [NPORT*3-1:0] cfg_req,
    input logic [NPORT*3-1:0] cfg_gnt,
    input logic [NPORT*3-1:0] rpt_req,
    input logic [NPORT*3-1:0] rpt_gnt,
    input logic [2*NPORT-1:0] slot_valid,
    input logic [2*NPORT-1:0] slot_drop,
    input logic run_kind
);

  localparam integer NREQ = 3;
  localparam integer P1 = NALLOC + FILL;
  localparam integer BOUND = P1 + NREQ - 1;
  localparam integer NSRC = 2 * NPORT * NREQ;

  // all requesters, configuration slices first
  logic [NSRC-1:0] req_all;
  logic [NSRC-1:0] gnt_all;
  assign req_all = {rpt_req, cfg_req};
  assign gnt_all = {rpt_gnt, cfg_gnt};

  // count waiting cycles of every requester
  integer wait_q[NSRC];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NSRC; i++) wait_q[i] <= 0;
    end else begin
      for (int i = 0; i < NSRC; i++) wait_q[i] <= (req_all[i] && !gnt_all[i]) ? wait_q[i] + 1 : 0;
    end
  end

  // count pass 1 cycles of the running job per port
  logic [NPORT-1:0] in_p1;
  integer p1_len_q[NPORT];
  always_comb begin
    for (int p = 0; p < NPORT; p++)
    in_p1[p] = arb_running_q && arb_run_port_q == p && asg_pass == 3'd1;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) p1_len_q[p] <= 0;
    end else begin
      for (int p = 0; p < NPORT; p++) p1_len_q[p] <= in_p1[p] ? p1_len_q[p] + 1 : 0;
    end
  end

  // track open barriers per port
  integer open_q[NPORT];
  logic [NPORT-1:0] co_d1_q, co_d2_q, fs_d1_q, fs_d2_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) open_q[p] <= 0;
      co_d1_q <= '0;
      co_d2_q <= '0;
      fs_d1_q <= '0;
      fs_d2_q <= '0;
    end else begin
      for (int p = 0; p < NPORT; p++)
      open_q[p] <= open_q[p] + int'(fs[p]) - int'(arb_fs_release[p]);
      co_d1_q <= co;
      co_d2_q <= co_d1_q;
      fs_d1_q <= fs;
      fs_d2_q <= fs_d1_q;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NPORT; g++) begin : g_port
      // one grant per slice and only to a requester
      a_cfg_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cfg_gnt[g*NREQ+:NREQ]));
      a_rpt_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rpt_gnt[g*NREQ+:NREQ]));
      a_cfg_req :
      assert property (@(posedge clk) disable iff (!rst_n) (cfg_gnt[g*NREQ+:NREQ] & ~cfg_req[g*NREQ+:NREQ]) == '0);
      a_rpt_req :
      assert property (@(posedge clk) disable iff (!rst_n) (rpt_gnt[g*NREQ+:NREQ] & ~rpt_req[g*NREQ+:NREQ]) == '0);

      // the running job owns its slices in pass 1
      a_p1_block :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_p1[g] |-> cfg_gnt[g*NREQ+:NREQ] == '0 && rpt_gnt[g*NREQ+:NREQ] == '0);

      // pass 1 stays within its length, as the bound assumes
      a_p1_length :
      assert property (@(posedge clk) disable iff (!rst_n) in_p1[g] |-> p1_len_q[g] < P1);

      // a release never exceeds the barriers set
      a_release_once :
      assert property (@(posedge clk) disable iff (!rst_n) arb_fs_release[g] |-> open_q[g] > 0);

      // every barrier is released two cycles after its cut-off
      a_release_by_co :
      assert property (@(posedge clk) disable iff (!rst_n)
          co_d2_q[g] && !fs_d1_q[g] && !fs_d2_q[g] && !fs[g] |-> open_q[g] == 0);
    end

    for (g = 0; g < NSRC; g++) begin : g_src
      // requests are held until granted
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n) req_all[g] && !gnt_all[g] |=> req_all[g]);

      // bounded grant latency
      a_latency :
      assert property (@(posedge clk) disable iff (!rst_n) !(req_all[g] && !gnt_all[g]) || wait_q[g] < BOUND);
    end
  endgenerate

  // start only an eligible job on an idle engine
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> init_done && !asg_busy && !arb_running_q);
  a_start_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_start && job_kind == 1'b0 |-> rpt_fs_ready[job_port] && !map_replay_busy[job_port]);
  a_start_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_start && job_kind == 1'b1 |-> !bpl_busy && !map_standby_busy[job_port]);
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start);

  // abort only in pass 1, 2 or 3
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |-> arb_running_q && asg_pass inside {3'd1, 3'd2, 3'd3});

  // cover points of the test plan
  logic [NPORT-1:0] apb_wait;
  always_comb begin
    for (int p = 0; p < NPORT; p++) apb_wait[p] = cfg_req[p*NREQ] && !cfg_gnt[p*NREQ];
  end
  cp_apb_wait_pass1 :
  cover property (@(posedge clk) disable iff (!rst_n) |(apb_wait & in_p1));
  cp_fs_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) &fs);
  cp_co_queued :
  cover property (@(posedge clk) disable iff (!rst_n) |(slot_drop[NPORT-1:0] & co));
  cp_co_pass1 :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && asg_pass == 3'd1);
  cp_co_pass2 :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && asg_pass == 3'd2);
  cp_co_pass3 :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && asg_pass == 3'd3);
  cp_co_pass4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      arb_running_q && run_kind == 1'b0 && asg_pass == 3'd4 && co[arb_run_port_q]);
  cp_standby_busy :
  cover property (@(posedge clk) disable iff (!rst_n) |(slot_valid[2*NPORT-1:NPORT] & map_standby_busy));
  cp_fallback_after_plan :
  cover property (@(posedge clk) disable iff (!rst_n)
      |slot_valid[2*NPORT-1:NPORT] && bpl_busy && init_done && !arb_running_q && !asg_busy);

endmodule

bind lr_arb lr_arb_sva #(
    .NPORT (NPORT),
    .NALLOC(NALLOC)
) u_lr_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .fs(fs),
    .co(co),
    .rpt_fs_ready(rpt_fs_ready),
    .map_replay_busy(map_replay_busy),
    .map_standby_busy(map_standby_busy),
    .bpl_busy(bpl_busy),
    .asg_busy(asg_busy),
    .asg_pass(asg_pass),
    .job_start(job_start),
    .job_port(job_port),
    .job_kind(job_kind),
    .job_abort(job_abort),
    .arb_running_q(arb_running_q),
    .arb_run_port_q(arb_run_port_q),
    .arb_fs_release(arb_fs_release),
    .cfg_req(cfg_req),
    .cfg_gnt(cfg_gnt),
    .rpt_req(rpt_req),
    .rpt_gnt(rpt_gnt),
    .slot_valid(arb_slot_valid_q),
    .slot_drop(arb_slot_drop),
    .run_kind(arb_run_kind_q)
);
