// Request queues and events of one port
module lr_qwn_port (
    clk,
    rst_n,
    fs,
    job_here,
    map_start_here,
    check_done,
    check_accept,
    check_reject,
    co_valid,
    co_is_used,
    push_land,
    push_kind,
    push_row,
    push_alloc,
    job_plan_hit,
    job_drop_hit,
    drop_reason,
    rej_here,
    rej_alloc,
    win_swap,
    win_valid,
    win_field,
    ev_ftag,
    qw_valid,
    qw_state,
    qw_row,
    qw_level,
    qw_taken,
    pl_valid,
    pl_state,
    pl_data,
    pl_level,
    pl_taken,
    win,
    ev_valid,
    ev_data
);

  `include "lr_defs.vh"
  `include "lr_qwn_defs.vh"

  localparam integer DEPTH = LR_QWN_DEPTH;
  localparam integer LEVEL_W = LR_QWN_LEVEL_W;
  localparam integer ROW_W = LR_QWN_SLOT_W;
  localparam integer FIELD_W = LR_QWE_W - 1;

  // push kinds
  localparam [0:0] PUSH_QW = 1'b0;
  localparam [0:0] PUSH_PLOAM = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire fs;

  // job and check of this port
  input wire job_here;
  input wire map_start_here;
  input wire check_done;
  input wire [DEPTH-1:0] check_accept;
  input wire [DEPTH-1:0] check_reject;
  input wire co_valid;
  input wire co_is_used;

  // push landing in this port's queue
  input wire push_land;
  input wire push_kind;
  input wire [ROW_W-1:0] push_row;
  input wire [LR_ALLOC_W-1:0] push_alloc;

  // PLOAM requests planned and dropped by the running job
  input wire [DEPTH-1:0] job_plan_hit;
  input wire [DEPTH-1:0] job_drop_hit;
  input wire [1:0] drop_reason;

  // rejected and accepted windows
  input wire rej_here;
  input wire [LR_ALLOC_W-1:0] rej_alloc;
  input wire win_swap;
  input wire [LR_QW_MAX-1:0] win_valid;
  input wire [LR_QW_MAX*FIELD_W-1:0] win_field;
  input wire [LR_FTAG_W-1:0] ev_ftag;

  // queue views
  output wire [DEPTH-1:0] qw_valid;
  output wire [2*DEPTH-1:0] qw_state;
  output wire [DEPTH*ROW_W-1:0] qw_row;
  output wire [LEVEL_W-1:0] qw_level;
  output wire [LEVEL_W-1:0] qw_taken;
  output wire [DEPTH-1:0] pl_valid;
  output wire [2*DEPTH-1:0] pl_state;
  output wire [DEPTH*LR_ALLOC_W-1:0] pl_data;
  output wire [LEVEL_W-1:0] pl_level;
  output wire [LEVEL_W-1:0] pl_taken;

  // windows for the planner and the event of the port
  output wire [LR_QW_MAX*LR_QWE_W-1:0] win;
  output wire ev_valid;
  output wire [LR_EV_W-1:0] ev_data;

  genvar bit_index;

  wire [DEPTH-1:0] qw_taken_mask;
  wire [DEPTH-1:0] pl_taken_mask;
  reg [DEPTH-1:0] pl_plan_q;
  reg [DEPTH-1:0] pl_drop_q;
  reg [2*DEPTH-1:0] pl_reason_q;
  wire [DEPTH-1:0] pl_done_mask = pl_taken_mask & pl_plan_q;
  wire [DEPTH-1:0] pl_dropped_mask = pl_taken_mask & pl_drop_q & ~pl_plan_q;
  wire port_job = job_here;
  wire port_map_start = map_start_here;
  wire port_check_done = check_done;
  wire co_used = co_valid && co_is_used;
  wire co_unused = co_valid && !co_is_used;

  // event buffers of done windows and done PLOAM requests
  reg [1:0] qwd_pend_q;
  reg [DEPTH-1:0] pld_mask_q;
  reg [DEPTH*LR_ALLOC_W-1:0] pld_alloc_q;
  reg [DEPTH-1:0] pdr_mask_q;
  reg [DEPTH-1:0] pdr_pick;
  reg [1:0] ev_aux;
  reg port_ev_valid_q;
  reg [LR_EV_W-1:0] port_ev_data_q;
  reg [DEPTH-1:0] pld_pick;
  reg [3:0] ev_code;
  reg [LR_ALLOC_W-1:0] ev_alloc;
  reg ev_any;
  integer pick_entry;

  // TAKEN masks
  for (bit_index = 0; bit_index < DEPTH; bit_index = bit_index + 1) begin : g_mask
    assign qw_taken_mask[bit_index] = qw_valid[bit_index] &&
        (qw_state[bit_index*2+:2] == LR_QWN_TAKEN);
    assign pl_taken_mask[bit_index] = pl_valid[bit_index] &&
        (pl_state[bit_index*2+:2] == LR_QWN_TAKEN);
  end

  // Take the oldest READY PLOAM request of each allocation at a map start.
  // The take is formed from the queue alone every cycle, so that the late
  // job start only gates it.
  reg [DEPTH-1:0] pl_take;
  integer take_entry;
  integer take_older;
  always @(*) begin
    for (take_entry = 0; take_entry < DEPTH; take_entry = take_entry + 1) begin
      pl_take[take_entry] = pl_valid[take_entry] && (pl_state[take_entry*2+:2] == LR_QWN_READY);
      for (take_older = 0; take_older < take_entry; take_older = take_older + 1) begin
        if (pl_valid[take_older] && (pl_state[take_older*2+:2] == LR_QWN_READY) &&
            (pl_data[take_older*LR_ALLOC_W+:LR_ALLOC_W] == pl_data[take_entry*LR_ALLOC_W+:LR_ALLOC_W])) begin
          pl_take[take_entry] = 1'b0;
        end
      end
    end
  end

  // mark the taken PLOAM requests that the job planned or dropped
  integer mark_slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_plan_q <= {DEPTH{1'b0}};
      pl_drop_q <= {DEPTH{1'b0}};
    end else if (co_valid) begin
      pl_plan_q <= {DEPTH{1'b0}};
      pl_drop_q <= {DEPTH{1'b0}};
    end else if (port_job) begin
      pl_plan_q <= pl_plan_q | job_plan_hit;
      pl_drop_q <= pl_drop_q | job_drop_hit;
    end
  end

  // Drop reasons by slot, data only. They are read by the events of the
  // cut-off, and the next drop mark comes no sooner than pass 2 of the
  // port's next job.
  always @(posedge clk) begin
    for (mark_slot = 0; mark_slot < DEPTH; mark_slot = mark_slot + 1) begin
      if (port_job && !co_valid && job_drop_hit[mark_slot]) begin
        pl_reason_q[mark_slot*2+:2] <= drop_reason;
      end
    end
  end

  lr_qwn_queue #(
      .DATA_W(ROW_W)
  ) u_qw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_land && (push_kind == PUSH_QW)),
      .push_data(push_row),
      .mark(fs),
      .take_mask(port_check_done ? check_accept : {DEPTH{1'b0}}),
      .release_taken(co_unused),
      .remove_mask((port_check_done ? check_reject : {DEPTH{1'b0}}) |
                   (co_used ? qw_taken_mask : {DEPTH{1'b0}})),
      .q_valid(qw_valid),
      .q_state(qw_state),
      .q_data(qw_row),
      .q_level(qw_level),
      .q_taken_count(qw_taken)
  );

  lr_qwn_queue #(
      .DATA_W(LR_ALLOC_W)
  ) u_pl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_land && (push_kind == PUSH_PLOAM)),
      .push_data(push_alloc),
      .mark(fs),
      .take_mask(port_map_start ? pl_take : {DEPTH{1'b0}}),
      .release_taken(co_valid),
      .remove_mask(co_used ? (pl_done_mask | pl_dropped_mask) : {DEPTH{1'b0}}),
      .q_valid(pl_valid),
      .q_state(pl_state),
      .q_data(pl_data),
      .q_level(pl_level),
      .q_taken_count(pl_taken)
  );

  // Pick the next event: rejections, then done windows, then done PLOAM
  // requests. The windows a used map carried are the ones that the
  // port's last check accepted, because no other check of the port
  // runs before its cut-off. Their fields outlive the clear of a
  // fallback job, and the swap bit gives their queue order.
  wire [DEPTH-1:0] pld_first = pld_mask_q & (~pld_mask_q + 1'b1);
  wire [DEPTH-1:0] pdr_first = pdr_mask_q & (~pdr_mask_q + 1'b1);
  wire [DEPTH-1:0] pl_first = (pld_mask_q != 0) ? pld_first : pdr_first;
  wire qwd_entry = qwd_pend_q[0] ? win_swap : !win_swap;
  wire [LR_ALLOC_W-1:0] qwd_alloc = qwd_entry ?
      win_field[FIELD_W+:LR_ALLOC_W] :
      win_field[0+:LR_ALLOC_W];
  reg [LR_ALLOC_W-1:0] pl_alloc;
  reg [1:0] pl_reason;
  always @(*) begin
    pl_alloc  = {LR_ALLOC_W{1'b0}};
    pl_reason = 2'd0;
    for (pick_entry = 0; pick_entry < DEPTH; pick_entry = pick_entry + 1) begin
      if (pl_first[pick_entry]) begin
        pl_alloc  = pl_alloc | pld_alloc_q[pick_entry*LR_ALLOC_W+:LR_ALLOC_W];
        pl_reason = pl_reason | pl_reason_q[pick_entry*2+:2];
      end
    end
  end

  always @(*) begin
    ev_any   = 1'b1;
    ev_aux   = 2'd0;
    pld_pick = {DEPTH{1'b0}};
    pdr_pick = {DEPTH{1'b0}};
    if (rej_here) begin
      ev_code  = LR_EV_QW_REJECT;
      ev_alloc = rej_alloc;
    end else if (qwd_pend_q != 2'd0) begin
      ev_code  = LR_EV_QW_DONE;
      ev_alloc = qwd_alloc;
    end else if (pld_mask_q != 0) begin
      ev_code  = LR_EV_PLOAM_DONE;
      ev_alloc = pl_alloc;
      pld_pick = pld_first;
    end else begin
      ev_code  = LR_EV_PLOAM_DROPPED;
      ev_alloc = pl_alloc;
      ev_aux   = pl_reason;
      pdr_pick = pdr_first;
      ev_any   = (pdr_mask_q != 0);
    end
  end

  // load the buffers at a decision, drain one event per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qwd_pend_q <= 2'd0;
      pld_mask_q <= {DEPTH{1'b0}};
      pdr_mask_q <= {DEPTH{1'b0}};
      port_ev_valid_q <= 1'b0;
      port_ev_data_q <= {LR_EV_W{1'b0}};
    end else begin
      port_ev_valid_q <= ev_any;
      port_ev_data_q <= ev_any ? event_word(
          ev_code, ev_ftag, ev_alloc, ev_aux
      ) : {LR_EV_W{1'b0}};
      if (!rej_here) begin
        qwd_pend_q <= {qwd_pend_q[1] && qwd_pend_q[0], 1'b0};
      end
      pld_mask_q <= pld_mask_q & ~pld_pick;
      pdr_mask_q <= pdr_mask_q & ~pdr_pick;
      if (co_used) begin
        qwd_pend_q <= {qw_taken[1], |qw_taken[1:0]};
        pld_mask_q <= pl_done_mask;
        pdr_mask_q <= pl_dropped_mask;
      end
    end
  end

  // PLOAM allocations of the cut-off, data only
  always @(posedge clk) begin
    if (co_used) begin
      pld_alloc_q <= pl_data;
    end
  end

  // accepted windows, zero while not valid
  for (bit_index = 0; bit_index < LR_QW_MAX; bit_index = bit_index + 1) begin : g_win
    wire entry_valid = win_valid[bit_index];
    assign win[bit_index*LR_QWE_W+:LR_QWE_W] = {
      {FIELD_W{entry_valid}} & win_field[bit_index*FIELD_W+:FIELD_W],
      entry_valid
    };
  end

  assign ev_valid = port_ev_valid_q;
  assign ev_data = port_ev_data_q;

  // event record
  function automatic [LR_EV_W-1:0] event_word(input [3:0] code, input [LR_FTAG_W-1:0] ftag,
                                              input [LR_ALLOC_W-1:0] alloc, input [1:0] aux);
    begin
      event_word = {LR_EV_W{1'b0}};
      event_word[LR_EV_CODE_LSB+:4] = code;
      event_word[LR_EV_FTAG_LSB+:LR_FTAG_W] = ftag;
      event_word[LR_EV_INDEX_LSB+:LR_ALLOC_W] = alloc;
      event_word[LR_EV_AUX_LSB+:2] = aux;
    end
  endfunction

endmodule
