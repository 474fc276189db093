// lr_map unit testbench
`timescale 1ns / 1ps

module lr_map_tb;

  localparam integer NPORT = 2;
  localparam integer NONU = 16;
  localparam integer NGRANT = 512;

  `include "lr_defs.vh"
  `include "lr_tb_check.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic [NPORT-1:0] fs = '0;
  logic [NPORT-1:0] co = '0;
  logic bpl_wr_en = 1'b0;
  logic [LR_PORT_W-1:0] bpl_wr_port = '0;
  logic bpl_wr_kind = 1'b0;
  logic [LR_GIDX_W-1:0] bpl_wr_addr = '0;
  logic [LR_ME_W-1:0] bpl_wr_data = '0;
  logic bpl_done = 1'b0;
  logic [LR_PORT_W-1:0] bpl_done_port = '0;
  logic bpl_done_kind = 1'b0;
  logic [LR_GCNT_W-1:0] bpl_done_len = '0;
  logic bpl_done_ok = 1'b0;
  logic bpl_done_bank = 1'b0;
  logic [NPORT-1:0] csr_flip = '0;
  logic [NPORT*NONU-1:0] csr_onu_en = '1;
  logic [NPORT*LR_FNUM_W-1:0] csr_frame_num = '0;
  logic [NPORT-1:0] gd_ready_drv = '0;
  wire [NPORT-1:0] gd_ready;
  logic [NPORT-1:0] map_rp_ready = '0;

  wire [NPORT-1:0] gd_valid;
  wire [NPORT*LR_GD_W-1:0] gd_data;
  wire [NPORT-1:0] map_rp_valid;
  wire [NPORT*LR_RP_W-1:0] map_rp_data;
  wire [NPORT-1:0] map_replay_busy;
  wire [NPORT-1:0] map_co_valid;
  wire [NPORT-1:0] map_co_used;
  wire [NPORT-1:0] map_ev_valid;
  wire [NPORT*LR_EV_W-1:0] map_ev_data;
  wire [NPORT-1:0] map_standby_busy;
  wire [2*NPORT-1:0] map_bank_busy;

  lr_map #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fs(fs),
      .co(co),
      .bpl_wr_en(bpl_wr_en),
      .bpl_wr_port(bpl_wr_port),
      .bpl_wr_kind(bpl_wr_kind),
      .bpl_wr_addr(bpl_wr_addr),
      .bpl_wr_data(bpl_wr_data),
      .bpl_done(bpl_done),
      .bpl_done_port(bpl_done_port),
      .bpl_done_kind(bpl_done_kind),
      .bpl_done_len(bpl_done_len),
      .bpl_done_ok(bpl_done_ok),
      .bpl_done_bank(bpl_done_bank),
      .csr_flip(csr_flip),
      .csr_onu_en(csr_onu_en),
      .csr_frame_num(csr_frame_num),
      .gd_valid(gd_valid),
      .gd_ready(gd_ready),
      .gd_data(gd_data),
      .map_rp_valid(map_rp_valid),
      .map_rp_ready(map_rp_ready),
      .map_rp_data(map_rp_data),
      .map_replay_busy(map_replay_busy),
      .map_co_valid(map_co_valid),
      .map_co_used(map_co_used),
      .map_ev_valid(map_ev_valid),
      .map_ev_data(map_ev_data),
      .map_standby_busy(map_standby_busy),
      .map_bank_busy(map_bank_busy)
  );

  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // in a race, port 0 holds the end-of-map until a chosen cycle
  logic race_on = 1'b0;
  integer race_hold = 0;
  integer race_offset = 0;
  integer race_accept = -1;
  integer race_co = -1;
  wire race_ready = !(gd_valid[0] && gd_data[LR_GD_EOM]) || (cycle == race_accept);
  assign gd_ready = {gd_ready_drv[NPORT-1:1], race_on ? race_ready : gd_ready_drv[0]};

  typedef logic [LR_ME_W-1:0] entry_t;

  // ---------------------------------------------------------------------
  // Planner model: one plan at a time, one entry per cycle with gaps

  typedef struct {
    integer port;
    logic   kind;
    logic   bank;
    integer frame;
    integer not_before;
    entry_t content[$];
  } plan_t;

  plan_t plan_queue[$];
  plan_t plan_now;
  logic plan_active = 1'b0;
  integer plan_addr = 0;
  integer plan_gap_pct = 20;
  logic plan_abort = 1'b0;
  integer plan_start_cycle = -1;
  logic [NPORT-1:0] flip_due = '0;
  logic fb_plan_open[NPORT];

  // quiet-window entries in the random plans, with +windows
  bit random_windows = $test$plusargs("windows");

  // random map entry of a given ONU
  function automatic entry_t make_entry(input integer onu, input integer index, input logic window_ok);
    entry_t entry;
    entry = '0;
    entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = $urandom_range(0, 1023);
    entry[LR_ME_START_LSB+:LR_WORD_W] = index * 64 + $urandom_range(0, 31);
    entry[LR_ME_SIZE_LSB+:LR_WORD_W] = $urandom_range(1, 2000);
    entry[LR_ME_PROF_LSB+:LR_PROF_W] = $urandom_range(0, 3);
    entry[LR_ME_RREQ] = $urandom_range(0, 1);
    entry[LR_ME_PLOAM] = $urandom_range(0, 1);
    entry[LR_ME_ONU_LSB+:LR_ONU_W] = onu;
    // about one entry in eight is a quiet window, which names ONU 0 and profile 0
    if (window_ok && $urandom_range(0, 7) == 0) begin
      entry[LR_ME_WINDOW] = 1'b1;
      entry[LR_ME_PLOAM] = 1'b1;
      entry[LR_ME_RREQ] = 1'b0;
      entry[LR_ME_ONU_LSB+:LR_ONU_W] = '0;
      entry[LR_ME_PROF_LSB+:LR_PROF_W] = '0;
    end
    return entry;
  endfunction

  // queue a plan of a given length and ONU mask
  task automatic queue_plan(input integer p, input logic kind, input integer length,
                            input logic [NONU-1:0] onus, input integer delay);
    plan_t  plan;
    integer onu;
    plan.port = p;
    plan.kind = kind;
    plan.bank = $urandom_range(0, 1);
    plan.frame = frame_count[p];
    plan.not_before = cycle + delay;
    plan.content = {};
    for (int i = 0; i < length; i++) begin
      do onu = $urandom_range(0, NONU - 1); while (!onus[onu]);
      plan.content.push_back(make_entry(onu, i, random_windows && kind == LR_JOB_MAP));
    end
    plan_queue.push_back(plan);
  endtask

  // run the planner, called once per clock edge
  task automatic planner_step;
    bpl_wr_en <= 1'b0;
    bpl_done  <= 1'b0;
    if (!plan_active) begin
      for (int i = 0; i < plan_queue.size(); i++) begin
        plan_t plan;
        plan = plan_queue[i];
        if (!plan_active && plan.not_before <= cycle &&
            (plan.kind == LR_JOB_MAP ? !map_replay_busy[plan.port] : !map_standby_busy[plan.port])) begin
          plan_now = plan;
          plan_queue.delete(i);
          plan_active = 1'b1;
          plan_addr   = 0;
          plan_abort  = 1'b0;
          plan_start_cycle = cycle;
          break;
        end
      end
    end
    if (plan_active) begin
      if (plan_now.kind == LR_JOB_MAP && co[plan_now.port]) plan_abort = 1'b1;
      if (plan_abort || plan_addr == plan_now.content.size()) begin
        bpl_done <= 1'b1;
        bpl_done_port <= plan_now.port[LR_PORT_W-1:0];
        bpl_done_kind <= plan_now.kind;
        bpl_done_len <= plan_now.content.size();
        bpl_done_ok <= !plan_abort;
        bpl_done_bank <= plan_now.bank;
        plan_active = 1'b0;
        plan_done(plan_now, !plan_abort);
      end else if ($urandom_range(0, 99) >= plan_gap_pct) begin
        bpl_wr_en   <= 1'b1;
        bpl_wr_port <= plan_now.port[LR_PORT_W-1:0];
        bpl_wr_kind <= plan_now.kind;
        bpl_wr_addr <= plan_addr[LR_GIDX_W-1:0];
        bpl_wr_data <= plan_now.content[plan_addr];
        plan_addr++;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Scoreboard state per port

  entry_t fb_active[NPORT][$];
  entry_t fb_standby[NPORT][$];
  logic fb_active_bank[NPORT];
  logic fb_standby_bank[NPORT];
  integer frame_count[NPORT];
  logic armed[NPORT];

  // Plan finished in the last cycle, checked against the cut-off next cycle.
  // The staged plan is kept apart from the one being checked, because the
  // planner can end a second plan of the port in the very next cycle.
  logic done_stage[NPORT];
  logic done_stage_ok[NPORT];
  plan_t done_stage_plan[NPORT];
  logic done_seen[NPORT];
  logic done_seen_ok[NPORT];
  logic done_seen_kind[NPORT];
  entry_t done_content[NPORT][$];
  logic done_bank[NPORT];

  // pending map of the frame
  logic pend[NPORT];
  integer pend_ready[NPORT];
  logic pend_started[NPORT];
  entry_t pend_content[NPORT][$];
  logic pend_bank[NPORT];
  logic [NONU-1:0] pend_filter[NPORT];
  integer eom_cycle[NPORT];

  // expected emission in progress
  logic emit_active[NPORT];
  logic emit_fallback[NPORT];
  logic emit_bank[NPORT];
  entry_t emit_expect[NPORT][$];
  integer emit_index[NPORT];
  logic fb_req[NPORT];
  entry_t fb_req_content[NPORT][$];
  logic fb_req_bank[NPORT];
  logic [LR_GD_W-1:0] held_data[NPORT];
  logic held_valid[NPORT];

  // verdict, event and replays
  logic verdict_due[NPORT];
  logic verdict_used[NPORT];
  logic event_due[NPORT];
  logic event_late[NPORT];
  integer event_tag[NPORT];
  logic replay_due[NPORT];
  logic replay_fb_wait[NPORT];
  logic replay_used[NPORT];
  entry_t replay_map[NPORT][$];
  logic replay_map_bank[NPORT];
  logic replay_banks[NPORT][$];
  logic [NONU-1:0] replay_filter_used[NPORT];
  integer replay_tag[NPORT];
  entry_t replay_expect[NPORT][$];
  integer replay_last_count[NPORT][$];
  integer replay_tags[NPORT][$];
  integer replay_index[NPORT];

  // bank flags expected in the previous cycle
  logic [1:0] bank_expect_q[NPORT];

  // start arbitration, port granted last
  integer start_last = NPORT - 1;

  // rate of the last emission and replay of each port
  integer emit_first_cycle[NPORT];
  integer emit_start_cycle[NPORT];
  integer emit_span[NPORT];
  integer emit_count[NPORT];
  integer emit_delay[NPORT];
  integer replay_first_cycle[NPORT];
  integer replay_span[NPORT];
  integer replay_count[NPORT];
  integer stat_wait_emission = 0;
  integer stat_start_wait = 0;

  // statistics
  integer stat_used = 0;
  integer stat_fallback = 0;
  integer stat_desc = 0;
  integer stat_replay = 0;
  integer stat_empty = 0;
  integer stat_window_kept = 0;
  integer stat_tie = 0;

  // clear the expected state of one port
  task automatic clear_port(input integer p);
    fb_active_bank[p] = 1'b0;
    fb_standby_bank[p] = 1'b0;
    bank_expect_q[p] = 2'b00;
    frame_count[p] = 0;
    armed[p] = 1'b0;
    done_stage[p] = 1'b0;
    done_seen[p] = 1'b0;
    fb_plan_open[p] = 1'b0;
    pend[p] = 1'b0;
    pend_started[p] = 1'b0;
    eom_cycle[p] = -100;
    emit_active[p] = 1'b0;
    fb_req[p] = 1'b0;
    held_valid[p] = 1'b0;
    verdict_due[p] = 1'b0;
    event_due[p] = 1'b0;
    replay_due[p] = 1'b0;
    replay_fb_wait[p] = 1'b0;
    replay_index[p] = 0;
  endtask

  initial begin
    for (int p = 0; p < NPORT; p++) begin
      clear_port(p);
      emit_count[p] = 0;
      replay_count[p] = 0;
    end
  end

  function automatic logic [NONU-1:0] enables(input integer p);
    return csr_onu_en[p*NONU+:NONU];
  endfunction

  // kept entries of a map, or the single empty descriptor
  function automatic void filter_map(input entry_t content[$], input logic [NONU-1:0] filter,
                                     output entry_t kept[$]);
    kept = {};
    foreach (content[i]) begin
      if (content[i][LR_ME_WINDOW] && !filter[0]) stat_window_kept++;
      if (filter[content[i][LR_ME_ONU_LSB+:LR_ONU_W]] || content[i][LR_ME_WINDOW])
        kept.push_back(content[i]);
    end
  endfunction

  // a plan has ended, seen by lr_map in the next cycle
  task automatic plan_done(input plan_t plan, input logic ok);
    done_stage[plan.port] = 1'b1;
    done_stage_ok[plan.port] = ok;
    done_stage_plan[plan.port] = plan;
  endtask

  // start an expected emission
  task automatic start_emission(input integer p, input logic fallback, input entry_t content[$],
                                input logic bank);
    entry_t kept[$];
    filter_map(content, enables(p), kept);
    emit_active[p] = 1'b1;
    emit_bank[p] = bank;
    emit_fallback[p] = fallback;
    emit_expect[p] = kept;
    emit_index[p] = 0;
    emit_start_cycle[p] = cycle;
    if (kept.size() == 0) stat_empty++;
  endtask

  // queue an expected replay
  task automatic queue_replay(input integer p, input entry_t content[$],
                              input logic [NONU-1:0] filter, input integer tag, input logic bank);
    entry_t kept[$];
    filter_map(content, filter, kept);
    if (kept.size() == 0) kept.push_back('0);
    foreach (kept[i]) replay_expect[p].push_back(kept[i]);
    replay_last_count[p].push_back(kept.size());
    replay_tags[p].push_back(tag);
    replay_banks[p].push_back(bank);
  endtask

  // Check the bank busy flags against the maps that the scoreboard still
  // expects to send or replay. A flag may stay up for one cycle after the
  // last of them, which is the record being accepted now.
  task automatic check_bank_busy(input integer p, input logic [LR_RP_W-1:0] record);
    logic [1:0] want;
    logic [1:0] seen;
    want = 2'b00;
    if (pend[p] && pend_ready[p] <= cycle) want[pend_bank[p]] = 1'b1;
    if (emit_active[p]) want[emit_bank[p]] = 1'b1;
    if (replay_due[p]) want[replay_map_bank[p]] = 1'b1;
    if (fb_req[p] || replay_fb_wait[p]) want[fb_req_bank[p]] = 1'b1;
    foreach (replay_banks[p][i]) want[replay_banks[p][i]] = 1'b1;
    if (map_rp_valid[p] && map_rp_ready[p] && record[LR_RP_LAST]) want[record[LR_RP_BANK]] = 1'b1;
    seen = map_bank_busy[2*p+:2];
    tb_check((seen & want) == want, $sformatf(
             "port %0d map_bank_busy %b, expected at least %b", p, seen, want));
    tb_check((seen & ~(want | bank_expect_q[p])) == 2'b00 || co[p], $sformatf(
             "port %0d map_bank_busy %b, expected %b", p, seen, want));
    bank_expect_q[p] = want;
  endtask

  // check one port in one cycle, before the clock edge: verdicts, plans and held data
  task automatic check_port(input integer p);
    logic [LR_GD_W-1:0] data;

    data = gd_data[p*LR_GD_W+:LR_GD_W];

    // delayed expectations from the previous cycle
    tb_check(map_co_valid[p] == verdict_due[p], $sformatf(
             "port %0d map_co_valid %0b", p, map_co_valid[p]));
    if (verdict_due[p] && map_co_valid[p]) begin
      tb_check(map_co_used[p] == verdict_used[p], $sformatf(
               "port %0d map_co_used %0b, expected %0b", p, map_co_used[p], verdict_used[p]));
    end
    tb_check(map_ev_valid[p] == event_due[p], $sformatf(
             "port %0d map_ev_valid %0b", p, map_ev_valid[p]));
    if (event_due[p] && map_ev_valid[p]) begin
      logic [LR_EV_W-1:0] event_data;
      event_data = map_ev_data[p*LR_EV_W+:LR_EV_W];
      tb_check(
          event_data[LR_EV_CODE_LSB+:4] == LR_EV_FALLBACK && event_data[LR_EV_FTAG_LSB+:4] == event_tag[p][3:0] &&
                   event_data[LR_EV_INDEX_LSB+:LR_ALLOC_W] == 0 && event_data[LR_EV_AUX_LSB+:14] == {13'd0, event_late[p]},
          $sformatf("port %0d fallback event %h", p, event_data));
    end
    verdict_due[p] = 1'b0;
    event_due[p]   = 1'b0;

    // A used map replays with the enables of its emission. The replay of a
    // fallback waits for the fallback start, which samples the enables.
    if (replay_due[p]) begin
      if (replay_used[p]) begin
        queue_replay(p, replay_map[p], replay_filter_used[p], replay_tag[p], replay_map_bank[p]);
      end else begin
        replay_fb_wait[p] = 1'b1;
      end
      replay_due[p] = 1'b0;
    end

    // a built map is complete in the cycle after bpl_done unless it meets the cut-off
    if (done_seen[p]) begin
      if (done_seen_kind[p] == LR_JOB_FALLBACK) begin
        tb_check(done_seen_ok[p], "fallback plans never end aborted");
        fb_standby[p] = done_content[p];
        fb_standby_bank[p] = done_bank[p];
        flip_due[p] = 1'b1;
        fb_plan_open[p] = 1'b0;
      end else if (done_seen_ok[p] && armed[p] && !co[p]) begin
        pend[p] = 1'b1;
        pend_ready[p] = cycle + 1;
        pend_started[p] = 1'b0;
        pend_content[p] = done_content[p];
        pend_bank[p] = done_bank[p];
        eom_cycle[p] = -100;
        armed[p] = 1'b0;
      end
      done_seen[p] = 1'b0;
    end
    if (done_stage[p]) begin
      done_seen[p] = 1'b1;
      done_seen_ok[p] = done_stage_ok[p];
      done_seen_kind[p] = done_stage_plan[p].kind;
      done_content[p] = done_stage_plan[p].content;
      done_bank[p] = done_stage_plan[p].bank;
      done_stage[p] = 1'b0;
    end

    // no descriptor in the cut-off cycle
    if (co[p])
      tb_check(!gd_valid[p], $sformatf("port %0d descriptor offered in the cut-off cycle", p));

    // a held descriptor stays until accepted
    if (held_valid[p] && !co[p]) begin
      tb_check(gd_valid[p] && data == held_data[p], $sformatf(
               "port %0d descriptor changed before it was accepted", p));
    end

  endtask

  // A port asks to start the fallback after a missed cut-off, or a built map
  // once the emitter is free. One start per cycle is granted, to the first
  // asking port after the one granted last.
  task automatic start_step;
    logic asking[NPORT];
    integer granted;
    integer waiting;
    for (int p = 0; p < NPORT; p++) begin
      asking[p] = fb_req[p] ||
          (!co[p] && !emit_active[p] && pend[p] && !pend_started[p] && pend_ready[p] <= cycle);
    end
    granted = -1;
    waiting = 0;
    for (int step = 1; step <= NPORT; step++) begin
      integer p;
      p = (start_last + step) % NPORT;
      if (asking[p]) begin
        if (granted < 0) granted = p;
        else waiting++;
      end
    end
    stat_start_wait += waiting;
    if (granted >= 0) begin
      integer p;
      p = granted;
      start_last = p;
      if (fb_req[p]) begin
        start_emission(p, 1'b1, fb_req_content[p], fb_req_bank[p]);
        fb_req[p] = 1'b0;
        if (replay_fb_wait[p]) begin
          queue_replay(p, fb_req_content[p], enables(p), replay_tag[p], fb_req_bank[p]);
          replay_fb_wait[p] = 1'b0;
        end
      end else begin
        start_emission(p, 1'b0, pend_content[p], pend_bank[p]);
        pend_started[p] = 1'b1;
        pend_filter[p]  = enables(p);
      end
    end
  endtask

  // check one port in one cycle, before the clock edge: transfers, busy flags and strobes
  task automatic check_stream(input integer p);
    logic [LR_GD_W-1:0] data;
    logic [LR_RP_W-1:0] record;
    logic expect_busy;

    data = gd_data[p*LR_GD_W+:LR_GD_W];

    // compare every accepted descriptor
    if (gd_valid[p] && gd_ready[p]) begin
      if (!emit_active[p]) begin
        tb_error($sformatf("port %0d unexpected descriptor %h", p, data));
      end else begin
        entry_t want;
        logic   want_last;
        want_last = (emit_index[p] + 1 >= emit_expect[p].size());
        want = (emit_expect[p].size() == 0) ? '0 : emit_expect[p][emit_index[p]];
        tb_check(data == {want_last, want[LR_GD_EOM-1:0]}, $sformatf(
                 "port %0d descriptor %0d is %h, expected %h",
                 p,
                 emit_index[p],
                 data,
                 {
                   want_last, want[LR_GD_EOM-1:0]
                 }
                 ));
        stat_desc++;
        if (emit_index[p] == 0) emit_first_cycle[p] = cycle;
        emit_index[p]++;
        if (want_last) begin
          emit_active[p] = 1'b0;
          if (!emit_fallback[p]) eom_cycle[p] = cycle;
          emit_count[p] = emit_index[p];
          emit_span[p] = cycle - emit_first_cycle[p] + 1;
          emit_delay[p] = emit_first_cycle[p] - emit_start_cycle[p];
        end
      end
    end
    held_valid[p] = gd_valid[p] && !gd_ready[p];
    held_data[p] = data;

    // replay records in order, with the frame tag and one last flag
    record = map_rp_data[p*LR_RP_W+:LR_RP_W];
    if (map_rp_valid[p] && map_rp_ready[p]) begin
      if (replay_expect[p].size() == 0) begin
        tb_error($sformatf("port %0d unexpected replay record %h", p, record));
      end else begin
        logic want_last;
        want_last = (replay_index[p] + 1 == replay_last_count[p][0]);
        tb_check(
            record[LR_ME_W-1:0] == replay_expect[p][0] && record[LR_RP_LAST] == want_last &&
                     record[LR_RP_FTAG_LSB+:LR_FTAG_W] == replay_tags[p][0][3:0] &&
                     record[LR_RP_BANK] == replay_banks[p][0],
            $sformatf(
            "port %0d replay record %0d is %h, expected %h last %0b tag %0d bank %0d",
            p,
            replay_index[p],
            record,
            replay_expect[p][0],
            want_last,
            replay_tags[p][0],
            replay_banks[p][0]
            ));
        void'(replay_expect[p].pop_front());
        stat_replay++;
        if (replay_index[p] == 0) replay_first_cycle[p] = cycle;
        replay_index[p]++;
        if (want_last) begin
          replay_count[p] = replay_index[p];
          replay_span[p] = cycle - replay_first_cycle[p] + 1;
          replay_index[p] = 0;
          void'(replay_last_count[p].pop_front());
          void'(replay_tags[p].pop_front());
          void'(replay_banks[p].pop_front());
        end
      end
    end

    // replay busy from the cut-off until the last record is accepted
    expect_busy = co[p] || replay_due[p] || replay_fb_wait[p] || replay_expect[p].size() != 0 ||
        (map_rp_valid[p] && map_rp_ready[p] && record[LR_RP_LAST]);
    tb_check(map_replay_busy[p] == expect_busy, $sformatf(
             "port %0d map_replay_busy %0b, expected %0b", p, map_replay_busy[p], expect_busy));

    // the bank of every map still to send or to replay is busy
    check_bank_busy(p, record);

    // frame start opens the window for the next map
    if (fs[p]) begin
      armed[p] = 1'b1;
    end

    // cut-off verdict, from the observed end-of-map
    if (co[p]) begin
      logic used;
      used = pend[p] && pend_started[p] && eom_cycle[p] >= 0 && eom_cycle[p] <= cycle - 2;
      if (pend[p] && eom_cycle[p] == cycle - 1) stat_tie++;
      if (pend[p] && pend_ready[p] <= cycle && !pend_started[p] && emit_active[p]) stat_wait_emission++;
      tb_check(!fb_req[p], $sformatf("port %0d fallback start still waiting at the cut-off", p));
      verdict_due[p] = 1'b1;
      verdict_used[p] = used;
      event_due[p] = !used;
      event_late[p] = pend[p];
      event_tag[p] = frame_count[p] + 1;
      emit_active[p] = 1'b0;
      held_valid[p] = 1'b0;
      fb_req[p] = !used;
      if (!used) begin
        fb_req_content[p] = fb_active[p];
        fb_req_bank[p] = fb_active_bank[p];
      end
      replay_due[p] = 1'b1;
      replay_used[p] = used;
      replay_tag[p] = frame_count[p] + 1;
      replay_map[p] = used ? pend_content[p] : fb_active[p];
      replay_map_bank[p] = used ? pend_bank[p] : fb_active_bank[p];
      replay_filter_used[p] = pend_filter[p];
      if (used) stat_used++;
      else stat_fallback++;
      pend[p]  = 1'b0;
      armed[p] = 1'b0;
      for (int i = plan_queue.size() - 1; i >= 0; i--) begin
        if (plan_queue[i].port == p && plan_queue[i].kind == LR_JOB_MAP) plan_queue.delete(i);
      end
    end
  endtask

  // drive frame state and the flip in the cycle after FS
  task automatic frame_step;
    for (int p = 0; p < NPORT; p++) begin
      csr_flip[p] <= 1'b0;
      if (fs[p]) begin
        frame_count[p]++;
        csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W] <= frame_count[p][LR_FNUM_W-1:0];
        if (flip_due[p]) begin
          entry_t swap[$];
          csr_flip[p] <= 1'b1;
          swap = fb_active[p];
          fb_active[p] = fb_standby[p];
          fb_standby[p] = swap;
          {fb_active_bank[p], fb_standby_bank[p]} = {fb_standby_bank[p], fb_active_bank[p]};
          flip_due[p] = 1'b0;
        end
      end
    end
  endtask

  // framer and replay consumer backpressure
  // a port's own percentage, when set, overrides the common one
  integer ready_pct = 70;
  integer rp_ready_pct = 70;
  integer port_ready_pct[NPORT];
  initial for (int p = 0; p < NPORT; p++) port_ready_pct[p] = -1;
  task automatic ready_step;
    for (int p = 0; p < NPORT; p++) begin
      gd_ready_drv[p] <= $urandom_range(0, 99) < (port_ready_pct[p] >= 0 ? port_ready_pct[p] : ready_pct);
      map_rp_ready[p] <= $urandom_range(0, 99) < rp_ready_pct;
    end
  endtask

  // clear the planner and the scoreboard with the design
  task automatic reset_scoreboard;
    bpl_wr_en <= 1'b0;
    bpl_done <= 1'b0;
    csr_flip <= '0;
    csr_frame_num <= '0;
    plan_queue.delete();
    plan_active = 1'b0;
    flip_due = '0;
    start_last = NPORT - 1;
    for (int p = 0; p < NPORT; p++) begin
      clear_port(p);
      fb_active[p].delete();
      fb_standby[p].delete();
      emit_expect[p].delete();
      replay_expect[p].delete();
      replay_last_count[p].delete();
      replay_tags[p].delete();
      replay_banks[p].delete();
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_scoreboard();
    end else begin
      for (int p = 0; p < NPORT; p++) check_port(p);
      start_step();
      for (int p = 0; p < NPORT; p++) check_stream(p);
      if (race_on) begin
        if (race_accept < 0 && gd_valid[0] && gd_data[LR_GD_EOM] && emit_active[0] && !emit_fallback[0]) begin
          race_accept = cycle + 3 + race_hold;
          race_co = race_accept + race_offset;
        end
        co[0] <= (cycle + 1 == race_co);
      end
      frame_step();
      planner_step();
      ready_step();
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus

  task automatic step(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_fs(input integer p);
    @(posedge clk);
    fs[p] <= 1'b1;
    @(posedge clk);
    fs[p] <= 1'b0;
  endtask

  task automatic pulse_co(input integer p);
    @(posedge clk);
    co[p] <= 1'b1;
    @(posedge clk);
    co[p] <= 1'b0;
  endtask

  task automatic set_enable(input integer p, input integer onu, input logic value);
    @(posedge clk);
    csr_onu_en[p*NONU+onu] <= value;
  endtask

  // wait until the pending map has been sent
  task automatic wait_sent(input integer p);
    integer guard;
    guard = 0;
    while (!(pend[p] && eom_cycle[p] >= 0) && guard < 20000) begin
      step(1);
      guard++;
    end
    tb_check(guard < 20000, $sformatf("port %0d map was never sent", p));
  endtask

  // wait for the replay and the emission to drain
  task automatic wait_quiet(input integer p);
    integer guard;
    guard = 0;
    while ((map_replay_busy[p] || emit_active[p] || plan_active || plan_queue.size() != 0) && guard < 20000) begin
      step(1);
      guard++;
    end
    tb_check(guard < 20000, $sformatf("port %0d did not go quiet", p));
    step(3);
  endtask

  // one frame: FS, a map plan, CO after the map went out
  task automatic normal_frame(input integer p, input integer length);
    pulse_fs(p);
    queue_plan(p, LR_JOB_MAP, length, '1, 2);
    wait_sent(p);
    step($urandom_range(2, 20));
    pulse_co(p);
    wait_quiet(p);
  endtask

  // one frame without a map, so the fallback map goes out
  task automatic fallback_frame(input integer p, input integer gap);
    pulse_fs(p);
    step(gap);
    pulse_co(p);
    wait_quiet(p);
  endtask

  // build a new fallback map and flip to it at the next FS
  task automatic new_fallback(input integer p, input integer length, input logic [NONU-1:0] onus);
    fb_plan_open[p] = 1'b1;
    queue_plan(p, LR_JOB_FALLBACK, length, onus, 0);
    while (plan_queue.size() != 0 || plan_active) step(1);
    step(2);
  endtask

  // ---------------------------------------------------------------------
  // Directed scenarios

  task automatic run_directed;
    integer count_before;

    $display("normal frames with backpressure");
    for (int i = 0; i < 4; i++) normal_frame(0, $urandom_range(1, 40));
    normal_frame(1, 12);

    $display("empty map");
    normal_frame(0, 0);

    $display("full 512-entry map");
    ready_pct = 100;
    normal_frame(1, 512);
    ready_pct = 70;

    $display("fallback after a map that was never built");
    count_before = stat_fallback;
    fallback_frame(0, 30);
    tb_check(stat_fallback == count_before + 1, "missing map gives the fallback");
    normal_frame(0, 10);

    $display("new fallback map and flip");
    new_fallback(0, 6, '1);
    normal_frame(0, 8);
    count_before = stat_fallback;
    fallback_frame(0, 5);
    tb_check(stat_fallback == count_before + 1, "the new fallback map is sent");

    $display("early cut-off before the map is complete");
    pulse_fs(1);
    queue_plan(1, LR_JOB_MAP, 60, '1, 2);
    while (!(plan_active && plan_addr > 10)) step(1);
    pulse_co(1);
    wait_quiet(1);
    normal_frame(1, 9);
    normal_frame(1, 3);

    $display("early cut-off while the map is in emission");
    ready_pct = 20;
    pulse_fs(0);
    queue_plan(0, LR_JOB_MAP, 40, '1, 2);
    while (!(emit_active[0] && !emit_fallback[0] && emit_index[0] > 3)) step(1);
    pulse_co(0);
    ready_pct = 70;
    wait_quiet(0);
    normal_frame(0, 7);
    normal_frame(0, 15);

    $display("ONU disabled before emission of a built map");
    pulse_fs(1);
    queue_plan(1, LR_JOB_MAP, 30, '1, 40);
    set_enable(1, 3, 1'b0);
    set_enable(1, 7, 1'b0);
    wait_sent(1);
    pulse_co(1);
    wait_quiet(1);
    set_enable(1, 3, 1'b1);
    set_enable(1, 7, 1'b1);

    $display("ONU disabled while a map is in emission");
    ready_pct = 20;
    pulse_fs(1);
    queue_plan(1, LR_JOB_MAP, 40, '1, 2);
    while (!(emit_active[1] && emit_index[1] > 2)) step(1);
    set_enable(1, 5, 1'b0);
    ready_pct = 70;
    wait_sent(1);
    pulse_co(1);
    wait_quiet(1);
    normal_frame(1, 20);
    set_enable(1, 5, 1'b1);

    $display("only ONU of the fallback map disabled");
    new_fallback(1, 5, 16'h0100);
    normal_frame(1, 4);
    set_enable(1, 8, 1'b0);
    count_before = stat_empty;
    fallback_frame(1, 3);
    tb_check(stat_empty == count_before + 1,
             "emptied fallback map is sent as one empty descriptor");
    set_enable(1, 8, 1'b1);
    normal_frame(1, 6);

    $display("fallback build waits while the old fallback region is read");
    new_fallback(0, 30, '1);
    normal_frame(0, 5);
    ready_pct = 3;
    pulse_fs(0);
    step(3);
    pulse_co(0);
    step(20);
    new_fallback(0, 10, '1);
    pulse_fs(0);
    step(3);
    tb_check(map_standby_busy[0], "standby region is busy while the old fallback is sent");
    fb_plan_open[0] = 1'b1;
    queue_plan(0, LR_JOB_FALLBACK, 8, '1, 0);
    step(30);
    tb_check(plan_queue.size() == 1 && map_standby_busy[0],
             "fallback plan waits for the standby region");
    ready_pct = 70;
    while (plan_queue.size() != 0 || plan_active) step(1);
    tb_check(!map_standby_busy[0], "standby region free when the plan starts");
    step(5);
    count_before = stat_fallback;
    pulse_co(0);
    wait_quiet(0);
    normal_frame(0, 4);
    fallback_frame(0, 3);
    tb_check(stat_fallback == count_before + 2, "both fallback maps are sent");
  endtask

  // cut-off at every offset around the accepted end-of-map
  task automatic run_race;
    $display("cut-off race around the end-of-map");
    for (int offset = -2; offset <= 3; offset++) begin
      for (int hold = 0; hold <= 2; hold++) begin
        integer used_count;
        integer guard;
        used_count = stat_used;
        race_hold = hold;
        race_offset = offset;
        race_accept = -1;
        race_co = -1;
        race_on <= 1'b1;
        pulse_fs(0);
        queue_plan(0, LR_JOB_MAP, $urandom_range(1, 6), '1, 2);
        guard = 0;
        while (!(race_co >= 0 && cycle > race_co + 2) && guard < 5000) begin
          step(1);
          guard++;
        end
        tb_check(guard < 5000, "race did not complete");
        race_on <= 1'b0;
        tb_check((stat_used == used_count + 1) == (offset >= 2), $sformatf(
                 "cut-off %0d cycles after the end-of-map gives used %0b",
                 offset,
                 stat_used != used_count
                 ));
        wait_quiet(0);
      end
    end
  endtask

  // random frames on both ports, with +stalls framers that stop taking descriptors for a while
  bit random_stalls = $test$plusargs("stalls");
  integer stat_stalls = 0;

  task automatic run_random(input integer frames, input integer max_cycles = 0);
    integer next_fs[NPORT];
    integer next_co[NPORT];
    integer stall_until[NPORT];
    integer done_frames;
    integer stop_cycle;
    for (int p = 0; p < NPORT; p++) begin
      next_fs[p] = cycle + $urandom_range(5, 200);
      next_co[p] = -1;
      stall_until[p] = -1;
    end
    done_frames = 0;
    stop_cycle  = (max_cycles > 0) ? cycle + max_cycles : -1;
    while (done_frames < frames && (stop_cycle < 0 || cycle < stop_cycle)) begin
      @(posedge clk);
      for (int p = 0; p < NPORT; p++) begin
        fs[p] <= 1'b0;
        co[p] <= 1'b0;
        if (next_co[p] < 0 && cycle >= next_fs[p]) begin
          fs[p] <= 1'b1;
          case ($urandom_range(
              0, 3
          ))
            0: next_co[p] = cycle + $urandom_range(3, 150);
            default: next_co[p] = cycle + $urandom_range(150, 600);
          endcase
          queue_plan(p, LR_JOB_MAP, ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 60), '1,
                     $urandom_range(1, 40));
        end else if (next_co[p] >= 0 && cycle >= next_co[p] &&
                     replay_tags[p].size() + int'(replay_due[p]) < 2) begin
          // a third cut-off while one replay runs and one waits is not supported
          co[p] <= 1'b1;
          next_co[p] = -1;
          next_fs[p] = cycle + $urandom_range(3, 200);
          done_frames++;
        end
        if ($urandom_range(0, 199) == 0)
          csr_onu_en[p*NONU+$urandom_range(0, NONU-1)] <= $urandom_range(0, 3) != 0;
        if (random_stalls) begin
          if (stall_until[p] >= 0 && cycle >= stall_until[p]) begin
            port_ready_pct[p] = -1;
            stall_until[p] = -1;
          end else if (stall_until[p] < 0 && $urandom_range(0, 1499) == 0) begin
            port_ready_pct[p] = 0;
            stall_until[p] = cycle + $urandom_range(50, 1500);
            stat_stalls++;
          end
        end
        if ($urandom_range(0, 1999) == 0 && !flip_due[p] && !fb_plan_open[p]) begin
          logic [NONU-1:0] onus;
          onus = $urandom_range(1, 16'hffff);
          fb_plan_open[p] = 1'b1;
          queue_plan(p, LR_JOB_FALLBACK, $urandom_range(0, 12), onus, 0);
        end
      end
      ready_pct = $urandom_range(0, 9) == 0 ? 10 : 75;
    end
    @(posedge clk);
    fs <= '0;
    co <= '0;
    for (int p = 0; p < NPORT; p++) port_ready_pct[p] = -1;
    if (max_cycles == 0) for (int p = 0; p < NPORT; p++) wait_quiet(p);
  endtask

  // print the rate of the last emission and replay of a port
  task automatic report_rate(input integer p);
    $display("port %0d emission: %0d descriptors in %0d cycles, %0.3f per cycle, first one %0d cycles after the start",
             p, emit_count[p], emit_span[p], real'(emit_count[p]) / real'(emit_span[p]), emit_delay[p]);
    $display("port %0d replay: %0d records in %0d cycles, %0.3f per cycle", p, replay_count[p],
             replay_span[p], real'(replay_count[p]) / real'(replay_span[p]));
  endtask

  // a lone port at full rate, two ports together, and one port beside a stalled framer
  task automatic run_full_rate;
    integer first;
    integer last;
    integer total;
    csr_onu_en <= '1;
    ready_pct = 100;
    rp_ready_pct = 100;
    plan_gap_pct = 0;

    $display("lone port at full rate");
    pulse_fs(0);
    queue_plan(0, LR_JOB_MAP, 512, '1, 0);
    wait_sent(0);
    step(4);
    pulse_co(0);
    wait_quiet(0);
    report_rate(0);
    tb_check(emit_count[0] == 512 && emit_span[0] == 512, "lone port emits one descriptor per cycle");
    tb_check(replay_count[0] == 512 && replay_span[0] == 512, "lone port replays one record per cycle");

    $display("two ports at full rate together");
    port_ready_pct[0] = 0;
    port_ready_pct[1] = 0;
    pulse_fs(0);
    pulse_fs(1);
    queue_plan(0, LR_JOB_MAP, 256, '1, 0);
    queue_plan(1, LR_JOB_MAP, 256, '1, 0);
    while (!(pend[0] && pend[1] && emit_active[0] && emit_active[1])) step(1);
    step(10);
    port_ready_pct[0] = -1;
    port_ready_pct[1] = -1;
    wait_sent(0);
    wait_sent(1);
    first = (emit_first_cycle[0] < emit_first_cycle[1]) ? emit_first_cycle[0] : emit_first_cycle[1];
    last = (eom_cycle[0] > eom_cycle[1]) ? eom_cycle[0] : eom_cycle[1];
    total = emit_count[0] + emit_count[1];
    $display("both ports: %0d descriptors in %0d cycles, %0.3f per cycle", total, last - first + 1,
             real'(total) / real'(last - first + 1));
    tb_check(total >= last - first + 1, "two ports share one descriptor per cycle");
    step(4);
    pulse_co(0);
    pulse_co(1);
    wait_quiet(0);
    wait_quiet(1);
    report_rate(0);
    report_rate(1);

    $display("full rate beside a stalled framer");
    port_ready_pct[1] = 0;
    pulse_fs(1);
    queue_plan(1, LR_JOB_MAP, 60, '1, 0);
    while (!(emit_active[1] && !emit_fallback[1])) step(1);
    step(10);
    pulse_fs(0);
    queue_plan(0, LR_JOB_MAP, 512, '1, 0);
    wait_sent(0);
    step(4);
    pulse_co(0);
    pulse_co(1);
    port_ready_pct[1] = -1;
    wait_quiet(0);
    wait_quiet(1);
    report_rate(0);
    tb_check(emit_count[0] == 512 && emit_span[0] == 512,
             "a stalled framer on one port leaves the other at one descriptor per cycle");
    ready_pct = 70;
    rp_ready_pct = 70;
    plan_gap_pct = 20;
    normal_frame(0, 20);
    normal_frame(1, 20);
  endtask

  // send the fallback map on port 0, stalling the framer once some descriptors are out
  task automatic stall_fallback(input integer sent);
    pulse_fs(0);
    step(10);
    port_ready_pct[0] = 30;
    pulse_co(0);
    while (!(emit_active[0] && emit_fallback[0] && emit_index[0] >= sent)) step(1);
  endtask

  // build a complete map on port 0 behind the stalled fallback map
  task automatic map_behind_stall;
    port_ready_pct[0] = 0;
    pulse_fs(0);
    queue_plan(0, LR_JOB_MAP, 12, '1, 2);
    while (!pend[0]) step(1);
    step(30);
  endtask

  // the fallback map held by a stalled framer around the next cut-off
  task automatic run_stall;
    integer used_before;
    integer fallback_before;
    integer wait_before;
    integer co_cycle;

    new_fallback(0, 30, '1);
    normal_frame(0, 5);

    $display("stalled fallback still running at the next cut-off");
    used_before = stat_used;
    fallback_before = stat_fallback;
    wait_before = stat_wait_emission;
    stall_fallback(4);
    map_behind_stall();
    tb_check(pend[0] && !pend_started[0] && emit_active[0] && emit_fallback[0],
             "the complete map waits for the fallback emission");
    pulse_co(0);
    step(2);
    tb_check(stat_wait_emission == wait_before + 1, "the cut-off found the map waiting");
    tb_check(stat_fallback == fallback_before + 2 && stat_used == used_before,
             "the waiting map is discarded and the fallback follows again");
    tb_check(emit_active[0] && emit_fallback[0] && emit_index[0] == 0,
             "the fallback is sent again from its first descriptor");
    port_ready_pct[0] = -1;
    wait_quiet(0);
    normal_frame(0, 8);

    $display("stalled fallback released before the next cut-off");
    used_before = stat_used;
    fallback_before = stat_fallback;
    stall_fallback(4);
    map_behind_stall();
    tb_check(pend[0] && !pend_started[0] && emit_active[0], "the complete map waits again");
    port_ready_pct[0] = -1;
    wait_sent(0);
    step(5);
    pulse_co(0);
    wait_quiet(0);
    tb_check(stat_fallback == fallback_before + 1 && stat_used == used_before + 1,
             "the map sent after the fallback ended is used");

    $display("fallback region stalled in emission across a flip");
    fallback_before = stat_fallback;
    stall_fallback(3);
    port_ready_pct[0] = 2;
    new_fallback(0, 20, '1);
    pulse_fs(0);
    step(3);
    tb_check(map_standby_busy[0], "the old active region is busy as standby while it is sent");
    fb_plan_open[0] = 1'b1;
    queue_plan(0, LR_JOB_FALLBACK, 6, '1, 0);
    step(60);
    tb_check(plan_queue.size() == 1 && map_standby_busy[0] && emit_active[0] && emit_fallback[0],
             "the fallback build waits for the stalled emission");
    co_cycle = cycle + 1;
    pulse_co(0);
    while (plan_queue.size() != 0 || plan_active) step(1);
    tb_check(plan_start_cycle > co_cycle, "the build starts after the cut-off stopped the emission");
    port_ready_pct[0] = -1;
    wait_quiet(0);
    fallback_frame(0, 5);
    tb_check(stat_fallback == fallback_before + 3, "every fallback map is sent");
    normal_frame(0, 6);
  endtask

  // reset in mid-traffic, then a frame start and plans in the first cycle after it
  task automatic run_resets(input integer rounds);
    integer used_count;
    for (int round = 0; round < rounds; round++) begin
      run_random(1000, $urandom_range(300, 3000));
      $display("reset %0d in mid-traffic at cycle %0d", round, cycle);
      rst_n <= 1'b0;
      step($urandom_range(1, 4));
      rst_n <= 1'b1;
      fs <= '1;
      step(1);
      fs <= '0;
      used_count = stat_used;
      queue_plan(0, LR_JOB_MAP, $urandom_range(1, 20), '1, 0);
      queue_plan(1, LR_JOB_FALLBACK, $urandom_range(1, 8), '1, 0);
      fb_plan_open[1] = 1'b1;
      wait_sent(0);
      pulse_co(0);
      pulse_co(1);
      wait_quiet(0);
      wait_quiet(1);
      tb_check(stat_used == used_count + 1, "map built right after reset is used");
    end
    run_random(50);
  endtask

  initial begin
    string  test_name;
    integer seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("lr_map_tb: test %s, seed %0d", test_name, seed);

    step(3);
    rst_n <= 1'b1;
    step(3);

    case (test_name)
      "directed": run_directed();
      "race": run_race();
      "random": run_random(300);
      "full_rate": run_full_rate();
      "stall": run_stall();
      "reset": run_resets(4);
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase

    $display(
        "used %0d, fallback %0d, descriptors %0d, replay records %0d, empty maps %0d, ties %0d, windows kept with ONU 0 disabled %0d",
        stat_used, stat_fallback, stat_desc, stat_replay, stat_empty, stat_tie, stat_window_kept);
    $display("maps waiting for an emission at their cut-off %0d, starts waiting for another port %0d, framer stalls %0d",
             stat_wait_emission, stat_start_wait, stat_stalls);
    if (random_stalls) tb_check(stat_wait_emission > 0, "a stalled fallback held a complete map at its cut-off");
    tb_check(stat_used > 0 && stat_replay > 0, "maps were used and replayed");
    tb_finish();
  end

  // cycle watchdog
  initial begin
    #(2.5 * 2000000);
    tb_error("watchdog expired");
    tb_finish();
  end

endmodule
