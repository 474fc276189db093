// Round kinds and pool terms of pass 2
module lr_asg_kind (
    clk,
    rst_n,
    kind_init,
    kind_on,
    kind_round_start,
    kind_e,
    kind_rec,
    kind_crp,
    kind_rate_below,
    kind_over,
    kind_fits,
    kind_d0,
    kind_lr,
    kind_terms,
    kind_sums
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer WD = LR_WORD_W;
  localparam integer DEF_W = LR_AS_DEF_W;
  localparam integer WS_W = LR_AS_WSUM_W;
  localparam integer DS_W = LR_AS_DS_W;
  localparam integer CT_W = LR_AS_CT_W;
  localparam integer LT_W = LR_AS_WS_W;
  localparam integer MXP_W = WD + 6;

  input wire clk;
  input wire rst_n;
  input wire kind_init;
  input wire kind_on;
  input wire kind_round_start;
  input wire [2:0] kind_e;
  input wire [LR_SC_W-1:0] kind_rec;
  input wire [WD+1:0] kind_crp;
  input wire kind_rate_below;
  input wire kind_over;
  input wire kind_fits;
  input wire signed [DEF_W-1:0] kind_d0;
  input wire [WD-1:0] kind_lr;
  output wire [LR_AS_CLASS_W-1:0] kind_terms;
  output wire [LR_SUM_KIND_W-1:0] kind_sums;

  wire valid = kind_rec[LR_SC_VALID];
  wire best = kind_rec[LR_SC_CLASS_LSB];
  wire [LR_WEIGHT_W-1:0] weight = kind_rec[LR_SC_WT_LSB+:LR_WEIGHT_W];
  wire sharing = valid && kind_rec[LR_SC_CLASS_LSB+1] && (weight != {LR_WEIGHT_W{1'b0}});
  wire [WD-1:0] limit = kind_rec[LR_SC_L_LSB+:WD];
  wire [WD-1:0] dl2 = kind_rec[LR_SC_DL2_LSB+:WD];
  wire [WD-1:0] mx = kind_rec[LR_SC_MX_LSB+:WD];
  wire [LR_POLL_W-1:0] poll = kind_rec[LR_SC_PI_LSB+:LR_POLL_W];
  wire [LR_AS_W-1:0] st = kind_rec[LR_SC_ST_LSB+:LR_AS_W];

  // drop the whole words of an entry with no demand at a round start
  wire lr_zero = kind_lr == {WD{1'b0}};
  wire signed [DEF_W-1:0] dz = (kind_round_start && lr_zero) ?
      {{(DEF_W - 8) {1'b0}}, kind_d0[7:0]} : kind_d0;

  // Compare the previous round's credit with demand, rate and room. The
  // pipeline makes the tests that do not take DL2, and hands over CRP as its
  // whole words and a fraction bit.
  wire [MXP_W-1:0] mx_period = {6'd0, mx} << kind_e;
  wire demand_below = {1'b0, dl2, 1'b0} < kind_crp;
  wire period_long = kind_e != 3'd0;
  wire drains = ({{(MXP_W - WD) {1'b0}}, dl2} < mx_period) && (dl2 != {WD{1'b1}});
  wire held_half = !dz[DEF_W-1] && dz[DEF_W-2];

  // classify the entry, first matching rule wins
  localparam [2:0] RULE_NONE = 3'd0;
  localparam [2:0] RULE_LIMITED = 3'd1;
  localparam [2:0] RULE_CAP_LIMITED = 3'd2;
  localparam [2:0] RULE_CAP = 3'd3;
  localparam [2:0] RULE_BIG = 3'd4;
  localparam [2:0] RULE_HELD = 3'd5;
  localparam [2:0] RULE_SHARE = 3'd6;
  reg [2:0] rule;
  always @(*) begin
    if (lr_zero) rule = RULE_NONE;
    else if (held_half) rule = RULE_HELD;
    else if (demand_below && kind_fits) rule = RULE_LIMITED;
    else if (kind_rate_below && period_long && drains) rule = RULE_CAP_LIMITED;
    else if (kind_rate_below && period_long) rule = RULE_CAP;
    else if (kind_rate_below) rule = RULE_LIMITED;
    else if (kind_over) rule = RULE_BIG;
    else rule = RULE_SHARE;
  end

  reg [1:0] kind;
  reg lim;
  always @(*) begin
    kind = LR_KIND_NONE;
    lim  = 1'b0;
    if (sharing && kind_round_start) begin
      case (rule)
        RULE_LIMITED: begin
          kind = LR_KIND_LAP;
          lim  = 1'b1;
        end
        RULE_CAP_LIMITED: begin
          kind = LR_KIND_CAP;
          lim  = 1'b1;
        end
        RULE_CAP: kind = LR_KIND_CAP;
        RULE_BIG: kind = LR_KIND_BIG;
        RULE_HELD, RULE_SHARE: kind = LR_KIND_LAP;
        default: kind = LR_KIND_NONE;
      endcase
    end else if (sharing) begin
      kind = st[LR_AS_KIND_LSB+:2];
      lim  = st[LR_AS_LIM] && (kind[0] ^ kind[1]);
    end
  end

  // hold a limited credit to the maximum of the round
  wire [WD-1:0] lr_cap = kind_lr[15] ? 16'd32767 : kind_lr;
  wire [WD-1:0] lr_round = ({{(MXP_W - WD) {1'b0}}, lr_cap} > mx_period) ? mx_period[WD-1:0] : lr_cap;

  assign kind_terms[LR_AK_KIND_LSB+:2] = kind;
  assign kind_terms[LR_AK_LIM] = lim;
  assign kind_terms[LR_AK_LZ] = sharing && kind_round_start && (rule == RULE_HELD);
  assign kind_terms[LR_AK_DZ_LSB+:DEF_W] = dz;
  assign kind_terms[LR_AK_LC_LSB+:WD] = lr_round;

  // Sum the pool terms of a round's first job. Only the whole words of the
  // deficits come off the pool, so the fractions that no lap pays yet are
  // lent to the round.
  reg [WS_W-1:0] w2_q;
  reg [WS_W-1:0] w3_q;
  reg signed [DS_W-1:0] ds_q;
  reg [CT_W-1:0] ct_q;
  reg [LT_W-1:0] lt2_q;
  reg [LT_W-1:0] lt3_q;
  reg [WS_W-1:0] wm2_q;
  reg [WS_W-1:0] wm3_q;
  reg [LR_POLL_W-1:0] pm_q;
  wire sums_on = kind_on && sharing && kind_round_start;
  wire [WD-1:0] mx_lr = (mx < kind_lr) ? mx : kind_lr;
  wire [WS_W-1:0] weight_ext = {{(WS_W - LR_WEIGHT_W) {1'b0}}, weight};
  wire by_weight = (rule == RULE_BIG) || (rule == RULE_SHARE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_q <= {WS_W{1'b0}};
      w3_q <= {WS_W{1'b0}};
      ds_q <= {DS_W{1'b0}};
      ct_q <= {CT_W{1'b0}};
      lt2_q <= {LT_W{1'b0}};
      lt3_q <= {LT_W{1'b0}};
      wm2_q <= {WS_W{1'b0}};
      wm3_q <= {WS_W{1'b0}};
    end else if (kind_init) begin
      w2_q <= {WS_W{1'b0}};
      w3_q <= {WS_W{1'b0}};
      ds_q <= {DS_W{1'b0}};
      ct_q <= {CT_W{1'b0}};
      lt2_q <= {LT_W{1'b0}};
      lt3_q <= {LT_W{1'b0}};
      wm2_q <= {WS_W{1'b0}};
      wm3_q <= {WS_W{1'b0}};
    end else if (sums_on) begin
      ds_q <= ds_q + {{(DS_W - DEF_W) {dz[DEF_W-1]}}, dz[DEF_W-1:8], 8'd0};
      if (by_weight && best) w3_q <= w3_q + weight_ext;
      if (by_weight && !best) w2_q <= w2_q + weight_ext;
      if ((rule == RULE_LIMITED) && best) lt3_q <= lt3_q + {{(LT_W - WD) {1'b0}}, lr_round};
      if ((rule == RULE_LIMITED) && !best) lt2_q <= lt2_q + {{(LT_W - WD) {1'b0}}, lr_round};
      if ((rule == RULE_LIMITED) && best) wm3_q <= wm3_q + weight_ext;
      if ((rule == RULE_LIMITED) && !best) wm2_q <= wm2_q + weight_ext;
      if (rule == RULE_CAP_LIMITED) ct_q <= ct_q + {{(CT_W - WD) {1'b0}}, dl2};
      if (rule == RULE_CAP) ct_q <= ct_q + ({{(CT_W - WD) {1'b0}}, mx_lr} << kind_e);
    end
  end

  // find the smallest poll interval of the reporting sharing entries with a limit
  wire poll_on = kind_on && sharing && (limit != {WD{1'b0}}) && !kind_rec[LR_SC_TM] &&
      (poll != {LR_POLL_W{1'b0}});
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_q <= {LR_POLL_W{1'b0}};
    end else if (kind_init) begin
      pm_q <= {LR_POLL_W{1'b0}};
    end else if (poll_on && ((pm_q == {LR_POLL_W{1'b0}}) || (poll < pm_q))) begin
      pm_q <= poll;
    end
  end

  assign kind_sums[LR_SUM_W2_LSB+:WS_W] = w2_q;
  assign kind_sums[LR_SUM_W3_LSB+:WS_W] = w3_q;
  assign kind_sums[LR_SUM_DS_LSB+:DS_W] = ds_q;
  assign kind_sums[LR_SUM_CT_LSB+:CT_W] = ct_q;
  assign kind_sums[LR_SUM_LT2_LSB+:LT_W] = lt2_q;
  assign kind_sums[LR_SUM_PM_LSB+:LR_POLL_W] = pm_q;
  assign kind_sums[LR_SUM_LT3_LSB+:LT_W] = lt3_q;
  assign kind_sums[LR_SUM_WM2_LSB+:WS_W] = wm2_q;
  assign kind_sums[LR_SUM_WM3_LSB+:WS_W] = wm3_q;

endmodule
