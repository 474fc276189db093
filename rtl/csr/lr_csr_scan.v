// Admission scan of a shadow slice
module lr_csr_scan #(
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    scan_start,
    scan_overhead,
    scan_capacity,
    scan_req_next,
    scan_gnt,
    scan_index,
    scan_rdata,
    scan_busy,
    scan_done,
    scan_ok,
    scan_rule,
    scan_fail_index,
    scan_total,
    scan_cluster,
    scan_room_grants,
    scan_room_bursts
);

  `include "lr_defs.vh"
  `include "lr_csr_defs.vh"

  localparam integer IDX_W = $clog2(NALLOC);
  localparam integer CNT_W = $clog2(NALLOC + 1);
  localparam [CNT_W-1:0] COUNT_END = NALLOC[CNT_W-1:0];
  localparam [IDX_W-1:0] IDX_END = COUNT_END[IDX_W-1:0] - 1'b1;
  localparam integer SUM_W = 17;
  localparam integer TOTAL_W = SUM_W + 2;
  localparam integer LOAD_W = SUM_W + 1;
  localparam integer CL_W = 14;
  localparam integer GCNT_W = 14;
  localparam integer ONU_IDX_W = (NONU > 1) ? $clog2(NONU) : 1;
  localparam integer ONU_LAST_INT = NONU - 1;
  localparam [ONU_IDX_W-1:0] ONU_LAST = ONU_LAST_INT[ONU_IDX_W-1:0];

  input wire clk;
  input wire rst_n;

  // start, with the overheads and capacity of the scanned port, held
  // until the result
  input wire scan_start;
  input wire [4*8-1:0] scan_overhead;
  input wire [LR_WORD_W-1:0] scan_capacity;

  // slice reads
  output wire scan_req_next;
  input wire scan_gnt;
  output wire [IDX_W-1:0] scan_index;
  input wire [LR_CFG_W-1:0] scan_rdata;

  // result
  output wire scan_busy;
  output reg scan_done;
  output reg scan_ok;
  output reg [3:0] scan_rule;
  output reg [LR_ALLOC_W-1:0] scan_fail_index;
  output reg [LR_WORD_W-1:0] scan_total;
  output wire [8*LR_WORD_W-1:0] scan_cluster;
  output wire [LR_GCNT_W-1:0] scan_room_grants;
  output wire [LR_GCNT_W-1:0] scan_room_bursts;

  reg busy_q;
  reg req_q;
  wire scan_req;
  reg [CNT_W-1:0] issue_q;
  reg [7:0] max_overhead_q;

  // pipeline valids and indices
  reg s1_valid_q;
  reg [IDX_W-1:0] s1_index_q;
  reg s2_valid_q;
  reg [IDX_W-1:0] s2_index_q;
  reg [LR_CFG_W-1:0] s2_entry_q;
  reg s3_valid_q;
  reg [IDX_W-1:0] s3_index_q;
  reg s3_fail_early_q;
  reg s3_fail_late_q;
  reg [3:0] s3_rule_early_q;
  reg [3:0] s3_rule_late_q;
  reg [LOAD_W-1:0] s3_load_q;
  reg [3:0] s3_anchors_q;
  reg [7:0] s3_entry_overhead_q;
  reg s3_onu_ok_q;
  reg [ONU_IDX_W-1:0] s3_onu_q;
  reg [LR_PROF_W-1:0] s3_prof_q;
  reg s3_counted_q;
  reg [CL_W-1:0] s3_anchor_q;
  reg [7:0] s3_hit_q;
  reg [7:0] s3_plus_q;
  reg f1_valid_q;
  reg f2_valid_q;
  reg f3_valid_q;

  // per-ONU flags of the scanned slice: seen, counted and the first profile
  localparam integer FLAG_W = 2 + LR_PROF_W;
  reg clear_q;
  reg [ONU_IDX_W-1:0] clear_index_q;
  wire flag_re;
  wire flag_we;
  wire [ONU_IDX_W-1:0] flag_waddr;
  wire [FLAG_W-1:0] flag_wdata;
  wire [FLAG_W-1:0] flag_rdata;
  reg flag_fwd_q;
  reg [FLAG_W-1:0] flag_fwd_data_q;

  // accumulators
  reg [SUM_W-1:0] load_q;
  reg [GCNT_W-1:0] grants_q;
  reg [GCNT_W-1:0] bursts_q;
  reg [CL_W-1:0] cluster_q[0:7];
  reg failed_q;
  reg [3:0] fail_rule_q;
  reg [IDX_W-1:0] fail_index_q;

  // final stages
  reg [3:0] clusters_f1_q;
  reg [11:0] reserve_f1_q;
  reg [TOTAL_W-1:0] total_f2_q;
  reg eighth_fail_f2_q;
  reg [2:0] eighth_index_f2_q;
  reg grants_fail_f2_q;
  reg bursts_fail_f2_q;
  reg [LR_GCNT_W-1:0] room_grants_f2_q;
  reg [LR_GCNT_W-1:0] room_bursts_f2_q;

  integer e;

  // issue one read per grant, the request from a flop
  assign scan_busy  = busy_q || clear_q;
  assign scan_req   = req_q;
  assign scan_req_next = scan_start || (req_q && !(scan_gnt && (issue_q[IDX_W-1:0] == IDX_END)));
  assign scan_index = issue_q[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      req_q <= 1'b0;
      issue_q <= {CNT_W{1'b0}};
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= scan_req && scan_gnt;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      f1_valid_q <= s3_valid_q && (s3_index_q == IDX_END);
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
      req_q <= scan_req_next;
      if (scan_start) begin
        busy_q  <= 1'b1;
        issue_q <= {CNT_W{1'b0}};
      end else begin
        if (scan_req && scan_gnt) begin
          issue_q <= issue_q + 1'b1;
        end
        if (f3_valid_q) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // register the entry and its index
  always @(posedge clk) begin
    s1_index_q <= issue_q[IDX_W-1:0];
    s2_index_q <= s1_index_q;
    s2_entry_q <= scan_rdata;
    s3_index_q <= s2_index_q;
  end

  // find the largest overhead
  always @(posedge clk) begin
    max_overhead_q <= overhead_max(scan_overhead);
  end

  function [7:0] overhead_max;
    input [4*8-1:0] overheads;
    reg [7:0] low;
    reg [7:0] high;
    begin
      low = (overheads[7:0] > overheads[15:8]) ? overheads[7:0] : overheads[15:8];
      high = (overheads[23:16] > overheads[31:24]) ? overheads[23:16] : overheads[31:24];
      overhead_max = (low > high) ? low : high;
    end
  endfunction

  // entry fields
  wire entry_valid = s2_entry_q[LR_CFG_VALID];
  wire [LR_CLASS_W-1:0] entry_class = s2_entry_q[LR_CFG_CLASS_LSB+:LR_CLASS_W];
  wire [LR_ONU_W-1:0] entry_onu = s2_entry_q[LR_CFG_ONU_LSB+:LR_ONU_W];
  wire [LR_PROF_W-1:0] entry_prof = s2_entry_q[LR_CFG_PROF_LSB+:LR_PROF_W];
  wire [LR_SPREAD_W-1:0] entry_spread = s2_entry_q[LR_CFG_SPREAD_LSB+:LR_SPREAD_W];
  wire [LR_WORD_W-1:0] entry_fixed = s2_entry_q[LR_CFG_FIXED_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] entry_assured = s2_entry_q[LR_CFG_ASSURED_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] entry_max = s2_entry_q[LR_CFG_MAX_LSB+:LR_WORD_W];
  wire [7:0] entry_overhead = scan_overhead[entry_prof*8+:8];
  wire onu_in_range = ({24'd0, entry_onu} < NONU);
  wire [ONU_IDX_W-1:0] onu_index = entry_onu[ONU_IDX_W-1:0];

  // apply the entry rules that need no ONU flags
  wire spread = (entry_spread != LR_SPREAD_NONE);
  wire [3:0] spread_count = 4'd1 << entry_spread;
  wire rule_rate = (entry_fixed > entry_max) || (entry_assured > entry_max);
  wire rule_class = (entry_class == LR_CLASS_FIXED) && (entry_assured != {LR_WORD_W{1'b0}});
  wire rule_spread = spread && (entry_fixed < {12'd0, spread_count});
  wire rule_onu = !onu_in_range;
  wire rule_overhead = (entry_overhead == 8'd0);
  wire fail_early = entry_valid && (rule_rate || rule_class || rule_spread);
  wire fail_late = entry_valid && (rule_onu || rule_overhead);
  reg [3:0] rule_early;

  always @(*) begin
    if (rule_rate) begin
      rule_early = LR_CSR_RULE_RATE;
    end else if (rule_class) begin
      rule_early = LR_CSR_RULE_CLASS;
    end else begin
      rule_early = LR_CSR_RULE_SPREAD;
    end
  end

  // mark the eighths of the anchors and those with one word more
  wire counted = entry_valid && ((!spread && (entry_fixed != {LR_WORD_W{1'b0}})) ||
                                 (entry_assured != {LR_WORD_W{1'b0}}));
  wire anchored = entry_valid && spread;
  wire [LR_WORD_W-1:0] anchor_base = entry_fixed >> entry_spread;
  wire [2:0] anchor_rem = entry_fixed[2:0] & (spread_count[2:0] - 3'd1);
  reg [7:0] eighth_hit;
  reg [7:0] eighth_plus;
  reg [2:0] anchor_k;
  integer k;

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      anchor_k = k[2:0] >> (2'd3 - entry_spread);
      eighth_hit[k] = anchored && ((k[2:0] & ((3'd1 << (2'd3 - entry_spread)) - 3'd1)) == 3'd0);
      eighth_plus[k] = eighth_hit[k] && (anchor_k < anchor_rem);
    end
  end

  // Saturate the anchor length once for the eight cluster adders, because a
  // length beyond CL_W bits saturates every cluster that it reaches.
  wire [16:0] anchor_sum = {1'b0, anchor_base} + {9'd0, entry_overhead};
  wire [CL_W-1:0] anchor_length = (anchor_sum[16:CL_W] != {(17 - CL_W) {1'b0}}) ?
      {CL_W{1'b1}} : anchor_sum[CL_W-1:0];

  // add the rates and the anchor overheads of the entry
  wire [11:0] anchor_overhead = anchored ? ({4'd0, entry_overhead} << entry_spread) : 12'd0;
  wire [LOAD_W-1:0] entry_load = entry_valid ? ({2'd0, entry_fixed} + {2'd0, entry_assured} +
      {{(LOAD_W - 12) {1'b0}}, anchor_overhead}) : {LOAD_W{1'b0}};

  always @(posedge clk) begin
    s3_fail_early_q <= s2_valid_q && fail_early;
    s3_fail_late_q <= s2_valid_q && fail_late;
    s3_rule_early_q <= rule_early;
    s3_rule_late_q <= rule_onu ? LR_CSR_RULE_ONU : LR_CSR_RULE_OVERHEAD;
    s3_load_q <= entry_load;
    s3_anchors_q <= anchored ? spread_count : 4'd0;
    s3_entry_overhead_q <= entry_overhead;
    s3_anchor_q <= anchor_length;
    s3_hit_q <= eighth_hit;
    s3_plus_q <= eighth_plus;
    s3_onu_q <= onu_index;
    s3_prof_q <= entry_prof;
    s3_counted_q <= counted;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_onu_ok_q <= 1'b0;
    end else begin
      s3_onu_ok_q <= flag_re;
    end
  end

  // Clear the ONU flags after reset and after every scan, so that the next
  // scan finds them zero. A scan cannot start while the clear runs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b1;
      clear_index_q <= {ONU_IDX_W{1'b0}};
    end else if (clear_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == ONU_LAST) begin
        clear_q <= 1'b0;
      end
    end else if (f3_valid_q) begin
      clear_q <= 1'b1;
      clear_index_q <= {ONU_IDX_W{1'b0}};
    end
  end

  // look up the ONU flags of the entry, one cycle later
  assign flag_re = s2_valid_q && entry_valid && onu_in_range;

  // A read of the flags written in the same cycle returns the old word, so
  // the written flags are forwarded to the entry behind.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_fwd_q <= 1'b0;
      flag_fwd_data_q <= {FLAG_W{1'b0}};
    end else begin
      flag_fwd_q <= flag_re && s3_onu_ok_q && (s3_onu_q == onu_index);
      flag_fwd_data_q <= flag_wdata;
    end
  end

  wire [FLAG_W-1:0] flags = flag_fwd_q ? flag_fwd_data_q : flag_rdata;
  wire onu_seen = flags[0];
  wire onu_counted = flags[1];
  wire [LR_PROF_W-1:0] onu_prof = flags[2+:LR_PROF_W];

  // apply the profile rule and count descriptors, bursts and overheads
  wire rule_prof = s3_onu_ok_q && onu_seen && (onu_prof != s3_prof_q);
  wire new_onu = s3_onu_ok_q && !onu_seen;
  wire extra_descriptor = s3_onu_ok_q && s3_counted_q && onu_counted;
  wire new_burst = s3_onu_ok_q && s3_counted_q && !onu_counted;
  wire s3_fail = s3_fail_early_q || rule_prof || s3_fail_late_q;
  wire [3:0] s3_rule = s3_fail_early_q ? s3_rule_early_q :
      (rule_prof ? LR_CSR_RULE_PROFILE : s3_rule_late_q);
  wire [GCNT_W-1:0] s3_grants = {{(GCNT_W - 4) {1'b0}}, s3_anchors_q} +
      {{(GCNT_W - 1) {1'b0}}, new_onu} + {{(GCNT_W - 1) {1'b0}}, extra_descriptor};
  wire [GCNT_W-1:0] s3_bursts = {{(GCNT_W - 4) {1'b0}}, s3_anchors_q} +
      {{(GCNT_W - 1) {1'b0}}, new_burst};
  wire [7:0] s3_onu_overhead = new_onu ? s3_entry_overhead_q : 8'd0;

  // update the flags, keeping the profile of the first entry of an ONU
  assign flag_we = clear_q || s3_onu_ok_q;
  assign flag_waddr = clear_q ? clear_index_q : s3_onu_q;
  assign flag_wdata = clear_q ? {FLAG_W{1'b0}} : {
    (onu_seen ? onu_prof : s3_prof_q), (onu_counted || s3_counted_q), 1'b1
  };

  lr_tpram #(
      .DEPTH(NONU),
      .WIDTH(FLAG_W)
  ) u_flags (
      .clk(clk),
      .ram_re(flag_re),
      .ram_raddr(onu_index),
      .ram_rdata(flag_rdata),
      .ram_we(flag_we),
      .ram_waddr(flag_waddr),
      .ram_wdata(flag_wdata)
  );

  // accumulate the load and keep the first failing entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= {SUM_W{1'b0}};
      grants_q <= {GCNT_W{1'b0}};
      bursts_q <= {GCNT_W{1'b0}};
      failed_q <= 1'b0;
      fail_rule_q <= 4'd0;
      fail_index_q <= {IDX_W{1'b0}};
      for (e = 0; e < 8; e = e + 1) begin
        cluster_q[e] <= {CL_W{1'b0}};
      end
    end else if (scan_start) begin
      load_q <= {SUM_W{1'b0}};
      grants_q <= {GCNT_W{1'b0}};
      bursts_q <= {GCNT_W{1'b0}};
      failed_q <= 1'b0;
      for (e = 0; e < 8; e = e + 1) begin
        cluster_q[e] <= {CL_W{1'b0}};
      end
    end else if (s3_valid_q) begin
      load_q <= load_add(load_q, s3_load_q, s3_onu_overhead);
      grants_q <= grants_q + s3_grants;
      bursts_q <= bursts_q + s3_bursts;
      for (e = 0; e < 8; e = e + 1) begin
        if (s3_hit_q[e]) begin
          cluster_q[e] <= cluster_add(cluster_q[e], s3_anchor_q, s3_plus_q[e]);
        end
      end
      if (s3_fail && !failed_q) begin
        failed_q <= 1'b1;
        fail_rule_q <= s3_rule;
        fail_index_q <= s3_index_q;
      end
    end
  end
  // count the clusters and their reserve
  reg [3:0] cluster_count;

  always @(*) begin
    cluster_count = 4'd0;
    for (e = 0; e < 8; e = e + 1) begin
      cluster_count = cluster_count + {3'd0, (cluster_q[e] != {CL_W{1'b0}})};
    end
  end

  always @(posedge clk) begin
    clusters_f1_q <= cluster_count;
    reserve_f1_q  <= {8'd0, cluster_count} * ({4'd0, max_overhead_q} + 12'd1);
  end

  // form the total and the limit checks
  reg eighth_fail;
  reg [2:0] eighth_index;

  always @(*) begin
    eighth_fail  = 1'b0;
    eighth_index = 3'd0;
    for (e = 7; e >= 0; e = e - 1) begin
      if ({{(28 - CL_W) {1'b0}}, cluster_q[e]} > LR_CSR_EIGHTH_LIMIT) begin
        eighth_fail  = 1'b1;
        eighth_index = e[2:0];
      end
    end
  end

  wire [GCNT_W-1:0] grants_used = grants_q + {{(GCNT_W - 4) {1'b0}}, clusters_f1_q};
  wire [GCNT_W-1:0] bursts_used = bursts_q + {{(GCNT_W - 4) {1'b0}}, clusters_f1_q};

  // The room fits LR_GCNT_W bits whenever the GRANTS and BURSTS rules pass,
  // and only an admitted result is taken. The borrow of each subtraction
  // is the rule.
  wire [GCNT_W:0] grants_left = {1'b0, NGRANT[GCNT_W-1:0]} - {1'b0, grants_used};
  wire [GCNT_W:0] bursts_left = {1'b0, NBURST[GCNT_W-1:0]} - {1'b0, bursts_used};
  wire [GCNT_W-1:0] room_grants = grants_left[GCNT_W-1:0];
  wire [GCNT_W-1:0] room_bursts = bursts_left[GCNT_W-1:0];
  wire room_unused = ^{room_grants[GCNT_W-1:LR_GCNT_W], room_bursts[GCNT_W-1:LR_GCNT_W]};

  always @(posedge clk) begin
    total_f2_q <= {2'd0, load_q} + {{(TOTAL_W - 12) {1'b0}}, reserve_f1_q};
    eighth_fail_f2_q <= eighth_fail;
    eighth_index_f2_q <= eighth_index;
    grants_fail_f2_q <= grants_left[GCNT_W];
    bursts_fail_f2_q <= bursts_left[GCNT_W];
    room_grants_f2_q <= room_grants[LR_GCNT_W-1:0];
    room_bursts_f2_q <= room_bursts[LR_GCNT_W-1:0];
  end

  assign scan_room_grants = room_grants_f2_q;
  assign scan_room_bursts = room_bursts_f2_q;

  // report the first failure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_done <= 1'b0;
      scan_ok <= 1'b0;
      scan_rule <= 4'd0;
      scan_fail_index <= {LR_ALLOC_W{1'b0}};
      scan_total <= {LR_WORD_W{1'b0}};
    end else begin
      scan_done <= f3_valid_q;
      if (f3_valid_q) begin
        scan_total <= (total_f2_q[TOTAL_W-1:LR_WORD_W] != 3'd0) ? 16'hFFFF : total_f2_q[LR_WORD_W-1:0];
        scan_fail_index <= {LR_ALLOC_W{1'b0}};
        scan_ok <= 1'b0;
        if (failed_q) begin
          scan_rule <= fail_rule_q;
          scan_fail_index <= {{(LR_ALLOC_W - IDX_W) {1'b0}}, fail_index_q};
        end else if (total_f2_q > {{(TOTAL_W - LR_WORD_W) {1'b0}}, scan_capacity}) begin
          scan_rule <= LR_CSR_RULE_CAPACITY;
        end else if (eighth_fail_f2_q) begin
          scan_rule <= LR_CSR_RULE_EIGHTH;
          scan_fail_index <= {{(LR_ALLOC_W - 3) {1'b0}}, eighth_index_f2_q};
        end else if (grants_fail_f2_q) begin
          scan_rule <= LR_CSR_RULE_GRANTS;
        end else if (bursts_fail_f2_q) begin
          scan_rule <= LR_CSR_RULE_BURSTS;
        end else begin
          scan_rule <= LR_CSR_RULE_NONE;
          scan_ok   <= 1'b1;
        end
      end
    end
  end

  // Sums saturate, because any total above 65,535 words fails the capacity
  // rule and any cluster above 4,860 words fails the eighth rule alike.
  // Rates and overheads share one sum, so its total is the same whether
  // either part or only their sum reaches the bound.
  function [SUM_W-1:0] load_add;
    input [SUM_W-1:0] sum;
    input [LOAD_W-1:0] load;
    input [7:0] overhead;
    reg [SUM_W+1:0] wide;
    begin
      wide = {2'd0, sum} + {1'b0, load} + {{(SUM_W - 6) {1'b0}}, overhead};
      load_add = (wide[SUM_W+1:SUM_W] != 2'd0) ? {SUM_W{1'b1}} : wide[SUM_W-1:0];
    end
  endfunction

  function [CL_W-1:0] cluster_add;
    input [CL_W-1:0] cluster;
    input [CL_W-1:0] anchor;
    input plus;
    reg [CL_W:0] wide;
    begin
      wide = {1'b0, cluster} + {1'b0, anchor} + {{CL_W{1'b0}}, plus};
      cluster_add = wide[CL_W] ? {CL_W{1'b1}} : wide[CL_W-1:0];
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_cluster
      assign scan_cluster[g*LR_WORD_W+:LR_WORD_W] = {{(LR_WORD_W - CL_W) {1'b0}}, cluster_q[g]};
    end
  endgenerate

endmodule
