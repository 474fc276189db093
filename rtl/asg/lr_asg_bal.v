// Phase group balancer
module lr_asg_bal (
    clk,
    rst_n,
    bal_clear,
    bal_period,
    bal_enable,
    bal_src_n,
    bal_dst_n,
    bal_amt_n,
    bal_src_b,
    bal_dst_b,
    bal_amt_b,
    bal_valid,
    bal_best,
    bal_phase,
    bal_claim,
    bal_flip,
    bal_scan_start,
    bal_scan_done,
    bal_new_src_n,
    bal_new_dst_n,
    bal_new_amt_n,
    bal_new_src_b,
    bal_new_dst_b,
    bal_new_amt_b
);

  `include "lr_asg_defs.vh"

  localparam integer PW = LR_AS_PH_W;
  localparam integer GW = LR_AS_GSUM_W;
  localparam integer MW = LR_AS_MOVE_W;
  localparam integer CW = LR_AS_CLM_W;
  localparam integer NG = LR_AS_NGRP;
  localparam [GW-1:0] GSUM_MAX = {GW{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire bal_clear;
  input wire [2:0] bal_period;
  input wire bal_enable;
  input wire [PW-1:0] bal_src_n;
  input wire [PW-1:0] bal_dst_n;
  input wire [MW-1:0] bal_amt_n;
  input wire [PW-1:0] bal_src_b;
  input wire [PW-1:0] bal_dst_b;
  input wire [MW-1:0] bal_amt_b;
  input wire bal_valid;
  input wire bal_best;
  input wire [PW-1:0] bal_phase;
  input wire [CW-1:0] bal_claim;
  output wire [PW-1:0] bal_flip;
  input wire bal_scan_start;
  output reg bal_scan_done;
  output reg [PW-1:0] bal_new_src_n;
  output reg [PW-1:0] bal_new_dst_n;
  output reg [MW-1:0] bal_new_amt_n;
  output reg [PW-1:0] bal_new_src_b;
  output reg [PW-1:0] bal_new_dst_b;
  output reg [MW-1:0] bal_new_amt_b;

  reg [NG*GW-1:0] group_n_q;
  reg [NG*GW-1:0] group_b_q;
  reg [MW-1:0] left_n_q;
  reg [MW-1:0] left_b_q;

  // decide a move against the budget of the class
  wire [PW-1:0] mask = ~({PW{1'b1}} << bal_period);
  wire [PW-1:0] src = bal_best ? bal_src_b : bal_src_n;
  wire [PW-1:0] dst = bal_best ? bal_dst_b : bal_dst_n;
  wire [MW-1:0] left = bal_best ? left_b_q : left_n_q;
  wire [MW-1:0] claim_ext = {{(MW - CW) {1'b0}}, bal_claim};
  wire move = bal_valid && bal_enable && ((bal_phase & mask) == src) &&
      (bal_claim != {CW{1'b0}}) && (claim_ext <= left);
  assign bal_flip = move ? ((bal_phase ^ dst) & mask) : {PW{1'b0}};

  // register the claim and its new group
  reg add_valid_q;
  reg add_best_q;
  reg [PW-1:0] add_group_q;
  reg [CW-1:0] add_claim_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_best_q <= 1'b0;
      add_group_q <= {PW{1'b0}};
      add_claim_q <= {CW{1'b0}};
      left_n_q <= {MW{1'b0}};
      left_b_q <= {MW{1'b0}};
    end else if (bal_clear) begin
      add_valid_q <= 1'b0;
      left_n_q <= bal_amt_n;
      left_b_q <= bal_amt_b;
    end else begin
      add_valid_q <= bal_valid;
      add_best_q  <= bal_best;
      add_group_q <= (bal_phase ^ bal_flip) & mask;
      add_claim_q <= bal_claim;
      if (move && bal_best) left_b_q <= left_b_q - claim_ext;
      if (move && !bal_best) left_n_q <= left_n_q - claim_ext;
    end
  end

  // add the claim to its group, saturating
  wire [GW-1:0] add_old = add_best_q ? group_b_q[add_group_q*GW+:GW] :
      group_n_q[add_group_q*GW+:GW];
  wire [GW:0] add_sum = {1'b0, add_old} + {{(GW + 1 - CW) {1'b0}}, add_claim_q};
  wire [GW-1:0] add_new = add_sum[GW] ? GSUM_MAX : add_sum[GW-1:0];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_n_q <= {NG * GW{1'b0}};
      group_b_q <= {NG * GW{1'b0}};
    end else if (bal_clear) begin
      group_n_q <= {NG * GW{1'b0}};
      group_b_q <= {NG * GW{1'b0}};
    end else if (add_valid_q) begin
      if (add_best_q) group_b_q[add_group_q*GW+:GW] <= add_new;
      else group_n_q[add_group_q*GW+:GW] <= add_new;
    end
  end

  // scan the groups of the period for the heaviest and the lightest
  reg scan_on_q;
  reg scan_last_q;
  reg [PW-1:0] scan_index_q;
  reg [GW-1:0] max_n_q;
  reg [GW-1:0] min_n_q;
  reg [GW-1:0] max_b_q;
  reg [GW-1:0] min_b_q;
  wire [GW-1:0] scan_n = group_n_q[scan_index_q*GW+:GW];
  wire [GW-1:0] scan_b = group_b_q[scan_index_q*GW+:GW];
  wire scan_first = scan_index_q == {PW{1'b0}};
  wire scan_in = (scan_index_q & ~mask) == {PW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_on_q <= 1'b0;
      scan_last_q <= 1'b0;
      scan_index_q <= {PW{1'b0}};
      max_n_q <= {GW{1'b0}};
      min_n_q <= {GW{1'b0}};
      max_b_q <= {GW{1'b0}};
      min_b_q <= {GW{1'b0}};
      bal_new_src_n <= {PW{1'b0}};
      bal_new_dst_n <= {PW{1'b0}};
      bal_new_src_b <= {PW{1'b0}};
      bal_new_dst_b <= {PW{1'b0}};
    end else if (bal_scan_start) begin
      scan_on_q <= 1'b1;
      scan_last_q <= 1'b0;
      scan_index_q <= {PW{1'b0}};
    end else if (scan_on_q) begin
      scan_index_q <= scan_index_q + 1'b1;
      scan_on_q <= scan_index_q != {PW{1'b1}};
      scan_last_q <= scan_index_q == {PW{1'b1}};
      if (scan_first) begin
        max_n_q <= scan_n;
        min_n_q <= scan_n;
        max_b_q <= scan_b;
        min_b_q <= scan_b;
        bal_new_src_n <= {PW{1'b0}};
        bal_new_dst_n <= {PW{1'b0}};
        bal_new_src_b <= {PW{1'b0}};
        bal_new_dst_b <= {PW{1'b0}};
      end else if (scan_in) begin
        if (scan_n > max_n_q) begin
          max_n_q <= scan_n;
          bal_new_src_n <= scan_index_q;
        end
        if (scan_n < min_n_q) begin
          min_n_q <= scan_n;
          bal_new_dst_n <= scan_index_q;
        end
        if (scan_b > max_b_q) begin
          max_b_q <= scan_b;
          bal_new_src_b <= scan_index_q;
        end
        if (scan_b < min_b_q) begin
          min_b_q <= scan_b;
          bal_new_dst_b <= scan_index_q;
        end
      end
    end else begin
      scan_last_q <= 1'b0;
    end
  end

  // halve the lead of the heaviest group less its threshold
  wire [GW-1:0] diff_n = max_n_q - min_n_q;
  wire [GW-1:0] diff_b = max_b_q - min_b_q;
  wire [GW-1:0] hold_n = {12'd0, max_n_q[GW-1:12]};
  wire [GW-1:0] hold_b = {12'd0, max_b_q[GW-1:12]};
  wire [GW-1:0] excess_n = diff_n - hold_n;
  wire [GW-1:0] excess_b = diff_b - hold_b;

  // The halving drops the low bit of the excess.
  wire bal_unused = ^{excess_n[0], excess_b[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_scan_done <= 1'b0;
      bal_new_amt_n <= {MW{1'b0}};
      bal_new_amt_b <= {MW{1'b0}};
    end else begin
      bal_scan_done <= scan_last_q;
      if (scan_last_q) begin
        bal_new_amt_n <= (diff_n > hold_n) ? excess_n[GW-1:1] : {MW{1'b0}};
        bal_new_amt_b <= (diff_b > hold_b) ? excess_b[GW-1:1] : {MW{1'b0}};
      end
    end
  end

endmodule
