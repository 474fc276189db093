// Burst planner record ingest
module lr_bpl_ingest #(
    parameter integer NONU   = 256,
    parameter integer LINK_W = 10
) (
    clk,
    rst_n,
    ing_clear,
    ing_valid,
    ing_data,
    ing_oh_table,
    ing_ram_we,
    ing_ram_addr,
    ing_ram_wdata,
    ing_idle,
    ing_free,
    ing_len,
    ing_cnt,
    ing_anc_tail,
    ing_anc_tail_valid,
    ing_order_cnt,
    walk_tail_rd,
    walk_onu,
    ing_onu_tail
);

  `include "lr_defs.vh"
  `include "lr_bpl_defs.vh"

  localparam integer ONU_IDX_W = (NONU > 1) ? $clog2(NONU) : 1;
  localparam integer ORDER_W = $clog2(NONU + 1);
  localparam integer GL_NEXT_LSB = LR_BPL_REC_W;
  localparam integer GL_HEAD_LSB = GL_NEXT_LSB + LINK_W;
  localparam integer GL_PREV_LSB = GL_HEAD_LSB + LINK_W;
  localparam integer GL_ORDER_LSB = GL_PREV_LSB + LR_BPL_NLIST * (LINK_W + 1);
  localparam integer GL_W = GL_ORDER_LSB + ONU_IDX_W;
  localparam integer ONU_ENTRY_W = ONU_IDX_W + LINK_W;
  localparam integer OH_W = LR_BPL_OH_W;
  localparam integer LEN_W = LR_BPL_LEN_W;

  input wire clk;
  input wire rst_n;
  input wire ing_clear;
  input wire ing_valid;
  input wire [LR_GR_W-1:0] ing_data;
  input wire [LR_NPROF*OH_W-1:0] ing_oh_table;

  // grant-list writes
  output wire ing_ram_we;
  output wire [LINK_W-1:0] ing_ram_addr;
  output wire [GL_W-1:0] ing_ram_wdata;
  output wire ing_idle;
  output wire [LINK_W:0] ing_free;

  // per-eighth sums and list tails
  output wire [8*LEN_W-1:0] ing_len;
  output wire [8*LR_GCNT_W-1:0] ing_cnt;
  output wire [LR_BPL_NLIST*LINK_W-1:0] ing_anc_tail;
  output wire [LR_BPL_NLIST-1:0] ing_anc_tail_valid;
  output wire [ORDER_W-1:0] ing_order_cnt;

  // tail lookup for the walk, answered in the next cycle
  input wire walk_tail_rd;
  input wire [LR_ONU_W-1:0] walk_onu;
  output wire [LINK_W-1:0] ing_onu_tail;

  integer i;

  // per-plan state
  reg [LINK_W-1:0] head_slot_q;
  reg [ORDER_W-1:0] order_cnt_q;
  reg [LINK_W:0] free_q;
  reg [LINK_W-1:0] anc_tail_q[0:LR_BPL_NLIST-1];
  reg [LR_BPL_NLIST-1:0] anc_tail_valid_q;

  // record stages
  reg s0_valid_q;
  reg [LR_BPL_REC_W-1:0] s0_rec_q;
  reg s1_valid_q;
  reg [LR_BPL_REC_W-1:0] s1_rec_q;
  reg [ONU_ENTRY_W-1:0] s1_entry_q;
  reg s2_valid_q;
  reg [LR_WORD_W-1:0] s2_base_q;
  reg [7:0] s2_inc_q;
  reg [7:0] s2_member_q;
  reg [OH_W-1:0] s2_oh_q;
  reg s3_valid_q;
  reg [LEN_W-1:0] s3_add_q;
  reg [7:0] s3_inc_q;
  reg [7:0] s3_nonzero_q;
  reg [LEN_W-1:0] len_q[0:7];
  reg [LR_GCNT_W-1:0] cnt_q[0:7];

  // record fields
  wire [LR_PROF_W-1:0] s0_prof = s0_rec_q[LR_GR_PROF_LSB+:LR_PROF_W];
  wire [LR_WORD_W-1:0] s0_anchor = s0_rec_q[LR_GR_ANCHOR_LSB+:LR_WORD_W];
  wire [LR_SPREAD_W-1:0] s0_spread = s0_rec_q[LR_GR_SPREAD_LSB+:LR_SPREAD_W];
  wire s0_anchored = (s0_spread != LR_SPREAD_NONE) && (s0_anchor != {LR_WORD_W{1'b0}});
  wire [LR_ONU_W-1:0] s1_onu = s1_rec_q[LR_GR_ONU_LSB+:LR_ONU_W];
  wire [ONU_IDX_W-1:0] s1_onu_index = s1_onu[ONU_IDX_W-1:0];
  wire [LR_WORD_W-1:0] s1_size = s1_rec_q[LR_GR_SIZE_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] s1_anchor = s1_rec_q[LR_GR_ANCHOR_LSB+:LR_WORD_W];
  wire [LR_SPREAD_W-1:0] s1_spread = s1_rec_q[LR_GR_SPREAD_LSB+:LR_SPREAD_W];

  wire s1_regular = s1_size != {LR_WORD_W{1'b0}};
  wire s1_anchored = (s1_spread != LR_SPREAD_NONE) && (s1_anchor != {LR_WORD_W{1'b0}});
  wire s1_keep = s1_valid_q && (s1_regular || s1_anchored);

  // The ONU table holds the reserved entry and the burst order of every ONU
  // seen in the plan, and the order table the ONU of every burst order. They
  // are never cleared: an ONU counts as seen only when its order is below
  // the plan's count and the order table names it back, so stale entries of
  // earlier plans and the contents after reset are harmless. A record reads
  // the ONU table on arrival, the order table one cycle later, and writes
  // both in the cycle after that.
  wire [ONU_IDX_W-1:0] in_onu_index = ing_data[LR_GR_ONU_LSB+:ONU_IDX_W];
  wire onu_rd = walk_tail_rd || ing_valid;
  wire [ONU_IDX_W-1:0] onu_rd_index = walk_tail_rd ? walk_onu[ONU_IDX_W-1:0] : in_onu_index;
  wire [ONU_ENTRY_W-1:0] onu_rdata;
  wire [ONU_IDX_W-1:0] order_rdata;
  wire table_wr = s1_keep && s1_regular;

  // Forward the entries written in the two cycles after this record's
  // read, newest first. The older one was written in the cycle of the read
  // itself, where the RAM returns no defined word.
  reg fwd_valid_q[0:1];
  reg [ONU_IDX_W-1:0] fwd_onu_q[0:1];
  reg [ONU_ENTRY_W-1:0] fwd_entry_q[0:1];
  wire fwd_new = fwd_valid_q[0] && (fwd_onu_q[0] == s1_onu_index);
  wire fwd_old = fwd_valid_q[1] && (fwd_onu_q[1] == s1_onu_index);
  wire fwd_hit = fwd_new || fwd_old;
  wire [ONU_ENTRY_W-1:0] s1_entry = fwd_new ? fwd_entry_q[0] : fwd_old ? fwd_entry_q[1] : s1_entry_q;

  // seen test on the stored order, void when the order read met a write
  reg order_clash_q;
  wire [ONU_IDX_W-1:0] s1_stored_order = s1_entry_q[LINK_W+:ONU_IDX_W];

  // An entry never written reads as unknown in simulation and counts as not
  // seen here.
  reg s1_stored_seen;
  always @(*) begin
    s1_stored_seen = 1'b0;
    if (!order_clash_q && ({1'b0, s1_stored_order} < order_cnt_q) &&
        (order_rdata == s1_onu_index)) begin
      s1_stored_seen = 1'b1;
    end
  end
  wire s1_seen = fwd_hit || s1_stored_seen;
  wire order_wr = table_wr && !s1_seen;

  wire [LINK_W-1:0] s1_tail = s1_entry[LINK_W-1:0];
  wire [ONU_IDX_W-1:0] s1_order = s1_seen ? s1_entry[LINK_W+:ONU_IDX_W] : order_cnt_q[ONU_IDX_W-1:0];
  wire [LINK_W-1:0] free_entry = free_q[LINK_W-1:0];
  wire [LINK_W-1:0] free_after = free_entry + 1'b1;

  // Choose the entry and the reserved successor. The first record of an ONU
  // goes into the entry reserved for the next burst head and reserves two.
  reg [LINK_W-1:0] s1_slot;
  reg [LINK_W-1:0] s1_next;
  reg [LINK_W-1:0] s1_head_next;
  reg [1:0] s1_take;
  always @(*) begin
    s1_slot = free_entry;
    s1_next = {LINK_W{1'b0}};
    s1_head_next = {LINK_W{1'b0}};
    s1_take = 2'd1;
    if (s1_regular && s1_seen) begin
      s1_slot = s1_tail;
      s1_next = free_entry;
    end else if (s1_regular) begin
      s1_slot = head_slot_q;
      s1_next = free_entry;
      s1_head_next = free_after;
      s1_take = 2'd2;
    end
  end

  // ONU table, read by records and by the walk
  lr_tpram #(
      .DEPTH(NONU),
      .WIDTH(ONU_ENTRY_W)
  ) u_onu (
      .clk(clk),
      .ram_re(onu_rd),
      .ram_raddr(onu_rd_index),
      .ram_rdata(onu_rdata),
      .ram_we(table_wr),
      .ram_waddr(s1_onu_index),
      .ram_wdata({s1_order, s1_next})
  );

  // order table
  wire [ONU_IDX_W-1:0] order_rd_index = onu_rdata[LINK_W+:ONU_IDX_W];
  lr_tpram #(
      .DEPTH(NONU),
      .WIDTH(ONU_IDX_W)
  ) u_order (
      .clk(clk),
      .ram_re(s0_valid_q),
      .ram_raddr(order_rd_index),
      .ram_rdata(order_rdata),
      .ram_we(order_wr),
      .ram_waddr(order_cnt_q[ONU_IDX_W-1:0]),
      .ram_wdata(s1_onu_index)
  );

  // anchor list membership, list 0 spread 8, list 1 spread 4 or 8, list 2 any
  wire [LR_BPL_NLIST-1:0] s1_lists = !s1_anchored ? 3'b000 :
      (s1_spread == LR_SPREAD_8) ? 3'b111 :
      (s1_spread == LR_SPREAD_4) ? 3'b110 : 3'b100;

  reg [LR_BPL_NLIST*(LINK_W+1)-1:0] s1_prev;
  always @(*) begin
    for (i = 0; i < LR_BPL_NLIST; i = i + 1) begin
      s1_prev[i*(LINK_W+1)+:LINK_W+1] = {anc_tail_valid_q[i] && s1_lists[i], anc_tail_q[i]};
    end
  end

  // Register the list write, so that the tail lookup does not run into the
  // RAM address pins in the same cycle.
  reg w_valid_q;
  reg [LINK_W-1:0] w_addr_q;
  reg [GL_W-1:0] w_data_q;

  assign ing_ram_we = w_valid_q;
  assign ing_ram_addr = w_addr_q;
  assign ing_ram_wdata = w_data_q;

  // The window flag is not planned in this release.
  wire unused_window = ing_data[LR_GR_WINDOW];

  // Split the anchored words over the eighths. The sums do not wait for
  // the seen test, so they start from the first stage.
  wire [LR_WORD_W-1:0] s0_base = s0_anchor >> s0_spread;
  wire [2:0] s0_rem = s0_anchor[2:0] & ~(3'b111 << s0_spread);
  wire [7:0] s0_inc;
  wire [7:0] s0_member;

  genvar e;
  generate
    for (e = 0; e < 8; e = e + 1) begin : g_share
      localparam [2:0] EIGHTH = e;
      wire [2:0] anchor_index = (s0_spread == LR_SPREAD_8) ? EIGHTH :
          (s0_spread == LR_SPREAD_4) ? {1'b0, EIGHTH[2:1]} : {2'b00, EIGHTH[2]};
      assign s0_member[e] = s0_anchored && ((s0_spread == LR_SPREAD_8) ||
          ((s0_spread == LR_SPREAD_4) && !EIGHTH[0]) || (EIGHTH[1:0] == 2'b00));
      assign s0_inc[e] = anchor_index < s0_rem;
    end
  endgenerate

  // list heads, tails and record stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      fwd_valid_q[0] <= 1'b0;
      fwd_valid_q[1] <= 1'b0;
      order_cnt_q <= {ORDER_W{1'b0}};
      free_q <= {{LINK_W{1'b0}}, 1'b1};
      head_slot_q <= {LINK_W{1'b0}};
      anc_tail_valid_q <= {LR_BPL_NLIST{1'b0}};
    end else if (ing_clear) begin
      s0_valid_q <= ing_valid;
      s1_valid_q <= 1'b0;
      fwd_valid_q[0] <= 1'b0;
      fwd_valid_q[1] <= 1'b0;
      w_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      order_cnt_q <= {ORDER_W{1'b0}};
      free_q <= {{LINK_W{1'b0}}, 1'b1};
      head_slot_q <= {LINK_W{1'b0}};
      anc_tail_valid_q <= {LR_BPL_NLIST{1'b0}};
    end else begin
      s0_valid_q <= ing_valid;
      s1_valid_q <= s0_valid_q;
      fwd_valid_q[0] <= table_wr;
      fwd_valid_q[1] <= fwd_valid_q[0];
      w_valid_q <= s1_keep;
      s2_valid_q <= s0_valid_q && s0_anchored;
      s3_valid_q <= s2_valid_q;

      // link the record
      if (s1_keep) begin
        free_q <= free_q + {{(LINK_W - 1) {1'b0}}, s1_take};
        if (s1_regular && !s1_seen) begin
          order_cnt_q <= order_cnt_q + 1'b1;
          head_slot_q <= free_after;
        end
        for (i = 0; i < LR_BPL_NLIST; i = i + 1) begin
          if (s1_lists[i]) begin
            anc_tail_valid_q[i] <= 1'b1;
          end
        end
      end

    end
  end

  // The cluster sums are cleared at every plan start before anything reads
  // them, so they go without reset.
  always @(posedge clk) begin
    for (i = 0; i < 8; i = i + 1) begin
      if (ing_clear) begin
        len_q[i] <= {LEN_W{1'b0}};
        cnt_q[i] <= {LR_GCNT_W{1'b0}};
      end else if (s3_valid_q && s3_nonzero_q[i]) begin
        len_q[i] <= len_q[i] + s3_add_q + {{(LEN_W - 1) {1'b0}}, s3_inc_q[i]};
        cnt_q[i] <= cnt_q[i] + 1'b1;
      end
    end
  end

  // list datapath
  always @(posedge clk) begin
    if (ing_valid) begin
      s0_rec_q <= ing_data[LR_BPL_REC_W-1:0];
    end
    s1_rec_q <= s0_rec_q;
    s1_entry_q <= onu_rdata;
    order_clash_q <= order_wr && (order_cnt_q[ONU_IDX_W-1:0] == order_rd_index);
    w_addr_q <= s1_slot;
    w_data_q <= {s1_order, s1_prev, s1_head_next, s1_next, s1_rec_q};
    fwd_onu_q[0] <= s1_onu_index;
    fwd_entry_q[0] <= {s1_order, s1_next};
    fwd_onu_q[1] <= fwd_onu_q[0];
    fwd_entry_q[1] <= fwd_entry_q[0];
    if (s1_keep) begin
      for (i = 0; i < LR_BPL_NLIST; i = i + 1) begin
        if (s1_lists[i]) begin
          anc_tail_q[i] <= s1_slot;
        end
      end
    end

    // stage 2, anchored shares
    s2_base_q <= s0_base;
    s2_inc_q <= s0_inc;
    s2_member_q <= s0_member;
    s2_oh_q <= ing_oh_table[s0_prof*OH_W+:OH_W];

    // stage 3, share and overhead of every eighth of the record
    s3_add_q <= {{(LEN_W - LR_WORD_W) {1'b0}}, s2_base_q} + {{(LEN_W - OH_W) {1'b0}}, s2_oh_q};
    s3_inc_q <= s2_inc_q;
    for (i = 0; i < 8; i = i + 1) begin
      s3_nonzero_q[i] <= s2_valid_q && s2_member_q[i] && (s2_inc_q[i] || (s2_base_q != {LR_WORD_W{1'b0}}));
    end
  end

  // outputs
  generate
    for (e = 0; e < 8; e = e + 1) begin : g_sum
      assign ing_len[e*LEN_W+:LEN_W] = len_q[e];
      assign ing_cnt[e*LR_GCNT_W+:LR_GCNT_W] = cnt_q[e];
    end
    for (e = 0; e < LR_BPL_NLIST; e = e + 1) begin : g_list
      assign ing_anc_tail[e*LINK_W+:LINK_W] = anc_tail_q[e];
    end
  endgenerate

  assign ing_anc_tail_valid = anc_tail_valid_q;
  assign ing_order_cnt = order_cnt_q;
  assign ing_idle = !s0_valid_q && !s1_valid_q && !w_valid_q && !s2_valid_q && !s3_valid_q;
  assign ing_free = free_q;
  assign ing_onu_tail = onu_rdata[LINK_W-1:0];

endmodule
