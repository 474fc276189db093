// Assignment engine pass 1
module lr_asg_p1 #(
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256
) (
    clk,
    rst_n,
    p1_kind,
    p1_apply,
    p1_tag,
    p1_cycle,
    p1_overhead,
    p1_onu_en,
    p1_init,
    p1_flush,
    p1_valid,
    p1_index,
    p1_cfg,
    p1_rpt_demand,
    p1_tme_demand,
    p1_state,
    p1_ploam,
    p1_flag_re,
    p1_flag_read_onu,
    p1_flag_use,
    p1_flag_use_onu,
    p1_flags,
    p1_flag_set,
    p1_charge,
    p1_charge_cost,
    p1_charge_desc,
    p1_charge_burst,
    p1_out_valid,
    p1_out_index,
    p1_out_rec,
    p1_busy,
    p1_al,
    p1_ad,
    p1_ho,
    p1_hb
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer IW = $clog2(NALLOC);
  localparam integer OW = $clog2(NONU);
  localparam integer OH_W = 10;
  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam integer ACC_W = LR_AS_ACC_W;
  localparam integer AS_W = LR_AS_ASUM_W;
  localparam integer WD = LR_WORD_W;
  localparam integer RM_W = LR_SC_RM_W;
  localparam [WD-1:0] WORD_MAX = {WD{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire p1_kind;
  input wire p1_apply;
  input wire [LR_DTAG_W-1:0] p1_tag;
  input wire [LR_DBA_W-1:0] p1_cycle;
  input wire [4*OH_W-1:0] p1_overhead;
  input wire [NONU-1:0] p1_onu_en;
  input wire p1_init;
  input wire p1_flush;
  input wire p1_valid;
  input wire [IW-1:0] p1_index;
  input wire [LR_CFG_W-1:0] p1_cfg;
  input wire [LR_OCC_W-1:0] p1_rpt_demand;
  input wire [LR_OCC_W-1:0] p1_tme_demand;
  input wire [LR_AST_W-1:0] p1_state;
  input wire p1_ploam;
  output wire p1_flag_re;
  output wire [OW-1:0] p1_flag_read_onu;
  output wire p1_flag_use;
  output wire [OW-1:0] p1_flag_use_onu;
  input wire [LR_AF_W-1:0] p1_flags;
  output wire [LR_AF_W-1:0] p1_flag_set;
  output wire p1_charge;
  output wire [CL_W-1:0] p1_charge_cost;
  output wire [3:0] p1_charge_desc;
  output wire [3:0] p1_charge_burst;
  output reg p1_out_valid;
  output reg [IW-1:0] p1_out_index;
  output reg [LR_SC_W-1:0] p1_out_rec;
  output wire p1_busy;
  output reg [AS_W-1:0] p1_al;
  output reg signed [CNT_W-1:0] p1_ad;
  output reg [LR_AS_RSUM_W-1:0] p1_ho;
  output reg signed [CNT_W-1:0] p1_hb;

  reg q1_valid_q;
  reg [IW-1:0] q1_index_q;
  reg [LR_CFG_W-1:0] q1_cfg_q;
  reg [LR_OCC_W-1:0] q1_rpt_q;
  reg [LR_OCC_W-1:0] q1_tme_q;
  reg [LR_AS_W-1:0] q1_st;
  reg q1_ploam_q;

  // capture the pass 1 reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= 1'b0;
    end else begin
      q1_valid_q <= p1_valid && !p1_flush;
    end
  end

  // Load the stage data in every cycle, because every use of it is qualified
  // by the valid flag of its stage. Keep the state copy the job starts from.
  always @(posedge clk) begin
    q1_index_q <= p1_index;
    q1_cfg_q   <= p1_cfg;
    q1_rpt_q   <= p1_rpt_demand;
    q1_tme_q   <= p1_tme_demand;
    q1_st      <= p1_apply ? p1_state[LR_AST_W-1:LR_AS_W] : p1_state[LR_AS_W-1:0];
    q1_ploam_q <= p1_ploam;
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

  // skip the allocations of disabled ONUs in a map job
  wire q1_off = (p1_kind == LR_JOB_MAP) && !p1_onu_en[q1_onu[OW-1:0]];
  wire [WD-1:0] q1_fixed = q1_off ? {WD{1'b0}} : q1_fixed_cfg;

  // select demand and fixed words
  wire [LR_OCC_W-1:0] q1_occ = q1_tm ? q1_tme_q : q1_rpt_q;
  wire [WD-1:0] q1_dm = q1_off ? {WD{1'b0}} : (|q1_occ[LR_OCC_W-1:WD]) ? WORD_MAX : q1_occ[WD-1:0];
  wire q1_has_fixed = q1_cvalid && (q1_fixed != {WD{1'b0}});
  wire q1_spread_on = q1_spread != LR_SPREAD_NONE;
  wire [WD-1:0] q1_reg = (q1_has_fixed && !q1_spread_on) ? q1_fixed : {WD{1'b0}};
  wire [WD-1:0] q1_anc = (q1_has_fixed && q1_spread_on) ? q1_fixed : {WD{1'b0}};
  wire [3:0] q1_count = 4'd1 << q1_spread;
  wire [OH_W-1:0] q1_oh = p1_overhead[(q1_prof)*OH_W+:OH_W];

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
  wire [WD:0] q1_fa_cfg = {1'b0, q1_fixed_cfg} + {1'b0, q1_assured};
  wire [WD-1:0] q1_mx = ({1'b0, q1_max} > q1_fa_cfg) ? q1_max - q1_fa_cfg[WD-1:0] : {WD{1'b0}};
  wire [ACC_W-1:0] q1_acc0 = (q1_st[LR_AS_TAG_LSB+:LR_DTAG_W] == p1_tag) ?
      q1_st[LR_AS_ACC_LSB+:ACC_W] : {ACC_W{1'b0}};
  wire [LR_POLL_W:0] q1_age1 = {1'b0, q1_st[LR_AS_AGE_LSB+:LR_POLL_W]} + 1'b1;
  wire q1_pd = !q1_tm && !q1_off && (q1_poll != {LR_POLL_W{1'b0}}) &&
      (q1_age1 >= {1'b0, q1_poll}) && (p1_kind == LR_JOB_MAP);

  reg q2_valid_q;
  reg [IW-1:0] q2_index_q;
  reg [LR_SC_W-1:0] q2_rec_q;
  reg [WD-1:0] q2_dl_q;
  reg [WD-1:0] q2_mf_q;
  reg [WD-1:0] q2_assured_q;
  reg [WD-1:0] q2_mfa_q;
  reg [WD-1:0] q2_mx_q;
  reg [LR_POLL_W-1:0] q2_poll_q;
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
      q2_valid_q <= q1_valid_q && !p1_flush;
    end
  end

  always @(posedge clk) begin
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
    q2_rec_q[LR_SC_PLOAM] <= q1_cvalid && q1_ploam_q && !q1_off && (p1_kind == LR_JOB_MAP);
    q2_rec_q[LR_SC_PLREQ] <= q1_ploam_q && (p1_kind == LR_JOB_MAP);
    q2_dl_q <= q1_dl;
    q2_mf_q <= q1_mf;
    q2_assured_q <= q1_assured;
    q2_mfa_q <= q1_mfa;
    q2_mx_q <= q1_mx;
    q2_poll_q <= q1_poll;
    q2_acc0_q <= q1_acc0;
    q2_fixed_q <= q1_has_fixed;
    q2_spread_q <= q1_spread_on;
    q2_cost_open_q <= q1_cost_open;
    q2_cost_new_q <= q1_cost_new;
    q2_slots_q <= q1_slots;
  end

  // limit assured and excess words
  wire [WD-1:0] q2_aw1 = (q2_dl_q < q2_assured_q) ? q2_dl_q : q2_assured_q;
  wire [WD-1:0] q2_aw = (q2_aw1 < q2_mf_q) ? q2_aw1 : q2_mf_q;
  wire [WD+LR_DBA_W-1:0] q2_room = q2_mfa_q * p1_cycle;
  wire [WD+LR_DBA_W-1:0] q2_mx_room = q2_mx_q * p1_cycle;
  wire [WD+LR_DBA_W:0] q2_xr_full = {1'b0, q2_room} - {{(WD + LR_DBA_W + 1 - ACC_W) {1'b0}}, q2_acc0_q};
  wire [WD-1:0] q2_xr = q2_xr_full[WD+LR_DBA_W] ? {WD{1'b0}} :
      (|q2_xr_full[WD+LR_DBA_W-1:WD]) ? WORD_MAX : q2_xr_full[WD-1:0];

  // set the ONU flags of the fixed grant and the assured want
  wire [OW-1:0] q2_onu = q2_rec_q[LR_SC_ONU_LSB+:OW];
  wire q2_charge = q2_valid_q && q2_fixed_q;
  wire q2_open_new = q2_charge && !q2_spread_q && !p1_flags[LR_AF_OPEN];
  wire q2_open_after = p1_flags[LR_AF_OPEN] || (q2_charge && !q2_spread_q);
  wire q2_hold_set = q2_valid_q && q2_rec_q[LR_SC_VALID] && (q2_aw != {WD{1'b0}}) &&
      !q2_open_after && !p1_flags[LR_AF_HOLD];
  wire q2_hold_drop = q2_open_new && p1_flags[LR_AF_HOLD];

  assign p1_flag_re = q1_valid_q;
  assign p1_flag_read_onu = q1_onu[OW-1:0];
  assign p1_flag_use = q2_valid_q;
  assign p1_flag_use_onu = q2_onu;
  assign p1_flag_set = {{(LR_AF_W - 2) {1'b0}}, q2_hold_set, q2_open_new};
  assign p1_charge = q2_charge;
  assign p1_charge_cost = q2_open_new ? q2_cost_new_q : q2_cost_open_q;
  assign p1_charge_desc = q2_slots_q;
  assign p1_charge_burst = q2_spread_q ? q2_slots_q : {3'd0, q2_open_new};

  // pass the record on to scratch X
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_out_valid <= 1'b0;
    end else begin
      p1_out_valid <= q2_valid_q && !p1_flush;
    end
  end

  always @(posedge clk) begin
    p1_out_index <= q2_index_q;
    p1_out_rec <= q2_rec_q;
    p1_out_rec[LR_SC_DL_LSB+:WD] <= q2_rec_q[LR_SC_VALID] ? q2_dl_q : {WD{1'b0}};
    p1_out_rec[LR_SC_AW_LSB+:WD] <= q2_rec_q[LR_SC_VALID] ? q2_aw : {WD{1'b0}};
    p1_out_rec[LR_SC_XR_LSB+:WD] <= q2_rec_q[LR_SC_VALID] ? q2_xr : {WD{1'b0}};
    p1_out_rec[LR_SC_PA] <= (q2_assured_q != {WD{1'b0}}) && (q2_mf_q != {WD{1'b0}});
    p1_out_rec[LR_SC_MX_LSB+:WD] <= q2_mx_q;
    p1_out_rec[LR_SC_RM_LSB+:RM_W] <= q2_mx_room[RM_W-1:0];
    p1_out_rec[LR_SC_PI_LSB+:LR_POLL_W] <= q2_poll_q;
  end

  // hold the overhead and burst of ONUs with an assured want and no burst
  wire [OH_W-1:0] q2_oh = p1_overhead[(q2_rec_q[LR_SC_PROF_LSB+:LR_PROF_W])*OH_W+:OH_W];
  wire [LR_AS_RSUM_W-1:0] q2_oh_sum = {{(LR_AS_RSUM_W - OH_W) {1'b0}}, q2_oh};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_ho <= {LR_AS_RSUM_W{1'b0}};
      p1_hb <= {CNT_W{1'b0}};
    end else if (p1_init) begin
      p1_ho <= {LR_AS_RSUM_W{1'b0}};
      p1_hb <= {CNT_W{1'b0}};
    end else if (q2_hold_set) begin
      p1_ho <= p1_ho + q2_oh_sum;
      p1_hb <= p1_hb + 1'b1;
    end else if (q2_hold_drop) begin
      p1_ho <= p1_ho - q2_oh_sum;
      p1_hb <= p1_hb - 1'b1;
    end
  end

  // sum the assured want
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_al <= {AS_W{1'b0}};
      p1_ad <= {CNT_W{1'b0}};
    end else if (p1_init) begin
      p1_al <= {AS_W{1'b0}};
      p1_ad <= {CNT_W{1'b0}};
    end else if (q2_valid_q && q2_rec_q[LR_SC_VALID] && (q2_aw != {WD{1'b0}})) begin
      p1_al <= p1_al + {{(AS_W - WD) {1'b0}}, q2_aw};
      if (q2_rec_q[LR_SC_REG_LSB+:WD] == {WD{1'b0}}) p1_ad <= p1_ad + 1'b1;
    end
  end

  assign p1_busy = q1_valid_q || q2_valid_q || p1_out_valid;

  // The DBA-cycle room of the excess rate fits in its field by the rate widths.
  wire p1_unused = ^{q2_mx_room[WD+LR_DBA_W-1:RM_W], q2_room[WD+LR_DBA_W-1]};

endmodule
