// Quiet-window unit checks
module lr_qwn_sva #(
    parameter integer NPORT = 4,
    parameter integer QW_MAX = 2,
    parameter integer QWE_W = 43,
    parameter integer LEVEL_W = 3,
    parameter integer EV_W = 32,
    parameter integer CHECK_CYCLES = 160,
    parameter integer ROWS = 4,
    parameter integer ADDR_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic ur_req,
    input logic ur_push,
    input logic [2:0] push_stage,
    input logic qwn_ur_done,
    input logic [31:0] qwn_ur_rdata,
    input logic qwn_ur_err,
    input logic job_start,
    input logic check_start,
    input logic check_busy,
    input logic check_done,
    input logic [1:0] check_port,
    input logic [NPORT-1:0] map_co_valid,
    input logic asg_p1_rd,
    input logic qwn_p1_flags_any,
    input logic [NPORT*LEVEL_W-1:0] qw_taken,
    input logic [NPORT*QW_MAX*QWE_W-1:0] qwn_win,
    input logic [NPORT-1:0] qwn_ev_valid,
    input logic [NPORT*EV_W-1:0] qwn_ev_data,
    input logic qw_rejected,
    input logic win_push,
    input logic [ROWS-1:0] push_rows_used,
    input logic [$clog2(ROWS)-1:0] push_row,
    input logic ram_re,
    input logic [ADDR_W-1:0] ram_raddr,
    input logic [ADDR_W-1:0] ram_waddr,
    input logic [1:0] check_win_count,
    input logic job_map,
    input logic job_ploam_event
);

  // count the cycles of a check
  integer check_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_age <= 0;
    else if (!check_busy) check_age <= 0;
    else check_age <= check_age + 1;
  end

  // one answer per access, in the next cycle
  a_ur_done :
  assert property (@(posedge clk) disable iff (!rst_n) ur_req |=> qwn_ur_done)
  else $error("register access not answered in the next cycle");
  a_ur_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) qwn_ur_done |-> $past(ur_req))
  else $error("register answer without an access");
  a_ur_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !qwn_ur_done |-> qwn_ur_rdata == '0 && !qwn_ur_err)
  else $error("register read data or error outside the answer");

  // one push in flight at a time
  a_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) ur_push |-> push_stage == '0)
  else $error("push while another push is in flight");

  // the check runs between job starts and ends well inside pass 1
  a_check_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> !check_busy)
  else $error("window check started while one runs");
  a_job_while_check :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !check_busy)
  else $error("job started while the window check of the last job runs");
  a_check_bound :
  assert property (@(posedge clk) disable iff (!rst_n) check_busy |-> check_age < CHECK_CYCLES)
  else $error("window check longer than %0d cycles", CHECK_CYCLES);
  a_check_co :
  assert property (@(posedge clk) disable iff (!rst_n) check_busy |-> !map_co_valid[check_port])
  else $error("cut-off decision of the checked port during the check");
  a_check_done :
  assert property (@(posedge clk) disable iff (!rst_n) check_done |-> check_busy)
  else $error("check result without a check");

  // a window push finds a free row, and no read meets the write of its row
  a_push_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) win_push |-> !push_rows_used[push_row])
  else $error("window push into a row that a held request uses");
  a_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_push && ram_re |-> ram_raddr != ram_waddr)
  else $error("window check reads the row that a push writes");

  // the second accepted window stays on the RAM output until the check ends
  a_second_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_busy && check_win_count == 2'd2 |-> !ram_re)
  else $error("window RAM read after the second window was accepted");

  // The PLOAM requests of the running job are not compared in a job start
  // cycle, because the comparison then serves the starting port.
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !(job_map && job_ploam_event))
  else $error("PLOAM record, drop or lookup of the running job in a job start cycle");

  // flags only answer pass 1 reads
  a_flags_read :
  assert property (@(posedge clk) disable iff (!rst_n) qwn_p1_flags_any |-> $past(asg_p1_rd, 3))
  else $error("PLOAM flag without a pass 1 read");

  genvar p;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      logic [QWE_W-1:0] win0;
      logic [QWE_W-1:0] win1;
      assign win0 = qwn_win[(p*QW_MAX)*QWE_W+:QWE_W];
      assign win1 = qwn_win[(p*QW_MAX+1)*QWE_W+:QWE_W];

      // at most two taken windows, listed valid first, ascending and disjoint
      a_taken_max :
      assert property (@(posedge clk) disable iff (!rst_n) qw_taken[p*LEVEL_W+:LEVEL_W] <= QW_MAX)
      else $error("port %0d holds more taken windows than a map carries", p);
      a_win_order :
      assert property (@(posedge clk) disable iff (!rst_n)
                       win1[0] |-> win0[0] && (win0[26:11] + win0[42:27] <= win1[26:11]))
      else $error("port %0d window list out of order or overlapping", p);

      a_ev_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !qwn_ev_valid[p] |-> qwn_ev_data[p*EV_W+:EV_W] == '0)
      else $error("port %0d event data without an event", p);
    end
  endgenerate

  // cover point of the test plan
  cp_qw_reject :
  cover property (@(posedge clk) disable iff (!rst_n) qw_rejected);

endmodule

// Request queue checks
module lr_qwn_queue_sva #(
    parameter integer DEPTH  = 4,
    parameter integer DATA_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [DATA_W-1:0] push_data,
    input logic mark,
    input logic [DEPTH-1:0] queue_valid,
    input logic [2*DEPTH-1:0] queue_state,
    input logic [DEPTH*DATA_W-1:0] queue_data,
    input logic [DEPTH-1:0] remove_mask,
    input logic [DEPTH-1:0] take_mask,
    input logic release_taken
);

  // reference queue, oldest first
  logic [DATA_W-1:0] model_data[DEPTH];
  logic [1:0] model_state[DEPTH];
  int model_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_level <= 0;
    end else begin
      automatic int kept = 0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (slot < model_level && !remove_mask[slot]) begin
          automatic logic [1:0] state = model_state[slot];
          if (mark && model_state[slot] == 2'd0) state = 2'd1;
          if (take_mask[slot] && model_state[slot] == 2'd1) state = 2'd2;
          if (release_taken && model_state[slot] == 2'd2) state = 2'd1;
          model_data[kept]  <= model_data[slot];
          model_state[kept] <= state;
          kept++;
        end
      end
      if (push && kept < DEPTH) begin
        model_data[kept]  <= push_data;
        model_state[kept] <= 2'd0;
        kept++;
      end
      model_level <= kept;
    end
  end

  // requests keep push order, data and state, and none is lost or repeated
  a_model_valid :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid == DEPTH'((1 << model_level) - 1))
  else $error("request queue holds %0d slots, expected %0d", $countones(queue_valid), model_level);
  for (genvar g = 0; g < DEPTH; g++) begin : g_slot
    a_model_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        g < model_level |-> queue_data[g*DATA_W+:DATA_W] == model_data[g] &&
        queue_state[2*g+:2] == model_state[g])
    else $error("request queue slot %0d differs from the push order", g);
  end

  // the queue stays packed, a push finds room, and nothing moves an empty slot
  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((queue_valid + 1'b1) & queue_valid) == '0)
  else $error("request queue has a hole");
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(&queue_valid) || |(remove_mask & queue_valid))
  else $error("push into a full request queue");
  a_remove_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (remove_mask & ~queue_valid) == '0)
  else $error("removal of an empty slot");
  a_take_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(release_taken && |take_mask))
  else $error("take and release in one cycle");

  // note a release of taken requests until the queue next removes one
  logic [DEPTH-1:0] taken;
  logic released_q;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) taken[i] = queue_valid[i] && queue_state[2*i+:2] == 2'd2;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_q <= 1'b0;
    else if (release_taken && |taken) released_q <= 1'b1;
    else if (|remove_mask) released_q <= 1'b0;
  end
  cp_qw_reoffered :
  cover property (@(posedge clk) disable iff (!rst_n) released_q && |take_mask);

endmodule

bind lr_qwn lr_qwn_sva #(
    .NPORT(NPORT),
    .QW_MAX(LR_QW_MAX),
    .QWE_W(LR_QWE_W),
    .LEVEL_W(LR_QWN_LEVEL_W),
    .EV_W(LR_EV_W),
    .ROWS(LR_QWN_DEPTH),
    .ADDR_W($clog2(LR_QWN_RAM_ROWS))
) u_lr_qwn_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ur_req(ur_req),
    .ur_push(ur_req && (ur_push_qw || ur_push_pl)),
    .push_stage(push_stage_q),
    .qwn_ur_done(qwn_ur_done),
    .qwn_ur_rdata(qwn_ur_rdata),
    .qwn_ur_err(qwn_ur_err),
    .job_start(job_start),
    .check_start(check_start_q),
    .check_busy(check_busy),
    .check_done(check_done),
    .check_port(job_port_q),
    .map_co_valid(map_co_valid),
    .asg_p1_rd(asg_p1_rd),
    .qwn_p1_flags_any(|qwn_p1_flags),
    .qw_taken(qw_taken),
    .qwn_win(qwn_win),
    .qwn_ev_valid(qwn_ev_valid),
    .qwn_ev_data(qwn_ev_data),
    .qw_rejected(check_done && (|check_reject)),
    .win_push(win_push),
    .push_rows_used(ur_rows_used),
    .push_row(ur_push_row),
    .ram_re(check_ram_re),
    .ram_raddr(win_raddr),
    .ram_waddr(win_waddr),
    .check_win_count(check_win_count),
    .job_map(job_map_q),
    .job_ploam_event((asg_gr_valid && asg_gr_data[LR_GR_PLOAM]) || asg_ploam_drop_valid || look_rd_q)
);

bind lr_qwn_queue lr_qwn_queue_sva #(
    .DEPTH (LR_QWN_DEPTH),
    .DATA_W(DATA_W)
) u_lr_qwn_queue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .mark(mark),
    .queue_valid(queue_valid_q),
    .queue_state(queue_state_q),
    .queue_data(queue_data_q),
    .remove_mask(remove_mask),
    .take_mask(take_mask),
    .release_taken(release_taken)
);
