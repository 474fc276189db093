// lr_rpt unit testbench

// Per-port FIFOs of the testbench as fixed ring buffers, because Icarus has
// no arrays of queues.
`define LR_RPT_TB_RING(NAME, TYPE, DEPTH) \
  TYPE NAME``_data[NPORT][DEPTH]; \
  int NAME``_head[NPORT]; \
  int NAME``_count[NPORT]; \
  function automatic int NAME``_size(int p); \
    return NAME``_count[p]; \
  endfunction \
  task automatic NAME``_clear(int p); \
    NAME``_head[p] = 0; \
    NAME``_count[p] = 0; \
  endtask \
  task automatic NAME``_push(int p, TYPE value); \
    if (NAME``_count[p] == DEPTH) tb_error("testbench ring overflow"); \
    else begin \
      NAME``_data[p][(NAME``_head[p]+NAME``_count[p])%DEPTH] = value; \
      NAME``_count[p] = NAME``_count[p] + 1; \
    end \
  endtask \
  function automatic TYPE NAME``_front(int p); \
    return NAME``_data[p][NAME``_head[p]]; \
  endfunction \
  function automatic TYPE NAME``_pop(int p); \
    TYPE value; \
    value = NAME``_data[p][NAME``_head[p]]; \
    NAME``_head[p] = (NAME``_head[p] + 1) % DEPTH; \
    NAME``_count[p] = NAME``_count[p] - 1; \
    return value; \
  endfunction

module lr_rpt_tb #(
    parameter int NPORT  = 2,
    parameter int NALLOC = 8
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"
  `include "lr_tb_check.svh"

  localparam int USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam int HIST = 8;
  localparam int SPAN = 16;
  localparam int SWEEP_ROUND_MAX = 528384;

  // test knobs
  string test_name;
  int unsigned seed;
  int cycles;
  int gnt_pct;
  int rec_pct;
  int hot_allocs;
  int corrupt_pct;
  int lag_pct;
  int fs_to_co;
  int co_to_fs;
  int phase_jitter;
  int max_replay;
  int zero_size_pct;
  int big_size_pct;
  int start_delay_max;
  int mid_resets;
  int ready_pct;
  int busy_pct;
  bit strobes_auto;
  bit records_auto;
  bit port_busy[NPORT];
  int report_pct;
  int alloc_pct;
  bit jobs_enabled;
  int aging_limit[2];
  int hold_limit[2];
  int fallback_permille;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // pins and the internal strobes, registered as lr_top does
  logic [NPORT-1:0] fs_pin;
  logic [NPORT-1:0] co_pin;
  logic [NPORT-1:0] fs_q;
  logic [NPORT-1:0] co_q;
  logic [NPORT*LR_FNUM_W-1:0] frame_num;
  logic [NPORT-1:0] csr_bank;
  logic [NPORT*LR_RPTC_W-1:0] csr_rpt_cfg;

  logic [NPORT-1:0] st_valid;
  logic [NPORT-1:0] st_ready;
  logic [NPORT*LR_ST_W-1:0] st_data;
  logic [NPORT-1:0] rpt_fs_ready;
  logic [NPORT-1:0] arb_fs_release;
  logic [NPORT-1:0] map_rp_valid;
  logic [NPORT-1:0] rpt_rp_ready;
  logic [NPORT*LR_RP_W-1:0] map_rp_data;
  logic asg_p1_rd;
  logic [LR_PORT_W-1:0] asg_p1_port;
  logic [LR_ALLOC_W-1:0] asg_p1_index;
  logic [LR_OCC_W-1:0] rpt_p1_demand;
  logic [NPORT*LR_RPT_NREQ-1:0] rpt_req;
  logic [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;
  logic [NPORT-1:0] rpt_burst_valid;
  logic [NPORT*LR_ST_W-1:0] rpt_burst_data;
  logic [NPORT-1:0] rpt_used_valid;
  logic [NPORT*USED_W-1:0] rpt_used_data;
  logic [NPORT-1:0] used_ready;
  logic [NPORT-1:0] burst_ready;
  logic [NPORT-1:0] tme_busy;
  logic [NPORT-1:0] rpt_fs_mark;
  logic [NPORT-1:0] rpt_ev_valid;
  logic [NPORT*LR_EV_W-1:0] rpt_ev_data;
  logic rpt_init_done;

  logic [NPORT-1:0] gnt_allow;
  logic [NPORT-1:0] pass1_block;

  // The testbench decides its drives with blocking assignments at each
  // rising edge; these copies change after the edge, so the design samples
  // them one edge later without a race.
  logic [NPORT-1:0] fs_pin_d;
  logic [NPORT-1:0] st_valid_d;
  logic [NPORT*LR_ST_W-1:0] st_data_d;
  logic [NPORT-1:0] arb_fs_release_d;
  logic [NPORT-1:0] map_rp_valid_d;
  logic [NPORT*LR_RP_W-1:0] map_rp_data_d;
  logic asg_p1_rd_d;
  logic [LR_PORT_W-1:0] asg_p1_port_d;
  logic [LR_ALLOC_W-1:0] asg_p1_index_d;
  logic [NPORT-1:0] gnt_allow_d;
  logic [NPORT-1:0] pass1_block_d;
  logic [NPORT-1:0] csr_bank_d;
  logic [NPORT-1:0] co_pin_d;
  logic [NPORT-1:0] used_ready_d;
  logic [NPORT-1:0] burst_ready_d;
  logic [NPORT-1:0] tme_busy_d;


  lr_rpt #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(rpt_init_done),
      .rpt_init_done(rpt_init_done),
      .fs(fs_q),
      .co(co_q),
      .st_valid(st_valid_d),
      .st_ready(st_ready),
      .st_data(st_data_d),
      .rpt_fs_ready(rpt_fs_ready),
      .arb_fs_release(arb_fs_release_d),
      .map_rp_valid(map_rp_valid_d),
      .rpt_rp_ready(rpt_rp_ready),
      .map_rp_data(map_rp_data_d),
      .asg_p1_rd(asg_p1_rd_d),
      .asg_p1_port(asg_p1_port_d),
      .asg_p1_index(asg_p1_index_d),
      .rpt_p1_demand(rpt_p1_demand),
      .rpt_req(rpt_req),
      .rpt_gnt(rpt_gnt),
      .csr_rpt_cfg(csr_rpt_cfg),
      .csr_bank(csr_bank_d),
      .csr_frame_num(frame_num),
      .rpt_burst_valid(rpt_burst_valid),
      .rpt_burst_data(rpt_burst_data),
      .rpt_used_valid(rpt_used_valid),
      .used_ready(used_ready_d),
      .rpt_used_data(rpt_used_data),
      .burst_ready(burst_ready_d),
      .tme_busy(tme_busy_d),
      .rpt_fs_mark(rpt_fs_mark),
      .rpt_ev_valid(rpt_ev_valid),
      .rpt_ev_data(rpt_ev_data)
  );

  // slice grants with random delays, none during pass 1 of the port
  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      rpt_gnt[p*LR_RPT_NREQ+:LR_RPT_NREQ] = rpt_req[p*LR_RPT_NREQ+:LR_RPT_NREQ] &
          {LR_RPT_NREQ{gnt_allow_d[p] & ~pass1_block_d[p]}};
    end
  end

  // aging and holdover of each port's active bank
  always_comb begin
    csr_rpt_cfg = '0;
    for (int p = 0; p < NPORT; p++) begin
      csr_rpt_cfg[p*LR_RPTC_W+LR_RPTC_AGING_LSB+:16] = aging_limit[csr_bank_d[p]][15:0];
      csr_rpt_cfg[p*LR_RPTC_W+LR_RPTC_HOLD_LSB+:8]   = hold_limit[csr_bank_d[p]][7:0];
    end
  end

  // ---------------------------------------------------------------------
  // random numbers
  `include "lr_tb_random.svh"

  // ---------------------------------------------------------------------
  // reference model of the report state, applied in pin order
  typedef struct packed {
    int kind;  // 0 record, 1 FS, 2 CO
    logic [LR_ST_W-1:0] rec;
    int stamp;
    int count;
  } event_t;

  `LR_RPT_TB_RING(events, event_t, 65536)
  `LR_RPT_TB_RING(model_replay, logic [LR_RP_W-1:0], 8192)

  longint m_occ[NPORT][NALLOC];
  int m_stamp[NPORT][NALLOC];
  int m_hold[NPORT][NALLOC];
  int m_granted[NPORT][HIST][NALLOC];
  int m_used_frames[NPORT];
  bit m_used_valid[NPORT];
  int m_used_tag[NPORT];
  int m_fs_applied[NPORT];

  // pin-level counts
  int fs_count[NPORT];
  int co_count[NPORT];

  task automatic model_reset();
    for (int p = 0; p < NPORT; p++) begin
      events_clear(p);
      model_replay_clear(p);
      for (int a = 0; a < NALLOC; a++) begin
        m_occ[p][a]   = 0;
        m_stamp[p][a] = 0;
        m_hold[p][a]  = 0;
        for (int h = 0; h < HIST; h++) m_granted[p][h][a] = 0;
      end
      m_used_frames[p] = 0;
      m_used_valid[p] = 0;
      m_used_tag[p] = 0;
      m_fs_applied[p] = 0;
      fs_count[p] = 0;
      co_count[p] = 0;
    end
  endtask

  // sum of the grants of the newest lag used frames, each saturated
  function automatic longint model_recent_grants(int p, int a, int lag);
    longint sum = 0;
    for (int j = 0; j < lag; j++) begin
      int frame = m_used_frames[p] - 1 - j;
      int words;
      if (frame < 0) continue;
      words = m_granted[p][frame%HIST][a];
      sum += (words > 65535) ? 65535 : words;
    end
    return sum;
  endfunction

  task automatic model_apply_record(int p, logic [LR_ST_W-1:0] rec, int stamp);
    int a;
    int lag;
    longint occ;
    if (rec[LR_ST_KIND] != LR_ST_KIND_ALLOC || !rec[LR_ST_RPRES]) return;
    a   = int'(rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W]);
    lag = m_used_valid[p] ? ((m_used_tag[p] - int'(rec[LR_ST_FTAG_LSB+:4])) & 15) : 0;
    if (rec[LR_ST_CORRUPT] || lag >= 4) begin
      if (m_hold[p][a] < 255) m_hold[p][a]++;
      return;
    end
    occ = longint'(rec[LR_ST_OCC_LSB+:LR_OCC_W]) - model_recent_grants(p, a, lag);
    m_occ[p][a] = (occ < 0) ? 0 : occ;
    m_stamp[p][a] = stamp;
    m_hold[p][a] = 0;
  endtask

  task automatic model_apply_co(int p, int count);
    for (int i = 0; i < count; i++) begin
      logic [LR_RP_W-1:0] r = model_replay_pop(p);
      int a = int'(r[LR_ME_ALLOC_LSB+:LR_ALLOC_W]);
      int size = int'(r[LR_ME_SIZE_LSB+:LR_WORD_W]);
      if (i == 0) begin
        m_used_frames[p]++;
        for (int b = 0; b < NALLOC; b++) m_granted[p][(m_used_frames[p]-1)%HIST][b] = 0;
      end
      m_used_valid[p] = 1;
      m_used_tag[p]   = int'(r[LR_RP_FTAG_LSB+:4]);
      if (size > 0) begin
        m_occ[p][a] = (m_occ[p][a] > size) ? m_occ[p][a] - size : 0;
        m_granted[p][(m_used_frames[p]-1)%HIST][a] += size;
      end
    end
  endtask

  // apply every event up to and including the next FS barrier
  task automatic model_apply_to_fs(int p);
    while (events_size(
        p
    ) != 0) begin
      event_t e = events_pop(p);
      if (e.kind == 0) model_apply_record(p, e.rec, e.stamp);
      else if (e.kind == 2) model_apply_co(p, e.count);
      else begin
        m_fs_applied[p]++;
        return;
      end
    end
    tb_error($sformatf("port %0d: no FS barrier in the model queue", p));
  endtask

  function automatic longint model_demand(int p, int a, int frame, int bank);
    longint age = longint'(frame) - longint'(m_stamp[p][a]);
    if (age > aging_limit[bank] || age >= 32768) return 0;
    if (m_hold[p][a] > hold_limit[bank]) return 0;
    return m_occ[p][a];
  endfunction

  // ---------------------------------------------------------------------
  // strobes and frame numbers
  int strobe_timer[NPORT];
  bit next_is_fs[NPORT];
  bit fs_request[NPORT];
  bit co_request[NPORT];
  int quiet_cycles;
  bit flip_pending[NPORT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_q <= '0;
      co_q <= '0;
      frame_num <= '0;
    end else begin
      fs_q <= fs_pin_d;
      co_q <= co_pin_d;
      for (int p = 0; p < NPORT; p++) begin
        if (fs_q[p]) frame_num[p*LR_FNUM_W+:LR_FNUM_W] <= frame_num[p*LR_FNUM_W+:LR_FNUM_W] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // status records
  `LR_RPT_TB_RING(directed_records, logic [LR_ST_W-1:0], 1024)
  `LR_RPT_TB_RING(exp_used, logic [USED_W-1:0], 8192)
  `LR_RPT_TB_RING(exp_burst, logic [LR_ST_W-1:0], 8192)
  `LR_RPT_TB_RING(exp_mark, int, 1024)
  int accepted[NPORT];
  int sent[NPORT];
  int taken[NPORT];
  int marks_seen[NPORT];
  int ingest_full_events[NPORT];
  int held_cycles;
  bit used_hold[NPORT];
  bit burst_hold[NPORT];
  logic [USED_W-1:0] used_hold_data[NPORT];
  logic [LR_ST_W-1:0] burst_hold_data[NPORT];
  int same_edge_fs;
  int same_edge_co;

  function automatic logic [LR_ST_W-1:0] random_record(int p);
    logic [LR_ST_W-1:0] rec = '0;
    int tag = int'(frame_num[p*LR_FNUM_W+:LR_FNUM_W]);
    int lag = 0;
    if (chance(alloc_pct)) begin
      rec[LR_ST_KIND] = LR_ST_KIND_ALLOC;
      rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(rnd_below(hot_allocs));
      rec[LR_ST_USED_LSB+:LR_WORD_W] = LR_WORD_W'(rnd());
      rec[LR_ST_RPRES] = chance(report_pct);
      rec[LR_ST_OCC_LSB+:LR_OCC_W] = chance(5) ? LR_OCC_W'(rnd()) : LR_OCC_W'(rnd_below(6000));
      rec[LR_ST_CORRUPT] = chance(corrupt_pct);
      if (chance(lag_pct)) lag = 1 + rnd_below(6);
      rec[LR_ST_FTAG_LSB+:4] = 4'(tag - lag);
    end else begin
      rec[LR_ST_KIND] = LR_ST_KIND_BURST;
      rec[LR_ST_ONU_LSB+:LR_ONU_W] = LR_ONU_W'(rnd());
      rec[LR_ST_BSTART_LSB+:LR_WORD_W] = LR_WORD_W'(rnd());
      rec[LR_ST_VERDICT_LSB+:2] = 2'(rnd_below(3));
      rec[LR_ST_FTAG_LSB+:4] = 4'(tag);
    end
    return rec;
  endfunction

  // ---------------------------------------------------------------------
  // replay driver
  `LR_RPT_TB_RING(replay_queue, logic [LR_RP_W-1:0], 8192)
  `LR_RPT_TB_RING(directed_replay, logic [LR_RP_W-1:0], 64)
  int replays_started[NPORT];
  int replays_done[NPORT];
  int replay_left[NPORT];

  function automatic bit replay_busy(int p);
    return replays_started[p] != replays_done[p];
  endfunction

  function automatic logic [LR_RP_W-1:0] replay_record(int p, int tag, bit last);
    logic [LR_RP_W-1:0] r = '0;
    int size = 0;
    if (!chance(zero_size_pct))
      size = chance(big_size_pct) ? rnd_below(65536) : 1 + rnd_below(1500);
    r[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(rnd_below(hot_allocs));
    r[LR_ME_START_LSB+:LR_WORD_W] = LR_WORD_W'(rnd());
    r[LR_ME_SIZE_LSB+:LR_WORD_W] = LR_WORD_W'(size);
    r[LR_ME_ONU_LSB+:LR_ONU_W] = LR_ONU_W'(rnd());
    r[LR_RP_FTAG_LSB+:4] = 4'(tag);
    r[LR_RP_LAST] = last;
    r[LR_RP_BANK] = chance(50);
    return r;
  endfunction

  // build the replay of one cut-off for the model and the driver
  task automatic make_replay(int p);
    int count = 1 + rnd_below(max_replay);
    int tag = (fs_count[p] + 1) & 15;
    event_t e;
    if (directed_replay_size(p) != 0) count = directed_replay_size(p);
    for (int i = 0; i < count; i++) begin
      logic [LR_RP_W-1:0] r = replay_record(p, tag, i == count - 1);
      if (directed_replay_size(p) != 0) begin
        r = directed_replay_pop(p);
        r[LR_RP_FTAG_LSB+:4] = 4'(tag);
        r[LR_RP_LAST] = (i == count - 1);
      end else if (count == 1 && chance(30)) begin
        r[LR_ME_SIZE_LSB+:LR_WORD_W]   = '0;
        r[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = '0;
      end
      model_replay_push(p, r);
      replay_queue_push(p, r);
    end
    e.kind  = 2;
    e.rec   = '0;
    e.stamp = 0;
    e.count = count;
    events_push(p, e);
  endtask

  // ---------------------------------------------------------------------
  // job engine standing in for lr_arb and lr_asg pass 1
  bit job_pending[NPORT];
  int job_wait[NPORT];
  bit engine_busy;
  bit engine_fallback;
  int engine_port;
  int engine_index;
  int engine_tail;
  longint engine_expect[NALLOC];
  bit release_next[NPORT];
  int jobs_run[NPORT];
  int jobs_dropped[NPORT];
  int jobs_aborted[NPORT];
  int fallbacks_run[NPORT];
  int fallbacks_busy[NPORT];
  int early_releases;
  bit pipe_valid[3];
  longint pipe_expect[3];
  int pipe_port[3];
  int pipe_index[3];
  int demand_checks;
  int nonzero_demands;

  // ---------------------------------------------------------------------
  // update pairs seen back to back in the RMW pipeline
  int pair_count[4][4];
  int forwarded;
  int parked;
  logic [NPORT*LR_RPT_NREQ-1:0] refused_q;
  int requests_withdrawn;
  int requests_held;
  int held_while_parking;
  longint sweep_last[NPORT];
  longint sweep_gap_max;
  longint cycle_count;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // ---------------------------------------------------------------------
  // main cycle process
  task automatic tb_reset_state();
    model_reset();
    for (int p = 0; p < NPORT; p++) begin
      directed_records_clear(p);
      directed_replay_clear(p);
      exp_used_clear(p);
      exp_burst_clear(p);
      exp_mark_clear(p);
      sent[p] = 0;
      taken[p] = 0;
      used_hold[p] = 0;
      burst_hold[p] = 0;
      replay_queue_clear(p);
      replays_started[p] = 0;
      replays_done[p] = 0;
      replay_left[p] = 0;
      job_pending[p] = 0;
      job_wait[p] = 0;
      release_next[p] = 0;
      strobe_timer[p] = 10 + rnd_below(phase_jitter + 1);
      next_is_fs[p] = 1;
      fs_request[p] = 0;
      co_request[p] = 0;
      flip_pending[p] = 0;
    end
    engine_busy = 0;
    engine_fallback = 0;
    for (int s = 0; s < 3; s++) pipe_valid[s] = 0;
    fs_pin = '0;
    co_pin = '0;
    st_valid = '0;
    st_data = '0;
    map_rp_valid = '0;
    map_rp_data = '0;
    arb_fs_release = '0;
    asg_p1_rd = 1'b0;
    asg_p1_port = '0;
    asg_p1_index = '0;
    pass1_block = '0;
    gnt_allow = '0;
    csr_bank = '0;
    used_ready = '0;
    burst_ready = '0;
    tme_busy = '0;
  endtask

  // Copy the drives in the same process as the cycle step, after it, so that
  // the order of the two never depends on the simulator.
  always @(posedge clk) begin
    if (rst_n) cycle_step();
    drive_copies();
  end

  task automatic drive_copies();
    fs_pin_d <= fs_pin;
    co_pin_d <= co_pin;
    st_valid_d <= st_valid;
    st_data_d <= st_data;
    arb_fs_release_d <= arb_fs_release;
    map_rp_valid_d <= map_rp_valid;
    map_rp_data_d <= map_rp_data;
    asg_p1_rd_d <= asg_p1_rd;
    asg_p1_port_d <= asg_p1_port;
    asg_p1_index_d <= asg_p1_index;
    gnt_allow_d <= gnt_allow;
    pass1_block_d <= pass1_block;
    csr_bank_d <= csr_bank;
    used_ready_d <= used_ready;
    burst_ready_d <= burst_ready;
    tme_busy_d <= tme_busy;
  endtask

  task automatic cycle_step();
    // check pass 1 demand, LR_P1_LAT cycles after each read
    if (pipe_valid[2]) begin
      tb_check(rpt_p1_demand == LR_OCC_W'(pipe_expect[2]), $sformatf(
               "port %0d entry %0d: demand %0d, model %0d",
               pipe_port[2],
               pipe_index[2],
               rpt_p1_demand,
               pipe_expect[2]
               ));
      demand_checks++;
      if (pipe_expect[2] != 0) nonzero_demands++;
    end
    pipe_valid[2]  = pipe_valid[1];
    pipe_expect[2] = pipe_expect[1];
    pipe_port[2]   = pipe_port[1];
    pipe_index[2]  = pipe_index[1];
    pipe_valid[1]  = pipe_valid[0];
    pipe_expect[1] = pipe_expect[0];
    pipe_port[1]   = pipe_port[0];
    pipe_index[1]  = pipe_index[0];
    pipe_valid[0]  = asg_p1_rd && !engine_fallback;
    pipe_port[0]   = int'(asg_p1_port);
    pipe_index[0]  = int'(asg_p1_index);
    pipe_expect[0] = asg_p1_rd ? engine_expect[asg_p1_index] : 0;

    for (int p = 0; p < NPORT; p++) begin
      // register the pin strobes in the model, CO before FS
      if (co_pin[p]) begin
        co_count[p]++;
        make_replay(p);
      end
      if (fs_pin[p]) begin
        event_t e;
        exp_mark_push(p, taken[p]);
        fs_count[p]++;
        e.kind  = 1;
        e.rec   = '0;
        e.stamp = 0;
        e.count = 0;
        events_push(p, e);
      end

      // take a transferred record
      if (st_valid[p] && st_ready[p]) begin
        event_t e;
        logic [LR_ST_W-1:0] rec = st_data[p*LR_ST_W+:LR_ST_W];
        e.kind  = 0;
        e.rec   = rec;
        e.stamp = fs_count[p];
        e.count = 0;
        events_push(p, e);
        if (rec[LR_ST_KIND] == LR_ST_KIND_ALLOC) begin
          exp_used_push(p, {rec[LR_ST_USED_LSB+:LR_WORD_W], rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W]});
        end else begin
          exp_burst_push(p, rec);
        end
        accepted[p]++;
        taken[p]++;
        if (fs_pin[p]) same_edge_fs++;
        if (co_pin[p]) same_edge_co++;
      end
      if (!rpt_init_done) tb_check(!st_ready[p], "st_ready high before initialization");

      // valid and data hold until ready
      if (used_hold[p]) begin
        tb_check(rpt_used_valid[p] && rpt_used_data[p*USED_W+:USED_W] == used_hold_data[p],
                 $sformatf("port %0d: used words changed while not taken", p));
        held_cycles++;
      end
      if (burst_hold[p]) begin
        tb_check(rpt_burst_valid[p] && rpt_burst_data[p*LR_ST_W+:LR_ST_W] == burst_hold_data[p],
                 $sformatf("port %0d: burst record changed while not taken", p));
        held_cycles++;
      end
      used_hold[p] = rpt_used_valid[p] && !used_ready_d[p];
      used_hold_data[p] = rpt_used_data[p*USED_W+:USED_W];
      burst_hold[p] = rpt_burst_valid[p] && !burst_ready_d[p];
      burst_hold_data[p] = rpt_burst_data[p*LR_ST_W+:LR_ST_W];

      // The FS mark comes after every record accepted ahead of its barrier
      // has been taken, and before any record behind it.
      if (rpt_fs_mark[p]) begin
        if (exp_mark_size(p) == 0) tb_error($sformatf("port %0d: FS mark without a barrier", p));
        else begin
          int want = exp_mark_pop(p);
          tb_check(sent[p] == want, $sformatf(
                   "port %0d: FS mark after %0d records taken, barrier behind %0d", p, sent[p], want
                   ));
        end
        marks_seen[p]++;
      end

      // INGEST_FULL events
      if (rpt_ev_valid[p]) begin
        logic [LR_EV_W-1:0] ev = rpt_ev_data[p*LR_EV_W+:LR_EV_W];
        tb_check(ev[LR_EV_CODE_LSB+:4] == LR_EV_INGEST_FULL && ev[LR_EV_INDEX_LSB+:10] == 0 &&
                 ev[LR_EV_AUX_LSB+:14] == 0 && ev[LR_EV_FTAG_LSB+:4] ==
                 frame_num[p*LR_FNUM_W+:4], $sformatf("port %0d: event record %h", p, ev));
        tb_check(!st_ready[p], "INGEST_FULL while records are taken");
        ingest_full_events[p]++;
      end

      // compare the used-word and burst outputs
      if (rpt_used_valid[p] && used_ready_d[p]) begin
        sent[p]++;
        if (exp_used_size(p) == 0) tb_error($sformatf("port %0d: unexpected used words", p));
        else begin
          logic [USED_W-1:0] want = exp_used_pop(p);
          tb_check(rpt_used_data[p*USED_W+:USED_W] == want, $sformatf(
                   "port %0d: used data %h, expected %h", p, rpt_used_data[p*USED_W+:USED_W], want
                   ));
        end
      end
      if (rpt_burst_valid[p] && burst_ready_d[p]) begin
        sent[p]++;
        if (exp_burst_size(p) == 0) tb_error($sformatf("port %0d: unexpected burst record", p));
        else begin
          logic [LR_ST_W-1:0] want = exp_burst_pop(p);
          tb_check(
              rpt_burst_data[p*LR_ST_W+:LR_ST_W] == want, $sformatf(
              "port %0d: burst data %h, expected %h", p, rpt_burst_data[p*LR_ST_W+:LR_ST_W], want));
        end
      end

      // replay handshake
      if (map_rp_valid[p] && rpt_rp_ready[p]) begin
        logic [LR_RP_W-1:0] r = replay_queue_pop(p);
        tb_check(map_rp_data[p*LR_RP_W+:LR_RP_W] == r, "replay record order");
        replay_left[p]--;
        if (r[LR_RP_LAST]) begin
          replays_done[p]++;
        end
        map_rp_valid[p] = 1'b0;
      end
      if (co_q[p]) begin
        tb_check(replays_started[p] - replays_done[p] <= 1,
                 "replay of the cut-off before last finished (test traffic within limits)");
        replays_started[p]++;
      end
    end

    drive_jobs();
    drive_pins();
  endtask

  // present records, strobes and replay records for the next cycle
  task automatic drive_pins();
    for (int p = 0; p < NPORT; p++) begin
      // strobes
      fs_pin[p] = 1'b0;
      co_pin[p] = 1'b0;
      if (strobes_auto && quiet_cycles == 0) begin
        if (strobe_timer[p] > 0) strobe_timer[p]--;
        else if (next_is_fs[p]) begin
          fs_pin[p] = 1'b1;
          next_is_fs[p] = 0;
          strobe_timer[p] = fs_to_co + rnd_below(phase_jitter + 1);
        end else begin
          co_pin[p] = 1'b1;
          next_is_fs[p] = 1;
          strobe_timer[p] = co_to_fs + rnd_below(phase_jitter + 1);
        end
      end
      if (fs_request[p]) begin
        fs_pin[p] = 1'b1;
        fs_request[p] = 0;
      end
      if (co_request[p]) begin
        co_pin[p] = 1'b1;
        co_request[p] = 0;
      end

      // bank flips at FS, with other limits in the other bank
      if (fs_q[p] && flip_pending[p]) begin
        csr_bank[p] = ~csr_bank[p];
        flip_pending[p] = 0;
      end

      // status records, held until taken
      if (st_valid[p] && st_ready[p]) st_valid[p] = 1'b0;
      if (!st_valid[p]) begin
        if (directed_records_size(p) != 0) begin
          st_valid[p] = 1'b1;
          st_data[p*LR_ST_W+:LR_ST_W] = directed_records_pop(p);
        end else if (records_auto && port_busy[p] && (chance(rec_pct) || fs_pin[p] || co_pin[p])) begin
          st_valid[p] = 1'b1;
          st_data[p*LR_ST_W+:LR_ST_W] = random_record(p);
        end
      end

      // replay records of cut-offs already seen inside
      if (!map_rp_valid[p] && replay_busy(p) && replay_queue_size(p) != 0 && chance(70)) begin
        map_rp_valid[p] = 1'b1;
        map_rp_data[p*LR_RP_W+:LR_RP_W] = replay_queue_front(p);
      end

      gnt_allow[p] = chance(gnt_pct);
      used_ready[p] = chance(ready_pct);
      burst_ready[p] = chance(ready_pct);
      tme_busy[p] = chance(busy_pct);
    end
    if (quiet_cycles > 0) quiet_cycles--;
  endtask

  // run pass 1 jobs one at a time, drop a queued job at its cut-off
  task automatic drive_jobs();
    for (int p = 0; p < NPORT; p++) begin
      arb_fs_release[p] = 1'b0;
      if (release_next[p]) begin
        arb_fs_release[p] = 1'b1;
        release_next[p]   = 0;
      end
    end
    for (int p = 0; p < NPORT; p++) begin
      if (co_q[p]) begin
        if (engine_busy && !engine_fallback && engine_port == p && engine_index < NALLOC) begin
          engine_index = NALLOC;
          engine_tail  = 0;
          jobs_aborted[p]++;
        end else if (job_pending[p]) begin
          job_pending[p]  = 0;
          release_next[p] = 1;
          jobs_dropped[p]++;
          if (!rpt_fs_ready[p]) early_releases++;
          // the dropped job's records still apply to the next job
        end
      end
      if (fs_q[p]) begin
        if (job_pending[p]) tb_error($sformatf("port %0d: FS while a job is queued", p));
        job_pending[p] = 1;
        job_wait[p] = rnd_below(start_delay_max + 1);
      end
    end

    asg_p1_rd = 1'b0;
    if (engine_busy) begin
      if (engine_index < NALLOC) begin
        asg_p1_rd = 1'b1;
        asg_p1_port = LR_PORT_W'(engine_port);
        asg_p1_index = LR_ALLOC_W'(engine_index);
        engine_index++;
      end else if (engine_tail > 0) begin
        engine_tail--;
      end else begin
        engine_busy = 0;
        pass1_block[engine_port] = 1'b0;
        if (!engine_fallback) release_next[engine_port] = 1;
      end
    end else if (jobs_enabled && fallback_permille > 0 && rnd_below(1000) < fallback_permille) begin
      start_fallback(rnd_below(NPORT));
    end else if (jobs_enabled) begin
      for (int p = 0; p < NPORT; p++) begin
        if (!engine_busy && job_pending[p]) begin
          if (job_wait[p] > 0) job_wait[p]--;
          else if (rpt_fs_ready[p] && !replay_busy(p) && !fs_q[p]) begin
            start_job(p);
          end
        end
      end
    end
  endtask

  task automatic start_job(int p);
    int frame = int'(frame_num[p*LR_FNUM_W+:LR_FNUM_W]);
    int bank = int'(csr_bank[p]);
    // barriers of dropped jobs are passed on the way
    for (
        int guard = 0;
        guard < 70000 && events_size(p) != 0 && (m_fs_applied[p] % 65536) != frame;
        guard++
    ) begin
      model_apply_to_fs(p);
    end
    tb_check((m_fs_applied[p] % 65536) == frame, $sformatf(
             "port %0d: job of frame %0d at FS barrier %0d", p, frame, m_fs_applied[p]));
    for (int a = 0; a < NALLOC; a++) engine_expect[a] = model_demand(p, a, m_fs_applied[p], bank);
    job_pending[p] = 0;
    engine_busy = 1;
    engine_fallback = 0;
    engine_port = p;
    engine_index = 0;
    engine_tail = LR_P1_LAT;
    pass1_block[p] = 1'b1;
    jobs_run[p]++;
  endtask

  // A fallback-build job holds the port's slice through its pass 1 without
  // waiting for the FS barrier, so updates of the port may be in flight. Its
  // reads are not checked, because its fixed grants need no demand.
  task automatic start_fallback(int p);
    engine_busy = 1;
    engine_fallback = 1;
    engine_port = p;
    engine_index = 0;
    engine_tail = LR_P1_LAT + 5;
    pass1_block[p] = 1'b1;
    fallbacks_run[p]++;
    if (dut.op_busy[p]) fallbacks_busy[p]++;
  endtask

  // ---------------------------------------------------------------------
  // scenarios
  // Scenario steps run at falling edges, away from the cycle step, because
  // Icarus may interleave a task call with other processes of the same edge.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    tb_reset_state();
    wait_cycles(low_cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int n = 0;
    while (!rpt_init_done) begin
      @(negedge clk);
      n++;
      if (n > NALLOC + 50) begin
        tb_error("rpt_init_done did not rise");
        tb_finish();
      end
    end
  endtask

  // send one FS and its CO later, with the job run in between
  task automatic frame_manual(int gap);
    for (int p = 0; p < NPORT; p++) fs_request[p] = 1;
    wait_cycles(gap);
    for (int p = 0; p < NPORT; p++) co_request[p] = 1;
    wait_cycles(gap);
  endtask

  // let the pipelines, replays and jobs finish
  task automatic drain(int limit);
    int n = 0;
    bit busy = 1;
    while (busy && n < limit) begin
      @(negedge clk);
      n++;
      busy = engine_busy;
      for (int p = 0; p < NPORT; p++) begin
        if (job_pending[p]) busy = 1;
        if (replay_busy(p) || st_valid[p] || exp_used_size(p) != 0 || exp_burst_size(p) != 0)
          busy = 1;
        if (directed_records_size(p) != 0) busy = 1;
        if (exp_mark_size(p) != 0) busy = 1;
      end
    end
    tb_check(!busy, "traffic drained");
    if (busy) begin
      for (int p = 0; p < NPORT; p++) begin
        $display(
            "port %0d: job %0d, replay %0d/%0d, st_valid %0d, used %0d, burst %0d, fs_ready %0d, marks %0d",
            p, job_pending[p], replays_started[p], replays_done[p], st_valid[p], exp_used_size(p),
            exp_burst_size(p), rpt_fs_ready[p], exp_mark_size(p));
      end
    end
  endtask

  // one final frame whose job checks every entry
  task automatic final_check();
    int jobs_before = 0;
    strobes_auto = 0;
    records_auto = 0;
    wait_cycles(200);
    for (int p = 0; p < NPORT; p++) begin
      if (!next_is_fs[p]) begin
        co_request[p] = 1;
        next_is_fs[p] = 1;
      end
    end
    wait_cycles(200);
    drain(200000);
    start_delay_max = 10;
    for (int p = 0; p < NPORT; p++) jobs_before += jobs_run[p];
    frame_manual(NPORT * (NALLOC + 60) + 200);
    drain(200000);
    begin
      int jobs_after = 0;
      for (int p = 0; p < NPORT; p++) jobs_after += jobs_run[p];
      tb_check(jobs_after == jobs_before + NPORT, $sformatf(
               "final jobs ran (%0d of %0d)", jobs_after - jobs_before, NPORT));
    end
  endtask

  task automatic print_summary();
    for (int p = 0; p < NPORT; p++) begin
      $display("port %0d: %0d records, %0d FS, %0d jobs, %0d dropped, %0d aborted", p, accepted[p],
               fs_count[p], jobs_run[p], jobs_dropped[p], jobs_aborted[p]);
    end
    $display("demand checks %0d (%0d nonzero), early releases %0d", demand_checks, nonzero_demands,
             early_releases);
    for (int p = 0; p < NPORT; p++) begin
      if (cycle_count - sweep_last[p] > sweep_gap_max) sweep_gap_max = cycle_count - sweep_last[p];
    end
    $display("longest sweep round %0d cycles", sweep_gap_max);
    for (int p = 0; p < NPORT; p++) begin
      $display("port %0d: %0d FS marks, %0d INGEST_FULL events", p, marks_seen[p],
               ingest_full_events[p]);
      tb_check(marks_seen[p] > 0, "FS marks seen");
    end
    $display("outputs held by backpressure for %0d cycles", held_cycles);
    $display("updates parked after a refused write: %0d", parked);
    $display("refused requests raised again: %0d (%0d while their port parked a write), withdrawn: %0d",
             requests_held, held_while_parking, requests_withdrawn);
    tb_check(requests_withdrawn == 0, $sformatf("%0d refused requests withdrawn", requests_withdrawn));
    if (gnt_pct < 100 && (test_name == "random" || test_name == "b2b")) begin
      tb_check(parked > 0, "refused writes parked");
    end
    if (ready_pct < 100 && (test_name == "random" || test_name == "b2b" || test_name == "drop")) begin
      tb_check(held_cycles > 0, "backpressure held an output");
    end
    // The sweep must revisit every entry within two 50,000-cycle frames. A
    // flood that leaves the slice no idle cycle holds it to its own bound.
    if (test_name == "sweep_flood") begin
      tb_check(sweep_gap_max <= SWEEP_ROUND_MAX, $sformatf("sweep round within %0d cycles", SWEEP_ROUND_MAX));
    end else begin
      tb_check(sweep_gap_max < 100000, "sweep round within two frames");
    end
  endtask

  task automatic default_knobs();
    gnt_pct = 60;
    rec_pct = 4;
    hot_allocs = NALLOC;
    corrupt_pct = 10;
    lag_pct = 20;
    fs_to_co = 400 + NPORT * (NALLOC + 60);
    co_to_fs = 300;
    phase_jitter = 100;
    max_replay = 12;
    zero_size_pct = 15;
    big_size_pct = 3;
    start_delay_max = 40;
    mid_resets = 0;
    ready_pct = 85;
    busy_pct = 5;
    strobes_auto = 1;
    records_auto = 1;
    for (int p = 0; p < NPORT; p++) port_busy[p] = 1;
    report_pct = 80;
    alloc_pct = 85;
    jobs_enabled = 1;
    aging_limit[0] = 3;
    aging_limit[1] = 40000;
    hold_limit[0] = 2;
    hold_limit[1] = 0;
    fallback_permille = 0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    rng_state = seed * 2654435761 + 12345;
    if (rng_state == 0) rng_state = 1;
    default_knobs();
    if (!$value$plusargs("gnt=%d", gnt_pct)) gnt_pct = gnt_pct;
    if (!$value$plusargs("resets=%d", mid_resets)) mid_resets = mid_resets;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = ready_pct;
    if (!$value$plusargs("busy=%d", busy_pct)) busy_pct = busy_pct;
    for (int p = 0; p < NPORT; p++) begin
      accepted[p] = 0;
      marks_seen[p] = 0;
      ingest_full_events[p] = 0;
      jobs_run[p] = 0;
      jobs_dropped[p] = 0;
      jobs_aborted[p] = 0;
      fallbacks_run[p] = 0;
      fallbacks_busy[p] = 0;
    end
    early_releases = 0;
    same_edge_fs = 0;
    same_edge_co = 0;
    sweep_gap_max = 0;
    cycle_count = 0;
    demand_checks = 0;
    nonzero_demands = 0;
    quiet_cycles = 0;
    held_cycles = 0;
    for (int i = 0; i < 4; i++) for (int j = 0; j < 4; j++) pair_count[i][j] = 0;
    forwarded = 0;
    parked = 0;
    requests_withdrawn = 0;
    requests_held = 0;
    held_while_parking = 0;
    $display("lr_rpt_tb: test %s, seed %0d, %0d ports, %0d allocations", test_name, seed, NPORT,
             NALLOC);
    apply_reset(5);
    if (test_name == "random") run_random();
    else if (test_name == "b2b") run_b2b();
    else if (test_name == "full") run_full();
    else if (test_name == "drop") run_drop();
    else if (test_name == "wrap") run_wrap();
    else if (test_name == "hold") run_hold();
    else if (test_name == "tag") run_tag();
    else if (test_name == "first") run_first();
    else if (test_name == "alias") run_alias();
    else if (test_name == "rate") run_rate();
    else if (test_name == "rearm") run_rearm();
    else if (test_name == "sweep_flood") run_sweep_flood();
    else if (test_name == "req_hold") run_req_hold();
    else if (test_name == "barrier_rate") run_barrier_rate();
    else tb_error({"unknown test ", test_name});
    print_summary();
    tb_finish();
  end

  // random traffic, with resets in mid-traffic when asked
  task automatic run_random();
    int slice = cycles / (mid_resets + 1);
    wait_init();
    for (int r = 0; r <= mid_resets; r++) begin
      $display("random: segment %0d of %0d", r + 1, mid_resets + 1);
      for (int c = 0; c < slice; c += 1000) begin
        wait_cycles(1000);
        if (chance(20)) for (int p = 0; p < NPORT; p++) flip_pending[p] = 1;
      end
      if (r < mid_resets) begin
        $display("random: reset in mid-traffic at %0t", $time);
        apply_reset(1 + rnd_below(4));
        wait_init();
      end
    end
    final_check();
    tb_check(demand_checks > 0 && nonzero_demands > 0, "demand reads made");
    $display("records at the edge of a strobe: %0d FS, %0d CO", same_edge_fs, same_edge_co);
    tb_check(same_edge_fs > 0 && same_edge_co > 0, "records transferred at strobe edges");
  endtask

  // records on every cycle for the first cycles of each period, then few
  task automatic record_bursts(int period, int burst, int low_pct);
    for (int c = 0; c < cycles; c += period) begin
      rec_pct = 100;
      wait_cycles(burst);
      rec_pct = low_pct;
      wait_cycles(period - burst);
    end
  endtask

  // heavy traffic on two entries, every order of updates back to back
  task automatic run_b2b();
    hot_allocs = 2;
    rec_pct = 4;
    gnt_pct = 80;
    max_replay = 20;
    lag_pct = 40;
    corrupt_pct = 25;
    wait_init();
    record_bursts(500, 40, 3);
    final_check();
    $display("back-to-back pairs (older, younger): report/report %0d, report/grant %0d",
             pair_count[LR_RPT_OP_REPORT][LR_RPT_OP_REPORT],
             pair_count[LR_RPT_OP_REPORT][LR_RPT_OP_GRANT]);
    $display("  grant/report %0d, corrupt/report %0d, sweep/report %0d, grant/grant %0d",
             pair_count[LR_RPT_OP_GRANT][LR_RPT_OP_REPORT],
             pair_count[LR_RPT_OP_CORRUPT][LR_RPT_OP_REPORT],
             pair_count[LR_RPT_OP_SWEEP][LR_RPT_OP_REPORT],
             pair_count[LR_RPT_OP_GRANT][LR_RPT_OP_GRANT]);
    tb_check(pair_count[LR_RPT_OP_REPORT][LR_RPT_OP_REPORT] > 0, "report after report seen");
    tb_check(pair_count[LR_RPT_OP_REPORT][LR_RPT_OP_GRANT] > 0, "grant after report seen");
    tb_check(pair_count[LR_RPT_OP_GRANT][LR_RPT_OP_REPORT] > 0, "report after grant seen");
    tb_check(pair_count[LR_RPT_OP_CORRUPT][LR_RPT_OP_REPORT] > 0, "report after corrupt seen");
    tb_check(pair_count[LR_RPT_OP_SWEEP][LR_RPT_OP_REPORT] > 0, "report after sweep seen");
    $display("  issued one or two cycles after an update of the same entry: %0d", forwarded);
    tb_check(forwarded > 0, "updates of one entry issued back to back");
  endtask

  // hold the FS barrier until the FIFO is full, then release it
  task automatic run_full();
    int taken_before;
    int taken_full;
    int refused = 0;
    int fill_cycles = 0;
    strobes_auto = 0;
    records_auto = 0;
    wait_init();
    for (int p = 0; p < NPORT; p++) fs_request[p] = 1;
    jobs_enabled = 0;
    records_auto = 1;
    rec_pct = 100;
    wait_cycles(20);
    taken_before = accepted[0];
    while (ingest_full_events[0] == 0 && fill_cycles < 20000) begin
      @(negedge clk);
      fill_cycles++;
    end
    taken_full = accepted[0];
    $display("full: %0d records taken behind the barrier in %0d cycles", taken_full - taken_before,
             fill_cycles);
    tb_check(taken_full - taken_before >= 2000 && taken_full - taken_before <= 2048,
             "FIFO takes about its depth behind a held barrier");
    for (int c = 0; c < 2000; c++) begin
      @(negedge clk);
      if (st_valid[0] && !st_ready[0]) refused++;
    end
    $display("full: %0d of 2000 cycles refused while full", refused);
    tb_check(refused == 2000 && accepted[0] == taken_full, "st_ready stays low while the FIFO is full");
    tb_check(ingest_full_events[0] == 1, $sformatf(
             "one INGEST_FULL event on port 0 (%0d)", ingest_full_events[0]));
    // a strobe while full must still be taken
    for (int p = 0; p < NPORT; p++) co_request[p] = 1;
    wait_cycles(400);
    records_auto = 0;
    jobs_enabled = 1;
    drain(100000);
    final_check();
  endtask

  // backlog ahead of the FS barrier, so the drop releases it early
  task automatic run_drop();
    fs_to_co = 100;
    phase_jitter = 200;
    co_to_fs = 1500;
    max_replay = 4;
    start_delay_max = 400;
    wait_init();
    record_bursts(1000, 80, 2);
    gnt_pct = 60;
    start_delay_max = 10;
    final_check();
    tb_check(early_releases > 0, "a release came before its barrier reached the head");
    for (int p = 0; p < NPORT; p++) tb_check(jobs_dropped[p] > 0, "jobs were dropped");
  endtask

  // short frames until the 16-bit stamp wraps
  task automatic run_wrap();
    bit refreshed = 0;
    fs_to_co = 24;
    zero_size_pct = 100;
    co_to_fs = 24;
    phase_jitter = 0;
    max_replay = 2;
    rec_pct = 0;
    start_delay_max = 0;
    aging_limit[0] = 65535;
    aging_limit[1] = 65535;
    hold_limit[0] = 255;
    hold_limit[1] = 255;
    records_auto = 0;
    strobes_auto = 0;
    wait_init();
    wait_cycles(200);
    for (int p = 0; p < NPORT; p++) begin
      for (int a = 0; a < NALLOC; a++) begin
        logic [LR_ST_W-1:0] rec = '0;
        rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(a);
        rec[LR_ST_RPRES] = 1'b1;
        rec[LR_ST_OCC_LSB+:LR_OCC_W] = LR_OCC_W'(100000 + a);
        rec[LR_ST_FTAG_LSB+:4] = 4'(frame_num[p*LR_FNUM_W+:LR_FNUM_W]);
        directed_records_push(p, rec);
      end
    end
    wait_cycles(40 * NALLOC);
    strobes_auto = 1;
    while (fs_count[0] < 65536 + 300) begin
      wait_cycles(5000);
      if (!refreshed && fs_count[0] >= 32000) begin
        // refresh one entry so that both sides of the limit are seen later
        logic [LR_ST_W-1:0] rec = '0;
        refreshed = 1;
        rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(1);
        rec[LR_ST_RPRES] = 1'b1;
        rec[LR_ST_OCC_LSB+:LR_OCC_W] = LR_OCC_W'(777);
        rec[LR_ST_FTAG_LSB+:4] = 4'(frame_num[LR_FNUM_W-1:0]);
        directed_records_push(0, rec);
      end
      if (fs_count[0] % 8192 < 110) $display("wrap: frame %0d", fs_count[0]);
    end
    wait_cycles(40000);
    $display("wrap: port 0 at frame %0d", frame_num[LR_FNUM_W-1:0]);
    tb_check(fs_count[0] > 65536, "the stamp range wrapped");
    final_check();
  endtask

  function automatic logic [LR_ST_W-1:0] report(int a, int occ, int tag, bit corrupt);
    logic [LR_ST_W-1:0] rec = '0;
    rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(a);
    rec[LR_ST_USED_LSB+:LR_WORD_W] = LR_WORD_W'(occ / 2);
    rec[LR_ST_RPRES] = 1'b1;
    rec[LR_ST_OCC_LSB+:LR_OCC_W] = LR_OCC_W'(occ);
    rec[LR_ST_CORRUPT] = corrupt;
    rec[LR_ST_FTAG_LSB+:4] = 4'(tag);
    return rec;
  endfunction

  // one directed report on port 0, given time to reach the table
  task automatic send_report(int a, int occ, int tag, bit corrupt);
    directed_records_push(0, report(a, occ, tag, corrupt));
    wait_cycles(50);
  endtask

  // FS on every port, with time for the job to finish
  task automatic frame_open();
    for (int p = 0; p < NPORT; p++) fs_request[p] = 1;
    wait_cycles(3 * NALLOC + 100);
  endtask

  // CO on every port
  task automatic frame_close();
    for (int p = 0; p < NPORT; p++) co_request[p] = 1;
    wait_cycles(100);
  endtask

  // demand expected by the model for port 0 after the next FS
  task automatic frame_and_check(int a, longint hand_value, string what);
    frame_open();
    tb_check(pipe_valid[0] == 0 && !engine_busy, "job finished");
    begin
      longint m = model_demand(0, a, m_fs_applied[0], int'(csr_bank[0]));
      tb_check(m == hand_value, $sformatf(
               "%s: model demand %0d, worked example %0d", what, m, hand_value));
    end
    frame_close();
  endtask

  // directed knobs for one allocation on port 0, and its first report
  task automatic start_single(int a);
    strobes_auto = 0;
    records_auto = 0;
    max_replay = 1;
    zero_size_pct = 100;
    aging_limit[0] = 1000;
    hold_limit[0] = 10;
    wait_init();
    send_report(a, 1000, 0, 0);
  endtask

  // holdover count against its limit
  task automatic run_hold();
    strobes_auto   = 0;
    records_auto   = 0;
    hold_limit[0]  = 2;
    aging_limit[0] = 100;
    zero_size_pct  = 100;
    wait_init();
    send_report(3, 100, 0, 0);
    frame_and_check(3, 100, "good report");
    for (int i = 0; i < 3; i++) begin
      send_report(3, 999, 1 + i, 1);
      frame_and_check(3, (i < 2) ? 100 : 0, $sformatf("corrupted report %0d", i + 1));
    end
    send_report(3, 50, 4, 0);
    frame_and_check(3, 50, "good report after holdover");
    final_check();
  endtask

  // grants of the cut-off before a late report are not given back
  task automatic run_tag();
    logic [LR_RP_W-1:0] r = '0;
    start_single(5);
    frame_and_check(5, 1000, "first report");
    // the map used for frame 3 grants 300 words to allocation 5
    frame_open();
    r[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = 5;
    r[LR_ME_SIZE_LSB+:LR_WORD_W]   = 300;
    directed_replay_push(0, r);
    frame_close();
    // a report of frame 2 that arrives after that cut-off
    send_report(5, 900, 2, 0);
    frame_and_check(5, 600, "report one frame behind");
    send_report(5, 900, 4, 0);
    frame_and_check(5, 900, "report of the newest used frame");
    send_report(5, 400, 1, 0);
    frame_and_check(5, 900, "report four frames behind counts as corrupted");
    final_check();
  endtask

  // a history slot 16 frames old must not count for a new frame of its tag
  task automatic run_alias();
    logic [LR_RP_W-1:0] r = '0;
    start_single(6);
    r[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = 6;
    r[LR_ME_SIZE_LSB+:LR_WORD_W]   = 500;
    directed_replay_push(0, r);
    frame_and_check(6, 1000, "report before the grant");
    for (int f = 0; f < 16; f++) frame_manual(3 * NALLOC + 100);
    // v is now frame 18, which has the tag of the granted frame 2
    send_report(6, 900, 1, 0);
    frame_and_check(6, 900, "report one frame behind a frame without grants");
    final_check();
  endtask

  // records accepted and handed on per cycle over a window, per busy port
  real rate_in[NPORT];
  real rate_out[NPORT];

  task automatic measure_rate(string what, int window);
    int accepted_before[NPORT];
    int sent_before[NPORT];
    for (int p = 0; p < NPORT; p++) begin
      accepted_before[p] = accepted[p];
      sent_before[p] = sent[p];
    end
    wait_cycles(window);
    for (int p = 0; p < NPORT; p++) begin
      rate_in[p]  = real'(accepted[p] - accepted_before[p]) / real'(window);
      rate_out[p] = real'(sent[p] - sent_before[p]) / real'(window);
      if (port_busy[p]) begin
        $display("rate: %s, port %0d: %0d accepted (%0.3f per cycle), %0d handed on (%0.3f per cycle) in %0d cycles",
                 what, p, accepted[p] - accepted_before[p], rate_in[p], sent[p] - sent_before[p],
                 rate_out[p], window);
      end
    end
  endtask

  // run the queued jobs, so that every FS barrier is released
  task automatic release_all();
    int n = 0;
    bit waiting = 1;
    jobs_enabled = 1;
    while (waiting && n < 20 * NPORT * NALLOC + 2000) begin
      @(negedge clk);
      n++;
      waiting = engine_busy;
      for (int p = 0; p < NPORT; p++) if (job_pending[p]) waiting = 1;
    end
    tb_check(!waiting, "queued jobs ran");
    wait_cycles(20);
  endtask

  // One port offers a record in every cycle while the others are idle, then
  // every port does. The rates are measured behind a held FS barrier, where
  // only the ingest moves, and then while the records drain.
  task automatic run_rate();
    strobes_auto = 0;
    records_auto = 0;
    gnt_pct = 100;
    ready_pct = 100;
    busy_pct = 0;
    rec_pct = 100;
    start_delay_max = 0;
    report_pct = 0;
    wait_init();
    wait_cycles(20);

    // one busy port, barrier held
    for (int p = 0; p < NPORT; p++) port_busy[p] = (p == 0);
    jobs_enabled = 0;
    for (int p = 0; p < NPORT; p++) fs_request[p] = 1;
    wait_cycles(10);
    records_auto = 1;
    wait_cycles(50);
    measure_rate("one port, barrier held", 1500);
    tb_check(rate_in[0] >= 0.99, $sformatf("one port accepted %0.3f records per cycle", rate_in[0]));

    // one busy port draining records without a report, then reports only
    release_all();
    measure_rate("one port, no reports", 1500);
    tb_check(rate_in[0] >= 0.95 && rate_out[0] >= 0.95, $sformatf(
             "one port without reports took %0.3f and handed on %0.3f per cycle", rate_in[0], rate_out[0]));
    // empty the FIFO, then offer reports, which drain at one in two cycles
    records_auto = 0;
    for (int n = 0; n < 20000 && accepted[0] != sent[0]; n++) @(negedge clk);
    tb_check(accepted[0] == sent[0], "port 0 drained before the reports");
    report_pct = 100;
    alloc_pct = 100;
    records_auto = 1;
    wait_cycles(50);
    measure_rate("one port, reports, FIFO with room", 1500);
    tb_check(rate_in[0] >= 1.0, $sformatf(
             "one port accepted %0.3f reports per cycle while its FIFO had room", rate_in[0]));
    wait_cycles(3000);
    measure_rate("one port, reports only", 2000);
    tb_check(rate_out[0] >= 0.5, $sformatf(
             "one port applied %0.3f reports per cycle", rate_out[0]));
    records_auto = 0;
    for (int p = 0; p < NPORT; p++) co_request[p] = 1;
    drain(100000);

    // every port busy, barriers held
    report_pct = 0;
    alloc_pct = 85;
    for (int p = 0; p < NPORT; p++) port_busy[p] = 1;
    jobs_enabled = 0;
    for (int p = 0; p < NPORT; p++) fs_request[p] = 1;
    wait_cycles(10);
    records_auto = 1;
    wait_cycles(50);
    measure_rate("every port, barriers held", 1000);
    for (int p = 0; p < NPORT; p++) begin
      tb_check(rate_in[p] >= 0.25, $sformatf("port %0d accepted %0.3f records per cycle", p, rate_in[p]));
    end

    // every port draining, without reports and then with reports only
    release_all();
    wait_cycles(500);
    measure_rate("every port, no reports", 2000);
    for (int p = 0; p < NPORT; p++) begin
      tb_check(rate_out[p] >= 0.24, $sformatf("port %0d handed on %0.3f records per cycle", p, rate_out[p]));
    end
    report_pct = 100;
    alloc_pct = 100;
    wait_cycles(8000);
    measure_rate("every port, reports only", 2000);
    for (int p = 0; p < NPORT; p++) begin
      tb_check(rate_out[p] >= 0.2, $sformatf("port %0d applied %0.3f reports per cycle", p, rate_out[p]));
    end
    records_auto = 0;
    for (int p = 0; p < NPORT; p++) co_request[p] = 1;
    wait_cycles(100);
    drain(200000);
    report_pct = 80;
    final_check();
  endtask

  // wait until port 0 has refused records for 200 cycles in a row
  task automatic wait_refused(string what);
    int low = 0;
    int n = 0;
    while (low < 200 && n < 20000) begin
      @(negedge clk);
      n++;
      if (st_valid[0] && !st_ready[0]) low++;
      else low = 0;
    end
    tb_check(low >= 200, $sformatf("%s: port 0 refused records", what));
  endtask

  // let port 0 drain until it holds about the given number of records, then stop its outputs
  task automatic drain_to(int level);
    int n = 0;
    records_auto = 0;
    ready_pct = 100;
    while (accepted[0] - sent[0] > level && n < 20000) begin
      @(negedge clk);
      n++;
    end
    ready_pct = 0;
    wait_cycles(10);
    $display("rearm: port 0 holds about %0d records", accepted[0] - sent[0]);
  endtask

  // INGEST_FULL is raised when the FIFO fills and armed again only at half its depth
  task automatic run_rearm();
    strobes_auto = 0;
    records_auto = 0;
    rec_pct = 100;
    alloc_pct = 100;
    report_pct = 0;
    for (int p = 0; p < NPORT; p++) port_busy[p] = (p == 0);
    wait_init();
    jobs_enabled = 0;
    for (int p = 0; p < NPORT; p++) fs_request[p] = 1;
    wait_cycles(10);
    records_auto = 1;
    wait_refused("first filling");
    tb_check(ingest_full_events[0] == 1, $sformatf("%0d events after the first filling", ingest_full_events[0]));

    // release the barrier, drain to above half the depth and fill again
    jobs_enabled = 1;
    drain_to(1200);
    records_auto = 1;
    wait_refused("refilling from above half");
    tb_check(ingest_full_events[0] == 1, $sformatf("%0d events after refilling from above half",
                                                   ingest_full_events[0]));

    // drain below half the depth and fill again
    drain_to(900);
    records_auto = 1;
    wait_refused("refilling from below half");
    tb_check(ingest_full_events[0] == 2, $sformatf("%0d events after refilling from below half",
                                                   ingest_full_events[0]));

    records_auto = 0;
    ready_pct = 100;
    for (int p = 0; p < NPORT; p++) co_request[p] = 1;
    wait_cycles(100);
    drain(100000);
    report_pct = 80;
    alloc_pct = 85;
    final_check();
  endtask

  // a record offered from the first cycle after reset
  task automatic run_first();
    int waited = 0;
    strobes_auto = 0;
    records_auto = 0;
    for (int r = 0; r < 2; r++) begin
      if (r == 1) apply_reset(3);
      directed_records_push(0, report(2, 4321, 0, 0));
      waited = 0;
      while (!rpt_init_done) begin
        @(negedge clk);
        waited++;
        tb_check(!(st_valid[0] && st_ready[0]), "no transfer before initialization");
      end
      $display("first: rpt_init_done after %0d cycles", waited);
      tb_check(waited == NALLOC, $sformatf(
               "rpt_init_done after %0d cycles, expected %0d", waited, NALLOC));
      wait_cycles(50);
      frame_and_check(2, 4321, "record offered at reset");
    end
    final_check();
  endtask

  // Observe updates of one entry that follow each other closely: the
  // younger one is the next update of its port on that entry, issued at most
  // 12 cycles after the older one. Those issued one or two cycles after it
  // take the older result by forwarding.
  int last_kind[NPORT];
  int last_addr[NPORT];
  longint last_issue[NPORT];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int gp = 0; gp < NPORT; gp++) begin
        sweep_last[gp] = cycle_count;
        last_issue[gp] = -100;
      end
    end else begin
      for (int gp = 0; gp < NPORT; gp++) begin
        if (dut.u_rmw.sweep_done[gp] && dut.u_rmw.sweep_addr_q[gp*$clog2(NALLOC)+:$clog2(NALLOC)] == '0) begin
          if (cycle_count - sweep_last[gp] > sweep_gap_max) begin
            sweep_gap_max = cycle_count - sweep_last[gp];
          end
          sweep_last[gp] = cycle_count;
        end
      end
      if (dut.u_rmw.s3_park) parked++;
      if (dut.u_rmw.s0_issue && !dut.u_rmw.park_issue) begin
        int gp;
        gp = int'(dut.u_rmw.s0_port);
        if (last_issue[gp] >= cycle_count - 12 && last_addr[gp] == int'(dut.u_rmw.s0_addr)) begin
          pair_count[last_kind[gp]][int'(dut.u_rmw.s0_kind)]++;
          if (last_issue[gp] >= cycle_count - 2) forwarded++;
        end
        last_kind[gp] = int'(dut.u_rmw.s0_kind);
        last_addr[gp] = int'(dut.u_rmw.s0_addr);
        last_issue[gp] = cycle_count;
      end
    end
  end

  // A slice request that is refused must be raised again on the same line in
  // the next cycle, until it is granted, as the slice arbiter's bound assumes.

  always @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      for (int line = 0; line < NPORT * LR_RPT_NREQ; line++) begin
        if (refused_q[line] && !rpt_req[line]) begin
          requests_withdrawn++;
          if (requests_withdrawn <= 10) begin
            $display("ERROR %0t: port %0d: request line %0d withdrawn without a grant", $time,
                     line / LR_RPT_NREQ, line % LR_RPT_NREQ);
          end
        end
        if (refused_q[line] && rpt_req[line]) begin
          requests_held++;
          if (dut.u_rmw.s3_park && int'(dut.u_rmw.s3_port) == line / LR_RPT_NREQ) held_while_parking++;
        end
      end
      refused_q <= rpt_req & ~rpt_gnt;
    end
  end

  // count the flood of port 0 from 20,000 cycles after its FS to 1,000 before its CO
  bit flood_count_on;
  longint flood_cycles;
  longint flood_taken;
  longint forced_visits;

  always @(posedge clk) begin
    if (rst_n && flood_count_on) begin
      if (!next_is_fs[0] && strobe_timer[0] <= fs_to_co - 20000 && strobe_timer[0] >= 1000 && st_valid[0]) begin
        flood_cycles++;
        if (st_ready[0]) flood_taken++;
      end
      if (dut.u_rmw.sweep_issue[0] && dut.u_rmw.sweep_urgent[0]) forced_visits++;
    end
  end

  // One port offers a report in every cycle through frames of 50,000 cycles,
  // so that its slice is idle only around the barriers. Each window from
  // 20,000 cycles after an FS to 1,000 cycles before its CO must take at
  // least half as many reports as it has cycles, rounded down. With +hot=N
  // the reports come from allocations 0 to N-1 only, and the grants of the
  // others (up to +replay=N per cut-off) leave history for the sweep to empty.
  task automatic run_sweep_flood();
    longint window_start_cycles;
    longint window_start_taken;
    int short_windows = 0;
    gnt_pct = 100;
    ready_pct = 100;
    busy_pct = 0;
    rec_pct = 100;
    report_pct = 100;
    alloc_pct = 100;
    corrupt_pct = 0;
    lag_pct = 0;
    start_delay_max = 0;
    phase_jitter = 0;
    fs_to_co = 45000;
    co_to_fs = 5000;
    if (!$value$plusargs("hot=%d", hot_allocs)) hot_allocs = NALLOC;
    if (!$value$plusargs("replay=%d", max_replay)) max_replay = max_replay;
    for (int p = 0; p < NPORT; p++) port_busy[p] = (p == 0);
    flood_cycles = 0;
    flood_taken = 0;
    forced_visits = 0;
    wait_init();
    flood_count_on = 1;
    for (int f = 0; f < 14; f++) begin
      window_start_cycles = flood_cycles;
      window_start_taken = flood_taken;
      wait_cycles(50000);
      $display("sweep_flood: frame %0d, %0d of %0d cycles took a report (%0.4f), %0d late sweep visits so far",
               f + 1, flood_taken - window_start_taken, flood_cycles - window_start_cycles,
               real'(flood_taken - window_start_taken) / real'(flood_cycles - window_start_cycles),
               forced_visits);
      if (flood_taken - window_start_taken < (flood_cycles - window_start_cycles) / 2) short_windows++;
    end
    flood_count_on = 0;
    $display("sweep_flood: %0d reports in %0d cycles (%0.4f), %0d windows below one in two, %0d late sweep visits",
             flood_taken, flood_cycles, real'(flood_taken) / real'(flood_cycles), short_windows,
             forced_visits);
    tb_check(short_windows == 0, $sformatf("%0d windows took fewer reports than one in two cycles",
                                           short_windows));
    final_check();
  endtask

  // Reports flow on every port while fallback-build jobs hold a port's slice
  // with its updates in flight, so that refused writes fill the park while a
  // new read of the port waits for its grant. Slices are granted at once
  // outside pass 1, as lr_arb does.
  task automatic run_req_hold();
    gnt_pct = 100;
    rec_pct = 30;
    report_pct = 100;
    alloc_pct = 90;
    max_replay = 20;
    fallback_permille = 20;
    wait_init();
    for (int c = 0; c < cycles; c += 1000) wait_cycles(1000);
    fallback_permille = 0;
    final_check();
    for (int p = 0; p < NPORT; p++) begin
      $display("req_hold: port %0d: %0d fallback-build jobs, %0d with updates in flight", p,
               fallbacks_run[p], fallbacks_busy[p]);
      tb_check(fallbacks_busy[p] > 0, "fallback-build jobs started with updates in flight");
    end
    tb_check(requests_held > 0, "refused requests seen");
    tb_check(held_while_parking > 0, "refused requests held while their port parked a write");
  endtask

  // Sliding windows of 4,000 cycles, per port: the records accepted, and
  // whether the FIFO filled or a barrier entered in the window.
  localparam int RATE_WINDOW = 4000;
  bit rate_count_on;
  bit rate_ring[NPORT][RATE_WINDOW];
  int rate_sum[NPORT];
  longint rate_cycles;
  longint rate_full_last[NPORT];
  longint rate_fs_last[NPORT];
  longint rate_co_last[NPORT];
  int rate_min[NPORT];
  int rate_windows[NPORT];
  int rate_short[NPORT];
  int rate_fs_windows[NPORT];
  int rate_co_windows[NPORT];

  always @(posedge clk) begin
    if (rst_n && rate_count_on) begin
      for (int p = 0; p < NPORT; p++) begin
        bit taken_now;
        int slot;
        taken_now = st_valid_d[p] && st_ready[p];
        slot = int'(rate_cycles % RATE_WINDOW);
        rate_sum[p] += int'(taken_now) - int'(rate_ring[p][slot]);
        rate_ring[p][slot] = taken_now;
        if (dut.fifo_full[p]) rate_full_last[p] = rate_cycles;
        if (fs_q[p]) rate_fs_last[p] = rate_cycles;
        if (co_q[p]) rate_co_last[p] = rate_cycles;
        if (rate_cycles >= RATE_WINDOW - 1 && rate_cycles - rate_full_last[p] >= RATE_WINDOW) begin
          rate_windows[p]++;
          if (rate_sum[p] < rate_min[p]) rate_min[p] = rate_sum[p];
          if (rate_sum[p] < RATE_WINDOW / 4) begin
            rate_short[p]++;
            if (rate_short[p] <= 5) begin
              $display("barrier_rate: port %0d: %0d records in the window ending at cycle %0d (FS %0d, CO %0d cycles before)",
                       p, rate_sum[p], rate_cycles, rate_cycles - rate_fs_last[p],
                       rate_cycles - rate_co_last[p]);
            end
          end
          if (rate_cycles - rate_fs_last[p] < RATE_WINDOW) rate_fs_windows[p]++;
          if (rate_cycles - rate_co_last[p] < RATE_WINDOW) rate_co_windows[p]++;
        end
      end
      rate_cycles++;
    end
  end

  // Every port offers a used-word record in every cycle through frames with
  // their jobs and replays. Every window of 4,000 cycles in which the port's
  // FIFO did not fill must take at least one record in four cycles, also the
  // windows that hold the port's FS or CO barrier.
  task automatic run_barrier_rate();
    gnt_pct = 100;
    ready_pct = 100;
    busy_pct = 0;
    rec_pct = 100;
    report_pct = 0;
    alloc_pct = 100;
    start_delay_max = 0;
    fs_to_co = 12000;
    co_to_fs = 3000;
    phase_jitter = 4000;
    max_replay = 40;
    for (int p = 0; p < NPORT; p++) begin
      rate_sum[p] = 0;
      rate_full_last[p] = -RATE_WINDOW;
      rate_fs_last[p] = -RATE_WINDOW;
      rate_co_last[p] = -RATE_WINDOW;
      rate_min[p] = RATE_WINDOW;
      rate_windows[p] = 0;
      rate_short[p] = 0;
      rate_fs_windows[p] = 0;
      rate_co_windows[p] = 0;
      for (int c = 0; c < RATE_WINDOW; c++) rate_ring[p][c] = 0;
    end
    rate_cycles = 0;
    wait_init();
    wait_cycles(2000);
    rate_count_on = 1;
    for (int c = 0; c < cycles; c += 10000) begin
      wait_cycles(10000);
      $display("barrier_rate: %0d cycles", c + 10000);
    end
    rate_count_on = 0;
    for (int p = 0; p < NPORT; p++) begin
      $display("barrier_rate: port %0d: %0d windows without a full FIFO (%0d with an FS, %0d with a CO), fewest records %0d, %0d windows below %0d",
               p, rate_windows[p], rate_fs_windows[p], rate_co_windows[p], rate_min[p], rate_short[p],
               RATE_WINDOW / 4);
      tb_check(rate_fs_windows[p] > 0 && rate_co_windows[p] > 0, $sformatf(
               "port %0d: windows with an FS and with a CO measured", p));
      tb_check(rate_short[p] == 0, $sformatf("port %0d: %0d windows below %0d records", p,
                                              rate_short[p], RATE_WINDOW / 4));
    end
    final_check();
  endtask

  // stop a hung test
  `include "lr_tb_watchdog.svh"
  initial run_watchdog(20000000);

endmodule
