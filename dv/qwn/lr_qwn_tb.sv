// lr_qwn unit testbench
`timescale 1ns / 1ps

module lr_qwn_tb;

  localparam integer NPORT = 2;
  localparam integer NALLOC = 1024;
  localparam integer NGRANT = 512;
  localparam integer NBURST = 256;

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_tb_check.svh"

  localparam integer DEPTH = 4;
  localparam integer CHECK_WAIT = 160;
  localparam integer EVQ = 64;
  localparam integer NBANK = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // inputs
  logic [LR_UR_NTGT-1:0] csr_ur_req = '0;
  logic csr_ur_write = 1'b0;
  logic [LR_PORT_W-1:0] csr_ur_port = '0;
  logic [LR_UR_ADDR_W-1:0] csr_ur_addr = '0;
  logic [31:0] csr_ur_wdata = '0;
  logic [3:0] csr_ur_strb = '0;
  logic [NPORT-1:0] fs = '0;
  logic [NPORT-1:0] co = '0;
  logic job_start = 1'b0;
  logic [LR_PORT_W-1:0] job_port = '0;
  logic job_kind = 1'b0;
  logic job_bank = 1'b0;
  logic [LR_FNUM_W-1:0] job_frame = '0;
  logic asg_p1_rd = 1'b0;
  logic [LR_PORT_W-1:0] asg_p1_port = '0;
  logic [LR_ALLOC_W-1:0] asg_p1_index = '0;
  logic [NPORT-1:0] map_co_valid = '0;
  logic [NPORT-1:0] map_co_used = '0;
  logic asg_gr_valid = 1'b0;
  logic [LR_GR_W-1:0] asg_gr_data = '0;
  logic [NPORT*2*LR_PCFG_W-1:0] csr_pcfg = '0;
  logic [LR_JC_W-1:0] csr_job_cfg = '0;
  logic [NPORT*LR_GCNT_W-1:0] csr_room_grants = '0;
  logic [NPORT*LR_GCNT_W-1:0] csr_room_bursts = '0;
  logic asg_ploam_drop_valid = 1'b0;
  logic [LR_PORT_W-1:0] asg_ploam_drop_port = '0;
  logic [LR_ALLOC_W-1:0] asg_ploam_drop_alloc = '0;
  logic [1:0] asg_ploam_drop_reason = '0;

  // outputs
  wire qwn_ur_done;
  wire [31:0] qwn_ur_rdata;
  wire qwn_ur_err;
  wire [LR_QF_W-1:0] qwn_p1_flags;
  wire [LR_WORD_W-1:0] qwn_job_win_words;
  wire [1:0] qwn_job_win_count;
  wire qwn_job_win_valid;
  wire [NPORT*LR_QW_MAX*LR_QWE_W-1:0] qwn_win;
  wire [NPORT-1:0] qwn_ev_valid;
  wire [NPORT*LR_EV_W-1:0] qwn_ev_data;

  lr_qwn #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_ur_req(csr_ur_req),
      .csr_ur_write(csr_ur_write),
      .csr_ur_port(csr_ur_port),
      .csr_ur_addr(csr_ur_addr),
      .csr_ur_wdata(csr_ur_wdata),
      .csr_ur_strb(csr_ur_strb),
      .qwn_ur_done(qwn_ur_done),
      .qwn_ur_rdata(qwn_ur_rdata),
      .qwn_ur_err(qwn_ur_err),
      .fs(fs),
      .co(co),
      .job_start(job_start),
      .asg_job_round(1'b1),
      .job_port(job_port),
      .job_kind(job_kind),
      .job_bank(job_bank),
      .job_frame(job_frame),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_index(asg_p1_index),
      .asg_gr_valid(asg_gr_valid),
      .asg_gr_data(asg_gr_data),
      .map_co_valid(map_co_valid),
      .map_co_used(map_co_used),
      .csr_job_cfg(csr_job_cfg),
      .csr_room_grants(csr_room_grants),
      .csr_room_bursts(csr_room_bursts),
      .asg_ploam_drop_valid(asg_ploam_drop_valid),
      .asg_ploam_drop_port(asg_ploam_drop_port),
      .asg_ploam_drop_alloc(asg_ploam_drop_alloc),
      .asg_ploam_drop_reason(asg_ploam_drop_reason),
      .qwn_p1_flags(qwn_p1_flags),
      .qwn_job_win_words(qwn_job_win_words),
      .qwn_job_win_count(qwn_job_win_count),
      .qwn_job_win_valid(qwn_job_win_valid),
      .qwn_win(qwn_win),
      .qwn_ev_valid(qwn_ev_valid),
      .qwn_ev_data(qwn_ev_data)
  );

  integer cycle = 0;

  // ---------------------------------------------------------------------
  // Configuration of both banks of every port

  integer cfg_cap[NPORT*NBANK];
  integer cfg_guard[NPORT*NBANK*4];
  integer cfg_pre[NPORT*NBANK*4];
  integer cfg_delim[NPORT*NBANK*4];
  integer cfg_clu[NPORT*NBANK*8];

  // read the job row at the job start and hold it, as lr_csr does
  `include "lr_tb_pcfg.svh"
  always @(posedge clk) begin
    if (job_start) csr_job_cfg <= tb_job_row(csr_pcfg[{job_port, job_bank}*LR_PCFG_W+:LR_PCFG_W]);
  end

  // write the configuration arrays into csr_pcfg
  task automatic apply_cfg;
    integer pb;
    integer k;
    logic [LR_PCFG_W-1:0] word;
    for (pb = 0; pb < NPORT * NBANK; pb = pb + 1) begin
      word = '0;
      word[LR_PCFG_CAP_LSB+:16] = cfg_cap[pb];
      for (k = 0; k < 4; k = k + 1) begin
        word[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] = cfg_guard[pb*4+k];
        word[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8]   = cfg_pre[pb*4+k];
        word[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8] = cfg_delim[pb*4+k];
      end
      for (k = 0; k < 8; k = k + 1) begin
        word[LR_PCFG_CLUSTER_LSB+k*16+:16] = cfg_clu[pb*8+k];
      end
      csr_pcfg[pb*LR_PCFG_W+:LR_PCFG_W] = word;
    end
  endtask

  // set one port and bank
  task automatic set_cfg(input integer port, input integer bank, input integer cap,
                         input integer oh0, input integer oh1, input integer oh2, input integer oh3,
                         input integer l0, input integer l1, input integer l2, input integer l3,
                         input integer l4, input integer l5, input integer l6, input integer l7);
    integer pb;
    integer k;
    integer oh  [4];
    integer lens[8];
    pb = port * NBANK + bank;
    oh[0] = oh0;
    oh[1] = oh1;
    oh[2] = oh2;
    oh[3] = oh3;
    lens[0] = l0;
    lens[1] = l1;
    lens[2] = l2;
    lens[3] = l3;
    lens[4] = l4;
    lens[5] = l5;
    lens[6] = l6;
    lens[7] = l7;
    cfg_cap[pb] = cap;
    // split each overhead into guard, preamble and delimiter
    for (k = 0; k < 4; k = k + 1) begin
      cfg_guard[pb*4+k] = oh[k] / 3;
      cfg_pre[pb*4+k]   = oh[k] / 3;
      cfg_delim[pb*4+k] = oh[k] - 2 * (oh[k] / 3);
    end
    for (k = 0; k < 8; k = k + 1) cfg_clu[pb*8+k] = lens[k];
    apply_cfg();
  endtask

  // random configuration of one port and bank
  task automatic random_cfg(input integer port, input integer bank);
    integer lens  [8];
    integer k;
    integer style;
    style = $urandom_range(0, 3);
    for (k = 0; k < 8; k = k + 1) begin
      lens[k] = 0;
      case (style)
        0: if (k % 2 == 0) lens[k] = $urandom_range(1, 1500);
        1: lens[k] = $urandom_range(1, 4860);
        2: if (k % 4 == 0) lens[k] = $urandom_range(100, 4860);
        default: if ($urandom_range(0, 2) == 0) lens[k] = $urandom_range(1, 3000);
      endcase
    end
    set_cfg(port, bank, $urandom_range(0, 3) == 0 ? 38880 : $urandom_range(18000, 38000),
            $urandom_range(3, 60), $urandom_range(3, 60), $urandom_range(3, 255), $urandom_range(
            3, 60), lens[0], lens[1], lens[2], lens[3], lens[4], lens[5], lens[6], lens[7]);
  endtask

  // ---------------------------------------------------------------------
  // Model written from the quiet-window specification

  localparam integer S_WAIT = 0;
  localparam integer S_READY = 1;
  localparam integer S_TAKEN = 2;

  integer m_qws[NPORT];
  integer m_qwl[NPORT];
  integer m_qw_n[NPORT];
  integer m_qw_alloc[NPORT*DEPTH];
  integer m_qw_start[NPORT*DEPTH];
  integer m_qw_len[NPORT*DEPTH];
  integer m_qw_state[NPORT*DEPTH];
  integer m_qw_vis[NPORT*DEPTH];
  integer m_pl_n[NPORT];
  integer m_pl_alloc[NPORT*DEPTH];
  integer m_pl_state[NPORT*DEPTH];
  integer m_pl_vis[NPORT*DEPTH];
  integer m_pl_plan[NPORT*DEPTH];
  integer m_pl_drop[NPORT*DEPTH];
  integer m_room_g[NPORT];
  integer m_room_b[NPORT];
  integer st_drop = 0;
  integer st_room = 0;
  integer plan_skip = 0;
  integer m_ftag[NPORT];
  integer m_job_map;
  integer m_job_port;

  // accepted windows shown to the planner, and the job's words and count
  integer m_win_n[NPORT];
  integer m_win_alloc[NPORT*2];
  integer m_win_start[NPORT*2];
  integer m_win_len[NPORT*2];
  integer m_words;
  integer m_count;
  integer m_win_valid;

  // check result waiting for the end of the check time
  integer m_pend;
  integer m_pend_port;
  integer m_pend_cycle;
  integer m_pend_end;
  integer m_pend_accept[DEPTH];
  integer m_pend_reject[DEPTH];
  integer m_acc_n;
  integer m_acc_alloc[2];
  integer m_acc_start[2];
  integer m_acc_len[2];

  // trial list of the check
  integer t_n;
  integer t_alloc[2];
  integer t_start[2];
  integer t_len[2];

  // expected and received events per port
  logic [31:0] exp_ev[NPORT*EVQ];
  integer exp_head[NPORT];
  integer exp_tail[NPORT];
  logic [31:0] rcv_ev[NPORT*EVQ];
  integer rcv_head[NPORT];
  integer rcv_tail[NPORT];

  // scenario statistics
  integer st_accept = 0;
  integer st_reject = 0;
  integer st_defer = 0;
  integer st_done = 0;
  integer st_reoffer = 0;
  integer st_flags = 0;
  integer st_abandon = 0;
  integer st_resets = 0;

  // expected flags of the pass 1 reads one and two cycles back
  logic flag_pipe1;
  logic flag_pipe2;

  task automatic m_reset;
    integer k;
    integer j;
    for (k = 0; k < NPORT; k = k + 1) begin
      m_qws[k] = 0;
      m_qwl[k] = 0;
      m_qw_n[k] = 0;
      m_pl_n[k] = 0;
      for (j = 0; j < DEPTH; j = j + 1) m_pl_plan[k*DEPTH+j] = 0;
      for (j = 0; j < DEPTH; j = j + 1) m_pl_drop[k*DEPTH+j] = 0;
      m_ftag[k] = 0;
      m_win_n[k] = 0;
      exp_head[k] = 0;
      exp_tail[k] = 0;
      rcv_head[k] = 0;
      rcv_tail[k] = 0;
    end
    m_job_map = 0;
    m_job_port = 0;
    m_words = 0;
    m_count = 0;
    m_win_valid = 0;
    m_pend = 0;
    flag_pipe1 = 1'b0;
    flag_pipe2 = 1'b0;
  endtask

  function automatic logic [31:0] ev_word(input integer code, input integer ftag,
                                          input integer alloc);
    logic [31:0] word;
    word = '0;
    word[LR_EV_CODE_LSB+:4] = code;
    word[LR_EV_FTAG_LSB+:4] = ftag;
    word[LR_EV_INDEX_LSB+:10] = alloc;
    return word;
  endfunction

  task automatic expect_event(input integer port, input integer code, input integer alloc);
    exp_ev[port*EVQ+exp_tail[port]%EVQ] = ev_word(code, m_ftag[port], alloc);
    exp_tail[port] = exp_tail[port] + 1;
  endtask

  // an event with its AUX field
  task automatic expect_event_aux(input integer port, input integer code, input integer alloc,
                                  input integer aux);
    logic [31:0] word;
    word = ev_word(code, m_ftag[port], alloc);
    word[LR_EV_AUX_LSB+:14] = aux;
    exp_ev[port*EVQ+exp_tail[port]%EVQ] = word;
    exp_tail[port] = exp_tail[port] + 1;
  endtask

  // descriptors and bursts the committed table leaves for windows
  task automatic set_room(input integer port, input integer grants, input integer bursts);
    m_room_g[port] = grants;
    m_room_b[port] = bursts;
    csr_room_grants[port*LR_GCNT_W+:LR_GCNT_W] = grants[LR_GCNT_W-1:0];
    csr_room_bursts[port*LR_GCNT_W+:LR_GCNT_W] = bursts[LR_GCNT_W-1:0];
  endtask

  // remove one window request, closing up the queue
  task automatic m_qw_remove(input integer port, input integer slot);
    integer k;
    for (k = slot; k < m_qw_n[port] - 1; k = k + 1) begin
      m_qw_alloc[port*DEPTH+k] = m_qw_alloc[port*DEPTH+k+1];
      m_qw_start[port*DEPTH+k] = m_qw_start[port*DEPTH+k+1];
      m_qw_len[port*DEPTH+k]   = m_qw_len[port*DEPTH+k+1];
      m_qw_state[port*DEPTH+k] = m_qw_state[port*DEPTH+k+1];
      m_qw_vis[port*DEPTH+k]   = m_qw_vis[port*DEPTH+k+1];
    end
    m_qw_n[port] = m_qw_n[port] - 1;
  endtask

  task automatic m_pl_remove(input integer port, input integer slot);
    integer k;
    for (k = slot; k < m_pl_n[port] - 1; k = k + 1) begin
      m_pl_alloc[port*DEPTH+k] = m_pl_alloc[port*DEPTH+k+1];
      m_pl_state[port*DEPTH+k] = m_pl_state[port*DEPTH+k+1];
      m_pl_vis[port*DEPTH+k]   = m_pl_vis[port*DEPTH+k+1];
      m_pl_plan[port*DEPTH+k]  = m_pl_plan[port*DEPTH+k+1];
      m_pl_drop[port*DEPTH+k]  = m_pl_drop[port*DEPTH+k+1];
    end
    m_pl_n[port] = m_pl_n[port] - 1;
  endtask

  function automatic integer m_taken(input integer port, input integer windows);
    integer k;
    integer n;
    n = 0;
    if (windows != 0) begin
      for (k = 0; k < m_qw_n[port]; k = k + 1) if (m_qw_state[port*DEPTH+k] == S_TAKEN) n = n + 1;
    end else begin
      for (k = 0; k < m_pl_n[port]; k = k + 1) if (m_pl_state[port*DEPTH+k] == S_TAKEN) n = n + 1;
    end
    return n;
  endfunction

  // register access: expected answer and effect
  task automatic m_access(input logic write, input integer port, input integer offset,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          input integer done_cycle, output logic exp_err,
                          output logic [31:0] exp_rdata);
    logic [31:0] mask;
    logic [31:0] value;
    integer alloc;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    value = wdata & mask;
    alloc = value[9:0];
    exp_err = 1'b0;
    exp_rdata = '0;
    if (port >= NPORT) begin
      exp_err = 1'b1;
    end else if (offset == LR_P_QW_START) begin
      if (write) m_qws[port] = (m_qws[port] & ~mask[15:0]) | value[15:0];
      else exp_rdata = m_qws[port];
    end else if (offset == LR_P_QW_LENGTH) begin
      if (write) m_qwl[port] = (m_qwl[port] & ~mask[15:0]) | value[15:0];
      else exp_rdata = m_qwl[port];
    end else if (offset == LR_P_QW_PUSH) begin
      if (write) begin
        if (m_qw_n[port] >= DEPTH || m_qwl[port] < LR_PLOAM_WORDS ||
            m_qws[port] + m_qwl[port] > LR_FRAME_WORDS || alloc >= NALLOC) begin
          exp_err = 1'b1;
        end else begin
          m_qw_alloc[port*DEPTH+m_qw_n[port]] = alloc;
          m_qw_start[port*DEPTH+m_qw_n[port]] = m_qws[port];
          m_qw_len[port*DEPTH+m_qw_n[port]] = m_qwl[port];
          m_qw_state[port*DEPTH+m_qw_n[port]] = S_WAIT;
          m_qw_vis[port*DEPTH+m_qw_n[port]] = done_cycle + 3;
          m_qw_n[port] = m_qw_n[port] + 1;
        end
      end
    end else if (offset == LR_P_PLOAM_PUSH) begin
      if (write) begin
        if (m_pl_n[port] >= DEPTH || alloc >= NALLOC) begin
          exp_err = 1'b1;
        end else begin
          m_pl_alloc[port*DEPTH+m_pl_n[port]] = alloc;
          m_pl_state[port*DEPTH+m_pl_n[port]] = S_WAIT;
          m_pl_vis[port*DEPTH+m_pl_n[port]] = done_cycle + 3;
          m_pl_n[port] = m_pl_n[port] + 1;
        end
      end
    end else if (offset == LR_P_REQ_STATUS) begin
      if (write) begin
        exp_err = 1'b1;
      end else begin
        exp_rdata[2:0]   = m_qw_n[port];
        exp_rdata[6:4]   = m_taken(port, 1);
        exp_rdata[10:8]  = m_pl_n[port];
        exp_rdata[14:12] = m_taken(port, 0);
      end
    end else begin
      exp_err = 1'b1;
    end
  endtask

  // FS: every request written early enough becomes READY
  task automatic m_fs(input integer port, input integer fs_cycle);
    integer k;
    for (k = 0; k < m_qw_n[port]; k = k + 1) begin
      if (m_qw_state[port*DEPTH+k] == S_WAIT && m_qw_vis[port*DEPTH+k] <= fs_cycle)
        m_qw_state[port*DEPTH+k] = S_READY;
    end
    for (k = 0; k < m_pl_n[port]; k = k + 1) begin
      if (m_pl_state[port*DEPTH+k] == S_WAIT && m_pl_vis[port*DEPTH+k] <= fs_cycle)
        m_pl_state[port*DEPTH+k] = S_READY;
    end
  endtask

  function automatic integer overhead_max(input integer pb);
    integer k;
    integer h;
    h = 0;
    for (k = 0; k < 4; k = k + 1) begin
      if (cfg_guard[pb*4+k] + cfg_pre[pb*4+k] + cfg_delim[pb*4+k] > h)
        h = cfg_guard[pb*4+k] + cfg_pre[pb*4+k] + cfg_delim[pb*4+k];
    end
    return h;
  endfunction

  // clusters(T) of the specification, on the trial list
  function automatic integer clusters_ok(input integer pb);
    integer prev;
    integer e;
    integer e2;
    integer k;
    integer j;
    integer s;
    integer len;
    integer lo;
    integer stop;
    integer limit;
    prev = 0;
    for (e = 0; e < 8; e = e + 1) begin
      len = cfg_clu[pb*8+e];
      if (len > 0) begin
        s = (e * 4860 > prev) ? e * 4860 : prev;
        stop = 0;
        for (k = 0; k < t_n; k = k + 1) begin
          if (stop == 0 && s < t_start[k] + t_len[k] && s + len > t_start[k]) begin
            lo = prev;
            for (j = 0; j < t_n; j = j + 1) begin
              if (t_start[j] + t_len[j] <= t_start[k] && t_start[j] + t_len[j] > lo)
                lo = t_start[j] + t_len[j];
            end
            if (lo + len <= t_start[k]) begin
              s = t_start[k] - len;
              stop = 1;
            end else begin
              s = t_start[k] + t_len[k];
            end
          end
        end
        limit = 38880;
        for (e2 = 7; e2 > e; e2 = e2 - 1) if (cfg_clu[pb*8+e2] > 0) limit = e2 * 4860;
        if (s + len > limit) return 0;
        prev = s + len;
      end
    end
    return 1;
  endfunction

  // window check of a map job, kept pending until the check time has passed
  task automatic m_check(input integer port, input integer bank);
    integer pb;
    integer h;
    integer k;
    integer j;
    integer cost;
    integer ok;
    pb = port * NBANK + bank;
    h = overhead_max(pb);
    m_acc_n = 0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      m_pend_accept[k] = 0;
      m_pend_reject[k] = 0;
    end
    // the check ends in cycle job_start + 3 + the cycles of its four slots
    m_pend_end = cycle + 3 + DEPTH;
    for (k = 0; k < m_qw_n[port]; k = k + 1) begin
      if (m_qw_state[port*DEPTH+k] == S_READY) begin
        if (m_acc_n == LR_QW_MAX) begin
          st_defer = st_defer + 1;
        end else begin
          m_pend_end = m_pend_end + 2;
          // trial list sorted by start
          t_n = m_acc_n + 1;
          for (j = 0; j < m_acc_n; j = j + 1) begin
            t_alloc[j] = m_acc_alloc[j];
            t_start[j] = m_acc_start[j];
            t_len[j]   = m_acc_len[j];
          end
          t_alloc[m_acc_n] = m_qw_alloc[port*DEPTH+k];
          t_start[m_acc_n] = m_qw_start[port*DEPTH+k];
          t_len[m_acc_n]   = m_qw_len[port*DEPTH+k];
          if (t_n == 2 && t_start[1] < t_start[0]) begin
            j = t_alloc[0];
            t_alloc[0] = t_alloc[1];
            t_alloc[1] = j;
            j = t_start[0];
            t_start[0] = t_start[1];
            t_start[1] = j;
            j = t_len[0];
            t_len[0] = t_len[1];
            t_len[1] = j;
          end
          cost = 0;
          for (j = 0; j < t_n; j = j + 1) cost = cost + t_len[j] + h + 1;
          ok = (cost <= 38880 - cfg_cap[pb]);
          if (2 * t_n > m_room_g[port] || 2 * t_n > m_room_b[port]) begin
            if (ok != 0) st_room = st_room + 1;
            ok = 0;
          end
          if (t_n == 2 && t_start[0] < t_start[1] + t_len[1] && t_start[1] < t_start[0] + t_len[0])
            ok = 0;
          if (ok != 0) begin
            m_pend_end = m_pend_end + 32;
            ok = clusters_ok(pb);
          end
          if (ok != 0) begin
            m_pend_accept[k] = 1;
            m_acc_n = t_n;
            for (j = 0; j < t_n; j = j + 1) begin
              m_acc_alloc[j] = t_alloc[j];
              m_acc_start[j] = t_start[j];
              m_acc_len[j]   = t_len[j];
            end
          end else begin
            m_pend_reject[k] = 1;
          end
        end
      end
    end
    m_pend = 1;
    m_pend_port = port;
    m_pend_cycle = cycle;
  endtask

  // the check has ended: take, reject and show the windows
  task automatic m_commit;
    integer port;
    integer k;
    port   = m_pend_port;
    m_pend = 0;
    for (k = 0; k < m_qw_n[port]; k = k + 1) begin
      if (m_pend_accept[k] != 0) begin
        m_qw_state[port*DEPTH+k] = S_TAKEN;
        st_accept = st_accept + 1;
      end
      if (m_pend_reject[k] != 0) begin
        expect_event(port, LR_EV_QW_REJECT, m_qw_alloc[port*DEPTH+k]);
        st_reject = st_reject + 1;
      end
    end
    for (k = m_qw_n[port] - 1; k >= 0; k = k - 1) if (m_pend_reject[k] != 0) m_qw_remove(port, k);
    m_win_n[port] = m_acc_n;
    m_words = 0;
    for (k = 0; k < m_acc_n; k = k + 1) begin
      m_win_alloc[port*2+k] = m_acc_alloc[k];
      m_win_start[port*2+k] = m_acc_start[k];
      m_win_len[port*2+k] = m_acc_len[k];
      m_words = m_words + m_acc_len[k];
    end
    m_count = m_acc_n;
    m_win_valid = 1;
  endtask

  // job start: PLOAM requests taken at once, windows checked
  task automatic m_job_start(input integer port, input integer kind, input integer bank,
                             input integer frame);
    integer k;
    integer j;
    integer dup;
    m_job_map = (kind == LR_JOB_MAP);
    m_job_port = port;
    m_win_n[port] = 0;
    m_words = 0;
    m_count = 0;
    m_win_valid = 0;
    if (kind == LR_JOB_MAP) begin
      m_ftag[port] = (frame + 1) % 16;
      for (k = 0; k < m_pl_n[port]; k = k + 1) begin
        if (m_pl_state[port*DEPTH+k] == S_READY) begin
          dup = 0;
          for (j = 0; j < k; j = j + 1) begin
            if (m_pl_state[port*DEPTH+j] == S_TAKEN && m_pl_alloc[port*DEPTH+j] == m_pl_alloc[port*DEPTH+k])
              dup = 1;
          end
          if (dup == 0) m_pl_state[port*DEPTH+k] = S_TAKEN;
        end
      end
      m_check(port, bank);
    end
  endtask

  // cut-off decision: remove with events, or offer again
  task automatic m_co(input integer port, input logic used);
    integer k;
    if (used) begin
      for (k = 0; k < m_qw_n[port]; k = k + 1) begin
        if (m_qw_state[port*DEPTH+k] == S_TAKEN) begin
          expect_event(port, LR_EV_QW_DONE, m_qw_alloc[port*DEPTH+k]);
          st_done = st_done + 1;
        end
      end
      for (k = 0; k < m_pl_n[port]; k = k + 1) begin
        if (m_pl_state[port*DEPTH+k] == S_TAKEN && m_pl_plan[port*DEPTH+k] != 0)
          expect_event(port, LR_EV_PLOAM_DONE, m_pl_alloc[port*DEPTH+k]);
      end
      for (k = 0; k < m_pl_n[port]; k = k + 1) begin
        if (m_pl_state[port*DEPTH+k] == S_TAKEN && m_pl_plan[port*DEPTH+k] == 0 &&
            m_pl_drop[port*DEPTH+k] != 0) begin
          expect_event_aux(port, LR_EV_PLOAM_DROPPED, m_pl_alloc[port*DEPTH+k],
                           m_pl_drop[port*DEPTH+k] - 1);
          st_drop = st_drop + 1;
        end
      end
      for (k = m_qw_n[port] - 1; k >= 0; k = k - 1)
      if (m_qw_state[port*DEPTH+k] == S_TAKEN) m_qw_remove(port, k);
      for (k = m_pl_n[port] - 1; k >= 0; k = k - 1)
      if (m_pl_state[port*DEPTH+k] == S_TAKEN &&
          (m_pl_plan[port*DEPTH+k] != 0 || m_pl_drop[port*DEPTH+k] != 0))
        m_pl_remove(port, k);
      for (k = 0; k < m_pl_n[port]; k = k + 1)
      if (m_pl_state[port*DEPTH+k] == S_TAKEN) m_pl_state[port*DEPTH+k] = S_READY;
      for (k = 0; k < DEPTH; k = k + 1) m_pl_plan[port*DEPTH+k] = 0;
      for (k = 0; k < DEPTH; k = k + 1) m_pl_drop[port*DEPTH+k] = 0;
    end else begin
      for (k = 0; k < DEPTH; k = k + 1) m_pl_plan[port*DEPTH+k] = 0;
      for (k = 0; k < DEPTH; k = k + 1) m_pl_drop[port*DEPTH+k] = 0;
      for (k = 0; k < m_qw_n[port]; k = k + 1) begin
        if (m_qw_state[port*DEPTH+k] == S_TAKEN) begin
          m_qw_state[port*DEPTH+k] = S_READY;
          st_reoffer = st_reoffer + 1;
        end
      end
      for (k = 0; k < m_pl_n[port]; k = k + 1)
      if (m_pl_state[port*DEPTH+k] == S_TAKEN) m_pl_state[port*DEPTH+k] = S_READY;
    end
  endtask

  function automatic logic m_flag(input integer port, input integer index);
    integer k;
    m_flag = 1'b0;
    if (m_job_map != 0 && port == m_job_port) begin
      for (k = 0; k < m_pl_n[port]; k = k + 1) begin
        if (m_pl_state[port*DEPTH+k] == S_TAKEN && m_pl_alloc[port*DEPTH+k] == index) m_flag = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Cycle step and output checks

  // compare the window list of one port with the model
  task automatic check_windows(input integer port);
    logic [LR_QWE_W-1:0] entry;
    logic [LR_QWE_W-1:0] want;
    integer k;
    for (k = 0; k < LR_QW_MAX; k = k + 1) begin
      entry = qwn_win[(port*LR_QW_MAX+k)*LR_QWE_W+:LR_QWE_W];
      want  = '0;
      if (k < m_win_n[port]) begin
        want[LR_QWE_VALID] = 1'b1;
        want[LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = m_win_alloc[port*2+k];
        want[LR_QWE_START_LSB+:16] = m_win_start[port*2+k];
        want[LR_QWE_LEN_LSB+:16] = m_win_len[port*2+k];
      end
      if (entry !== want) begin
        tb_error($sformatf("port %0d window %0d is %h, expected %h", port, k, entry, want));
      end
    end
  endtask

  // check what the last rising edge produced, before the next inputs
  task automatic cycle_check;
    integer port;
    logic exp_err;
    logic [31:0] exp_rdata;

    // apply the inputs of the cycle that just ended, the access first
    if (!rst_n) begin
      m_reset();
    end else begin
      if (csr_ur_req[LR_UR_QWN]) begin
        m_access(csr_ur_write, csr_ur_port, csr_ur_addr[7:0], csr_ur_wdata, csr_ur_strb, cycle + 1,
                 exp_err, exp_rdata);
        tb_check(qwn_ur_done === 1'b1, "register access not answered in the next cycle");
        tb_check(qwn_ur_err === exp_err, $sformatf(
                 "port %0d offset %h error %b, expected %b",
                 csr_ur_port,
                 csr_ur_addr[7:0],
                 qwn_ur_err,
                 exp_err
                 ));
        tb_check(qwn_ur_rdata === exp_rdata, $sformatf(
                 "port %0d offset %h read %h, expected %h",
                 csr_ur_port,
                 csr_ur_addr[7:0],
                 qwn_ur_rdata,
                 exp_rdata
                 ));
      end else if (qwn_ur_done !== 1'b0) begin
        tb_error("register answer without an access");
      end
      for (port = 0; port < NPORT; port = port + 1) if (fs[port]) m_fs(port, cycle);
      if (job_start) m_job_start(job_port, job_kind, job_bank, job_frame);
      for (port = 0; port < NPORT; port = port + 1)
      if (map_co_valid[port]) m_co(port, map_co_used[port]);
    end

    // PLOAM flag of the read three cycles back
    if (qwn_p1_flags[LR_QF_PLOAM] !== flag_pipe2) begin
      tb_error($sformatf("PLOAM flag %b, expected %b", qwn_p1_flags[LR_QF_PLOAM], flag_pipe2));
    end
    if (flag_pipe2) st_flags = st_flags + 1;
    flag_pipe2 = flag_pipe1;
    flag_pipe1 = rst_n && asg_p1_rd && m_flag(asg_p1_port, asg_p1_index);

    // a cut-off from the cycle after the job start to the last check cycle abandons it
    if (m_pend != 0 && cycle > m_pend_cycle && co[m_pend_port]) begin
      m_pend = 0;
      st_abandon = st_abandon + 1;
    end
    if (m_pend != 0 && cycle >= m_pend_end) m_commit();

    // events in order per port
    for (port = 0; port < NPORT; port = port + 1) begin
      if (qwn_ev_valid[port]) begin
        rcv_ev[port*EVQ+rcv_tail[port]%EVQ] = qwn_ev_data[port*LR_EV_W+:LR_EV_W];
        rcv_tail[port] = rcv_tail[port] + 1;
      end else if (qwn_ev_data[port*LR_EV_W+:LR_EV_W] !== '0) begin
        tb_error($sformatf("port %0d event data without valid", port));
      end
      while (rcv_head[port] != rcv_tail[port] && exp_head[port] != exp_tail[port]) begin
        tb_check(rcv_ev[port*EVQ+rcv_head[port]%EVQ] === exp_ev[port*EVQ+exp_head[port]%EVQ],
                 $sformatf(
                 "port %0d event %h, expected %h",
                 port,
                 rcv_ev[port*EVQ+rcv_head[port]%EVQ],
                 exp_ev[port*EVQ+exp_head[port]%EVQ]
                 ));
        rcv_head[port] = rcv_head[port] + 1;
        exp_head[port] = exp_head[port] + 1;
      end
      if (rcv_tail[port] - rcv_head[port] > 8) begin
        tb_error($sformatf("port %0d raised events that the model does not expect", port));
        rcv_head[port] = rcv_tail[port];
      end
    end

    // window lists, words and count
    for (port = 0; port < NPORT; port = port + 1) check_windows(port);
    if (qwn_job_win_words !== m_words[15:0] || qwn_job_win_count !== m_count[1:0] ||
        qwn_job_win_valid !== m_win_valid[0]) begin
      tb_error($sformatf(
               "job window words %0d count %0d valid %b, expected %0d, %0d and %0d",
               qwn_job_win_words,
               qwn_job_win_count,
               qwn_job_win_valid,
               m_words,
               m_count,
               m_win_valid
               ));
    end
  endtask

  // The checks run in one place, half a cycle after each rising edge. The
  // stimulus changes only at falling edges, so the model and the outputs
  // are compared before the next inputs are applied.
  always @(posedge clk) begin
    #0.5;
    cycle_check();
  end

  // advance to the next falling edge and end the one-cycle pulses
  task automatic tick;
    @(negedge clk);
    cycle = cycle + 1;
    csr_ur_req = '0;
    fs = '0;
    co = '0;
    job_start = 1'b0;
    asg_p1_rd = 1'b0;
    map_co_valid = '0;
    map_co_used = '0;
  endtask

  task automatic ticks(input integer n);
    integer k;
    for (k = 0; k < n; k = k + 1) tick();
  endtask

  // ---------------------------------------------------------------------
  // Drivers

  integer frame_num [NPORT];
  integer last_done;

  // one register access; fs_delay pulses fs of fs_port that many cycles after done
  task automatic access_fs(input logic write, input integer port, input integer offset,
                           input logic [31:0] wdata, input logic [3:0] strb, input integer fs_port,
                           input integer fs_delay, output logic err, output logic [31:0] rdata);
    integer k;
    csr_ur_req[LR_UR_QWN] = 1'b1;
    csr_ur_write = write;
    csr_ur_port = port[LR_PORT_W-1:0];
    csr_ur_addr = 16'h1000 + port * 256 + offset;
    csr_ur_wdata = wdata;
    csr_ur_strb = strb;
    tick();
    err   = qwn_ur_err;
    rdata = qwn_ur_rdata;
    for (k = 0; k <= 3; k = k + 1) begin
      if (k > 0) tick();
      if (k == 1) begin
        csr_ur_write = 1'b0;
        csr_ur_addr  = '0;
        csr_ur_wdata = '0;
        csr_ur_strb  = '0;
        csr_ur_port  = '0;
      end
      if (fs_delay == k) begin
        fs[fs_port] = 1'b1;
        frame_num[fs_port] = frame_num[fs_port] + 1;
      end
    end
  endtask

  task automatic access (input logic write, input integer port, input integer offset,
                         input logic [31:0] wdata, input logic [3:0] strb);
    logic err;
    logic [31:0] rdata;
    access_fs(write, port, offset, wdata, strb, 0, -1, err, rdata);
  endtask

  task automatic push_window(input integer port, input integer start, input integer len,
                             input integer alloc);
    access (1'b1, port, LR_P_QW_START, start, 4'hF);
    access (1'b1, port, LR_P_QW_LENGTH, len, 4'hF);
    access (1'b1, port, LR_P_QW_PUSH, alloc, 4'hF);
  endtask

  task automatic push_ploam(input integer port, input integer alloc);
    access (1'b1, port, LR_P_PLOAM_PUSH, alloc, 4'hF);
  endtask

  task automatic read_status(input integer port);
    access (1'b0, port, LR_P_REQ_STATUS, 0, 4'h0);
  endtask

  task automatic frame_start(input integer port);
    fs[port] = 1'b1;
    frame_num[port] = frame_num[port] + 1;
    tick();
  endtask

  task automatic start_job(input integer port, input integer kind, input integer bank);
    job_start = 1'b1;
    job_port  = port[LR_PORT_W-1:0];
    job_kind  = kind[0];
    job_bank  = bank[0];
    job_frame = frame_num[port];
    tick();
  endtask

  // start a map job some cycles after a frame start, noting the counters first
  integer reject_base;
  integer defer_base;
  integer abandon_base;

  task automatic frame_job(input integer port, input integer bank, input integer lead);
    frame_start(port);
    ticks(lead);
    reject_base = st_reject;
    defer_base = st_defer;
    abandon_base = st_abandon;
    start_job(port, LR_JOB_MAP, bank);
  endtask

  task automatic pass1(input integer port, input integer reads);
    integer k;
    for (k = 0; k < reads; k = k + 1) begin
      asg_p1_rd = 1'b1;
      asg_p1_port = port[LR_PORT_W-1:0];
      asg_p1_index = k[LR_ALLOC_W-1:0];
      tick();
    end
    ticks(4);
    plan_records(port);
  endtask

  // let the window check end, read pass 1 and cut off with the map used
  task automatic used_map(input integer port, input integer reads);
    ticks(CHECK_WAIT);
    pass1(port, reads);
    cutoff(port, 1'b1);
  endtask

  // send the grant records of the job, most of them with the PLOAM grant
  task automatic plan_records(input integer port);
    integer k;
    for (k = 0; k < m_pl_n[port]; k = k + 1) begin
      if (m_job_map != 0 && m_job_port == port && m_pl_state[port*DEPTH+k] == S_TAKEN) begin
        asg_gr_valid = 1'b1;
        asg_gr_data = '0;
        asg_gr_data[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = m_pl_alloc[port*DEPTH+k][LR_ALLOC_W-1:0];
        if (plan_skip == 0 || $urandom_range(0, 3) != 0) begin
          asg_gr_data[LR_GR_PLOAM] = 1'b1;
          m_pl_plan[port*DEPTH+k] = 1;
        end else if ($urandom_range(0, 1) == 0) begin
          // pass 2 drops the request instead of granting it
          asg_gr_valid = 1'b0;
          asg_ploam_drop_valid = 1'b1;
          asg_ploam_drop_port = port[LR_PORT_W-1:0];
          asg_ploam_drop_alloc = m_pl_alloc[port*DEPTH+k][LR_ALLOC_W-1:0];
          asg_ploam_drop_reason = 2'($urandom_range(0, 2));
          m_pl_drop[port*DEPTH+k] = asg_ploam_drop_reason + 1;
        end
        tick();
        asg_ploam_drop_valid = 1'b0;
      end
    end
    asg_gr_valid = 1'b0;
    asg_gr_data  = '0;
  endtask

  task automatic cutoff(input integer port, input logic used);
    co[port] = 1'b1;
    tick();
    map_co_valid[port] = 1'b1;
    map_co_used[port]  = used;
    tick();
  endtask

  // reset in mid-traffic, then an access in the first cycle after it
  task automatic do_reset(input integer cycles);
    integer k;
    rst_n = 1'b0;
    st_resets = st_resets + 1;
    csr_ur_req = '0;
    fs = '0;
    co = '0;
    job_start = 1'b0;
    asg_p1_rd = 1'b0;
    asg_gr_valid = 1'b0;
    map_co_valid = '0;
    for (k = 0; k < cycles; k = k + 1) begin
      tick();
      tb_check(qwn_ur_done === 1'b0 && qwn_ev_valid === '0 && qwn_win === '0 && qwn_p1_flags === '0,
               "outputs active during reset");
    end
    rst_n = 1'b1;
    if ($urandom_range(0, 1) == 0) read_status($urandom_range(0, NPORT - 1));
    else push_ploam($urandom_range(0, NPORT - 1), $urandom_range(0, 7));
  endtask

  // drain the events and compare the leftovers
  task automatic settle;
    integer port;
    ticks(CHECK_WAIT + 20);
    for (port = 0; port < NPORT; port = port + 1) begin
      tb_check(exp_head[port] == exp_tail[port], $sformatf(
               "port %0d: %0d expected events missing", port, exp_tail[port] - exp_head[port]));
      tb_check(rcv_head[port] == rcv_tail[port], $sformatf(
               "port %0d: %0d events not expected", port, rcv_tail[port] - rcv_head[port]));
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed test

  task automatic test_directed;
    logic err;
    logic [31:0] rdata;
    integer k;
    integer base;
    $display("directed: access in the first cycle after reset and register rules");
    read_status(0);
    access (1'b1, 0, LR_P_QW_START, 32'hABCD_1234, 4'h1);
    access (1'b0, 0, LR_P_QW_START, 0, 4'h0);
    access (1'b1, 0, LR_P_QW_START, 32'hABCD_5678, 4'h2);
    access (1'b0, 0, LR_P_QW_START, 0, 4'h0);
    access (1'b1, 1, LR_P_QW_LENGTH, 32'hFFFF_FFFF, 4'hF);
    access (1'b0, 1, LR_P_QW_LENGTH, 0, 4'h0);
    access (1'b1, 0, LR_P_REQ_STATUS, 1, 4'hF);
    access (1'b0, 0, LR_P_QW_PUSH, 0, 4'h0);
    access (1'b0, 0, 8'h7C, 0, 4'h0);
    access (1'b1, 0, 8'h7C, 0, 4'hF);
    access (1'b0, 2, LR_P_REQ_STATUS, 0, 4'h0);
    access (1'b1, 3, LR_P_PLOAM_PUSH, 1, 4'hF);

    $display("directed: push errors and a full window queue");
    set_cfg(0, 0, 20000, 10, 4, 6, 8, 500, 0, 800, 0, 1000, 0, 300, 0);
    set_cfg(0, 1, 38880, 10, 4, 6, 8, 500, 0, 800, 0, 1000, 0, 300, 0);
    set_cfg(1, 0, 30000, 20, 20, 20, 20, 0, 0, 0, 0, 0, 0, 0, 0);
    set_cfg(1, 1, 30000, 20, 20, 20, 20, 0, 0, 0, 0, 0, 0, 0, 0);
    push_window(0, 100, 11, 1);
    push_window(0, 38870, 11, 1);
    access_fs(1'b1, 0, LR_P_QW_PUSH, 1, 4'hF, 0, -1, err, rdata);
    tb_check(err === 1'b1, "window past the frame end accepted");
    access (1'b1, 0, LR_P_QW_LENGTH, 12, 4'hF);
    access (1'b1, 0, LR_P_QW_START, 38868, 4'hF);
    access_fs(1'b1, 0, LR_P_QW_PUSH, 7, 4'hF, 0, -1, err, rdata);
    tb_check(err === 1'b0, "window ending at the frame end refused");

    // frame 1: W3 at 0 and three that fail, then the full queue refuses W4
    access (1'b1, 0, LR_P_QW_START, 0, 4'hF);
    access (1'b1, 0, LR_P_QW_LENGTH, 0, 4'hF);
    frame_job(0, 0, 3);
    used_map(0, 16);
    settle();

    push_window(0, 0, 100, 3);
    push_window(0, 10000, 18870, 5);
    push_window(0, 50, 20, 6);
    push_window(0, 1000, 17800, 7);
    read_status(0);
    access_fs(1'b1, 0, LR_P_QW_PUSH, 4, 4'hF, 0, -1, err, rdata);
    tb_check(err === 1'b1, "push into a full window queue accepted");
    push_ploam(0, 5);
    push_ploam(0, 7);
    push_ploam(0, 5);
    push_ploam(0, 9);
    access_fs(1'b1, 0, LR_P_PLOAM_PUSH, 11, 4'hF, 0, -1, err, rdata);
    tb_check(err === 1'b1, "push into a full PLOAM queue accepted");

    $display("directed: rejection by space, overlap and cluster position");
    frame_job(0, 0, 5);
    ticks(CHECK_WAIT);
    tb_check(st_reject - reject_base == 3, "the three failing windows were not all rejected");
    read_status(0);
    pass1(0, 32);
    tb_check(st_flags >= 3, "PLOAM flags not seen in pass 1");

    $display("directed: discarded map offers the requests again");
    base = st_reoffer;
    cutoff(0, 1'b0);
    tb_check(st_reoffer - base == 1, "taken window not offered again");
    read_status(0);
    push_window(0, 29000, 600, 4);
    frame_job(0, 0, 5);
    ticks(CHECK_WAIT);
    tb_check(m_win_n[0] == 2, "two windows with displaced clusters not accepted");
    pass1(0, 16);

    $display("directed: fallback job plans no window and shows no flag");
    start_job(0, LR_JOB_FALLBACK, 1);
    pass1(0, 16);

    $display("directed: used map removes the requests with events");
    base = st_done;
    cutoff(0, 1'b1);
    tb_check(st_done - base == 2, "used map did not remove both windows");
    read_status(0);
    settle();

    $display("directed: second window measured from the first");
    push_window(0, 5000, 4000, 20);
    push_window(0, 9500, 9500, 21);
    push_window(0, 9500, 500, 22);
    frame_job(0, 0, 5);
    ticks(CHECK_WAIT);
    tb_check(st_reject - reject_base == 1,
             "window that pushes a cluster past its eighth not rejected");
    tb_check(m_win_n[0] == 2, "window after the first one not accepted");
    cutoff(0, 1'b1);
    settle();

    $display("directed: a port without room outside CAPACITY rejects every window");
    push_window(0, 20000, 100, 30);
    frame_job(0, 1, 5);
    ticks(CHECK_WAIT);
    tb_check(st_reject - reject_base == 1, "window accepted with CAPACITY at the frame length");
    cutoff(0, 1'b1);
    settle();

    $display("directed: space boundary and windows deferred");
    push_window(1, 0, 8859, 60);
    frame_job(1, 1, 5);
    ticks(CHECK_WAIT);
    tb_check(st_reject - reject_base == 0 && m_win_n[1] == 1,
             "window filling the space exactly refused");
    cutoff(1, 1'b1);
    push_window(1, 0, 8860, 61);
    frame_job(1, 1, 5);
    ticks(CHECK_WAIT);
    tb_check(st_reject - reject_base == 1 && m_win_n[1] == 0,
             "window one word over the space accepted");
    cutoff(1, 1'b1);
    for (k = 0; k < 4; k = k + 1) push_window(1, k * 1000, 100, 62 + k);
    frame_job(1, 0, 5);
    ticks(CHECK_WAIT);
    tb_check(st_defer - defer_base == 2 && m_win_n[1] == 2,
             "third and fourth windows not deferred");
    cutoff(1, 1'b1);
    frame_job(1, 0, 5);
    ticks(CHECK_WAIT);
    tb_check(m_win_n[1] == 2, "deferred windows not taken by the next job");
    cutoff(1, 1'b1);
    settle();

    $display("directed: push just before and just after the frame-start edge");
    for (k = 0; k <= 3; k = k + 1) begin
      access_fs(1'b1, 1, LR_P_PLOAM_PUSH, 40 + k, 4'hF, 1, k, err, rdata);
      ticks(2);
      start_job(1, LR_JOB_MAP, 0);
      used_map(1, 48);
      read_status(1);
    end
    frame_job(1, 0, 3);
    used_map(1, 48);
    settle();

    $display("directed: cut-off right after the job start abandons the check");
    push_window(1, 5000, 100, 50);
    push_window(1, 5050, 100, 51);
    push_ploam(1, 52);
    frame_job(1, 0, 3);
    cutoff(1, 1'b0);
    tb_check(st_abandon - abandon_base == 1, "check not abandoned");
    read_status(1);
    frame_job(1, 0, 3);
    used_map(1, 64);
    settle();
    $display("directed: cut-off in the last cycle of the check and one cycle later");
    push_window(1, 7000, 100, 53);
    frame_job(1, 0, 3);
    ticks(m_pend_end - cycle);
    cutoff(1, 1'b0);
    tb_check(st_abandon - abandon_base == 1,
             "cut-off in the last check cycle did not abandon the check");
    frame_job(1, 0, 3);
    ticks(m_pend_end - cycle + 1);
    cutoff(1, 1'b1);
    tb_check(st_abandon - abandon_base == 0 && st_done > 0, "check abandoned after its last cycle");
    settle();
  endtask

  // ---------------------------------------------------------------------
  // Random test

  // random access to one of the allowed ports
  task automatic random_access(input integer only_port);
    integer port;
    integer pick;
    integer value;
    port = (only_port >= 0) ? only_port : $urandom_range(0, NPORT - 1);
    if ($urandom_range(0, 40) == 0) port = $urandom_range(NPORT, 3);
    pick = $urandom_range(0, 9);
    case (pick)
      0, 1, 2: begin
        // window with mostly legal fields
        value = $urandom_range(0, 4) == 0 ? $urandom_range(0, 20) : $urandom_range(12, 8000);
        access (1'b1, port, LR_P_QW_LENGTH, value, 4'hF);
        access (1'b1, port, LR_P_QW_START, $urandom_range(0, 38880 - value + 200), 4'hF);
        access (1'b1, port, LR_P_QW_PUSH, $urandom_range(0, 15), $urandom_range(0, 4
                ) == 0 ? 4'h1 : 4'hF);
      end
      3, 4: access (1'b1, port, LR_P_PLOAM_PUSH, $urandom_range(0, 7), 4'hF);
      5: access (1'b0, port, LR_P_REQ_STATUS, 0, 4'h0);
      6:
      access ($urandom_range(0, 1), port, $urandom_range(0, 1) ? LR_P_QW_START : LR_P_QW_LENGTH,
              $urandom, $urandom_range(0, 15));
      7:
      access ($urandom_range(0, 1), port, $urandom_range(0, 1) ? 8'h7C : LR_P_REQ_STATUS, $urandom,
              4'hF);
      default: access (1'b0, port, $urandom_range(0, 1) ? LR_P_QW_PUSH : LR_P_PLOAM_PUSH, 0, 4'h0);
    endcase
  endtask

  integer reset_pct = 0;

  task automatic maybe_reset;
    if (reset_pct > 0 && $urandom_range(0, 99) < reset_pct) do_reset($urandom_range(1, 4));
  endtask

  // one frame of a port: requests, FS, a job or none, and the cut-off
  task automatic random_frame(input integer port, input integer nest);
    integer other;
    integer k;
    integer pick;
    integer reads;
    logic err;
    logic [31:0] rdata;
    other = (port + 1) % NPORT;
    for (k = $urandom_range(0, 4); k > 0; k = k - 1) random_access(-1);
    if ($urandom_range(0, 2) == 0) begin
      access_fs(1'b1, port, $urandom_range(0, 1) ? LR_P_PLOAM_PUSH : LR_P_QW_PUSH, $urandom_range(
                0, 7), 4'hF, port, $urandom_range(0, 3), err, rdata);
      tick();
    end else begin
      frame_start(port);
    end
    if ($urandom_range(0, 5) == 0) random_cfg(port, $urandom_range(0, 1));
    if ($urandom_range(0, 3) == 0) set_room(port, $urandom_range(0, 5), $urandom_range(0, 5));
    else set_room(port, NGRANT, NBURST);
    ticks($urandom_range(1, 8));
    maybe_reset();
    pick = $urandom_range(0, 19);
    if (pick < 2) begin
      // dropped job
      ticks($urandom_range(0, 20));
      cutoff(port, 1'b0);
    end else if (pick < 4) begin
      // cut-off in the cycle after the job start or during the check
      start_job(port, LR_JOB_MAP, $urandom_range(0, 1));
      case ($urandom_range(
          0, 2
      ))
        0: ticks($urandom_range(0, 150));
        1: if (m_pend != 0) ticks(m_pend_end - cycle + $urandom_range(0, 2) - 1);
        default: ;
      endcase
      cutoff(port, 1'b0);
    end else begin
      start_job(port, LR_JOB_MAP, $urandom_range(0, 1));
      for (k = $urandom_range(0, 6); k > 0; k = k - 1) random_access(-1);
      ticks(CHECK_WAIT);
      maybe_reset();
      reads = $urandom_range(0, 3) == 0 ? NALLOC : 32;
      pass1(port, reads);
      maybe_reset();
      for (k = $urandom_range(0, 3); k > 0; k = k - 1) random_access(other);
      if (nest != 0 && $urandom_range(0, 2) == 0) random_frame(other, 0);
      if ($urandom_range(0, 4) == 0) begin
        start_job(port, LR_JOB_FALLBACK, $urandom_range(0, 1));
        pass1(port, 16);
      end
      cutoff(port, $urandom_range(0, 99) < 60);
      maybe_reset();
    end
    ticks($urandom_range(0, 12));
  endtask

  task automatic test_random(input integer frames);
    integer k;
    for (k = 0; k < 4; k = k + 1) random_cfg(k / 2, k % 2);
    for (k = 0; k < frames; k = k + 1) begin
      random_frame($urandom_range(0, NPORT - 1), 1);
      if (k % 50 == 49) begin
        $display("random: %0d frames, %0d accepted, %0d rejected, %0d done, %0d offered again",
                 k + 1, st_accept, st_reject, st_done, st_reoffer);
      end
    end
    settle();
  endtask

  // ---------------------------------------------------------------------

  string  test_name;
  integer seed;
  integer frames;

  initial begin
    integer k;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    $display("lr_qwn_tb: test %s, seed %0d", test_name, seed);
    void'($urandom(seed));
    for (k = 0; k < NPORT; k = k + 1) frame_num[k] = 0;
    for (k = 0; k < NPORT * NBANK; k = k + 1) begin
      set_cfg(k / NBANK, k % NBANK, 30000, 10, 10, 10, 10, 0, 0, 0, 0, 0, 0, 0, 0);
    end
    m_reset();
    for (k = 0; k < NPORT; k = k + 1) set_room(k, NGRANT, NBURST);

    // leave reset in the middle of a cycle and access in the first cycle
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "directed") begin
      test_directed();
    end else if (test_name == "random") begin
      plan_skip = 1;
      test_random(frames);
    end else if (test_name == "reset") begin
      reset_pct = 8;
      plan_skip = 1;
      test_random(frames);
    end else begin
      tb_error($sformatf("unknown test %s", test_name));
    end
    $display("lr_qwn_tb: %0d accepted, %0d rejected, %0d deferred, %0d done, %0d offered again",
             st_accept, st_reject, st_defer, st_done, st_reoffer);
    $display("lr_qwn_tb: %0d PLOAM flags, %0d abandoned checks, %0d resets, %0d cycles", st_flags,
             st_abandon, st_resets, cycle);
    $display("lr_qwn_tb: %0d PLOAM requests dropped, %0d windows rejected for room", st_drop,
             st_room);
    tb_finish();
  end

  // cycle watchdog
  initial begin
    #(2.5 * 5000000);
    $display("ERROR: watchdog expired after 5,000,000 cycles");
    tb_finish();
  end

endmodule
