// lr_tme unit testbench
`timescale 1ns / 1ps

module lr_tme_tb;

  `include "lr_defs.vh"
  `include "lr_tb_check.svh"

`ifdef TME_TB_FOUR_PORTS
  localparam int NPORT = 4;
`else
  localparam int NPORT = 2;
`endif
  localparam int NALLOC = 8;
  localparam int USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam int MAXREC = 16;

  // test knobs
  string test_name;
  int unsigned seed;
  int frames;
  int mid_resets;
  int rp_pct;
  int used_pct;
  int used_gap;
  int used_span;
  bit flood;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // drives, decided at each rising edge and seen by the design one edge later
  logic [NPORT-1:0] rp_valid;
  logic [NPORT*LR_RP_W-1:0] rp_data;
  logic [NPORT-1:0] used_valid;
  logic [NPORT*USED_W-1:0] used_data;
  logic p1_rd;
  logic [LR_PORT_W-1:0] p1_port;
  logic [LR_ALLOC_W-1:0] p1_index;
  logic [NPORT-1:0] bank;
  logic [LR_FNUM_W-1:0] frame[NPORT];
  int probe_size[NPORT][2];
  int probe_period[NPORT][2];
  int high[NPORT][2];

  logic [NPORT-1:0] rp_valid_d;
  logic [NPORT*LR_RP_W-1:0] rp_data_d;
  logic [NPORT-1:0] used_valid_d;
  logic [NPORT*USED_W-1:0] used_data_d;
  logic p1_rd_d;
  logic [LR_PORT_W-1:0] p1_port_d;
  logic [LR_ALLOC_W-1:0] p1_index_d;
  logic [NPORT-1:0] bank_d;
  logic [NPORT*LR_FNUM_W-1:0] frame_d;
  logic [NPORT*2*LR_PCFG_W-1:0] pcfg_d;
  wire [NPORT*LR_TMP_W-1:0] tme_probe_d;
  wire [NPORT*2*LR_RPC_W-1:0] rp_cfg_d;

  // form the probe fields of each active bank and the replay fields of
  // every bank, as lr_csr presents them
  `include "lr_tb_pcfg.svh"
  genvar cfg_port;
  genvar cfg_bank;
  generate
    for (cfg_port = 0; cfg_port < NPORT; cfg_port = cfg_port + 1) begin : g_cfg
      assign tme_probe_d[cfg_port*LR_TMP_W+LR_TMP_SIZE_LSB+:16] =
          pcfg_d[(cfg_port*2+bank_d[cfg_port])*LR_PCFG_W+LR_PCFG_TMSIZE_LSB+:16];
      assign tme_probe_d[cfg_port*LR_TMP_W+LR_TMP_PER_LSB+:4] =
          pcfg_d[(cfg_port*2+bank_d[cfg_port])*LR_PCFG_W+LR_PCFG_TMPER_LSB+:4];
      for (cfg_bank = 0; cfg_bank < 2; cfg_bank = cfg_bank + 1) begin : g_bank
        assign rp_cfg_d[(cfg_port*2+cfg_bank)*LR_RPC_W+:LR_RPC_W] =
            tb_replay_fields(pcfg_d[(cfg_port*2+cfg_bank)*LR_PCFG_W+:LR_PCFG_W]);
      end
    end
  endgenerate

  logic tme_init_done;
  logic [NPORT-1:0] tme_rp_ready;
  logic [NPORT-1:0] tme_used_ready;
  logic [LR_OCC_W-1:0] tme_p1_demand;
  logic [NPORT-1:0] tme_busy;

  lr_tme #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(tme_init_done),
      .tme_init_done(tme_init_done),
      .map_rp_valid(rp_valid_d),
      .tme_rp_ready(tme_rp_ready),
      .map_rp_data(rp_data_d),
      .rpt_used_valid(used_valid_d),
      .tme_used_ready(tme_used_ready),
      .rpt_used_data(used_data_d),
      .asg_p1_rd(p1_rd_d),
      .asg_p1_port(p1_port_d),
      .asg_p1_index(p1_index_d),
      .tme_p1_demand(tme_p1_demand),
      .csr_tme_probe(tme_probe_d),
      .csr_rp_cfg(rp_cfg_d),
      .csr_bank(bank_d),
      .csr_frame_num(frame_d),
      .tme_busy(tme_busy)
  );

  // random numbers
  `include "lr_tb_random.svh"

  // ---------------------------------------------------------------------
  // model of the TM table, from the traffic monitoring specification
  int m_used[NPORT][NALLOC];
  int m_granted[NPORT][NALLOC];
  int m_seq[NPORT][NALLOC];
  int m_avg_used[NPORT][NALLOC];
  int m_avg_granted[NPORT][NALLOC];
  int m_est[NPORT][NALLOC];
  int m_replays[NPORT];
  int folds;
  int high_folds;
  int saturations;

  task automatic model_reset();
    for (int p = 0; p < NPORT; p++) begin
      m_replays[p] = 0;
      for (int a = 0; a < NALLOC; a++) begin
        m_used[p][a] = 0;
        m_granted[p][a] = 0;
        m_seq[p][a] = 0;
        m_avg_used[p][a] = 0;
        m_avg_granted[p][a] = 0;
        m_est[p][a] = 0;
      end
    end
  endtask

  function automatic int sat16(longint value);
    return (value > 65535) ? 65535 : int'(value);
  endfunction

  task automatic model_used(int p, int a, int words);
    if (m_used[p][a] + words > 65535) saturations++;
    m_used[p][a] = sat16(longint'(m_used[p][a]) + words);
  endtask

  task automatic model_replay(int p, int a, int size, bit last, int high_value);
    if (size > 0) begin
      if (m_seq[p][a] == m_replays[p]) begin
        m_granted[p][a] = sat16(longint'(m_granted[p][a]) + size);
      end else begin
        longint u = m_avg_used[p][a];
        longint g;
        bit is_high;
        u = (u + 16 * longint'(m_used[p][a])) / 2;
        g = (longint'(m_avg_granted[p][a]) + 16 * longint'(m_granted[p][a])) / 2;
        is_high = high_value != 0 && 256 * u >= longint'(high_value) * g;
        m_avg_used[p][a] = int'(u);
        m_avg_granted[p][a] = int'(g);
        if (is_high) m_est[p][a] = sat16((3 * u + 15) / 16);
        else m_est[p][a] = sat16((5 * u + 63) / 64);
        m_used[p][a] = 0;
        m_granted[p][a] = size;
        m_seq[p][a] = m_replays[p];
        folds++;
        if (is_high) high_folds++;
      end
    end
    if (last) m_replays[p] = (m_replays[p] + 1) % 65536;
  endtask

  // configuration fields as the design sees them in this cycle
  function automatic int cfg_field(int p, int lsb, int width);
    int b = int'(bank_d[p]);
    return int'(pcfg_d[(p*2+b)*LR_PCFG_W+lsb+:16]) & ((1 << width) - 1);
  endfunction

  // a field of the bank that built a replayed map, as the design sees it
  function automatic int cfg_bank_field(int p, int b, int lsb, int width);
    return int'(pcfg_d[(p*2+b)*LR_PCFG_W+lsb+:16]) & ((1 << width) - 1);
  endfunction

  function automatic int model_demand(int p, int a);
    int demand = m_est[p][a];
    int size = cfg_field(p, LR_PCFG_TMSIZE_LSB, 16);
    int mask = (1 << cfg_field(p, LR_PCFG_TMPER_LSB, 4)) - 1;
    int frame_now = int'(frame_d[p*LR_FNUM_W+:LR_FNUM_W]);
    if (size != 0 && ((frame_now + a) & mask) == 0) demand += size;
    return demand;
  endfunction

  // compare every field of the table when a port is quiet
  task automatic compare_table(int p);
    for (int a = 0; a < NALLOC; a++) begin
      logic [103:0] e;
      if (p == 0) e = dut.g_port[0].u_port.u_table.g_flop.ram_array[a];
`ifdef TME_TB_FOUR_PORTS
      else if (p == 2) e = dut.g_port[2].u_port.u_table.g_flop.ram_array[a];
      else if (p == 3) e = dut.g_port[3].u_port.u_table.g_flop.ram_array[a];
`endif
      else e = dut.g_port[1].u_port.u_table.g_flop.ram_array[a];
      tb_check(int'(e[15:0]) == m_used[p][a] && int'(e[31:16]) == m_granted[p][a] &&
               int'(e[47:32]) == m_seq[p][a] && int'(e[67:48]) == m_avg_used[p][a] &&
               int'(e[87:68]) == m_avg_granted[p][a] && int'(e[103:88]) == m_est[p][a],
               $sformatf("port %0d entry %0d: %h, model used %0d granted %0d seq %0d avg %0d/%0d est %0d",
               p, a, e, m_used[p][a], m_granted[p][a], m_seq[p][a], m_avg_used[p][a],
               m_avg_granted[p][a], m_est[p][a]));
    end
  endtask

  // ---------------------------------------------------------------------
  // stimulus state
  logic [LR_RP_W-1:0] rp_list[NPORT][MAXREC];
  int rp_count[NPORT];
  int rp_next[NPORT];
  int used_words_list[NPORT][256];
  int used_alloc_list[NPORT][256];
  int used_count[NPORT];
  int used_next[NPORT];
  int phase[NPORT];  // 0 replay, 1 wait quiet, 2 job wanted, 3 gap
  int gap[NPORT];
  int frames_done[NPORT];
  bit auto_frames;
  bit auto_used;
  bit job_busy;
  int job_port;
  int job_index;
  bit pipe_valid[3];
  int pipe_expect[3];
  int held_demand;
  int pipe_port[3];
  int pipe_index[3];
  int last_demand[NPORT][NALLOC];
  int checks_demand;
  int checks_nonzero;
  int probes_seen;
  int used_taken;
  int replay_taken;
  int same_edge;
  int ready_low_valid;
  int cycle_count;
  int used_first;
  int used_last;
  int used_got;
  int parks;

  // one replay of random grants, sometimes empty
  task automatic make_replay(int p);
    int n = chance(15) ? 0 : 1 + rnd_below(6);
    rp_count[p] = (n == 0) ? 1 : n;
    rp_next[p] = 0;
    for (int i = 0; i < rp_count[p]; i++) begin
      logic [LR_RP_W-1:0] r = '0;
      r[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(rnd_below(NALLOC));
      r[LR_ME_START_LSB+:LR_WORD_W] = LR_WORD_W'(rnd());
      if (n != 0 && !chance(10)) r[LR_ME_SIZE_LSB+:LR_WORD_W] = chance(5) ? 16'hFFF0 : LR_WORD_W'(1 + rnd_below(3000));
      r[LR_RP_FTAG_LSB+:4] = 4'(frame[p] + 1);
      r[LR_RP_LAST] = (i == rp_count[p] - 1);
      // mostly the bank in force, sometimes the other one as after a flip
      r[LR_RP_BANK] = chance(80) ? bank[p] : ~bank[p];
      rp_list[p][i] = r;
    end
  endtask

  // ---------------------------------------------------------------------
  // cycle process
  always @(posedge clk) begin
    if (rst_n) begin
      cycle_step();
    end
    drive_copies();
  end

  task automatic drive_copies();
    rp_valid_d <= rp_valid;
    rp_data_d <= rp_data;
    used_valid_d <= used_valid;
    used_data_d <= used_data;
    p1_rd_d <= p1_rd;
    p1_port_d <= p1_port;
    p1_index_d <= p1_index;
    bank_d <= bank;
    for (int p = 0; p < NPORT; p++) begin
      frame_d[p*LR_FNUM_W+:LR_FNUM_W] <= frame[p];
      for (int b = 0; b < 2; b++) begin
        logic [LR_PCFG_W-1:0] c = {LR_PCFG_W{1'b1}};
        c[LR_PCFG_TMSIZE_LSB+:16] = 16'(probe_size[p][b]);
        c[LR_PCFG_TMPER_LSB+:4] = 4'(probe_period[p][b]);
        c[LR_PCFG_TMHIGH_LSB+:8] = 8'(high[p][b]);
        pcfg_d[(p*2+b)*LR_PCFG_W+:LR_PCFG_W] <= c;
      end
    end
  endtask

  task automatic cycle_step();
    // demand, LR_P1_LAT cycles after each read
    if (!pipe_valid[2]) begin
      tb_check(int'(tme_p1_demand) == held_demand, $sformatf(
               "demand %0d between reads, held %0d", tme_p1_demand, held_demand));
    end else begin
      held_demand = pipe_expect[2];
    end
    if (pipe_valid[2]) begin
      tb_check(int'(tme_p1_demand) == pipe_expect[2], $sformatf(
               "port %0d entry %0d: demand %0d, model %0d", pipe_port[2], pipe_index[2],
               tme_p1_demand, pipe_expect[2]));
      last_demand[pipe_port[2]][pipe_index[2]] = int'(tme_p1_demand);
      checks_demand++;
      if (pipe_expect[2] != 0) checks_nonzero++;
    end
    for (int s = 2; s > 0; s--) begin
      pipe_valid[s]  = pipe_valid[s-1];
      pipe_expect[s] = pipe_expect[s-1];
      pipe_port[s]   = pipe_port[s-1];
      pipe_index[s]  = pipe_index[s-1];
    end
    pipe_valid[0] = p1_rd_d;
    if (p1_rd_d) begin
      int p = int'(p1_port_d);
      int a = int'(p1_index_d);
      pipe_port[0] = p;
      pipe_index[0] = a;
      pipe_expect[0] = model_demand(p, a);
      if (pipe_expect[0] != m_est[p][a]) probes_seen++;
    end

    cycle_count++;
    if (dut.s1_park) parks++;

    // transfers at this edge, used words first
    for (int p = 0; p < NPORT; p++) begin
      bit used_xfer = used_valid_d[p] && tme_used_ready[p];
      bit rp_xfer = rp_valid_d[p] && tme_rp_ready[p];
      if (!tme_init_done) tb_check(!tme_used_ready[p] && !tme_rp_ready[p], "readies low before init");
      if ((used_valid_d[p] && !tme_used_ready[p]) || (rp_valid_d[p] && !tme_rp_ready[p]))
        ready_low_valid++;
      if (used_xfer && rp_xfer) same_edge++;
      if (used_xfer) begin
        logic [USED_W-1:0] u = used_data_d[p*USED_W+:USED_W];
        if (used_got == 0) used_first = cycle_count;
        used_last = cycle_count;
        used_got++;
        model_used(p, int'(u[LR_ALLOC_W-1:0]), int'(u[LR_ALLOC_W+:LR_WORD_W]));
        used_taken++;
        used_valid[p] = 1'b0;
      end
      if (rp_xfer) begin
        logic [LR_RP_W-1:0] r = rp_data_d[p*LR_RP_W+:LR_RP_W];
        model_replay(p, int'(r[LR_ME_ALLOC_LSB+:LR_ALLOC_W]), int'(r[LR_ME_SIZE_LSB+:LR_WORD_W]),
                     r[LR_RP_LAST], cfg_bank_field(p, int'(r[LR_RP_BANK]), LR_PCFG_TMHIGH_LSB, 8));
        replay_taken++;
        rp_valid[p] = 1'b0;
        rp_next[p]++;
      end
    end
    drive();
  endtask

  // decide the drives of the next cycle
  task automatic drive();
    p1_rd = 1'b0;
    if (job_busy) begin
      if (job_index < NALLOC) begin
        p1_rd = 1'b1;
        p1_port = LR_PORT_W'(job_port);
        p1_index = LR_ALLOC_W'(job_index);
        job_index++;
      end else begin
        job_busy = 0;
        phase[job_port] = 3;
        gap[job_port] = rnd_below(40);
        frames_done[job_port]++;
      end
    end

    for (int p = 0; p < NPORT; p++) begin
      // replay records, held until taken
      if (phase[p] == 0 && !rp_valid[p]) begin
        if (rp_next[p] == rp_count[p]) phase[p] = 1;
        else if (chance(rp_pct)) begin
          rp_valid[p] = 1'b1;
          rp_data[p*LR_RP_W+:LR_RP_W] = rp_list[p][rp_next[p]];
        end
      end

      // the FS barrier waits for the port's updates
      if (phase[p] == 1 && !tme_busy[p] && !rp_valid_d[p]) begin
        frame[p] = frame[p] + 1'b1;
        if (chance(10)) bank[p] = ~bank[p];
        phase[p] = 2;
      end
      if (phase[p] == 3) begin
        if (gap[p] > 0) gap[p]--;
        else if (auto_frames) begin
          make_replay(p);
          phase[p] = 0;
        end
      end

      // used words, held until taken
      if (!used_valid[p]) begin
        if (used_next[p] < used_count[p]) begin
          used_valid[p] = 1'b1;
          used_data[p*USED_W+:USED_W] = {
            LR_WORD_W'(used_words_list[p][used_next[p]]), LR_ALLOC_W'(used_alloc_list[p][used_next[p]])
          };
          used_next[p]++;
        end else if (auto_used && !(flood && phase[p] == 1) && chance(used_pct)) begin
          // a flood pauses at the frame start, as the ingest does at its barrier
          used_valid[p] = 1'b1;
          used_data[p*USED_W+:USED_W] = {
            LR_WORD_W'(chance(3) ? 16'hFF00 : rnd_below(2000)), LR_ALLOC_W'(rnd_below(used_span))
          };
        end
      end
    end

    // one job at a time, over all entries of its port
    if (!job_busy && !p1_rd) begin
      for (int p = 0; p < NPORT; p++) begin
        if (!job_busy && phase[p] == 2) begin
          job_busy = 1;
          job_port = p;
          job_index = 0;
        end
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic clear_state();
    rp_valid = '0;
    rp_data = '0;
    used_valid = '0;
    used_data = '0;
    p1_rd = 1'b0;
    p1_port = '0;
    p1_index = '0;
    job_busy = 0;
    for (int s = 0; s < 3; s++) pipe_valid[s] = 0;
    held_demand = 0;
    for (int p = 0; p < NPORT; p++) begin
      rp_count[p] = 0;
      rp_next[p] = 0;
      used_count[p] = 0;
      used_next[p] = 0;
      phase[p] = 3;
      gap[p] = 0;
      frame[p] = '0;
    end
  endtask

  // Reset at a falling edge. A replay record and a used-word record are
  // offered from the first cycle after the release.
  task automatic apply_reset(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    model_reset();
    wait_cycles(low_cycles);
    for (int p = 0; p < NPORT; p++) begin
      rp_count[p] = 1;
      rp_list[p][0] = '0;
      rp_list[p][0][LR_ME_ALLOC_LSB+:LR_ALLOC_W] = 2;
      rp_list[p][0][LR_ME_SIZE_LSB+:LR_WORD_W] = 100;
      rp_list[p][0][LR_RP_LAST] = 1'b1;
      rp_valid[p] = 1'b1;
      rp_data[p*LR_RP_W+:LR_RP_W] = rp_list[p][0];
      phase[p] = 0;
      used_valid[p] = 1'b1;
      used_data[p*USED_W+:USED_W] = {16'd50, 10'd2};
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int n = 0;
    while (!tme_init_done) begin
      @(negedge clk);
      n++;
      if (n > NALLOC + 20) begin
        tb_error("tme_init_done did not rise");
        tb_finish();
      end
    end
    tb_check(n == NALLOC, $sformatf("tme_init_done after %0d cycles, expected %0d", n, NALLOC));
  endtask

  task automatic wait_quiet();
    int n = 0;
    bit busy = 1;
    while (busy && n < 20000) begin
      @(negedge clk);
      n++;
      busy = job_busy || tme_busy != '0 || used_valid != '0 || rp_valid != '0;
      for (int p = 0; p < NPORT; p++) if (phase[p] != 3 || used_next[p] < used_count[p]) busy = 1;
    end
    tb_check(!busy, "traffic drained");
  endtask

  // ---------------------------------------------------------------------
  // now and then, redraw the probe and high-value settings of one bank per port
  task automatic vary_probes();
    if (chance(5)) begin
      for (int p = 0; p < NPORT; p++) begin
        int b = rnd_below(2);
        probe_size[p][b] = chance(30) ? 0 : rnd_below(300);
        probe_period[p][b] = rnd_below(4);
        high[p][b] = chance(20) ? 0 : 150 + rnd_below(106);
      end
    end
  endtask

  // random traffic on both ports
  task automatic run_random();
    int segment = frames / (mid_resets + 1);
    for (int r = 0; r <= mid_resets; r++) begin
      wait_init();
      auto_frames = 1;
      auto_used = 1;
      while (frames_done[0] < segment * (r + 1)) begin
        wait_cycles(100);
        vary_probes();
      end
      if (r < mid_resets) begin
        $display("random: reset in mid-traffic at %0t", $time);
        for (int p = 0; p < NPORT; p++) frames_done[p] = segment * (r + 1);
        apply_reset(1 + rnd_below(4));
      end
    end
    auto_frames = 0;
    auto_used = 0;
    wait_quiet();
    for (int p = 0; p < NPORT; p++) compare_table(p);
    tb_check(folds > 0 && high_folds > 0 && folds > high_folds, "folds of both kinds");
    tb_check(probes_seen > 0 && same_edge > 0 && ready_low_valid > 0, "probes, same-edge records, backpressure");
  endtask

  // ---------------------------------------------------------------------
  // closed loop on one allocation: grants follow the demand, used words
  // follow the traffic, and every used record arrives before the next replay
  int traffic;
  int grant_now;

  task automatic loop_frame(int a, bit discard);
    int d;
    // the job reads the demand
    phase[0] = 1;
    while (phase[0] != 3) @(negedge clk);
    d = last_demand[0][a];
    // the used words of the frame granted by the previous used map
    if (grant_now > 0) begin
      int w = (traffic < grant_now) ? traffic : grant_now;
      used_alloc_list[0][used_count[0]] = a;
      used_words_list[0][used_count[0]] = w / 2;
      used_count[0]++;
      used_alloc_list[0][used_count[0]] = a;
      used_words_list[0][used_count[0]] = w - w / 2;
      used_count[0]++;
    end
    wait_quiet();
    // the replay of the used map, or of an empty fallback map
    rp_next[0] = 0;
    if (discard) begin
      rp_count[0] = 1;
      rp_list[0][0] = '0;
      rp_list[0][0][LR_RP_LAST] = 1'b1;
      grant_now = 0;
    end else if (d > 0) begin
      int g = (d > 65535) ? 65535 : d;
      rp_count[0] = 2;
      rp_list[0][0] = '0;
      rp_list[0][0][LR_ME_ALLOC_LSB+:LR_ALLOC_W] = LR_ALLOC_W'(a);
      rp_list[0][0][LR_ME_SIZE_LSB+:LR_WORD_W] = LR_WORD_W'(g - g / 3);
      rp_list[0][1] = rp_list[0][0];
      rp_list[0][1][LR_ME_SIZE_LSB+:LR_WORD_W] = LR_WORD_W'(g / 3);
      rp_list[0][1][LR_RP_LAST] = 1'b1;
      grant_now = g;
    end else begin
      rp_count[0] = 1;
      rp_list[0][0] = '0;
      rp_list[0][0][LR_RP_LAST] = 1'b1;
      grant_now = 0;
    end
    phase[0] = 0;
    while (phase[0] == 0) @(negedge clk);
  endtask

  function automatic int ceil_log(real ratio, real base);
    int n = 0;
    real v = 1.0;
    while (v < ratio) begin
      v = v * base;
      n++;
    end
    return n;
  endfunction

  task automatic run_step();
    int a = 3;
    int est_before;
    int bound;
    int reached;
    int u0;
    int r;
    auto_frames = 0;
    auto_used = 0;
    probe_size[0][0] = 64;
    probe_period[0][0] = 2;
    high[0][0] = 224;
    traffic = 0;
    grant_now = 0;
    wait_init();
    wait_quiet();

    // idle: the estimate stays zero and probes come every fourth frame
    for (int f = 0; f < 8; f++) begin
      loop_frame(a, 0);
      tb_check(m_est[0][a] == 0, "idle estimate stays zero");
    end
    tb_check(probes_seen >= 2 * NALLOC / 4, $sformatf("probes in the idle frames (%0d)", probes_seen));

    // steady traffic of 200 words per frame
    traffic = 200;
    reached = -1;
    for (int f = 1; f <= 24; f++) begin
      loop_frame(a, 0);
      if (reached < 0 && m_est[0][a] != 0) begin
        reached = f;
        $display("step: first estimate %0d, averages %0d/%0d", m_est[0][a], m_avg_used[0][a],
                 m_avg_granted[0][a]);
        tb_check(m_est[0][a] <= 96, "first estimate at most 1.5 times the probe size");
      end
    end
    $display("step: first estimate after %0d frames of traffic", reached);
    tb_check(reached > 0 && reached <= 2 * 4 + 1, "two probes give the first estimate");
    $display("step: steady estimate %0d for 200 words per frame", m_est[0][a]);
    tb_check(m_est[0][a] >= 200 && m_est[0][a] <= 300, "steady estimate near 1.25 times the traffic");

    // a discarded map leaves the estimate as it was
    est_before = m_est[0][a];
    loop_frame(a, 1);
    wait_quiet();
    tb_check(m_est[0][a] == est_before, "a discarded map leaves the estimate");
    compare_table(0);
    loop_frame(a, 0);

    // step up to 3000 words per frame
    // Frame 1 of the step is the grant of the frame before the loop, the first to meet the new
    // traffic. The fold of loop frame f closes frame f of the step, and frame f + 2 is granted its
    // estimate.
    est_before = m_est[0][a];
    traffic = 3000;
    bound = ceil_log(3000.0 / est_before, 1.5) + 2;
    reached = -1;
    for (int f = 1; f <= bound + 6; f++) begin
      loop_frame(a, 0);
      if (reached < 0 && m_est[0][a] >= 3000) reached = f + 2;
    end
    $display("step up: estimate %0d granted 3000 in frame %0d of the step, bound %0d", est_before,
             reached, bound);
    tb_check(reached > 0 && reached <= bound, "step up within the stated frames");

    // step down to 500 words per frame
    for (int f = 0; f < 10; f++) loop_frame(a, 0);
    u0 = m_avg_used[0][a] / 16;
    r = 500;
    traffic = r;
    bound = ceil_log(8.0 * (u0 - r) / r, 2.0) + 3;
    reached = -1;
    for (int f = 1; f <= bound + 6; f++) begin
      loop_frame(a, 0);
      if (reached < 0 && m_est[0][a] * 8 <= 625 * 9 && m_est[0][a] * 8 >= 625 * 7)
        reached = f;
    end
    $display("step down: average %0d to 500, estimate within one eighth of 625 after %0d frames, bound %0d",
             u0, reached, bound);
    tb_check(reached > 0 && reached <= bound, "step down within the stated frames");
    wait_quiet();
    compare_table(0);
  endtask

  // Worked example of the step up in the traffic monitor specification. The expected averages,
  // estimates and grants are the figures of its table, computed by hand from the fold rule.
  task automatic set_probe(int size);
    probe_size[0][0] = size;
    probe_size[0][1] = size;
  endtask

  // The allocation is read early in the job, so its demand is out before the job ends.
  task automatic run_table();
    int a = 1;
    int grant[1:8] = '{125, 125, 338, 357, 686, 879, 1468, 2053};
    int avg_used[1:8] = '{1800, 1900, 3654, 4683, 7829, 10946, 17217, 25032};
    int avg_granted[1:8] = '{2000, 2000, 3704, 4708, 7842, 10953, 17220, 25034};
    int estimate[1:8] = '{338, 357, 686, 879, 1468, 2053, 3229, 4694};
    int first = -1;
    int backlog = 0;
    logic [103:0] e;
    auto_frames = 0;
    auto_used = 0;
    grant_now = 0;

    // Both banks carry the same settings, because the bank flips at random frame starts.
    for (int b = 0; b < 2; b++) begin
      probe_period[0][b] = 0;
      high[0][b] = 220;
    end
    wait_init();
    wait_quiet();

    // settle at 100 words per frame: one fold of 200 used in 250 granted, then 100 in 125
    set_probe(250);
    traffic = 200;
    loop_frame(a, 0);
    set_probe(125);
    loop_frame(a, 0);
    set_probe(0);
    traffic = 100;
    loop_frame(a, 0);
    wait_quiet();
    e = dut.g_port[0].u_port.u_table.g_flop.ram_array[a];
    $display("table: frame 0, averages %0d/%0d, estimate %0d", e[67:48], e[87:68], e[103:88]);
    tb_check(e[67:48] == 20'd1600 && e[87:68] == 20'd2000 && e[103:88] == 16'd125,
             "settled averages 1600/2000 and estimate 125");

    // step up to 2000 words per frame, with the backlog offered in later frames
    for (int k = 1; k <= 8; k++) begin
      tb_check(grant_now == grant[k], $sformatf("frame %0d granted %0d, table %0d", k, grant_now, grant[k]));
      if (first < 0 && grant_now >= 2000) first = k;
      backlog = backlog + 2000;
      traffic = backlog;
      backlog = backlog - ((backlog < grant_now) ? backlog : grant_now);
      loop_frame(a, 0);
      wait_quiet();
      e = dut.g_port[0].u_port.u_table.g_flop.ram_array[a];
      $display("table: frame %0d, grant %0d, averages %0d/%0d, estimate %0d", k, grant[k], e[67:48], e[87:68],
               e[103:88]);
      tb_check(int'(e[67:48]) == avg_used[k] && int'(e[87:68]) == avg_granted[k] && int'(e[103:88]) == estimate[k],
               $sformatf("frame %0d: averages %0d/%0d, estimate %0d, table %0d/%0d, %0d", k, e[67:48], e[87:68],
                         e[103:88], avg_used[k], avg_granted[k], estimate[k]));
    end
    tb_check(first == 8, $sformatf("first grant of 2000 words in frame %0d, table 8", first));
    compare_table(0);
  endtask

  // ---------------------------------------------------------------------
  // Used-word floods. Each port in the burst offers a record in every cycle
  // from its list, and the rate is taken from the first to the last transfer.
  task automatic flood_burst(int ports, int count, int pattern, string name, output real rate);
    int span;
    for (int p = 0; p < ports; p++) begin
      used_count[p] = 0;
      used_next[p] = 0;
      for (int i = 0; i < count; i++) begin
        int a;
        case (pattern)
          0: a = 3;
          1: a = 2 + i % 2;
          2: a = 1 + rnd_below(3);
          default: a = (i + p) % NALLOC;
        endcase
        used_alloc_list[p][i] = a;
        used_words_list[p][i] = chance(5) ? 16'hFF00 : rnd_below(2000);
        used_count[p]++;
      end
    end
    used_got = 0;
    wait_quiet();
    span = used_last - used_first + 1;
    rate = real'(used_got) / real'(span);
    $display("flood: %s, %0d records in %0d cycles, %0.3f per cycle", name, used_got, span, rate);
    tb_check(used_got == ports * count, $sformatf("%s: every record taken", name));
    for (int p = 0; p < NPORT; p++) compare_table(p);
  endtask

  task automatic run_flood();
    real rate;
    auto_frames = 0;
    auto_used = 0;
    wait_init();
    wait_quiet();

    // one port alone: one entry, two in turn, three at random, all in turn
    flood_burst(1, 200, 0, "port 0 alone on one entry", rate);
    tb_check(rate >= 1.0, "a lone port on one entry takes one record per cycle");
    flood_burst(1, 200, 1, "port 0 alone on two entries in turn", rate);
    tb_check(rate >= 0.5, "a lone port takes a record every second cycle at least");
    flood_burst(1, 200, 2, "port 0 alone on three entries at random", rate);
    tb_check(rate >= 0.5, "a lone port takes a record every second cycle at least");
    flood_burst(1, 200, 3, "port 0 alone on every entry in turn", rate);
    tb_check(rate >= 0.5, "a lone port takes a record every second cycle at least");

    // every port at once: one update per cycle in total
    flood_burst(NPORT, 200, 2, "every port on three entries at random", rate);
    tb_check(rate >= 1.0, "the ports together take one record per cycle");
    flood_burst(NPORT, 200, 3, "every port on every entry in turn", rate);
    tb_check(rate >= 1.0, "the ports together take one record per cycle");

    // frames with jobs and replays on every port under a flood of three entries
    used_pct = 100;
    used_span = 3;
    flood = 1;
    auto_frames = 1;
    auto_used = 1;
    while (frames_done[0] < frames) begin
      wait_cycles(100);
      vary_probes();
    end
    auto_frames = 0;
    auto_used = 0;
    wait_quiet();
    for (int p = 0; p < NPORT; p++) compare_table(p);
    $display("flood: %0d frames of port 0 under a flood, %0d updates parked during pass 1", frames, parks);
    tb_check(folds > 0 && high_folds > 0 && parks > 0 && ready_low_valid > 0,
             "folds, parked updates and backpressure");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 400;
    if (!$value$plusargs("resets=%d", mid_resets)) mid_resets = 0;
    rng_state = seed * 2654435761 + 3;
    if (rng_state == 0) rng_state = 1;
    rp_pct = 70;
    used_pct = 30;
    used_span = NALLOC;
    flood = 0;
    cycle_count = 0;
    used_got = 0;
    parks = 0;
    folds = 0;
    high_folds = 0;
    saturations = 0;
    checks_demand = 0;
    checks_nonzero = 0;
    probes_seen = 0;
    used_taken = 0;
    replay_taken = 0;
    same_edge = 0;
    ready_low_valid = 0;
    auto_frames = 0;
    auto_used = 0;
    bank = '0;
    for (int p = 0; p < NPORT; p++) begin
      frames_done[p] = 0;
      for (int b = 0; b < 2; b++) begin
        probe_size[p][b] = 40 + 10 * b;
        probe_period[p][b] = 1 + b;
        high[p][b] = 224;
      end
      for (int a = 0; a < NALLOC; a++) last_demand[p][a] = 0;
    end
    $display("lr_tme_tb: test %s, seed %0d", test_name, seed);
    apply_reset(3);
    if (test_name == "random") run_random();
    else if (test_name == "step") run_step();
    else if (test_name == "table") run_table();
    else if (test_name == "flood") run_flood();
    else tb_error({"unknown test ", test_name});
    $display("%0d demand checks (%0d nonzero, %0d with a probe), %0d folds (%0d high)",
             checks_demand, checks_nonzero, probes_seen, folds, high_folds);
    $display("%0d used records, %0d replay records, %0d at the same edge, %0d saturations",
             used_taken, replay_taken, same_edge, saturations);
    tb_check(checks_demand > 0, "demand checked");
    tb_finish();
  end

  // stop a hung test
  `include "lr_tb_watchdog.svh"
  initial run_watchdog(5000000);

endmodule
