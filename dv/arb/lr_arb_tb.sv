// lr_arb unit testbench
`timescale 1ns / 1ps

module lr_arb_tb;

  localparam integer NPORT = 4;
  localparam integer NALLOC = 32;
  localparam integer FILL = 9;
  localparam integer NREQ = 3;
  localparam integer BOUND = NALLOC + FILL + NREQ - 1;
  localparam integer NSRC = 2 * NPORT * NREQ;

  `include "lr_defs.vh"
  `include "lr_tb_check.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // stimulus, driven at the falling edge
  logic init_done = 1'b0;
  logic [NPORT-1:0] fs = '0;
  logic [NPORT-1:0] co = '0;
  logic [NPORT-1:0] csr_bank = '0;
  logic [NPORT*LR_FNUM_W-1:0] csr_frame_num = '0;
  logic [NPORT*LR_DTAG_W-1:0] csr_dba_tag = '0;
  logic [NPORT-1:0] csr_dba_first = '0;
  logic [NPORT-1:0] csr_fbj_req = '0;
  logic [NPORT-1:0] rpt_fs_ready;
  logic [NPORT-1:0] map_replay_busy;
  logic [NPORT-1:0] map_standby_busy = '0;
  logic bpl_busy;
  logic asg_busy = 1'b0;
  logic [2:0] asg_pass = LR_PASS_IDLE;
  logic asg_pass1_done = 1'b0;
  logic asg_job_done = 1'b0;
  logic [NPORT*LR_CFG_NREQ-1:0] cfg_req = '0;
  logic [NPORT*LR_RPT_NREQ-1:0] rpt_req = '0;

  wire job_start;
  wire [LR_PORT_W-1:0] job_port;
  wire job_kind;
  wire job_bank;
  wire [LR_FNUM_W-1:0] job_frame;
  wire [LR_DTAG_W-1:0] job_dba_tag;
  wire job_dba_first;
  wire job_abort;
  wire [NPORT-1:0] arb_fs_release;
  wire [2*NPORT-1:0] arb_bank_use;
  wire [NPORT*LR_CFG_NREQ-1:0] cfg_gnt;
  wire [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;

  lr_arb #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .fs(fs),
      .co(co),
      .csr_bank(csr_bank),
      .csr_frame_num(csr_frame_num),
      .csr_dba_tag(csr_dba_tag),
      .csr_dba_first(csr_dba_first),
      .csr_fbj_req(csr_fbj_req),
      .rpt_fs_ready(rpt_fs_ready),
      .map_replay_busy(map_replay_busy),
      .bpl_busy(bpl_busy),
      .map_standby_busy(map_standby_busy),
      .asg_busy(asg_busy),
      .asg_pass(asg_pass),
      .asg_pass1_done(asg_pass1_done),
      .asg_job_done(asg_job_done),
      .job_start(job_start),
      .job_port(job_port),
      .job_kind(job_kind),
      .job_bank(job_bank),
      .job_frame(job_frame),
      .job_dba_tag(job_dba_tag),
      .job_dba_first(job_dba_first),
      .job_abort(job_abort),
      .arb_fs_release(arb_fs_release),
      .arb_bank_use(arb_bank_use),
      .cfg_req(cfg_req),
      .cfg_gnt(cfg_gnt),
      .rpt_req(rpt_req),
      .rpt_gnt(rpt_gnt)
  );

  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------
  // Environment models

  // engine: pass lengths near NALLOC, pass 1 never longer than NALLOC + FILL
  integer eng_left = 0;
  logic   eng_kind = 1'b0;
  logic   eng_draining = 1'b0;
  logic   plan_open = 1'b0;
  integer plan_left = 0;
  logic   bpl_hold = 1'b0;

  assign bpl_busy = plan_open || bpl_hold;

  always @(posedge clk) begin
    asg_pass1_done <= 1'b0;
    asg_job_done   <= 1'b0;
    if (!rst_n) begin
      asg_busy <= 1'b0;
      asg_pass <= LR_PASS_IDLE;
      eng_draining <= 1'b0;
      eng_left <= 0;
      plan_open <= 1'b0;
    end else if (job_start) begin
      asg_busy <= 1'b1;
      asg_pass <= LR_PASS_1;
      eng_kind <= job_kind;
      eng_draining <= 1'b0;
      eng_left <= NALLOC + $urandom_range(0, FILL) - 1;
      if (job_kind == LR_JOB_FALLBACK) begin
        plan_open <= 1'b1;
        plan_left <= -1;
      end
    end else if (asg_busy) begin
      if (job_abort) begin
        eng_draining <= 1'b1;
        asg_pass <= LR_PASS_IDLE;
        eng_left <= $urandom_range(1, 3);
        plan_left <= 0;
      end else if (eng_draining) begin
        if (eng_left == 0) begin
          asg_busy <= 1'b0;
          asg_job_done <= 1'b1;
          eng_draining <= 1'b0;
        end else begin
          eng_left <= eng_left - 1;
        end
      end else if (eng_left > 0) begin
        eng_left <= eng_left - 1;
      end else begin
        case (asg_pass)
          LR_PASS_1: begin
            asg_pass1_done <= 1'b1;
            if (eng_kind == LR_JOB_FALLBACK) begin
              asg_pass <= LR_PASS_IDLE;
              asg_busy <= 1'b0;
              asg_job_done <= 1'b1;
              plan_left <= $urandom_range(5, 60);
            end else begin
              asg_pass <= LR_PASS_2;
              eng_left <= NALLOC + $urandom_range(0, 6) - 1;
            end
          end
          LR_PASS_2: begin
            asg_pass <= LR_PASS_3;
            eng_left <= NALLOC + $urandom_range(0, 6) - 1;
          end
          LR_PASS_3: begin
            // pass 4 opens a plan and waits for the planner
            if (!bpl_busy) begin
              asg_pass  <= LR_PASS_4;
              plan_open <= 1'b1;
              plan_left <= -1;
              eng_left  <= NALLOC + $urandom_range(0, 6) - 1;
            end
          end
          default: begin
            asg_pass <= LR_PASS_IDLE;
            asg_busy <= 1'b0;
            asg_job_done <= 1'b1;
            plan_left <= $urandom_range(5, 60);
          end
        endcase
      end
    end
    if (plan_open && plan_left > 0) begin
      plan_left <= plan_left - 1;
    end else if (plan_open && plan_left == 0) begin
      plan_open <= 1'b0;
    end
  end

  // status ingest: each barrier becomes ready some cycles after its FS
  localparam integer BARRIER_MAX = 16;
  integer barrier_ready[NPORT][BARRIER_MAX];
  integer barrier_count[NPORT];
  integer ready_delay_max = 20;
  initial rpt_fs_ready = '0;

  task automatic update_barriers;
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        barrier_count[p] = 0;
        rpt_fs_ready[p] <= 1'b0;
      end
      return;
    end
    for (int p = 0; p < NPORT; p++) begin
      if (rst_n && arb_fs_release[p]) begin
        if (barrier_count[p] == 0)
          tb_error($sformatf("port %0d released a barrier it never set", p));
        else begin
          for (int i = 1; i < BARRIER_MAX; i++) barrier_ready[p][i-1] = barrier_ready[p][i];
          barrier_count[p]--;
        end
      end
      if (fs[p]) begin
        barrier_ready[p][barrier_count[p]] = cycle + $urandom_range(1, ready_delay_max + 1);
        barrier_count[p]++;
      end
      rpt_fs_ready[p] <= barrier_count[p] > 0 && barrier_ready[p][0] <= cycle + 1;
    end
  endtask

  // replay after each cut-off
  integer replay_left[NPORT];
  integer replay_max = 60;
  logic [NPORT-1:0] replay_q = '0;
  initial for (int p = 0; p < NPORT; p++) replay_left[p] = 0;
  always @(posedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (!rst_n) begin
        replay_left[p] <= 0;
        replay_q[p] <= 1'b0;
      end else if (co[p]) begin
        replay_left[p] <= $urandom_range(0, replay_max);
        replay_q[p] <= 1'b1;
      end else if (replay_left[p] > 0) begin
        replay_left[p] <= replay_left[p] - 1;
      end else begin
        replay_q[p] <= 1'b0;
      end
    end
  end
  assign map_replay_busy = replay_q | co;

  // frame state, valid from the cycle after FS
  integer frame_count[NPORT];
  initial for (int p = 0; p < NPORT; p++) frame_count[p] = 0;
  always @(posedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (fs[p]) begin
        frame_count[p] = frame_count[p] + 1;
        csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W] <= frame_count[p][LR_FNUM_W-1:0];
        csr_dba_tag[p*LR_DTAG_W+:LR_DTAG_W] <= frame_count[p][LR_DTAG_W+1:2];
        csr_dba_first[p] <= frame_count[p][1:0] == 2'd0;
        if ($urandom_range(0, 3) == 0) csr_bank[p] <= ~csr_bank[p];
      end
    end
  end

  // slice requesters hold each request until granted
  integer req_rate = 30;
  logic   saturate = 1'b0;
  always @(posedge clk) begin
    for (int i = 0; i < NPORT * NREQ; i++) begin
      if (!rst_n) begin
        cfg_req[i] <= 1'b0;
        rpt_req[i] <= 1'b0;
      end else if (cfg_gnt[i] || !cfg_req[i])
        cfg_req[i] <= saturate || ($urandom_range(0, 99) < req_rate);
      if (rst_n && (rpt_gnt[i] || !rpt_req[i]))
        rpt_req[i] <= saturate || ($urandom_range(0, 99) < req_rate);
    end
  end

  // ---------------------------------------------------------------------
  // Reference model of the job queue and the arbiters

  typedef struct packed {
    integer port;
    logic kind;
    logic bank;
    logic [LR_FNUM_W-1:0] frame;
    logic [LR_DTAG_W-1:0] dtag;
    logic dfirst;
  } job_t;

  localparam integer QUEUE_MAX = 16;
  job_t ref_queue[QUEUE_MAX];
  integer ref_count = 0;

  // remove one queued job, keeping the order
  task automatic ref_delete(input integer index);
    for (int i = index + 1; i < ref_count; i++) ref_queue[i-1] = ref_queue[i];
    ref_count--;
  endtask

  // fields of a queued job
  function automatic logic ref_kind(input integer index);
    job_t job;
    job = ref_queue[index];
    return job.kind;
  endfunction

  function automatic integer ref_port(input integer index);
    job_t job;
    job = ref_queue[index];
    return job.port;
  endfunction

  function automatic logic ref_bank(input integer index);
    job_t job;
    job = ref_queue[index];
    return job.bank;
  endfunction

  // append a job
  task automatic ref_push(input job_t job);
    ref_queue[ref_count] = job;
    ref_count++;
  endtask
  logic ref_running = 1'b0;
  integer ref_run_port = 0;
  logic ref_run_kind = 1'b0;
  logic ref_run_bank = 1'b0;
  logic ref_run_p1done = 1'b0;
  logic ref_run_aborted = 1'b0;
  integer ref_last_p1[NPORT];
  integer ref_release_due[NPORT];
  logic [NPORT-1:0] ref_fs_d = '0;
  integer ref_ptr_cfg[NPORT];
  integer ref_ptr_rpt[NPORT];
  integer wait_cycles[NSRC];
  integer max_wait = 0;
  integer start_count = 0;
  integer abort_count = 0;
  integer drop_count = 0;

  // start, abort and release log for the directed checks
  integer log_start_cycle[$];
  integer log_start_port[$];
  logic log_start_kind[$];
  integer log_release_cycle[$];
  integer log_release_port[$];
  integer log_abort_cycle[$];

  initial begin
    for (int p = 0; p < NPORT; p++) begin
      ref_last_p1[p] = -100;
      ref_release_due[p] = 0;
      ref_ptr_cfg[p] = 0;
      ref_ptr_rpt[p] = 0;
    end
    for (int i = 0; i < NSRC; i++) wait_cycles[i] = 0;
  end

  function automatic logic job_ready(job_t job);
    if (cycle - ref_last_p1[job.port] < NREQ) return 1'b0;
    if (job.kind == LR_JOB_MAP)
      return rpt_fs_ready[job.port] && !map_replay_busy[job.port] && !co[job.port];
    return !bpl_busy && !map_standby_busy[job.port];
  endfunction

  // expected winner of one slice, or -1
  function automatic integer rr_pick(input logic [NREQ-1:0] req, input logic block,
                                     input integer ptr);
    rr_pick = -1;
    if (!block) begin
      for (int k = NREQ - 1; k >= 0; k--) begin
        if (req[(ptr+k)%NREQ]) rr_pick = (ptr + k) % NREQ;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      job_t expect_job;
      logic expect_start;
      logic expect_abort;
      integer release_now[NPORT];
      logic [2*NPORT-1:0] expect_use;
      logic [NPORT-1:0] in_p1;
      logic [NPORT-1:0] fb_present;
      int pick;

      fb_present = '0;
      for (int i = 0; i < ref_count; i++)
      if (ref_kind(i) == LR_JOB_FALLBACK) fb_present[ref_port(i)] = 1'b1;
      for (int p = 0; p < NPORT; p++) begin
        release_now[p] = 0;
        in_p1[p] = ref_running && ref_run_port == p && asg_pass == LR_PASS_1;
        if (in_p1[p]) ref_last_p1[p] = cycle;
      end

      // expected start
      expect_start = 1'b0;
      pick = -1;
      if (init_done && !ref_running && !asg_busy) begin
        for (int i = 0; i < ref_count; i++) begin
          if (pick < 0 && job_ready(ref_queue[i])) pick = i;
        end
      end
      if (pick >= 0) begin
        expect_start = 1'b1;
        expect_job   = ref_queue[pick];
        if (expect_job.kind == LR_JOB_FALLBACK) begin
          expect_job.bank   = ~csr_bank[expect_job.port];
          expect_job.frame  = csr_frame_num[expect_job.port*LR_FNUM_W+:LR_FNUM_W];
          expect_job.dtag   = csr_dba_tag[expect_job.port*LR_DTAG_W+:LR_DTAG_W];
          expect_job.dfirst = csr_dba_first[expect_job.port];
        end
      end
      tb_check(job_start == expect_start, $sformatf(
               "job_start %0b, expected %0b", job_start, expect_start));
      if (job_start && expect_start) begin
        tb_check(job_port == expect_job.port && job_kind == expect_job.kind, $sformatf(
                 "started port %0d kind %0d, expected port %0d kind %0d",
                 job_port,
                 job_kind,
                 expect_job.port,
                 expect_job.kind
                 ));
        tb_check(
            job_bank == expect_job.bank && job_frame == expect_job.frame &&
                     job_dba_tag == expect_job.dtag && job_dba_first == expect_job.dfirst,
            $sformatf("job fields of port %0d differ", job_port));
        log_start_cycle.push_back(cycle);
        log_start_port.push_back(job_port);
        log_start_kind.push_back(job_kind);
        start_count++;
      end

      // expected abort
      expect_abort = ref_running && ref_run_kind == LR_JOB_MAP && co[ref_run_port] &&
          (asg_pass == LR_PASS_1 || asg_pass == LR_PASS_2 || asg_pass == LR_PASS_3) && !ref_run_aborted;
      tb_check(job_abort == expect_abort, $sformatf(
               "job_abort %0b, expected %0b", job_abort, expect_abort));
      if (job_abort) begin
        log_abort_cycle.push_back(cycle);
        abort_count++;
      end

      // releases of the running job
      if (ref_running && ref_run_kind == LR_JOB_MAP && !ref_run_p1done && !ref_run_aborted &&
          (asg_pass1_done || expect_abort)) begin
        release_now[ref_run_port]++;
      end

      // expected bank use before this edge
      expect_use = '0;
      for (int i = 0; i < ref_count; i++) begin
        if (ref_kind(i) == LR_JOB_MAP) expect_use[ref_port(i)*2+ref_bank(i)] = 1'b1;
        else expect_use[ref_port(i)*2+1-csr_bank[ref_port(i)]] = 1'b1;
      end
      for (int p = 0; p < NPORT; p++) begin
        if (ref_fs_d[p]) expect_use[p*2+csr_bank[p]] = 1'b1;
      end
      if (ref_running && !ref_run_p1done) expect_use[ref_run_port*2+ref_run_bank] = 1'b1;
      tb_check(arb_bank_use == expect_use, $sformatf(
               "bank use %b, expected %b", arb_bank_use, expect_use));

      // update the running job
      if (expect_start) begin
        ref_delete(pick);
        ref_running = 1'b1;
        ref_run_port = expect_job.port;
        ref_run_kind = expect_job.kind;
        ref_run_bank = expect_job.bank;
        ref_run_p1done = 1'b0;
        ref_run_aborted = 1'b0;
      end else if (ref_running) begin
        if (asg_pass1_done) ref_run_p1done = 1'b1;
        if (expect_abort) ref_run_aborted = 1'b1;
        if (asg_job_done) ref_running = 1'b0;
      end

      // drops at cut-off, then new jobs in port order, map jobs first
      for (int p = 0; p < NPORT; p++) begin
        for (int i = ref_count - 1; i >= 0; i--) begin
          if (ref_kind(i) == LR_JOB_MAP && ref_port(i) == p && (co[p] || ref_fs_d[p])) begin
            ref_delete(i);
            release_now[p]++;
            drop_count++;
          end
        end
      end
      for (int p = 0; p < NPORT; p++) begin
        if (ref_fs_d[p] && co[p]) begin
          release_now[p]++;
          drop_count++;
        end else if (ref_fs_d[p]) begin
          job_t job;
          job.port   = p;
          job.kind   = LR_JOB_MAP;
          job.bank   = csr_bank[p];
          job.frame  = csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W];
          job.dtag   = csr_dba_tag[p*LR_DTAG_W+:LR_DTAG_W];
          job.dfirst = csr_dba_first[p];
          ref_push(job);
        end
      end
      for (int p = 0; p < NPORT; p++) begin
        if (csr_fbj_req[p] && !fb_present[p]) begin
          job_t job;
          job.port   = p;
          job.kind   = LR_JOB_FALLBACK;
          job.bank   = 1'b0;
          job.frame  = '0;
          job.dtag   = '0;
          job.dfirst = 1'b0;
          ref_push(job);
        end
      end
      ref_fs_d = fs;

      // releases, one cycle after their event
      for (int p = 0; p < NPORT; p++) begin
        tb_check(arb_fs_release[p] == (ref_release_due[p] > 0), $sformatf(
                 "port %0d release %0b, expected %0b", p, arb_fs_release[p], ref_release_due[p] > 0
                 ));
        if (arb_fs_release[p]) begin
          log_release_cycle.push_back(cycle);
          log_release_port.push_back(p);
        end
        if (ref_release_due[p] > 0) ref_release_due[p]--;
        ref_release_due[p] += release_now[p];
      end

      // grants
      for (int p = 0; p < NPORT; p++) begin
        logic [NREQ-1:0] expect_gnt;
        integer winner;
        winner = rr_pick(cfg_req[p*NREQ+:NREQ], in_p1[p], ref_ptr_cfg[p]);
        expect_gnt = '0;
        if (winner >= 0) begin
          expect_gnt[winner] = 1'b1;
          ref_ptr_cfg[p] = (winner + 1) % NREQ;
        end
        tb_check(cfg_gnt[p*NREQ+:NREQ] == expect_gnt, $sformatf(
                 "port %0d cfg grant %b, expected %b", p, cfg_gnt[p*NREQ+:NREQ], expect_gnt));
        winner = rr_pick(rpt_req[p*NREQ+:NREQ], in_p1[p], ref_ptr_rpt[p]);
        expect_gnt = '0;
        if (winner >= 0) begin
          expect_gnt[winner] = 1'b1;
          ref_ptr_rpt[p] = (winner + 1) % NREQ;
        end
        tb_check(rpt_gnt[p*NREQ+:NREQ] == expect_gnt, $sformatf(
                 "port %0d rpt grant %b, expected %b", p, rpt_gnt[p*NREQ+:NREQ], expect_gnt));
      end

      // grant latency
      for (int i = 0; i < NSRC; i++) begin
        logic req_bit, gnt_bit;
        req_bit = (i < NPORT * NREQ) ? cfg_req[i] : rpt_req[i-NPORT*NREQ];
        gnt_bit = (i < NPORT * NREQ) ? cfg_gnt[i] : rpt_gnt[i-NPORT*NREQ];
        if (req_bit && !gnt_bit) begin
          wait_cycles[i]++;
          if (wait_cycles[i] > max_wait) max_wait = wait_cycles[i];
          if (wait_cycles[i] == BOUND + 1)
            tb_error($sformatf("requester %0d waited past %0d cycles", i, BOUND));
        end else begin
          wait_cycles[i] = 0;
        end
      end
    end
    if (!rst_n) reset_reference();
    update_barriers();
  end

  // clear the reference model with the design
  task automatic reset_reference;
    ref_count = 0;
    ref_running = 1'b0;
    ref_run_p1done = 1'b0;
    ref_run_aborted = 1'b0;
    ref_fs_d = '0;
    for (int p = 0; p < NPORT; p++) begin
      ref_last_p1[p] = -100;
      ref_release_due[p] = 0;
      ref_ptr_cfg[p] = 0;
      ref_ptr_rpt[p] = 0;
    end
    for (int i = 0; i < NSRC; i++) wait_cycles[i] = 0;
  endtask

  // ---------------------------------------------------------------------
  // Stimulus tasks

  task automatic step(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_fs(input logic [NPORT-1:0] ports);
    @(posedge clk);
    fs <= ports;
    @(posedge clk);
    fs <= '0;
  endtask

  task automatic pulse_co(input logic [NPORT-1:0] ports);
    @(posedge clk);
    co <= ports;
    @(posedge clk);
    co <= '0;
  endtask

  task automatic pulse_fbj(input logic [NPORT-1:0] ports);
    @(posedge clk);
    csr_fbj_req <= ports;
    @(posedge clk);
    csr_fbj_req <= '0;
  endtask

  task automatic wait_idle;
    integer guard;
    guard = 0;
    step(3);
    while ((asg_busy || ref_count != 0 || bpl_busy) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    tb_check(guard < 20000, "engine did not go idle");
    step(8);
  endtask

  // index of the last start of a port and kind after a cycle, or -1
  function automatic integer start_after(integer from, integer p, logic kind);
    start_after = -1;
    for (int i = 0; i < log_start_cycle.size(); i++) begin
      if (log_start_cycle[i] >= from && log_start_port[i] == p && log_start_kind[i] == kind && start_after < 0)
        start_after = log_start_cycle[i];
    end
  endfunction

  function automatic integer releases_after(integer from, integer p);
    releases_after = 0;
    for (int i = 0; i < log_release_cycle.size(); i++)
    if (log_release_cycle[i] >= from && log_release_port[i] == p) releases_after++;
  endfunction

  // FS on some ports, then CO on them once the job has reached a pass and
  // run some cycles in it; returns the FS cycle and the abort count before the CO
  task automatic co_in_pass(input logic [NPORT-1:0] ports, input logic [2:0] pass,
                            input integer delay, output integer from, output integer aborts);
    from = cycle;
    pulse_fs(ports);
    while (!(asg_busy && asg_pass == pass)) step(1);
    step(delay);
    aborts = log_abort_cycle.size();
    pulse_co(ports);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------
  // Directed scenarios

  task automatic run_directed;
    integer t0, s0, s1, s2, s3, a0;

    $display("simultaneous FS on ports 0 and 1");
    t0 = cycle;
    pulse_fs(4'b0011);
    wait_idle();
    s0 = start_after(t0, 0, LR_JOB_MAP);
    s1 = start_after(t0, 1, LR_JOB_MAP);
    tb_check(s0 >= 0 && s1 > s0, $sformatf("port 0 at %0d must start before port 1 at %0d", s0, s1
             ));
    tb_check(releases_after(t0, 0) == 1 && releases_after(t0, 1) == 1, "one release per port");
    pulse_co(4'b0011);
    step(80);

    $display("staggered FS, port 2 then port 0");
    t0 = cycle;
    pulse_fs(4'b0100);
    step(3);
    pulse_fs(4'b0001);
    wait_idle();
    s2 = start_after(t0, 2, LR_JOB_MAP);
    s0 = start_after(t0, 0, LR_JOB_MAP);
    tb_check(s2 >= 0 && s0 > s2, "port 2 must start before port 0");
    pulse_co(4'b0101);
    step(80);

    $display("early CO while queued");
    t0 = cycle;
    pulse_fs(4'b0011);
    step(10);
    pulse_co(4'b0010);
    wait_idle();
    tb_check(start_after(t0, 1, LR_JOB_MAP) < 0, "dropped job of port 1 must not start");
    tb_check(releases_after(t0, 1) == 1, "dropped job of port 1 releases its barrier once");
    tb_check(start_after(t0, 0, LR_JOB_MAP) >= 0, "job of port 0 runs");
    pulse_co(4'b0001);
    step(80);

    $display("early CO in pass 1");
    co_in_pass(4'b0100, LR_PASS_1, 5, t0, a0);
    tb_check(log_abort_cycle.size() == a0 + 1, "job in pass 1 is aborted");
    tb_check(releases_after(t0, 2) == 1, "abort in pass 1 releases once");
    step(80);

    $display("early CO in pass 3");
    co_in_pass(4'b1000, LR_PASS_3, 0, t0, a0);
    tb_check(log_abort_cycle.size() == a0 + 1, "job in pass 3 is aborted");
    tb_check(releases_after(t0, 3) == 1, "abort after pass 1 adds no release");
    step(80);

    $display("CO in pass 4");
    co_in_pass(4'b0001, LR_PASS_4, 0, t0, a0);
    tb_check(log_abort_cycle.size() == a0, "job in pass 4 is not aborted");
    tb_check(releases_after(t0, 0) == 1, "pass 4 job released once");
    step(80);

    $display("fallback-build job waits for bpl_busy");
    t0 = cycle;
    bpl_hold <= 1'b1;
    pulse_fbj(4'b1000);
    step(2);
    pulse_fs(4'b0010);
    step(200);
    s3 = start_after(t0, 3, LR_JOB_FALLBACK);
    s1 = start_after(t0, 1, LR_JOB_MAP);
    tb_check(s3 < 0, "fallback-build job must wait while bpl_busy");
    tb_check(s1 >= 0, "younger map job starts while the fallback-build job waits");
    bpl_hold <= 1'b0;
    wait_idle();
    s3 = start_after(t0, 3, LR_JOB_FALLBACK);
    tb_check(s3 > s1, "fallback-build job starts after bpl_busy falls");
    pulse_co(4'b0010);
    step(80);

    $display("fallback-build job waits for the standby region");
    t0 = cycle;
    map_standby_busy[2] <= 1'b1;
    pulse_fbj(4'b0100);
    step(100);
    tb_check(start_after(t0, 2, LR_JOB_FALLBACK) < 0,
             "fallback-build job must wait while the standby region is busy");
    map_standby_busy[2] <= 1'b0;
    wait_idle();
    tb_check(start_after(t0, 2, LR_JOB_FALLBACK) >= 0,
             "fallback-build job starts once the standby region is free");
    step(80);
  endtask

  // ---------------------------------------------------------------------
  // Random frames on all ports

  task automatic run_random(input integer frames, input integer early_pct,
                            input integer max_cycles = 0);
    integer next_fs[NPORT];
    integer next_co[NPORT];
    integer frame_len;
    integer done_frames;
    integer stop_cycle;
    frame_len = 4 * NPORT * (NALLOC + 10) + 400;
    for (int p = 0; p < NPORT; p++) begin
      next_fs[p] = cycle + $urandom_range(1, frame_len);
      next_co[p] = -1;
    end
    done_frames = 0;
    stop_cycle  = (max_cycles > 0) ? cycle + max_cycles : -1;
    while (done_frames < frames * NPORT && (stop_cycle < 0 || cycle < stop_cycle)) begin
      logic [NPORT-1:0] fs_now, co_now, fbj_now;
      @(posedge clk);
      fs_now  = '0;
      co_now  = '0;
      fbj_now = '0;
      for (int p = 0; p < NPORT; p++) begin
        if (cycle >= next_fs[p] && next_co[p] < 0) begin
          fs_now[p] = 1'b1;
          if ($urandom_range(0, 99) < early_pct)
            next_co[p] = cycle + $urandom_range(2, 4 * (NALLOC + 10));
          else next_co[p] = cycle + $urandom_range(frame_len / 2, frame_len - 10);
        end else if (next_co[p] >= 0 && cycle >= next_co[p]) begin
          co_now[p]  = 1'b1;
          next_fs[p] = cycle + $urandom_range(2, frame_len / 2);
          next_co[p] = -1;
          done_frames++;
        end
        if ($urandom_range(0, 999) == 0) fbj_now[p] = 1'b1;
        if ($urandom_range(0, 499) == 0) map_standby_busy[p] <= ~map_standby_busy[p];
      end
      fs <= fs_now;
      co <= co_now;
      csr_fbj_req <= fbj_now;
    end
    @(posedge clk);
    fs <= '0;
    co <= '0;
    csr_fbj_req <= '0;
    map_standby_busy <= '0;
    if (max_cycles == 0) wait_idle();
  endtask

  // reset in mid-traffic, then a frame start and requests in the first cycle after it
  task automatic run_resets(input integer rounds);
    integer t0;
    for (int round = 0; round < rounds; round++) begin
      run_random(1000, 25, $urandom_range(300, 3000));
      $display("reset %0d in mid-traffic at cycle %0d", round, cycle);
      rst_n <= 1'b0;
      init_done <= 1'b0;
      step($urandom_range(1, 4));
      rst_n <= 1'b1;
      init_done <= 1'b1;
      fs <= 4'b0101;
      csr_fbj_req <= 4'b0010;
      step(1);
      fs <= '0;
      csr_fbj_req <= '0;
      t0 = cycle;
      step(500);
      tb_check(start_after(t0 - 2, 0, LR_JOB_MAP) >= 0 && start_after(t0 - 2, 2, LR_JOB_MAP
               ) >= 0 && start_after(t0 - 2, 1, LR_JOB_FALLBACK) >= 0,
               "jobs queued in the first cycle after reset run");
      co <= 4'b0101;
      step(1);
      co <= '0;
    end
    run_random(10, 25);
  endtask

  // ---------------------------------------------------------------------

  initial begin
    string  test_name;
    integer seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("lr_arb_tb: test %s, seed %0d", test_name, seed);
    void'($urandom(seed));

    step(4);
    rst_n <= 1'b1;
    step(4);
    init_done <= 1'b1;
    step(2);

    if (test_name == "directed") begin
      ready_delay_max = 0;
      run_directed();
    end else if (test_name == "random") begin
      run_random(40, 25);
    end else if (test_name == "reset") begin
      run_resets(4);
    end else if (test_name == "saturate") begin
      saturate <= 1'b1;
      ready_delay_max = 0;
      replay_max = 2;
      run_random(30, 10);
    end else begin
      tb_error($sformatf("unknown test %s", test_name));
    end

    $display("starts %0d, aborts %0d, drops %0d, longest wait %0d cycles (bound %0d)", start_count,
             abort_count, drop_count, max_wait, BOUND);
    tb_check(start_count > 0, "no job ran");
    tb_finish();
  end

  // cycle watchdog
  initial begin
    #(2.5 * 400000);
    tb_error("watchdog expired");
    tb_finish();
  end

endmodule
