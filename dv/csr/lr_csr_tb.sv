// Configuration unit testbench
`timescale 1ns / 1ps

module lr_csr_tb;

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_tb_check.svh"
  `include "lr_csr_stream.svh"

`ifdef CSR_TB_SMALL
  localparam integer NALLOC = 64;
  localparam integer NONU = 16;
`else
  localparam integer NALLOC = 1024;
  localparam integer NONU = 256;
`endif
`ifdef CSR_TB_REDUCED
  localparam integer NGRANT = 64;
  localparam integer NBURST = 32;
`else
  localparam integer NGRANT = 512;
  localparam integer NBURST = 256;
`endif
  localparam integer NPORT = 4;
  localparam integer NREQ = LR_CFG_NREQ;
  localparam integer WATCHDOG = 3000000;

  // register words of a port block
  localparam integer REG_READ_WAITS = 1;
  localparam integer W_COMMIT = 16;
  localparam integer W_STATUS = 17;
  localparam integer W_DETAIL = 18;
  localparam integer W_FRAME = 19;
  localparam integer W_BANK = 20;
  localparam integer W_CLUSTER = 21;
  localparam integer W_QWN_FIRST = 26;
  localparam integer W_QWN_LAST = 31;
  localparam integer W_EVQ_FIRST = 32;
  localparam integer W_EVQ_LAST = 35;
  localparam integer W_ONU_EN = 40;

  // random streams, one for every process that draws
  localparam integer S_MAIN = 0;
  localparam integer S_READER = 1;
  localparam integer S_RACE = 2;
  localparam integer S_HOLD = 3;
  localparam integer S_BUILD = 4;
  localparam integer S_APB = S_BUILD + NPORT;
  localparam integer S_UR = S_APB + 1;
  localparam integer S_ARB = S_APB + 2;
  localparam integer STREAMS = S_BUILD + NPORT;

  bit [63:0] stream_state[STREAMS];
  bit stream_ready[STREAMS];

  // draw from one stream, started by its first draw
  function automatic int unsigned draw(input int stream);
    bit [63:0] z;
    if (!stream_ready[stream]) stream_state[stream] = stream_start(stream_seed(), stream);
    stream_ready[stream] = 1;
    stream_state[stream] = stream_state[stream] + STREAM_STEP;
    z = stream_mix(stream_state[stream]);
    return z[63:32];
  endfunction

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // design under test
  wire psel;
  wire penable;
  wire pwrite;
  wire [17:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire csr_init_done;
  reg [NPORT-1:0] fs = '0;
  reg asg_p1_rd = 1'b0;
  reg [LR_PORT_W-1:0] asg_p1_port = '0;
  reg asg_p1_bank = 1'b0;
  reg [LR_ALLOC_W-1:0] asg_p1_index = '0;
  wire [LR_CFG_W-1:0] csr_p1_cfg;
  wire [NPORT*NREQ-1:0] cfg_req;
  wire [NPORT*NREQ-1:0] cfg_gnt;
  reg [2*NPORT-1:0] arb_bank_use;
  reg [2*NPORT-1:0] map_bank_busy = '0;
  reg bpl_done = 1'b0;
  reg [LR_PORT_W-1:0] bpl_done_port = '0;
  reg bpl_done_kind = 1'b0;
  reg bpl_done_ok = 1'b0;
  wire [NPORT-1:0] csr_fbj_req;
  wire [NPORT-1:0] csr_bank;
  wire [NPORT-1:0] csr_flip;
  wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;
  wire [NPORT*LR_DTAG_W-1:0] csr_dba_tag;
  wire [NPORT-1:0] csr_dba_first;
  reg job_start = 1'b0;
  reg [LR_PORT_W-1:0] job_port = '0;
  reg job_bank = 1'b0;
  wire [LR_JC_W-1:0] csr_job_cfg;
  wire [NPORT*LR_RPTC_W-1:0] csr_rpt_cfg;
  wire [NPORT*LR_TMP_W-1:0] csr_tme_probe;
  wire [NPORT*8-1:0] csr_mon_alarm;
  wire [NPORT*16-1:0] csr_evq_en;
  wire [NPORT*2*LR_RPC_W-1:0] csr_rp_cfg;
  wire [NPORT*NONU-1:0] csr_onu_en;
  wire [NPORT*LR_GCNT_W-1:0] csr_room_grants;
  wire [NPORT*LR_GCNT_W-1:0] csr_room_bursts;
  wire [NPORT-1:0] csr_ev_valid;
  wire [NPORT*LR_EV_W-1:0] csr_ev_data;
  wire [LR_UR_NTGT-1:0] csr_ur_req;
  wire csr_ur_write;
  wire [LR_PORT_W-1:0] csr_ur_port;
  wire [LR_UR_ADDR_W-1:0] csr_ur_addr;
  wire [31:0] csr_ur_wdata;
  wire [3:0] csr_ur_strb;
  wire [LR_UR_NTGT-1:0] ur_done;
  wire [LR_UR_NTGT*32-1:0] ur_rdata;
  wire [LR_UR_NTGT-1:0] ur_err;
  reg [NPORT-1:0] block = '0;

  lr_csr #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(csr_init_done),
      .csr_init_done(csr_init_done),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .fs(fs),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_bank(asg_p1_bank),
      .asg_p1_index(asg_p1_index),
      .csr_p1_cfg(csr_p1_cfg),
      .cfg_req(cfg_req),
      .cfg_gnt(cfg_gnt),
      .arb_bank_use(arb_bank_use),
      .map_bank_busy(map_bank_busy),
      .bpl_done(bpl_done),
      .bpl_done_port(bpl_done_port),
      .bpl_done_kind(bpl_done_kind),
      .bpl_done_ok(bpl_done_ok),
      .csr_fbj_req(csr_fbj_req),
      .csr_bank(csr_bank),
      .csr_flip(csr_flip),
      .csr_frame_num(csr_frame_num),
      .csr_dba_tag(csr_dba_tag),
      .csr_dba_first(csr_dba_first),
      .job_start(job_start),
      .job_port(job_port),
      .job_bank(job_bank),
      .csr_job_cfg(csr_job_cfg),
      .csr_rpt_cfg(csr_rpt_cfg),
      .csr_tme_probe(csr_tme_probe),
      .csr_mon_alarm(csr_mon_alarm),
      .csr_evq_en(csr_evq_en),
      .csr_rp_cfg(csr_rp_cfg),
      .csr_onu_en(csr_onu_en),
      .csr_room_grants(csr_room_grants),
      .csr_room_bursts(csr_room_bursts),
      .csr_ev_valid(csr_ev_valid),
      .csr_ev_data(csr_ev_data),
      .csr_ur_req(csr_ur_req),
      .csr_ur_write(csr_ur_write),
      .csr_ur_port(csr_ur_port),
      .csr_ur_addr(csr_ur_addr),
      .csr_ur_wdata(csr_ur_wdata),
      .csr_ur_strb(csr_ur_strb),
      .qwn_ur_done(ur_done[LR_UR_QWN]),
      .qwn_ur_rdata(ur_rdata[LR_UR_QWN*32+:32]),
      .qwn_ur_err(ur_err[LR_UR_QWN]),
      .evq_ur_done(ur_done[LR_UR_EVQ]),
      .evq_ur_rdata(ur_rdata[LR_UR_EVQ*32+:32]),
      .evq_ur_err(ur_err[LR_UR_EVQ]),
      .mon_ur_done(ur_done[LR_UR_MON]),
      .mon_ur_rdata(ur_rdata[LR_UR_MON*32+:32]),
      .mon_ur_err(ur_err[LR_UR_MON])
  );

  lr_csr_ur_bfm #(
      .NTGT  (LR_UR_NTGT),
      .MON   (LR_UR_MON),
      .STREAM(S_UR)
  ) u_ur (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(csr_init_done),
      .req(csr_ur_req),
      .write(csr_ur_write),
      .port(csr_ur_port),
      .addr(csr_ur_addr),
      .wdata(csr_ur_wdata),
      .strb(csr_ur_strb),
      .done(ur_done),
      .rdata(ur_rdata),
      .err(ur_err)
  );

  lr_csr_apb_bfm #(
      .STREAM(S_APB)
  ) u_apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  lr_csr_arb_model #(
      .NPORT (NPORT),
      .NREQ  (NREQ),
      .STREAM(S_ARB)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .block(block),
      .req  (cfg_req),
      .gnt  (cfg_gnt)
  );

  // ---------------------------------------------------------------------
  // reference model state

  reg [31:0] m_tab[NPORT][2][NALLOC][3];
  reg m_bank[NPORT];
  reg [31:0] m_sreg[NPORT][12];
  reg [31:0] m_areg[NPORT][12];
  reg [15:0] m_clus[NPORT][8];
  int m_room_grants[NPORT];
  int m_room_bursts[NPORT];
  reg [31:0] m_onu[NPORT][8];
  reg [31:0] m_scratch;
  bit m_pend[NPORT];
  bit m_unsure[NPORT];
  bit m_copy[NPORT];
  bit m_armed[NPORT];
  bit m_built[NPORT];
  int m_copy_grants[NPORT];
  int m_result[NPORT];
  int m_rule[NPORT];
  int m_index[NPORT];
  int m_total[NPORT];
  int m_flips[NPORT];
  int m_events[NPORT];
  int m_rejects[NPORT];
  int m_fbj[NPORT];
  int fail_builds[NPORT];
  bit manual_build[NPORT];
  int m_pend_changes[NPORT];
  int epoch = 0;

  // expectation of the commit in flight
  bit e_ok[NPORT];
  int e_rule[NPORT];
  int e_index[NPORT];
  int e_total[NPORT];
  reg [15:0] e_clus[NPORT][8];
  int e_room_grants[NPORT];
  int e_room_bursts[NPORT];

  // frame model
  reg [15:0] m_frame[NPORT];
  int m_fidx[NPORT];
  reg [3:0] m_tag[NPORT];
  bit m_first[NPORT];
  bit m_started[NPORT];
  int m_len[NPORT];
  bit m_flip_pulse[NPORT];

  function automatic [31:0] shadow_mask(input int word);
    case (word)
      0: shadow_mask = 32'h0000_FFFF;
      1: shadow_mask = 32'h0000_000F;
      2, 3, 4, 5: shadow_mask = 32'h00FF_FFFF;
      6: shadow_mask = 32'h0000_FFFF;
      7, 8: shadow_mask = 32'h0000_00FF;
      9: shadow_mask = 32'h0000_FFFF;
      10: shadow_mask = 32'h000F_FFFF;
      default: shadow_mask = 32'h0000_00FF;
    endcase
  endfunction

  function automatic [31:0] strobe_mask(input [3:0] strb);
    strobe_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic [31:0] onu_mask(input int word);
    onu_mask = 32'd0;
    for (int b = 0; b < 32; b++) begin
      if (word * 32 + b < NONU) onu_mask[b] = 1'b1;
    end
  endfunction

  function automatic int overhead(input [31:0] profile);
    overhead = profile[7:0] + profile[15:8] + profile[23:16];
  endfunction

  function automatic bit logical_shadow_bank(input int p);
    logical_shadow_bank = m_copy[p] ? m_bank[p] : !m_bank[p];
  endfunction

  task automatic model_reset;
    for (int p = 0; p < NPORT; p++) begin
      m_bank[p] = 1'b0;
      for (int w = 0; w < 12; w++) begin
        m_sreg[p][w] = (w == 1) ? 32'd1 : 32'd0;
        m_areg[p][w] = m_sreg[p][w];
      end
      for (int e = 0; e < 8; e++) begin
        m_clus[p][e] = 16'd0;
        m_onu[p][e]  = 32'd0;
      end
      m_room_grants[p] = NGRANT;
      m_room_bursts[p] = NBURST;
      m_pend[p] = 1'b0;
      m_unsure[p] = 1'b0;
      m_copy[p] = 1'b0;
      m_armed[p] = 1'b0;
      m_built[p] = 1'b0;
      m_copy_grants[p] = 0;
      m_result[p] = 0;
      m_rule[p] = 0;
      m_index[p] = 0;
      m_total[p] = 0;
      m_frame[p] = 16'd0;
      m_fidx[p] = 0;
      m_tag[p] = 4'd0;
      m_first[p] = 1'b0;
      m_started[p] = 1'b0;
      m_len[p] = 1;
      m_flip_pulse[p] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < NALLOC; i++) begin
          for (int c = 0; c < 3; c++) m_tab[p][b][i][c] = 32'd0;
        end
      end
    end
    m_scratch = 32'd0;
  endtask

  // admission rules, written from the configuration document
  task automatic admission(input int p);
    int hov[4];
    int hmax;
    bit seen[256];
    int sprof[256];
    int counted[256];
    longint words;
    longint ovh;
    longint grants;
    longint bursts;
    longint len[8];
    longint total;
    int first;
    int frule;
    int clusters;
    bit b;
    b = logical_shadow_bank(p);
    hmax = 0;
    for (int k = 0; k < 4; k++) begin
      hov[k] = overhead(m_sreg[p][2+k]);
      if (hov[k] > hmax) hmax = hov[k];
    end
    for (int o = 0; o < 256; o++) begin
      seen[o] = 0;
      counted[o] = 0;
      sprof[o] = 0;
    end
    words = 0;
    ovh = 0;
    grants = 0;
    bursts = 0;
    for (int e = 0; e < 8; e++) len[e] = 0;
    first = -1;
    frule = 0;
    for (int i = 0; i < NALLOC; i++) begin
      reg [31:0] ctrl;
      reg [31:0] rates;
      reg [31:0] maxw;
      int cls, onu, prof, spread_code, count, fixed, assured, maxr, rule;
      ctrl  = m_tab[p][b][i][0];
      rates = m_tab[p][b][i][1];
      maxw  = m_tab[p][b][i][2];
      if (!ctrl[0]) continue;
      cls = ctrl[2:1];
      onu = ctrl[11:4];
      prof = ctrl[13:12];
      spread_code = ctrl[15:14];
      count = (spread_code == 0) ? 0 : (1 << spread_code);
      fixed = rates[15:0];
      assured = rates[31:16];
      maxr = maxw[15:0];
      rule = 0;
      if (fixed > maxr || assured > maxr) rule = 1;
      else if (cls == 0 && assured != 0) rule = 2;
      else if (count != 0 && fixed < count) rule = 3;
      else if (onu < NONU && seen[onu] && sprof[onu] != prof) rule = 4;
      else if (onu >= NONU) rule = 5;
      else if (hov[prof] == 0) rule = 10;
      if (rule != 0 && first < 0) begin
        first = i;
        frule = rule;
      end
      // an overhead and a descriptor for every served ONU
      if (onu < NONU && !seen[onu]) begin
        seen[onu]  = 1;
        sprof[onu] = prof;
        ovh += hov[prof];
      end
      if (onu < NONU && ((count == 0 && fixed != 0) || assured != 0)) counted[onu]++;
      words += fixed + assured;
      if (count != 0) begin
        grants += count;
        bursts += count;
        ovh += count * hov[prof];
        for (int k = 0; k < count; k++) begin
          len[k*8/count] += fixed / count + ((k < fixed % count) ? 1 : 0) + hov[prof];
        end
      end
    end
    for (int o = 0; o < NONU; o++) begin
      if (seen[o]) grants += (counted[o] > 1) ? counted[o] : 1;
      // a regular burst only for ONUs with fixed or assured words
      if (seen[o] && counted[o] > 0) bursts += 1;
    end
    clusters = 0;
    for (int e = 0; e < 8; e++) if (len[e] > 0) clusters++;
    total = words + ovh + clusters * (hmax + 1);
    e_total[p] = (total > 65535) ? 65535 : int'(total);
    for (int e = 0; e < 8; e++) e_clus[p][e] = len[e][15:0];
    // the room that the table leaves for quiet windows
    e_room_grants[p] = NGRANT - int'(grants) - clusters;
    e_room_bursts[p] = NBURST - int'(bursts) - clusters;
    e_ok[p] = 0;
    e_index[p] = 0;
    if (first >= 0) begin
      e_rule[p]  = frule;
      e_index[p] = first;
    end else if (total > m_sreg[p][0][15:0]) begin
      e_rule[p] = 6;
    end else begin
      e_rule[p] = 0;
      for (int e = 7; e >= 0; e--) begin
        if (len[e] > 4860) begin
          e_rule[p]  = 7;
          e_index[p] = e;
        end
      end
      if (e_rule[p] == 0) begin
        if (grants + clusters > NGRANT) e_rule[p] = 8;
        else if (bursts + clusters > NBURST) e_rule[p] = 9;
        else e_ok[p] = 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // addresses

  function automatic [17:0] reg_addr(input int p, input int word);
    reg_addr = 18'(LR_PORT_BASE + p * LR_PORT_STRIDE + word * 4);
  endfunction

  function automatic [17:0] cnt_addr(input int p, input int i, input int w);
    cnt_addr = 18'(LR_WIN_COUNTERS + p * LR_WIN_PORT_STRIDE + i * LR_WIN_ENTRY_STRIDE + w * 4);
  endfunction

  function automatic [17:0] tab_addr(input bit active, input int p, input int i, input int c);
    tab_addr = 18'((active ? LR_WIN_CFG_ACTIVE : LR_WIN_CFG_SHADOW) + p * LR_WIN_PORT_STRIDE +
                   i * LR_WIN_ENTRY_STRIDE + c * 4);
  endfunction

  // ---------------------------------------------------------------------
  // one APB access checked against the model

  // Every checked access runs in one executor process, so that the model code
  // exists once and is not copied into each caller.
  bit cmd_pending = 0;
  bit cmd_write;
  reg [17:0] cmd_addr;
  reg [31:0] cmd_data;
  reg [3:0] cmd_strb;
  reg [31:0] cmd_rdata;
  bit cmd_err;

  task automatic access (input bit write, input [17:0] addr, input [31:0] data, input [3:0] strb,
                         output [31:0] rdata, output bit err);
    while (cmd_pending) @(posedge clk);
    cmd_write = write;
    cmd_addr = addr;
    cmd_data = data;
    cmd_strb = strb;
    cmd_pending = 1;
    wait (!cmd_pending);
    rdata = cmd_rdata;
    err   = cmd_err;
  endtask

  initial begin
    forever begin
      wait (cmd_pending);
      checked_access(cmd_write, cmd_addr, cmd_data, cmd_strb, cmd_rdata, cmd_err);
      cmd_pending = 0;
    end
  end

  int ur_forwarded = 0;
  int ur_errors = 0;

  task automatic checked_access(input bit write, input [17:0] addr, input [31:0] data,
                                input [3:0] strb, output [31:0] rdata, output bit err);
    bit exp_err;
    bit exp_known;
    reg [31:0] exp_data;
    bit alt_ok;
    reg [31:0] alt_data;
    int flips_before[NPORT];
    int changes_before[NPORT];
    int p, word, i, c;
    bit act;
    int unit;
    int requests_before;
    exp_err = 0;
    exp_known = 1;
    exp_data = 32'd0;
    alt_ok = 0;
    alt_data = 32'd0;
    unit = -1;
    requests_before = u_ur.requests;
    for (int q = 0; q < NPORT; q++) begin
      flips_before[q]   = m_flips[q];
      changes_before[q] = m_pend_changes[q];
    end
    if (addr[17:16] == 2'd0 && addr[15:12] == 4'd0) begin
      word = addr[11:2];
      case (word)
        0: exp_data = LR_ID_VALUE;
        1: exp_data = LR_VERSION_VALUE;
        2: exp_data = 32'(NPORT) | (32'(NALLOC) << 4) | (32'(NONU) << 16);
        3: exp_known = 0;
        4: exp_data = m_scratch;
        default: exp_err = 1;
      endcase
      if (write) exp_err = (word != 4);
    end else if (addr[17:16] == 2'd0 && addr[15:12] == 4'd1 && addr[11:8] < NPORT) begin
      p = addr[11:8];
      word = addr[7:2];
      if (word < 12) begin
        exp_data = m_sreg[p][word];
        if (write) begin
          reg [31:0] merged;
          merged = (m_sreg[p][word] & ~strobe_mask(strb)) | (data & strobe_mask(strb));
          if (m_unsure[p]) exp_known = 0;
          else if (m_pend[p]) exp_err = 1;
          if (word == 0 && merged[15:0] > 38880) exp_err = 1;
          if (word == 1 && (merged[3:0] == 0 || merged[3:0] > 8)) exp_err = 1;
          if (word >= 2 && word <= 5 && overhead(merged) > 255) exp_err = 1;
        end
      end else if (word == W_COMMIT) begin
        exp_data = 32'd0;
        if (write && data[0] && strb[0]) begin
          if (m_unsure[p]) exp_known = 0;
          else if (m_pend[p]) exp_err = 1;
        end
      end else if (word >= W_STATUS && word <= W_BANK) begin
        exp_known = 0;
        exp_err   = write;
      end else if (word >= W_CLUSTER && word < W_CLUSTER + 4) begin
        exp_data = {m_clus[p][(word-W_CLUSTER)*2+1], m_clus[p][(word-W_CLUSTER)*2]};
        if (m_copy[p] || m_armed[p]) exp_known = 0;
        exp_err = write;
      end else if (word >= W_QWN_FIRST && word <= W_QWN_LAST) begin
        unit = LR_UR_QWN;
      end else if (word >= W_EVQ_FIRST && word <= W_EVQ_LAST) begin
        unit = LR_UR_EVQ;
      end else if (word >= W_ONU_EN && word < W_ONU_EN + 8) begin
        exp_data = m_onu[p][word-W_ONU_EN];
      end else begin
        exp_err = 1;
      end
    end else if (addr[17:16] == 2'd1 || addr[17:16] == 2'd2) begin
      act = (addr[17:16] == 2'd2);
      p   = addr[15:14];
      i   = addr[13:4];
      c   = addr[3:2];
      if (i >= NALLOC) begin
        exp_err = 1;
      end else if (c == 3) begin
        exp_err = write;
      end else if (write) begin
        if (act || strb != 4'hF) exp_err = 1;
        else if (m_unsure[p]) exp_known = 0;
        else if (m_pend[p]) exp_err = 1;
      end else begin
        exp_data = act ? m_tab[p][m_bank[p]][i][c] : m_tab[p][logical_shadow_bank(p)][i][c];
        alt_ok   = 1;
        alt_data = exp_data;
      end
    end else if (addr[17:16] == 2'd3 && addr[15:14] < NPORT && addr[13:4] < NALLOC) begin
      unit = LR_UR_MON;
    end else begin
      exp_err = 1;
    end
    if (exp_err || write) exp_data = 32'd0;
    u_apb.xfer(write, addr, data, strb, rdata, err);
    if (unit >= 0) begin
      // the responder's answer is the expected outcome
      tb_check(u_ur.requests == requests_before + 1 && u_ur.target == unit, $sformatf(
               "%h: %0d unit requests, target %0d, expected one to target %0d",
               addr,
               u_ur.requests - requests_before,
               u_ur.target,
               unit
               ));
      tb_check(
          u_ur.seen_write == write && u_ur.seen_addr == addr[15:0] &&
                   u_ur.seen_port == ((unit == LR_UR_MON) ? addr[15:14] : addr[9:8]),
          $sformatf("%h: unit request fields", addr));
      if (write) begin
        tb_check(u_ur.seen_wdata == data && u_ur.seen_strb == strb, $sformatf(
                 "%h: unit write data %h strobes %b", addr, u_ur.seen_wdata, u_ur.seen_strb));
      end
      exp_err  = u_ur.answer_err;
      exp_data = (exp_err || write) ? 32'd0 : u_ur.answer_rdata;
      ur_forwarded++;
      if (exp_err) ur_errors++;
    end else begin
      tb_check(u_ur.requests == requests_before, $sformatf("%h: unexpected unit request", addr));
    end
    // a commit that ends during the transfer leaves the outcome open
    if (write && addr[17:16] == 2'd0 && addr[15:12] == 4'd1 && addr[11:8] < NPORT) begin
      if (m_pend_changes[addr[9:8]] != changes_before[addr[9:8]]) exp_known = 0;
    end
    if (write && addr[17:16] == 2'd1 && m_pend_changes[addr[15:14]] != changes_before[addr[15:14]]) begin
      exp_known = 0;
    end
    if (exp_known) begin
      tb_check(err == exp_err, $sformatf(
               "%s %h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, err, exp_err));
    end
    if (!write && !err && exp_known) begin
      // a flip during the transfer lets an active read return either bank
      if (addr[17:16] == 2'd2 && m_flips[addr[15:14]] != flips_before[addr[15:14]]) begin
        alt_data = m_tab[addr[15:14]][m_bank[addr[15:14]]][addr[13:4]][addr[3:2]];
        tb_check(rdata == exp_data || rdata == alt_data, $sformatf(
                 "read %h: %h, expected %h or %h", addr, rdata, exp_data, alt_data));
      end else begin
        tb_check(rdata == exp_data, $sformatf("read %h: %h, expected %h", addr, rdata, exp_data));
      end
    end
    if (write && !err) apply_write(addr, data, strb);
  endtask

  // update the model after a write that completed without error
  task automatic apply_write(input [17:0] addr, input [31:0] data, input [3:0] strb);
    int p, word;
    reg [31:0] m;
    m = strobe_mask(strb);
    if (addr[17:16] == 2'd0 && addr[15:12] == 4'd0) begin
      m_scratch = (m_scratch & ~m) | (data & m);
    end else if (addr[17:16] == 2'd0) begin
      p = addr[11:8];
      word = addr[7:2];
      if (word < 12) begin
        m_sreg[p][word] = ((m_sreg[p][word] & ~m) | (data & m)) & shadow_mask(word);
      end else if (word == W_COMMIT && data[0] && strb[0]) begin
        commit_accepted(p);
      end else if (word >= W_ONU_EN && word < W_ONU_EN + 8) begin
        m_onu[p][word-W_ONU_EN] = ((m_onu[p][word-W_ONU_EN] & ~m) | (data & m)) &
            onu_mask(word - W_ONU_EN);
      end
    end else if (addr[17:16] == 2'd1) begin
      p = addr[15:14];
      m_tab[p][!m_bank[p]][addr[13:4]][addr[3:2]] = (addr[3:2] == 2) ? {16'd0, data[15:0]} : data;
    end
  endtask

  task automatic commit_accepted(input int p);
    m_pend_changes[p]++;
    m_pend[p]   = 1;
    m_result[p] = 0;
    m_built[p]  = 0;
    admission(p);
  endtask

  // ---------------------------------------------------------------------
  // frame, flip, commit and copy monitor

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        m_flip_pulse[p] <= 1'b0;
        if (fs[p]) begin
          bit boundary;
          boundary = !m_started[p] || (m_fidx[p] + 1 >= m_len[p]);
          m_started[p] = 1;
          m_frame[p] = m_frame[p] + 1;
          m_first[p] = boundary;
          if (boundary) begin
            m_fidx[p] = 0;
            m_tag[p]  = m_tag[p] + 1;
          end else begin
            m_fidx[p] = m_fidx[p] + 1;
          end
          if (boundary && m_armed[p]) begin
            m_armed[p] = 0;
            m_flip_pulse[p] <= 1'b1;
            m_flips[p]++;
            m_bank[p] = !m_bank[p];
            m_copy[p] = 1;
            m_copy_grants[p] = 0;
            hold_old_bank(p, !m_bank[p]);
            m_len[p] = m_sreg[p][1][3:0];
            for (int w = 0; w < 12; w++) m_areg[p][w] = m_sreg[p][w];
            for (int e = 0; e < 8; e++) m_clus[p][e] = e_clus[p][e];
            m_room_grants[p] = e_room_grants[p];
            m_room_bursts[p] = e_room_bursts[p];
          end
        end
        if (bpl_done && bpl_done_ok && bpl_done_kind == LR_JOB_FALLBACK && bpl_done_port == p) begin
          m_armed[p] = 1;
        end
        if (cfg_gnt[p*NREQ+LR_CFG_REQ_COPY]) begin
          m_copy_grants[p]++;
          if (m_copy_grants[p] == NALLOC + 1) copy_finished(p);
        end
      end
    end
  end

  // apply the copy to the model and leave PENDING open for a few cycles
  int unsure_left[NPORT];

  task automatic copy_finished(input int p);
    m_unsure[p] = 1;
    m_pend_changes[p]++;
    for (int i = 0; i < NALLOC; i++) begin
      for (int c = 0; c < 3; c++) m_tab[p][!m_bank[p]][i][c] = m_tab[p][m_bank[p]][i][c];
    end
    m_copy[p] = 0;
    unsure_left[p] = 4;
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (unsure_left[p] > 0) begin
        unsure_left[p]--;
        if (unsure_left[p] == 0) begin
          m_pend[p]   = 0;
          m_unsure[p] = 0;
        end
      end
    end
  end

  // compare frame state, events and requests in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        if (csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W] != m_frame[p] ||
            csr_dba_tag[p*LR_DTAG_W+:LR_DTAG_W] != m_tag[p] || csr_dba_first[p] != m_first[p] ||
            csr_bank[p] != m_bank[p] || csr_flip[p] != m_flip_pulse[p]) begin
          tb_error($sformatf(
                   "port %0d frame %0d tag %0d first %0d bank %0d flip %0d, expected %0d %0d %0d %0d %0d",
                   p,
                   csr_frame_num[p*LR_FNUM_W+:LR_FNUM_W],
                   csr_dba_tag[p*LR_DTAG_W+:LR_DTAG_W],
                   csr_dba_first[p],
                   csr_bank[p],
                   csr_flip[p],
                   m_frame[p],
                   m_tag[p],
                   m_first[p],
                   m_bank[p],
                   m_flip_pulse[p]
                   ));
        end else begin
          tb_checks++;
        end
        if (csr_room_grants[p*LR_GCNT_W+:LR_GCNT_W] != m_room_grants[p] ||
            csr_room_bursts[p*LR_GCNT_W+:LR_GCNT_W] != m_room_bursts[p]) begin
          tb_error($sformatf("port %0d room %0d descriptors %0d bursts, expected %0d %0d", p,
                             csr_room_grants[p*LR_GCNT_W+:LR_GCNT_W],
                             csr_room_bursts[p*LR_GCNT_W+:LR_GCNT_W], m_room_grants[p],
                             m_room_bursts[p]));
        end else begin
          tb_checks++;
        end
        if (cfg_req[p*NREQ+LR_CFG_REQ_COPY] && arb_bank_use[p*2+(csr_bank[p]?0 : 1)]) begin
          tb_error($sformatf("port %0d copies while a job uses the new shadow bank", p));
        end
        if (cfg_req[p*NREQ+LR_CFG_REQ_COPY] && map_bank_busy[p*2+(csr_bank[p]?0 : 1)]) begin
          tb_error($sformatf("port %0d copies while a map of the new shadow bank replays", p));
        end
        if (csr_fbj_req[p]) begin
          m_fbj[p]++;
          if (!m_pend[p] || !e_ok[p]) begin
            tb_error($sformatf("port %0d unexpected fallback-build request", p));
          end else if (!m_built[p]) begin
            m_built[p]  = 1;
            m_result[p] = 1;
            m_rule[p]   = 0;
            m_index[p]  = 0;
            m_total[p]  = e_total[p];
          end
          if (!manual_build[p]) start_build(p);
        end
        if (csr_ev_valid[p]) begin
          reg [31:0] ev;
          ev = csr_ev_data[p*LR_EV_W+:LR_EV_W];
          m_events[p]++;
          if (ev[3:0] == LR_EV_COMMIT_REJECT) begin
            m_rejects[p]++;
            tb_check(m_pend[p] && !e_ok[p], $sformatf("port %0d unexpected reject", p));
            tb_check(ev[17:8] == e_index[p] && ev[31:18] == e_rule[p], $sformatf(
                     "port %0d reject rule %0d index %0d, expected %0d %0d",
                     p,
                     ev[31:18],
                     ev[17:8],
                     e_rule[p],
                     e_index[p]
                     ));
            tb_check(ev[7:4] == m_frame[p][3:0], $sformatf("port %0d reject frame tag", p));
            m_pend[p] = 0;
            m_pend_changes[p]++;
            m_result[p] = 2;
            m_rule[p]   = e_rule[p];
            m_index[p]  = e_index[p];
            m_total[p]  = e_total[p];
          end else if (ev[3:0] == LR_EV_COMMIT_DONE) begin
            tb_check(m_flip_pulse[p], $sformatf("port %0d commit done without a flip", p));
            tb_check(ev[7:4] == m_frame[p][3:0] && ev[18] == m_bank[p] && ev[17:8] == 0, $sformatf(
                     "port %0d commit done fields %h", p, ev));
          end else begin
            tb_error($sformatf("port %0d unknown event %h", p, ev));
          end
        end else if (m_flip_pulse[p]) begin
          tb_error($sformatf("port %0d flip without a commit done event", p));
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // pass 1 reader, fallback builds and bank use

  reg p1_busy = 1'b0;
  reg [2*NPORT-1:0] reader_use = '0;
  reg [2*NPORT-1:0] flip_use = '0;
  reg [LR_CFG_W-1:0] p1_expect[4];
  bit p1_valid[4];
  int p1_checks = 0;

  always @(*) arb_bank_use = reader_use | flip_use;

  // compare pass 1 data LR_P1_LAT cycles after the request
  always @(posedge clk) begin
    for (int k = 3; k > 0; k--) begin
      p1_valid[k]  <= p1_valid[k-1];
      p1_expect[k] <= p1_expect[k-1];
    end
    p1_valid[0] <= asg_p1_rd;
    p1_expect[0] <= {
      m_tab[asg_p1_port][asg_p1_bank][asg_p1_index%NALLOC][2],
      m_tab[asg_p1_port][asg_p1_bank][asg_p1_index%NALLOC][1],
      m_tab[asg_p1_port][asg_p1_bank][asg_p1_index%NALLOC][0]
    };
  end

  always @(negedge clk) begin
    if (rst_n && p1_valid[LR_P1_LAT-1]) begin
      p1_checks++;
      if (csr_p1_cfg !== p1_expect[LR_P1_LAT-1]) begin
        tb_error($sformatf("pass 1 data %h, expected %h", csr_p1_cfg, p1_expect[LR_P1_LAT-1]));
      end else begin
        tb_checks++;
      end
    end
  end

  // read n entries of one bank over the pass 1 bus
  task automatic p1_pass(input int p, input bit shadow, input int n, input bit sequential,
                         input int stream);
    bit bank;
    while (p1_busy) @(negedge clk);
    p1_busy = 1'b1;
    @(negedge clk);
    bank = shadow ? !m_bank[p] : m_bank[p];
    block[p] = 1'b1;
    reader_use[p*2+bank] = 1'b1;
    @(negedge clk);
    for (int k = 0; k < n; k++) begin
      asg_p1_rd = 1'b1;
      asg_p1_port = LR_PORT_W'(p);
      asg_p1_bank = bank;
      if (sequential) asg_p1_index = LR_ALLOC_W'(k % NALLOC);
      else asg_p1_index = LR_ALLOC_W'(draw(stream) % NALLOC);
      @(negedge clk);
    end
    asg_p1_rd = 1'b0;
    asg_p1_index = LR_ALLOC_W'(draw(stream));
    block[p] = 1'b0;
    reader_use[p*2+bank] = 1'b0;
    p1_busy = 1'b0;
  endtask

  // run the random passes in a process of their own
  bit reader_request = 0;
  int reader_port;
  int reader_count;
  bit reader_sequential;

  initial begin
    forever begin
      wait (reader_request);
      p1_pass(reader_port, 0, reader_count, reader_sequential, S_READER);
      reader_request = 0;
    end
  end

  int build_delay_max = 60;

  // plan the fallback map of an admitted commit
  // Run the fallback builds of each port in a thread of its own. A build
  // forked from a task lost its port argument under Icarus when another port
  // requested a build before the first one read it.
  int build_req[NPORT];

  task automatic start_build(input int p);
    build_req[p]++;
  endtask

  for (genvar g = 0; g < NPORT; g++) begin : g_build
    initial begin
      forever begin
        bit ok;
        int start_epoch;
        wait (build_req[g] > 0);
        build_req[g]--;
        start_epoch = epoch;
        repeat (draw(S_BUILD + g) % build_delay_max + 1) @(posedge clk);
        if (epoch == start_epoch) p1_pass(g, 1, NALLOC, 1, S_BUILD + g);
        repeat (draw(S_BUILD + g) % 8) @(posedge clk);
        ok = 1;
        if (fail_builds[g] > 0) begin
          fail_builds[g]--;
          ok = 0;
        end
        if (epoch == start_epoch) bpl_fire(g, ok);
      end
    end
  end

  bit bpl_busy = 0;

  task automatic bpl_fire(input int p, input bit ok);
    while (bpl_busy) @(negedge clk);
    bpl_busy = 1;
    @(negedge clk);
    bpl_done = 1'b1;
    bpl_done_port = LR_PORT_W'(p);
    bpl_done_kind = LR_JOB_FALLBACK;
    bpl_done_ok = ok;
    @(negedge clk);
    bpl_done = 1'b0;
    bpl_done_ok = 1'b0;
    bpl_busy = 0;
  endtask

  // keep the old bank in use for a while after a flip, as a map job that
  // latched it before the flip would
  int flip_use_max = 200;

  int hold_left[NPORT];
  bit hold_bank[NPORT];

  // keep a map of the old bank replaying for a while after a flip, as
  // lr_map would, independently of the job that holds the bank
  int replay_busy_max = 300;
  int replay_left[NPORT];

  task automatic hold_old_bank(input int p, input bit bank);
    hold_left[p] = draw(S_HOLD) % (flip_use_max + 1);
    hold_bank[p] = bank;
    if (hold_left[p] > 0) flip_use[p*2+bank] = 1'b1;
    replay_left[p] = draw(S_HOLD) % (replay_busy_max + 1);
    if (replay_left[p] > 0) map_bank_busy[p*2+bank] = 1'b1;
  endtask

  always @(negedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (hold_left[p] > 0) begin
        hold_left[p]--;
        if (hold_left[p] == 0) flip_use[p*2+hold_bank[p]] = 1'b0;
      end
      if (replay_left[p] > 0) begin
        replay_left[p]--;
        if (replay_left[p] == 0) map_bank_busy[p*2+hold_bank[p]] = 1'b0;
      end
    end
  end

  // count commit writes that complete in the cycle of a boundary frame start
  int commit_at_boundary = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (rst_n && psel && penable && pready && pwrite && !pslverr && pwdata[0] &&
          paddr == reg_addr(
              p, W_COMMIT
          ) && fs[p] && (!m_started[p] || m_fidx[p] + 1 >= m_len[p])) begin
        commit_at_boundary++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // frame starts

  int fs_period[NPORT];
  bit fs_auto  [NPORT];
  int fs_count [NPORT];

  always @(negedge clk) begin
    for (int p = 0; p < NPORT; p++) begin
      if (fs_auto[p] && rst_n) begin
        fs_count[p]++;
        if (fs_count[p] >= fs_period[p]) begin
          fs_count[p] = 0;
          fs[p] = 1'b1;
        end else begin
          fs[p] = 1'b0;
        end
      end
    end
  end

  // raise one frame start for the next clock edge
  task automatic fire_fs(input int p);
    @(negedge clk);
    fs[p] = 1'b1;
    @(negedge clk);
    fs[p] = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // helpers

  reg [31:0] rd;
  bit err;

  task automatic wr(input [17:0] addr, input [31:0] data);
    reg [31:0] unused;
    bit e;
    access (1, addr, data, 4'hF, unused, e);
  endtask

  task automatic wr_expect(input [17:0] addr, input [31:0] data, input bit exp_err,
                           input string what);
    reg [31:0] unused;
    bit e;
    access (1, addr, data, 4'hF, unused, e);
    tb_check(e == exp_err, $sformatf("%s: PSLVERR %0d", what, e));
  endtask

  task automatic rd_check(input [17:0] addr);
    reg [31:0] data;
    bit e;
    access (0, addr, 32'd0, 4'h0, data, e);
  endtask

  task automatic set_entry(input int p, input int i, input [31:0] ctrl, input [31:0] rates,
                           input [31:0] maxw);
    wr(tab_addr(0, p, i, 0), ctrl);
    wr(tab_addr(0, p, i, 1), rates);
    wr(tab_addr(0, p, i, 2), maxw);
  endtask

  function automatic [31:0] ctrl_word(input int cls, input int onu, input int prof,
                                      input int spread);
    ctrl_word = 32'd1 | (32'(cls) << 1) | (32'(onu) << 4) | (32'(prof) << 12) | (32'(spread) << 14) |
        (32'd7 << 16) | (32'd3 << 24);
  endfunction

  // read COMMIT_STATUS until the commit is no longer pending
  task automatic wait_idle(input int p);
    reg [31:0] status;
    bit e;
    int polls;
    polls = 0;
    do begin
      repeat (20) @(posedge clk);
      u_apb.xfer(0, reg_addr(p, W_STATUS), 32'd0, 4'h0, status, e);
      polls++;
    end while (status[0] && polls < 20000);
    tb_check(!status[0], $sformatf("port %0d commit still pending", p));
    repeat (6) @(posedge clk);
  endtask

  // check the result registers against the model
  task automatic check_result(input int p);
    reg [31:0] status;
    reg [31:0] detail;
    bit e;
    u_apb.xfer(0, reg_addr(p, W_STATUS), 32'd0, 4'h0, status, e);
    u_apb.xfer(0, reg_addr(p, W_DETAIL), 32'd0, 4'h0, detail, e);
    tb_check(status == {26'd0, 2'(m_result[p]), 3'd0, 1'b0}, $sformatf(
             "port %0d COMMIT_STATUS %h, result %0d expected", p, status, m_result[p]));
    tb_check(detail == {16'(m_total[p]), 2'd0, 10'(m_index[p]), 4'(m_rule[p])}, $sformatf(
             "port %0d COMMIT_DETAIL %h, expected rule %0d index %0d total %0d",
             p,
             detail,
             m_rule[p],
             m_index[p],
             m_total[p]
             ));
  endtask

  // request a commit and check its outcome
  task automatic commit_and_check(input int p, input int expect_rule);
    int flips;
    flips = m_flips[p];
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "commit");
    tb_check(e_rule[p] == expect_rule, $sformatf(
             "port %0d model predicts rule %0d, test built rule %0d", p, e_rule[p], expect_rule));
    wait_idle(p);
    check_result(p);
    if (expect_rule == 0) begin
      tb_check(m_flips[p] == flips + 1, $sformatf("port %0d admitted commit did not flip", p));
    end else begin
      tb_check(m_flips[p] == flips, $sformatf("port %0d rejected commit flipped", p));
    end
  endtask

  // invalidate every entry of a port's shadow
  task automatic clear_shadow(input int p, input int upto);
    for (int i = 0; i < upto; i++) begin
      if (m_tab[p][!m_bank[p]][i][0] != 0) wr(tab_addr(0, p, i, 0), 32'd0);
    end
  endtask

  // compare a port's tables through APB and the pass 1 bus
  task automatic compare_tables(input int p, input int samples);
    for (int k = 0; k < samples; k++) begin
      int i;
      i = draw(S_MAIN) % NALLOC;
      rd_check(tab_addr(0, p, i, draw(S_MAIN) % 3));
      rd_check(tab_addr(1, p, i, draw(S_MAIN) % 3));
    end
    p1_pass(p, 0, NALLOC, 1, S_MAIN);
  endtask

  // early access kinds in the first cycle after reset
  localparam integer EARLY_NONE = 0;
  localparam integer EARLY_REG = 1;
  localparam integer EARLY_TABLE = 2;
  localparam integer EARLY_COUNTER = 3;

  task automatic do_reset(input int early);
    while (p1_busy || reader_request) @(posedge clk);
    epoch++;
    rst_n = 1'b0;
    block = '0;
    fs = '0;
    flip_use = '0;
    map_bank_busy = '0;
    for (int p = 0; p < NPORT; p++) begin
      replay_left[p] = 0;
      build_req[p]   = 0;
    end
    reader_use = '0;
    for (int p = 0; p < NPORT; p++) begin
      hold_left[p]   = 0;
      unsure_left[p] = 0;
    end
    asg_p1_rd = 1'b0;
    bpl_done  = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    // start a setup phase in the first cycle after reset
    case (early)
      EARLY_REG: u_apb.setup_now(0, LR_REG_ID, 32'd0, 4'h0);
      EARLY_TABLE: u_apb.setup_now(0, tab_addr(0, 1, 5, 1), 32'd0, 4'h0);
      EARLY_COUNTER: u_apb.setup_now(1, cnt_addr(2, 7, 1), 32'h1234_5678, 4'hF);
      default: ;
    endcase
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // count cycles in which an APB write takes the RAM from the row copy
  int copy_collisions = 0;
  always @(posedge clk) begin
    if (dut.u_store.seq_state_q != 2'd0 && dut.u_store.seq_job_q == 2'd2 && dut.u_store.apb_ram) begin
      copy_collisions <= copy_collisions + 1;
    end
  end

  // Read one register of every read group and check the one wait state,
  // and that a register write takes none.
  task automatic test_read_waits;
    $display("waits: wait states of every register read group");
    for (int p = 0; p < NPORT; p++) begin
      int words[6] = '{0, 6, W_STATUS, W_FRAME, W_CLUSTER, W_ONU_EN};
      for (int k = 0; k < 6; k++) begin
        rd_check(reg_addr(p, words[k]));
        tb_check(u_apb.last_waits == REG_READ_WAITS,
                 $sformatf("port %0d word %0d read waits %0d", p, words[k], u_apb.last_waits));
      end
      wr(reg_addr(p, 6), 32'd0);
      tb_check(u_apb.last_waits == 0, $sformatf("port %0d write waits %0d", p, u_apb.last_waits));
    end
    rd_check(LR_REG_ID);
    tb_check(u_apb.last_waits == REG_READ_WAITS, $sformatf("global read waits %0d", u_apb.last_waits));
  endtask

  // Commit port p and write the shadow registers of another port in the
  // cycles of the post-commit row copy of p.
  task automatic test_copy_write(input int p);
    reg [31:0] data;
    bit e;
    $display("copywrite: shadow writes of another port in the cycles of the row copy");
    begin
      int q;
      int collisions_start;
      q = (p + 1) % NPORT;
      collisions_start = copy_collisions;
      wr(reg_addr(p, 0), 32'd30000);
      wr(reg_addr(p, 2), 32'h0004_0302);
      wr(reg_addr(p, 6), 32'd77);
      wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "commit for the row copy");
      // Poll, because Icarus fails on a wait for an element picked by a
      // task argument.
      while (!m_armed[p]) @(posedge clk);
      flip_use[p*2+m_bank[p]] = 1'b1;
      for (int k = 0; k < 3; k++) begin
        repeat (3) @(posedge clk);
        fire_fs(p);
      end
      repeat (2) @(posedge clk);
      tb_check(m_copy[p], "flipped and waiting for the row copy");
      fork
        begin
          // Set up a write of the other port as soon as the row copy is
          // queued, so that its setup and access cycles meet the row read,
          // then keep writing. The first write repeats the value the model
          // holds.
          do @(negedge clk); while (!dut.u_store.copy_busy[p]);
          u_apb.xfer(1, reg_addr(q, 0), m_sreg[q][0], 4'hF, data, e);
          tb_check(!e && u_apb.last_waits == 0,
                   $sformatf("write in the copy cycle err %0d waits %0d", e, u_apb.last_waits));
          for (int k = 0; k < 24; k++) begin
            case (k % 4)
              0: wr(reg_addr(q, 0), 32'(1000 + k));
              1: wr(reg_addr(q, 2 + (k / 4) % 4), {8'd0, 8'(k), 8'd2, 8'd1});
              2: access (1, reg_addr(q, 0), 32'(k), 4'h1, data, e);
              default: wr(reg_addr(q, 1), 32'(1 + k % 8));
            endcase
          end
        end
        begin
          repeat (6) @(posedge clk);
          @(negedge clk);
          flip_use[p*2+!m_bank[p]] = 1'b0;
        end
      join
      wait_idle(p);
      tb_check(copy_collisions > collisions_start,
               $sformatf("APB writes met the row copy in %0d cycles", copy_collisions - collisions_start));
      for (int w = 0; w < 12; w++) begin
        rd_check(reg_addr(p, w));
        rd_check(reg_addr(q, w));
      end
      check_unit_fields(p);
      check_unit_fields(q);
    end
  endtask

  // test: registers, reset values and PSLVERR cases
  task automatic test_regs;
    reg [31:0] data;
    bit e;
    $display("regs: access in the first cycle after reset");
    do_reset(EARLY_REG);
    u_apb.xfer(0, LR_REG_ID, 32'd0, 4'h0, data, e);
    tb_check(data == LR_ID_VALUE && !e && u_apb.last_waits == REG_READ_WAITS, $sformatf(
             "first-cycle ID read %h err %0d waits %0d", data, e, u_apb.last_waits));
    do_reset(EARLY_TABLE);
    u_apb.xfer(0, tab_addr(0, 1, 5, 1), 32'd0, 4'h0, data, e);
    tb_check(data == 0 && !e && u_apb.last_waits >= NALLOC - 2, $sformatf(
             "first-cycle table read %h err %0d waits %0d", data, e, u_apb.last_waits));
    tb_check(csr_init_done, "table read completed before initialization");
    do_reset(EARLY_COUNTER);
    begin
      int requests_start;
      reg [17:0] address;
      requests_start = u_ur.requests;
      address = cnt_addr(2, 7, 1);
      u_apb.xfer(1, address, 32'h1234_5678, 4'hF, data, e);
      tb_check(
          u_ur.requests == requests_start + 1 && u_ur.seen_addr == address[15:0] && e == u_ur.answer_err &&
                   u_apb.last_waits >= NALLOC - 2,
          $sformatf("first-cycle counter write err %0d waits %0d", e, u_apb.last_waits));
    end

    $display("regs: reset values");
    do_reset(EARLY_NONE);
    u_apb.xfer(0, LR_REG_STATUS, 32'd0, 4'h0, data, e);
    tb_check(data == 32'd0 && u_apb.last_waits == REG_READ_WAITS, $sformatf("STATUS during init %h", data));
    wait (csr_init_done);
    @(posedge clk);
    u_apb.xfer(0, LR_REG_STATUS, 32'd0, 4'h0, data, e);
    tb_check(data == 32'd1, $sformatf("STATUS after init %h", data));
    for (int w = 0; w < 8; w++) rd_check(18'(w * 4));
    for (int p = 0; p < 16; p++) begin
      for (int w = 0; w < 64; w++) begin
        if (p < NPORT && w >= W_STATUS && w <= W_BANK) begin
          u_apb.xfer(0, reg_addr(p, w), 32'd0, 4'h0, data, e);
          tb_check(data == 32'd0 && !e, $sformatf("port %0d word %0d reset value %h", p, w, data));
        end else begin
          rd_check(reg_addr(p, w));
        end
      end
    end
    for (int p = 0; p < NPORT; p++) begin
      reg [LR_JC_W-1:0] row0, row1;
      read_job_row(p, 0, row0);
      read_job_row(p, 1, row1);
      tb_check(row0 == {{(LR_JC_W - 20) {1'b0}}, 4'd1, 16'd0} &&
                   row1 == {{(LR_JC_W - 20) {1'b0}}, 4'd1, 16'd0},
               $sformatf("port %0d job rows reset value %h %h", p, row0, row1));
      tb_check(csr_onu_en[p*NONU+:NONU] == 0, "ONU enables reset value");
    end

    test_read_waits();

    $display("regs: read and write with byte lanes");
    for (int p = 0; p < NPORT; p++) begin
      for (int w = 0; w < 48; w++) begin
        if (w < 12 || (w >= W_QWN_FIRST && w <= W_EVQ_LAST) || (w >= W_ONU_EN && w < W_ONU_EN + 8)) begin
          for (int k = 0; k < 4; k++) begin
            reg [31:0] value, low, middle, high;
            reg [ 3:0] strb;
            value = draw(S_MAIN);
            if (w == 1) begin
              low = draw(S_MAIN);
              high = draw(S_MAIN);
              value = 32'(low % 8 + 1) | (high & 32'hFFFF_FFF0);
            end
            if (w >= 2 && w <= 5) begin
              high = draw(S_MAIN);
              middle = draw(S_MAIN);
              low = draw(S_MAIN);
              value = {high[7:0], 8'd0, 8'(middle % 80), 8'(low % 80)};
            end
            if (w == 0) begin
              low = draw(S_MAIN);
              high = draw(S_MAIN);
              value = 32'(low % 38881) | (high & 32'hFFFF_0000);
            end
            strb = (k == 0) ? 4'hF : 4'(draw(S_MAIN));
            access (1, reg_addr(p, w), value, strb, data, e);
            rd_check(reg_addr(p, w));
          end
        end
      end
      tb_check(csr_onu_en[p*NONU+:NONU] == onu_vector(p), "ONU enable output");
      check_unit_fields(p);
    end
    access (1, LR_REG_SCRATCH, 32'hDEAD_BEEF, 4'hF, data, e);
    access (1, LR_REG_SCRATCH, 32'h1234_5678, 4'h5, data, e);
    rd_check(LR_REG_SCRATCH);

    $display("regs: PSLVERR cases");
    for (int w = 0; w < 5; w++) begin
      if (w != 4) wr_expect(18'(w * 4), 32'hFFFF_FFFF, 1, "write to a read-only global register");
    end
    wr_expect(18'h00014, 32'd1, 1, "unmapped global offset");
    wr_expect(18'h00FFC, 32'd1, 1, "unmapped global offset");
    wr_expect(18'h02000, 32'd1, 1, "unmapped register window");
    for (int p = 0; p < NPORT; p++) begin
      wr_expect(reg_addr(p, 0), 38881, 1, "capacity above the frame");
      wr_expect(reg_addr(p, 0), 38880, 0, "capacity at the frame");
      wr_expect(reg_addr(p, 1), 0, 1, "DBA cycle 0");
      wr_expect(reg_addr(p, 1), 9, 1, "DBA cycle 9");
      wr_expect(reg_addr(p, 1), 8, 0, "DBA cycle 8");
      wr_expect(reg_addr(p, 2 + p), 32'h0056_5656, 1, "profile overhead 258");
      wr_expect(reg_addr(p, 2 + p), 32'h0055_5555, 0, "profile overhead 255");
      access (1, reg_addr(p, 2 + p), 32'h00FF_0000, 4'h4, data, e);
      tb_check(e, "profile byte lane pushing the overhead over 255");
      for (int w = W_STATUS; w < W_CLUSTER + 4; w++)
      wr_expect(reg_addr(p, w), 32'd0, 1, "read-only port register");
      wr_expect(reg_addr(p, 12), 32'd0, 1, "unmapped port offset");
      wr_expect(reg_addr(p, W_EVQ_LAST + 1), 32'd0, 1, "unmapped port offset");
      rd_check(reg_addr(p, W_QWN_FIRST - 1));
      wr_expect(reg_addr(p, 63), 32'd0, 1, "unmapped port offset");
      wr_expect(tab_addr(1, p, 3, 0), 32'd1, 1, "active window write");
      wr_expect(tab_addr(0, p, 3, 3), 32'd1, 1, "column 3 write");
      rd_check(tab_addr(0, p, 3, 3));
      rd_check(tab_addr(1, p, 3, 3));
      access (1, tab_addr(0, p, 3, 1), 32'hFFFF_FFFF, 4'h7, data, e);
      tb_check(e, "table write without every byte lane");
      rd_check(tab_addr(0, p, 3, 1));
      access (1, reg_addr(p, W_COMMIT), 32'd1, 4'hE, data, e);
      tb_check(!e && !m_pend[p], "commit write without lane 0");
      wr_expect(reg_addr(p, W_COMMIT), 32'd0, 0, "commit write of zero");
    end
    for (int p = NPORT; p < 16; p++)
      wr_expect(reg_addr(p, 0), 32'd1, 1, "port block beyond the build");
    if (NALLOC < 1024) begin
      wr_expect(tab_addr(0, 0, NALLOC, 0), 32'd1, 1, "entry beyond the table");
      rd_check(tab_addr(1, 0, NALLOC, 0));
      wr_expect(cnt_addr(1, NALLOC, 0), 32'd1, 1, "counter beyond the table");
      rd_check(cnt_addr(3, NALLOC + 5, 3));
    end

    $display("regs: unit register bus with random latency, errors and data");
    for (int k = 0; k < 400; k++) begin
      int p, target, index, word;
      bit write;
      reg [3:0] strb;
      reg [31:0] value;
      p = draw(S_MAIN) % NPORT;
      strb = 4'(draw(S_MAIN));
      u_ur.lat_max = 1;
      if (k >= 200) u_ur.lat_max = 1 + draw(S_MAIN) % 12;
      target = draw(S_MAIN) % 3;
      write = 1'(draw(S_MAIN) % 2);
      if (target == 2) index = draw(S_MAIN) % NALLOC;
      word = draw(S_MAIN) % ((target == 0) ? 6 : 4);
      value = draw(S_MAIN);
      case (target)
        0: access (write, reg_addr(p, W_QWN_FIRST + word), value, strb, data, e);
        1: access (write, reg_addr(p, W_EVQ_FIRST + word), value, strb, data, e);
        default: access (write, cnt_addr(p, index, word), value, strb, data, e);
      endcase
    end
    u_ur.lat_max = 6;
    tb_check(ur_forwarded > 400 && ur_errors > 50 && ur_errors < ur_forwarded - 50, $sformatf(
             "unit bus: %0d forwarded accesses, %0d with PSLVERR", ur_forwarded, ur_errors));

    $display("regs: tables");
    for (int k = 0; k < 200; k++) begin
      int p, i, c;
      p = draw(S_MAIN) % NPORT;
      i = draw(S_MAIN) % NALLOC;
      c = draw(S_MAIN) % 3;
      wr(tab_addr(0, p, i, c), draw(S_MAIN));
      rd_check(tab_addr(0, p, i, c));
      rd_check(tab_addr(1, p, i, c));
    end
    for (int p = 0; p < NPORT; p++) compare_tables(p, 10);
  endtask

  function automatic [NONU-1:0] onu_vector(input int p);
    reg [255:0] all;
    for (int w = 0; w < 8; w++) all[w*32+:32] = m_onu[p][w];
    onu_vector = all[NONU-1:0];
  endfunction

  // ---------------------------------------------------------------------
  // test: every admission rule

  task automatic test_admit;
    int p;
    $display("admit: configuration for the rules");
    for (int q = 0; q < NPORT; q++) begin
      fs_period[q] = 150 + q * 70;
      fs_auto[q]   = 1;
    end
    // profile overheads 10, 29, 5 and 34
    for (int q = 0; q < NPORT; q++) begin
      wr(reg_addr(q, 0), 38880);
      wr(reg_addr(q, 2), 32'h0002_0404);
      wr(reg_addr(q, 3), 32'h0001_0814);
      wr(reg_addr(q, 4), 32'h0000_0302);
      wr(reg_addr(q, 5), 32'h0002_1010);
    end

    $display("admit: rule RATE");
    p = 0;
    set_entry(p, 1, ctrl_word(1, 3, 0, 0), {16'd5, 16'd5}, 32'd10);
    set_entry(p, 7, ctrl_word(1, 4, 0, 0), {16'd0, 16'd11}, 32'd10);
    set_entry(p, 9, ctrl_word(0, 5, 0, 0), {16'd7, 16'd0}, 32'd6);
    commit_and_check(p, 1);
    clear_shadow(p, 16);

    $display("admit: rule CLASS, before RATE on a later entry");
    set_entry(p, 3, ctrl_word(0, 3, 0, 0), {16'd5, 16'd5}, 32'd10);
    set_entry(p, 4, ctrl_word(1, 3, 0, 0), {16'd50, 16'd5}, 32'd10);
    commit_and_check(p, 2);
    clear_shadow(p, 16);

    $display("admit: rule SPREAD");
    p = 1;
    set_entry(p, 2, ctrl_word(0, 3, 1, 1), {16'd0, 16'd2}, 32'd10);
    set_entry(p, 12, ctrl_word(0, 4, 1, 3), {16'd0, 16'd7}, 32'd10);
    commit_and_check(p, 3);
    clear_shadow(p, 16);

    $display("admit: rule PROFILE");
    set_entry(p, 2, ctrl_word(2, 9, 1, 0), {16'd0, 16'd2}, 32'd10);
    set_entry(p, 5, ctrl_word(3, 9, 1, 0), {16'd0, 16'd0}, 32'd10);
    set_entry(p, 11, ctrl_word(3, 9, 2, 0), {16'd0, 16'd0}, 32'd10);
    set_entry(p, 13, ctrl_word(3, 9, 3, 0), {16'd0, 16'd20}, 32'd10);
    commit_and_check(p, 4);
    clear_shadow(p, 16);

    if (NONU < 256) begin
      $display("admit: rule ONU");
      set_entry(p, 6, ctrl_word(3, NONU, 0, 0), 32'd0, 32'd10);
      commit_and_check(p, 5);
      clear_shadow(p, 16);
    end else begin
      $display("admit: rule ONU needs a build with fewer than 256 ONUs, skipped here");
    end

    $display("admit: rule CAPACITY");
    p = 2;
    wr(reg_addr(p, 0), 1000);
    set_entry(p, 0, ctrl_word(1, 1, 0, 0), {16'd300, 16'd600}, 32'd600);
    set_entry(p, 1, ctrl_word(1, 2, 0, 0), {16'd0, 16'd80}, 32'd600);
    commit_and_check(p, 0);
    tb_check(m_total[p] == 1000, $sformatf("capacity at the limit, total %0d", m_total[p]));
    set_entry(p, 2, ctrl_word(1, 2, 0, 0), {16'd0, 16'd1}, 32'd600);
    commit_and_check(p, 6);
    wr(tab_addr(0, p, 2, 0), 32'd0);
    set_entry(p, 2, ctrl_word(0, 3, 0, 1), {16'd0, 16'd2}, 32'd600);
    commit_and_check(p, 6);
    // two words, two anchors and the burst of ONU 3 at overhead 10, two reserves of 34 + 1
    wr(reg_addr(p, 0), 1102);
    commit_and_check(p, 0);
    tb_check(m_total[p] == 1102, $sformatf("total with two clusters %0d", m_total[p]));
    check_clusters(p);
    clear_shadow(p, 16);

    $display("admit: burst reserve of assured-only and sharing-only ONUs");
    // 120 assured words, ONU 4 at overhead 29 and ONU 5 at overhead 34
    wr(reg_addr(p, 0), 183);
    set_entry(p, 0, ctrl_word(1, 4, 1, 0), {16'd100, 16'd0}, 32'd100);
    set_entry(p, 1, ctrl_word(3, 5, 3, 0), 32'd0, 32'd50);
    set_entry(p, 2, ctrl_word(2, 4, 1, 0), {16'd20, 16'd0}, 32'd30);
    commit_and_check(p, 0);
    tb_check(m_total[p] == 183, $sformatf("total with served ONUs %0d", m_total[p]));
    wr(reg_addr(p, 0), 182);
    commit_and_check(p, 6);
    wr(tab_addr(0, p, 1, 0), 32'd0);
    commit_and_check(p, 0);
    tb_check(m_total[p] == 149, $sformatf("total without the sharing-only ONU %0d", m_total[p]));
    clear_shadow(p, 16);
    wr(reg_addr(p, 0), 38880);

    $display("admit: rule OVERHEAD");
    p = 1;
    wr(reg_addr(p, 4), 32'd0);
    set_entry(p, 1, ctrl_word(1, 6, 2, 0) & 32'hFFFF_FFFE, {16'd5, 16'd0}, 32'd10);
    set_entry(p, 3, ctrl_word(3, 7, 0, 0), 32'd0, 32'd10);
    set_entry(p, 6, ctrl_word(3, 8, 2, 0), 32'd0, 32'd10);
    set_entry(p, 9, ctrl_word(1, 9, 2, 0), {16'd50, 16'd0}, 32'd10);
    commit_and_check(p, 10);
    tb_check(m_index[p] == 6, $sformatf("zero-overhead entry index %0d", m_index[p]));
    set_entry(p, 2, ctrl_word(0, 9, 2, 1), {16'd0, 16'd8}, 32'd10);
    commit_and_check(p, 10);
    tb_check(m_index[p] == 2, $sformatf("zero-overhead spread entry index %0d", m_index[p]));
    set_entry(p, 2, ctrl_word(1, 10, 2, 0), {16'd50, 16'd0}, 32'd10);
    commit_and_check(p, 1);
    tb_check(m_index[p] == 2, "a lower rule of the same entry comes first");
    if (NONU < 256) begin
      set_entry(p, 2, ctrl_word(3, NONU, 2, 0), 32'd0, 32'd10);
      commit_and_check(p, 5);
    end
    clear_shadow(p, 16);
    wr(reg_addr(p, 4), 32'h0000_0302);
    set_entry(p, 6, ctrl_word(3, 8, 2, 0), 32'd0, 32'd10);
    commit_and_check(p, 0);
    clear_shadow(p, 16);

    $display("admit: rule EIGHTH");
    p = 3;
    // two anchors of 4,855 words at overhead 5
    set_entry(p, 0, ctrl_word(0, 1, 2, 1), {16'd0, 16'd9710}, 32'd9710);
    commit_and_check(p, 0);
    check_clusters(p);
    tb_check(m_clus[p][0] == 4860 && m_clus[p][4] == 4860, "clusters at the eighth limit");
    wr(tab_addr(0, p, 0, 1), {16'd0, 16'd9711});
    wr(tab_addr(0, p, 0, 2), 32'd9711);
    commit_and_check(p, 7);
    wr(tab_addr(0, p, 0, 1), {16'd0, 16'd9709});
    set_entry(p, 5, ctrl_word(0, 2, 2, 3), {16'd0, 16'd8}, 32'd10);
    commit_and_check(p, 7);
    clear_shadow(p, 16);

    $display("admit: rules GRANTS and BURSTS");
    p = 0;
    fill_spread(p, 40, 3);
    commit_and_check(p, 9);
    if (NALLOC < 512) begin
      // 61 spread-8 allocations, 16 served ONUs and 8 clusters are exactly 512 descriptors
      fill_spread(p, 60, 3);
      commit_and_check(p, 9);
      set_entry(p, 60, ctrl_word(0, 12, 2, 3), {16'd0, 16'd8}, 32'd8);
      commit_and_check(p, 9);
      // the first assured allocation of an ONU uses the ONU's own descriptor, a second one adds one
      set_entry(p, 61, ctrl_word(1, 15, 2, 0), {16'd1, 16'd0}, 32'd1);
      commit_and_check(p, 9);
      set_entry(p, 62, ctrl_word(1, 15, 2, 0), {16'd1, 16'd0}, 32'd1);
      commit_and_check(p, 8);
    end else begin
      clear_shadow(p, NALLOC);
      // 512 descriptors fill the map
      fill_regular(p, 512, 200);
      commit_and_check(p, 0);
      tb_check(m_room_grants[p] == 0 && m_room_bursts[p] == 56, $sformatf(
               "room of a full map %0d %0d", m_room_grants[p], m_room_bursts[p]));
      fill_regular(p, 513, 200);
      commit_and_check(p, 8);
      fill_regular(p, 508, 200);
      set_entry(p, 1000, ctrl_word(0, 201, 2, 1), {16'd0, 16'd2}, 32'd2);
      commit_and_check(p, 8);
      fill_regular(p, 511, 200);
      // a fourth counted allocation of ONU 3, then an assured-only ONU
      set_entry(p, 1000, ctrl_word(1, 3, 2, 0), {16'd1, 16'd0}, 32'd1);
      commit_and_check(p, 0);
      set_entry(p, 1001, ctrl_word(1, 205, 2, 0), {16'd1, 16'd0}, 32'd1);
      commit_and_check(p, 8);
    end
    clear_shadow(p, NALLOC);
    if (NONU >= 256) begin
      // every ONU served: 27 spread-8 allocations, 32 assured-only ONUs and 197 sharing-only
      // ONUs take 216 + 32 bursts and 8 clusters, which is 256
      fill_spread(p, 27, 3);
      for (int i = 27; i < 59; i++) set_entry(p, i, ctrl_word(1, i, 2, 0), {16'd1, 16'd0}, 32'd1);
      for (int i = 59; i < 256; i++) set_entry(p, i, ctrl_word(3, i, 2, 0), 32'd0, 32'd10);
      commit_and_check(p, 0);
      set_entry(p, 256, ctrl_word(1, 255, 2, 0), {16'd1, 16'd0}, 32'd1);
      commit_and_check(p, 9);
      clear_shadow(p, NALLOC);
      $display("admit: 256 ONUs with assured words leave no burst room");
      for (int i = 0; i < 256; i++) set_entry(p, i, ctrl_word(1, i, 2, 0), {16'd1, 16'd0}, 32'd1);
      commit_and_check(p, 0);
      tb_check(m_room_grants[p] == 256 && m_room_bursts[p] == 0, $sformatf(
               "room with 256 assured ONUs %0d %0d", m_room_grants[p], m_room_bursts[p]));
    end else begin
      // 31 spread-8 allocations and 8 clusters are exactly 256 bursts; served ONUs take no burst
      fill_spread(p, 31, 3);
      commit_and_check(p, 0);
      fill_spread(p, 32, 3);
      commit_and_check(p, 9);
    end
    clear_shadow(p, NALLOC);

    $display("admit: first failing entry");
    p = 1;
    set_entry(p, 5, ctrl_word(1, 3, 0, 0), {16'd0, 16'd11}, 32'd10);
    set_entry(p, 3, ctrl_word(1, 4, 0, 0), {16'd0, 16'd1}, 32'd10);
    set_entry(p, 4, ctrl_word(1, 4, 1, 0), {16'd0, 16'd1}, 32'd10);
    commit_and_check(p, 4);
    tb_check(m_index[p] == 4, "first failing entry index");
    clear_shadow(p, 16);
    for (int q = 0; q < NPORT; q++) compare_tables(q, 20);
  endtask

  // read the job row of a port and bank as a job start does
  task automatic read_job_row(input int p, input bit b, output reg [LR_JC_W-1:0] row);
    @(negedge clk);
    job_start = 1'b1;
    job_port = LR_PORT_W'(p);
    job_bank = b;
    @(negedge clk);
    job_start = 1'b0;
    row = csr_job_cfg;
  endtask

  // register word of the active or the shadow bank in the model
  function automatic reg [31:0] model_reg(input int p, input bit shadow, input int w);
    return shadow ? m_sreg[p][w] : m_areg[p][w];
  endfunction

  // job row and replay fields of one bank, expected from its register values
  function automatic reg [LR_JC_W-1:0] job_row_of(input int p, input bit shadow);
    reg [LR_JC_W-1:0] row;
    reg [31:0] prof;
    row = '0;
    row[LR_JC_CAP_LSB+:16] = model_reg(p, shadow, 0) & 32'hFFFF;
    row[LR_JC_DBA_LSB+:4] = model_reg(p, shadow, 1) & 32'hF;
    for (int i = 0; i < 4; i++) begin
      prof = model_reg(p, shadow, 2 + i);
      row[LR_JC_OH_LSB+i*8+:8] = prof[7:0] + prof[15:8] + prof[23:16];
    end
    for (int e = 0; e < 8; e++) begin
      row[LR_JC_CLUSTER_LSB+e*LR_JC_CLUSTER_W+:LR_JC_CLUSTER_W] =
          shadow ? '0 : m_clus[p][e][LR_JC_CLUSTER_W-1:0];
    end
    return row;
  endfunction

  function automatic reg [LR_RPC_W-1:0] replay_fields_of(input int p, input bit shadow);
    reg [LR_RPC_W-1:0] fields;
    reg [31:0] prof;
    reg [31:0] high;
    fields = '0;
    for (int i = 0; i < 4; i++) begin
      prof = model_reg(p, shadow, 2 + i);
      fields[i*LR_RPC_PROF_W+LR_RPC_LEAD_LSB+:8] = prof[15:8] + prof[23:16];
      fields[i*LR_RPC_PROF_W+LR_RPC_OH_LSB+:8] = prof[7:0] + prof[15:8] + prof[23:16];
    end
    high = model_reg(p, shadow, 11);
    fields[LR_RPC_TMHIGH_LSB+:8] = high[7:0];
    return fields;
  endfunction

  // Check the fields that the units see against the register model: the
  // job row of the active bank, the active fields of the shared pipelines
  // and the replay fields of both banks. The shadow job row is checked only
  // where its clusters are known to be clear.
  task automatic check_unit_fields(input int p);
    reg [LR_JC_W-1:0] row;
    reg [LR_JC_W-1:0] expect_row;
    int a;
    a = m_bank[p];
    read_job_row(p, a, row);
    expect_row = job_row_of(p, 0);
    tb_check(row == expect_row, $sformatf("port %0d active job row %h, expected %h", p, row, expect_row));
    read_job_row(p, !a, row);
    expect_row = job_row_of(p, 1);
    tb_check(row[0+:LR_JC_CLUSTER_LSB] == expect_row[0+:LR_JC_CLUSTER_LSB],
             $sformatf("port %0d shadow job row %h, expected %h", p, row, expect_row));
    tb_check(csr_rpt_cfg[p*LR_RPTC_W+:LR_RPTC_W] == {m_areg[p][7][7:0], m_areg[p][6][15:0]},
             $sformatf("port %0d aging and holdover %h", p, csr_rpt_cfg[p*LR_RPTC_W+:LR_RPTC_W]));
    tb_check(csr_mon_alarm[p*8+:8] == m_areg[p][8][7:0], $sformatf("port %0d alarm", p));
    tb_check(csr_evq_en[p*16+:16] == m_areg[p][9][15:0], $sformatf("port %0d event enables", p));
    tb_check(csr_tme_probe[p*LR_TMP_W+:LR_TMP_W] == m_areg[p][10][19:0], $sformatf("port %0d probe", p));
    tb_check(csr_rp_cfg[(p*2+a)*LR_RPC_W+:LR_RPC_W] == replay_fields_of(p, 0),
             $sformatf("port %0d active replay fields", p));
    tb_check(csr_rp_cfg[(p*2+1-a)*LR_RPC_W+:LR_RPC_W] == replay_fields_of(p, 1),
             $sformatf("port %0d shadow replay fields", p));
  endtask

  task automatic check_clusters(input int p);
    for (int w = 0; w < 4; w++) rd_check(reg_addr(p, W_CLUSTER + w));
    check_unit_fields(p);
  endtask

  // n spread allocations, one word per anchor
  task automatic fill_spread(input int p, input int n, input int code);
    for (int i = 0; i < n; i++) begin
      if (m_tab[p][!m_bank[p]][i][0] != ctrl_word(0, i % NONU, 2, code)) begin
        set_entry(p, i, ctrl_word(0, i % NONU, 2, code), {16'd0, 16'(1 << code)}, 32'(1 << code));
      end
    end
  endtask

  // n regular fixed allocations over a number of ONUs
  task automatic fill_regular(input int p, input int n, input int onus);
    for (int i = 0; i < NALLOC; i++) begin
      if (i < n) begin
        if (m_tab[p][!m_bank[p]][i][0] != ctrl_word(0, i % onus, 2, 0)) begin
          set_entry(p, i, ctrl_word(0, i % onus, 2, 0), {16'd0, 16'd1}, 32'd1);
        end
      end else if (m_tab[p][!m_bank[p]][i][0] != 0) begin
        wr(tab_addr(0, p, i, 0), 32'd0);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // test: descriptor and burst limits of a reduced build

  // room of port p as lr_csr presents it to lr_qwn
  task automatic check_room(input int p, input int grants, input int bursts, input string what);
    int room_grants;
    int room_bursts;
    room_grants = int'(csr_room_grants[p*LR_GCNT_W+:LR_GCNT_W]);
    room_bursts = int'(csr_room_bursts[p*LR_GCNT_W+:LR_GCNT_W]);
    $display("limits: port %0d room %0d descriptors %0d bursts, %s", p, room_grants,
             room_bursts, what);
    tb_check(room_grants == grants && room_bursts == bursts,
             $sformatf("port %0d room %0d %0d %s, expected %0d %0d", p, room_grants, room_bursts,
                       what, grants, bursts));
  endtask

  // The cases count descriptors (G), bursts (B) and clusters (C) as the
  // admission rules do, for NGRANT 64 and NBURST 32.
  task automatic test_limits;
    int p;
    if (NGRANT != 64 || NBURST != 32 || NONU != 16 || NALLOC != 64) begin
      tb_error($sformatf("limits: needs the reduced build, not NALLOC %0d NONU %0d NGRANT %0d NBURST %0d",
                         NALLOC, NONU, NGRANT, NBURST));
      return;
    end
    for (int q = 0; q < NPORT; q++) begin
      fs_period[q] = 150 + q * 70;
      fs_auto[q]   = 1;
    end
    // profile 2 has an overhead of 5
    for (int q = 0; q < NPORT; q++) begin
      wr(reg_addr(q, 0), 38880);
      wr(reg_addr(q, 4), 32'h0000_0302);
    end

    $display("limits: room after reset");
    for (int q = 0; q < NPORT; q++) check_room(q, 64, 32, "after reset");

    $display("limits: rule GRANTS");
    p = 0;
    // 9 spread-8 allocations on 9 ONUs: G + C = 81 + 8 = 89
    fill_spread(p, 9, 3);
    commit_and_check(p, 8);
    clear_shadow(p, NALLOC);
    // 2 spread-8 allocations and 38 fixed allocations of ONU 2: G + C = 56 + 8 = 64, B + C = 17 + 8
    fill_spread(p, 2, 3);
    for (int i = 2; i < 40; i++) set_entry(p, i, ctrl_word(0, 2, 2, 0), {16'd0, 16'd1}, 32'd1);
    commit_and_check(p, 0);
    check_room(p, 0, 7, "at the descriptor limit");
    set_entry(p, 40, ctrl_word(0, 2, 2, 0), {16'd0, 16'd1}, 32'd1);
    commit_and_check(p, 8);
    clear_shadow(p, NALLOC);

    $display("limits: rule BURSTS");
    p = 1;
    // 4 spread-8 allocations: B + C = 32 + 8 = 40, G + C = 36 + 8 = 44
    fill_spread(p, 4, 3);
    commit_and_check(p, 9);
    // 3 spread-8 allocations: B + C = 24 + 8 = 32
    clear_shadow(p, NALLOC);
    fill_spread(p, 3, 3);
    commit_and_check(p, 0);
    check_room(p, 29, 0, "at the burst limit");
    // 2 spread-8 allocations and 8 assured ONUs: B + C = 24 + 8 = 32, then one ONU more
    clear_shadow(p, NALLOC);
    fill_spread(p, 2, 3);
    for (int i = 2; i < 10; i++) set_entry(p, i, ctrl_word(1, i, 2, 0), {16'd1, 16'd0}, 32'd1);
    commit_and_check(p, 0);
    check_room(p, 30, 0, "with regular bursts at the burst limit");
    set_entry(p, 10, ctrl_word(1, 10, 2, 0), {16'd1, 16'd0}, 32'd1);
    commit_and_check(p, 9);
    clear_shadow(p, NALLOC);

    $display("limits: room of 15 assured ONUs and a spread-8 allocation");
    p = 2;
    // G = 15 + 1 + 8 and B = 15 + 8, with C = 8
    for (int i = 0; i < 15; i++) set_entry(p, i, ctrl_word(1, i, 2, 0), {16'd1, 16'd0}, 32'd1);
    set_entry(p, 15, ctrl_word(0, 15, 2, 3), {16'd0, 16'd8}, 32'd8);
    commit_and_check(p, 0);
    check_room(p, 32, 1, "one burst left");
    check_room(3, 64, 32, "no commit");
    clear_shadow(p, NALLOC);
    for (int q = 0; q < NPORT; q++) compare_tables(q, 20);
  endtask

  // ---------------------------------------------------------------------
  // test: flip timing, pending writes and the copy

  task automatic test_flip;
    int p;
    reg [31:0] data;
    bit e;
    int flips;
    int waits;
    int fbj_start;
    int boundary_start;
    p = 2;
    fbj_start = m_fbj[p];
    boundary_start = commit_at_boundary;
    for (int q = 0; q < NPORT; q++) fs_auto[q] = 0;
    @(negedge clk);
    fs = '0;
    wr(reg_addr(p, 0), 38880);
    wr(reg_addr(p, 1), 3);
    set_profiles(p);
    set_entry(p, 4, ctrl_word(1, 7, 1, 0), {16'd40, 16'd10}, 32'd100);
    set_entry(p, 9, ctrl_word(0, 8, 1, 2), {16'd0, 16'd21}, 32'd100);

    $display("flip: commit completing in the cycle of a boundary");
    // FS is raised so that it is high in the access cycle of the commit write
    fork
      begin
        repeat (2) @(posedge clk);
        fire_fs(p);
      end
      wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "commit at a boundary");
    join
    tb_check(m_pend[p], "commit at a boundary is pending");
    tb_check(commit_at_boundary == boundary_start + 1,
             "commit write did not meet a boundary frame start");

    $display("flip: writes while the commit is pending");
    wr_expect(reg_addr(p, 0), 100, 1, "shadow register write while pending");
    wr_expect(tab_addr(0, p, 4, 1), 32'd1, 1, "shadow table write while pending");
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 1, "second commit while pending");
    wr_expect(reg_addr(p, W_ONU_EN + 1), 32'h0000_00F0, 0, "ONU enable while pending");
    rd_check(reg_addr(p, W_QWN_FIRST));
    access (1, reg_addr(p, W_EVQ_FIRST + 2), 32'd77, 4'hF, data, e);
    rd_check(tab_addr(0, p, 4, 1));
    rd_check(tab_addr(1, p, 9, 0));
    rd_check(reg_addr(p, 1));
    wr_expect(reg_addr(p ^ 1, 0), 38000, 0, "other port while pending");

    $display("flip: fallback plan that did not finish, then a plan ending with a boundary");
    fail_builds[p]  = 1;
    build_delay_max = 1;
    wait (m_fbj[p] == fbj_start + 2);
    flips = m_flips[p];
    wait (m_armed[p]);
    repeat (5) @(posedge clk);
    tb_check(m_flips[p] == flips, "flip before a boundary");
    fire_fs(p);
    repeat (3) @(posedge clk);
    tb_check(m_flips[p] == flips + 1, "no flip at the first boundary after the plan");
    tb_check(fail_builds[p] == 0, "the plan that did not finish was not requested again");
    wait_idle(p);
    check_result(p);
    tb_check(m_len[p] == 3, "DBA cycle length after the flip");

    $display("flip: plan end in the cycle of a boundary FS");
    wr(tab_addr(0, p, 4, 1), {16'd11, 16'd41});
    for (int k = 0; k < 2; k++) fire_fs(p);
    manual_build[p] = 1;
    flips = m_flips[p];
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "second commit");
    wait (m_fbj[p] == fbj_start + 3);
    force_build_at_boundary(p);
    repeat (4) @(posedge clk);
    tb_check(m_flips[p] == flips, "flip at the boundary of the plan end");
    for (int k = 0; k < 3; k++) begin
      repeat (5) @(posedge clk);
      fire_fs(p);
    end
    repeat (3) @(posedge clk);
    tb_check(m_flips[p] == flips + 1, "flip at the next boundary");
    wait_idle(p);
    manual_build[p] = 0;
    build_delay_max = 60;

    $display("flip: accesses during the copy");
    flip_use_max = 0;
    wr(tab_addr(0, p, 4, 1), {16'd12, 16'd42});
    wr(tab_addr(0, p, 9, 0), ctrl_word(0, 8, 1, 3));
    wr(tab_addr(0, p, 9, 1), {16'd0, 16'd64});
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "third commit");
    wait (m_armed[p]);
    // hold the old bank so that the copy waits
    flip_use[p*2+m_bank[p]] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      repeat (3) @(posedge clk);
      fire_fs(p);
    end
    repeat (2) @(posedge clk);
    tb_check(m_copy[p], "flipped and waiting for the copy");
    wr_expect(tab_addr(0, p, 4, 1), 32'd5, 1, "shadow write before the copy");
    wr_expect(reg_addr(p, 0), 32'd5, 1, "shadow register write before the copy");
    rd_check(reg_addr(p, 1));
    rd_check(tab_addr(1, p, 4, 1));
    fork
      begin
        u_apb.xfer(0, tab_addr(0, p, 4, 1), 32'd0, 4'h0, data, e);
        waits = u_apb.last_waits;
      end
      begin
        repeat (100) @(posedge clk);
        @(negedge clk);
        flip_use[p*2+!m_bank[p]] = 1'b0;
      end
    join
    tb_check(data == {16'd12, 16'd42} && waits > 100, $sformatf(
             "shadow read during the copy %h after %0d waits", data, waits));
    wait_idle(p);

    test_copy_write(p);

    $display("flip: copy waits for the replay of the old bank");
    replay_busy_max = 0;
    wr(tab_addr(0, p, 4, 1), {16'd15, 16'd45});
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "commit before the replay");
    wait (m_armed[p]);
    // mark maps of both banks busy, only the old bank may hold the copy
    map_bank_busy[p*2+m_bank[p]]  = 1'b1;
    map_bank_busy[p*2+!m_bank[p]] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      repeat (3) @(posedge clk);
      fire_fs(p);
    end
    repeat (2) @(posedge clk);
    tb_check(m_copy[p], "flipped and waiting for the replay");
    repeat (300) @(posedge clk);
    tb_check(m_copy[p] && !cfg_req[p*NREQ+LR_CFG_REQ_COPY], "copy held by the replay of the old bank");
    @(negedge clk);
    map_bank_busy[p*2+!m_bank[p]] = 1'b0;
    wait_idle(p);
    tb_check(map_bank_busy[p*2+m_bank[p]], "copy done while a map of the new bank replays");
    map_bank_busy[p*2+m_bank[p]] = 1'b0;
    compare_tables(p, 10);

    $display("flip: active reads and pass 1 reads racing the copy");
    u_arb.grant_percent = 20;
    wr(tab_addr(0, p, 4, 1), {16'd14, 16'd44});
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "commit before the race");
    wait (m_armed[p]);
    for (int k = 0; k < 3; k++) begin
      repeat (3) @(posedge clk);
      fire_fs(p);
    end
    tb_check(m_copy[p], "copy phase for the race");
    fork
      begin
        for (int k = 0; k < 30; k++) begin
          int index;
          index = draw(S_MAIN) % 16;
          rd_check(tab_addr(1, p, index, draw(S_MAIN) % 3));
        end
        tb_check(m_copy[p], "active reads ended after the copy");
        rd_check(tab_addr(0, p, 4, 1));
      end
      begin
        repeat (7) @(posedge clk);
        p1_pass(p, 0, 64, 0, S_RACE);
      end
    join
    u_arb.grant_percent = 50;
    wait_idle(p);
    compare_tables(p, 30);

    $display("flip: shadow read granted between the flip and the copy");
    wr(tab_addr(0, p, 4, 1), {16'd13, 16'd43});
    wr_expect(reg_addr(p, W_COMMIT), 32'd1, 0, "fourth commit");
    wait (m_armed[p]);
    repeat (2) @(posedge clk);
    @(negedge clk);
    block[p] = 1'b1;
    fork
      begin
        u_apb.xfer(0, tab_addr(0, p, 4, 1), 32'd0, 4'h0, data, e);
      end
      begin
        repeat (10) @(posedge clk);
        fire_fs(p);
        repeat (3) @(posedge clk);
        fire_fs(p);
        repeat (3) @(posedge clk);
        fire_fs(p);
        repeat (3) @(posedge clk);
        @(negedge clk);
        block[p] = 1'b0;
      end
    join
    tb_check(data == {16'd13, 16'd43}, $sformatf("shadow read across the flip %h", data));
    wait_idle(p);
    compare_tables(p, 10);
    flip_use_max = 200;
    replay_busy_max = 300;
  endtask

  // hold the plan end back until it can meet a boundary FS
  task automatic force_build_at_boundary(input int p);
    while (m_fidx[p] + 1 < m_len[p]) begin
      repeat (5) @(posedge clk);
      fire_fs(p);
    end
    repeat (3) @(posedge clk);
    fork
      fire_fs(p);
      bpl_fire(p, 1);
    join
  endtask

  // ---------------------------------------------------------------------
  // test: random traffic

  task automatic random_entry(input int p, input int i);
    int cls, onu, prof, spread, fixed, assured, maxr;
    onu = draw(S_MAIN) % NONU;
    prof = onu % 4;
    cls = draw(S_MAIN) % 4;
    spread = 0;
    if (draw(S_MAIN) % 40 == 0) spread = draw(S_MAIN) % 3 + 1;
    fixed = 0;
    if (draw(S_MAIN) % 3 == 0) fixed = draw(S_MAIN) % 6;
    if (spread != 0) fixed = (1 << spread) + draw(S_MAIN) % 20;
    assured = 0;
    if (cls != 0) assured = draw(S_MAIN) % 6;
    maxr = fixed + assured + draw(S_MAIN) % 10;
    if ((draw(S_MAIN) % 300) == 0) maxr = 0;
    wr(tab_addr(0, p, i, draw(S_MAIN) % 3), 32'd0);
    set_entry(p, i, ctrl_word(cls, onu, prof, spread
              ) & ((draw(S_MAIN) % 10 == 0) ? 32'hFFFF_FFFE : 32'hFFFF_FFFF), {16'(assured), 16'(fixed)
              }, 32'(maxr));
  endtask

  task automatic random_op;
    int kind, p;
    reg [31:0] data;
    bit e;
    kind = draw(S_MAIN) % 100;
    p = draw(S_MAIN) % NPORT;
    if (kind < 35) begin
      random_entry(p, draw(S_MAIN) % NALLOC);
    end else if (kind < 60) begin
      int index;
      bit bank;
      bank = 1'(draw(S_MAIN) % 2);
      index = draw(S_MAIN) % NALLOC;
      rd_check(tab_addr(bank, p, index, draw(S_MAIN) % 4));
    end else if (kind < 70) begin
      int w;
      reg [31:0] value;
      w = draw(S_MAIN) % 48;
      if (w == W_COMMIT) w = 0;
      if (w == 1) begin
        access (1, reg_addr(p, w), draw(S_MAIN) % 10, 4'hF, data, e);
      end else begin
        value = draw(S_MAIN);
        if (w == 0) value = 38000 + value % 1000;
        access (1, reg_addr(p, w), value, 4'(draw(S_MAIN)), data, e);
      end
    end else if (kind < 80) begin
      rd_check(reg_addr(p, draw(S_MAIN) % 48));
    end else if (kind < 82) begin
      int index, word;
      bit write;
      reg [31:0] value;
      write = 1'(draw(S_MAIN) % 2);
      index = draw(S_MAIN) % NALLOC;
      word = draw(S_MAIN) % 4;
      value = draw(S_MAIN);
      access (write, cnt_addr(p, index, word), value, 4'(draw(S_MAIN)), data, e);
    end else if (kind < 84) begin
      if (!m_unsure[p]) access (1, reg_addr(p, W_COMMIT), 32'd1, 4'hF, data, e);
    end else if (kind < 90) begin
      if (!p1_busy && !reader_request) begin
        reader_port = p;
        reader_count = draw(S_MAIN) % 200 + 1;
        reader_sequential = 1'(draw(S_MAIN) % 2);
        reader_request = 1;
      end
    end else begin
      repeat (draw(S_MAIN) % 50) @(posedge clk);
    end
  endtask

  task automatic test_random(input int ops);
    reg [LR_JC_W-1:0] row;
    $display("random: %0d operations with frame starts on every port", ops);
    for (int p = 0; p < NPORT; p++) begin
      wr(reg_addr(p, 0), 38880);
      for (int k = 0; k < 4; k++) begin
        int low;
        low = draw(S_MAIN) % 60;
        wr(reg_addr(p, 2 + k), 32'(low) | (32'(draw(S_MAIN) % 60) << 8));
      end
      fs_period[p] = 300 + draw(S_MAIN) % 1500;
      fs_count[p]  = draw(S_MAIN) % fs_period[p];
      fs_auto[p]   = 1;
    end
    for (int n = 0; n < ops; n++) begin
      if (n % 500 == 0) begin
        u_arb.grant_percent = 10 + draw(S_MAIN) % 90;
        $display("random: %0d operations done, grant rate %0d%%", n, u_arb.grant_percent);
      end
      random_op();
    end
    $display("random: draining commits");
    for (int p = 0; p < NPORT; p++) begin
      while (m_pend[p] || m_unsure[p]) @(posedge clk);
    end
    wait (!p1_busy && !reader_request);
    repeat (20) @(posedge clk);
    for (int p = 0; p < NPORT; p++) begin
      check_result(p);
      compare_tables(p, 40);
      for (int w = 0; w < 12; w++) rd_check(reg_addr(p, w));
      check_unit_fields(p);
      read_job_row(p, m_bank[p], row);
      tb_check(row[LR_JC_DBA_LSB+:4] == m_len[p], "active DBA cycle");
    end
  endtask

  // random profiles with overheads of 1 to 119 words
  task automatic set_profiles(input int p);
    for (int k = 0; k < 4; k++) begin
      int low;
      low = draw(S_MAIN) % 60 + 1;
      wr(reg_addr(p, 2 + k), 32'(low) | (32'(draw(S_MAIN) % 60) << 8));
    end
  endtask

  task automatic test_reset_traffic;
    reg [31:0] data;
    bit e;
    $display("reset: in mid-traffic, with a register access in the first cycle after it");
    for (int p = 0; p < NPORT; p++) begin
      wr(reg_addr(p, 0), 38880);
      set_profiles(p);
      fs_period[p] = 200 + draw(S_MAIN) % 300;
      fs_auto[p]   = 1;
    end
    for (int n = 0; n < 150; n++) random_op();
    wr(reg_addr(1, W_COMMIT), 32'd1);
    repeat (30) @(posedge clk);
    wait (!p1_busy && !reader_request);
    for (int p = 0; p < NPORT; p++) fs_auto[p] = 0;
    fs = '0;
    do_reset(EARLY_REG);
    u_apb.xfer(0, LR_REG_ID, 32'd0, 4'h0, data, e);
    tb_check(data == LR_ID_VALUE && u_apb.last_waits == REG_READ_WAITS,
             "ID read in the first cycle after reset");
    wait (csr_init_done);
    repeat (2) @(posedge clk);
    for (int p = 0; p < NPORT; p++) begin
      check_result(p);
      compare_tables(p, 10);
    end
    do_reset(EARLY_TABLE);
    u_apb.xfer(0, tab_addr(0, 1, 5, 1), 32'd0, 4'h0, data, e);
    tb_check(data == 0 && !e, "table read in the first cycle after reset");
    for (int p = 0; p < NPORT; p++) set_profiles(p);
    for (int n = 0; n < 300; n++) random_op();
  endtask

  // ---------------------------------------------------------------------

  string test_name;
  int ops;

  initial begin
    model_reset();
    for (int p = 0; p < NPORT; p++) begin
      m_flips[p] = 0;
      m_events[p] = 0;
      m_rejects[p] = 0;
      m_fbj[p] = 0;
      fail_builds[p] = 0;
      fs_auto[p] = 0;
      fs_period[p] = 1000;
      fs_count[p] = 0;
    end
    for (int k = 0; k < 4; k++) p1_valid[k] = 0;
    for (int p = 0; p < NPORT; p++) begin
      manual_build[p]   = 0;
      m_pend_changes[p] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    $display("lr_csr_tb: test %s, seed %0d, %0d allocations, %0d ONUs, %0d descriptors, %0d bursts",
             test_name, stream_seed(), NALLOC, NONU, NGRANT, NBURST);
    do_reset(EARLY_NONE);
    wait (csr_init_done);
    @(posedge clk);
    if (test_name == "regs" || test_name == "all") test_regs();
    if (test_name == "admit" || test_name == "all") begin
      do_reset(EARLY_NONE);
      wait (csr_init_done);
      test_admit();
    end
    if (test_name == "flip" || test_name == "all") begin
      do_reset(EARLY_NONE);
      wait (csr_init_done);
      test_flip();
    end
    if (test_name == "limits") begin
      test_limits();
    end
    if (test_name == "waits") begin
      test_read_waits();
    end
    if (test_name == "copywrite") begin
      for (int q = 0; q < NPORT; q++) fs_auto[q] = 0;
      @(negedge clk);
      fs = '0;
      test_copy_write(0);
      test_copy_write(NPORT - 1);
    end
    if (test_name == "random" || test_name == "all") begin
      do_reset(EARLY_NONE);
      wait (csr_init_done);
      test_random(ops);
      test_reset_traffic();
    end
    repeat (8) @(posedge clk);
    $display("lr_csr_tb: %0d pass 1 reads compared", p1_checks);
    for (int p = 0; p < NPORT; p++) begin
      $display("lr_csr_tb: port %0d flips %0d rejects %0d fallback requests %0d", p, m_flips[p],
               m_rejects[p], m_fbj[p]);
    end
    repeat (8) @(posedge clk);
    tb_check(u_apb.timeouts == 0, "APB transfers timed out");
    tb_check(u_ur.errors == 0, "unit bus responder found faults");
    $display("lr_csr_tb: %0d unit bus accesses, %0d with PSLVERR", ur_forwarded, ur_errors);
    tb_finish();
  end

  // stop a hung test
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    tb_error("cycle watchdog expired");
    tb_finish();
  end

endmodule
