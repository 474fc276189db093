// Phase group balancer
module lr_asg_bal #(
    parameter integer NPORT = 4
) (
    clk,
    rst_n,
    bal_ready,
    bal_port,
    bal_frame,
    bal_lc_n,
    bal_lc_b,
    bal_commit,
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

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer PI = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer DEPTH = NPORT * LR_AS_NGRP;
  localparam integer AW = $clog2(DEPTH);
  localparam integer LW = LR_AS_LSUM_W;
  localparam integer CGW = LW + 3;
  localparam integer LDW = LR_AS_LOAD_W;
  localparam integer PW = LR_AS_PH_W;
  localparam integer GW = LR_AS_GSUM_W;
  localparam integer MW = LR_AS_MOVE_W;
  localparam integer CW = LR_AS_CLM_W;
  localparam integer NG = LR_AS_NGRP;
  localparam [GW-1:0] GSUM_MAX = {GW{1'b1}};

  input wire clk;
  input wire rst_n;
  output wire bal_ready;
  input wire [LR_PORT_W-1:0] bal_port;
  input wire [PW-1:0] bal_frame;
  input wire [LW-1:0] bal_lc_n;
  input wire [LW-1:0] bal_lc_b;
  input wire bal_commit;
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

  // keep the capped load of each group as measured when it was due
  reg scan_on_q;
  reg [PW-1:0] scan_index_q;
  wire [PW-1:0] due_group = bal_frame & mask;
  wire [PI-1:0] port = bal_port[PI-1:0];
  wire [2*CGW-1:0] cg_rdata;
  wire [2*CGW-1:0] cg_wdata = {bal_period, bal_lc_b, bal_period, bal_lc_n};
  // clear the table after reset, ahead of the first job
  reg init_on_q;
  reg [AW-1:0] init_index_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_on_q <= 1'b1;
      init_index_q <= {AW{1'b0}};
    end else if (init_on_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_on_q <= init_index_q != {AW{1'b1}};
    end
  end
  assign bal_ready = !init_on_q;

  reg [AW-1:0] cg_addr;
  always @(*) begin
    if (init_on_q) cg_addr = init_index_q;
    else if (bal_commit) cg_addr = {port, due_group};
    else cg_addr = {port, scan_index_q};
  end

  lr_spram #(
      .DEPTH(DEPTH),
      .WIDTH(2 * CGW)
  ) u_capped (
      .clk(clk),
      .ram_ce(init_on_q || bal_commit || scan_on_q),
      .ram_we(init_on_q || bal_commit),
      .ram_addr(cg_addr),
      .ram_wdata(init_on_q ? {2 * CGW{1'b0}} : cg_wdata),
      .ram_rdata(cg_rdata)
  );

  // scan the groups of the period for the heaviest and the lightest
  reg look_on_q;
  reg scan_last_q;
  reg look_last_q;
  reg [PW-1:0] look_index_q;
  reg [LDW-1:0] max_n_q;
  reg [LDW-1:0] min_n_q;
  reg [LDW-1:0] max_b_q;
  reg [LDW-1:0] min_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_on_q <= 1'b0;
      scan_last_q <= 1'b0;
      scan_index_q <= {PW{1'b0}};
    end else if (bal_scan_start) begin
      scan_on_q <= 1'b1;
      scan_last_q <= 1'b0;
      scan_index_q <= {PW{1'b0}};
    end else if (scan_on_q) begin
      scan_index_q <= scan_index_q + 1'b1;
      scan_on_q <= scan_index_q != {PW{1'b1}};
      scan_last_q <= scan_index_q == {PW{1'b1}};
    end else begin
      scan_last_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_on_q <= 1'b0;
      look_last_q <= 1'b0;
      look_index_q <= {PW{1'b0}};
    end else begin
      look_on_q <= scan_on_q;
      look_last_q <= scan_last_q;
      look_index_q <= scan_index_q;
    end
  end

  // add the capped load that applies to the group
  wire [LW-1:0] cg_n = cg_rdata[LW-1:0];
  wire [2:0] cg_n_period = cg_rdata[LW+:3];
  wire [LW-1:0] cg_b = cg_rdata[CGW+:LW];
  wire [2:0] cg_b_period = cg_rdata[CGW+LW+:3];
  wire look_due = look_index_q == due_group;
  reg [LW-1:0] capped_n;
  reg [LW-1:0] capped_b;
  always @(*) begin
    capped_n = {LW{1'b0}};
    capped_b = {LW{1'b0}};
    if (look_due) begin
      capped_n = bal_lc_n;
      capped_b = bal_lc_b;
    end else begin
      if (cg_n_period == bal_period) capped_n = cg_n;
      if (cg_b_period == bal_period) capped_b = cg_b;
    end
  end
  wire [LDW-1:0] load_n = {{(LDW - GW) {1'b0}}, group_n_q[look_index_q*GW+:GW]} +
      {{(LDW - LW - 8) {1'b0}}, capped_n, 8'd0};
  wire [LDW-1:0] load_b = {{(LDW - GW) {1'b0}}, group_b_q[look_index_q*GW+:GW]} +
      {{(LDW - LW - 8) {1'b0}}, capped_b, 8'd0};
  wire look_first = look_index_q == {PW{1'b0}};
  wire look_in = (look_index_q & ~mask) == {PW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_n_q <= {LDW{1'b0}};
      min_n_q <= {LDW{1'b0}};
      max_b_q <= {LDW{1'b0}};
      min_b_q <= {LDW{1'b0}};
      bal_new_src_n <= {PW{1'b0}};
      bal_new_dst_n <= {PW{1'b0}};
      bal_new_src_b <= {PW{1'b0}};
      bal_new_dst_b <= {PW{1'b0}};
    end else if (look_on_q && look_first) begin
      max_n_q <= load_n;
      min_n_q <= load_n;
      max_b_q <= load_b;
      min_b_q <= load_b;
      bal_new_src_n <= {PW{1'b0}};
      bal_new_dst_n <= {PW{1'b0}};
      bal_new_src_b <= {PW{1'b0}};
      bal_new_dst_b <= {PW{1'b0}};
    end else if (look_on_q && look_in) begin
      if (load_n > max_n_q) begin
        max_n_q <= load_n;
        bal_new_src_n <= look_index_q;
      end
      if (load_n < min_n_q) begin
        min_n_q <= load_n;
        bal_new_dst_n <= look_index_q;
      end
      if (load_b > max_b_q) begin
        max_b_q <= load_b;
        bal_new_src_b <= look_index_q;
      end
      if (load_b < min_b_q) begin
        min_b_q <= load_b;
        bal_new_dst_b <= look_index_q;
      end
    end
  end

  // halve the lead of the heaviest group less its threshold
  wire [LDW-1:0] diff_n = max_n_q - min_n_q;
  wire [LDW-1:0] diff_b = max_b_q - min_b_q;
  wire [LDW-1:0] hold_n = {12'd0, max_n_q[LDW-1:12]};
  wire [LDW-1:0] hold_b = {12'd0, max_b_q[LDW-1:12]};
  wire [LDW-1:0] excess_n = diff_n - hold_n;
  wire [LDW-1:0] excess_b = diff_b - hold_b;
  wire [MW-1:0] amt_n = (|excess_n[LDW-1:MW+1]) ? {MW{1'b1}} : excess_n[MW:1];
  wire [MW-1:0] amt_b = (|excess_b[LDW-1:MW+1]) ? {MW{1'b1}} : excess_b[MW:1];

  // The halving drops the low bit of the excess, and a small build uses
  // only the low port bits.
  wire bal_unused = ^{excess_n[0], excess_b[0], bal_port};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_scan_done <= 1'b0;
      bal_new_amt_n <= {MW{1'b0}};
      bal_new_amt_b <= {MW{1'b0}};
    end else begin
      bal_scan_done <= look_last_q;
      if (look_last_q) begin
        bal_new_amt_n <= (diff_n > hold_n) ? amt_n : {MW{1'b0}};
        bal_new_amt_b <= (diff_b > hold_b) ? amt_b : {MW{1'b0}};
      end
    end
  end

endmodule
