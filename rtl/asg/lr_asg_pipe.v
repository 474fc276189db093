// Assignment engine allocation pipeline
module lr_asg_pipe #(
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256
) (
    clk,
    rst_n,
    pipe_pass,
    pipe_kind,
    pipe_apply,
    pipe_frame,
    pipe_tag,
    pipe_period,
    pipe_cycle,
    pipe_overhead,
    pipe_qn_prev,
    pipe_qb_prev,
    pipe_qn_new,
    pipe_qb_new,
    pipe_job_init,
    pipe_cl_init,
    pipe_gl_init,
    pipe_bl_init,
    pipe_pass_init,
    pipe_sl_init,
    pipe_flush,
    pipe_onu_en,
    pipe_win_count,
    p1_valid,
    p1_index,
    p1_cfg,
    p1_rpt_demand,
    p1_tme_demand,
    p1_state,
    p1_ploam,
    sc_valid,
    sc_index,
    sc_rdata,
    wr_valid,
    wr_index,
    wr_scratch,
    wr_state,
    gr_valid,
    gr_data,
    pipe_idle,
    pipe_cl,
    pipe_gl,
    pipe_wsum_n,
    pipe_wsum_b,
    pipe_lsum_n,
    pipe_lsum_b,
    pipe_bsum_n,
    pipe_bsum_b,
    pipe_rsum,
    pipe_nshare,
    pipe_cut_found,
    pipe_cut_index,
    pipe_bal_valid,
    pipe_bal_best,
    pipe_bal_phase,
    pipe_bal_claim,
    pipe_bal_flip,
    pipe_drop_valid,
    pipe_drop_index,
    pipe_drop_reason
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer IW = $clog2(NALLOC);
  localparam integer OW = $clog2(NONU);
  localparam integer OH_W = 10;

  input wire clk;
  input wire rst_n;
  input wire [2:0] pipe_pass;
  input wire pipe_kind;
  input wire pipe_apply;
  input wire [LR_AS_PH_W-1:0] pipe_frame;
  input wire [LR_DTAG_W-1:0] pipe_tag;
  input wire [2:0] pipe_period;
  input wire [LR_DBA_W-1:0] pipe_cycle;
  input wire [4*OH_W-1:0] pipe_overhead;
  input wire [LR_AS_Q_W-1:0] pipe_qn_prev;
  input wire [LR_AS_Q_W-1:0] pipe_qb_prev;
  input wire [LR_AS_Q_W-1:0] pipe_qn_new;
  input wire [LR_AS_Q_W-1:0] pipe_qb_new;
  input wire pipe_job_init;
  input wire [LR_AS_CL_W-1:0] pipe_cl_init;
  input wire [LR_AS_CNT_W-1:0] pipe_gl_init;
  input wire [LR_AS_CNT_W-1:0] pipe_bl_init;
  input wire pipe_pass_init;
  input wire [LR_WORD_W-1:0] pipe_sl_init;
  input wire pipe_flush;
  input wire [NONU-1:0] pipe_onu_en;
  input wire [1:0] pipe_win_count;
  input wire p1_valid;
  input wire [IW-1:0] p1_index;
  input wire [LR_CFG_W-1:0] p1_cfg;
  input wire [LR_OCC_W-1:0] p1_rpt_demand;
  input wire [LR_OCC_W-1:0] p1_tme_demand;
  input wire [LR_AST_W-1:0] p1_state;
  input wire p1_ploam;
  input wire sc_valid;
  input wire [IW-1:0] sc_index;
  input wire [LR_SC_W-1:0] sc_rdata;
  output reg wr_valid;
  output reg [IW-1:0] wr_index;
  output reg [LR_SC_W-1:0] wr_scratch;
  output reg [LR_AST_W-1:0] wr_state;
  output reg gr_valid;
  output reg [LR_GR_W-1:0] gr_data;
  output wire pipe_idle;
  output wire [LR_AS_CL_W-1:0] pipe_cl;
  output wire [LR_AS_CNT_W-1:0] pipe_gl;
  output wire [LR_AS_WSUM_W-1:0] pipe_wsum_n;
  output wire [LR_AS_WSUM_W-1:0] pipe_wsum_b;
  output wire [LR_AS_LSUM_W-1:0] pipe_lsum_n;
  output wire [LR_AS_LSUM_W-1:0] pipe_lsum_b;
  output wire [LR_AS_BSUM_W-1:0] pipe_bsum_n;
  output wire [LR_AS_BSUM_W-1:0] pipe_bsum_b;
  output wire [LR_AS_RSUM_W-1:0] pipe_rsum;
  output wire [LR_AS_NSH_W-1:0] pipe_nshare;
  output wire pipe_cut_found;
  output wire [IW-1:0] pipe_cut_index;
  output wire pipe_bal_valid;
  output wire pipe_bal_best;
  output wire [LR_AS_PH_W-1:0] pipe_bal_phase;
  output wire [LR_AS_CLM_W-1:0] pipe_bal_claim;
  input wire [LR_AS_PH_W-1:0] pipe_bal_flip;
  output reg pipe_drop_valid;
  output reg [IW-1:0] pipe_drop_index;
  output reg [1:0] pipe_drop_reason;

  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam integer DEF_W = LR_AS_DEF_W;
  localparam integer ACC_W = LR_AS_ACC_W;
  localparam integer Q_W = LR_AS_Q_W;
  localparam integer WD = LR_WORD_W;
  localparam integer PW = LR_AS_PH_W;
  localparam integer AS_W = LR_AS_ASUM_W;
  localparam integer PROD_W = LR_WEIGHT_W + Q_W;
  localparam integer CLM_W = LR_AS_CLM_W;
  localparam integer YW = WD + 3;
  localparam [WD-1:0] WORD_MAX = {WD{1'b1}};
  localparam signed [DEF_W-1:0] DEF_MAX = {1'b0, {(DEF_W - 1) {1'b1}}};
  localparam signed [DEF_W-1:0] DEF_MIN = {1'b1, {(DEF_W - 1) {1'b0}}};
  localparam signed [DEF_W:0] ROUND_HALF = 128;

  // job counters
  reg signed [        CL_W-1:0] cl_q;
  reg signed [       CNT_W-1:0] gl_q;
  reg signed [       CNT_W-1:0] bl_q;
  reg        [LR_AS_RSUM_W-1:0] ho_q;
  reg signed [       CNT_W-1:0] hb_q;
  reg signed [       CNT_W-1:0] bd_q;
  reg        [LR_AS_WSUM_W-1:0] wsum_n_q;
  reg        [LR_AS_WSUM_W-1:0] wsum_b_q;
  reg        [LR_AS_LSUM_W-1:0] lsum_n_q;
  reg        [LR_AS_LSUM_W-1:0] lsum_b_q;
  reg signed [LR_AS_BSUM_W-1:0] bsum_n_q;
  reg signed [LR_AS_BSUM_W-1:0] bsum_b_q;
  reg        [LR_AS_RSUM_W-1:0] rsum_q;
  reg        [        AS_W-1:0] al_q;
  reg signed [       CNT_W-1:0] ad_q;
  reg signed [        CL_W-1:0] pr_q;
  reg signed [       CNT_W-1:0] gd_q;
  reg        [          WD-1:0] sl_q;
  reg signed [             8:0] carry_q;
  reg        [ LR_AS_NSH_W-1:0] nshare_q;
  reg                           cut_found_q;
  reg        [          IW-1:0] cut_index_q;


  // ---------------------------------------------------------------------
  // Pass 1
  // ---------------------------------------------------------------------

  reg                           q1_valid_q;
  reg        [          IW-1:0] q1_index_q;
  reg        [    LR_CFG_W-1:0] q1_cfg_q;
  reg        [    LR_OCC_W-1:0] q1_rpt_q;
  reg        [    LR_OCC_W-1:0] q1_tme_q;
  reg        [    LR_AST_W-1:0] q1_state_q;
  reg                           q1_ploam_q;

  // capture the pass 1 reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= 1'b0;
    end else begin
      q1_valid_q <= p1_valid && !pipe_flush;
    end
  end

  always @(posedge clk) begin
    if (p1_valid) begin
      q1_index_q <= p1_index;
      q1_cfg_q   <= p1_cfg;
      q1_rpt_q   <= p1_rpt_demand;
      q1_tme_q   <= p1_tme_demand;
      q1_state_q <= p1_state;
      q1_ploam_q <= p1_ploam;
    end
  end

  wire q1_cvalid = q1_cfg_q[LR_CFG_VALID];
  wire [LR_CLASS_W-1:0] q1_class = q1_cfg_q[LR_CFG_CLASS_LSB+:LR_CLASS_W];
  wire q1_tm = q1_cfg_q[LR_CFG_TM];
  wire [LR_ONU_W-1:0] q1_onu = q1_cfg_q[LR_CFG_ONU_LSB+:LR_ONU_W];
  wire [LR_PROF_W-1:0] q1_prof = q1_cfg_q[LR_CFG_PROF_LSB+:LR_PROF_W];
  wire [LR_SPREAD_W-1:0] q1_spread = q1_cfg_q[LR_CFG_SPREAD_LSB+:LR_SPREAD_W];
  wire [LR_WEIGHT_W-1:0] q1_wt = q1_cfg_q[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W];
  wire [LR_POLL_W-1:0] q1_poll = q1_cfg_q[LR_CFG_POLL_LSB+:LR_POLL_W];
  wire [WD-1:0] q1_fixed_cfg = q1_cfg_q[LR_CFG_FIXED_LSB+:WD];
  wire [WD-1:0] q1_assured = q1_cfg_q[LR_CFG_ASSURED_LSB+:WD];
  wire [WD-1:0] q1_max = q1_cfg_q[LR_CFG_MAX_LSB+:WD];
  wire [LR_AS_W-1:0] q1_st = pipe_apply ? q1_state_q[LR_AST_W-1:LR_AS_W] : q1_state_q[LR_AS_W-1:0];

  // skip the allocations of disabled ONUs in a map job
  wire q1_off = (pipe_kind == LR_JOB_MAP) && !pipe_onu_en[q1_onu[OW-1:0]];
  wire [WD-1:0] q1_fixed = q1_off ? {WD{1'b0}} : q1_fixed_cfg;

  // select demand and fixed words
  wire [LR_OCC_W-1:0] q1_occ = q1_tm ? q1_tme_q : q1_rpt_q;
  wire [WD-1:0] q1_dm = q1_off ? {WD{1'b0}} : (|q1_occ[LR_OCC_W-1:WD]) ? WORD_MAX : q1_occ[WD-1:0];
  wire q1_has_fixed = q1_cvalid && (q1_fixed != {WD{1'b0}});
  wire q1_spread_on = q1_spread != LR_SPREAD_NONE;
  wire [WD-1:0] q1_reg = (q1_has_fixed && !q1_spread_on) ? q1_fixed : {WD{1'b0}};
  wire [WD-1:0] q1_anc = (q1_has_fixed && q1_spread_on) ? q1_fixed : {WD{1'b0}};
  wire [3:0] q1_count = 4'd1 << q1_spread;
  wire [OH_W-1:0] q1_oh = pipe_overhead[(q1_prof)*OH_W+:OH_W];

  // cost the fixed grant both ways, the ONU flags being read for stage 2
  wire [CL_W-1:0] q1_cost_open = q1_spread_on ? {{(CL_W - WD) {1'b0}}, q1_fixed} +
      ({{(CL_W - OH_W) {1'b0}}, q1_oh} << q1_spread) : {{(CL_W - WD) {1'b0}}, q1_fixed};
  wire [CL_W-1:0] q1_cost_new = {{(CL_W - WD) {1'b0}}, q1_fixed} + {{(CL_W - OH_W) {1'b0}}, q1_oh};
  wire [3:0] q1_slots = q1_spread_on ? q1_count : 4'd1;

  // form the pass 1 quantities
  wire [WD-1:0] q1_dl = (q1_dm > q1_fixed) ? q1_dm - q1_fixed : {WD{1'b0}};
  wire [WD-1:0] q1_mf = (q1_max > q1_fixed) ? q1_max - q1_fixed : {WD{1'b0}};
  wire [WD:0] q1_fa = {1'b0, q1_fixed} + {1'b0, q1_assured};
  wire [WD-1:0] q1_mfa = ({1'b0, q1_max} > q1_fa) ? q1_max - q1_fa[WD-1:0] : {WD{1'b0}};
  wire [ACC_W-1:0] q1_acc0 = (q1_st[LR_AS_TAG_LSB+:LR_DTAG_W] == pipe_tag) ?
      q1_st[LR_AS_ACC_LSB+:ACC_W] : {ACC_W{1'b0}};
  wire [LR_POLL_W:0] q1_age1 = {1'b0, q1_st[LR_AS_AGE_LSB+:LR_POLL_W]} + 1'b1;
  wire q1_pd = !q1_tm && !q1_off && (q1_poll != {LR_POLL_W{1'b0}}) &&
      (q1_age1 >= {1'b0, q1_poll}) && (pipe_kind == LR_JOB_MAP);

  reg q2_valid_q;
  reg [IW-1:0] q2_index_q;
  reg [LR_SC_W-1:0] q2_rec_q;
  reg [WD-1:0] q2_dl_q;
  reg [WD-1:0] q2_mf_q;
  reg [WD-1:0] q2_assured_q;
  reg [WD-1:0] q2_mfa_q;
  reg [ACC_W-1:0] q2_acc0_q;
  reg q2_fixed_q;
  reg q2_spread_q;
  reg [CL_W-1:0] q2_cost_open_q;
  reg [CL_W-1:0] q2_cost_new_q;
  reg [3:0] q2_slots_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q2_valid_q <= 1'b0;
    end else begin
      q2_valid_q <= q1_valid_q && !pipe_flush;
    end
  end

  always @(posedge clk) begin
    if (q1_valid_q) begin
      q2_index_q <= q1_index_q;
      q2_rec_q <= {LR_SC_W{1'b0}};
      q2_rec_q[LR_SC_VALID] <= q1_cvalid;
      q2_rec_q[LR_SC_CLASS_LSB+:LR_CLASS_W] <= q1_class;
      q2_rec_q[LR_SC_TM] <= q1_tm;
      q2_rec_q[LR_SC_ONU_LSB+:LR_ONU_W] <= q1_onu;
      q2_rec_q[LR_SC_PROF_LSB+:LR_PROF_W] <= q1_prof;
      q2_rec_q[LR_SC_SPREAD_LSB+:LR_SPREAD_W] <= q1_spread;
      q2_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] <= q1_wt;
      q2_rec_q[LR_SC_REG_LSB+:WD] <= q1_reg;
      q2_rec_q[LR_SC_ANC_LSB+:WD] <= q1_anc;
      q2_rec_q[LR_SC_ST_LSB+:LR_AS_W] <= q1_st;
      q2_rec_q[LR_SC_PD] <= q1_cvalid && q1_pd;
      q2_rec_q[LR_SC_PLOAM] <= q1_cvalid && q1_ploam_q && !q1_off && (pipe_kind == LR_JOB_MAP);
      q2_rec_q[LR_SC_PLREQ] <= q1_ploam_q && (pipe_kind == LR_JOB_MAP);
      q2_dl_q <= q1_dl;
      q2_mf_q <= q1_mf;
      q2_assured_q <= q1_assured;
      q2_mfa_q <= q1_mfa;
      q2_acc0_q <= q1_acc0;
      q2_fixed_q <= q1_has_fixed;
      q2_spread_q <= q1_spread_on;
      q2_cost_open_q <= q1_cost_open;
      q2_cost_new_q <= q1_cost_new;
      q2_slots_q <= q1_slots;
    end
  end

  // limit assured and excess words
  wire [WD-1:0] q2_aw1 = (q2_dl_q < q2_assured_q) ? q2_dl_q : q2_assured_q;
  wire [WD-1:0] q2_aw = (q2_aw1 < q2_mf_q) ? q2_aw1 : q2_mf_q;
  wire [WD+LR_DBA_W-1:0] q2_room = q2_mfa_q * pipe_cycle;
  wire [WD+LR_DBA_W:0] q2_xr_full = {1'b0, q2_room} - {{(WD + LR_DBA_W + 1 - ACC_W) {1'b0}}, q2_acc0_q};
  wire [WD-1:0] q2_xr = q2_xr_full[WD+LR_DBA_W] ? {WD{1'b0}} :
      (|q2_xr_full[WD+LR_DBA_W-1:WD]) ? WORD_MAX : q2_xr_full[WD-1:0];

  reg q3_valid_q;
  reg [IW-1:0] q3_index_q;
  reg [LR_SC_W-1:0] q3_rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q3_valid_q <= 1'b0;
    end else begin
      q3_valid_q <= q2_valid_q && !pipe_flush;
    end
  end

  always @(posedge clk) begin
    if (q2_valid_q) begin
      q3_index_q <= q2_index_q;
      q3_rec_q <= q2_rec_q;
      q3_rec_q[LR_SC_DL_LSB+:WD] <= q2_rec_q[LR_SC_VALID] ? q2_dl_q : {WD{1'b0}};
      q3_rec_q[LR_SC_AW_LSB+:WD] <= q2_rec_q[LR_SC_VALID] ? q2_aw : {WD{1'b0}};
      q3_rec_q[LR_SC_XR_LSB+:WD] <= q2_rec_q[LR_SC_VALID] ? q2_xr : {WD{1'b0}};
      q3_rec_q[LR_SC_PA] <= (q2_assured_q != {WD{1'b0}}) && (q2_mf_q != {WD{1'b0}});
    end
  end

  // ---------------------------------------------------------------------
  // Passes 2 to 4
  // ---------------------------------------------------------------------

  wire pass2 = pipe_pass == LR_PASS_2;
  wire pass3 = pipe_pass == LR_PASS_3;
  wire pass4 = pipe_pass == LR_PASS_4;

  reg [7:1] sv_q;
  reg [IW-1:0] s1_index_q, s2_index_q, s3_index_q, s4_index_q, s5_index_q, s6_index_q, s7_index_q;
  reg [LR_SC_W-1:0] s1_rec_q, s2_rec_q, s3_rec_q, s4_rec_q, s5_rec_q, s6_rec_q, s7_rec_q;

  // advance the stage valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_q <= 7'd0;
    end else if (pipe_flush) begin
      sv_q <= 7'd0;
    end else begin
      sv_q <= {sv_q[6:1], sc_valid};
    end
  end

  // register the scratch read
  always @(posedge clk) begin
    s1_index_q <= sc_index;
    s1_rec_q   <= sc_rdata;
    s2_index_q <= s1_index_q;
    s3_index_q <= s2_index_q;
    s4_index_q <= s3_index_q;
    s5_index_q <= s4_index_q;
    s6_index_q <= s5_index_q;
    s7_index_q <= s6_index_q;
    s2_rec_q   <= s1_rec_q;
    s3_rec_q   <= s2_rec_q;
    s4_rec_q   <= s3_rec_q;
    s5_rec_q   <= s4_rec_q;
  end

  // stage 1: poll want and first product half
  wire s1_valid = s1_rec_q[LR_SC_VALID];
  wire [LR_CLASS_W-1:0] s1_class = s1_rec_q[LR_SC_CLASS_LSB+:LR_CLASS_W];
  wire [LR_WEIGHT_W-1:0] s1_wt = s1_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W];
  wire s1_poll = s1_rec_q[LR_SC_PD] && (s1_rec_q[LR_SC_REG_LSB+:WD] == {WD{1'b0}}) &&
      (s1_rec_q[LR_SC_ANC_LSB+:WD] == {WD{1'b0}}) && (s1_rec_q[LR_SC_AW_LSB+:WD] == {WD{1'b0}}) &&
      ((s1_rec_q[LR_SC_XR_LSB+:WD] != {WD{1'b0}}) || s1_rec_q[LR_SC_PA]);
  reg [Q_W-1:0] s1_quantum;
  always @(*) begin
    if (pass2) begin
      s1_quantum = (s1_class == LR_CLASS_BESTEFFORT) ? pipe_qb_prev : pipe_qn_prev;
    end else if (pass3) begin
      s1_quantum = pipe_qn_new;
    end else begin
      s1_quantum = pipe_qb_new;
    end
  end
  wire s1_match = s1_valid && (s1_wt != {LR_WEIGHT_W{1'b0}}) &&
      ((pass3 && (s1_class == LR_CLASS_NONASSURED)) || (pass4 && (s1_class == LR_CLASS_BESTEFFORT)));

  reg [LR_WEIGHT_W+16-1:0] s2_prod_lo_q;
  reg [LR_WEIGHT_W+16-1:0] s2_prod_hi_q;
  reg s2_poll_q;
  reg s2_match_q;
  always @(posedge clk) begin
    s2_prod_lo_q <= s1_wt * s1_quantum[15:0];
    s2_prod_hi_q <= s1_wt * s1_quantum[31:16];
    s2_poll_q <= s1_valid && s1_poll;
    s2_match_q <= s1_match;
  end

  // stage 2: product sum
  reg [PROD_W-1:0] s3_prod_q;
  reg              s3_poll_q;
  reg              s3_match_q;
  always @(posedge clk) begin
    s3_prod_q  <= {16'd0, s2_prod_lo_q} + {s2_prod_hi_q, 16'd0};
    s3_poll_q  <= s2_poll_q;
    s3_match_q <= s2_match_q;
  end

  // stage 3: deficit credit, saturating both ways
  wire signed [DEF_W-1:0] s3_def = s3_rec_q[LR_SC_ST_LSB+LR_AS_DEF_LSB+:DEF_W];
  wire [Q_W-1:0] s3_crd = s3_rec_q[LR_SC_CREDIT] ? s3_prod_q[PROD_W-1:8] : {Q_W{1'b0}};
  wire [WD-1:0] s3_poll_words = s3_rec_q[LR_SC_EXG_LSB+:WD];
  wire signed [Q_W+1:0] s3_sum = {{(Q_W + 2 - DEF_W) {s3_def[DEF_W-1]}}, s3_def} + $signed(
      {2'b00, s3_crd}
  ) - $signed(
      {{(Q_W + 2 - WD - 8) {1'b0}}, s3_poll_words, 8'd0}
  );
  wire s3_high = (s3_sum > $signed({{(Q_W + 2 - DEF_W) {1'b0}}, DEF_MAX}));
  wire s3_low = (s3_sum < $signed({{(Q_W + 2 - DEF_W) {1'b1}}, DEF_MIN}));
  reg [PROD_W-1:0] s4_prod_q;
  reg signed [DEF_W-1:0] s4_d1_q;
  reg s4_poll_q;
  reg s4_match_q;
  always @(posedge clk) begin
    s4_prod_q <= s3_prod_q;
    s4_d1_q <= s3_high ? DEF_MAX : s3_low ? DEF_MIN : s3_sum[DEF_W-1:0];
    s4_poll_q <= s3_poll_q;
    s4_match_q <= s3_match_q;
  end

  // stage 4: rounded credit with the carry of the pass
  wire [WD-1:0] s4_limit = s4_rec_q[LR_SC_L_LSB+:WD];
  wire s4_share = s4_match_q && s4_rec_q[LR_SC_EL] && !s4_rec_q[LR_SC_CAPD];
  wire signed [DEF_W:0] s4_total = {s4_d1_q[DEF_W-1], s4_d1_q} +
      {{(DEF_W - 8) {carry_q[8]}}, carry_q} + ROUND_HALF;
  wire signed [DEF_W-8:0] s4_rounded = s4_total[DEF_W:8];
  wire s4_rounded_neg = s4_rounded[DEF_W-8];
  wire s4_rounded_big = !s4_rounded_neg && (|s4_rounded[DEF_W-9:WD]);
  wire [WD-1:0] s4_rounded_pos = s4_rounded_neg ? {WD{1'b0}} : s4_rounded_big ? WORD_MAX :
      s4_rounded[WD-1:0];
  wire s4_over = s4_rounded_big || (s4_limit < s4_rounded_pos);
  wire signed [8:0] s4_carry_next = $signed({1'b0, s4_total[7:0]}) - 9'sd128;
  reg [WD-1:0] s4_want;
  always @(*) begin
    s4_want = {WD{1'b0}};
    if (pass2) begin
      if (s4_rec_q[LR_SC_VALID]) begin
        s4_want = s4_rec_q[LR_SC_AW_LSB+:WD] | {{(WD - 1) {1'b0}}, s4_poll_q};
      end
    end else if (s4_match_q && s4_rec_q[LR_SC_EL]) begin
      if (s4_rec_q[LR_SC_CAPD] || s4_over) begin
        s4_want = s4_limit;
      end else begin
        s4_want = s4_rounded_pos;
      end
    end
  end

  // Each RAM word holds the open, hold and reserve flags of eight ONUs. A
  // word not yet written in the job reads as zero, because the RAM cannot be
  // cleared at the job start.
  localparam integer FL_ONUS = 8;
  localparam integer FL_SEL_W = 3;
  localparam integer FL_W = 3 * FL_ONUS;
  localparam integer FL_IW = OW - FL_SEL_W;
  localparam integer FL_WORDS = NONU / FL_ONUS;
  localparam integer FL_OPEN = 0;
  localparam integer FL_HOLD = 1;
  localparam integer FL_RSV = 2;

  reg [FL_WORDS-1:0] fl_written_q;
  reg fl_read_written_q;
  reg fl_fwd_valid_q;
  reg [FL_IW-1:0] fl_fwd_word_q;
  reg [FL_W-1:0] fl_fwd_data_q;
  wire [FL_W-1:0] fl_rdata;

  // read one stage ahead of the use
  wire fl_re = q1_valid_q || sv_q[4];
  wire [FL_IW-1:0] fl_read_word = q1_valid_q ? q1_onu[OW-1:FL_SEL_W] :
      s4_rec_q[LR_SC_ONU_LSB+FL_SEL_W+:FL_IW];

  // forward the last write to a read made in its cycle
  wire [OW-1:0] q2_onu = q2_rec_q[LR_SC_ONU_LSB+:OW];
  wire [OW-1:0] s5_onu = s5_rec_q[LR_SC_ONU_LSB+:OW];
  wire [FL_W-1:0] fl_read_data = fl_read_written_q ? fl_rdata : {FL_W{1'b0}};
  wire [FL_W-1:0] q2_flag_word = (fl_fwd_valid_q && (fl_fwd_word_q == q2_onu[OW-1:FL_SEL_W])) ?
      fl_fwd_data_q : fl_read_data;
  wire [FL_W-1:0] s5_flag_word = (fl_fwd_valid_q && (fl_fwd_word_q == s5_onu[OW-1:FL_SEL_W])) ?
      fl_fwd_data_q : fl_read_data;
  wire [2:0] q2_flags = q2_flag_word[q2_onu[FL_SEL_W-1:0]*3+:3];
  wire [2:0] s5_flags = s5_flag_word[s5_onu[FL_SEL_W-1:0]*3+:3];

  // set the pass 1 flags
  wire q2_charge = q2_valid_q && q2_fixed_q;
  wire q2_open_new = q2_charge && !q2_spread_q && !q2_flags[FL_OPEN];
  wire q2_open_after = q2_flags[FL_OPEN] || (q2_charge && !q2_spread_q);
  wire q2_hold_set = q2_valid_q && q2_rec_q[LR_SC_VALID] && (q2_aw != {WD{1'b0}}) &&
      !q2_open_after && !q2_flags[FL_HOLD];
  wire q2_hold_drop = q2_open_new && q2_flags[FL_HOLD];
  reg [FL_W-1:0] q2_flag_new;
  always @(*) begin
    q2_flag_new = q2_flag_word;
    if (q2_open_new) q2_flag_new[q2_onu[FL_SEL_W-1:0]*3+FL_OPEN] = 1'b1;
    if (q2_hold_set) q2_flag_new[q2_onu[FL_SEL_W-1:0]*3+FL_HOLD] = 1'b1;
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

  reg [PROD_W-1:0] s5_prod_q;
  reg signed [DEF_W-1:0] s5_d1_q;
  reg s5_poll_q;
  reg s5_match_q;
  reg s5_share_q;
  reg s5_over_q;
  reg [WD-1:0] s5_want_q;
  reg [WD-1:0] s5_want_pl_q;
  reg [OH_W-1:0] s5_oh_q;
  reg s5_want_nz_q;
  reg s5_pl_nz_q;
  reg s5_pl_room_q;
  reg s5_reserve_pl_q;
  reg s5_reserve_base_q;
  reg [OH_W:0] s5_pl_need_q;
  reg signed [YW-1:0] s5_want_oh_q;
  reg signed [YW-1:0] s5_pl_oh_q;
  reg signed [YW-1:0] s5_spent_want_q;
  reg signed [YW-1:0] s5_spent_want_oh_q;
  reg signed [YW-1:0] s5_spent_pl_q;
  reg signed [YW-1:0] s5_spent_pl_oh_q;
  reg signed [YW-1:0] s5_aw_oh_q;
  always @(posedge clk) begin
    s5_prod_q <= s4_prod_q;
    s5_d1_q <= s4_d1_q;
    s5_poll_q <= s4_poll_q;
    s5_match_q <= s4_match_q;
    s5_share_q <= sv_q[4] && s4_share && !pass2;
    s5_over_q <= s4_over;
    s5_want_q <= s4_want_on;
    s5_want_pl_q <= s4_want_pl;
    s5_oh_q <= s4_oh;
    s5_want_nz_q <= s4_want_on != {WD{1'b0}};
    s5_pl_nz_q <= s4_want_pl != {WD{1'b0}};
    s5_pl_room_q <= s4_xr >= LR_PLOAM_WORDS[WD-1:0];
    s5_reserve_pl_q <= (s4_dl > s4_aw) && (s4_xr > LR_PLOAM_WORDS[WD-1:0]);
    s5_reserve_base_q <= (s4_dl != {WD{1'b0}}) && (s4_xr != {WD{1'b0}});
    s5_pl_need_q <= {1'b0, s4_oh} + LR_PLOAM_WORDS[OH_W:0];
    s5_want_oh_q <= s4_want_y + s4_oh_y;
    s5_pl_oh_q <= s4_pl_y + s4_oh_y;
    s5_spent_want_q <= s4_want_y - s4_aw_y;
    s5_spent_want_oh_q <= s4_want_y - s4_aw_y + s4_oh_y;
    s5_spent_pl_q <= s4_pl_y - s4_aw_y;
    s5_spent_pl_oh_q <= s4_pl_y - s4_aw_y + s4_oh_y;
    s5_aw_oh_q <= s4_aw_y + s4_oh_y;
  end

  // stage 5: share words, poll room, and the capacity and count guard
  wire s5_open = s5_flags[FL_OPEN];
  wire s5_need_desc = s5_rec_q[LR_SC_REG_LSB+:WD] == {WD{1'b0}};
  wire s5_need_burst = !s5_open;
  wire [WD-1:0] s5_aw = s5_rec_q[LR_SC_AW_LSB+:WD];
  wire signed [CL_W-1:0] s5_oh_ext = $signed({{(CL_W - OH_W) {1'b0}}, s5_oh_q});
  wire signed [CL_W-1:0] s5_oh_new = s5_need_burst ? s5_oh_ext : {CL_W{1'b0}};

  // fit a PLOAM or poll grant beside the pending assured grants
  wire s5_burst_extra = s5_need_burst && !s5_flags[FL_HOLD];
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
  wire s5_trim = s5_share_q && (sl_q < s5_want_q);
  wire s5_poll_skip = s5_poll_only && !s5_poll_ok;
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

  // form the words left for every want at once, so that the guard is one adder deep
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

  // form the poll room after each outcome
  wire signed [CL_W-1:0] s5_aw_ext = $signed({{(CL_W - WD) {1'b0}}, s5_aw});
  wire signed [YW-1:0] s5_spent_want = s5_burst_extra ? s5_spent_want_oh_q : s5_spent_want_q;
  wire signed [YW-1:0] s5_spent_pl = s5_burst_extra ? s5_spent_pl_oh_q : s5_spent_pl_q;
  wire signed [YW-1:0] s5_short_back = (s5_need_burst && s5_flags[FL_HOLD]) ? s5_aw_oh_q : $signed(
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

  // form the share words left after each outcome
  wire [WD-1:0] s5_sl_short = sl_q - s5_avail[WD-1:0];
  wire [WD-1:0] s5_sl_full = s5_trim ? {WD{1'b0}} : sl_q - s5_want_q;
  wire [WD-1:0] s5_sl_next = !s5_take ? sl_q : s5_room_short ? s5_sl_short : s5_sl_full;

  // reserve a sharing overhead, or release it when the burst opens
  wire s5_sharing = s5_rec_q[LR_SC_VALID] && s5_rec_q[LR_SC_CLASS_LSB+1] &&
      (s5_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != {LR_WEIGHT_W{1'b0}});
  wire [WD-1:0] s5_grant_core = s5_ploam_ok ? s5_aw : s5_grant;
  wire s5_release = s5_take && s5_need_burst && s5_flags[FL_RSV];
  wire s5_reserve = sv_q[5] && pass2 && s5_sharing && s5_need_burst && !s5_take &&
      !s5_flags[FL_RSV] && (s5_ploam_ok ? s5_reserve_pl_q : s5_reserve_base_q);
  reg [PROD_W-1:0] s6_prod_q;
  reg signed [DEF_W-1:0] s6_d1_q;
  reg s6_poll_q;
  reg s6_match_q;
  reg s6_over_q;
  reg [WD-1:0] s6_grant_q;
  reg [WD-1:0] s6_core_q;
  reg s6_ploam_q;
  reg s6_cut_q;
  always @(posedge clk) begin
    s6_rec_q <= s5_rec_q;
    s6_prod_q <= s5_prod_q;
    s6_d1_q <= s5_d1_q;
    s6_poll_q <= s5_poll_only;
    s6_match_q <= s5_match_q;
    s6_over_q <= s5_over_q;
    s6_grant_q <= s5_grant;
    s6_core_q <= s5_grant_core;
    s6_ploam_q <= s5_ploam_ok;
    s6_cut_q <= s5_cut;
  end

  // stage 6: limits, eligibility, claim and new deficit
  wire s6_valid = s6_rec_q[LR_SC_VALID];
  wire s6_share_class = s6_rec_q[LR_SC_CLASS_LSB+1];
  wire [WD-1:0] s6_reg = s6_rec_q[LR_SC_REG_LSB+:WD];
  wire [WD-1:0] s6_exg = s6_rec_q[LR_SC_EXG_LSB+:WD];
  wire [LR_AS_W-1:0] s6_st = s6_rec_q[LR_SC_ST_LSB+:LR_AS_W];
  wire [WD-1:0] s6_dl = s6_rec_q[LR_SC_DL_LSB+:WD];
  wire [WD-1:0] s6_xr = s6_rec_q[LR_SC_XR_LSB+:WD];
  wire [WD-1:0] s6_pg = s6_ploam_q ? LR_PLOAM_WORDS[WD-1:0] :
      (s6_poll_q && (s6_xr != {WD{1'b0}})) ? s6_grant_q : {WD{1'b0}};
  wire [WD-1:0] s6_dl2 = (s6_dl > s6_core_q) ? s6_dl - s6_core_q : {WD{1'b0}};
  wire [WD-1:0] s6_xr2 = s6_xr - s6_pg;
  wire s6_sharing = s6_valid && s6_share_class && (s6_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W] != 8'd0);
  wire [WD-1:0] s6_l2 = !s6_sharing ? {WD{1'b0}} : (s6_dl2 < s6_xr2) ? s6_dl2 : s6_xr2;
  wire [PW-1:0] s6_phase = home_phase(s6_index_q) ^ s6_st[LR_AS_PO_LSB+:PW];
  wire [PW-1:0] s6_mask = ~({PW{1'b1}} << pipe_period);
  wire s6_due = ((s6_phase ^ pipe_frame) & s6_mask) == {PW{1'b0}};
  wire s6_el2 = (s6_due || s6_st[LR_AS_OWED]) && (s6_l2 != {WD{1'b0}});
  wire [Q_W-1:0] s6_pr = s6_prod_q[PROD_W-1:8];
  wire [Q_W-1:0] s6_lw = {{(Q_W - WD - 8) {1'b0}}, s6_l2, 8'd0};
  wire s6_capd2 = s6_lw < s6_pr;
  wire [CLM_W-1:0] s6_claim = s6_capd2 ? {CLM_W{1'b0}} : s6_pr[CLM_W-1:0];
  wire [WD-1:0] s6_limit = s6_rec_q[LR_SC_L_LSB+:WD];
  wire s6_limited = (s6_grant_q == s6_limit) &&
      (!s6_rec_q[LR_SC_EL] || s6_rec_q[LR_SC_CAPD] || s6_over_q);
  wire signed [DEF_W+1:0] s6_spent = {{(DEF_W + 2 - WD - 8) {1'b0}}, s6_grant_q, 8'd0};
  wire signed [DEF_W+1:0] s6_left = {{2{s6_d1_q[DEF_W-1]}}, s6_d1_q} - s6_spent;
  wire s6_deep = s6_left < $signed({2'b11, DEF_MIN});
  wire signed [DEF_W-1:0] s6_d2 = s6_limited ? {DEF_W{1'b0}} : s6_deep ? DEF_MIN :
      s6_left[DEF_W-1:0];

  reg [DEF_W-1:0] s7_d2_q;
  reg s7_owed_q;
  reg [PW-1:0] s7_phase_q;
  reg [CLM_W-1:0] s7_claim_q;
  always @(posedge clk) begin
    s7_rec_q <= s6_rec_q;
    s7_rec_q[LR_SC_REG_LSB+:WD] <= s6_reg + s6_grant_q;
    s7_d2_q <= s6_d2;
    s7_owed_q <= s6_rec_q[LR_SC_EL] && s6_cut_q;
    s7_phase_q <= s6_phase;
    s7_claim_q <= s6_claim;
    if (pass2) begin
      s7_rec_q[LR_SC_EXG_LSB+:WD] <= s6_pg;
      s7_rec_q[LR_SC_PLOAM] <= s6_ploam_q;
      s7_rec_q[LR_SC_L_LSB+:WD] <= s6_l2;
      s7_rec_q[LR_SC_EL] <= s6_el2;
      s7_rec_q[LR_SC_CAPD] <= s6_capd2;
      s7_rec_q[LR_SC_CREDIT] <= s6_due && (s6_l2 != {WD{1'b0}});
      s7_rec_q[LR_SC_NOWED] <= 1'b0;
      s7_rec_q[LR_SC_NDEF_LSB+:DEF_W] <= {DEF_W{1'b0}};
      s7_rec_q[LR_SC_PO_LSB+:PW] <= s6_st[LR_AS_PO_LSB+:PW];
    end else begin
      s7_rec_q[LR_SC_EXG_LSB+:WD] <= s6_exg + s6_grant_q;
      if (pass3 && s6_match_q) begin
        s7_rec_q[LR_SC_NOWED] <= s6_rec_q[LR_SC_EL] && s6_cut_q;
        s7_rec_q[LR_SC_NDEF_LSB+:DEF_W] <= s6_d2;
      end
    end
  end

  // stage 7: sums, balance request, writes and records
  wire s7_on = sv_q[7];
  wire s7_valid = s7_rec_q[LR_SC_VALID];
  wire [LR_CLASS_W-1:0] s7_class = s7_rec_q[LR_SC_CLASS_LSB+:LR_CLASS_W];
  wire [LR_WEIGHT_W-1:0] s7_wt = s7_rec_q[LR_SC_WT_LSB+:LR_WEIGHT_W];
  wire [WD-1:0] s7_l = s7_rec_q[LR_SC_L_LSB+:WD];
  wire s7_has_l = s7_l != {WD{1'b0}};
  wire s7_el = s7_rec_q[LR_SC_EL];
  wire s7_capd = s7_rec_q[LR_SC_CAPD];
  wire s7_best = s7_class == LR_CLASS_BESTEFFORT;
  wire [WD-1:0] s7_reg = s7_rec_q[LR_SC_REG_LSB+:WD];
  wire [WD-1:0] s7_anc = s7_rec_q[LR_SC_ANC_LSB+:WD];
  wire s7_record = s7_valid && ((s7_reg != {WD{1'b0}}) || (s7_anc != {WD{1'b0}}));
  wire [LR_AS_W-1:0] s7_st = s7_rec_q[LR_SC_ST_LSB+:LR_AS_W];

  // hold back the banked credit of an uncapped allocation, debts included
  wire signed [DEF_W-1:0] s7_def = s7_st[LR_AS_DEF_LSB+:DEF_W];
  wire signed [DEF_W:0] s7_def_ext = {s7_def[DEF_W-1], s7_def} - $signed(
      {{(DEF_W + 1 - WD - 8) {1'b0}}, s7_rec_q[LR_SC_EXG_LSB+:WD], 8'd0}
  );
  wire signed [DEF_W:0] s7_lw = {{(DEF_W + 1 - WD - 8) {1'b0}}, s7_l, 8'd0};
  wire signed [DEF_W:0] s7_banked = (s7_def_ext < s7_lw) ? s7_def_ext : s7_lw;

  // ask the balancer about every sharing allocation with a limit
  wire s7_sharing = s7_valid && s7_class[1] && (s7_wt != 8'd0);
  assign pipe_bal_valid = s7_on && pass2 && s7_sharing && s7_has_l;
  assign pipe_bal_best  = s7_best;
  assign pipe_bal_phase = s7_phase_q;
  assign pipe_bal_claim = s7_claim_q;

  // build the new entry state
  wire [ACC_W-1:0] s7_acc0 = (s7_st[LR_AS_TAG_LSB+:LR_DTAG_W] == pipe_tag) ?
      s7_st[LR_AS_ACC_LSB+:ACC_W] : {ACC_W{1'b0}};
  wire [LR_POLL_W:0] s7_age1 = {1'b0, s7_st[LR_AS_AGE_LSB+:LR_POLL_W]} + 1'b1;
  reg [LR_AS_W-1:0] s7_new;
  always @(*) begin
    s7_new = {LR_AS_W{1'b0}};
    s7_new[LR_AS_TAG_LSB+:LR_DTAG_W] = pipe_tag;
    s7_new[LR_AS_PO_LSB+:PW] = s7_rec_q[LR_SC_PO_LSB+:PW];
    if (s7_valid) begin
      s7_new[LR_AS_ACC_LSB+:ACC_W] = s7_acc0 + {{(ACC_W - WD) {1'b0}}, s7_rec_q[LR_SC_EXG_LSB+:WD]};
      if (!s7_rec_q[LR_SC_TM] && !s7_record) begin
        s7_new[LR_AS_AGE_LSB+:LR_POLL_W] = s7_age1[LR_POLL_W] ? {LR_POLL_W{1'b1}} :
            s7_age1[LR_POLL_W-1:0];
      end
      if (s7_sharing && s7_best) begin
        s7_new[LR_AS_DEF_LSB+:DEF_W] = s7_d2_q;
        s7_new[LR_AS_OWED] = s7_owed_q;
      end else if (s7_sharing) begin
        s7_new[LR_AS_DEF_LSB+:DEF_W] = s7_rec_q[LR_SC_NDEF_LSB+:DEF_W];
        s7_new[LR_AS_OWED] = s7_rec_q[LR_SC_NOWED];
      end
    end
  end

  // write the moved phase offset of pass 2
  reg [LR_SC_W-1:0] s7_write;
  always @(*) begin
    s7_write = s7_rec_q;
    if (pass2) s7_write[LR_SC_PO_LSB+:PW] = s7_rec_q[LR_SC_PO_LSB+:PW] ^ pipe_bal_flip;
  end

  // drive the table write and the grant record
  always @(*) begin
    wr_valid = 1'b0;
    wr_index = s7_index_q;
    wr_scratch = s7_rec_q;
    wr_state = {s7_new, s7_st};
    gr_valid = 1'b0;
    gr_data = {LR_GR_W{1'b0}};
    if (q3_valid_q) begin
      wr_valid = pipe_kind == LR_JOB_MAP;
      wr_index = q3_index_q;
      wr_scratch = q3_rec_q;
      gr_valid = (pipe_kind == LR_JOB_FALLBACK) && q3_rec_q[LR_SC_VALID] &&
          ((q3_rec_q[LR_SC_REG_LSB+:WD] != {WD{1'b0}}) || (q3_rec_q[LR_SC_ANC_LSB+:WD] != {WD{1'b0}}));
      gr_data = record_of(q3_index_q, q3_rec_q);
    end else if (s7_on) begin
      wr_valid = 1'b1;
      wr_scratch = s7_write;
      gr_valid = pass4 && s7_record;
      gr_data = record_of(s7_index_q, s7_rec_q);
    end
  end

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

  // ---------------------------------------------------------------------
  // ONU flag writes
  // ---------------------------------------------------------------------

  // set the flags of passes 2 to 4
  wire s5_open_new = s5_take && s5_need_burst;
  reg [FL_W-1:0] s5_flag_new;
  always @(*) begin
    s5_flag_new = s5_flag_word;
    if (s5_open_new) s5_flag_new[s5_onu[FL_SEL_W-1:0]*3+FL_OPEN] = 1'b1;
    if (s5_reserve) s5_flag_new[s5_onu[FL_SEL_W-1:0]*3+FL_RSV] = 1'b1;
  end

  wire fl_q2_we = q2_open_new || q2_hold_set;
  wire fl_s5_we = s5_open_new || s5_reserve;
  wire fl_pipe_we = fl_q2_we || fl_s5_we;
  wire [FL_IW-1:0] fl_pipe_word = fl_q2_we ? q2_onu[OW-1:FL_SEL_W] : s5_onu[OW-1:FL_SEL_W];
  wire [FL_W-1:0] fl_pipe_data = fl_q2_we ? q2_flag_new : s5_flag_new;

  lr_tpram #(
      .DEPTH(FL_WORDS),
      .WIDTH(FL_W)
  ) u_flags (
      .clk(clk),
      .ram_re(fl_re),
      .ram_raddr(fl_read_word),
      .ram_rdata(fl_rdata),
      .ram_we(fl_pipe_we),
      .ram_waddr(fl_pipe_word),
      .ram_wdata(fl_pipe_data)
  );

  // mark the words written in the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_written_q <= {FL_WORDS{1'b0}};
      fl_read_written_q <= 1'b0;
      fl_fwd_valid_q <= 1'b0;
    end else if (pipe_job_init) begin
      fl_written_q <= {FL_WORDS{1'b0}};
      fl_read_written_q <= 1'b0;
      fl_fwd_valid_q <= 1'b0;
    end else begin
      if (fl_pipe_we) fl_written_q[fl_pipe_word] <= 1'b1;
      if (fl_re) fl_read_written_q <= fl_written_q[fl_read_word];
      if (fl_pipe_we) fl_fwd_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fl_pipe_we) begin
      fl_fwd_word_q <= fl_pipe_word;
      fl_fwd_data_q <= fl_pipe_data;
    end
  end

  // ---------------------------------------------------------------------
  // Counters and sums
  // ---------------------------------------------------------------------

  // take two descriptors and two bursts per window when pass 2 starts
  wire p2_init = pipe_pass_init && (pipe_pass == LR_PASS_1);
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
    end else if (q2_charge) begin
      cl_q <= cl_q - $signed(q2_open_new ? q2_cost_new_q : q2_cost_open_q);
      gl_q <= gl_q - $signed({{(CNT_W - 4) {1'b0}}, q2_slots_q});
      bl_q <= bl_q - $signed(
          q2_spread_q ? {{(CNT_W - 4) {1'b0}}, q2_slots_q} : {{(CNT_W - 1) {1'b0}}, q2_open_new}
      );
    end else if (s5_take) begin
      cl_q <= s5_room_short ? {CL_W{1'b0}} : s5_left;
      if (s5_need_desc) gl_q <= gl_q - 1'b1;
      if (s5_need_burst) bl_q <= bl_q - 1'b1;
    end
  end

  // hold the overhead and burst of ONUs with an assured want and no burst
  wire [OH_W-1:0] q2_oh = pipe_overhead[(q2_rec_q[LR_SC_PROF_LSB+:LR_PROF_W])*OH_W+:OH_W];
  wire [LR_AS_RSUM_W-1:0] q2_oh_sum = {{(LR_AS_RSUM_W - OH_W) {1'b0}}, q2_oh};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_q <= {LR_AS_RSUM_W{1'b0}};
      hb_q <= {CNT_W{1'b0}};
    end else if (pipe_job_init) begin
      ho_q <= {LR_AS_RSUM_W{1'b0}};
      hb_q <= {CNT_W{1'b0}};
    end else if (q2_hold_set) begin
      ho_q <= ho_q + q2_oh_sum;
      hb_q <= hb_q + 1'b1;
    end else if (q2_hold_drop) begin
      ho_q <= ho_q - q2_oh_sum;
      hb_q <= hb_q - 1'b1;
    end
  end

  // sum the assured want of pass 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_q <= {AS_W{1'b0}};
      ad_q <= {CNT_W{1'b0}};
    end else if (pipe_job_init) begin
      al_q <= {AS_W{1'b0}};
      ad_q <= {CNT_W{1'b0}};
    end else if (q2_valid_q && q2_rec_q[LR_SC_VALID] && (q2_aw != {WD{1'b0}})) begin
      al_q <= al_q + {{(AS_W - WD) {1'b0}}, q2_aw};
      if (q2_rec_q[LR_SC_REG_LSB+:WD] == {WD{1'b0}}) ad_q <= ad_q + 1'b1;
    end
  end

  // keep the poll room of pass 2 beside the words and descriptors left
  wire s5_desc_taken = s5_take && s5_need_desc;
  wire s5_desc_owed = (s5_aw != {WD{1'b0}}) && s5_need_desc;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_q <= {CNT_W{1'b0}};
    end else if (p2_init) begin
      bd_q <= bl_q - win_cost - hb_q;
    end else if (sv_q[5] && pass2 && s5_rec_q[LR_SC_VALID] && s5_take && s5_burst_extra) begin
      bd_q <= bd_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_q <= {CL_W{1'b0}};
      gd_q <= {CNT_W{1'b0}};
    end else if (pipe_pass_init && (pipe_pass == LR_PASS_1)) begin
      pr_q <= cl_q - $signed(
          {{(CL_W - AS_W) {1'b0}}, al_q}
      ) - $signed(
          {{(CL_W - LR_AS_RSUM_W) {1'b0}}, ho_q}
      );
      gd_q <= gl_q - win_cost - ad_q;
    end else if (sv_q[5] && pass2 && s5_rec_q[LR_SC_VALID]) begin
      pr_q <= s5_pr_next;
      if (s5_desc_owed && !s5_desc_taken) gd_q <= gd_q + 1'b1;
      if (s5_desc_taken && !s5_desc_owed) gd_q <= gd_q - 1'b1;
    end
  end

  // share words and rounding carry of passes 3 and 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_q <= {WD{1'b0}};
      carry_q <= 9'sd0;
    end else if (pipe_pass_init) begin
      sl_q <= pipe_sl_init;
      carry_q <= 9'sd0;
    end else begin
      if (sv_q[5] && s5_share_q) sl_q <= s5_sl_next;
      if (sv_q[4] && s4_share && !pass2) carry_q <= s4_carry_next;
    end
  end

  // note the first cut or trim of the pass
  wire s5_first = sv_q[5] && (s5_cut || s5_trim);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_found_q <= 1'b0;
      cut_index_q <= {IW{1'b0}};
    end else if (pipe_pass_init) begin
      cut_found_q <= 1'b0;
    end else if (s5_first && !cut_found_q) begin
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

  // sum the sharing prediction
  wire [LR_AS_BSUM_W-1:0] s7_banked_ext = {
    {(LR_AS_BSUM_W - DEF_W - 1) {s7_banked[DEF_W]}}, s7_banked
  };
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsum_n_q <= {LR_AS_WSUM_W{1'b0}};
      wsum_b_q <= {LR_AS_WSUM_W{1'b0}};
      lsum_n_q <= {LR_AS_LSUM_W{1'b0}};
      lsum_b_q <= {LR_AS_LSUM_W{1'b0}};
      bsum_n_q <= {LR_AS_BSUM_W{1'b0}};
      bsum_b_q <= {LR_AS_BSUM_W{1'b0}};
      nshare_q <= {LR_AS_NSH_W{1'b0}};
    end else if (pipe_job_init) begin
      wsum_n_q <= {LR_AS_WSUM_W{1'b0}};
      wsum_b_q <= {LR_AS_WSUM_W{1'b0}};
      lsum_n_q <= {LR_AS_LSUM_W{1'b0}};
      lsum_b_q <= {LR_AS_LSUM_W{1'b0}};
      bsum_n_q <= {LR_AS_BSUM_W{1'b0}};
      bsum_b_q <= {LR_AS_BSUM_W{1'b0}};
      nshare_q <= {LR_AS_NSH_W{1'b0}};
    end else if (s7_on && pass2 && s7_valid && s7_has_l) begin
      nshare_q <= nshare_q + 1'b1;
      if (!s7_capd && s7_rec_q[LR_SC_CREDIT]) begin
        if (s7_best) begin
          wsum_b_q <= wsum_b_q + {{(LR_AS_WSUM_W - LR_WEIGHT_W) {1'b0}}, s7_wt};
        end else begin
          wsum_n_q <= wsum_n_q + {{(LR_AS_WSUM_W - LR_WEIGHT_W) {1'b0}}, s7_wt};
        end
      end
      if (s7_el && s7_capd) begin
        if (s7_best) begin
          lsum_b_q <= lsum_b_q + {{(LR_AS_LSUM_W - WD) {1'b0}}, s7_l};
        end else begin
          lsum_n_q <= lsum_n_q + {{(LR_AS_LSUM_W - WD) {1'b0}}, s7_l};
        end
      end
      if (s7_el && !s7_capd) begin
        if (s7_best) begin
          bsum_b_q <= bsum_b_q + $signed(s7_banked_ext);
        end else begin
          bsum_n_q <= bsum_n_q + $signed(s7_banked_ext);
        end
      end
    end
  end

  // The low product bits are below the 1/256 word of the claim.
  wire pipe_unused = ^{s6_prod_q[7:0]};

  assign pipe_idle = !q1_valid_q && !q2_valid_q && !q3_valid_q && (sv_q == 7'd0);
  assign pipe_cl = cl_q;
  assign pipe_gl = gl_q;
  assign pipe_wsum_n = wsum_n_q;
  assign pipe_wsum_b = wsum_b_q;
  assign pipe_lsum_n = lsum_n_q;
  assign pipe_lsum_b = lsum_b_q;
  assign pipe_bsum_n = bsum_n_q;
  assign pipe_bsum_b = bsum_b_q;
  assign pipe_rsum = rsum_q;
  assign pipe_nshare = nshare_q;
  assign pipe_cut_found = cut_found_q;
  assign pipe_cut_index = cut_index_q;

  // fold index bits 9, 8 and 7 into phase bits 0, 1 and 2
  function automatic [PW-1:0] home_phase;
    input [IW-1:0] index;
    reg [LR_ALLOC_W-1:0] wide;
    begin
      wide = {LR_ALLOC_W{1'b0}};
      wide[IW-1:0] = index;
      home_phase = wide[PW-1:0];
      wide = wide >> 7;
      home_phase = home_phase ^ {3'b000, wide[0], wide[1], wide[2]};
    end
  endfunction

endmodule
