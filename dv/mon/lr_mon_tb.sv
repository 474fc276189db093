// lr_mon and lr_tln unit testbench

// Fixed ring buffers per port, because Icarus has no arrays of queues.
`define LR_MON_TB_RING(NAME, TYPE, DEPTH) \
  TYPE NAME``_data[NPORT][DEPTH]; \
  int NAME``_head[NPORT]; \
  int NAME``_count[NPORT]; \
  task automatic NAME``_clear(int p); \
    NAME``_head[p] = 0; \
    NAME``_count[p] = 0; \
  endtask \
  task automatic NAME``_push(int p, TYPE value); \
    if (NAME``_count[p] == DEPTH) tb_error(`"testbench ring NAME overflow`"); \
    else begin \
      NAME``_data[p][(NAME``_head[p]+NAME``_count[p])%DEPTH] = value; \
      NAME``_count[p] = NAME``_count[p] + 1; \
    end \
  endtask \
  function automatic TYPE NAME``_front(int p); \
    return NAME``_data[p][NAME``_head[p]]; \
  endfunction \
  task automatic NAME``_drop(int p); \
    NAME``_head[p] = (NAME``_head[p] + 1) % DEPTH; \
    NAME``_count[p] = NAME``_count[p] - 1; \
  endtask

module lr_mon_tb;

  `include "lr_defs.vh"
  `include "lr_tb_check.svh"

`ifdef LR_MON_TB_FULL
  localparam int NPORT = 4;
  localparam int NALLOC = 1024;
  localparam int NONU = 256;
  localparam int NBURST = 256;
`else
  localparam int NPORT = 2;
  localparam int NALLOC = 64;
  localparam int NONU = 16;
  localparam int NBURST = 8;
`endif

  localparam int SWEEP = (NALLOC > NPORT * NONU) ? NALLOC : NPORT * NONU;
  localparam int USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam int ITEM_RING = 16 * NBURST + 256;
  localparam int EV_RING = 16 * NBURST + 64;
  localparam int TL_RING = 8 * NBURST + 16;
  localparam int XB_RING = 8 * NBURST + 16;

  // Draw from a seeded stream of each process, never from $urandom. Verilator
  // reorders and merges $urandom calls differently in a coverage image, so
  // the shared generator gave the coverage and plain images different
  // stimulus. Keep each draw in a statement of its own, because the order of
  // two calls in one expression is not defined.
  localparam int S_GEN = 0;
  localparam int S_DRIVE = NPORT;
  localparam int S_UR = NPORT + 1;
  localparam int S_MAIN = NPORT + 2;
  localparam int STREAMS = NPORT + 3;
  localparam bit [63:0] STREAM_STEP = 64'h9E37_79B9_7F4A_7C15;

  // stimulus items in ingest order
  localparam int K_MARK = 0;
  localparam int K_CO = 1;
  localparam int K_RP = 2;
  localparam int K_BURST = 3;
  localparam int K_USED = 4;

  typedef struct packed {
    logic [2:0]  kind;
    logic [63:0] data;
  } item_t;

  typedef struct packed {
    logic [3:0]  ftag;
    logic [7:0]  onu;
    logic [15:0] start;
  } xb_t;

  // test knobs
  string test_name;
  int unsigned seed;
  int frames;
  int gap_pct;
  int other_pct;
  int tl_pct;
  int stall_pct;
  int stall_len;
  int tl_fill;
  int hot_allocs;
  int min_all_burst;
  int ur_random;
  int resets;
  int check_events;
  int trace;

  bit [63:0] stream_state[STREAMS];
  bit stream_ready[STREAMS];

  // scramble a stream state into a draw
  function automatic bit [63:0] stream_mix(input bit [63:0] state);
    bit [63:0] z;
    z = (state ^ (state >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // draw from one stream, started by its first draw
  function automatic int unsigned draw(input int stream);
    bit [63:0] z;
    if (!stream_ready[stream]) stream_state[stream] = stream_mix({seed, 32'(stream)});
    stream_ready[stream] = 1;
    stream_state[stream] = stream_state[stream] + STREAM_STEP;
    z = stream_mix(stream_state[stream]);
    return z[63:32];
  endfunction

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic [NPORT-1:0] tb_rp_valid;
  logic [NPORT-1:0] other_ready;
  logic [NPORT*LR_RP_W-1:0] map_rp_data;
  wire [NPORT-1:0] mon_rp_ready;
  wire [NPORT-1:0] tln_rp_ready;
  wire [NPORT-1:0] mon_rp_valid;
  wire [NPORT-1:0] tln_rp_valid;
  logic [NPORT-1:0] used_valid;
  logic [NPORT*USED_W-1:0] used_data;
  wire [NPORT-1:0] mon_used_ready;
  logic [NPORT-1:0] burst_valid;
  logic [NPORT*LR_ST_W-1:0] burst_data;
  wire [NPORT-1:0] mon_burst_ready;
  logic [NPORT-1:0] fs_mark;
  logic [NPORT-1:0] co;
  logic [NPORT-1:0] csr_bank;
  logic [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
  wire [NPORT*8-1:0] csr_mon_alarm;
  wire [NPORT*2*LR_RPC_W-1:0] csr_rp_cfg;
  logic [LR_UR_NTGT-1:0] csr_ur_req;
  logic csr_ur_write;
  logic [LR_PORT_W-1:0] csr_ur_port;
  logic [LR_UR_ADDR_W-1:0] csr_ur_addr;
  wire mon_ur_done;
  wire [31:0] mon_ur_rdata;
  wire mon_ur_err;
  wire [NPORT-1:0] mon_ev_valid;
  wire [NPORT*LR_EV_W-1:0] mon_ev_data;
  wire [NPORT-1:0] mon_alarm_ev_valid;
  wire [NPORT*LR_EV_W-1:0] mon_alarm_ev_data;
  wire [NPORT-1:0] tl_valid;
  logic [NPORT-1:0] tl_ready;
  wire [NPORT*LR_TL_W-1:0] tl_data;

  // form the alarm threshold of each active bank and the replay fields of
  // every bank, as lr_csr presents them
  `include "lr_tb_pcfg.svh"
  genvar cfg_port;
  genvar cfg_bank;
  generate
    for (cfg_port = 0; cfg_port < NPORT; cfg_port = cfg_port + 1) begin : g_cfg
      assign csr_mon_alarm[cfg_port*8+:8] =
          csr_pcfg[(cfg_port*2+csr_bank[cfg_port])*LR_PCFG_W+LR_PCFG_ALARM_LSB+:8];
      for (cfg_bank = 0; cfg_bank < 2; cfg_bank = cfg_bank + 1) begin : g_bank
        assign csr_rp_cfg[(cfg_port*2+cfg_bank)*LR_RPC_W+:LR_RPC_W] =
            tb_replay_fields(csr_pcfg[(cfg_port*2+cfg_bank)*LR_PCFG_W+:LR_PCFG_W]);
      end
    end
  endgenerate

  // hand the replay to both units in one cycle, as lr_top does
  assign mon_rp_valid = tb_rp_valid & other_ready & tln_rp_ready;
  assign tln_rp_valid = tb_rp_valid & other_ready & mon_rp_ready;

  lr_mon #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mon_rp_valid(mon_rp_valid),
      .mon_rp_ready(mon_rp_ready),
      .map_rp_data(map_rp_data),
      .rpt_used_valid(used_valid),
      .mon_used_ready(mon_used_ready),
      .rpt_used_data(used_data),
      .rpt_burst_valid(burst_valid),
      .mon_burst_ready(mon_burst_ready),
      .rpt_burst_data(burst_data),
      .rpt_fs_mark(fs_mark),
      .csr_mon_alarm(csr_mon_alarm),
      .csr_bank(csr_bank),
      .csr_ur_req(csr_ur_req),
      .csr_ur_write(csr_ur_write),
      .csr_ur_port(csr_ur_port),
      .csr_ur_addr(csr_ur_addr),
      .mon_ur_done(mon_ur_done),
      .mon_ur_rdata(mon_ur_rdata),
      .mon_ur_err(mon_ur_err),
      .mon_ev_valid(mon_ev_valid),
      .mon_ev_data(mon_ev_data),
      .mon_alarm_ev_valid(mon_alarm_ev_valid),
      .mon_alarm_ev_data(mon_alarm_ev_data)
  );

  lr_tln #(
      .NPORT (NPORT),
      .NBURST(NBURST)
  ) tln (
      .clk(clk),
      .rst_n(rst_n),
      .co(co),
      .csr_bank(csr_bank),
      .csr_rp_cfg(csr_rp_cfg),
      .tln_rp_valid(tln_rp_valid),
      .tln_rp_ready(tln_rp_ready),
      .map_rp_data(map_rp_data),
      .tl_valid(tl_valid),
      .tl_ready(tl_ready),
      .tl_data(tl_data)
  );

  // ---------------------------------------------------------------------
  // model state, from the monitoring specification
  // ---------------------------------------------------------------------

  `LR_MON_TB_RING(items, item_t, ITEM_RING)
  `LR_MON_TB_RING(xb, xb_t, XB_RING)
  `LR_MON_TB_RING(ev_exp, logic [31:0], EV_RING)
  `LR_MON_TB_RING(al_exp, logic [31:0], EV_RING)
  `LR_MON_TB_RING(tl_exp, logic [30:0], TL_RING)

  logic [47:0] granted[NPORT][NALLOC];
  logic [47:0] used[NPORT][NALLOC];
  int miss[NPORT][NONU];
  int mark[NPORT];
  int threshold[NPORT];
  bit cut_valid[NPORT];
  bit cut_window[NPORT];
  int cut_onu[NPORT];
  int cut_end[NPORT];
  logic [95:0] tl_profiles[NPORT];
  logic [NPORT-1:0] rp_bank;

  // statistics
  int n_missing;
  int n_received;
  int n_protocol;
  int n_rogue;
  int n_alarm;
  int n_timeline;
  int n_rp_stall_tln;
  int n_all_burst;
  // receiver that waits for a full timeline, then drains it
  bit fill_hold[NPORT];
  int fill_wait[NPORT];

  // rate of each port
  int active_ports;
  int min_tl_rate;
  longint n_tl_xfer[NPORT];
  longint n_tl_owed[NPORT];
  longint n_rp_xfer[NPORT];
  longint n_used_xfer[NPORT];
  longint first_xfer[NPORT];
  longint last_xfer[NPORT];
  int n_ur_reads;

  function automatic bit older(int a, int b);
    int d;
    d = (b - a) & 15;
    return d >= 1 && d <= 7;
  endfunction

  function automatic logic [31:0] event_word(int code, int ftag, int index, int aux);
    logic [31:0] e;
    e = '0;
    e[3:0] = code[3:0];
    e[7:4] = ftag[3:0];
    e[17:8] = index[9:0];
    e[31:18] = aux[13:0];
    return e;
  endfunction

  function automatic int pcfg_field(int p, int bank, int lsb, int width);
    logic [LR_PCFG_W-1:0] w;
    w = csr_pcfg[(p*2+bank)*LR_PCFG_W+:LR_PCFG_W];
    return int'((w >> lsb) & ((1 << width) - 1));
  endfunction

  task automatic model_reset(int p);
    xb_clear(p);
    ev_exp_clear(p);
    al_exp_clear(p);
    tl_exp_clear(p);
    for (int i = 0; i < NALLOC; i++) begin
      granted[p][i] = '0;
      used[p][i] = '0;
    end
    for (int i = 0; i < NONU; i++) miss[p][i] = 0;
    mark[p] = 0;
    threshold[p] = 0;
    cut_valid[p] = 0;
    cut_window[p] = 0;
    tl_profiles[p] = '0;
  endtask

  // missing verdict of an expected burst
  task automatic give_missing(int p, xb_t h);
    n_missing++;
    ev_exp_push(p, event_word(LR_EV_MISSING, h.ftag, h.onu, h.start >> 2));
    if (threshold[p] != 0 && miss[p][h.onu] == threshold[p] - 1) begin
      al_exp_push(p, event_word(LR_EV_ALARM, h.ftag, h.onu, threshold[p]));
    end
    if (miss[p][h.onu] < 255) miss[p][h.onu]++;
  endtask

  task automatic model_co(int p);
    int b;
    b = csr_bank[p];
    tl_profiles[p] = csr_pcfg[(p*2+b)*LR_PCFG_W+LR_PCFG_PROF_LSB+:96];
    // the replay that follows names the bank that built its map
    rp_bank[p] = csr_bank[p];
  endtask

  task automatic model_replay(int p, logic [59:0] r);
    int alloc, start, size, prof, onu, ftag;
    bit window, last, fresh;
    alloc = r[LR_ME_ALLOC_LSB+:LR_ALLOC_W];
    start = r[LR_ME_START_LSB+:16];
    size = r[LR_ME_SIZE_LSB+:16];
    prof = r[LR_ME_PROF_LSB+:2];
    onu = r[LR_ME_ONU_LSB+:8];
    window = r[LR_ME_WINDOW];
    ftag = r[LR_RP_FTAG_LSB+:4];
    last = r[LR_RP_LAST];
    if (size != 0) begin
      granted[p][alloc%NALLOC] += 48'(size);
      fresh = !cut_valid[p] || window || cut_window[p] || onu != cut_onu[p] || start != cut_end[p];
      if (fresh) begin
        int g, pre, dl, rst_stamp, en_stamp;
        xb_t x;
        g   = int'(tl_profiles[p][prof*24+:8]);
        pre = int'(tl_profiles[p][prof*24+8+:8]);
        dl  = int'(tl_profiles[p][prof*24+16+:8]);
        if (window) begin
          rst_stamp = start;
          en_stamp  = start;
        end else begin
          rst_stamp = (start - g - pre - dl) & 16'hFFFF;
          en_stamp = (rst_stamp + g) & 16'hFFFF;
          x.ftag = ftag[3:0];
          x.onu = onu[7:0];
          x.start = start[15:0];
          xb_push(p, x);
        end
        tl_exp_push(p, {ftag[3:0], prof[1:0], onu[7:0], rst_stamp[15:0], 1'b0});
        tl_exp_push(p, {ftag[3:0], prof[1:0], onu[7:0], en_stamp[15:0], 1'b1});
      end
      cut_valid[p] = !last;
      cut_window[p] = window;
      cut_onu[p] = onu;
      cut_end[p] = (start + size) & 16'hFFFF;
    end else if (last) begin
      cut_valid[p] = 0;
    end
  endtask

  task automatic model_mark(int p);
    xb_t h;
    bit  closing;
    mark[p] = (mark[p] + 1) & 15;
    threshold[p] = pcfg_field(p, csr_bank[p], LR_PCFG_ALARM_LSB, 8);
    closing = 1;
    while (closing && xb_count[p] != 0) begin
      h = xb_front(p);
      if (older(h.ftag, (mark[p] - 1) & 15)) begin
        give_missing(p, h);
        xb_drop(p);
      end else begin
        closing = 0;
      end
    end
  endtask

  // match one burst record against the head of the queue, step by step
  task automatic model_burst(int p, logic [56:0] r);
    int onu, start, verdict, ftag;
    bit  walking;
    xb_t h;
    onu = r[LR_ST_ONU_LSB+:8];
    start = r[LR_ST_BSTART_LSB+:16];
    verdict = r[LR_ST_VERDICT_LSB+:2];
    ftag = r[LR_ST_FTAG_LSB+:4];
    walking = (verdict != 2);
    if (verdict == 2) begin
      n_rogue++;
      ev_exp_push(p, event_word(LR_EV_ROGUE, ftag, onu, start >> 2));
    end
    while (walking) begin
      if (xb_count[p] == 0) begin
        n_protocol++;
        ev_exp_push(p, event_word(LR_EV_PROTOCOL, ftag, onu, start >> 2));
        walking = 0;
      end else begin
        h = xb_front(p);
        if (h.ftag == ftag && h.onu == onu && h.start == start) begin
          xb_drop(p);
          if (verdict == 0) begin
            n_received++;
            miss[p][onu] = 0;
          end else begin
            give_missing(p, h);
          end
          walking = 0;
        end else if (older(h.ftag, ftag) || (h.ftag == ftag && h.start < start)) begin
          xb_drop(p);
          give_missing(p, h);
        end else begin
          n_protocol++;
          ev_exp_push(p, event_word(LR_EV_PROTOCOL, ftag, onu, start >> 2));
          walking = 0;
        end
      end
    end
  endtask

  task automatic model_used(int p, logic [25:0] u);
    used[p][u[LR_ALLOC_W-1:0]%NALLOC] += 48'(u[LR_ALLOC_W+:16]);
  endtask

  // ---------------------------------------------------------------------
  // stimulus generation
  // ---------------------------------------------------------------------

  int gen_frame[NPORT];
  int gen_last[NPORT];
  bit gen_done[NPORT];
  int onu_prof[NPORT][NONU];
  int dropped_pct;
  int missing_pct;
  int dup_pct;
  int rogue_pct;
  int junk_pct;
  int late_pct;
  int window_pct;
  int empty_pct;
  int flip_pct;
  // bursts of the map that the next segment's records answer
  xb_t map_bursts[NPORT][2*NBURST+2];
  int map_nbursts[NPORT];
  item_t carry[NPORT][4*NBURST+8];
  int carry_count[NPORT];

  function automatic logic [59:0] rp_record(int alloc, int start, int size, int prof, int onu,
                                            bit window, int ftag, bit last, bit rreq);
    logic [59:0] r;
    r = '0;
    r[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = alloc[LR_ALLOC_W-1:0];
    r[LR_ME_START_LSB+:16] = start[15:0];
    r[LR_ME_SIZE_LSB+:16] = size[15:0];
    r[LR_ME_PROF_LSB+:2] = prof[1:0];
    r[LR_ME_RREQ] = rreq;
    r[LR_ME_PLOAM] = window;
    r[LR_ME_ONU_LSB+:8] = onu[7:0];
    r[LR_ME_WINDOW] = window;
    r[LR_RP_FTAG_LSB+:4] = ftag[3:0];
    r[LR_RP_LAST] = last;
    return r;
  endfunction

  function automatic logic [56:0] burst_record(int onu, int start, int verdict, int ftag);
    logic [56:0] r;
    r = '0;
    r[LR_ST_KIND] = 1'b1;
    r[LR_ST_ONU_LSB+:8] = onu[7:0];
    r[LR_ST_BSTART_LSB+:16] = start[15:0];
    r[LR_ST_VERDICT_LSB+:2] = verdict[1:0];
    r[LR_ST_FTAG_LSB+:4] = ftag[3:0];
    return r;
  endfunction

  function automatic item_t mk_item(int kind, logic [63:0] data);
    item_t it;
    it.kind = kind[2:0];
    it.data = data;
    return it;
  endfunction

  // With +hot=N most records name one of N allocations, so that updates
  // of one counter, or of one allocation on several ports, follow closely.
  function automatic int pick_alloc(int p);
    if (hot_allocs > 0) begin
      if (draw(S_GEN + p) % 4 != 0) return draw(S_GEN + p) % hot_allocs;
    end
    return draw(S_GEN + p) % NALLOC;
  endfunction

  task automatic push_used(int p, int n);
    for (int i = 0; i < n; i++) begin
      logic [25:0] u;
      int words;
      if (draw(S_GEN + p) % 4 == 0) words = draw(S_GEN + p) % 65536;
      else words = draw(S_GEN + p) % 200;
      u = {words[15:0], 10'(pick_alloc(p))};
      items_push(p, mk_item(K_USED, 64'(u)));
    end
  endtask

  logic [59:0] recs[2*NBURST];
  int nrec;

  task automatic rec_push(logic [59:0] r);
    recs[nrec] = r;
    nrec++;
  endtask

  // Build a random map for frame f, queue its replay and keep its bursts
  // (cut by the rule of the specification) for the records of frame f.
  task automatic gen_map(int p, int f);
    int nb, pos;
    nrec = 0;
    nb = 0;
    if (draw(S_GEN + p) % 100 >= empty_pct) nb = 1 + draw(S_GEN + p) % NBURST;
    pos = draw(S_GEN + p) % 64;
    for (int b = 0; b < nb && nrec < 2 * NBURST; b++) begin
      int onu;
      onu = draw(S_GEN + p) % NONU;
      if (draw(S_GEN + p) % 100 < window_pct) begin
        rec_push(rp_record(pick_alloc(p), pos, LR_PLOAM_WORDS, onu_prof[p][onu], onu, 1, f, 0, 0
                 ));
        pos += LR_PLOAM_WORDS;
        if (draw(S_GEN + p) % 4 != 0) pos += draw(S_GEN + p) % 40;
      end else begin
        int ng;
        ng = 1 + draw(S_GEN + p) % 3;
        if (draw(S_GEN + p) % 8 != 0) pos += draw(S_GEN + p) % 48;
        for (int g = 0; g < ng && nrec < 2 * NBURST; g++) begin
          int size, alloc;
          size = 1 + draw(S_GEN + p) % 24;
          alloc = pick_alloc(p);
          rec_push(rp_record(
                   alloc, pos, size, onu_prof[p][onu], onu, 0, f, 0, 1'(draw(S_GEN + p) % 2)));
          pos += size;
        end
      end
    end
    items_push(p, mk_item(K_CO, 64'd0));
    if (nrec == 0) begin
      items_push(p, mk_item(K_RP, 64'(rp_record(0, 0, 0, 0, 0, 0, f, 1, 0))));
    end else begin
      logic [59:0] tail;
      tail = recs[nrec-1];
      tail[LR_RP_LAST] = 1'b1;
      recs[nrec-1] = tail;
      for (int i = 0; i < nrec; i++) items_push(p, mk_item(K_RP, 64'(recs[i])));
    end
    // cut into bursts, the same rule the model applies
    map_nbursts[p] = 0;
    begin
      bit valid, win;
      int onu_prev, end_prev;
      valid = 0;
      win = 0;
      onu_prev = 0;
      end_prev = 0;
      for (int i = 0; i < nrec; i++) begin
        int st, sz, on;
        bit w;
        logic [59:0] r;
        r  = recs[i];
        st = r[LR_ME_START_LSB+:16];
        sz = r[LR_ME_SIZE_LSB+:16];
        on = r[LR_ME_ONU_LSB+:8];
        w  = r[LR_ME_WINDOW];
        if (!w && (!valid || win || on != onu_prev || st != end_prev)) begin
          xb_t x;
          x.ftag = f[3:0];
          x.onu = on[7:0];
          x.start = st[15:0];
          map_bursts[p][map_nbursts[p]] = x;
          map_nbursts[p]++;
        end
        valid = 1;
        win = w;
        onu_prev = on;
        end_prev = (st + sz) & 16'hFFFF;
      end
    end
    if (nrec > 2 * NBURST) tb_error("generated map too long");
  endtask

  // records answering the bursts of one frame, in start-word order
  item_t seg_recs[8*NBURST+16];
  int seg_count;

  task automatic seg_push(item_t it);
    seg_recs[seg_count] = it;
    seg_count++;
  endtask

  task automatic gen_records(int p, int f);
    seg_count = 0;
    for (int b = 0; b < map_nbursts[p]; b++) begin
      xb_t x;
      int  r;
      x = map_bursts[p][b];
      if (draw(S_GEN + p) % 100 < rogue_pct) begin
        int onu, start, tag;
        onu = draw(S_GEN + p) % NONU;
        start = draw(S_GEN + p) % 65536;
        tag = f;
        if (draw(S_GEN + p) % 100 >= 80) tag = draw(S_GEN + p) % 16;
        seg_push(mk_item(K_BURST, 64'(burst_record(onu, start, 2, tag))));
      end
      // records that match nothing: a closed frame, another ONU at this
      // start word, and rarely anything at all, which may skip bursts
      if (draw(S_GEN + p) % 100 < junk_pct) begin
        int kind, verdict;
        kind = draw(S_GEN + p) % 200;
        if (draw(S_GEN + p) % 4 == 3) verdict = 3;
        else verdict = draw(S_GEN + p) % 2;
        if (kind < 99) begin
          seg_push(mk_item(K_BURST, 64'(burst_record(x.onu, x.start, verdict, (f - 3) & 15))));
        end else if (kind < 198) begin
          seg_push(mk_item(K_BURST, 64'(burst_record((x.onu + 1) % NONU, x.start, verdict, x.ftag))
                   ));
        end else begin
          int onu, start;
          onu = draw(S_GEN + p) % NONU;
          start = draw(S_GEN + p) % 65536;
          seg_push(mk_item(K_BURST, 64'(burst_record(onu, start, verdict, draw(S_GEN + p) % 16))));
        end
      end
      r = draw(S_GEN + p) % 100;
      if (r >= dropped_pct) begin
        r = draw(S_GEN + p) % 100;
        seg_push(mk_item(
                 K_BURST,
                 64'(burst_record(
                     x.onu, x.start, (r < missing_pct) ? 1 : (r < missing_pct + 2) ? 3 : 0, x.ftag))
                 ));
        if (draw(S_GEN + p) % 100 < dup_pct) begin
          seg_push(mk_item(K_BURST, 64'(burst_record(x.onu, x.start, 0, x.ftag))));
        end
      end
    end
  endtask

  // One segment: FS(k) mark, late records of frame k-1, part of the records
  // of frame k, CO(k) and the replay of map k+1, more records of frame k.
  task automatic gen_segment(int p);
    int k;
    gen_frame[p] = gen_frame[p] + 1;
    k = gen_frame[p];
    items_push(p, mk_item(K_MARK, 64'(draw(S_GEN + p) % 100 < flip_pct)));
    for (int i = 0; i < carry_count[p]; i++) items_push(p, carry[p][i]);
    carry_count[p] = 0;
    if (k > gen_last[p]) begin
      if (k >= gen_last[p] + 3) gen_done[p] = 1;
    end else begin
      gen_frame_body(p, k);
    end
  endtask

  task automatic gen_frame_body(int p, int k);
    int split_a, split_c;
    gen_records(p, k);
    split_a = draw(S_GEN + p) % (seg_count + 1);
    split_c = seg_count;
    if (draw(S_GEN + p) % 100 < late_pct) split_c = split_a + draw(S_GEN + p) % (seg_count - split_a + 1);
    for (int i = 0; i < split_a; i++) begin
      items_push(p, seg_recs[i]);
      if (draw(S_GEN + p) % 4 == 0) push_used(p, 1);
    end
    push_used(p, draw(S_GEN + p) % 4);
    gen_map(p, (k + 1) & 15);
    for (int i = split_a; i < split_c; i++) begin
      items_push(p, seg_recs[i]);
      if (draw(S_GEN + p) % 4 == 0) push_used(p, 1);
    end
    for (int i = split_c; i < seg_count; i++) begin
      carry[p][carry_count[p]] = seg_recs[i];
      carry_count[p]++;
    end
  endtask

  task automatic gen_start(int p);
    items_clear(p);
    gen_frame[p] = 0;
    gen_done[p] = 0;
    carry_count[p] = 0;
    map_nbursts[p] = 0;
    // CO(0) replays map 1 before the first frame start
    gen_map(p, 1);
  endtask

  // ---------------------------------------------------------------------
  // drivers and checkers, one process for every port
  // ---------------------------------------------------------------------

  bit drive_en;
  // a long replay streamed into the item ring
  int bulk_left[NPORT];
  int bulk_alloc[NPORT];
  int bulk_tag[NPORT];
  int bulk_start[NPORT];
  int bulk_final[NPORT];
  bit active[NPORT];
  item_t cur[NPORT];
  int gap[NPORT];
  int stall[NPORT];
  longint cycle;
  longint last_progress;

  task automatic start_item(int p);
    item_t c;
    c = items_front(p);
    cur[p] = c;
    items_drop(p);
    active[p] = 1;
    case (int'(c.kind))
      K_RP: begin
        tb_rp_valid[p] <= 1'b1;
        map_rp_data[p*LR_RP_W+:LR_RP_W] <= {rp_bank[p], c.data[59:0]};
      end
      K_BURST: begin
        burst_valid[p] <= 1'b1;
        burst_data[p*LR_ST_W+:LR_ST_W] <= c.data[56:0];
      end
      K_USED: begin
        used_valid[p] <= 1'b1;
        used_data[p*USED_W+:USED_W] <= c.data[25:0];
      end
      K_CO: co[p] <= 1'b1;
      default: begin
        fs_mark[p] <= 1'b1;
        if (c.data[0]) csr_bank[p] <= ~csr_bank[p];
      end
    endcase
  endtask

  // a flip waits until the port has finished its earlier marks and records
  function automatic bit can_start(int p);
    item_t it;
    it = items_front(p);
    if (it.kind == K_MARK && it.data[0]) return mon_burst_ready[p];
    return 1;
  endfunction

  task automatic note_xfer(int p);
    if (first_xfer[p] < 0) first_xfer[p] = cycle;
    last_xfer[p] = cycle;
  endtask

  task automatic port_step(int p);
    bit done;
    item_t c;
    done = 0;
    c = cur[p];
    if (active[p]) begin
      case (int'(c.kind))
        K_RP: begin
          if (tb_rp_valid[p] && other_ready[p] && mon_rp_ready[p] && tln_rp_ready[p]) begin
            note_xfer(p);
            n_rp_xfer[p]++;
            model_replay(p, c.data[59:0]);
            tb_rp_valid[p] <= 1'b0;
            done = 1;
          end else if (tb_rp_valid[p] && other_ready[p] && mon_rp_ready[p]) begin
            n_rp_stall_tln++;
          end
        end
        K_BURST: begin
          if (burst_valid[p] && mon_burst_ready[p]) begin
            model_burst(p, c.data[56:0]);
            burst_valid[p] <= 1'b0;
            done = 1;
          end
        end
        K_USED: begin
          if (used_valid[p] && mon_used_ready[p]) begin
            note_xfer(p);
            n_used_xfer[p]++;
            model_used(p, c.data[25:0]);
            used_valid[p] <= 1'b0;
            done = 1;
          end
        end
        K_CO: begin
          model_co(p);
          co[p] <= 1'b0;
          done = 1;
        end
        default: begin
          model_mark(p);
          fs_mark[p] <= 1'b0;
          done = 1;
        end
      endcase
      if (done && trace)
        $display(
            "%0d p%0d item kind %0d data %h xb %0d mark %0d",
            cycle,
            p,
            c.kind,
            c.data,
            xb_count[p],
            mark[p]
        );
      if (done) begin
        active[p] = 0;
        last_progress = cycle;
        gap[p] = 0;
        if (draw(S_DRIVE) % 100 < gap_pct) gap[p] = 1 + draw(S_DRIVE) % 6;
      end
    end
    if (!active[p] && drive_en) begin
      if (items_count[p] == 0 && !gen_done[p] && gen_frame[p] <= gen_last[p] + 2) begin
        gen_segment(p);
      end
      while (items_count[p] < ITEM_RING && bulk_left[p] > 0) begin
        int size;
        size = (bulk_left[p] == 1) ? bulk_final[p] : 65535;
        items_push(p, mk_item(
                   K_RP,
                   64'(rp_record(
                       bulk_alloc[p],
                       bulk_start[p],
                       size,
                       0,
                       1,
                       0,
                       bulk_tag[p],
                       bulk_left[p] == 1,
                       0))
                   ));
        bulk_start[p] = (bulk_start[p] + size) & 16'hFFFF;
        bulk_left[p]--;
      end
      if (gap[p] > 0) begin
        gap[p]--;
      end else if (items_count[p] != 0 && can_start(p)) begin
        start_item(p);
      end
    end
  endtask

  task automatic check_outputs(int p);
    if (mon_ev_valid[p]) begin
      logic [31:0] got;
      got = mon_ev_data[p*LR_EV_W+:LR_EV_W];
      if (ev_exp_count[p] == 0) begin
        tb_error($sformatf("port %0d: unexpected event %08h", p, got));
      end else begin
        tb_check(got == ev_exp_front(p), $sformatf(
                 "port %0d: event %08h, model %08h", p, got, ev_exp_front(p)));
        ev_exp_drop(p);
      end
      last_progress = cycle;
    end
    // event data are zero while their valid is low
    if (!mon_ev_valid[p])
      tb_check(mon_ev_data[p*LR_EV_W+:LR_EV_W] == '0, $sformatf("port %0d: event data without valid", p));
    if (!mon_alarm_ev_valid[p])
      tb_check(mon_alarm_ev_data[p*LR_EV_W+:LR_EV_W] == '0, $sformatf(
               "port %0d: alarm data without valid", p));
    if (mon_alarm_ev_valid[p]) begin
      logic [31:0] got;
      got = mon_alarm_ev_data[p*LR_EV_W+:LR_EV_W];
      n_alarm++;
      if (al_exp_count[p] == 0) begin
        tb_error($sformatf("port %0d: unexpected alarm %08h", p, got));
      end else begin
        tb_check(got == al_exp_front(p), $sformatf(
                 "port %0d: alarm %08h, model %08h", p, got, al_exp_front(p)));
        al_exp_drop(p);
      end
    end
    // Count the cycles in which the receiver is ready and at least 12 events
    // are owed. A replay adds two events per cycle at most, so the oldest of
    // them was accepted six cycles back, past the timeline's latency.
    if (tl_ready[p] && tl_exp_count[p] >= 12) begin
      n_tl_owed[p]++;
      if (tl_valid[p]) n_tl_xfer[p]++;
    end
    if (tl_valid[p] && tl_ready[p]) begin
      logic [30:0] got;
      got = tl_data[p*LR_TL_W+:LR_TL_W];
      n_timeline++;
      if (tl_exp_count[p] == 0) begin
        tb_error($sformatf("port %0d: unexpected timeline event %08h", p, got));
      end else begin
        tb_check(got == tl_exp_front(p), $sformatf(
                 "port %0d: timeline %08h, model %08h", p, got, tl_exp_front(p)));
        tl_exp_drop(p);
      end
      last_progress = cycle;
    end
    if (!mon_ev_valid[p]) begin
      tb_check(mon_ev_data[p*LR_EV_W+:LR_EV_W] == '0, "event data zero while idle");
    end
  endtask

  task automatic port_idle(int p);
    active[p] = 0;
    gap[p] = 0;
    stall[p] = 0;
    tb_rp_valid[p] <= 1'b0;
    burst_valid[p] <= 1'b0;
    used_valid[p] <= 1'b0;
    fs_mark[p] <= 1'b0;
    co[p] <= 1'b0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) port_idle(p);
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        if (check_events) check_outputs(p);
        port_step(p);
        other_ready[p] <= (draw(S_DRIVE) % 100 < other_pct);
        if (tl_fill > 0 && fill_hold[p]) begin
          // hold until tl_fill events are owed, or give up after 2,000 cycles
          tl_ready[p] <= 1'b0;
          fill_wait[p]++;
          if (tl_exp_count[p] >= tl_fill || fill_wait[p] >= 2000) fill_hold[p] = 0;
        end else if (stall[p] > 0) begin
          stall[p]--;
          tl_ready[p] <= 1'b0;
        end else if (draw(S_DRIVE) % 10000 < stall_pct) begin
          stall[p] = stall_len;
          tl_ready[p] <= 1'b0;
        end else begin
          tl_ready[p] <= (draw(S_DRIVE) % 100 < tl_pct);
        end
        if (tl_fill > 0 && !fill_hold[p] && tl_exp_count[p] == 0) begin
          fill_hold[p] = 1;
          fill_wait[p] = 0;
        end
      end
      if (check_events && &burst_valid) n_all_burst++;
    end
  end

  // ---------------------------------------------------------------------
  // counter window accesses
  // ---------------------------------------------------------------------

  bit ur_enable;
  bit ur_in_access;

  task automatic ur_access(input bit write, input int p, input int alloc, input int word,
                           output logic [31:0] rdata, output bit err);
    int waited;
    @(posedge clk);
    csr_ur_req <= '0;
    csr_ur_req[LR_UR_MON] <= 1'b1;
    csr_ur_write <= write;
    csr_ur_port <= p[LR_PORT_W-1:0];
    csr_ur_addr <= {p[1:0], alloc[9:0], word[1:0], 2'b00};
    @(posedge clk);
    csr_ur_req <= '0;
    waited = 0;
    while (!mon_ur_done && waited <= 4 * SWEEP + 200) begin
      tb_check(mon_ur_rdata == 32'd0 && !mon_ur_err, "read data and error zero without done");
      @(posedge clk);
      waited++;
    end
    if (!mon_ur_done) tb_error("counter access never completed");
    rdata = mon_ur_rdata;
    err   = mon_ur_err;
    n_ur_reads++;
    // exactly one done for the request
    @(posedge clk);
    tb_check(!mon_ur_done, "one done per request");
  endtask

  // Read a counter pair and check it lies between the model values before
  // the low read and after the high read.
  task automatic read_pair_check(int p, int alloc, bit is_used);
    logic [47:0] low_bound, high_bound, value;
    logic [31:0] lo, hi;
    bit err;
    low_bound = is_used ? used[p][alloc] : granted[p][alloc];
    ur_access(0, p, alloc, is_used ? 2 : 0, lo, err);
    tb_check(!err, "counter low read without error");
    ur_access(0, p, alloc, is_used ? 3 : 1, hi, err);
    tb_check(!err, "counter high read without error");
    high_bound = is_used ? used[p][alloc] : granted[p][alloc];
    tb_check(hi[31:16] == 16'd0, "high word bits 31:16 zero");
    value = {hi[15:0], lo};
    tb_check(value >= low_bound && value <= high_bound, $sformatf(
             "port %0d alloc %0d %s: read %0d, model %0d to %0d",
             p,
             alloc,
             is_used ? "used" : "granted",
             value,
             low_bound,
             high_bound
             ));
  endtask

  task automatic read_all_counters();
    for (int p = 0; p < NPORT; p++) begin
      for (int a = 0; a < NALLOC; a++) begin
        read_pair_check(p, a, 0);
        read_pair_check(p, a, 1);
      end
    end
  endtask

  // random counter reads while the traffic runs
  initial begin
    #10;
    forever begin
      @(posedge clk);
      if (ur_random != 0 && rst_n && drive_en && ur_enable) begin
        int p, a, r;
        logic [31:0] data;
        bit err;
        ur_in_access = 1;
        p = draw(S_UR) % NPORT;
        a = draw(S_UR) % NALLOC;
        r = draw(S_UR) % 10;
        if (r == 0) begin
          ur_access(1, p, a, draw(S_UR) % 4, data, err);
          tb_check(err && data == 0, "counter write completes with an error");
        end else if (r == 1 && NALLOC < 1024) begin
          a = NALLOC + draw(S_UR) % (1024 - NALLOC);
          ur_access(0, p, a, draw(S_UR) % 4, data, err);
          tb_check(err && data == 0, "allocation beyond the table completes with an error");
        end else begin
          read_pair_check(p, a, 1'(draw(S_UR) % 2));
        end
        ur_in_access = 0;
        repeat (draw(S_UR) % 20) @(posedge clk);
      end
    end
  end

  // ---------------------------------------------------------------------
  // sequences
  // ---------------------------------------------------------------------

  task automatic set_thresholds(int value);
    for (int p = 0; p < NPORT; p++) begin
      for (int b = 0; b < 2; b++) csr_pcfg[(p*2+b)*LR_PCFG_W+LR_PCFG_ALARM_LSB+:8] = value[7:0];
    end
  endtask

  task automatic randomize_pcfg();
    for (int i = 0; i < NPORT * 2 * LR_PCFG_W / 32; i++) csr_pcfg[i*32+:32] = draw(S_MAIN);
    for (int p = 0; p < NPORT; p++) begin
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < 4; k++) begin
          logic [23:0] prof;
          prof[23:16] = 8'(draw(S_MAIN) % 8);
          prof[15:8] = 8'(draw(S_MAIN) % 24);
          prof[7:0] = 8'(draw(S_MAIN) % 12);
          csr_pcfg[(p*2+b)*LR_PCFG_W+LR_PCFG_PROF_LSB+k*24+:24] = prof;
        end
        csr_pcfg[(p*2+b)*LR_PCFG_W+LR_PCFG_ALARM_LSB+:8] = 0;
        if (draw(S_MAIN) % 4 != 0) csr_pcfg[(p*2+b)*LR_PCFG_W+LR_PCFG_ALARM_LSB+:8] = 8'(1 + draw(S_MAIN) % 4);
      end
      for (int o = 0; o < NONU; o++) onu_prof[p][o] = draw(S_MAIN) % 4;
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_en = 0;
    repeat (cycles) @(negedge clk);
    for (int p = 0; p < NPORT; p++) model_reset(p);
    rst_n = 1'b1;
  endtask

  // the sweep holds every ready low, and an access waits for it
  task automatic check_sweep();
    fork
      begin : access
        logic [31:0] data;
        bit err;
        ur_access(0, 0, NALLOC - 1, 0, data, err);
        tb_check(!err && data == 0, "first access after reset reads a cleared counter");
      end
      begin : readies
        for (int waited = 0; waited < SWEEP - 2; waited++) begin
          @(posedge clk);
          tb_check(mon_rp_ready == '0 && mon_used_ready == '0 && mon_burst_ready == '0,
                   "no ready during the clearing sweep");
          tb_check(!mon_ur_done, "no counter access completes during the sweep");
        end
      end
    join
    repeat (4) @(posedge clk);
    tb_check(mon_rp_ready == '1 && mon_used_ready == '1 && mon_burst_ready == '1,
             "ready after the clearing sweep");
    // reset leaves no snapshot, so every high word reads the cleared counter
    for (int p = 0; p < NPORT; p++) begin
      for (int a = 0; a < NALLOC; a++) begin
        for (int w = 1; w < 4; w += 2) begin
          logic [31:0] data;
          bit err;
          ur_access(0, p, a, w, data, err);
          tb_check(!err && data == 0, $sformatf(
                   "port %0d alloc %0d word %0d after reset reads %08h", p, a, w, data));
        end
      end
    end
  endtask

  // wait until every model event has been seen and the ports are quiet
  task automatic wait_drain(int limit);
    longint start;
    bit pending;
    start = cycle;
    last_progress = cycle;
    do begin
      @(posedge clk);
      pending = 0;
      for (int p = 0; p < NPORT; p++) begin
        if (ev_exp_count[p] != 0 || al_exp_count[p] != 0 || tl_exp_count[p] != 0) pending = 1;
      end
    end while ((pending || cycle - last_progress < 200) && cycle - start < limit);
  endtask

  task automatic ur_pause();
    ur_enable = 0;
    while (ur_in_access) @(posedge clk);
  endtask

  task automatic final_check();
    for (int p = 0; p < NPORT; p++) begin
      tb_check(ev_exp_count[p] == 0, $sformatf(
               "port %0d: %0d model events not seen", p, ev_exp_count[p]));
      tb_check(al_exp_count[p] == 0, $sformatf(
               "port %0d: %0d model alarms not seen", p, al_exp_count[p]));
      tb_check(tl_exp_count[p] == 0, $sformatf(
               "port %0d: %0d timeline events not seen", p, tl_exp_count[p]));
      tb_check(xb_count[p] == 0, $sformatf("port %0d: %0d expected bursts left open", p, xb_count[p]
               ));
    end
  endtask

  task automatic report();
    $display("verdicts: received %0d, missing %0d, protocol %0d, rogue %0d, alarms %0d",
             n_received, n_missing, n_protocol, n_rogue, n_alarm);
    $display("timeline events %0d, replay cycles held by the timeline %0d, counter accesses %0d",
             n_timeline, n_rp_stall_tln, n_ur_reads);
    $display("cycles with a burst record offered on every port: %0d", n_all_burst);
    if (min_all_burst > 0)
      tb_check(n_all_burst >= min_all_burst, $sformatf(
               "%0d cycles with a burst record on every port, below %0d", n_all_burst, min_all_burst));
    for (int p = 0; p < active_ports; p++) begin
      real rate;
      rate = (n_tl_owed[p] == 0) ? 0.0 : real'(n_tl_xfer[p]) / real'(n_tl_owed[p]);
      $display("port %0d: %0d timeline events in %0d cycles with 12 events owed and tl_ready high, %0.3f per cycle",
               p, n_tl_xfer[p], n_tl_owed[p], rate);
      $display("port %0d: %0d replay records and %0d used-word records in %0d cycles", p, n_rp_xfer[p],
               n_used_xfer[p], last_xfer[p] - first_xfer[p] + 1);
      if (min_tl_rate > 0)
        tb_check(n_tl_owed[p] >= 100, $sformatf(
                 "port %0d: %0d cycles with 12 events owed, too few to measure the rate", p, n_tl_owed[p]));
      if (min_tl_rate > 0)
        tb_check(rate * 100.0 >= real'(min_tl_rate), $sformatf(
                 "port %0d: %0.3f timeline events per cycle, below %0d%%", p, rate, min_tl_rate));
    end
  endtask

  task automatic run_random();
    bit all_done;
    for (int p = 0; p < active_ports; p++) begin
      gen_last[p] = frames;
      gen_start(p);
    end
    drive_en = 1;
    all_done = 0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1;
      for (int p = 0; p < NPORT; p++) begin
        if (!gen_done[p] || items_count[p] != 0 || active[p]) all_done = 0;
      end
    end
    $display("random: stimulus sent at cycle %0d", cycle);
    wait_drain(200000);
    // end with a snapshot read across a carry into the high word
    ur_pause();
    directed_counters();
  endtask

  // directed item helpers
  task automatic d_push(int p, int kind, logic [63:0] data);
    items_push(p, mk_item(kind, data));
  endtask

  task automatic d_map(int p, int f, int n, int onu0, int start0, int step, bit one_onu);
    d_push(p, K_CO, 0);
    for (int b = 0; b < n; b++) begin
      d_push(p, K_RP, 64'(rp_record(
             b, start0 + b * step, 10, 1, one_onu ? onu0 : (onu0 + b) % NONU, 0, f, b == n - 1, 0
             )));
    end
  endtask

  task automatic d_run();
    bit busy;
    drive_en = 1;
    for (int p = 0; p < NPORT; p++) begin
      gen_done[p] = 1;
    end
    busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NPORT; p++) begin
        if (items_count[p] != 0 || active[p] || bulk_left[p] != 0) busy = 1;
      end
    end
    wait_drain(20000);
  endtask

  // A lost burst of frame f with no record, then the next frame's burst from
  // the same ONU and start word: the tag keeps them apart.
  task automatic directed_tag_match();
    int before_missing, before_received;
    $display("directed: frame tag match");
    before_missing  = n_missing;
    before_received = n_received;
    d_map(0, 1, 1, 3, 100, 0, 1);
    d_push(0, K_MARK, 0);
    d_map(0, 2, 1, 3, 100, 0, 1);
    d_push(0, K_MARK, 0);
    d_push(0, K_BURST, 64'(burst_record(3, 100, 0, 2)));
    d_push(0, K_MARK, 0);
    d_push(0, K_MARK, 0);
    d_run();
    tb_check(n_missing - before_missing == 1, "tag match: frame 1 burst missing");
    tb_check(n_received - before_received == 1, "tag match: frame 2 burst received");
  endtask

  // A run of misses of one ONU against a threshold, then a received verdict
  // that clears the count.
  task automatic directed_alarm(int value, int misses, int alarms);
    int low_bound, tag, left, p;
    $display("directed: alarm threshold %0d, %0d misses", value, misses);
    p = NPORT - 1;
    set_thresholds(value);
    low_bound = n_alarm;
    d_push(p, K_MARK, 0);
    d_run();
    tag  = mark[p];
    left = misses;
    while (left > 0) begin
      int n;
      n   = (left > NBURST) ? NBURST : left;
      tag = (tag + 1) & 15;
      d_map(p, tag, n, 5, 200, 100, 1);
      for (int b = 0; b < n; b++) d_push(p, K_BURST, 64'(burst_record(5, 200 + b * 100, 1, tag)));
      d_push(p, K_MARK, 0);
      d_run();
      left -= n;
    end
    tag = (tag + 1) & 15;
    d_map(p, tag, 1, 5, 900, 0, 1);
    d_push(p, K_BURST, 64'(burst_record(5, 900, 0, tag)));
    d_push(p, K_MARK, 0);
    d_push(p, K_MARK, 0);
    d_push(p, K_MARK, 0);
    d_run();
    tb_check(n_alarm - low_bound == alarms, $sformatf(
             "threshold %0d, %0d misses: %0d alarms, expected %0d",
             value,
             misses,
             n_alarm - low_bound,
             alarms
             ));
    tb_check(miss[p][5] == 0, "received verdict cleared the count");
  endtask

  // Count a granted counter up to just below the carry into the high word
  // with one long replay, then check the snapshot across the carry.
  task automatic directed_counters();
    logic [31:0] lo, hi, data;
    logic [47:0] distance;
    bit err;
    int a;
    a = NALLOC - 1;
    $display("directed: counter snapshot");
    distance = 48'h0000_FFFF_FFF0 - granted[0][a];
    d_push(0, K_CO, 0);
    bulk_alloc[0] = a;
    bulk_tag[0]   = (mark[0] + 1) & 15;
    bulk_start[0] = 50;
    bulk_final[0] = (distance % 65535 != 0) ? int'(distance % 65535) : 65535;
    bulk_left[0]  = int'(distance / 65535) + ((distance % 65535 != 0) ? 1 : 0);
    d_run();
    tb_check(granted[0][a] == 48'h0000_FFFF_FFF0, "model count of the long replay");
    ur_access(0, 0, a, 0, lo, err);
    tb_check(lo == 32'hFFFF_FFF0 && !err, "low word before the carry");
    d_push(0, K_CO, 0);
    d_push(0, K_RP, 64'(rp_record(a, 70, 32, 0, 1, 0, (mark[0] + 2) & 15, 1, 0)));
    for (int i = 0; i < 4; i++) d_push(0, K_MARK, 0);
    d_run();
    ur_access(0, 0, a, 1, hi, err);
    tb_check(hi == 32'd0 && !err, "high word from the snapshot before the carry");
    ur_access(0, 0, a, 1, hi, err);
    tb_check(hi == 32'd0, "a second high read returns the same snapshot");
    ur_access(0, 0, a - 1, 0, lo, err);
    ur_access(0, 0, a, 1, hi, err);
    tb_check(hi == 32'd1, "high word after another counter's low read reads the counter");
    ur_access(0, 0, a, 0, lo, err);
    ur_access(0, 0, a, 1, hi, err);
    tb_check({hi[15:0], lo} == 48'h0001_0000_0010, "pair after the carry");
    ur_access(0, 0, a, 3, hi, err);
    tb_check(hi == {16'd0, used[0][a][47:32]},
             "used high word without a snapshot reads the counter");
    ur_access(1, 0, a, 0, data, err);
    tb_check(err && data == 0, "write completes with an error");
    ur_access(0, 0, a, 0, lo, err);
    tb_check(lo == 32'h0000_0010, "write changed nothing");
    if (NALLOC < 1024) begin
      ur_access(0, 0, NALLOC, 0, data, err);
      tb_check(err && data == 0, "allocation beyond the table completes with an error");
    end
  endtask

  task automatic run_directed();
    set_thresholds(0);
    directed_tag_match();
    // a record for a closed frame, a duplicate, a record with no map, a rogue
    d_map(0, (mark[0] + 1) & 15, 3, 7, 300, 50, 0);
    d_push(0, K_MARK, 0);
    d_push(0, K_BURST, 64'(burst_record(8, 350, 0, mark[0] + 1)));
    d_push(0, K_BURST, 64'(burst_record(8, 350, 0, mark[0] + 1)));
    d_push(0, K_BURST, 64'(burst_record(9, 400, 2, mark[0] + 1)));
    d_push(0, K_BURST, 64'(burst_record(9, 400, 3, mark[0] + 1)));
    d_push(0, K_MARK, 0);
    d_push(0, K_MARK, 0);
    d_push(0, K_BURST, 64'(burst_record(7, 300, 0, mark[0] + 1)));
    for (int i = 0; i < 6; i++) d_push(0, K_BURST, 64'(burst_record(i, i * 4, 2, i)));
    d_run();
    directed_alarm(3, 2, 0);
    directed_alarm(3, 5, 1);
    directed_alarm(0, 6, 0);
    directed_alarm(1, 3, 1);
    directed_alarm(255, 258, 1);
    directed_counters();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 30;
    if (!$value$plusargs("other=%d", other_pct)) other_pct = 80;
    if (!$value$plusargs("tl=%d", tl_pct)) tl_pct = 70;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("stall_len=%d", stall_len)) stall_len = 2000;
    if (!$value$plusargs("tl_fill=%d", tl_fill)) tl_fill = 0;
    if (!$value$plusargs("hot=%d", hot_allocs)) hot_allocs = 0;
    if (!$value$plusargs("min_all_burst=%d", min_all_burst)) min_all_burst = 0;
    if (!$value$plusargs("ur=%d", ur_random)) ur_random = 1;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("ports=%d", active_ports)) active_ports = NPORT;
    if (!$value$plusargs("min_tl_rate=%d", min_tl_rate)) min_tl_rate = 0;
    for (int p = 0; p < NPORT; p++) begin
      n_tl_xfer[p] = 0;
      n_tl_owed[p] = 0;
      n_rp_xfer[p] = 0;
      n_used_xfer[p] = 0;
      first_xfer[p] = -1;
      last_xfer[p] = 0;
    end
    dropped_pct = 15;
    missing_pct = 10;
    dup_pct = 4;
    rogue_pct = 6;
    junk_pct = 3;
    late_pct = 30;
    window_pct = 10;
    empty_pct = 5;
    flip_pct = 10;
    check_events = 1;
    $display("lr_mon_tb: test %s, seed %0d, %0d ports, %0d allocations, %0d ONUs, %0d bursts",
             test_name, seed, NPORT, NALLOC, NONU, NBURST);

    csr_ur_req = '0;
    csr_ur_write = 1'b0;
    csr_ur_port = '0;
    csr_ur_addr = '0;
    tl_ready = '1;
    other_ready = '1;
    csr_bank = '0;
    tb_rp_valid = '0;
    burst_valid = '0;
    used_valid = '0;
    fs_mark = '0;
    co = '0;
    map_rp_data = '0;
    burst_data = '0;
    used_data = '0;
    cycle = 0;
    drive_en = 0;
    ur_enable = 0;
    ur_in_access = 0;
    randomize_pcfg();
    for (int p = 0; p < NPORT; p++) begin
      items_clear(p);
      model_reset(p);
      gen_done[p]  = 1;
      bulk_left[p] = 0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_sweep();

    if (test_name == "directed") begin
      ur_random = 0;
      run_directed();
    end else if (test_name == "random") begin
      ur_enable = 1;
      run_random();
    end else if (test_name == "reset") begin
      // resets in mid-traffic, each followed by an access in its first cycle
      for (int r = 0; r < resets; r++) begin
        ur_enable = 1;
        for (int p = 0; p < NPORT; p++) begin
          gen_last[p] = frames;
          gen_start(p);
        end
        drive_en = 1;
        repeat (2000 + draw(S_MAIN) % 20000) @(posedge clk);
        ur_pause();
        apply_reset(2 + draw(S_MAIN) % 5);
        $display("reset %0d at cycle %0d", r, cycle);
        check_sweep();
      end
      ur_enable = 1;
      run_random();
    end else begin
      tb_error({"unknown test ", test_name});
    end

    ur_pause();
    repeat (50) @(posedge clk);
    final_check();
    read_all_counters();
    report();
    tb_finish();
  end

  // stop a hung test
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 3000000;
    repeat (limit) @(posedge clk);
    tb_error($sformatf("watchdog: %0d cycles", limit));
    tb_finish();
  end

endmodule
