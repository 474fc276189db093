// Linarite-DBA top level
module lr_top #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    frame_start,
    cutoff,
    status_valid,
    status_ready,
    status_data,
    grant_valid,
    grant_ready,
    grant_data,
    timeline_valid,
    timeline_ready,
    timeline_data,
    irq
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LR_PADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // per-port strobes
  input wire [NPORT-1:0] frame_start;
  input wire [NPORT-1:0] cutoff;

  // per-port status streams
  input wire [NPORT-1:0] status_valid;
  output wire [NPORT-1:0] status_ready;
  input wire [NPORT*LR_ST_W-1:0] status_data;

  // per-port grant descriptor streams
  output wire [NPORT-1:0] grant_valid;
  input wire [NPORT-1:0] grant_ready;
  output wire [NPORT*LR_GD_W-1:0] grant_data;

  // per-port timeline streams
  output wire [NPORT-1:0] timeline_valid;
  input wire [NPORT-1:0] timeline_ready;
  output wire [NPORT*LR_TL_W-1:0] timeline_data;

  // per-port interrupts
  output wire [NPORT-1:0] irq;

  // reset and strobes
  wire rst_sync_n;
  reg [NPORT-1:0] fs_q;
  reg [NPORT-1:0] co_q;

  // initialization
  wire init_done;
  wire csr_init_done;
  wire rpt_init_done;
  wire asg_init_done;

  // frame state and configuration
  wire [NPORT-1:0] csr_bank;
  wire [NPORT-1:0] csr_flip;
  wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;
  wire [NPORT*LR_DTAG_W-1:0] csr_dba_tag;
  wire [NPORT-1:0] csr_dba_first;
  wire [NPORT-1:0] csr_fbj_req;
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

  // unit register bus
  wire [LR_UR_NTGT-1:0] csr_ur_req;
  wire csr_ur_write;
  wire [LR_PORT_W-1:0] csr_ur_port;
  wire [LR_UR_ADDR_W-1:0] csr_ur_addr;
  wire [31:0] csr_ur_wdata;
  wire [3:0] csr_ur_strb;
  wire qwn_ur_done;
  wire [31:0] qwn_ur_rdata;
  wire qwn_ur_err;
  wire evq_ur_done;
  wire [31:0] evq_ur_rdata;
  wire evq_ur_err;
  wire mon_ur_done;
  wire [31:0] mon_ur_rdata;
  wire mon_ur_err;

  // quiet windows and PLOAM requests
  wire [LR_QF_W-1:0] qwn_p1_flags;
  wire [LR_WORD_W-1:0] qwn_job_win_words;
  wire [1:0] qwn_job_win_count;
  wire qwn_job_win_valid;
  wire [NPORT*LR_QW_MAX*LR_QWE_W-1:0] qwn_win;

  // jobs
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

  // slice arbitration
  wire [NPORT*LR_CFG_NREQ-1:0] cfg_req;
  wire [NPORT*LR_CFG_NREQ-1:0] cfg_gnt;
  wire [NPORT*LR_RPT_NREQ-1:0] rpt_req;
  wire [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;

  // engine
  wire asg_busy;
  wire [2:0] asg_pass;
  wire asg_pass1_done;
  wire asg_job_done;
  wire asg_p1_rd;
  wire [LR_PORT_W-1:0] asg_p1_port;
  wire asg_p1_bank;
  wire [LR_ALLOC_W-1:0] asg_p1_index;
  wire [LR_CFG_W-1:0] csr_p1_cfg;
  wire [LR_OCC_W-1:0] rpt_p1_demand;
  wire [LR_OCC_W-1:0] tme_p1_demand;

  // planner
  wire asg_plan_start;
  wire [LR_PORT_W-1:0] asg_plan_port;
  wire asg_plan_kind;
  wire asg_plan_bank;
  wire [LR_FNUM_W-1:0] asg_plan_frame;
  wire asg_gr_valid;
  wire [LR_GR_W-1:0] asg_gr_data;
  wire asg_plan_end;
  wire asg_ploam_drop_valid;
  wire [LR_PORT_W-1:0] asg_ploam_drop_port;
  wire [LR_ALLOC_W-1:0] asg_ploam_drop_alloc;
  wire [1:0] asg_ploam_drop_reason;
  wire asg_job_round;
  wire bpl_busy;
  wire bpl_wr_en;
  wire [LR_PORT_W-1:0] bpl_wr_port;
  wire bpl_wr_kind;
  wire [LR_GIDX_W-1:0] bpl_wr_addr;
  wire [LR_ME_W-1:0] bpl_wr_data;
  wire bpl_done;
  wire [LR_PORT_W-1:0] bpl_done_port;
  wire bpl_done_kind;
  wire [LR_GCNT_W-1:0] bpl_done_len;
  wire bpl_done_ok;
  wire bpl_done_bank;

  // map regions and replay
  wire [NPORT-1:0] map_rp_valid;
  wire [NPORT-1:0] map_rp_ready;
  wire [NPORT*LR_RP_W-1:0] map_rp_data;
  wire [NPORT-1:0] map_replay_busy;
  wire [NPORT-1:0] map_standby_busy;
  wire [2*NPORT-1:0] map_bank_busy;
  wire [NPORT-1:0] map_co_valid;
  wire [NPORT-1:0] map_co_used;
  wire [NPORT-1:0] map_ev_valid;
  wire [NPORT*LR_EV_W-1:0] map_ev_data;

  // report ingest
  wire [NPORT-1:0] rpt_fs_ready;
  wire [NPORT-1:0] rpt_rp_ready;
  wire [NPORT-1:0] rpt_burst_valid;
  wire [NPORT*LR_ST_W-1:0] rpt_burst_data;
  wire [NPORT-1:0] rpt_used_valid;
  wire [NPORT*(LR_ALLOC_W+LR_WORD_W)-1:0] rpt_used_data;
  wire [NPORT-1:0] rpt_used_ready;
  wire [NPORT-1:0] rpt_burst_ready;
  wire [NPORT-1:0] rpt_fs_mark;
  wire [NPORT-1:0] rpt_ev_valid;
  wire [NPORT*LR_EV_W-1:0] rpt_ev_data;
  wire [NPORT-1:0] rpt_rp_valid;

  // traffic monitoring
  wire tme_init_done;
  wire [NPORT-1:0] tme_busy;
  wire [NPORT-1:0] tme_rp_valid;
  wire [NPORT-1:0] tme_rp_ready;
  wire [NPORT-1:0] tme_used_ready;

  // burst timeline and monitoring
  wire [NPORT-1:0] tln_rp_valid;
  wire [NPORT-1:0] tln_rp_ready;
  wire [NPORT-1:0] mon_rp_valid;
  wire [NPORT-1:0] mon_rp_ready;
  wire [NPORT-1:0] mon_used_ready;
  wire [NPORT-1:0] mon_used_valid;
  wire [NPORT-1:0] tme_used_valid;
  wire [NPORT-1:0] mon_burst_ready;

  // events into lr_evq, element p*LR_EVS_N+s
  wire [NPORT-1:0] qwn_ev_valid;
  wire [NPORT*LR_EV_W-1:0] qwn_ev_data;
  wire [NPORT-1:0] mon_ev_valid;
  wire [NPORT*LR_EV_W-1:0] mon_ev_data;
  wire [NPORT-1:0] mon_alarm_ev_valid;
  wire [NPORT*LR_EV_W-1:0] mon_alarm_ev_data;
  wire [NPORT*LR_EVS_N-1:0] evq_ev_valid;
  wire [NPORT*LR_EVS_N*LR_EV_W-1:0] evq_ev_data;
  genvar ev_port;

  // synchronize reset release
  lr_rst_sync u_rst_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rst_sync_n)
  );

  // register the port strobes
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fs_q <= {NPORT{1'b0}};
      co_q <= {NPORT{1'b0}};
    end else begin
      fs_q <= frame_start;
      co_q <= cutoff;
    end
  end

  assign init_done = csr_init_done & rpt_init_done & asg_init_done & tme_init_done;

  // Give each replay consumer a valid gated by the other readies, so that
  // every consumer takes each record at the same edge.
  assign map_rp_ready = rpt_rp_ready & tme_rp_ready & tln_rp_ready & mon_rp_ready;
  assign rpt_rp_valid = map_rp_valid & tme_rp_ready & tln_rp_ready & mon_rp_ready;
  assign tme_rp_valid = map_rp_valid & rpt_rp_ready & tln_rp_ready & mon_rp_ready;
  assign tln_rp_valid = map_rp_valid & rpt_rp_ready & tme_rp_ready & mon_rp_ready;
  assign mon_rp_valid = map_rp_valid & rpt_rp_ready & tme_rp_ready & tln_rp_ready;

  // Hand the used words to lr_tme and lr_mon at the same edge, with the same
  // gating as the replay, and the burst records to lr_mon.
  assign rpt_used_ready = tme_used_ready & mon_used_ready;
  assign tme_used_valid = rpt_used_valid & mon_used_ready;
  assign mon_used_valid = rpt_used_valid & tme_used_ready;
  assign rpt_burst_ready = mon_burst_ready;

  // The engine needs the window count only, because the window words lie outside CAPACITY.
  wire qwn_unused = |{qwn_job_win_words};

  // gather the event sources of each port
  generate
    for (ev_port = 0; ev_port < NPORT; ev_port = ev_port + 1) begin : g_ev
      assign evq_ev_valid[ev_port*LR_EVS_N+:LR_EVS_N] = {
        rpt_ev_valid[ev_port],
        mon_alarm_ev_valid[ev_port],
        mon_ev_valid[ev_port],
        qwn_ev_valid[ev_port],
        map_ev_valid[ev_port],
        csr_ev_valid[ev_port]
      };
      assign evq_ev_data[ev_port*LR_EVS_N*LR_EV_W+:LR_EVS_N*LR_EV_W] = {
        rpt_ev_data[ev_port*LR_EV_W+:LR_EV_W],
        mon_alarm_ev_data[ev_port*LR_EV_W+:LR_EV_W],
        mon_ev_data[ev_port*LR_EV_W+:LR_EV_W],
        qwn_ev_data[ev_port*LR_EV_W+:LR_EV_W],
        map_ev_data[ev_port*LR_EV_W+:LR_EV_W],
        csr_ev_data[ev_port*LR_EV_W+:LR_EV_W]
      };
    end
  endgenerate

  lr_arb #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .fs(fs_q),
      .co(co_q),
      .csr_bank(csr_bank),
      .csr_frame_num(csr_frame_num),
      .csr_dba_tag(csr_dba_tag),
      .csr_dba_first(csr_dba_first),
      .csr_fbj_req(csr_fbj_req),
      .rpt_fs_ready(rpt_fs_ready),
      .map_replay_busy(map_replay_busy),
      .map_standby_busy(map_standby_busy),
      .bpl_busy(bpl_busy),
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

  lr_csr #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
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
      .fs(fs_q),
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
      .qwn_ur_done(qwn_ur_done),
      .qwn_ur_rdata(qwn_ur_rdata),
      .qwn_ur_err(qwn_ur_err),
      .evq_ur_done(evq_ur_done),
      .evq_ur_rdata(evq_ur_rdata),
      .evq_ur_err(evq_ur_err),
      .mon_ur_done(mon_ur_done),
      .mon_ur_rdata(mon_ur_rdata),
      .mon_ur_err(mon_ur_err)
  );

  lr_tln #(
      .NPORT (NPORT),
      .NBURST(NBURST)
  ) u_tln (
      .clk(clk),
      .rst_n(rst_sync_n),
      .co(co_q),
      .csr_bank(csr_bank),
      .csr_rp_cfg(csr_rp_cfg),
      .tln_rp_valid(tln_rp_valid),
      .tln_rp_ready(tln_rp_ready),
      .map_rp_data(map_rp_data),
      .tl_valid(timeline_valid),
      .tl_ready(timeline_ready),
      .tl_data(timeline_data)
  );

  lr_mon #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NBURST(NBURST)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_sync_n),
      .mon_rp_valid(mon_rp_valid),
      .mon_rp_ready(mon_rp_ready),
      .map_rp_data(map_rp_data),
      .rpt_used_valid(mon_used_valid),
      .mon_used_ready(mon_used_ready),
      .rpt_used_data(rpt_used_data),
      .rpt_burst_valid(rpt_burst_valid),
      .mon_burst_ready(mon_burst_ready),
      .rpt_burst_data(rpt_burst_data),
      .rpt_fs_mark(rpt_fs_mark),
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

  lr_qwn #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) u_qwn (
      .clk(clk),
      .rst_n(rst_sync_n),
      .csr_ur_req(csr_ur_req),
      .csr_ur_write(csr_ur_write),
      .csr_ur_port(csr_ur_port),
      .csr_ur_addr(csr_ur_addr),
      .csr_ur_wdata(csr_ur_wdata),
      .csr_ur_strb(csr_ur_strb),
      .qwn_ur_done(qwn_ur_done),
      .qwn_ur_rdata(qwn_ur_rdata),
      .qwn_ur_err(qwn_ur_err),
      .fs(fs_q),
      .co(co_q),
      .job_start(job_start),
      .asg_job_round(asg_job_round),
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

  lr_rpt #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) u_rpt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .rpt_init_done(rpt_init_done),
      .fs(fs_q),
      .co(co_q),
      .st_valid(status_valid),
      .st_ready(status_ready),
      .st_data(status_data),
      .rpt_fs_ready(rpt_fs_ready),
      .arb_fs_release(arb_fs_release),
      .map_rp_valid(rpt_rp_valid),
      .rpt_rp_ready(rpt_rp_ready),
      .map_rp_data(map_rp_data),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_index(asg_p1_index),
      .rpt_p1_demand(rpt_p1_demand),
      .rpt_req(rpt_req),
      .rpt_gnt(rpt_gnt),
      .csr_rpt_cfg(csr_rpt_cfg),
      .csr_bank(csr_bank),
      .csr_frame_num(csr_frame_num),
      .rpt_burst_valid(rpt_burst_valid),
      .burst_ready(rpt_burst_ready),
      .rpt_burst_data(rpt_burst_data),
      .rpt_used_valid(rpt_used_valid),
      .used_ready(rpt_used_ready),
      .rpt_used_data(rpt_used_data),
      .tme_busy(tme_busy),
      .rpt_fs_mark(rpt_fs_mark),
      .rpt_ev_valid(rpt_ev_valid),
      .rpt_ev_data(rpt_ev_data)
  );

  lr_tme #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) u_tme (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .tme_init_done(tme_init_done),
      .map_rp_valid(tme_rp_valid),
      .tme_rp_ready(tme_rp_ready),
      .map_rp_data(map_rp_data),
      .rpt_used_valid(tme_used_valid),
      .tme_used_ready(tme_used_ready),
      .rpt_used_data(rpt_used_data),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_index(asg_p1_index),
      .tme_p1_demand(tme_p1_demand),
      .csr_tme_probe(csr_tme_probe),
      .csr_rp_cfg(csr_rp_cfg),
      .csr_bank(csr_bank),
      .csr_frame_num(csr_frame_num),
      .tme_busy(tme_busy)
  );

  lr_evq #(
      .NPORT(NPORT)
  ) u_evq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .csr_evq_en(csr_evq_en),
      .csr_bank(csr_bank),
      .ev_valid(evq_ev_valid),
      .ev_data(evq_ev_data),
      .csr_ur_req(csr_ur_req),
      .csr_ur_write(csr_ur_write),
      .csr_ur_port(csr_ur_port),
      .csr_ur_addr(csr_ur_addr),
      .csr_ur_wdata(csr_ur_wdata),
      .csr_ur_strb(csr_ur_strb),
      .evq_ur_done(evq_ur_done),
      .evq_ur_rdata(evq_ur_rdata),
      .evq_ur_err(evq_ur_err),
      .irq(irq)
  );

  lr_asg #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) u_asg (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .asg_init_done(asg_init_done),
      .job_start(job_start),
      .job_port(job_port),
      .job_kind(job_kind),
      .job_bank(job_bank),
      .job_frame(job_frame),
      .job_dba_tag(job_dba_tag),
      .job_dba_first(job_dba_first),
      .job_abort(job_abort),
      .asg_busy(asg_busy),
      .asg_pass(asg_pass),
      .asg_pass1_done(asg_pass1_done),
      .asg_job_done(asg_job_done),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_bank(asg_p1_bank),
      .asg_p1_index(asg_p1_index),
      .csr_p1_cfg(csr_p1_cfg),
      .rpt_p1_demand(rpt_p1_demand),
      .tme_p1_demand(tme_p1_demand),
      .qwn_p1_flags(qwn_p1_flags),
      .qwn_job_win_count(qwn_job_win_count),
      .qwn_job_win_valid(qwn_job_win_valid),
      .csr_job_cfg(csr_job_cfg),
      .map_co_valid(map_co_valid),
      .map_co_used(map_co_used),
      .fs(frame_start),
      .csr_onu_en(csr_onu_en),
      .bpl_busy(bpl_busy),
      .asg_plan_start(asg_plan_start),
      .asg_plan_port(asg_plan_port),
      .asg_plan_kind(asg_plan_kind),
      .asg_plan_bank(asg_plan_bank),
      .asg_plan_frame(asg_plan_frame),
      .asg_gr_valid(asg_gr_valid),
      .asg_gr_data(asg_gr_data),
      .asg_plan_end(asg_plan_end),
      .asg_ploam_drop_valid(asg_ploam_drop_valid),
      .asg_ploam_drop_port(asg_ploam_drop_port),
      .asg_ploam_drop_alloc(asg_ploam_drop_alloc),
      .asg_ploam_drop_reason(asg_ploam_drop_reason),
      .asg_job_round(asg_job_round)
  );

  lr_bpl #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) u_bpl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .co(co_q),
      .asg_plan_start(asg_plan_start),
      .asg_plan_port(asg_plan_port),
      .asg_plan_kind(asg_plan_kind),
      .asg_plan_bank(asg_plan_bank),
      .asg_plan_frame(asg_plan_frame),
      .asg_gr_valid(asg_gr_valid),
      .asg_gr_data(asg_gr_data),
      .asg_plan_end(asg_plan_end),
      .csr_job_cfg(csr_job_cfg),
      .qwn_win(qwn_win),
      .bpl_busy(bpl_busy),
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
      .bpl_done_bank(bpl_done_bank)
  );

  lr_map #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT)
  ) u_map (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fs(fs_q),
      .co(co_q),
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
      .gd_valid(grant_valid),
      .gd_ready(grant_ready),
      .gd_data(grant_data),
      .map_rp_valid(map_rp_valid),
      .map_rp_ready(map_rp_ready),
      .map_rp_data(map_rp_data),
      .map_replay_busy(map_replay_busy),
      .map_standby_busy(map_standby_busy),
      .map_co_valid(map_co_valid),
      .map_co_used(map_co_used),
      .map_ev_valid(map_ev_valid),
      .map_ev_data(map_ev_data),
      .map_bank_busy(map_bank_busy)
  );

endmodule
