// lr_asg checker
module lr_asg_sva #(
    parameter integer CL_W  = 28,
    parameter integer CNT_W = 16,
    parameter integer WD    = 16,
    parameter integer NONU  = 256,
    parameter integer FLAG_W = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_start,
    input logic                   job_abort,
    input logic                   asg_busy,
    input logic        [     2:0] asg_pass,
    input logic                   asg_pass1_done,
    input logic                   asg_job_done,
    input logic                   bpl_busy,
    input logic                   asg_plan_start,
    input logic                   asg_plan_end,
    input logic                   asg_gr_valid,
    input logic                   win_valid,
    input logic                   win_wait,
    input logic                   p1_read_match,
    input logic                   round_check,
    input logic                   round_match,
    input logic        [     2:0] pipe_pass,
    input logic                   x_read,
    input logic                   x_write,
    input logic                   y_read,
    input logic                   y_write,
    input logic                   state_read,
    input logic                   state_write,
    input logic                   guard_take,
    input logic                   guard_counts_ok,
    input logic signed [CL_W-1:0] guard_avail,
    input logic        [  WD-1:0] guard_grant,
    input logic        [  WD-1:0] guard_want,
    input logic                   ploam_grant,
    input logic                   share_on,
    input logic        [  WD-1:0] share_left,
    input logic                   reserve_release,
    input logic        [    16:0] reserve_sum,
    input logic                   reserve_release2,
    input logic        [    16:0] reserve_sum2,
    input logic                   every_release,
    input logic        [    16:0] every_sum,
    input logic        [     9:0] reserve_overhead,
    input logic                   every_reserve_on,
    input logic                   every_predicted,
    input logic                   every_kind_on,
    input logic                   every_kind,
    input logic                   lap_grant,
    input logic                   div_done,
    input logic                   div_busy,
    input logic                   grant_count_cut,
    input logic                   burst_count_cut,
    input logic                   capacity_cut,
    input logic                   deficit_high,
    input logic                   max_rate_cut,
    input logic                   ploam_drop,
    input logic                   flag_clear,
    input logic                   flag_q2_on,
    input logic        [     7:0] flag_q2_onu,
    input logic        [FLAG_W-1:0] flag_q2_read,
    input logic        [FLAG_W-1:0] flag_q2_set,
    input logic                   flag_s5_on,
    input logic        [     7:0] flag_s5_onu,
    input logic        [FLAG_W-1:0] flag_s5_read,
    input logic        [FLAG_W-1:0] flag_s5_set
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] P1 = 3'd1;
  localparam logic [2:0] P2 = 3'd2;
  localparam logic [2:0] P3 = 3'd3;
  localparam logic [2:0] P4 = 3'd4;

  // track the open plan and the tables touched in the current pass
  logic plan_open_q;
  logic x_read_seen_q;
  logic x_write_seen_q;
  logic y_read_seen_q;
  logic y_write_seen_q;
  logic state_read_seen_q;
  logic state_write_seen_q;
  logic [2:0] pipe_pass_q;
  logic job_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_open_q <= 1'b0;
      x_read_seen_q <= 1'b0;
      x_write_seen_q <= 1'b0;
      y_read_seen_q <= 1'b0;
      y_write_seen_q <= 1'b0;
      state_read_seen_q <= 1'b0;
      state_write_seen_q <= 1'b0;
      pipe_pass_q <= P1;
      job_open_q <= 1'b0;
    end else begin
      if (asg_plan_start) plan_open_q <= 1'b1;
      if (asg_plan_end) plan_open_q <= 1'b0;
      if (job_start) job_open_q <= 1'b1;
      if (asg_job_done) job_open_q <= 1'b0;
      pipe_pass_q <= pipe_pass;
      if (pipe_pass != pipe_pass_q || job_start) begin
        x_read_seen_q <= x_read;
        x_write_seen_q <= x_write;
        y_read_seen_q <= y_read;
        y_write_seen_q <= y_write;
        state_read_seen_q <= state_read;
        state_write_seen_q <= state_write;
      end else begin
        x_read_seen_q <= x_read_seen_q || x_read;
        x_write_seen_q <= x_write_seen_q || x_write;
        y_read_seen_q <= y_read_seen_q || y_read;
        y_write_seen_q <= y_write_seen_q || y_write;
        state_read_seen_q <= state_read_seen_q || state_read;
        state_write_seen_q <= state_write_seen_q || state_write;
      end
    end
  end

  // passes run in order, and only an abort or a fallback build ends early
  assert property (@(posedge clk) disable iff (!rst_n) asg_pass != $past(
      asg_pass
  ) |-> ($past(
      asg_pass
  ) == IDLE && asg_pass == P1) || ($past(
      asg_pass
  ) == P1 && (asg_pass == P2 || asg_pass == IDLE)) || ($past(
      asg_pass
  ) == P2 && (asg_pass == P3 || asg_pass == IDLE)) || ($past(
      asg_pass
  ) == P3 && (asg_pass == P4 || asg_pass == IDLE)) || ($past(
      asg_pass
  ) == P4 && asg_pass == IDLE));
  assert property (@(posedge clk) disable iff (!rst_n) asg_pass != IDLE |-> asg_busy);
  assert property (@(posedge clk) disable iff (!rst_n) asg_pass1_done |-> asg_pass == P1);
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !asg_busy);
  assert property (@(posedge clk) disable iff (!rst_n) asg_job_done |-> job_open_q);
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |-> asg_pass inside {P1, P2, P3});

  // The pass 1 read ports and the round flag leave flops of their own, which
  // must follow the state, count and job registers in every cycle.
  assert property (@(posedge clk) disable iff (!rst_n) p1_read_match);
  assert property (@(posedge clk) disable iff (!rst_n) round_check |-> round_match);

  // Pass 2 reads only once the job's window count is known, and the wait for
  // it never outlasts the check, which ends within 143 cycles of the start.
  localparam int WIN_WAIT_MAX = 143;
  int win_wait_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_wait_q <= 0;
    else win_wait_q <= win_wait ? win_wait_q + 1 : 0;
  end
  assert property (@(posedge clk) disable iff (!rst_n) x_read && pipe_pass == P2 |-> win_valid);
  assert property (@(posedge clk) disable iff (!rst_n) win_wait_q < WIN_WAIT_MAX);

  // one access per table per cycle, and no table read and written in one pass
  assert property (@(posedge clk) disable iff (!rst_n) !(x_read && x_write));
  assert property (@(posedge clk) disable iff (!rst_n) !(y_read && y_write));
  assert property (@(posedge clk) disable iff (!rst_n) !(state_read && state_write));
  assert property (@(posedge clk) disable iff (!rst_n)
      !((x_read_seen_q || x_read) && (x_write_seen_q || x_write)) || pipe_pass != pipe_pass_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      !((y_read_seen_q || y_read) && (y_write_seen_q || y_write)) || pipe_pass != pipe_pass_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      !((state_read_seen_q || state_read) && (state_write_seen_q || state_write)) ||
      pipe_pass != pipe_pass_q);

  // every grant of passes 2 to 4 fits the words and counts left
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_take |-> guard_counts_ok && guard_avail >= $signed(
      {{(CL_W - WD) {1'b0}}, guard_grant}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) guard_take |-> guard_grant <= guard_want);

  // a PLOAM grant is never cut, because it is made only where it fits
  assert property (@(posedge clk) disable iff (!rst_n) ploam_grant |-> guard_grant == guard_want);

  // a cut ONU's grant never exceeds the words the scan left it, and a
  // released overhead was reserved
  assert property (@(posedge clk) disable iff (!rst_n) share_on |-> guard_grant <= share_left);
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_release |-> reserve_sum >= {7'd0, reserve_overhead});
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_release2 |-> reserve_sum2 >= {7'd0, reserve_overhead});

  // the every-frame reserve RE never falls below zero
  assert property (@(posedge clk) disable iff (!rst_n)
      every_release |-> every_sum >= {7'd0, reserve_overhead});

  // Stage 5 predicts the every-frame kind of an entry without a grant two
  // stages before lr_asg_kind decides it, and the two must agree.
  assert property (@(posedge clk) disable iff (!rst_n)
      every_kind_on && $past(every_reserve_on, 2) |-> every_kind == $past(every_predicted, 2));

  // the scan charged every lap grant, so the guard never cuts one
  assert property (@(posedge clk) disable iff (!rst_n) lap_grant |-> guard_grant == guard_want);

  // no credit takes a deficit to its bound
  assert property (@(posedge clk) disable iff (!rst_n) !deficit_high);

  // the divider is idle once it reports its quotient
  assert property (@(posedge clk) disable iff (!rst_n) div_done |-> !div_busy);

  // records only inside a plan, and a plan opens only when the planner is free
  assert property (@(posedge clk) disable iff (!rst_n) asg_gr_valid |-> plan_open_q);
  assert property (@(posedge clk) disable iff (!rst_n) asg_plan_start |-> !plan_open_q && !bpl_busy);
  assert property (@(posedge clk) disable iff (!rst_n) asg_plan_end |-> plan_open_q);
  assert property (@(posedge clk) disable iff (!rst_n) asg_plan_start |-> asg_pass inside {P1, P4});

  // Keep the per-job ONU flags in flops beside the engine, and check that the
  // RAM with its forwarding returns the same flags.
  logic [FLAG_W-1:0] flag_ref_q[NONU];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || flag_clear) begin
      for (int onu = 0; onu < NONU; onu++) flag_ref_q[onu] <= '0;
    end else begin
      if (flag_q2_on) flag_ref_q[flag_q2_onu] <= flag_ref_q[flag_q2_onu] | flag_q2_set;
      if (flag_s5_on) flag_ref_q[flag_s5_onu] <= flag_ref_q[flag_s5_onu] | flag_s5_set;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_q2_on |-> flag_q2_read == flag_ref_q[flag_q2_onu]);
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_s5_on |-> flag_s5_read == flag_ref_q[flag_s5_onu]);

  // drop PLOAM requests only while pass 2 visits the entries
  assert property (@(posedge clk) disable iff (!rst_n) ploam_drop |-> asg_pass == P2);

  // cover points of the test plan, the sharing passes being 3 and 4
  logic sharing_pass;
  assign sharing_pass = pipe_pass == 3'd3 || pipe_pass == 3'd4;
  cp_grant_limit :
  cover property (@(posedge clk) disable iff (!rst_n) sharing_pass && grant_count_cut);
  cp_burst_limit :
  cover property (@(posedge clk) disable iff (!rst_n) sharing_pass && burst_count_cut);
  cp_capacity_cut :
  cover property (@(posedge clk) disable iff (!rst_n) sharing_pass && capacity_cut);
  cp_max_rate :
  cover property (@(posedge clk) disable iff (!rst_n) max_rate_cut);

endmodule

bind lr_asg lr_asg_sva #(
    .CL_W (LR_AS_CL_W),
    .CNT_W(LR_AS_CNT_W),
    .WD   (LR_WORD_W),
    .NONU (NONU),
    .FLAG_W(LR_AF_W)
) u_asg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .job_start(job_start),
    .job_abort(job_abort),
    .asg_busy(asg_busy),
    .asg_pass(asg_pass),
    .asg_pass1_done(asg_pass1_done),
    .asg_job_done(asg_job_done),
    .bpl_busy(bpl_busy),
    .asg_plan_start(asg_plan_start),
    .asg_plan_end(asg_plan_end),
    .asg_gr_valid(asg_gr_valid),
    .win_valid(qwn_job_win_valid),
    .win_wait(asg_state_q == ST_P1WIN),
    .p1_read_match((asg_p1_rd == (asg_state_q == ST_P1)) && (asg_p1_port == job_port_q) &&
                   (asg_p1_bank == job_bank_q) && (asg_p1_index[IW-1:0] == asg_count_q[IW-1:0])),
    .round_check(asg_busy && (asg_state_q != ST_SETUP)),
    .round_match(asg_job_round == job_rstart_q),
    .pipe_pass(pipe_pass),
    .x_read(x_read),
    .x_write(x_write),
    .y_read(y_read),
    .y_write(y_write),
    .state_read(state_read),
    .state_write(state_write),
    .guard_take(u_pipe.s5_take),
    .guard_counts_ok(u_pipe.s5_counts_ok),
    .guard_avail(u_pipe.s5_avail),
    .guard_grant(u_pipe.s5_grant),
    .guard_want(u_pipe.s5_want_eff),
    .ploam_grant(u_pipe.sv_q[5] && u_pipe.s5_ploam_ok),
    .share_on(u_pipe.sv_q[5] && u_pipe.s5_share_q),
    .share_left(u_pipe.sl_q),
    .reserve_release(u_pipe.s5_release),
    .reserve_sum(u_pipe.rsum_q),
    .reserve_release2(u_pipe.s5_release2),
    .reserve_sum2(u_pipe.rsum2_q),
    .every_release(u_pipe.s5_release_every),
    .every_sum(u_pipe.rsum_every_q),
    .reserve_overhead(u_pipe.s5_oh_q),
    .every_reserve_on(u_pipe.s5_reserve_on),
    .every_predicted(u_pipe.s5_every_entry),
    .every_kind_on(u_pipe.sv_q[7] && u_pipe.pass2),
    .every_kind((u_pipe.s7_job_kind == LR_KIND_BIG) ||
                ((u_pipe.s7_job_kind == LR_KIND_CAP) && !u_pipe.s7_job_lim)),
    .lap_grant(u_pipe.sv_q[5] && u_pipe.s5_lapped_q && !u_pipe.s5_poll_skip),
    .div_done(u_round.div_done),
    .div_busy(u_round.div_busy),
    .grant_count_cut(u_pipe.sv_q[5] && (u_pipe.s5_want_eff != 0) && u_pipe.s5_need_desc && (u_pipe.gl_q <= 0)),
    .burst_count_cut(u_pipe.sv_q[5] && (u_pipe.s5_want_eff != 0) && u_pipe.s5_need_burst && (u_pipe.bl_q <= 0)),
    .capacity_cut(u_pipe.s5_cut && u_pipe.s5_counts_ok),
    .deficit_high(u_pipe.sv_q[3] && u_pipe.s3_high),
    .max_rate_cut(u_p1.q2_valid_q && u_p1.q2_rec_q[LR_SC_VALID] && (u_p1.q2_acc0_q != 0) &&
                  (u_p1.q2_xr < u_p1.q2_dl_q)),
    .ploam_drop(asg_ploam_drop_valid),
    .flag_clear(u_pipe.pipe_job_init),
    .flag_q2_on(u_p1.q2_valid_q),
    .flag_q2_onu(8'(u_p1.q2_onu)),
    .flag_q2_read(u_p1.p1_flags),
    .flag_q2_set(u_p1.p1_flag_set),
    .flag_s5_on(u_pipe.sv_q[5]),
    .flag_s5_onu(8'(u_pipe.s5_onu)),
    .flag_s5_read(u_pipe.s5_flags),
    .flag_s5_set(u_pipe.flag_set)
);
