// Four-pass assignment engine
module lr_asg #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    init_done,
    asg_init_done,
    job_start,
    job_port,
    job_kind,
    job_bank,
    job_frame,
    job_dba_tag,
    job_dba_first,
    job_abort,
    asg_busy,
    asg_pass,
    asg_pass1_done,
    asg_job_done,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_bank,
    asg_p1_index,
    csr_p1_cfg,
    rpt_p1_demand,
    tme_p1_demand,
    qwn_p1_flags,
    qwn_job_win_count,
    qwn_job_win_valid,
    csr_job_cfg,
    map_co_valid,
    map_co_used,
    fs,
    csr_onu_en,
    bpl_busy,
    asg_plan_start,
    asg_plan_port,
    asg_plan_kind,
    asg_plan_bank,
    asg_plan_frame,
    asg_gr_valid,
    asg_gr_data,
    asg_plan_end,
    asg_ploam_drop_valid,
    asg_ploam_drop_port,
    asg_ploam_drop_alloc,
    asg_ploam_drop_reason,
    asg_job_round
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire asg_init_done;

  // job from lr_arb
  input wire job_start;
  input wire [LR_PORT_W-1:0] job_port;
  input wire job_kind;
  input wire job_bank;
  input wire [LR_FNUM_W-1:0] job_frame;
  input wire [LR_DTAG_W-1:0] job_dba_tag;
  input wire job_dba_first;
  input wire job_abort;
  output wire asg_busy;
  output wire [2:0] asg_pass;
  output wire asg_pass1_done;
  output wire asg_job_done;

  // pass 1 reads
  output wire asg_p1_rd;
  output wire [LR_PORT_W-1:0] asg_p1_port;
  output wire asg_p1_bank;
  output wire [LR_ALLOC_W-1:0] asg_p1_index;
  input wire [LR_CFG_W-1:0] csr_p1_cfg;
  input wire [LR_OCC_W-1:0] rpt_p1_demand;
  input wire [LR_OCC_W-1:0] tme_p1_demand;
  input wire [LR_JC_W-1:0] csr_job_cfg;

  // PLOAM flags and window count from lr_qwn
  input wire [LR_QF_W-1:0] qwn_p1_flags;
  input wire [1:0] qwn_job_win_count;
  input wire qwn_job_win_valid;

  // map use at cut-off
  input wire [NPORT-1:0] map_co_valid;
  input wire [NPORT-1:0] map_co_used;

  // frame starts and ONU enables
  input wire [NPORT-1:0] fs;
  input wire [NPORT*NONU-1:0] csr_onu_en;

  // grant records to lr_bpl
  input wire bpl_busy;
  output wire asg_plan_start;
  output wire [LR_PORT_W-1:0] asg_plan_port;
  output wire asg_plan_kind;
  output wire asg_plan_bank;
  output wire [LR_FNUM_W-1:0] asg_plan_frame;
  output wire asg_gr_valid;
  output wire [LR_GR_W-1:0] asg_gr_data;
  output wire asg_plan_end;

  // PLOAM requests dropped in pass 2
  output wire asg_ploam_drop_valid;
  output wire [LR_PORT_W-1:0] asg_ploam_drop_port;
  output wire [LR_ALLOC_W-1:0] asg_ploam_drop_alloc;
  output wire [1:0] asg_ploam_drop_reason;

  // round start of the job that starts, for the window check
  output wire asg_job_round;

  localparam integer IW = $clog2(NALLOC);
  localparam integer OW = $clog2(NONU);
  localparam integer OH_W = 10;
  localparam integer PI = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer PS_W = LR_PS_W;
  localparam integer Q_W = LR_AS_Q_W;
  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam [IW-1:0] LAST_INDEX = {IW{1'b1}};
  localparam integer NROW = 2 * NPORT;
  localparam [IW:0] PORT_ROWS = NROW[IW:0];

  // sequencer states
  localparam [4:0] ST_INIT = 5'd0;
  localparam [4:0] ST_IDLE = 5'd1;
  localparam [4:0] ST_SETUP = 5'd2;
  localparam [4:0] ST_FBWAIT = 5'd3;
  localparam [4:0] ST_P1 = 5'd4;
  localparam [4:0] ST_P1END = 5'd5;
  localparam [4:0] ST_P2 = 5'd6;
  localparam [4:0] ST_P2END = 5'd7;
  localparam [4:0] ST_POOL = 5'd8;
  localparam [4:0] ST_P3 = 5'd9;
  localparam [4:0] ST_P3END = 5'd10;
  localparam [4:0] ST_SPREAD = 5'd11;
  localparam [4:0] ST_SCAN = 5'd12;
  localparam [4:0] ST_PERIOD = 5'd13;
  localparam [4:0] ST_P4WAIT = 5'd14;
  localparam [4:0] ST_P4 = 5'd15;
  localparam [4:0] ST_P4END = 5'd16;
  localparam [4:0] ST_DONE = 5'd17;
  localparam [4:0] ST_P1WIN = 5'd18;

  reg  [          4:0] asg_state_q;
  reg  [         IW:0] asg_count_q;
  reg                  asg_init_q;
  reg                  asg_p1_seen_q;
  reg                  asg_plan_open_q;
  reg                  asg_plan_start_q;
  reg                  asg_plan_end_q;
  reg                  asg_job_done_q;
  reg                  asg_aborted_q;

  // job context
  reg  [LR_PORT_W-1:0] job_port_q;
  reg                  job_kind_q;
  reg                  job_bank_q;
  reg  [LR_FNUM_W-1:0] job_frame_q;
  reg  [LR_DTAG_W-1:0] job_tag_q;
  reg                  job_apply_q;
  reg  [ LR_DBA_W-1:0] job_cycle_q;
  reg  [   4*OH_W-1:0] job_overhead_q;
  reg  [     PS_W-1:0] job_cur_q;
  reg  [       IW-1:0] new_r2_q;
  reg  [     CL_W-1:0] job_cl2_q;

  // map-use flags and the port state copies
  reg  [    NPORT-1:0] port_apply_q;
  reg  [    NPORT-1:0] port_wrote_q;
  wire [     PS_W-1:0] port_rdata;
  wire                 round_done;

  wire                 job_go = job_start && init_done && (asg_state_q == ST_IDLE);
  wire                 job_map = job_kind_q == LR_JOB_MAP;
  wire                 job_init = asg_state_q == ST_SETUP;

  // ---------------------------------------------------------------------
  // Job context
  // ---------------------------------------------------------------------

  // Take the job's configuration in the setup cycle. lr_csr reads it at
  // the job start and holds it until the next one.
  wire [LR_JC_W-1:0] start_pcfg = csr_job_cfg;
  wire [   4*OH_W-1:0] start_overhead;
  wire [          7:0] start_cluster;
  genvar gp;
  generate
    for (gp = 0; gp < LR_NPROF; gp = gp + 1) begin : g_overhead
      assign start_overhead[gp*OH_W+:OH_W] = {{(OH_W - LR_JC_OH_W) {1'b0}},
          start_pcfg[LR_JC_OH_LSB+gp*LR_JC_OH_W+:LR_JC_OH_W]};
    end
    for (gp = 0; gp < 8; gp = gp + 1) begin : g_cluster
      assign start_cluster[gp] = |start_pcfg[LR_JC_CLUSTER_LSB+gp*LR_JC_CLUSTER_W+:LR_JC_CLUSTER_W];
    end
  endgenerate

  wire [PI-1:0] start_port = job_port[PI-1:0];

  // latch the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_port_q <= {LR_PORT_W{1'b0}};
      job_kind_q <= LR_JOB_MAP;
      job_bank_q <= 1'b0;
      job_frame_q <= {LR_FNUM_W{1'b0}};
      job_tag_q <= {LR_DTAG_W{1'b0}};
      job_apply_q <= 1'b0;
    end else if (job_go) begin
      job_port_q <= job_port;
      job_kind_q <= job_kind;
      job_bank_q <= job_bank;
      job_frame_q <= job_frame;
      job_tag_q <= job_dba_tag;
      job_apply_q <= port_apply_q[start_port];
    end
  end

  // register the job's configuration in the setup cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cycle_q <= {LR_DBA_W{1'b0}};
      job_overhead_q <= {4 * OH_W{1'b0}};
    end else if (asg_state_q == ST_SETUP) begin
      job_cycle_q <= start_pcfg[LR_JC_DBA_LSB+:LR_DBA_W];
      job_overhead_q <= start_overhead;
    end
  end

  // take the port state read at the job start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cur_q <= {PS_W{1'b0}};
    end else if (job_init) begin
      job_cur_q <= port_rdata;
    end
  end

  // form the frame budget and limits
  reg [OH_W-1:0] setup_hmax;
  reg [3:0] setup_obstacles;
  integer m;
  always @(*) begin
    setup_hmax = {OH_W{1'b0}};
    setup_obstacles = 4'd0;
    for (m = 0; m < LR_NPROF; m = m + 1) begin
      if (start_overhead[m*OH_W+:OH_W] > setup_hmax) begin
        setup_hmax = start_overhead[m*OH_W+:OH_W];
      end
    end
    for (m = 0; m < 8; m = m + 1) begin
      setup_obstacles = setup_obstacles + {3'd0, start_cluster[m]};
    end
  end
  wire [CL_W-1:0] setup_reserve = setup_obstacles * ({{(CL_W - OH_W) {1'b0}}, setup_hmax} + 1'b1);
  wire [CL_W-1:0] setup_cl = {{(CL_W - LR_WORD_W) {1'b0}}, start_pcfg[LR_JC_CAP_LSB+:LR_WORD_W]} -
      setup_reserve;
  wire [CNT_W-1:0] setup_gl = NGRANT[CNT_W-1:0] - {{(CNT_W - 4) {1'b0}}, setup_obstacles};
  wire [CNT_W-1:0] setup_bl = NBURST[CNT_W-1:0] - {{(CNT_W - 4) {1'b0}}, setup_obstacles};

  // Take the round fields straight from the RAM output. The values formed
  // from them are registered in the setup cycle alone.
  wire [IW-1:0] cur_r2 = job_cur_q[LR_PS_R2_LSB+:IW];
  wire [2:0] cur_e = port_rdata[LR_PS_E_LSB+:3];
  wire [2:0] cur_xf = port_rdata[LR_PS_XF_LSB+:3];
  wire [2:0] cur_xh = port_rdata[LR_PS_XH_LSB+:3];
  wire cur_rv = port_rdata[LR_PS_RV];
  wire cur_rb = port_rdata[LR_PS_RB];
  wire [LR_FNUM_W-1:0] cur_rf = port_rdata[LR_PS_RF_LSB+:LR_FNUM_W];
  wire [OW-1:0] cur_ls = port_rdata[LR_PS_LS_LSB+:OW];
  wire [OW:0] cur_ld = port_rdata[LR_PS_LD_LSB+:OW+1];
  wire [Q_W-1:0] cur_qn = job_cur_q[LR_PS_QN_LSB+:Q_W];
  wire [Q_W-1:0] cur_qb = job_cur_q[LR_PS_QB_LSB+:Q_W];

  // Form the frame distance without a carry through the whole frame number,
  // because the round flag to lr_qwn is timed from the RAM output. The high
  // bits are zero when the high frame bits differ by the borrow of the low.
  wire [7:0] setup_low = {1'b0, job_frame_q[6:0]} - {1'b0, cur_rf[6:0]};
  wire [8:0] frame_high = job_frame_q[LR_FNUM_W-1:7];
  wire [8:0] frame_high_less = frame_high - 9'd1;
  wire setup_near = setup_low[7] ? (cur_rf[LR_FNUM_W-1:7] == frame_high_less) :
      (cur_rf[LR_FNUM_W-1:7] == frame_high);
  wire [6:0] setup_distance = setup_low[6:0];

  // decide the round of the job
  wire [6:0] cur_period = 7'd1 << cur_e;
  wire running = cur_rv && (cur_rb == job_bank_q) && setup_near && (setup_distance < cur_period);
  wire [6:0] frame_low = job_frame_q[6:0];
  wire rise_aligned = (frame_low & ((7'd2 << cur_e) - 7'd1)) == 7'd0;
  wire fall_aligned = (frame_low & (cur_period - 7'd1)) == 7'd0;
  reg [2:0] setup_ej;
  always @(*) begin
    setup_ej = cur_e;
    if (!running && (cur_xf > cur_e) && rise_aligned) setup_ej = cur_e + 1'b1;
    if (!running && (cur_xf < cur_e) && (cur_xh < cur_e) && fall_aligned) setup_ej = cur_xh;
  end
  wire [6:0] setup_period = 7'd1 << setup_ej;
  wire [6:0] setup_offset = running ? setup_distance : frame_low & (setup_period - 7'd1);
  wire [LR_FNUM_W-1:0] setup_rf = running ? cur_rf : job_frame_q - {9'd0, setup_offset};
  wire setup_ontime = !running && cur_rv && (cur_rb == job_bank_q) && setup_near &&
      (setup_distance == cur_period) && ((frame_low & (setup_period - 7'd1)) == 7'd0);
  wire [OW-1:0] setup_ls = running ? cur_ls : cur_ls + cur_ld[OW-1:0];
  wire [OW:0] setup_ld = running ? cur_ld : {(OW + 1) {1'b0}};

  // note the round start of the job
  reg job_rstart_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rstart_q <= 1'b0;
    end else if (job_init) begin
      job_rstart_q <= !running;
    end
  end

  // Tell lr_qwn whether the job starts a round, from the setup cycle on. The
  // setup flag and the held value are flops of their own, so that the port
  // sees the RAM output through the round decision and one multiplexer, and
  // not the fanout tree of the state decode. The held value resets to the
  // decision of an empty port state.
  reg asg_setup_q;
  reg asg_round_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asg_setup_q <= 1'b0;
      asg_round_q <= 1'b1;
    end else begin
      asg_setup_q <= job_go;
      if (job_init) asg_round_q <= !running;
    end
  end
  assign asg_job_round = asg_setup_q ? !running : asg_round_q;

  reg job_ontime_q;
  reg [2:0] job_ej_q;
  reg [6:0] job_fl_q;
  reg [LR_FNUM_W-1:0] job_rf_q;
  reg [OW-1:0] job_ls_q;
  reg [OW:0] job_ld_q;
  reg [OH_W-1:0] job_hmax_q;
  always @(posedge clk) begin
    if (job_init) begin
      job_ontime_q <= setup_ontime;
      job_ej_q <= setup_ej;
      job_fl_q <= setup_period - setup_offset;
      job_rf_q <= setup_rf;
      job_ls_q <= setup_ls;
      job_ld_q <= setup_ld;
      job_hmax_q <= setup_hmax;
    end
  end

  // latch the ONU enables of each port at its frame start
  reg [NPORT*NONU-1:0] onu_en_q;
  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_en_q <= {NPORT * NONU{1'b0}};
    end else begin
      for (q = 0; q < NPORT; q = q + 1) begin
        if (fs[q]) onu_en_q[q*NONU+:NONU] <= csr_onu_en[q*NONU+:NONU];
      end
    end
  end
  wire [NONU-1:0] job_onu_en = onu_en_q[job_port_q*NONU+:NONU];

  // pass 1 read delay line
  reg [3:1] p1_valid_q;
  reg [IW-1:0] p1_index1_q;
  reg [IW-1:0] p1_index2_q;
  reg [IW-1:0] p1_index3_q;

  // scratch read delay
  reg rd_valid_q;
  reg [IW-1:0] rd_index_q;

  reg [2:0] pipe_pass;
  wire abort_go;
  wire pass_init;
  wire [LR_SC_W-1:0] x_rdata;
  wire [LR_SC_W-1:0] y_rdata;
  wire [NPORT*LR_AST_W-1:0] state_rdata;

  // shared ONU RAM ports
  wire p1_flag_re;
  wire [OW-1:0] p1_flag_read_onu;
  wire p1_flag_use;
  wire [OW-1:0] p1_flag_use_onu;
  wire [LR_AF_W-1:0] p1_flag_set;
  wire pipe_flag_re;
  wire [OW-1:0] pipe_flag_read_onu;
  wire [OW-1:0] pipe_flag_use_onu;
  wire pipe_flag_we;
  wire [LR_AF_W-1:0] pipe_flag_set;
  wire pipe_want_re;
  wire [OW-1:0] pipe_want_read_onu;
  wire [OW-1:0] pipe_want_use_onu;
  wire pipe_want_we;
  wire [LR_WR_W-1:0] pipe_want_wdata;
  wire lap_flag_re;
  wire [OW-1:0] lap_flag_read_onu;
  wire [OW-1:0] lap_flag_use_onu;
  wire lap_want_re;
  wire [OW-1:0] lap_want_read_onu;
  wire [OW-1:0] lap_want_use_onu;
  wire [LR_AF_W-1:0] onu_flags;
  wire [LR_WR_W-1:0] onu_want;

  // pass 1
  wire p1_charge;
  wire [CL_W-1:0] p1_charge_cost;
  wire [3:0] p1_charge_desc;
  wire [3:0] p1_charge_burst;
  wire p1_out_valid;
  wire [IW-1:0] p1_out_index;
  wire [LR_SC_W-1:0] p1_out_rec;
  wire p1_busy;
  wire [LR_AS_ASUM_W-1:0] p1_al;
  wire [CNT_W-1:0] p1_ad;
  wire [LR_AS_RSUM_W-1:0] p1_ho;
  wire [CNT_W-1:0] p1_hb;

  lr_asg_p1 #(
      .NALLOC(NALLOC),
      .NONU  (NONU)
  ) u_p1 (
      .clk(clk),
      .rst_n(rst_n),
      .p1_kind(job_kind_q),
      .p1_apply(job_apply_q),
      .p1_tag(job_tag_q),
      .p1_cycle(job_cycle_q),
      .p1_overhead(job_overhead_q),
      .p1_onu_en(job_onu_en),
      .p1_init(job_init),
      .p1_flush(abort_go),
      .p1_valid(p1_valid_q[3]),
      .p1_index(p1_index3_q),
      .p1_cfg(csr_p1_cfg),
      .p1_rpt_demand(rpt_p1_demand),
      .p1_tme_demand(tme_p1_demand),
      .p1_state(state_rdata[job_port_q*LR_AST_W+:LR_AST_W]),
      .p1_ploam(qwn_p1_flags[LR_QF_PLOAM]),
      .p1_flag_re(p1_flag_re),
      .p1_flag_read_onu(p1_flag_read_onu),
      .p1_flag_use(p1_flag_use),
      .p1_flag_use_onu(p1_flag_use_onu),
      .p1_flags(onu_flags),
      .p1_flag_set(p1_flag_set),
      .p1_charge(p1_charge),
      .p1_charge_cost(p1_charge_cost),
      .p1_charge_desc(p1_charge_desc),
      .p1_charge_burst(p1_charge_burst),
      .p1_out_valid(p1_out_valid),
      .p1_out_index(p1_out_index),
      .p1_out_rec(p1_out_rec),
      .p1_busy(p1_busy),
      .p1_al(p1_al),
      .p1_ad(p1_ad),
      .p1_ho(p1_ho),
      .p1_hb(p1_hb)
  );

  // passes 2 to 4
  wire pipe_idle;
  wire [CL_W-1:0] pipe_cl;
  wire [CNT_W-1:0] pipe_gl;
  wire [CNT_W-1:0] pipe_bl;
  wire [LR_AS_RSUM_W-1:0] pipe_rsum;
  wire [LR_AS_RSUM_W-1:0] pipe_rsum2;
  wire [LR_AS_RSUM_W-1:0] pipe_rsum_every;
  wire [LR_SUMS_W-1:0] pipe_sums;
  wire pipe_cut_found;
  wire [IW-1:0] pipe_cut_index;
  wire pipe_wr_valid;
  wire [IW-1:0] pipe_wr_index;
  wire [LR_SC_W-1:0] pipe_wr_scratch;
  wire [LR_AST_W-1:0] wr_state;
  wire pipe_gr_valid;
  wire [LR_GR_W-1:0] pipe_gr_data;
  wire [IW-1:0] drop_index;
  wire [Q_W-1:0] round_qn;
  wire [Q_W-1:0] round_qb;
  wire round_f2;
  wire round_f3;
  wire [LR_AS_K_W-1:0] round_k;
  wire [LR_SCAN_W-1:0] lap_scan;

  wire [Q_W-1:0] job_qn = job_rstart_q ? round_qn : cur_qn;
  wire [Q_W-1:0] job_qb = job_rstart_q ? round_qb : cur_qb;
  wire [LR_RD_W-1:0] job_round;
  assign job_round[LR_RD_E_LSB+:3] = job_ej_q;
  assign job_round[LR_RD_FL_LSB+:7] = job_fl_q;
  assign job_round[LR_RD_QNP_LSB+:Q_W] = cur_qn;
  assign job_round[LR_RD_QBP_LSB+:Q_W] = cur_qb;
  assign job_round[LR_RD_QN_LSB+:Q_W] = job_qn;
  assign job_round[LR_RD_QB_LSB+:Q_W] = job_qb;
  assign job_round[LR_RD_K_LSB+:LR_AS_K_W] = round_k;
  assign job_round[LR_RD_F2] = round_f2;
  assign job_round[LR_RD_F3] = round_f3;
  wire [LR_LAP_W-1:0] job_lap;
  assign job_lap[LR_LAP_LS_LSB+:8] = {{(8 - OW) {1'b0}}, job_ls_q};
  assign job_lap[LR_LAP_LD_LSB+:9] = {{(8 - OW) {1'b0}}, job_ld_q};

  lr_asg_pipe #(
      .NALLOC(NALLOC),
      .NONU  (NONU)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_pass(pipe_pass),
      .pipe_tag(job_tag_q),
      .pipe_overhead(job_overhead_q),
      .pipe_job_init(job_init),
      .pipe_cl_init(setup_cl),
      .pipe_gl_init(setup_gl),
      .pipe_bl_init(setup_bl),
      .pipe_pass_init(pass_init),
      .pipe_flush(abort_go),
      .pipe_win_count(qwn_job_win_count),
      .pipe_round(job_round),
      .pipe_round_start(job_rstart_q),
      .pipe_lap(job_lap),
      .pipe_scan(lap_scan),
      .p1_charge(p1_charge),
      .p1_charge_cost(p1_charge_cost),
      .p1_charge_desc(p1_charge_desc),
      .p1_charge_burst(p1_charge_burst),
      .p1_al(p1_al),
      .p1_ad(p1_ad),
      .p1_ho(p1_ho),
      .p1_hb(p1_hb),
      .sc_valid(rd_valid_q),
      .sc_index(rd_index_q),
      .sc_rdata(pipe_pass == LR_PASS_3 ? y_rdata : x_rdata),
      .flag_re(pipe_flag_re),
      .flag_read_onu(pipe_flag_read_onu),
      .flag_use_onu(pipe_flag_use_onu),
      .flag_data(onu_flags),
      .flag_we(pipe_flag_we),
      .flag_set(pipe_flag_set),
      .want_re(pipe_want_re),
      .want_read_onu(pipe_want_read_onu),
      .want_use_onu(pipe_want_use_onu),
      .want_data(onu_want),
      .want_we(pipe_want_we),
      .want_wdata(pipe_want_wdata),
      .wr_valid(pipe_wr_valid),
      .wr_index(pipe_wr_index),
      .wr_scratch(pipe_wr_scratch),
      .wr_state(wr_state),
      .gr_valid(pipe_gr_valid),
      .gr_data(pipe_gr_data),
      .pipe_idle(pipe_idle),
      .pipe_cl(pipe_cl),
      .pipe_gl(pipe_gl),
      .pipe_bl(pipe_bl),
      .pipe_rsum(pipe_rsum),
      .pipe_rsum2(pipe_rsum2),
      .pipe_rsum_every(pipe_rsum_every),
      .pipe_sums(pipe_sums),
      .pipe_cut_found(pipe_cut_found),
      .pipe_cut_index(pipe_cut_index),
      .pipe_drop_valid(asg_ploam_drop_valid),
      .pipe_drop_index(drop_index),
      .pipe_drop_reason(asg_ploam_drop_reason)
  );

  // per-ONU flags and wants of the job
  wire sel_p1 = pipe_pass == LR_PASS_1;
  wire sel_lap = asg_state_q == ST_SCAN;

  lr_asg_onu #(
      .NONU(NONU)
  ) u_onu (
      .clk(clk),
      .rst_n(rst_n),
      .onu_init(job_init),
      .flag_re(p1_flag_re || pipe_flag_re || lap_flag_re),
      .flag_read_onu(sel_p1 ? p1_flag_read_onu : sel_lap ? lap_flag_read_onu : pipe_flag_read_onu),
      .flag_use_onu(sel_p1 ? p1_flag_use_onu : sel_lap ? lap_flag_use_onu : pipe_flag_use_onu),
      .flag_data(onu_flags),
      .flag_we(sel_p1 ? (p1_flag_use && (|p1_flag_set)) : pipe_flag_we),
      .flag_set(sel_p1 ? p1_flag_set : pipe_flag_set),
      .want_re(pipe_want_re || lap_want_re),
      .want_read_onu(sel_lap ? lap_want_read_onu : pipe_want_read_onu),
      .want_use_onu(sel_lap ? lap_want_use_onu : pipe_want_use_onu),
      .want_data(onu_want),
      .want_we(pipe_want_we),
      .want_wdata(pipe_want_wdata)
  );

  // lap scan and the round arithmetic
  wire lap_start = (asg_state_q == ST_SPREAD) && round_done;
  wire lap_done;
  wire lap_cut_words;
  wire [LR_WORD_W-1:0] lap_split;
  wire [LR_AS_ND_W-1:0] lap_ndw;
  wire [LR_AS_ND_W-1:0] lap_nbw;
  wire lap_full;

  lr_asg_lap #(
      .NONU(NONU)
  ) u_lap (
      .clk(clk),
      .rst_n(rst_n),
      .lap_start(lap_start),
      .lap_ls(job_ls_q),
      .lap_ld(job_ld_q),
      .lap_k(round_k),
      .lap_cl(pipe_cl),
      .lap_gl(pipe_gl),
      .lap_bl(pipe_bl),
      .lap_overhead(job_overhead_q),
      .flag_re(lap_flag_re),
      .flag_read_onu(lap_flag_read_onu),
      .flag_use_onu(lap_flag_use_onu),
      .flag_data(onu_flags),
      .want_re(lap_want_re),
      .want_read_onu(lap_want_read_onu),
      .want_use_onu(lap_want_use_onu),
      .want_data(onu_want),
      .lap_done(lap_done),
      .lap_scan(lap_scan),
      .lap_cut_words(lap_cut_words),
      .lap_split(lap_split),
      .lap_ndw(lap_ndw),
      .lap_nbw(lap_nbw),
      .lap_full(lap_full)
  );

  wire issuing = (asg_state_q == ST_P1) || (asg_state_q == ST_P2) || (asg_state_q == ST_P3) ||
      (asg_state_q == ST_P4);
  wire last_issue = asg_count_q[IW-1:0] == LAST_INDEX;
  wire drained = pipe_idle && !p1_busy && !rd_valid_q && (p1_valid_q == 3'd0);
  wire [2:0] round_xf;
  wire [2:0] round_xh;
  wire [LR_AS_RA_W-1:0] round_ra;
  wire pool_start = (asg_state_q == ST_P2END) && drained && job_rstart_q;
  wire spread_start = (asg_state_q == ST_P3END) && drained;
  wire period_start = (asg_state_q == ST_SCAN) && lap_done;

  lr_asg_round u_round (
      .clk(clk),
      .rst_n(rst_n),
      .round_flush(abort_go),
      .round_pool_start(pool_start),
      .round_spread_start(spread_start),
      .round_period_start(period_start),
      .round_done(round_done),
      .round_start(job_rstart_q),
      .round_ontime(job_ontime_q),
      .round_ej(job_ej_q),
      .round_fl(job_fl_q),
      .round_hmax(job_hmax_q),
      .round_split(lap_split),
      .round_nw(qwn_job_win_count),
      .round_cur(job_cur_q),
      .round_cl(pipe_cl),
      .round_cl2(job_cl2_q),
      .round_gl(pipe_gl),
      .round_bl(pipe_bl),
      .round_rsum(pipe_rsum),
      .round_rsum2(pipe_rsum2),
      .round_rsum_every(pipe_rsum_every),
      .round_sums(pipe_sums),
      .round_ndw(lap_ndw),
      .round_nbw(lap_nbw),
      .round_full(lap_full),
      .round_qn(round_qn),
      .round_qb(round_qb),
      .round_f2(round_f2),
      .round_f3(round_f3),
      .round_k(round_k),
      .round_xf(round_xf),
      .round_xh(round_xh),
      .round_ra(round_ra)
  );

  // step the job
  wire abortable = (asg_state_q != ST_INIT) && (asg_state_q != ST_IDLE) &&
      (asg_state_q != ST_P4) && (asg_state_q != ST_P4END) && (asg_state_q != ST_DONE);
  assign abort_go = job_abort && abortable;
  wire p4_go = (asg_state_q == ST_P4WAIT) && !bpl_busy && !abort_go;
  wire fb_go = (asg_state_q == ST_FBWAIT) && !bpl_busy && !abort_go;
  assign pass_init = ((asg_state_q == ST_P1END) && drained && job_map) ||
      ((asg_state_q == ST_P2END) && drained && !job_rstart_q) ||
      ((asg_state_q == ST_POOL) && round_done) || p4_go;

  // current pass index
  wire [IW-1:0] issue_index = (asg_state_q == ST_P2) ? cur_r2 + asg_count_q[IW-1:0] :
      asg_count_q[IW-1:0];

  // count the indexes of a pass and of the initialization sweep
  reg [IW:0] count_next;
  always @(*) begin
    count_next = asg_count_q;
    if (issuing || (asg_state_q == ST_INIT)) count_next = asg_count_q + 1'b1;
    if ((asg_state_q == ST_IDLE) || (issuing && last_issue && !abort_go)) begin
      count_next = {(IW + 1) {1'b0}};
    end
  end

  // Drive the pass 1 read ports from flops that feed nothing else, because
  // the readers decode them early in the cycle. The port, bank and index
  // copies are held inverted, so that their reset values differ from those
  // of the job registers and synthesis does not merge the two.
  wire p1_read_next = !abort_go && (((asg_state_q == ST_SETUP) && job_map) || fb_go ||
      ((asg_state_q == ST_P1) && !last_issue));
  reg p1_read_q;
  reg [LR_PORT_W-1:0] p1_port_inv_q;
  reg p1_bank_inv_q;
  reg [IW-1:0] p1_index_inv_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_read_q <= 1'b0;
      p1_port_inv_q <= {LR_PORT_W{1'b1}};
      p1_bank_inv_q <= 1'b1;
      p1_index_inv_q <= {IW{1'b1}};
    end else begin
      p1_read_q <= p1_read_next;
      p1_index_inv_q <= ~count_next[IW-1:0];
      if (job_go) begin
        p1_port_inv_q <= ~job_port;
        p1_bank_inv_q <= ~job_bank;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asg_state_q <= ST_INIT;
      asg_count_q <= {(IW + 1) {1'b0}};
      asg_init_q <= 1'b0;
      asg_p1_seen_q <= 1'b0;
      asg_plan_open_q <= 1'b0;
      asg_plan_start_q <= 1'b0;
      asg_plan_end_q <= 1'b0;
      asg_job_done_q <= 1'b0;
      new_r2_q <= {IW{1'b0}};
      job_cl2_q <= {CL_W{1'b0}};
    end else begin
      asg_plan_start_q <= 1'b0;
      asg_plan_end_q   <= 1'b0;
      asg_job_done_q   <= 1'b0;
      asg_count_q      <= count_next;
      if (asg_pass1_done) begin
        asg_p1_seen_q <= 1'b1;
      end
      if (abort_go) begin
        asg_state_q <= ST_DONE;
        asg_job_done_q <= 1'b1;
        if (asg_plan_open_q) begin
          asg_plan_end_q  <= 1'b1;
          asg_plan_open_q <= 1'b0;
        end
      end else begin
        case (asg_state_q)
          ST_INIT: begin
            if (last_issue) begin
              asg_state_q <= ST_IDLE;
              asg_init_q  <= 1'b1;
            end
          end
          ST_IDLE: begin
            asg_p1_seen_q <= 1'b0;
            if (job_go) begin
              asg_state_q <= ST_SETUP;
            end
          end
          ST_SETUP: begin
            asg_state_q <= job_map ? ST_P1 : ST_FBWAIT;
          end
          ST_FBWAIT: begin
            if (fb_go) begin
              asg_state_q <= ST_P1;
              asg_plan_start_q <= 1'b1;
              asg_plan_open_q <= 1'b1;
            end
          end
          // Hold a map job whose window check is still running, because
          // pass 2 takes the window count off its limits.
          ST_P1: begin
            if (last_issue) begin
              asg_state_q <= (job_map && !qwn_job_win_valid) ? ST_P1WIN : ST_P1END;
            end
          end
          ST_P2, ST_P3, ST_P4: begin
            if (last_issue) begin
              asg_state_q <= asg_state_q + 1'b1;
            end
          end
          ST_P1WIN: begin
            if (qwn_job_win_valid) asg_state_q <= ST_P1END;
          end
          ST_P1END: begin
            if (drained) begin
              if (job_map) begin
                asg_state_q <= ST_P2;
              end else begin
                asg_state_q <= ST_DONE;
                asg_job_done_q <= 1'b1;
                asg_plan_end_q <= 1'b1;
                asg_plan_open_q <= 1'b0;
              end
            end
          end
          ST_P2END: begin
            if (drained) begin
              new_r2_q <= pipe_cut_found ? pipe_cut_index : cur_r2 + 1'b1;
              job_cl2_q <= pipe_cl;
              asg_state_q <= job_rstart_q ? ST_POOL : ST_P3;
            end
          end
          ST_POOL: begin
            if (round_done) asg_state_q <= ST_P3;
          end
          ST_P3END: begin
            if (drained) asg_state_q <= ST_SPREAD;
          end
          ST_SPREAD: begin
            if (round_done) asg_state_q <= ST_SCAN;
          end
          ST_SCAN: begin
            if (lap_done) asg_state_q <= ST_PERIOD;
          end
          ST_PERIOD: begin
            if (round_done) asg_state_q <= ST_P4WAIT;
          end
          ST_P4WAIT: begin
            if (p4_go) begin
              asg_state_q <= ST_P4;
              asg_plan_start_q <= 1'b1;
              asg_plan_open_q <= 1'b1;
            end
          end
          ST_P4END: begin
            if (drained) begin
              asg_state_q <= ST_DONE;
              asg_job_done_q <= 1'b1;
              asg_plan_end_q <= 1'b1;
              asg_plan_open_q <= 1'b0;
            end
          end
          default: begin
            asg_state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // follow the pass of the data in flight
  always @(*) begin
    case (asg_state_q)
      ST_P2, ST_P2END, ST_POOL: pipe_pass = LR_PASS_2;
      ST_P3, ST_P3END, ST_SPREAD, ST_SCAN, ST_PERIOD, ST_P4WAIT: pipe_pass = LR_PASS_3;
      ST_P4, ST_P4END: pipe_pass = LR_PASS_4;
      default: pipe_pass = LR_PASS_1;
    endcase
  end

  // delay the read indexes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 3'd0;
      rd_valid_q <= 1'b0;
    end else if (abort_go) begin
      p1_valid_q <= 3'd0;
      rd_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= {p1_valid_q[2:1], asg_state_q == ST_P1};
      rd_valid_q <= (asg_state_q == ST_P2) || (asg_state_q == ST_P3) || (asg_state_q == ST_P4);
    end
  end

  always @(posedge clk) begin
    p1_index1_q <= asg_count_q[IW-1:0];
    p1_index2_q <= p1_index1_q;
    p1_index3_q <= p1_index2_q;
    rd_index_q  <= issue_index;
  end

  // new port state of the job
  wire [OW:0] new_ld = job_ld_q + lap_scan[LR_SCAN_NT_LSB+:OW+1];
  wire [PS_W-1:0] port_new;
  assign port_new[LR_PS_R2_LSB+:10] = {{(10 - IW) {1'b0}}, new_r2_q};
  assign port_new[LR_PS_E_LSB+:3] = job_ej_q;
  assign port_new[LR_PS_XF_LSB+:3] = round_xf;
  assign port_new[LR_PS_XH_LSB+:3] = round_xh;
  assign port_new[LR_PS_RV] = 1'b1;
  assign port_new[LR_PS_RB] = job_bank_q;
  assign port_new[LR_PS_RF_LSB+:LR_FNUM_W] = job_rf_q;
  assign port_new[LR_PS_RA_LSB+:LR_AS_RA_W] = round_ra;
  assign port_new[LR_PS_LS_LSB+:8] = {{(8 - OW) {1'b0}}, job_ls_q};
  assign port_new[LR_PS_LD_LSB+:9] = {{(8 - OW) {1'b0}}, new_ld};
  assign port_new[LR_PS_CUT] = lap_scan[LR_SCAN_CUT] && lap_cut_words;
  assign port_new[LR_PS_QN_LSB+:Q_W] = job_qn;
  assign port_new[LR_PS_QB_LSB+:Q_W] = job_qb;

  wire port_commit = (asg_state_q == ST_DONE) && asg_job_done_q && job_map && !asg_aborted_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asg_aborted_q <= 1'b0;
    end else if (job_go) begin
      asg_aborted_q <= 1'b0;
    end else if (abort_go) begin
      asg_aborted_q <= 1'b1;
    end
  end

  // Keep the base and pending copies of each port in a small RAM. The base
  // copy is written when pass 4 starts, the job being past its abort point,
  // and the pending copy when the job ends.
  wire port_init = (asg_state_q == ST_INIT) && (asg_count_q < PORT_ROWS);
  reg [PI:0] port_addr;
  reg [PS_W-1:0] port_wdata;
  always @(*) begin
    port_addr  = {job_port_q[PI-1:0], 1'b0};
    port_wdata = job_cur_q;
    if (port_init) begin
      port_addr  = asg_count_q[PI:0];
      port_wdata = {PS_W{1'b0}};
    end else if (job_go) begin
      port_addr = {start_port, port_apply_q[start_port]};
    end else if (port_commit) begin
      port_addr  = {job_port_q[PI-1:0], 1'b1};
      port_wdata = port_new;
    end
  end

  lr_spram #(
      .DEPTH(NROW),
      .WIDTH(PS_W)
  ) u_port_state (
      .clk(clk),
      .ram_ce(port_init || job_go || p4_go || port_commit),
      .ram_we(port_init || p4_go || port_commit),
      .ram_addr(port_addr),
      .ram_wdata(port_wdata),
      .ram_rdata(port_rdata)
  );

  // keep the map-use flags
  integer p;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_apply_q <= {NPORT{1'b0}};
      port_wrote_q <= {NPORT{1'b0}};
    end else begin
      for (p = 0; p < NPORT; p = p + 1) begin
        if (map_co_valid[p] && (port_wrote_q[p] || (p4_go && (job_port_q == p[LR_PORT_W-1:0])))) begin
          port_apply_q[p] <= map_co_used[p];
          port_wrote_q[p] <= 1'b0;
        end else if (p4_go && (job_port_q == p[LR_PORT_W-1:0])) begin
          port_wrote_q[p] <= 1'b1;
        end
      end
    end
  end

  // tables
  wire p1_write = p1_out_valid && job_map;
  wire x_write = p1_write || (pipe_wr_valid && (pipe_pass == LR_PASS_3));
  wire x_read = (asg_state_q == ST_P2) || (asg_state_q == ST_P4);
  wire y_write = pipe_wr_valid && (pipe_pass == LR_PASS_2);
  wire y_read = asg_state_q == ST_P3;
  wire state_write = pipe_wr_valid && (pipe_pass == LR_PASS_4);
  wire state_read = p1_valid_q[2] && job_map;
  wire [IW-1:0] wr_index = p1_out_valid ? p1_out_index : pipe_wr_index;
  wire [LR_SC_W-1:0] wr_scratch = p1_out_valid ? p1_out_rec : pipe_wr_scratch;

  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(LR_SC_W)
  ) u_scratch_x (
      .clk(clk),
      .ram_ce(x_write || x_read),
      .ram_we(x_write),
      .ram_addr(x_write ? wr_index : issue_index),
      .ram_wdata(wr_scratch),
      .ram_rdata(x_rdata)
  );

  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(LR_SC_W)
  ) u_scratch_y (
      .clk(clk),
      .ram_ce(y_write || y_read),
      .ram_we(y_write),
      .ram_addr(y_write ? wr_index : issue_index),
      .ram_wdata(wr_scratch),
      .ram_rdata(y_rdata)
  );

  genvar g;
  generate
    for (g = 0; g < NPORT; g = g + 1) begin : g_state
      wire sel = job_port_q == g[LR_PORT_W-1:0];
      wire init_write = asg_state_q == ST_INIT;
      wire ce = init_write || (sel && (state_write || state_read));
      lr_spram #(
          .DEPTH(NALLOC),
          .WIDTH(LR_AST_W)
      ) u_state (
          .clk(clk),
          .ram_ce(ce),
          .ram_we(init_write || state_write),
          .ram_addr(init_write ? asg_count_q[IW-1:0] : state_write ? wr_index : p1_index2_q),
          .ram_wdata(init_write ? {LR_AST_W{1'b0}} : wr_state),
          .ram_rdata(state_rdata[g*LR_AST_W+:LR_AST_W])
      );
    end
  endgenerate

  // outputs
  reg [2:0] pass_shown;
  always @(*) begin
    case (asg_state_q)
      ST_SETUP, ST_FBWAIT, ST_P1: pass_shown = LR_PASS_1;
      ST_P1WIN, ST_P1END: pass_shown = (asg_p1_seen_q && job_map) ? LR_PASS_2 : LR_PASS_1;
      ST_P2, ST_P2END, ST_POOL: pass_shown = LR_PASS_2;
      ST_P3, ST_P3END, ST_SPREAD, ST_SCAN, ST_PERIOD, ST_P4WAIT: pass_shown = LR_PASS_3;
      ST_P4, ST_P4END: pass_shown = LR_PASS_4;
      default: pass_shown = LR_PASS_IDLE;
    endcase
  end

  wire p1_record = p1_out_rec[LR_SC_VALID] && ((p1_out_rec[LR_SC_REG_LSB+:LR_WORD_W] != 0) ||
      (p1_out_rec[LR_SC_ANC_LSB+:LR_WORD_W] != 0));
  assign asg_gr_valid = (p1_out_valid && !job_map && p1_record) || pipe_gr_valid;
  assign asg_gr_data = p1_out_valid ? record_of(p1_out_index, p1_out_rec) : pipe_gr_data;
  assign asg_init_done = asg_init_q;
  assign asg_busy = (asg_state_q != ST_INIT) && (asg_state_q != ST_IDLE);
  assign asg_pass = pass_shown;
  assign asg_pass1_done = p1_valid_q[3] && (p1_index3_q == LAST_INDEX);
  assign asg_job_done = asg_job_done_q;
  assign asg_p1_rd = p1_read_q;
  assign asg_p1_port = ~p1_port_inv_q;
  assign asg_p1_bank = ~p1_bank_inv_q;
  assign asg_p1_index = {{(LR_ALLOC_W - IW) {1'b0}}, ~p1_index_inv_q};
  assign asg_plan_start = asg_plan_start_q;
  assign asg_plan_port = job_port_q;
  assign asg_plan_kind = job_kind_q;
  assign asg_plan_bank = job_bank_q;
  assign asg_plan_frame = job_frame_q;
  assign asg_plan_end = asg_plan_end_q;
  assign asg_ploam_drop_port = job_port_q;
  assign asg_ploam_drop_alloc = {{(LR_ALLOC_W - IW) {1'b0}}, drop_index};

  function automatic [LR_GR_W-1:0] record_of;
    input [IW-1:0] index;
    input [LR_SC_W-1:0] rec;
    begin
      record_of = {LR_GR_W{1'b0}};
      record_of[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = {{(LR_ALLOC_W - IW) {1'b0}}, index};
      record_of[LR_GR_ONU_LSB+:LR_ONU_W] = rec[LR_SC_ONU_LSB+:LR_ONU_W];
      record_of[LR_GR_PROF_LSB+:LR_PROF_W] = rec[LR_SC_PROF_LSB+:LR_PROF_W];
      record_of[LR_GR_SIZE_LSB+:LR_WORD_W] = rec[LR_SC_REG_LSB+:LR_WORD_W];
      record_of[LR_GR_ANCHOR_LSB+:LR_WORD_W] = rec[LR_SC_ANC_LSB+:LR_WORD_W];
      if (rec[LR_SC_ANC_LSB+:LR_WORD_W] != {LR_WORD_W{1'b0}}) begin
        record_of[LR_GR_SPREAD_LSB+:LR_SPREAD_W] = rec[LR_SC_SPREAD_LSB+:LR_SPREAD_W];
      end
      record_of[LR_GR_RREQ]  = !rec[LR_SC_TM];
      record_of[LR_GR_PLOAM] = rec[LR_SC_PLOAM];
    end
  endfunction

  // The engine does not use the DBA-cycle start flag of the job.
  wire asg_unused = job_dba_first;


endmodule
