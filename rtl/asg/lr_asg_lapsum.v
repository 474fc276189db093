// Lap sums of pass 3
module lr_asg_lapsum (
    clk,
    rst_n,
    sum_init,
    sum_on,
    sum_pass3,
    sum_wn,
    sum_lim,
    sum_first,
    sum_open,
    sum_oh,
    sum_member,
    sum_mem,
    sum_need_desc,
    sum_count_cut,
    sum_charged,
    sum_er_on,
    sum_er_gain,
    sum_er_rate,
    sum_er_whole,
    sum_out
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer WD = LR_WORD_W;
  localparam integer OH_W = 10;
  localparam integer WS_W = LR_AS_WS_W;
  localparam integer ND_W = LR_AS_ND_W;
  localparam integer UO_W = LR_AS_RSUM_W;
  localparam integer OV_W = LR_AS_OV_W;
  localparam integer ER_W = LR_AS_ER_W;

  input wire clk;
  input wire rst_n;
  input wire sum_init;
  input wire sum_on;
  input wire sum_pass3;
  input wire [WD-1:0] sum_wn;
  input wire sum_lim;
  input wire sum_first;
  input wire sum_open;
  input wire [OH_W-1:0] sum_oh;
  input wire sum_member;
  input wire sum_mem;
  input wire sum_need_desc;
  input wire sum_count_cut;
  input wire sum_charged;
  input wire sum_er_on;
  input wire [WD+6:0] sum_er_gain;
  input wire [WD+6:0] sum_er_rate;
  input wire [WD-1:0] sum_er_whole;
  output wire [LR_SUM_LAP_W-1:0] sum_out;

  reg [WS_W-1:0] uw_q;
  reg [WS_W-1:0] ul_q;
  reg [UO_W-1:0] uo_q;
  reg [ND_W-1:0] ndl_q;
  reg [ND_W-1:0] nbl_q;
  reg cc_q;
  reg [OV_W-1:0] ov_q;
  reg signed [ER_W-1:0] er_q;

  wire want_on = sum_on && (sum_wn != {WD{1'b0}});
  wire [WS_W-1:0] wn_ext = {{(WS_W - WD) {1'b0}}, sum_wn};
  wire [OV_W-1:0] oh_ext = {{(OV_W - OH_W) {1'b0}}, sum_oh};
  wire [WD+6:0] er_taken = (sum_er_rate < {7'd0, sum_er_whole}) ? sum_er_rate : {7'd0, sum_er_whole};
  wire signed [ER_W-1:0] er_step = $signed({{(ER_W - WD - 7) {1'b0}}, sum_er_gain}) -
      $signed({{(ER_W - WD - 7) {1'b0}}, er_taken});

  // sum what the lap still has to pay, and its descriptors and bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_q  <= {WS_W{1'b0}};
      ul_q  <= {WS_W{1'b0}};
      uo_q  <= {UO_W{1'b0}};
      ndl_q <= {ND_W{1'b0}};
      nbl_q <= {ND_W{1'b0}};
      cc_q  <= 1'b0;
    end else if (sum_init) begin
      uw_q  <= {WS_W{1'b0}};
      ul_q  <= {WS_W{1'b0}};
      uo_q  <= {UO_W{1'b0}};
      ndl_q <= {ND_W{1'b0}};
      nbl_q <= {ND_W{1'b0}};
      cc_q  <= 1'b0;
    end else if (sum_on && sum_pass3) begin
      if (want_on) uw_q <= uw_q + wn_ext;
      if (want_on && sum_lim) ul_q <= ul_q + wn_ext;
      if (want_on && sum_first && !sum_open) uo_q <= uo_q + {{(UO_W - OH_W) {1'b0}}, sum_oh};
      if (sum_member && sum_need_desc) ndl_q <= ndl_q + 1'b1;
      if (sum_member && !sum_mem && !sum_open) nbl_q <= nbl_q + 1'b1;
      if (sum_count_cut) cc_q <= 1'b1;
    end
  end

  // count the overheads that the guard charges for the limited capped grants
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ov_q <= {OV_W{1'b0}};
    end else if (sum_init) begin
      ov_q <= {OV_W{1'b0}};
    end else if (sum_on && sum_charged && sum_pass3) begin
      ov_q <= ov_q + oh_ext;
    end
  end

  // sum the words that a limited capped entry leaves to the later frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_q <= {ER_W{1'b0}};
    end else if (sum_init) begin
      er_q <= {ER_W{1'b0}};
    end else if (sum_er_on) begin
      er_q <= er_q + er_step;
    end
  end

  assign sum_out[LR_SUM_UW_LSB-LR_SUM_LAP_LSB+:WS_W] = uw_q;
  assign sum_out[LR_SUM_UL_LSB-LR_SUM_LAP_LSB+:WS_W] = ul_q;
  assign sum_out[LR_SUM_UO_LSB-LR_SUM_LAP_LSB+:UO_W] = uo_q;
  assign sum_out[LR_SUM_NDL_LSB-LR_SUM_LAP_LSB+:ND_W] = ndl_q;
  assign sum_out[LR_SUM_NBL_LSB-LR_SUM_LAP_LSB+:ND_W] = nbl_q;
  assign sum_out[LR_SUM_CC-LR_SUM_LAP_LSB] = cc_q;
  assign sum_out[LR_SUM_OV_LSB-LR_SUM_LAP_LSB+:OV_W] = ov_q;
  assign sum_out[LR_SUM_ER_LSB-LR_SUM_LAP_LSB+:ER_W] = er_q;

endmodule
