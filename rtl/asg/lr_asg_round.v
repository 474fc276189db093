// Round pool, quanta, shortfall and period
module lr_asg_round (
    clk,
    rst_n,
    round_flush,
    round_pool_start,
    round_spread_start,
    round_period_start,
    round_done,
    round_start,
    round_ontime,
    round_ej,
    round_fl,
    round_hmax,
    round_split,
    round_nw,
    round_cur,
    round_cl,
    round_cl2,
    round_gl,
    round_bl,
    round_rsum,
    round_rsum2,
    round_rsum_every,
    round_sums,
    round_ndw,
    round_nbw,
    round_full,
    round_qn,
    round_qb,
    round_f2,
    round_f3,
    round_k,
    round_xf,
    round_xh,
    round_ra
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer OH_W = 10;
  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam integer Q_W = LR_AS_Q_W;
  localparam integer K_W = LR_AS_K_W;
  localparam integer RA_W = LR_AS_RA_W;
  localparam integer WSUM_W = LR_AS_WSUM_W;
  localparam integer DS_W = LR_AS_DS_W;
  localparam integer CT_W = LR_AS_CT_W;
  localparam integer WS_W = LR_AS_WS_W;
  localparam integer ND_W = LR_AS_ND_W;
  localparam integer ER_W = LR_AS_ER_W;
  localparam integer NUM_W = WS_W + 16;
  localparam integer DEN_W = WS_W;
  localparam integer R_W = RA_W + 2;
  localparam integer POOL_W = 42;
  localparam integer ALU_W = POOL_W + 2;
  localparam integer FLP_W = CL_W + 7;
  localparam integer SUP_W = FLP_W + 2;
  localparam integer NX_W = ND_W + 6;
  localparam integer ROOM_W = CNT_W + 7;
  localparam integer RE_H_W = LR_AS_RSUM_W + 1;

  input wire clk;
  input wire rst_n;
  input wire round_flush;
  input wire round_pool_start;
  input wire round_spread_start;
  input wire round_period_start;
  output reg round_done;
  input wire round_start;
  input wire round_ontime;
  input wire [2:0] round_ej;
  input wire [6:0] round_fl;
  input wire [OH_W-1:0] round_hmax;
  input wire [LR_WORD_W-1:0] round_split;
  input wire [1:0] round_nw;
  input wire [LR_PS_W-1:0] round_cur;
  input wire [CL_W-1:0] round_cl;
  input wire [CL_W-1:0] round_cl2;
  input wire [CNT_W-1:0] round_gl;
  input wire [CNT_W-1:0] round_bl;
  input wire [LR_AS_RSUM_W-1:0] round_rsum;
  input wire [LR_AS_RSUM_W-1:0] round_rsum2;
  input wire [LR_AS_RSUM_W-1:0] round_rsum_every;
  input wire [LR_SUMS_W-1:0] round_sums;
  input wire [ND_W-1:0] round_ndw;
  input wire [ND_W-1:0] round_nbw;
  input wire round_full;
  output reg [Q_W-1:0] round_qn;
  output reg [Q_W-1:0] round_qb;
  output reg round_f2;
  output reg round_f3;
  output reg [K_W-1:0] round_k;
  output reg [2:0] round_xf;
  output reg [2:0] round_xh;
  output wire [RA_W-1:0] round_ra;

  wire [2:0] cur_e = round_cur[LR_PS_E_LSB+:3];
  wire [2:0] cur_xf = round_cur[LR_PS_XF_LSB+:3];
  wire [2:0] cur_xh = round_cur[LR_PS_XH_LSB+:3];
  wire [RA_W-1:0] cur_ra = round_cur[LR_PS_RA_LSB+:RA_W];
  wire [Q_W-1:0] cur_qn = round_cur[LR_PS_QN_LSB+:Q_W];
  wire [Q_W-1:0] cur_qb = round_cur[LR_PS_QB_LSB+:Q_W];
  wire [WSUM_W-1:0] sum_w2 = round_sums[LR_SUM_W2_LSB+:WSUM_W];
  wire [WSUM_W-1:0] sum_w3 = round_sums[LR_SUM_W3_LSB+:WSUM_W];
  wire signed [DS_W-1:0] sum_ds = round_sums[LR_SUM_DS_LSB+:DS_W];
  wire [CT_W-1:0] sum_ct = round_sums[LR_SUM_CT_LSB+:CT_W];
  wire [WS_W-1:0] sum_lt2 = round_sums[LR_SUM_LT2_LSB+:WS_W];
  wire [WS_W-1:0] sum_lt3 = round_sums[LR_SUM_LT3_LSB+:WS_W];
  wire [WSUM_W-1:0] sum_wm2 = round_sums[LR_SUM_WM2_LSB+:WSUM_W];
  wire [WSUM_W-1:0] sum_wm3 = round_sums[LR_SUM_WM3_LSB+:WSUM_W];
  wire [LR_POLL_W-1:0] sum_pm = round_sums[LR_SUM_PM_LSB+:LR_POLL_W];
  wire [WS_W-1:0] sum_uw = round_sums[LR_SUM_UW_LSB+:WS_W];
  wire [WS_W-1:0] sum_ul = round_sums[LR_SUM_UL_LSB+:WS_W];
  wire [LR_AS_RSUM_W-1:0] sum_uo = round_sums[LR_SUM_UO_LSB+:LR_AS_RSUM_W];
  wire [ND_W-1:0] sum_ndl = round_sums[LR_SUM_NDL_LSB+:ND_W];
  wire [ND_W-1:0] sum_nbl = round_sums[LR_SUM_NBL_LSB+:ND_W];
  wire signed [ER_W-1:0] sum_er = round_sums[LR_SUM_ER_LSB+:ER_W];

  // Steps of the round work. Each step from RS_RWORDS to RS_HOLD3 and from
  // RS_SUP to RS_SHORT is one pass through the shared adder below.
  localparam [4:0] RS_IDLE = 5'd0;
  localparam [4:0] RS_MUL = 5'd1;
  localparam [4:0] RS_RWORDS = 5'd2;
  localparam [4:0] RS_BASE = 5'd3;
  localparam [4:0] RS_BASE2 = 5'd4;
  localparam [4:0] RS_POOL2 = 5'd5;
  localparam [4:0] RS_LT3 = 5'd6;
  localparam [4:0] RS_ASK = 5'd7;
  localparam [4:0] RS_ASK2 = 5'd8;
  localparam [4:0] RS_NUM = 5'd9;
  localparam [4:0] RS_DIVN = 5'd10;
  localparam [4:0] RS_POOL3 = 5'd11;
  localparam [4:0] RS_N3BE = 5'd12;
  localparam [4:0] RS_ASK3A = 5'd13;
  localparam [4:0] RS_ASK3 = 5'd14;
  localparam [4:0] RS_HOLD3A = 5'd15;
  localparam [4:0] RS_HOLD3 = 5'd16;
  localparam [4:0] RS_NUM3 = 5'd17;
  localparam [4:0] RS_DIVB = 5'd18;
  localparam [4:0] RS_SUP = 5'd19;
  localparam [4:0] RS_SUP2 = 5'd20;
  localparam [4:0] RS_FULL = 5'd21;
  localparam [4:0] RS_SHORT = 5'd22;
  localparam [4:0] RS_K = 5'd23;
  localparam [4:0] RS_DIVK = 5'd24;
  localparam [4:0] RS_PERIOD = 5'd25;
  reg [4:0] rs_state_q;

  // Add the every-frame reserve RE to the terms that R takes off, registered
  // in every cycle like the product below. The reserves settle when pass 2
  // drains, before the pool starts, and the registers keep both subtracts of
  // R two terms wide. A late round takes RE off the words of each frame left.
  reg [RE_H_W-1:0] hmax_every_q;
  reg [R_W-1:0] reserve_pool_q;
  wire [R_W-1:0] every_period = {{(R_W - LR_AS_RSUM_W) {1'b0}}, round_rsum_every} << round_ej;
  always @(posedge clk) begin
    hmax_every_q <= {{(RE_H_W - OH_W) {1'b0}}, round_hmax} +
        {{(RE_H_W - LR_AS_RSUM_W) {1'b0}}, round_rsum_every};
    reserve_pool_q <= {{(R_W - LR_AS_RSUM_W) {1'b0}}, round_rsum2} +
        (round_ontime ? every_period : {R_W{1'b0}});
  end

  // frames left times the words of the frame
  wire signed [CL_W-1:0] cl_signed = round_cl;
  wire signed [CL_W:0] cl_less_h = {cl_signed[CL_W-1], cl_signed} -
      $signed({{(CL_W + 1 - RE_H_W) {1'b0}}, hmax_every_q});
  wire [CL_W-1:0] fl_operand = round_spread_start ? ((cl_signed < 0) ? {CL_W{1'b0}} : round_cl) :
      (cl_less_h < 0) ? {CL_W{1'b0}} : cl_less_h[CL_W-1:0];

  // Multiply by FL one bit per cycle, most significant bit first. The words
  // left are latched at the start of the pool or the spread, and nothing
  // changes them until the round work is done.
  reg [FLP_W-1:0] fl_product_q;
  reg [CL_W-1:0] fl_operand_q;
  reg [2:0] fl_step_q;
  reg fl_spread_q;
  wire [FLP_W-1:0] fl_addend = round_fl[fl_step_q] ? {{(FLP_W - CL_W) {1'b0}}, fl_operand_q} :
      {FLP_W{1'b0}};

  // words its predecessor measured, or the estimate of a late round, less
  // the overheads of the ONUs with a non-assured entry and still no burst and
  // those of the ONUs opened in every frame
  wire [2:0] rise = round_ej - cur_e;
  wire [2:0] fall = cur_e - round_ej;
  wire [R_W-1:0] measured = (round_ej >= cur_e) ? {2'b00, cur_ra} << rise : {2'b00, cur_ra} >> fall;
  wire [FLP_W-1:0] words_before = round_ontime ? {{(FLP_W - R_W) {1'b0}}, measured} : fl_product_q;

  // pool terms and results
  reg [R_W-1:0] r_words_q;
  reg signed [ALU_W-1:0] acc_q;
  reg signed [POOL_W-1:0] base2_q;
  reg signed [POOL_W-1:0] pool_q;
  reg [LR_AS_RSUM_W-1:0] rsum_be_q;
  reg [WS_W:0] lt3_be_q;
  reg [Q_W-1:0] n3_q;
  reg [Q_W-1:0] n3_be_q;
  reg ask2_low_q;
  reg ask3_low_q;
  reg hold3_low_q;
  reg signed [SUP_W-1:0] sup_q;
  reg sup_full_q;
  reg sup_short_q;

  // Form one sum or difference per step on a shared adder. The terms are
  // those of Sharing in rounds, and the adder is two bits wider than the
  // pool, so no step overflows.
  reg signed [ALU_W-1:0] alu_a;
  reg signed [ALU_W-1:0] alu_b;
  reg alu_sub;
  always @(*) begin
    alu_a = acc_q;
    alu_b = {ALU_W{1'b0}};
    alu_sub = 1'b1;
    case (rs_state_q)
      RS_RWORDS: begin
        alu_a = {{(ALU_W - FLP_W) {1'b0}}, words_before};
        alu_b = {{(ALU_W - R_W) {1'b0}}, reserve_pool_q};
      end
      RS_BASE: begin
        alu_a = {{(ALU_W - R_W - 8) {1'b0}}, r_words_q, 8'd0};
        alu_b = {{(ALU_W - DS_W) {sum_ds[DS_W-1]}}, sum_ds};
      end
      RS_BASE2: alu_b = {{(ALU_W - CT_W - 8) {1'b0}}, sum_ct, 8'd0};
      RS_POOL2: begin
        alu_a = {{(ALU_W - POOL_W) {base2_q[POOL_W-1]}}, base2_q};
        alu_b = {{(ALU_W - WS_W - 8) {1'b0}}, sum_lt2, 8'd0};
      end
      RS_LT3: begin
        alu_a = {{(ALU_W - WS_W) {1'b0}}, sum_lt3};
        alu_b = {{(ALU_W - LR_AS_RSUM_W) {1'b0}}, rsum_be_q};
        alu_sub = 1'b0;
      end
      RS_ASK, RS_ASK3A: begin
        alu_a = {{(ALU_W - POOL_W) {pool_q[POOL_W-1]}}, pool_q};
        alu_b = {{(ALU_W - DS_W) {sum_ds[DS_W-1]}}, sum_ds};
        alu_sub = 1'b0;
      end
      RS_ASK2: alu_b = {{(ALU_W - WSUM_W) {1'b0}}, sum_w2};
      RS_POOL3: begin
        alu_a = {{(ALU_W - Q_W) {1'b0}}, n3_q};
        alu_b = {{(ALU_W - WS_W - 9) {1'b0}}, lt3_be_q, 8'd0};
      end
      RS_N3BE: begin
        alu_a = {{(ALU_W - Q_W) {1'b0}}, n3_q};
        alu_b = {{(ALU_W - LR_AS_RSUM_W - 8) {1'b0}}, rsum_be_q, 8'd0};
      end
      RS_ASK3: alu_b = {{(ALU_W - WSUM_W) {1'b0}}, sum_w3};
      RS_HOLD3A: begin
        alu_a = {{(ALU_W - POOL_W) {pool_q[POOL_W-1]}}, pool_q};
        alu_b = {{(ALU_W - WS_W - 9) {1'b0}}, lt3_be_q, 8'd0};
      end
      RS_HOLD3: alu_b = {{(ALU_W - WSUM_W - 1) {1'b0}}, sum_w3, 1'b0};
      RS_SUP: begin
        alu_a = {{(ALU_W - FLP_W) {1'b0}}, fl_product_q};
        alu_b = {{(ALU_W - ER_W) {sum_er[ER_W-1]}}, sum_er};
        alu_sub = 1'b0;
      end
      RS_SUP2: alu_b = {{(ALU_W - LR_AS_RSUM_W) {1'b0}}, sum_uo};
      RS_FULL: begin
        alu_a = {{(ALU_W - SUP_W) {sup_q[SUP_W-1]}}, sup_q};
        alu_b = {{(ALU_W - WS_W) {1'b0}}, sum_uw};
      end
      RS_SHORT: begin
        alu_a = {{(ALU_W - WS_W) {1'b0}}, sum_ul};
        alu_b = {{(ALU_W - SUP_W) {sup_q[SUP_W-1]}}, sup_q};
      end
      default: ;
    endcase
  end
  wire signed [ALU_W-1:0] alu_out = alu_a + (alu_sub ? ~alu_b : alu_b) + {{(ALU_W - 1) {1'b0}}, alu_sub};
  wire alu_neg = alu_out[ALU_W-1];

  // round words, clamped to their field
  wire [R_W-1:0] r_words = alu_neg ? {R_W{1'b0}} : (|alu_out[ALU_W-2:R_W]) ? {R_W{1'b1}} :
      alu_out[R_W-1:0];

  // a class fails its limits when its pool is negative
  wire fail2 = pool_q < 0;
  wire signed [POOL_W-1:0] num2_full = fail2 ? base2_q : pool_q;
  wire [Q_W-1:0] num2 = (num2_full < 0) ? {Q_W{1'b0}} :
      (|num2_full[POOL_W-2:Q_W]) ? {Q_W{1'b1}} : num2_full[Q_W-1:0];
  wire fail3 = pool_q < 0;
  wire [Q_W-1:0] num3 = !fail3 ? pool_q[Q_W-1:0] : n3_be_q;
  wire [WS_W-1:0] sup_free = sup_q[WS_W-1:0] - sum_ul;

  // one divider for the quanta and the shortfall fraction
  reg div_start;
  reg [NUM_W-1:0] div_num;
  reg [DEN_W-1:0] div_den;
  wire div_done;
  wire div_busy;
  wire [NUM_W-1:0] div_quot;
  wire [DEN_W-1:0] div_rem;

  lr_asg_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(div_start),
      .div_num(div_num),
      .div_den(div_den),
      .div_busy(div_busy),
      .div_done(div_done),
      .div_quot(div_quot),
      .div_rem(div_rem)
  );

  wire w2_zero = sum_w2 == {WSUM_W{1'b0}};
  wire w3_zero = sum_w3 == {WSUM_W{1'b0}};
  wire [WSUM_W-1:0] den2 = fail2 ? sum_w2 + sum_wm2 : sum_w2;
  wire [WSUM_W-1:0] den3 = fail3 ? sum_w3 + sum_wm3 : sum_w3;
  wire den2_zero = den2 == {WSUM_W{1'b0}};
  wire den3_zero = den3 == {WSUM_W{1'b0}};
  reg [2:0] e_q;

  always @(*) begin
    div_start = 1'b0;
    div_num   = {NUM_W{1'b0}};
    div_den   = {DEN_W{1'b0}};
    case (rs_state_q)
      RS_NUM: begin
        div_start = !den2_zero;
        div_num = {{(NUM_W - Q_W) {1'b0}}, num2};
        div_den = {{(DEN_W - WSUM_W) {1'b0}}, den2};
      end
      RS_NUM3: begin
        div_start = !den3_zero;
        div_num = {{(NUM_W - Q_W) {1'b0}}, num3};
        div_den = {{(DEN_W - WSUM_W) {1'b0}}, den3};
      end
      RS_K: begin
        div_start = !sup_full_q && !sup_short_q && !round_start && (sum_uw != {WS_W{1'b0}});
        div_num = {sup_free, 16'd0};
        div_den = sum_uw - sum_ul;
      end
      default: begin
        div_start = 1'b0;
      end
    endcase
  end

  // step through the pool, the spread and the period choice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state_q <= RS_IDLE;
      round_done <= 1'b0;
      round_qn <= {Q_W{1'b0}};
      round_qb <= {Q_W{1'b0}};
      round_f2 <= 1'b0;
      round_f3 <= 1'b0;
      round_k <= {K_W{1'b0}};
      e_q <= 3'd0;
    end else if (round_flush) begin
      rs_state_q <= RS_IDLE;
      round_done <= 1'b0;
      e_q <= 3'd0;
    end else begin
      round_done <= 1'b0;
      case (rs_state_q)
        RS_IDLE: begin
          if (round_pool_start || round_spread_start) rs_state_q <= RS_MUL;
          if (round_period_start) rs_state_q <= RS_PERIOD;
        end
        RS_MUL: begin
          if (fl_step_q == 3'd0) rs_state_q <= fl_spread_q ? RS_SUP : RS_RWORDS;
        end
        RS_RWORDS: rs_state_q <= RS_BASE;
        RS_BASE: rs_state_q <= RS_BASE2;
        RS_BASE2: rs_state_q <= RS_POOL2;
        RS_POOL2: rs_state_q <= RS_LT3;
        RS_LT3: rs_state_q <= RS_ASK;
        RS_ASK: rs_state_q <= RS_ASK2;
        RS_ASK2: rs_state_q <= RS_NUM;
        // A class without weight keeps its quantum while its limits fit, and
        // best effort only while no non-assured entry shares by weight.
        RS_NUM: begin
          round_f2 <= fail2;
          round_qn <= (fail2 || !w2_zero) ? {Q_W{1'b0}} : cur_qn;
          rs_state_q <= den2_zero ? RS_POOL3 : RS_DIVN;
        end
        RS_DIVN: begin
          if (div_done) begin
            round_qn <= div_quot[Q_W-1:0];
            rs_state_q <= RS_POOL3;
          end
        end
        RS_POOL3: rs_state_q <= RS_N3BE;
        RS_N3BE: rs_state_q <= RS_ASK3A;
        RS_ASK3A: rs_state_q <= RS_ASK3;
        RS_ASK3: rs_state_q <= RS_HOLD3A;
        RS_HOLD3A: rs_state_q <= RS_HOLD3;
        RS_HOLD3: rs_state_q <= RS_NUM3;
        RS_NUM3: begin
          round_f3 <= fail3;
          round_qb <= (fail3 || !w3_zero || !w2_zero) ? {Q_W{1'b0}} : cur_qb;
          if (den3_zero) begin
            rs_state_q <= RS_IDLE;
            round_done <= 1'b1;
          end else begin
            rs_state_q <= RS_DIVB;
          end
        end
        RS_DIVB: begin
          if (div_done) begin
            round_qb <= div_quot[Q_W-1:0];
            rs_state_q <= RS_IDLE;
            round_done <= 1'b1;
          end
        end
        RS_SUP: rs_state_q <= RS_SUP2;
        RS_SUP2: rs_state_q <= RS_FULL;
        RS_FULL: rs_state_q <= RS_SHORT;
        RS_SHORT: rs_state_q <= RS_K;
        RS_K: begin
          if (div_start) begin
            rs_state_q <= RS_DIVK;
          end else begin
            round_k <= (sup_short_q && !round_start && (sum_uw != {WS_W{1'b0}}) && !sup_full_q) ?
                {K_W{1'b0}} : {1'b1, {(K_W - 1) {1'b0}}};
            rs_state_q <= RS_IDLE;
            round_done <= 1'b1;
          end
        end
        RS_DIVK: begin
          if (div_done) begin
            round_k <= div_quot[K_W-1:0];
            rs_state_q <= RS_IDLE;
            round_done <= 1'b1;
          end
        end
        RS_PERIOD: begin
          e_q <= e_q + 1'b1;
          if (e_q == 3'd6) begin
            e_q <= 3'd0;
            rs_state_q <= RS_IDLE;
            round_done <= 1'b1;
          end
        end
        default: rs_state_q <= RS_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rs_state_q == RS_IDLE) begin
      fl_product_q <= {FLP_W{1'b0}};
      fl_operand_q <= fl_operand;
      fl_step_q <= 3'd6;
      fl_spread_q <= round_spread_start;
    end
    if (rs_state_q == RS_MUL) begin
      fl_product_q <= {fl_product_q[FLP_W-2:0], 1'b0} + fl_addend;
      fl_step_q <= fl_step_q - 1'b1;
    end
    if (rs_state_q == RS_NUM) n3_q <= fail2 ? {Q_W{1'b0}} : num2;
    if ((rs_state_q == RS_DIVN) && div_done && !fail2) n3_q <= {{(Q_W - DEN_W) {1'b0}}, div_rem};
  end

  // keep the result of each adder step
  always @(posedge clk) begin
    case (rs_state_q)
      RS_RWORDS: begin
        r_words_q <= r_words;
        rsum_be_q <= round_rsum - round_rsum2;
      end
      RS_BASE, RS_ASK, RS_ASK3A, RS_HOLD3A, RS_SUP: acc_q <= alu_out;
      RS_BASE2: base2_q <= alu_out[POOL_W-1:0];
      RS_POOL2, RS_POOL3: pool_q <= alu_out[POOL_W-1:0];
      RS_LT3: lt3_be_q <= alu_out[WS_W:0];
      RS_ASK2: ask2_low_q <= alu_neg;
      RS_N3BE: n3_be_q <= alu_neg ? {Q_W{1'b0}} : alu_out[Q_W-1:0];
      RS_ASK3: ask3_low_q <= alu_neg;
      RS_HOLD3: hold3_low_q <= alu_neg;
      RS_SUP2: sup_q <= alu_out[SUP_W-1:0];
      RS_FULL: sup_full_q <= !alu_neg;
      RS_SHORT: sup_short_q <= !alu_neg;
      default: ;
    endcase
  end

  // A class with weight asks for a longer round when its pool with the whole
  // deficit words added back is below its weight, and keeps the period when
  // half of it would leave the class a zero quantum. The adder steps test
  // both margins of each class, and RS_NUM3, where the QN division and N3
  // are final, takes the tests and holds them to the period choice.
  reg zero_ask_q;
  reg hold_ask_q;
  wire qn_small = round_qn[Q_W-1:1] == {(Q_W - 1) {1'b0}};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_ask_q <= 1'b0;
      hold_ask_q <= 1'b0;
    end else if (rs_state_q == RS_NUM3) begin
      zero_ask_q <= (!w2_zero && ask2_low_q) || (w2_zero && !w3_zero && ask3_low_q);
      hold_ask_q <= (!w2_zero && !round_f2 && qn_small) || (w2_zero && !w3_zero && hold3_low_q);
    end
  end

  // room of the frame, less the split of the cut ONU
  wire signed [CNT_W-1:0] win_terms = $signed({{(CNT_W - 3) {1'b0}}, round_nw, 1'b0}) -
      $signed({{(CNT_W - 1) {1'b0}}, 1'b1});
  wire signed [CNT_W-1:0] gr_full = $signed(round_gl) + win_terms;
  wire signed [CNT_W-1:0] br_full = $signed(round_bl) + win_terms;
  wire [CNT_W-1:0] gr = gr_full[CNT_W-1] ? {CNT_W{1'b0}} : gr_full;
  wire [CNT_W-1:0] br = br_full[CNT_W-1] ? {CNT_W{1'b0}} : br_full;

  // descriptors and bursts of one lap, at the density of this frame if higher
  wire [NX_W-1:0] ndw_period = {6'd0, round_ndw} << round_ej;
  wire [NX_W-1:0] nbw_period = {6'd0, round_nbw} << round_ej;
  wire [NX_W-1:0] ndl_ext = {6'd0, sum_ndl};
  wire [NX_W-1:0] nbl_ext = {6'd0, sum_nbl};
  wire [NX_W-1:0] ndx = (round_full && (ndw_period > ndl_ext)) ? ndw_period : ndl_ext;
  wire [NX_W-1:0] nbx = (round_full && (nbw_period > nbl_ext)) ? nbw_period : nbl_ext;

  // test one exponent per cycle, keeping the smallest that fits
  wire [ROOM_W-1:0] gr_room = {7'd0, gr} << e_q;
  wire [ROOM_W-1:0] br_room = {7'd0, br} << e_q;
  wire fit = ({{(ROOM_W - NX_W) {1'b0}}, ndx} <= gr_room) && ({{(ROOM_W - NX_W) {1'b0}}, nbx} <= br_room);
  wire fit_half = ({{(ROOM_W - NX_W - 1) {1'b0}}, ndx, 1'b0} <= gr_room) &&
      ({{(ROOM_W - NX_W - 1) {1'b0}}, nbx, 1'b0} <= br_room);
  reg [2:0] ef_q;
  reg [2:0] eh_q;
  reg ef_found_q;
  reg eh_found_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ef_q <= 3'd6;
      eh_q <= 3'd6;
      ef_found_q <= 1'b0;
      eh_found_q <= 1'b0;
    end else if (round_period_start) begin
      ef_q <= 3'd6;
      eh_q <= 3'd6;
      ef_found_q <= 1'b0;
      eh_found_q <= 1'b0;
    end else if (rs_state_q == RS_PERIOD) begin
      if (fit && !ef_found_q) begin
        ef_q <= e_q;
        ef_found_q <= 1'b1;
      end
      if (fit_half && !eh_found_q) begin
        eh_q <= e_q;
        eh_found_q <= 1'b1;
      end
    end
  end

  // cap the period at the smallest poll interval PM
  wire [2:0] ec = (sum_pm == {LR_POLL_W{1'b0}}) ? 3'd6 : (sum_pm >= 8'd64) ? 3'd6 :
      (sum_pm >= 8'd32) ? 3'd5 : (sum_pm >= 8'd16) ? 3'd4 : (sum_pm >= 8'd8) ? 3'd3 :
      (sum_pm >= 8'd4) ? 3'd2 : (sum_pm >= 8'd2) ? 3'd1 : 3'd0;

  // keep the largest ask of the round
  wire [2:0] xf_kept = round_start ? ((cur_xf > round_ej) ? cur_xf : 3'd0) : cur_xf;
  wire [2:0] xf_ask = (xf_kept > ef_q) ? xf_kept : ef_q;
  wire [2:0] xh_ask = (!round_start && (cur_xh > eh_q)) ? cur_xh : eh_q;

  // ask for a longer round, or keep this one, for the class with weight
  wire zero_ask = round_start && zero_ask_q;
  wire hold_ask = round_start && hold_ask_q;
  wire [2:0] e_longer = round_ej + 1'b1;
  wire [2:0] xf_zero = (zero_ask && (e_longer > xf_ask)) ? e_longer : xf_ask;
  wire [2:0] xh_zero = (zero_ask && (e_longer > xh_ask)) ? e_longer : xh_ask;
  wire [2:0] xh_hold = (hold_ask && (round_ej > xh_zero)) ? round_ej : xh_zero;
  always @(*) begin
    round_xf = (xf_zero < ec) ? xf_zero : ec;
    round_xh = (xh_hold < ec) ? xh_hold : ec;
  end

  // Charge a frame of a round of two frames or more what its split cost,
  // unless one maximum overhead H is at most 1% of the frame's words. The
  // choice is registered, because the round words are taken only at the
  // job's end.
  wire [OH_W+6:0] h_hundred = {1'b0, round_hmax, 6'd0} + {2'b00, round_hmax, 5'd0} +
      {5'd0, round_hmax, 2'd0};
  wire split_own = (round_ej != 3'd0) &&
      ($signed({{(CL_W - OH_W - 7) {1'b0}}, h_hundred}) > $signed(round_cl2));
  reg [LR_WORD_W-1:0] split_term_q;
  always @(posedge clk) begin
    split_term_q <= split_own ? round_split : {{(LR_WORD_W - OH_W) {1'b0}}, round_hmax};
  end

  // add the sharing words of this frame to the round
  wire [LR_AS_OV_W-1:0] sum_ov = round_sums[LR_SUM_OV_LSB+:LR_AS_OV_W];
  wire sum_cc = round_sums[LR_SUM_CC];
  wire signed [CL_W+1:0] frame_words = $signed({{2{round_cl2[CL_W-1]}}, round_cl2}) -
      $signed({{(CL_W + 2 - LR_AS_OV_W) {1'b0}}, sum_ov}) -
      $signed({{(CL_W + 2 - LR_WORD_W) {1'b0}}, split_term_q}) -
      (sum_cc ? $signed({{2{cl_signed[CL_W-1]}}, cl_signed}) : $signed({(CL_W + 2) {1'b0}}));
  wire [CL_W+1:0] ra_sum = {{(CL_W + 2 - RA_W) {1'b0}}, round_start ? {RA_W{1'b0}} : cur_ra} +
      ((frame_words < 0) ? {(CL_W + 2) {1'b0}} : frame_words);
  assign round_ra = (|ra_sum[CL_W+1:RA_W]) ? {RA_W{1'b1}} : ra_sum[RA_W-1:0];

  // Only the checker reads the divider's busy flag, and the round uses a few
  // of the port-state fields. A quantum's dividend is clamped to its field
  // and a divided K stays below one, so the upper quotient bits are zero.
  wire round_unused = ^{div_busy, round_cur[LR_PS_LS_LSB+:18], round_cur[LR_PS_RV+:18],
      round_cur[LR_PS_R2_LSB+:10], div_quot[NUM_W-1:Q_W]};

endmodule
