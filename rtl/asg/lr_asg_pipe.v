// Assignment engine passes 2 to 4
module lr_asg_pipe #(
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256
) (
    clk,
    rst_n,
    pipe_pass,
    pipe_tag,
    pipe_overhead,
    pipe_job_init,
    pipe_cl_init,
    pipe_gl_init,
    pipe_bl_init,
    pipe_pass_init,
    pipe_flush,
    pipe_win_count,
    pipe_round,
    pipe_round_start,
    pipe_lap,
    pipe_scan,
    p1_charge,
    p1_charge_cost,
    p1_charge_desc,
    p1_charge_burst,
    p1_al,
    p1_ad,
    p1_ho,
    p1_hb,
    sc_valid,
    sc_index,
    sc_rdata,
    flag_re,
    flag_read_onu,
    flag_use_onu,
    flag_data,
    flag_we,
    flag_set,
    want_re,
    want_read_onu,
    want_use_onu,
    want_data,
    want_we,
    want_wdata,
    wr_valid,
    wr_index,
    wr_scratch,
    wr_state,
    gr_valid,
    gr_data,
    pipe_idle,
    pipe_cl,
    pipe_gl,
    pipe_bl,
    pipe_rsum,
    pipe_rsum2,
    pipe_rsum_every,
    pipe_sums,
    pipe_cut_found,
    pipe_cut_index,
    pipe_drop_valid,
    pipe_drop_index,
    pipe_drop_reason
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer IW = $clog2(NALLOC);
  localparam integer OW = $clog2(NONU);
  localparam integer OH_W = 10;
  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam integer DEF_W = LR_AS_DEF_W;
  localparam integer ACC_W = LR_AS_ACC_W;
  localparam integer Q_W = LR_AS_Q_W;
  localparam integer WD = LR_WORD_W;
  localparam integer K_W = LR_AS_K_W;
  localparam integer PROD_W = LR_AS_PROD_W;
  localparam integer MUL_W = Q_W + 16;
  localparam integer YW = WD + 3;
  localparam integer WS_W = LR_AS_WS_W;
  localparam integer ND_W = LR_AS_ND_W;
  localparam integer RM_W = LR_SC_RM_W;
  localparam signed [DEF_W-1:0] DEF_MAX = {1'b0, {(DEF_W - 1) {1'b1}}};
  localparam signed [DEF_W-1:0] DEF_MIN = {1'b1, {(DEF_W - 1) {1'b0}}};
  localparam integer ROUND_W = LR_RD_W;
  localparam integer CRP_W = WD + 2;

  // Clear the record fields that no later stage of any pass reads, so that
  // their flops drop out. The write-back then holds zeros in them.
  localparam [LR_SC_W-1:0] FIELD_BIT = {{(LR_SC_W - 1) {1'b0}}, 1'b1};
  localparam [LR_SC_W-1:0] SPARE_MASK = ((FIELD_BIT << (LR_SC_KIND_LSB - LR_SC_PI_LSB - LR_POLL_W)) -
      FIELD_BIT) << (LR_SC_PI_LSB + LR_POLL_W);
  localparam [LR_SC_W-1:0] LC_MASK = ((FIELD_BIT << WD) - FIELD_BIT) << LR_SC_LC_LSB;
  localparam [LR_SC_W-1:0] RM_MASK = ((FIELD_BIT << RM_W) - FIELD_BIT) << LR_SC_RM_LSB;
  localparam [LR_SC_W-1:0] LIVE_S2 = ~((FIELD_BIT << LR_SC_PD) | (FIELD_BIT << LR_SC_PA));
  localparam [LR_SC_W-1:0] LIVE_S4 = LIVE_S2 & ~(SPARE_MASK | (FIELD_BIT << LR_SC_LZ));
  localparam [LR_SC_W-1:0] LIVE_S6 = LIVE_S4 & ~(FIELD_BIT << LR_SC_PLREQ);
  localparam [LR_SC_W-1:0] LIVE_S7 = LIVE_S6 & ~(LC_MASK | RM_MASK);

  input wire clk;
  input wire rst_n;
  input wire [2:0] pipe_pass;
  input wire [LR_DTAG_W-1:0] pipe_tag;
  input wire [4*OH_W-1:0] pipe_overhead;
  input wire pipe_job_init;
  input wire [CL_W-1:0] pipe_cl_init;
  input wire [CNT_W-1:0] pipe_gl_init;
  input wire [CNT_W-1:0] pipe_bl_init;
  input wire pipe_pass_init;
  input wire pipe_flush;
  input wire [1:0] pipe_win_count;
  input wire [ROUND_W-1:0] pipe_round;
  input wire pipe_round_start;
  input wire [LR_LAP_W-1:0] pipe_lap;
  input wire [LR_SCAN_W-1:0] pipe_scan;
  input wire p1_charge;
  input wire [CL_W-1:0] p1_charge_cost;
  input wire [3:0] p1_charge_desc;
  input wire [3:0] p1_charge_burst;
  input wire [LR_AS_ASUM_W-1:0] p1_al;
  input wire [CNT_W-1:0] p1_ad;
  input wire [LR_AS_RSUM_W-1:0] p1_ho;
  input wire [CNT_W-1:0] p1_hb;
  input wire sc_valid;
  input wire [IW-1:0] sc_index;
  input wire [LR_SC_W-1:0] sc_rdata;
  output wire flag_re;
  output wire [OW-1:0] flag_read_onu;
  output wire [OW-1:0] flag_use_onu;
  input wire [LR_AF_W-1:0] flag_data;
  output wire flag_we;
  output wire [LR_AF_W-1:0] flag_set;
  output wire want_re;
  output wire [OW-1:0] want_read_onu;
  output wire [OW-1:0] want_use_onu;
  input wire [LR_WR_W-1:0] want_data;
  output wire want_we;
  output reg [LR_WR_W-1:0] want_wdata;
  output reg wr_valid;
  output reg [IW-1:0] wr_index;
  output reg [LR_SC_W-1:0] wr_scratch;
  output reg [LR_AST_W-1:0] wr_state;
  output reg gr_valid;
  output reg [LR_GR_W-1:0] gr_data;
  output wire pipe_idle;
  output wire [CL_W-1:0] pipe_cl;
  output wire [CNT_W-1:0] pipe_gl;
  output wire [CNT_W-1:0] pipe_bl;
  output wire [LR_AS_RSUM_W-1:0] pipe_rsum;
  output wire [LR_AS_RSUM_W-1:0] pipe_rsum2;
  output wire [LR_AS_RSUM_W-1:0] pipe_rsum_every;
  output wire [LR_SUMS_W-1:0] pipe_sums;
  output wire pipe_cut_found;
  output wire [IW-1:0] pipe_cut_index;
  output reg pipe_drop_valid;
  output reg [IW-1:0] pipe_drop_index;
  output reg [1:0] pipe_drop_reason;

  // Register the pass of the data in flight. The sequencer changes the pass
  // only with the pipeline drained and issues its first read in the cycle
  // of the change, so every stage sees the pass of its entry.
  reg pass2;
  reg pass3;
  reg pass4;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass2 <= 1'b0;
      pass3 <= 1'b0;
      pass4 <= 1'b0;
    end else begin
      pass2 <= pipe_pass == LR_PASS_2;
      pass3 <= pipe_pass == LR_PASS_3;
      pass4 <= pipe_pass == LR_PASS_4;
    end
  end

  // round context of the job
  wire [2:0] rd_e = pipe_round[LR_RD_E_LSB+:3];
  wire [6:0] rd_fl = pipe_round[LR_RD_FL_LSB+:7];
  wire [Q_W-1:0] rd_qn_prev = pipe_round[LR_RD_QNP_LSB+:Q_W];
  wire [Q_W-1:0] rd_qb_prev = pipe_round[LR_RD_QBP_LSB+:Q_W];
  wire [Q_W-1:0] rd_qn = pipe_round[LR_RD_QN_LSB+:Q_W];
  wire [Q_W-1:0] rd_qb = pipe_round[LR_RD_QB_LSB+:Q_W];
  wire [K_W-1:0] rd_k = pipe_round[LR_RD_K_LSB+:K_W];
  wire rd_f2 = pipe_round[LR_RD_F2];
  wire rd_f3 = pipe_round[LR_RD_F3];
  wire [OW-1:0] lap_ls = pipe_lap[LR_LAP_LS_LSB+:OW];
  wire [OW:0] lap_ld = pipe_lap[LR_LAP_LD_LSB+:OW+1];
  wire [OW:0] scan_nt = pipe_scan[LR_SCAN_NT_LSB+:OW+1];
  wire scan_cut = pipe_scan[LR_SCAN_CUT];
  wire [OW-1:0] scan_cuto = pipe_scan[LR_SCAN_CUTO_LSB+:OW];

  // job counters
  reg signed [CL_W-1:0] cl_q;
  reg signed [CNT_W-1:0] gl_q;
  reg signed [CNT_W-1:0] bl_q;
  reg signed [CNT_W-1:0] bd_q;
  reg [LR_AS_RSUM_W-1:0] rsum_q;
  reg [LR_AS_RSUM_W-1:0] rsum2_q;
  reg [LR_AS_RSUM_W-1:0] rsum_every_q;
  reg signed [CL_W-1:0] pr_q;
  reg signed [CNT_W-1:0] gd_q;
  reg cut_found_q;
  reg [IW-1:0] cut_index_q;

  // share words and descriptors left to the cut ONU in pass 4
  reg [WD-1:0] cw2_q;
  reg [WD-1:0] cw3_q;
  reg signed [CNT_W-1:0] cd2_q;
  reg signed [CNT_W-1:0] cd3_q;

  // Stage 1 works on the scratch read data as it leaves the RAM, so its
  // valid bit is sc_valid itself.
  reg [7:2] sv_q;
  reg [IW-1:0] s2_index_q, s3_index_q, s4_index_q, s5_index_q, s6_index_q, s7_index_q;
  reg [LR_SC_W-1:0] s2_rec_q, s3_rec_q, s4_rec_q, s5_rec_q, s6_rec_q, s7_rec_q;
  wire [LR_SC_W-1:0] s1_rec = sc_rdata;

  // advance the stage valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_q <= 6'd0;
    end else if (pipe_flush) begin
      sv_q <= 6'd0;
    end else begin
      sv_q <= {sv_q[6:2], sc_valid};
    end
  end

  // carry the record, dropping the fields that no later stage reads
  always @(posedge clk) begin
    s2_index_q <= sc_index;
    s3_index_q <= s2_index_q;
    s4_index_q <= s3_index_q;
    s5_index_q <= s4_index_q;
    s6_index_q <= s5_index_q;
    s7_index_q <= s6_index_q;
    s2_rec_q   <= s1_rec & LIVE_S2;
    s3_rec_q   <= s2_rec_q;
    s4_rec_q   <= s3_rec_q & LIVE_S4;
    s5_rec_q   <= s4_rec_q;
  end

  // stage 1: poll want and product operands
  wire s1_valid = s1_rec[LR_SC_VALID];
  wire s1_best = s1_rec[LR_SC_CLASS_LSB+1] & s1_rec[LR_SC_CLASS_LSB];
  wire [LR_WEIGHT_W-1:0] s1_wt = s1_rec[LR_SC_WT_LSB+:LR_WEIGHT_W];
  wire s1_poll = s1_rec[LR_SC_PD] && (s1_rec[LR_SC_REG_LSB+:WD] == {WD{1'b0}}) &&
      (s1_rec[LR_SC_ANC_LSB+:WD] == {WD{1'b0}}) && (s1_rec[LR_SC_AW_LSB+:WD] == {WD{1'b0}}) &&
      ((s1_rec[LR_SC_XR_LSB+:WD] != {WD{1'b0}}) || s1_rec[LR_SC_PA]);
  reg [WD-1:0] s1_mul_a;
  reg [Q_W-1:0] s1_mul_b;
  always @(*) begin
    s1_mul_a = {{(WD - LR_WEIGHT_W) {1'b0}}, s1_wt};
    if (pass2) begin
      s1_mul_b = s1_best ? rd_qb_prev : rd_qn_prev;
    end else if (pass3) begin
      s1_mul_b = s1_best ? rd_qb : rd_qn;
    end else begin
      s1_mul_a = s1_rec[LR_SC_WN_LSB+:WD];
      s1_mul_b = {{(Q_W - K_W) {1'b0}}, rd_k};
    end
  end

  // Stage 2 forms the partial products of WT x Q or WN x K. The high byte of
  // the first operand is zero but in pass 4, so its product takes K alone,
  // and pass 3 uses it for the FL x MX of the ER sum instead.
  wire [7:0] s1_hi_a = pass4 ? s1_mul_a[15:8] : {1'b0, rd_fl};
  wire [K_W-1:0] s1_hi_b = pass4 ? rd_k : {{(K_W - WD) {1'b0}}, s1_rec[LR_SC_MX_LSB+:WD]};
  reg [Q_W+7:0] s2_prod_lo_q;
  reg [K_W+7:0] s2_prod_hi_q;
  reg s2_poll_q;
  always @(posedge clk) begin
    s2_prod_lo_q <= booth_product(s1_mul_a[7:0], s1_mul_b);
    s2_prod_hi_q <= s1_hi_a * s1_hi_b;
    s2_poll_q <= s1_valid && s1_poll;
  end

  reg [MUL_W-1:0] s3_prod_q;
  reg [WD+6:0] s3_er_rate_q;
  reg s3_poll_q;
  always @(posedge clk) begin
    s3_prod_q <= {8'd0, s2_prod_lo_q} +
        (pass4 ? {{(Q_W - K_W) {1'b0}}, s2_prod_hi_q, 8'd0} : {MUL_W{1'b0}});
    s3_er_rate_q <= s2_prod_hi_q[WD+6:0];
    s3_poll_q <= s2_poll_q;
  end

  // stage 3: credit of pass 3, saturating at the deficit bound
  wire s3_sharing = s3_rec_q[LR_SC_VALID] && s3_rec_q[LR_SC_CLASS_LSB+1] &&
      (s3_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != {LR_WEIGHT_W{1'b0}});
  wire [1:0] s3_kind_in = s3_rec_q[LR_SC_KIND_LSB+:2];
  wire s3_lim = s3_rec_q[LR_SC_LIM];
  wire s3_lz = s3_rec_q[LR_SC_LZ];
  wire signed [DEF_W-1:0] s3_dz = s3_rec_q[LR_SC_D_LSB+:DEF_W];
  wire [WD-1:0] s3_dl2 = s3_rec_q[LR_SC_DL2_LSB+:WD];
  wire [PROD_W-1:0] s3_wq = s3_prod_q[PROD_W-1:0];
  wire s3_wq_half = |s3_prod_q[MUL_W-1:23];
  wire s3_lap_start = pass3 && pipe_round_start && (s3_kind_in == LR_KIND_LAP);
  wire [1:0] s3_kind = (s3_lap_start && !s3_lim && !s3_lz && s3_wq_half) ? LR_KIND_BIG : s3_kind_in;
  wire s3_cap_lim = pass3 && pipe_round_start && (s3_kind == LR_KIND_CAP) && s3_lim;

  // credit a limited entry of a class whose limits failed at most its weighted share
  wire [PROD_W-1:0] s3_lc = {{(PROD_W - WD - 8) {1'b0}}, s3_rec_q[LR_SC_LC_LSB+:WD], 8'd0};
  wire s3_failed = s3_rec_q[LR_SC_CLASS_LSB] ? rd_f3 : rd_f2;
  wire [PROD_W-1:0] s3_limited = (s3_failed && (s3_wq < s3_lc)) ? s3_wq : s3_lc;
  reg [PROD_W-1:0] s3_credit;
  always @(*) begin
    s3_credit = {PROD_W{1'b0}};
    if (s3_lap_start && (s3_kind == LR_KIND_LAP) && !s3_lz) begin
      s3_credit = s3_lim ? s3_limited : s3_wq;
    end
    if (s3_kind == LR_KIND_BIG) s3_credit = s3_wq >> rd_e;
    if (s3_cap_lim) s3_credit = {{(PROD_W - WD - 8) {1'b0}}, s3_dl2, 8'd0};
  end
  // Add the credit in the width of the deficit. A credit of 2^25 or more
  // takes any deficit past its bound, so its upper bits only saturate.
  wire signed [DEF_W-1:0] s3_frac = {{(DEF_W - 8) {1'b0}}, s3_dz[7:0]};
  wire signed [DEF_W-1:0] s3_base = (s3_cap_lim && (s3_dz > s3_frac)) ? s3_frac : s3_dz;
  wire s3_credit_big = |s3_credit[PROD_W-1:DEF_W];
  wire signed [DEF_W+1:0] s3_sum = {{2{s3_base[DEF_W-1]}}, s3_base} +
      $signed({2'b00, s3_credit[DEF_W-1:0]});
  wire s3_high = pass3 && s3_sharing &&
      (s3_credit_big || (s3_sum >= $signed({2'b00, DEF_MAX})));
  wire signed [DEF_W-1:0] s3_d1 = !pass3 ? s3_dz : s3_high ? DEF_MAX : s3_sum[DEF_W-1:0];
  wire [WD-1:0] s3_w0 = s3_lim ? s3_rec_q[LR_SC_WN_LSB+:WD] : s3_prod_q[31:16];

  // Test the credit of the previous round against rate and room here, and
  // keep of CRP only what the tests on DL2 need: its whole words, saturated
  // at 17 bits, and whether it has a fraction.
  wire [WD-1:0] s3_mx = s3_rec_q[LR_SC_MX_LSB+:WD];
  wire [RM_W-1:0] s3_rm = s3_rec_q[LR_SC_RM_LSB+:RM_W];
  wire [WD+5:0] s3_mx_period = {6'd0, s3_mx} << rd_e;
  wire s3_rate_below = {{(PROD_W - WD - 14) {1'b0}}, s3_mx_period, 8'd0} < s3_wq;
  wire s3_over = (s3_wq > {{(PROD_W - RM_W - 8) {1'b0}}, s3_rm, 8'd0}) || (|s3_wq[PROD_W-1:23]);
  wire [CRP_W-1:0] s3_crp = {
    (|s3_wq[PROD_W-1:WD+9]) ? {(WD + 1) {1'b1}} : s3_wq[WD+8:8], |s3_wq[7:0]
  };

  reg signed [DEF_W-1:0] s4_d1_q;
  reg [1:0] s4_kind_q;
  reg [WD-1:0] s4_w0_q;
  reg [CRP_W-1:0] s4_crp_q;
  reg [WD+6:0] s4_er_rate_q;
  reg s4_rate_below_q;
  reg s4_over_q;
  reg s4_poll_q;
  always @(posedge clk) begin
    s4_d1_q <= s3_d1;
    s4_kind_q <= s3_kind;
    s4_w0_q <= s3_w0;
    s4_crp_q <= s3_crp;
    s4_er_rate_q <= s3_er_rate_q;
    s4_rate_below_q <= s3_rate_below;
    s4_over_q <= s3_over;
    s4_poll_q <= s3_poll_q;
  end

  // stage 4: wants of every pass
  wire s4_sharing = s4_rec_q[LR_SC_VALID] && s4_rec_q[LR_SC_CLASS_LSB+1] &&
      (s4_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != {LR_WEIGHT_W{1'b0}});
  wire [WD-1:0] s4_limit = s4_rec_q[LR_SC_L_LSB+:WD];
  wire [WD-1:0] s4_mx = s4_rec_q[LR_SC_MX_LSB+:WD];
  wire [WD-1:0] s4_whole = s4_d1_q[DEF_W-1] ? {WD{1'b0}} : s4_d1_q[DEF_W-2:8];
  wire [WD-1:0] s4_mx_l = (s4_mx < s4_limit) ? s4_mx : s4_limit;
  wire [WD-1:0] s4_wh_l = (s4_whole < s4_limit) ? s4_whole : s4_limit;
  wire [WD-1:0] s4_all3 = (s4_whole < s4_mx_l) ? s4_whole : s4_mx_l;
  wire [OW-1:0] s4_onu = s4_rec_q[LR_SC_ONU_LSB+:OW];
  wire [OW-1:0] s4_lp = reverse(s4_onu);
  wire [OW-1:0] s4_from_ls = s4_lp - lap_ls;
  wire [OW-1:0] s4_pos = s4_from_ls - lap_ld[OW-1:0];
  wire s4_unpaid = {1'b0, s4_from_ls} >= lap_ld;
  wire s4_lap = s4_sharing && (s4_kind_q == LR_KIND_LAP);
  wire s4_taken = pass4 && s4_lap && ({1'b0, s4_pos} < scan_nt);
  wire s4_cut_onu = pass4 && s4_lap && !s4_taken && scan_cut && (s4_onu == scan_cuto);
  wire [WD-1:0] s4_wn = (pass3 && s4_lap && s4_unpaid) ? s4_wh_l : {WD{1'b0}};
  reg [WD-1:0] s4_want;
  always @(*) begin
    s4_want = {WD{1'b0}};
    if (pass2) begin
      if (s4_rec_q[LR_SC_VALID]) begin
        s4_want = s4_rec_q[LR_SC_AW_LSB+:WD] | {{(WD - 1) {1'b0}}, s4_poll_q};
      end
    end else if (pass3 && s4_sharing) begin
      if (s4_kind_q == LR_KIND_CAP) s4_want = s4_rec_q[LR_SC_LIM] ? s4_all3 : s4_mx_l;
      if (s4_kind_q == LR_KIND_BIG) s4_want = s4_all3;
    end else if (s4_taken || s4_cut_onu) begin
      s4_want = s4_w0_q;
    end
  end

  // cost every want of stage 5 with and without a burst overhead
  wire [WD-1:0] s4_aw = s4_rec_q[LR_SC_AW_LSB+:WD];
  wire [WD-1:0] s4_dl = s4_rec_q[LR_SC_DL_LSB+:WD];
  wire [WD-1:0] s4_xr = s4_rec_q[LR_SC_XR_LSB+:WD];
  wire [WD-1:0] s4_want_on = sv_q[4] ? s4_want : {WD{1'b0}};
  wire [WD-1:0] s4_want_pl = s4_aw + LR_PLOAM_WORDS[WD-1:0];
  wire [OH_W-1:0] s4_oh = pipe_overhead[(s4_rec_q[LR_SC_PROF_LSB+:LR_PROF_W])*OH_W+:OH_W];
  wire signed [YW-1:0] s4_aw_y = $signed({{(YW - WD) {1'b0}}, s4_aw});
  wire signed [YW-1:0] s4_oh_y = $signed({{(YW - OH_W) {1'b0}}, s4_oh});
  wire signed [YW-1:0] s4_want_y = $signed({{(YW - WD) {1'b0}}, s4_want_on});
  wire signed [YW-1:0] s4_pl_y = $signed({{(YW - WD) {1'b0}}, s4_want_pl});

  // Predict the every-frame kind of an entry that pass 2 leaves without a
  // grant, once with its PLOAM grant and once without, because the guard
  // decides the PLOAM grant only in stage 5. Without a grant DL2 and D0 are
  // known here, so the prediction repeats the rules of lr_asg_kind exactly.
  wire [LR_AS_W-1:0] s4_st = s4_rec_q[LR_SC_ST_LSB+:LR_AS_W];
  wire [1:0] s4_st_kind = s4_st[LR_AS_KIND_LSB+:2];
  wire s4_every_kept = (s4_st_kind == LR_KIND_BIG) ||
      ((s4_st_kind == LR_KIND_CAP) && !s4_st[LR_AS_LIM]);
  wire [RM_W-1:0] s4_rm = s4_rec_q[LR_SC_RM_LSB+:RM_W];
  wire [WD+5:0] s4_mx_period = {6'd0, s4_mx} << rd_e;
  wire signed [DEF_W-1:0] s4_def = s4_st[LR_AS_DEF_LSB+:DEF_W];
  wire signed [DEF_W:0] s4_def_pl = {s4_def[DEF_W-1], s4_def} - $signed(
      {{(DEF_W + 1 - WD - 8) {1'b0}}, LR_PLOAM_WORDS[WD-1:0], 8'd0}
  );
  wire s4_held = !s4_def[DEF_W-1] && s4_def[DEF_W-2];
  wire s4_held_pl = !s4_def_pl[DEF_W] && s4_def_pl[DEF_W-2];
  wire [WD-1:0] s4_dl_pl = (s4_dl > s4_aw) ? s4_dl - s4_aw : {WD{1'b0}};
  wire s4_every_base = pipe_round_start ? every_rule(
      s4_dl, s4_held, s4_rm, s4_mx_period, s4_crp_q, s4_rate_below_q, s4_over_q, rd_e != 3'd0
  ) : s4_every_kept;
  wire s4_every_pl = pipe_round_start ? every_rule(
      s4_dl_pl, s4_held_pl, s4_rm, s4_mx_period, s4_crp_q, s4_rate_below_q, s4_over_q, rd_e != 3'd0
  ) : s4_every_kept;

  reg signed [DEF_W-1:0] s5_d1_q;
  reg [1:0] s5_kind_q;
  reg [CRP_W+1:0] s5_crp_q;
  reg [WD+6:0] s5_er_rate_q;
  reg [WD-1:0] s5_whole_q;
  reg [WD-1:0] s5_wn_q;
  reg s5_member_q;
  reg s5_every_q;
  reg s5_cut_onu_q;
  reg s5_lapped_q;
  reg s5_poll_q;
  reg [WD-1:0] s5_want_q;
  reg [WD-1:0] s5_want_pl_q;
  reg [OH_W-1:0] s5_oh_q;
  reg s5_want_nz_q;
  reg s5_pl_nz_q;
  reg s5_pl_room_q;
  reg s5_reserve_pl_q;
  reg s5_reserve_base_q;
  reg s5_every_pl_q;
  reg s5_every_base_q;
  reg [OH_W:0] s5_pl_need_q;
  reg signed [YW-1:0] s5_want_oh_q;
  reg signed [YW-1:0] s5_pl_oh_q;
  reg signed [YW-1:0] s5_spent_want_q;
  reg signed [YW-1:0] s5_spent_want_oh_q;
  reg s5_pl_wrap_q;
  reg signed [YW-1:0] s5_aw_oh_q;
  always @(posedge clk) begin
    s5_d1_q <= s4_d1_q;
    s5_kind_q <= s4_kind_q;
    s5_crp_q <= {s4_over_q, s4_rate_below_q, s4_crp_q};
    s5_er_rate_q <= s4_er_rate_q;
    s5_whole_q <= s4_whole;
    s5_wn_q <= s4_wn;
    s5_member_q <= pass3 && s4_sharing && (s4_limit != {WD{1'b0}}) && !s4_kind_q[1];
    s5_every_q <= pass3 && s4_sharing && s4_kind_q[1];
    s5_cut_onu_q <= s4_cut_onu;
    s5_lapped_q <= s4_taken || s4_cut_onu;
    s5_poll_q <= s4_poll_q;
    s5_want_q <= s4_want_on;
    s5_want_pl_q <= s4_want_pl;
    s5_oh_q <= s4_oh;
    s5_want_nz_q <= s4_want_on != {WD{1'b0}};
    s5_pl_nz_q <= s4_want_pl != {WD{1'b0}};
    s5_pl_room_q <= s4_xr >= LR_PLOAM_WORDS[WD-1:0];
    s5_reserve_pl_q <= (s4_dl > s4_aw) && (s4_xr > LR_PLOAM_WORDS[WD-1:0]);
    s5_reserve_base_q <= (s4_dl != {WD{1'b0}}) && (s4_xr != {WD{1'b0}});
    s5_every_pl_q <= s4_every_pl;
    s5_every_base_q <= s4_every_base;
    s5_pl_need_q <= {1'b0, s4_oh} + LR_PLOAM_WORDS[OH_W:0];
    s5_want_oh_q <= s4_want_y + s4_oh_y;
    s5_pl_oh_q <= s4_pl_y + s4_oh_y;
    s5_spent_want_q <= s4_want_y - s4_aw_y;
    s5_spent_want_oh_q <= s4_want_y - s4_aw_y + s4_oh_y;
    s5_pl_wrap_q <= s4_want_pl < s4_aw;
    s5_aw_oh_q <= s4_aw_y + s4_oh_y;
  end

  // stage 5: poll room, cut-ONU words and the capacity and count guard
  wire [OW-1:0] s5_onu = s5_rec_q[LR_SC_ONU_LSB+:OW];
  wire [LR_AF_W-1:0] s5_flags = flag_data;
  wire s5_open = s5_flags[LR_AF_OPEN];
  wire s5_best = s5_rec_q[LR_SC_CLASS_LSB];
  wire s5_need_desc = s5_rec_q[LR_SC_REG_LSB+:WD] == {WD{1'b0}};
  wire s5_need_burst = !s5_open;
  wire [WD-1:0] s5_aw = s5_rec_q[LR_SC_AW_LSB+:WD];
  wire signed [CL_W-1:0] s5_oh_ext = $signed({{(CL_W - OH_W) {1'b0}}, s5_oh_q});
  wire signed [CL_W-1:0] s5_oh_new = s5_need_burst ? s5_oh_ext : {CL_W{1'b0}};

  // fit a PLOAM or poll grant beside the pending assured grants
  wire s5_burst_extra = s5_need_burst && !s5_flags[LR_AF_HOLD];
  wire s5_desc_extra = s5_need_desc && (s5_aw == {WD{1'b0}});
  wire s5_fit_counts = (gd_q >= $signed(
      {{(CNT_W - 1) {1'b0}}, s5_desc_extra}
  )) && (bd_q >= $signed(
      {{(CNT_W - 1) {1'b0}}, s5_burst_extra}
  ));
  wire s5_pl_free = s5_burst_extra ? (pr_q >= $signed(
      {{(CL_W - OH_W - 1) {1'b0}}, s5_pl_need_q}
  )) : (pr_q >= $signed(
      {{(CL_W - WD) {1'b0}}, LR_PLOAM_WORDS[WD-1:0]}
  ));
  wire s5_poll_free = s5_burst_extra ? (pr_q > s5_oh_ext) : (pr_q > 0);
  wire s5_ploam_ok = pass2 && s5_rec_q[LR_SC_PLOAM] && s5_fit_counts && s5_pl_room_q && s5_pl_free;
  wire s5_poll_ok = s5_poll_free && s5_fit_counts;
  wire s5_poll_only = pass2 && s5_poll_q && (s5_aw == {WD{1'b0}}) && !s5_ploam_ok;

  // pay the cut ONU only what the scan left it, non-assured first
  wire [WD-1:0] sl_q = s5_best ? cw3_q : cw2_q;
  wire signed [CNT_W-1:0] s5_cd = s5_best ? cd3_q : cd2_q;
  wire s5_cd_short = s5_cd < $signed({{(CNT_W - 1) {1'b0}}, s5_need_desc});
  wire s5_share_q = s5_cut_onu_q && !s5_cd_short;
  wire s5_trim = s5_share_q && (sl_q < s5_want_q);
  wire s5_poll_skip = (s5_poll_only && !s5_poll_ok) || (s5_cut_onu_q && s5_cd_short);
  reg [WD-1:0] s5_want_eff;
  reg s5_want_nz;
  always @(*) begin
    s5_want_eff = s5_want_q;
    s5_want_nz  = s5_want_nz_q;
    if (s5_trim) begin
      s5_want_eff = sl_q;
      s5_want_nz  = sl_q != {WD{1'b0}};
    end
    if (s5_poll_skip) begin
      s5_want_eff = {WD{1'b0}};
      s5_want_nz  = 1'b0;
    end
    if (s5_ploam_ok) begin
      s5_want_eff = s5_want_pl_q;
      s5_want_nz  = s5_pl_nz_q;
    end
  end
  wire s5_counts_ok = (gl_q >= $signed(
      {{(CNT_W - 1) {1'b0}}, s5_need_desc}
  )) && (bl_q >= $signed(
      {{(CNT_W - 1) {1'b0}}, s5_need_burst}
  ));

  // form the words left for every want at once
  wire signed [CL_W-1:0] s5_want_cost = s5_need_burst ? $signed(
      {{(CL_W - YW) {s5_want_oh_q[YW-1]}}, s5_want_oh_q}
  ) : $signed(
      {{(CL_W - WD) {1'b0}}, s5_want_q}
  );
  wire signed [CL_W-1:0] s5_pl_cost = s5_need_burst ? $signed(
      {{(CL_W - YW) {s5_pl_oh_q[YW-1]}}, s5_pl_oh_q}
  ) : $signed(
      {{(CL_W - WD) {1'b0}}, s5_want_pl_q}
  );
  wire signed [CL_W-1:0] s5_avail = cl_q - s5_oh_new;
  wire signed [CL_W-1:0] s5_left_want = cl_q - s5_want_cost;
  wire signed [CL_W-1:0] s5_left_pl = cl_q - s5_pl_cost;
  wire signed [CL_W-1:0] s5_left_trim = cl_q - $signed({{(CL_W - WD) {1'b0}}, sl_q}) - s5_oh_new;
  reg signed [CL_W-1:0] s5_left;
  always @(*) begin
    s5_left = s5_left_want;
    if (s5_trim) s5_left = s5_left_trim;
    if (s5_poll_skip) s5_left = s5_avail;
    if (s5_ploam_ok) s5_left = s5_left_pl;
  end
  wire s5_room_pos = s5_counts_ok && (s5_avail > 0);
  wire s5_room_short = s5_left < 0;
  wire [WD-1:0] s5_grant = !s5_room_pos ? {WD{1'b0}} : s5_room_short ? s5_avail[WD-1:0] : s5_want_eff;
  wire s5_take = sv_q[5] && s5_room_pos && (s5_room_short || s5_want_nz);
  wire s5_cut = sv_q[5] && (s5_room_pos ? s5_room_short : s5_want_nz);
  wire s5_count_cut = sv_q[5] && s5_every_q && s5_want_nz && !s5_counts_ok;

  // form the poll room after each outcome
  wire signed [CL_W-1:0] s5_aw_ext = $signed({{(CL_W - WD) {1'b0}}, s5_aw});
  wire signed [YW-1:0] s5_spent_want = s5_burst_extra ? s5_spent_want_oh_q : s5_spent_want_q;
  // The PLOAM want is AW + 12 in 16 bits, so beyond AW it spends 12, or
  // 12 - 2^16 where the sum wraps, and that plus the overhead with a burst.
  wire [WD-1:0] s5_spent_pl_low = s5_burst_extra ? {{(WD - OH_W - 1) {1'b0}}, s5_pl_need_q} :
      LR_PLOAM_WORDS[WD-1:0];
  wire signed [YW-1:0] s5_spent_pl = {{(YW - WD) {s5_pl_wrap_q}}, s5_spent_pl_low};
  wire signed [YW-1:0] s5_short_back = (s5_need_burst && s5_flags[LR_AF_HOLD]) ? s5_aw_oh_q : $signed(
      {{(YW - WD) {1'b0}}, s5_aw}
  );
  wire signed [CL_W-1:0] s5_pr_idle = pr_q + s5_aw_ext;
  wire signed [CL_W-1:0] s5_pr_want = pr_q - $signed(
      {{(CL_W - YW) {s5_spent_want[YW-1]}}, s5_spent_want}
  );
  wire signed [CL_W-1:0] s5_pr_pl = pr_q - $signed(
      {{(CL_W - YW) {s5_spent_pl[YW-1]}}, s5_spent_pl}
  );
  wire signed [CL_W-1:0] s5_pr_short = pr_q - cl_q + $signed(
      {{(CL_W - YW) {s5_short_back[YW-1]}}, s5_short_back}
  );
  wire signed [CL_W-1:0] s5_pr_next = !s5_take ? s5_pr_idle : s5_room_short ? s5_pr_short :
      s5_ploam_ok ? s5_pr_pl : s5_pr_want;

  // form the cut-ONU words left after each outcome
  wire [WD-1:0] s5_sl_short = sl_q - s5_avail[WD-1:0];
  wire [WD-1:0] s5_sl_full = s5_trim ? {WD{1'b0}} : sl_q - s5_want_q;
  wire [WD-1:0] s5_sl_next = !s5_take ? sl_q : s5_room_short ? s5_sl_short : s5_sl_full;

  // Reserve a sharing overhead, or release it when the burst opens. An
  // every-frame entry moves its ONU out of RS and RS(2) into RE. The flags are
  // never cleared inside a job, so EVF marks RSV and RSV2 as moved.
  wire s5_sharing = s5_rec_q[LR_SC_VALID] && s5_rec_q[LR_SC_CLASS_LSB+1] &&
      (s5_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != {LR_WEIGHT_W{1'b0}});
  wire [WD-1:0] s5_grant_core = s5_ploam_ok ? s5_aw : s5_grant;
  wire s5_open_new = s5_take && s5_need_burst;
  wire s5_reserve_on = sv_q[5] && pass2 && s5_sharing && s5_need_burst && !s5_take &&
      (s5_ploam_ok ? s5_reserve_pl_q : s5_reserve_base_q);
  wire s5_every_entry = s5_ploam_ok ? s5_every_pl_q : s5_every_base_q;
  wire s5_every_flag = s5_flags[LR_AF_EVF];
  wire s5_reserve_every = s5_reserve_on && s5_every_entry && !s5_every_flag;
  wire s5_reserve = s5_reserve_on && !s5_every_entry && !s5_every_flag && !s5_flags[LR_AF_RSV];
  wire s5_reserve2 = s5_reserve_on && !s5_every_entry && !s5_every_flag && !s5_best &&
      !s5_flags[LR_AF_RSV2];
  wire s5_release = (s5_open_new || s5_reserve_every) && s5_flags[LR_AF_RSV] && !s5_every_flag;
  wire s5_release2 = (s5_open_new || s5_reserve_every) && s5_flags[LR_AF_RSV2] && !s5_every_flag;
  wire s5_release_every = s5_open_new && s5_every_flag;

  // add the lap want to the ONU's row, and mark a lap member
  wire s5_wn_on = sv_q[5] && (s5_wn_q != {WD{1'b0}});
  wire s5_lim = s5_rec_q[LR_SC_LIM];
  wire s5_cap_lim = (s5_kind_q == LR_KIND_CAP) && s5_lim;
  wire s5_mem_new = sv_q[5] && s5_member_q && !s5_flags[LR_AF_MEM];
  wire [WS_W-1:0] s5_wn_ext = {{(WS_W - WD) {1'b0}}, s5_wn_q};

  always @(*) begin
    want_wdata = want_data;
    want_wdata[LR_WR_PRF_LSB+:LR_PROF_W] = s5_rec_q[LR_SC_PROF_LSB+:LR_PROF_W];
    if (s5_best) begin
      want_wdata[LR_WR_WS3_LSB+:WS_W] = want_data[LR_WR_WS3_LSB+:WS_W] + s5_wn_ext;
      if (s5_lim) want_wdata[LR_WR_WL3_LSB+:WS_W] = want_data[LR_WR_WL3_LSB+:WS_W] + s5_wn_ext;
      if (s5_need_desc) want_wdata[LR_WR_ND3_LSB+:ND_W] = want_data[LR_WR_ND3_LSB+:ND_W] + 1'b1;
    end else begin
      want_wdata[LR_WR_WS2_LSB+:WS_W] = want_data[LR_WR_WS2_LSB+:WS_W] + s5_wn_ext;
      if (s5_lim) want_wdata[LR_WR_WL2_LSB+:WS_W] = want_data[LR_WR_WL2_LSB+:WS_W] + s5_wn_ext;
      if (s5_need_desc) want_wdata[LR_WR_ND2_LSB+:ND_W] = want_data[LR_WR_ND2_LSB+:ND_W] + 1'b1;
    end
  end

  assign flag_re = sv_q[4];
  assign flag_read_onu = s4_onu;
  assign flag_use_onu = s5_onu;
  assign flag_set = {
    s5_reserve_every, s5_reserve2, s5_wn_on, s5_mem_new, s5_reserve, 1'b0, s5_open_new
  };
  assign flag_we = s5_wn_on || s5_mem_new || s5_reserve || s5_reserve2 || s5_reserve_every ||
      s5_open_new;
  assign want_re = sv_q[4] && pass3;
  assign want_read_onu = s4_onu;
  assign want_use_onu = s5_onu;
  assign want_we = s5_wn_on;

  reg signed [DEF_W-1:0] s6_d1_q;
  reg [1:0] s6_kind_q;
  reg [CRP_W+1:0] s6_crp_q;
  reg [WD+6:0] s6_er_rate_q;
  reg [WD-1:0] s6_whole_q;
  reg [WD-1:0] s6_wn_q;
  reg s6_lapped_q;
  reg s6_poll_q;
  reg [WD-1:0] s6_grant_q;
  reg [WD-1:0] s6_core_q;
  reg s6_ploam_q;
  always @(posedge clk) begin
    s6_rec_q <= s5_rec_q & LIVE_S6;
    s6_d1_q <= s5_d1_q;
    s6_kind_q <= s5_kind_q;
    s6_crp_q <= s5_crp_q;
    s6_er_rate_q <= s5_er_rate_q;
    s6_whole_q <= s5_whole_q;
    s6_wn_q <= s5_wn_q;
    s6_lapped_q <= s5_lapped_q;
    s6_poll_q <= s5_poll_only;
    s6_grant_q <= s5_grant;
    s6_core_q <= s5_grant_core;
    s6_ploam_q <= s5_ploam_ok;
  end

  // stage 6: limit of pass 2 and new deficits
  wire s6_valid = s6_rec_q[LR_SC_VALID];
  wire [WD-1:0] s6_reg = s6_rec_q[LR_SC_REG_LSB+:WD];
  wire [WD-1:0] s6_exg = s6_rec_q[LR_SC_EXG_LSB+:WD];
  wire [LR_AS_W-1:0] s6_st = s6_rec_q[LR_SC_ST_LSB+:LR_AS_W];
  wire [WD-1:0] s6_dl = s6_rec_q[LR_SC_DL_LSB+:WD];
  wire [WD-1:0] s6_xr = s6_rec_q[LR_SC_XR_LSB+:WD];
  wire [RM_W-1:0] s6_rm = s6_rec_q[LR_SC_RM_LSB+:RM_W];
  wire [WD-1:0] s6_pg = s6_ploam_q ? LR_PLOAM_WORDS[WD-1:0] :
      (s6_poll_q && (s6_xr != {WD{1'b0}})) ? s6_grant_q : {WD{1'b0}};
  wire [WD-1:0] s6_dl2 = (s6_dl > s6_core_q) ? s6_dl - s6_core_q : {WD{1'b0}};
  wire [WD-1:0] s6_xr2 = s6_xr - s6_pg;
  wire s6_sharing = s6_valid && s6_rec_q[LR_SC_CLASS_LSB+1] &&
      (s6_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != 8'd0);
  wire [WD-1:0] s6_l2 = !s6_sharing ? {WD{1'b0}} : (s6_dl2 < s6_xr2) ? s6_dl2 : s6_xr2;
  wire [WD-1:0] s6_lr = ({{(RM_W - WD) {1'b0}}, s6_dl2} < s6_rm) ? s6_dl2 : s6_rm[WD-1:0];

  // take the poll words of pass 2 off the deficit, down to its bound
  wire signed [DEF_W-1:0] s6_def = s6_st[LR_AS_DEF_LSB+:DEF_W];
  wire signed [DEF_W:0] s6_d0_full = {s6_def[DEF_W-1], s6_def} - $signed(
      {{(DEF_W + 1 - WD - 8) {1'b0}}, s6_pg, 8'd0}
  );
  wire signed [DEF_W-1:0] s6_d0 = (s6_d0_full < $signed({1'b1, DEF_MIN})) ? DEF_MIN :
      s6_d0_full[DEF_W-1:0];

  // settle the deficit of a grant of pass 3 or 4
  wire signed [DEF_W-1:0] s6_frac = {{(DEF_W - 8) {1'b0}}, s6_d1_q[7:0]};
  wire signed [DEF_W:0] s6_spent = {s6_d1_q[DEF_W-1], s6_d1_q} - $signed(
      {{(DEF_W + 1 - WD - 8) {1'b0}}, s6_grant_q, 8'd0}
  );
  wire [WD-1:0] s6_limit = s6_rec_q[LR_SC_L_LSB+:WD];
  wire [WD-1:0] s6_dl2_in = s6_rec_q[LR_SC_DL2_LSB+:WD];
  reg signed [DEF_W-1:0] s6_d2;
  always @(*) begin
    s6_d2 = s6_d1_q;
    if (pass3 && s6_kind_q[1]) begin
      s6_d2 = s6_frac;
      if (s6_kind_q == LR_KIND_CAP && s6_rec_q[LR_SC_LIM] && (s6_grant_q < s6_dl2_in)) begin
        s6_d2 = s6_spent[DEF_W-1:0];
      end
    end
    if (s6_lapped_q) s6_d2 = (s6_grant_q == s6_limit) ? s6_frac : s6_spent[DEF_W-1:0];
  end

  // words that the later frames of the round gain over this one
  wire [WD+6:0] s6_er_gain = rd_fl * s6_grant_q;

  reg [DEF_W-1:0] s7_d_q;
  reg [WD+6:0] s7_er_gain_q;
  reg [WD+6:0] s7_er_rate_q;
  reg [WD-1:0] s7_whole_q;
  reg s7_er_on_q;
  reg [CRP_W+1:0] s7_crp_q;
  reg s7_fits_q;
  reg signed [DEF_W-1:0] s7_d0_q;
  reg [WD-1:0] s7_lr_q;
  reg [1:0] s7_kind_q;
  always @(posedge clk) begin
    s7_rec_q <= s6_rec_q & LIVE_S7;
    s7_rec_q[LR_SC_REG_LSB+:WD] <= s6_reg + s6_grant_q;
    s7_d_q <= s6_d2;
    s7_er_gain_q <= s6_er_gain;
    s7_er_rate_q <= s6_er_rate_q;
    s7_whole_q <= s6_whole_q;
    s7_er_on_q <= pass3 && (s6_kind_q == LR_KIND_CAP) && s6_rec_q[LR_SC_LIM] && s6_sharing;
    s7_crp_q <= s6_crp_q;
    s7_fits_q <= {{(RM_W - WD) {1'b0}}, s6_dl2} <= s6_rm;
    s7_d0_q <= s6_d0;
    s7_lr_q <= s6_lr;
    s7_kind_q <= s6_kind_q;
    if (pass2) begin
      s7_rec_q[LR_SC_EXG_LSB+:WD] <= s6_pg;
      s7_rec_q[LR_SC_PLOAM] <= s6_ploam_q;
      s7_rec_q[LR_SC_L_LSB+:WD] <= s6_l2;
      s7_rec_q[LR_SC_DL2_LSB+:WD] <= s6_dl2;
    end else begin
      s7_rec_q[LR_SC_EXG_LSB+:WD] <= s6_exg + s6_grant_q;
    end
    if (pass3) s7_rec_q[LR_SC_WN_LSB+:WD] <= s6_wn_q;
  end

  // stage 7: kinds and pool terms of pass 2, writes and records
  wire s7_on = sv_q[7];
  wire s7_valid = s7_rec_q[LR_SC_VALID];
  wire s7_sharing = s7_valid && s7_rec_q[LR_SC_CLASS_LSB+1] &&
      (s7_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != {LR_WEIGHT_W{1'b0}});
  wire [WD-1:0] s7_reg = s7_rec_q[LR_SC_REG_LSB+:WD];
  wire [WD-1:0] s7_anc = s7_rec_q[LR_SC_ANC_LSB+:WD];
  wire s7_record = s7_valid && ((s7_reg != {WD{1'b0}}) || (s7_anc != {WD{1'b0}}));
  wire [LR_AS_W-1:0] s7_st = s7_rec_q[LR_SC_ST_LSB+:LR_AS_W];
  wire [LR_AS_CLASS_W-1:0] s7_class_terms;

  lr_asg_kind u_kind (
      .clk(clk),
      .rst_n(rst_n),
      .kind_init(pipe_job_init),
      .kind_on(s7_on && pass2),
      .kind_round_start(pipe_round_start),
      .kind_e(rd_e),
      .kind_rec(s7_rec_q),
      .kind_crp(s7_crp_q[CRP_W-1:0]),
      .kind_rate_below(s7_crp_q[CRP_W]),
      .kind_over(s7_crp_q[CRP_W+1]),
      .kind_fits(s7_fits_q),
      .kind_d0(s7_d0_q),
      .kind_lr(s7_lr_q),
      .kind_terms(s7_class_terms),
      .kind_sums(pipe_sums[LR_SUM_KIND_LSB+:LR_SUM_KIND_W])
  );
  wire [1:0] s7_job_kind = s7_class_terms[LR_AK_KIND_LSB+:2];
  wire s7_job_lim = s7_class_terms[LR_AK_LIM];
  wire s7_job_lz = s7_class_terms[LR_AK_LZ];
  wire signed [DEF_W-1:0] s7_dz = s7_class_terms[LR_AK_DZ_LSB+:DEF_W];

  // build the new entry state
  wire [ACC_W-1:0] s7_acc0 = (s7_st[LR_AS_TAG_LSB+:LR_DTAG_W] == pipe_tag) ?
      s7_st[LR_AS_ACC_LSB+:ACC_W] : {ACC_W{1'b0}};
  wire [LR_POLL_W:0] s7_age1 = {1'b0, s7_st[LR_AS_AGE_LSB+:LR_POLL_W]} + 1'b1;
  reg [LR_AS_W-1:0] s7_new;
  always @(*) begin
    s7_new = {LR_AS_W{1'b0}};
    s7_new[LR_AS_TAG_LSB+:LR_DTAG_W] = pipe_tag;
    if (s7_valid) begin
      s7_new[LR_AS_ACC_LSB+:ACC_W] = s7_acc0 + {{(ACC_W - WD) {1'b0}}, s7_rec_q[LR_SC_EXG_LSB+:WD]};
      if (!s7_rec_q[LR_SC_TM] && !s7_record) begin
        s7_new[LR_AS_AGE_LSB+:LR_POLL_W] = s7_age1[LR_POLL_W] ? {LR_POLL_W{1'b1}} :
            s7_age1[LR_POLL_W-1:0];
      end
      if (s7_sharing) begin
        s7_new[LR_AS_DEF_LSB+:DEF_W] = s7_d_q;
        s7_new[LR_AS_KIND_LSB+:2] = s7_rec_q[LR_SC_KIND_LSB+:2];
        s7_new[LR_AS_LIM] = s7_rec_q[LR_SC_LIM];
      end
    end
  end

  // write the job's kind, limit flag and deficit into the record
  reg [LR_SC_W-1:0] s7_write;
  always @(*) begin
    s7_write = s7_rec_q;
    if (pass2) begin
      s7_write[LR_SC_KIND_LSB+:2] = s7_job_kind;
      s7_write[LR_SC_LIM] = s7_job_lim;
      s7_write[LR_SC_LZ] = s7_job_lz;
      s7_write[LR_SC_D_LSB+:DEF_W] = s7_dz;
      s7_write[LR_SC_LC_LSB+:WD] = s7_class_terms[LR_AK_LC_LSB+:WD];
    end
    if (pass3) begin
      s7_write[LR_SC_KIND_LSB+:2] = s7_kind_q;
      s7_write[LR_SC_D_LSB+:DEF_W] = s7_d_q;
    end
  end

  // drive the table write and the grant record
  always @(*) begin
    wr_valid = s7_on;
    wr_index = s7_index_q;
    wr_scratch = s7_write;
    wr_state = {s7_new, s7_st};
    gr_valid = s7_on && pass4 && s7_record;
    gr_data = record_of(s7_index_q, s7_rec_q);
  end

  // drop a PLOAM request that no later job could grant
  wire s5_drop_invalid = !s5_rec_q[LR_SC_VALID];
  wire s5_drop_off = !s5_rec_q[LR_SC_PLOAM];
  wire s5_ploam_drop = sv_q[5] && pass2 && s5_rec_q[LR_SC_PLREQ] &&
      (s5_drop_invalid || s5_drop_off || !s5_pl_room_q);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_drop_valid <= 1'b0;
    end else begin
      pipe_drop_valid <= s5_ploam_drop && !pipe_flush;
    end
  end

  always @(posedge clk) begin
    if (s5_ploam_drop) begin
      pipe_drop_index <= s5_index_q;
      pipe_drop_reason <= s5_drop_invalid ? LR_AS_DROP_INVALID :
          s5_drop_off ? LR_AS_DROP_OFF : LR_AS_DROP_ROOM;
    end
  end

  // take two descriptors and two bursts per window when pass 2 starts
  // Apply a pass start one cycle after the sequencer gives it, still well
  // ahead of the pass's first entry in stage 5. This keeps the late abort
  // input, which the pass start depends on, off the counter paths.
  reg pass_init;
  reg p2_init;
  reg p4_init;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_init <= 1'b0;
      p2_init <= 1'b0;
      p4_init <= 1'b0;
    end else begin
      pass_init <= pipe_pass_init;
      p2_init <= pipe_pass_init && (pipe_pass == LR_PASS_1);
      p4_init <= pipe_pass_init && (pipe_pass == LR_PASS_3);
    end
  end
  wire signed [CNT_W-1:0] win_cost = $signed({{(CNT_W - 3) {1'b0}}, pipe_win_count, 1'b0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_q <= {CL_W{1'b0}};
      gl_q <= {CNT_W{1'b0}};
      bl_q <= {CNT_W{1'b0}};
    end else if (pipe_job_init) begin
      cl_q <= pipe_cl_init;
      gl_q <= pipe_gl_init;
      bl_q <= pipe_bl_init;
    end else if (p2_init) begin
      gl_q <= gl_q - win_cost;
      bl_q <= bl_q - win_cost;
    end else if (p1_charge) begin
      cl_q <= cl_q - $signed(p1_charge_cost);
      gl_q <= gl_q - $signed({{(CNT_W - 4) {1'b0}}, p1_charge_desc});
      bl_q <= bl_q - $signed({{(CNT_W - 4) {1'b0}}, p1_charge_burst});
    end else if (s5_take) begin
      cl_q <= s5_room_short ? {CL_W{1'b0}} : s5_left;
      if (s5_need_desc) gl_q <= gl_q - 1'b1;
      if (s5_need_burst) bl_q <= bl_q - 1'b1;
    end
  end

  // keep the poll room of pass 2 beside the words and descriptors left
  wire s5_desc_taken = s5_take && s5_need_desc;
  wire s5_desc_owed = (s5_aw != {WD{1'b0}}) && s5_need_desc;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_q <= {CNT_W{1'b0}};
    end else if (p2_init) begin
      bd_q <= bl_q - win_cost - $signed(p1_hb);
    end else if (sv_q[5] && pass2 && s5_rec_q[LR_SC_VALID] && s5_take && s5_burst_extra) begin
      bd_q <= bd_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_q <= {CL_W{1'b0}};
      gd_q <= {CNT_W{1'b0}};
    end else if (p2_init) begin
      pr_q <= cl_q - $signed(
          {{(CL_W - LR_AS_ASUM_W) {1'b0}}, p1_al}
      ) - $signed(
          {{(CL_W - LR_AS_RSUM_W) {1'b0}}, p1_ho}
      );
      gd_q <= gl_q - win_cost - $signed(p1_ad);
    end else if (sv_q[5] && pass2 && s5_rec_q[LR_SC_VALID]) begin
      pr_q <= s5_pr_next;
      if (s5_desc_owed && !s5_desc_taken) gd_q <= gd_q + 1'b1;
      if (s5_desc_taken && !s5_desc_owed) gd_q <= gd_q - 1'b1;
    end
  end

  // words and descriptors left to the cut ONU
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw2_q <= {WD{1'b0}};
      cw3_q <= {WD{1'b0}};
      cd2_q <= {CNT_W{1'b0}};
      cd3_q <= {CNT_W{1'b0}};
    end else if (p4_init) begin
      cw2_q <= pipe_scan[LR_SCAN_CW2_LSB+:WD];
      cw3_q <= pipe_scan[LR_SCAN_CW3_LSB+:WD];
      cd2_q <= pipe_scan[LR_SCAN_CD2_LSB+:CNT_W];
      cd3_q <= pipe_scan[LR_SCAN_CD3_LSB+:CNT_W];
    end else if (s5_share_q && sv_q[5] && s5_take) begin
      if (s5_best) begin
        cw3_q <= s5_sl_next;
        if (s5_need_desc) cd3_q <= cd3_q - 1'b1;
      end else begin
        cw2_q <= s5_sl_next;
        if (s5_need_desc) cd2_q <= cd2_q - 1'b1;
      end
    end
  end

  // note the first cut of pass 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_found_q <= 1'b0;
      cut_index_q <= {IW{1'b0}};
    end else if (pass_init) begin
      cut_found_q <= 1'b0;
    end else if (s5_cut && pass2 && !cut_found_q) begin
      cut_found_q <= 1'b1;
      cut_index_q <= s5_index_q;
    end
  end

  // reserve sharing overheads, release them as bursts open
  wire [LR_AS_RSUM_W-1:0] s5_oh_rsum = {{(LR_AS_RSUM_W - OH_W) {1'b0}}, s5_oh_q};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsum_q <= {LR_AS_RSUM_W{1'b0}};
    end else if (pipe_job_init) begin
      rsum_q <= {LR_AS_RSUM_W{1'b0}};
    end else if (s5_reserve) begin
      rsum_q <= rsum_q + s5_oh_rsum;
    end else if (s5_release) begin
      rsum_q <= rsum_q - s5_oh_rsum;
    end
  end

  // keep the part of the reserve that ONUs with a non-assured entry hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsum2_q <= {LR_AS_RSUM_W{1'b0}};
    end else if (pipe_job_init) begin
      rsum2_q <= {LR_AS_RSUM_W{1'b0}};
    end else if (s5_reserve2) begin
      rsum2_q <= rsum2_q + s5_oh_rsum;
    end else if (s5_release2) begin
      rsum2_q <= rsum2_q - s5_oh_rsum;
    end
  end

  // keep the every-frame reserve RE apart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsum_every_q <= {LR_AS_RSUM_W{1'b0}};
    end else if (pipe_job_init) begin
      rsum_every_q <= {LR_AS_RSUM_W{1'b0}};
    end else if (s5_reserve_every) begin
      rsum_every_q <= rsum_every_q + s5_oh_rsum;
    end else if (s5_release_every) begin
      rsum_every_q <= rsum_every_q - s5_oh_rsum;
    end
  end

  lr_asg_lapsum u_lapsum (
      .clk(clk),
      .rst_n(rst_n),
      .sum_init(pipe_job_init),
      .sum_on(sv_q[5]),
      .sum_pass3(pass3),
      .sum_wn(s5_wn_q),
      .sum_lim(s5_lim),
      .sum_first(!s5_flags[LR_AF_WANT]),
      .sum_open(s5_open),
      .sum_oh(s5_oh_q),
      .sum_member(s5_member_q),
      .sum_mem(s5_flags[LR_AF_MEM]),
      .sum_need_desc(s5_need_desc),
      .sum_count_cut(s5_count_cut),
      .sum_charged(s5_open_new && s5_cap_lim),
      .sum_er_on(sv_q[7] && s7_er_on_q),
      .sum_er_gain(s7_er_gain_q),
      .sum_er_rate(s7_er_rate_q),
      .sum_er_whole(s7_whole_q),
      .sum_out(pipe_sums[LR_SUM_LAP_LSB+:LR_SUM_LAP_W])
  );

  assign pipe_idle = (sv_q == 6'd0);
  assign pipe_cl = cl_q;
  assign pipe_gl = gl_q;
  assign pipe_bl = bl_q;
  assign pipe_rsum = rsum_q;
  assign pipe_rsum2 = rsum2_q;
  assign pipe_rsum_every = rsum_every_q;
  assign pipe_cut_found = cut_found_q;
  assign pipe_cut_index = cut_index_q;

  // The rest of the entry state reaches stage 7 unchanged, and a grant never
  // takes a deficit below its bound.
  wire pipe_unused = ^{s6_st[LR_AS_W-1:DEF_W], s6_spent[DEF_W]};

  // every-frame kind of a round's first job, as lr_asg_kind decides it
  function automatic every_rule;
    input [WD-1:0] dl2;
    input held;
    input [RM_W-1:0] rm;
    input [WD+5:0] mx_period;
    input [CRP_W-1:0] crp;
    input rate_below;
    input over;
    input period_long;
    reg lr_zero;
    reg limited;
    reg drains;
    begin
      lr_zero = (dl2 == {WD{1'b0}}) || (rm == {RM_W{1'b0}});
      limited = ({1'b0, dl2, 1'b0} < crp) && ({{(RM_W - WD) {1'b0}}, dl2} <= rm);
      drains = ({6'd0, dl2} < mx_period) && (dl2 != {WD{1'b1}});
      every_rule = !lr_zero && !held && !limited && (rate_below ? (period_long && !drains) : over);
    end
  endfunction

  // product of a byte and a quantum by radix-4 Booth digits
  function automatic [Q_W+7:0] booth_product;
    input [7:0] multiplier;
    input [Q_W-1:0] multiplicand;
    reg [10:0] digits;
    reg [Q_W+7:0] part;
    reg [Q_W+7:0] total;
    reg negative;
    integer digit;
    begin
      digits = {2'b00, multiplier, 1'b0};
      total = {(Q_W + 8) {1'b0}};
      for (digit = 0; digit < 5; digit = digit + 1) begin
        negative = digits[2*digit+2] && !(digits[2*digit+1] && digits[2*digit]);
        case (digits[2*digit+:3])
          3'b001, 3'b010, 3'b101, 3'b110: part = {8'd0, multiplicand};
          3'b011, 3'b100: part = {7'd0, multiplicand, 1'b0};
          default: part = {(Q_W + 8) {1'b0}};
        endcase
        total = total + ((negative ? ~part : part) << (2 * digit)) +
            ({{(Q_W + 7) {1'b0}}, negative} << (2 * digit));
      end
      booth_product = total;
    end
  endfunction

  // ONU index with its address bits reversed
  function automatic [OW-1:0] reverse;
    input [OW-1:0] onu;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < OW; bit_index = bit_index + 1) begin
        reverse[bit_index] = onu[OW-1-bit_index];
      end
    end
  endfunction

  function automatic [LR_GR_W-1:0] record_of;
    input [IW-1:0] index;
    input [LR_SC_W-1:0] rec;
    begin
      record_of = {LR_GR_W{1'b0}};
      record_of[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = {{(LR_ALLOC_W - IW) {1'b0}}, index};
      record_of[LR_GR_ONU_LSB+:LR_ONU_W] = rec[LR_SC_ONU_LSB+:LR_ONU_W];
      record_of[LR_GR_PROF_LSB+:LR_PROF_W] = rec[LR_SC_PROF_LSB+:LR_PROF_W];
      record_of[LR_GR_SIZE_LSB+:WD] = rec[LR_SC_REG_LSB+:WD];
      record_of[LR_GR_ANCHOR_LSB+:WD] = rec[LR_SC_ANC_LSB+:WD];
      if (rec[LR_SC_ANC_LSB+:WD] != {WD{1'b0}}) begin
        record_of[LR_GR_SPREAD_LSB+:LR_SPREAD_W] = rec[LR_SC_SPREAD_LSB+:LR_SPREAD_W];
      end
      record_of[LR_GR_RREQ]  = !rec[LR_SC_TM];
      record_of[LR_GR_PLOAM] = rec[LR_SC_PLOAM];
    end
  endfunction

endmodule
