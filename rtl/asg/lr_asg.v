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
    asg_ploam_drop_reason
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

  localparam integer IW = $clog2(NALLOC);
  localparam integer OH_W = 10;
  localparam integer PI = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer PS_W = LR_PS_W;
  localparam integer Q_W = LR_AS_Q_W;
  localparam integer REM_W = LR_AS_REM_W;
  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam integer PW = LR_AS_PH_W;
  localparam integer MW = LR_AS_MOVE_W;
  localparam integer NUM_W = LR_AS_BSUM_W + 10;
  localparam [IW-1:0] LAST_INDEX = {IW{1'b1}};
  localparam integer NROW = 2 * NPORT;
  localparam [IW:0] PORT_ROWS = NROW[IW:0];

  // sequencer states
  localparam [3:0] ST_INIT = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_SETUP = 4'd2;
  localparam [3:0] ST_FBWAIT = 4'd3;
  localparam [3:0] ST_P1 = 4'd4;
  localparam [3:0] ST_P1END = 4'd5;
  localparam [3:0] ST_P2 = 4'd6;
  localparam [3:0] ST_P2END = 4'd7;
  localparam [3:0] ST_DIVN = 4'd8;
  localparam [3:0] ST_P3 = 4'd9;
  localparam [3:0] ST_P3END = 4'd10;
  localparam [3:0] ST_DIVB = 4'd11;
  localparam [3:0] ST_P4WAIT = 4'd12;
  localparam [3:0] ST_P4 = 4'd13;
  localparam [3:0] ST_P4END = 4'd14;
  localparam [3:0] ST_DONE = 4'd15;

  reg  [          3:0] asg_state_q;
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

  // new port state
  reg  [       IW-1:0] new_r2_q;
  reg  [       IW-1:0] new_r3_q;
  reg  [       IW-1:0] new_r4_q;
  reg  [          2:0] new_period_q;
  reg  [      Q_W-1:0] new_qn_q;
  reg  [      Q_W-1:0] new_qb_q;
  reg  [    REM_W-1:0] new_mn_q;
  reg  [    REM_W-1:0] new_mb_q;

  // map-use flags and the port state read at the job start
  reg  [    NPORT-1:0] port_apply_q;
  wire [     PS_W-1:0] port_rdata;
  reg  [    NPORT-1:0] port_wrote_q;

  wire                 job_go = job_start && init_done && (asg_state_q == ST_IDLE);
  wire                 job_map = job_kind_q == LR_JOB_MAP;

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
    end else if (asg_state_q == ST_SETUP) begin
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

  wire [IW-1:0] cur_r2 = job_cur_q[LR_PS_R2_LSB+:IW];
  wire [IW-1:0] cur_r3 = job_cur_q[LR_PS_R3_LSB+:IW];
  wire [IW-1:0] cur_r4 = job_cur_q[LR_PS_R4_LSB+:IW];
  wire [2:0] cur_period = job_cur_q[LR_PS_E_LSB+:3];
  wire [Q_W-1:0] cur_qn = job_cur_q[LR_PS_QN_LSB+:Q_W];
  wire [Q_W-1:0] cur_qb = job_cur_q[LR_PS_QB_LSB+:Q_W];
  wire [REM_W-1:0] cur_mn = job_cur_q[LR_PS_MN_LSB+:REM_W];
  wire [REM_W-1:0] cur_mb = job_cur_q[LR_PS_MB_LSB+:REM_W];
  wire [2:0] cur_me = job_cur_q[LR_PS_ME_LSB+:3];
  wire [PW-1:0] cur_sn = job_cur_q[LR_PS_SN_LSB+:PW];
  wire [PW-1:0] cur_dn = job_cur_q[LR_PS_DN_LSB+:PW];
  wire [PW-1:0] cur_sb = job_cur_q[LR_PS_SB_LSB+:PW];
  wire [PW-1:0] cur_db = job_cur_q[LR_PS_DB_LSB+:PW];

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

  // ---------------------------------------------------------------------
  // Pipeline and divider
  // ---------------------------------------------------------------------

  wire pipe_idle;
  wire [CL_W-1:0] pipe_cl;
  wire [CNT_W-1:0] pipe_gl;
  wire [LR_AS_WSUM_W-1:0] pipe_wsum_n;
  wire [LR_AS_WSUM_W-1:0] pipe_wsum_b;
  wire [LR_AS_LSUM_W-1:0] pipe_lsum_n;
  wire [LR_AS_LSUM_W-1:0] pipe_lsum_b;
  wire [LR_AS_BSUM_W-1:0] pipe_bsum_n;
  wire [LR_AS_BSUM_W-1:0] pipe_bsum_b;
  wire [LR_AS_RSUM_W-1:0] pipe_rsum;
  wire pipe_bal_valid;
  wire pipe_bal_best;
  wire [PW-1:0] pipe_bal_phase;
  wire [LR_AS_CLM_W-1:0] pipe_bal_claim;
  wire [PW-1:0] bal_flip;
  wire [LR_WORD_W-1:0] sl_init;
  wire [LR_AS_NSH_W-1:0] pipe_nshare;
  wire pipe_cut_found;
  wire [IW-1:0] pipe_cut_index;
  wire wr_valid;
  wire [IW-1:0] wr_index;
  wire [LR_SC_W-1:0] wr_scratch;
  wire [LR_AST_W-1:0] wr_state;
  wire [LR_SC_W-1:0] x_rdata;
  wire [LR_SC_W-1:0] y_rdata;
  wire [NPORT*LR_AST_W-1:0] state_rdata;

  reg [2:0] pipe_pass;
  wire abort_go;
  wire pass_init;
  wire job_init = asg_state_q == ST_SETUP;
  wire bal_ready;
  wire port_commit;
  wire [IW-1:0] drop_index;

  // pass 1 read delay line
  reg [3:1] p1_valid_q;
  reg [IW-1:0] p1_index1_q;
  reg [IW-1:0] p1_index2_q;
  reg [IW-1:0] p1_index3_q;

  // scratch read delay
  reg rd_valid_q;
  reg [IW-1:0] rd_index_q;

  lr_asg_pipe #(
      .NALLOC(NALLOC),
      .NONU  (NONU)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_pass(pipe_pass),
      .pipe_kind(job_kind_q),
      .pipe_apply(job_apply_q),
      .pipe_frame(job_frame_q[PW-1:0]),
      .pipe_tag(job_tag_q),
      .pipe_period(cur_period),
      .pipe_cycle(job_cycle_q),
      .pipe_overhead(job_overhead_q),
      .pipe_qn_prev(cur_qn),
      .pipe_qb_prev(cur_qb),
      .pipe_qn_new(new_qn_q),
      .pipe_qb_new(new_qb_q),
      .pipe_job_init(job_init),
      .pipe_cl_init(setup_cl),
      .pipe_gl_init(setup_gl),
      .pipe_bl_init(setup_bl),
      .pipe_pass_init(pass_init),
      .pipe_sl_init(sl_init),
      .pipe_flush(abort_go),
      .pipe_onu_en(job_onu_en),
      .pipe_win_count(qwn_job_win_count),
      .p1_valid(p1_valid_q[3]),
      .p1_index(p1_index3_q),
      .p1_cfg(csr_p1_cfg),
      .p1_rpt_demand(rpt_p1_demand),
      .p1_tme_demand(tme_p1_demand),
      .p1_state(state_rdata[job_port_q*LR_AST_W+:LR_AST_W]),
      .p1_ploam(qwn_p1_flags[LR_QF_PLOAM]),
      .sc_valid(rd_valid_q),
      .sc_index(rd_index_q),
      .sc_rdata(pipe_pass == LR_PASS_3 ? y_rdata : x_rdata),
      .wr_valid(wr_valid),
      .wr_index(wr_index),
      .wr_scratch(wr_scratch),
      .wr_state(wr_state),
      .gr_valid(asg_gr_valid),
      .gr_data(asg_gr_data),
      .pipe_idle(pipe_idle),
      .pipe_cl(pipe_cl),
      .pipe_gl(pipe_gl),
      .pipe_wsum_n(pipe_wsum_n),
      .pipe_wsum_b(pipe_wsum_b),
      .pipe_lsum_n(pipe_lsum_n),
      .pipe_lsum_b(pipe_lsum_b),
      .pipe_bsum_n(pipe_bsum_n),
      .pipe_bsum_b(pipe_bsum_b),
      .pipe_rsum(pipe_rsum),
      .pipe_nshare(pipe_nshare),
      .pipe_cut_found(pipe_cut_found),
      .pipe_cut_index(pipe_cut_index),
      .pipe_bal_valid(pipe_bal_valid),
      .pipe_bal_best(pipe_bal_best),
      .pipe_bal_phase(pipe_bal_phase),
      .pipe_bal_claim(pipe_bal_claim),
      .pipe_bal_flip(bal_flip),
      .pipe_drop_valid(asg_ploam_drop_valid),
      .pipe_drop_index(drop_index),
      .pipe_drop_reason(asg_ploam_drop_reason)
  );

  wire issuing = (asg_state_q == ST_P1) || (asg_state_q == ST_P2) || (asg_state_q == ST_P3) ||
      (asg_state_q == ST_P4);
  wire last_issue = asg_count_q[IW-1:0] == LAST_INDEX;
  wire drained = pipe_idle && !rd_valid_q && (p1_valid_q == 3'd0);

  // class words left for sharing
  wire best_pass = (asg_state_q == ST_P3END) || (asg_state_q == ST_DIVB);
  wire signed [CL_W+1:0] share_words = $signed(
      {pipe_cl[CL_W-1], pipe_cl[CL_W-1], pipe_cl}
  ) - $signed(
      {{(CL_W + 2 - LR_AS_RSUM_W) {1'b0}}, pipe_rsum}
  ) - $signed(
      {{(CL_W + 2 - LR_AS_LSUM_W) {1'b0}}, best_pass ? pipe_lsum_b : pipe_lsum_n}
  );
  wire [LR_WORD_W-1:0] share_clip = (share_words <= 0) ? {LR_WORD_W{1'b0}} :
      (|share_words[CL_W:LR_WORD_W]) ? {LR_WORD_W{1'b1}} : share_words[LR_WORD_W-1:0];

  // register the class words, then the numerator, before the division starts
  reg [LR_WORD_W-1:0] share_clip_q;
  reg [Q_W-1:0] div_num_q;
  reg [LR_AS_WSUM_W-1:0] div_den_q;
  reg [1:0] div_prep_q;

  // numerator in 1/65,536 word, clamped to the divider width
  wire signed [LR_AS_BSUM_W-1:0] share_banked = best_pass ? pipe_bsum_b : pipe_bsum_n;
  wire signed [NUM_W-1:0] share_num = $signed(
      {{(NUM_W - LR_WORD_W - 16) {1'b0}}, share_clip_q, 16'd0}
  ) + $signed(
      {{(NUM_W - REM_W) {1'b0}}, best_pass ? cur_mb : cur_mn}
  ) - $signed(
      {share_banked[LR_AS_BSUM_W-1], share_banked[LR_AS_BSUM_W-1], share_banked, 8'd0}
  );
  wire share_num_big = share_num > $signed({{(NUM_W - Q_W) {1'b0}}, {Q_W{1'b1}}});
  wire [Q_W-1:0] div_num = (share_num <= 0) ? {Q_W{1'b0}} : share_num_big ? {Q_W{1'b1}} :
      share_num[Q_W-1:0];
  wire [LR_AS_WSUM_W-1:0] div_den = best_pass ? pipe_wsum_b : pipe_wsum_n;

  always @(posedge clk) begin
    share_clip_q <= share_clip;
    div_num_q <= div_num;
    div_den_q <= div_den;
  end

  wire div_skip = div_den_q == {LR_AS_WSUM_W{1'b0}};
  wire div_decide = ((asg_state_q == ST_DIVN) || (asg_state_q == ST_DIVB)) && (div_prep_q == 2'd1);
  wire div_start = div_decide && !div_skip;

  // keep the class words of each pass, passed on at once if the division is skipped
  reg [LR_WORD_W-1:0] share_n_q;
  reg [LR_WORD_W-1:0] share_b_q;
  always @(posedge clk) begin
    if (div_decide && (asg_state_q == ST_DIVN)) share_n_q <= share_clip_q;
    if (div_decide && (asg_state_q == ST_DIVB)) share_b_q <= share_clip_q;
  end
  assign sl_init = div_decide ? share_clip_q : (asg_state_q == ST_DIVN) ? share_n_q : share_b_q;

  // balance the phase groups of both classes
  wire bal_scan_start = (asg_state_q == ST_P2END) && drained;
  wire bal_scan_done;
  wire [PW-1:0] bal_new_sn;
  wire [PW-1:0] bal_new_dn;
  wire [MW-1:0] bal_new_an;
  wire [PW-1:0] bal_new_sb;
  wire [PW-1:0] bal_new_db;
  wire [MW-1:0] bal_new_ab;

  lr_asg_bal #(
      .NPORT(NPORT)
  ) u_bal (
      .clk(clk),
      .rst_n(rst_n),
      .bal_ready(bal_ready),
      .bal_port(job_port_q),
      .bal_frame(job_frame_q[PW-1:0]),
      .bal_lc_n(pipe_lsum_n),
      .bal_lc_b(pipe_lsum_b),
      .bal_commit(port_commit),
      .bal_clear(job_init),
      .bal_period(cur_period),
      .bal_enable(cur_period == cur_me),
      .bal_src_n(cur_sn),
      .bal_dst_n(cur_dn),
      .bal_amt_n(port_rdata[LR_PS_AN_LSB+:MW]),
      .bal_src_b(cur_sb),
      .bal_dst_b(cur_db),
      .bal_amt_b(port_rdata[LR_PS_AB_LSB+:MW]),
      .bal_valid(pipe_bal_valid),
      .bal_best(pipe_bal_best),
      .bal_phase(pipe_bal_phase),
      .bal_claim(pipe_bal_claim),
      .bal_flip(bal_flip),
      .bal_scan_start(bal_scan_start),
      .bal_scan_done(bal_scan_done),
      .bal_new_src_n(bal_new_sn),
      .bal_new_dst_n(bal_new_dn),
      .bal_new_amt_n(bal_new_an),
      .bal_new_src_b(bal_new_sb),
      .bal_new_dst_b(bal_new_db),
      .bal_new_amt_b(bal_new_ab)
  );
  wire div_done;
  wire div_busy;
  wire [Q_W-1:0] div_quot;
  wire [REM_W-1:0] div_rem;

  lr_asg_div #(
      .NUM_W(Q_W),
      .DEN_W(REM_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(div_start),
      .div_num(div_num_q),
      .div_den(div_den_q),
      .div_busy(div_busy),
      .div_done(div_done),
      .div_quot(div_quot),
      .div_rem(div_rem)
  );

  // service period for the next job, lowered only with half the descriptors spare
  wire [CNT_W-2:0] slots = pipe_gl[CNT_W-1] ? {(CNT_W - 1) {1'b0}} : pipe_gl[CNT_W-2:0];
  reg [2:0] period_fit;
  reg [2:0] period_spare;
  integer e;
  always @(*) begin
    period_fit   = 3'd6;
    period_spare = 3'd6;
    for (e = 6; e >= 0; e = e - 1) begin
      if ({{(CNT_W + 5 - LR_AS_NSH_W) {1'b0}}, pipe_nshare, 1'b0} <= ({7'd0, slots} << e)) begin
        period_fit = e[2:0];
      end
      if ({{(CNT_W + 4 - LR_AS_NSH_W) {1'b0}}, pipe_nshare, 2'b00} <= ({7'd0, slots} << e)) begin
        period_spare = e[2:0];
      end
    end
  end
  wire [2:0] period_next = (period_fit >= cur_period) ? period_fit :
      (period_spare < cur_period) ? period_spare : cur_period;

  // ---------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------

  wire abortable = (asg_state_q != ST_INIT) && (asg_state_q != ST_IDLE) &&
      (asg_state_q != ST_P4) && (asg_state_q != ST_P4END) && (asg_state_q != ST_DONE);
  assign abort_go = job_abort && abortable;
  wire p4_go = (asg_state_q == ST_P4WAIT) && !bpl_busy && !abort_go;
  wire fb_go = (asg_state_q == ST_FBWAIT) && !bpl_busy && !abort_go;
  assign pass_init = ((asg_state_q == ST_P1END) && drained && job_map) ||
      ((asg_state_q == ST_DIVN) && div_decide && div_skip) || ((asg_state_q == ST_DIVN) && div_done) ||
      p4_go;

  // current pass index
  reg [IW-1:0] issue_index;
  always @(*) begin
    case (asg_state_q)
      ST_P2:   issue_index = cur_r2 + asg_count_q[IW-1:0];
      ST_P3:   issue_index = cur_r3 + asg_count_q[IW-1:0];
      ST_P4:   issue_index = cur_r4 + asg_count_q[IW-1:0];
      default: issue_index = asg_count_q[IW-1:0];
    endcase
  end

  // step the job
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
      div_prep_q <= 2'd0;
      new_r2_q <= {IW{1'b0}};
      new_r3_q <= {IW{1'b0}};
      new_r4_q <= {IW{1'b0}};
      new_period_q <= 3'd0;
      new_qn_q <= {Q_W{1'b0}};
      new_qb_q <= {Q_W{1'b0}};
      new_mn_q <= {REM_W{1'b0}};
      new_mb_q <= {REM_W{1'b0}};
    end else begin
      asg_plan_start_q <= 1'b0;
      asg_plan_end_q   <= 1'b0;
      asg_job_done_q   <= 1'b0;
      if ((asg_state_q == ST_DIVN) || (asg_state_q == ST_DIVB)) begin
        if (div_prep_q != 2'd3) div_prep_q <= div_prep_q + 1'b1;
      end else begin
        div_prep_q <= 2'd0;
      end
      if (issuing) begin
        asg_count_q <= asg_count_q + 1'b1;
      end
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
            if (last_issue && bal_ready) begin
              asg_state_q <= ST_IDLE;
              asg_init_q  <= 1'b1;
            end
            asg_count_q <= asg_count_q + 1'b1;
          end
          ST_IDLE: begin
            asg_count_q   <= {(IW + 1) {1'b0}};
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
          ST_P1, ST_P2, ST_P3, ST_P4: begin
            if (last_issue) begin
              asg_state_q <= asg_state_q + 1'b1;
              asg_count_q <= {(IW + 1) {1'b0}};
            end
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
              new_period_q <= period_next;
              asg_state_q <= ST_DIVN;
            end
          end
          ST_DIVN: begin
            if (div_decide && div_skip) begin
              new_qn_q <= {Q_W{1'b0}};
              new_mn_q <= {REM_W{1'b0}};
              asg_state_q <= ST_P3;
            end else if (div_done) begin
              new_qn_q <= div_quot;
              new_mn_q <= div_rem;
              asg_state_q <= ST_P3;
            end
          end
          ST_P3END: begin
            if (drained) begin
              new_r3_q <= pipe_cut_found ? pipe_cut_index : cur_r3 + 1'b1;
              asg_state_q <= ST_DIVB;
            end
          end
          ST_DIVB: begin
            if (div_decide && div_skip) begin
              new_qb_q <= {Q_W{1'b0}};
              new_mb_q <= {REM_W{1'b0}};
              asg_state_q <= ST_P4WAIT;
            end else if (div_done) begin
              new_qb_q <= div_quot;
              new_mb_q <= div_rem;
              asg_state_q <= ST_P4WAIT;
            end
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
              new_r4_q <= pipe_cut_found ? pipe_cut_index : cur_r4 + 1'b1;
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
      ST_P2, ST_P2END, ST_DIVN: pipe_pass = LR_PASS_2;
      ST_P3, ST_P3END, ST_DIVB, ST_P4WAIT: pipe_pass = LR_PASS_3;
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

  // ---------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------

  wire [PS_W-1:0] port_new;
  assign port_new[LR_PS_R2_LSB+:10] = {{(10 - IW) {1'b0}}, new_r2_q};
  assign port_new[LR_PS_R3_LSB+:10] = {{(10 - IW) {1'b0}}, new_r3_q};
  assign port_new[LR_PS_R4_LSB+:10] = {{(10 - IW) {1'b0}}, new_r4_q};
  assign port_new[LR_PS_E_LSB+:3] = new_period_q;
  assign port_new[LR_PS_QN_LSB+:Q_W] = new_qn_q;
  assign port_new[LR_PS_QB_LSB+:Q_W] = new_qb_q;
  assign port_new[LR_PS_MN_LSB+:REM_W] = new_mn_q;
  assign port_new[LR_PS_MB_LSB+:REM_W] = new_mb_q;
  assign port_new[LR_PS_ME_LSB+:3] = cur_period;
  assign port_new[LR_PS_SN_LSB+:PW] = bal_new_sn;
  assign port_new[LR_PS_DN_LSB+:PW] = bal_new_dn;
  assign port_new[LR_PS_AN_LSB+:MW] = bal_new_an;
  assign port_new[LR_PS_SB_LSB+:PW] = bal_new_sb;
  assign port_new[LR_PS_DB_LSB+:PW] = bal_new_db;
  assign port_new[LR_PS_AB_LSB+:MW] = bal_new_ab;

  assign port_commit = (asg_state_q == ST_DONE) && asg_job_done_q && job_map && !asg_aborted_q;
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
  wire port_read = job_go;
  wire port_base_write = p4_go;
  reg [PI:0] port_addr;
  reg [PS_W-1:0] port_wdata;
  always @(*) begin
    port_addr  = {job_port_q[PI-1:0], 1'b0};
    port_wdata = job_cur_q;
    if (port_init) begin
      port_addr  = asg_count_q[PI:0];
      port_wdata = {PS_W{1'b0}};
    end else if (port_read) begin
      port_addr = {start_port, port_apply_q[start_port]};
    end else if (port_commit) begin
      port_addr  = {job_port_q[PI-1:0], 1'b1};
      port_wdata = port_new;
    end
  end

  lr_spram #(
      .DEPTH(2 * NPORT),
      .WIDTH(PS_W)
  ) u_port_state (
      .clk(clk),
      .ram_ce(port_init || port_read || port_base_write || port_commit),
      .ram_we(port_init || port_base_write || port_commit),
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

  // ---------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------

  wire x_write = wr_valid && ((pipe_pass == LR_PASS_1) || (pipe_pass == LR_PASS_3));
  wire x_read = (asg_state_q == ST_P2) || (asg_state_q == ST_P4);
  wire y_write = wr_valid && (pipe_pass == LR_PASS_2);
  wire y_read = asg_state_q == ST_P3;
  wire state_write = wr_valid && (pipe_pass == LR_PASS_4);
  wire state_read = p1_valid_q[2] && job_map;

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

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------

  reg [2:0] pass_shown;
  always @(*) begin
    case (asg_state_q)
      ST_SETUP, ST_FBWAIT, ST_P1: pass_shown = LR_PASS_1;
      ST_P1END: pass_shown = (asg_p1_seen_q && job_map) ? LR_PASS_2 : LR_PASS_1;
      ST_P2, ST_P2END, ST_DIVN: pass_shown = LR_PASS_2;
      ST_P3, ST_P3END, ST_DIVB, ST_P4WAIT: pass_shown = LR_PASS_3;
      ST_P4, ST_P4END: pass_shown = LR_PASS_4;
      default: pass_shown = LR_PASS_IDLE;
    endcase
  end

  assign asg_init_done = asg_init_q;
  assign asg_busy = (asg_state_q != ST_INIT) && (asg_state_q != ST_IDLE);
  assign asg_pass = pass_shown;
  assign asg_pass1_done = p1_valid_q[3] && (p1_index3_q == LAST_INDEX);
  assign asg_job_done = asg_job_done_q;
  assign asg_p1_rd = asg_state_q == ST_P1;
  assign asg_p1_port = job_port_q;
  assign asg_p1_bank = job_bank_q;
  assign asg_p1_index = {{(LR_ALLOC_W - IW) {1'b0}}, asg_count_q[IW-1:0]};
  assign asg_plan_start = asg_plan_start_q;
  assign asg_plan_port = job_port_q;
  assign asg_plan_kind = job_kind_q;
  assign asg_plan_bank = job_bank_q;
  assign asg_plan_frame = job_frame_q;
  assign asg_plan_end = asg_plan_end_q;
  assign asg_ploam_drop_port = job_port_q;
  assign asg_ploam_drop_alloc = {{(LR_ALLOC_W - IW) {1'b0}}, drop_index};

  // The frame-start flag of the job and the port configuration fields that
  // other units own are not needed by the engine.
  wire asg_unused = ^{job_dba_first, div_busy, start_pcfg, bal_scan_done};


endmodule
