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

  // per-ONU and per-plan state
  reg [NONU-1:0] onu_seen_q;
  reg [NONU-1:0] onu_bank_q;
  reg [LINK_W-1:0] head_slot_q;
  reg [ORDER_W-1:0] order_cnt_q;
  reg [LINK_W:0] free_q;
  reg [LINK_W-1:0] anc_tail_q[0:LR_BPL_NLIST-1];
  reg [LR_BPL_NLIST-1:0] anc_tail_valid_q;

  // record stages
  reg s0_valid_q;
  reg [LR_BPL_REC_W-1:0] s0_rec_q;
  reg s2_valid_q;
  reg [LR_WORD_W-1:0] s2_base_q;
  reg [7:0] s2_inc_q;
  reg [7:0] s2_member_q;
  reg [OH_W-1:0] s2_oh_q;
  reg s3_valid_q;
  reg [LEN_W-1:0] s3_add_q[0:7];
  reg [7:0] s3_nonzero_q;
  reg [LEN_W-1:0] len_q[0:7];
  reg [LR_GCNT_W-1:0] cnt_q[0:7];

  // record fields
  wire [LR_ONU_W-1:0] s0_onu = s0_rec_q[LR_GR_ONU_LSB+:LR_ONU_W];
  wire [ONU_IDX_W-1:0] s0_onu_index = s0_onu[ONU_IDX_W-1:0];
  wire [LR_PROF_W-1:0] s0_prof = s0_rec_q[LR_GR_PROF_LSB+:LR_PROF_W];
  wire [LR_WORD_W-1:0] s0_size = s0_rec_q[LR_GR_SIZE_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] s0_anchor = s0_rec_q[LR_GR_ANCHOR_LSB+:LR_WORD_W];
  wire [LR_SPREAD_W-1:0] s0_spread = s0_rec_q[LR_GR_SPREAD_LSB+:LR_SPREAD_W];

  wire s0_regular = s0_size != {LR_WORD_W{1'b0}};
  wire s0_anchored = (s0_spread != LR_SPREAD_NONE) && (s0_anchor != {LR_WORD_W{1'b0}});
  wire s0_keep = s0_valid_q && (s0_regular || s0_anchored);
  wire s0_seen = onu_seen_q[s0_onu_index];

  // The per-ONU table holds the reserved entry and the burst order of every
  // ONU seen in the plan. A record reads it on arrival and writes it one
  // cycle later, so the table is kept in two single-port banks: the write
  // takes the bank that the read leaves free, and onu_bank_q remembers which
  // bank holds the newest entry of each ONU. The walk reads the tails only
  // while no record is in flight.
  wire [ONU_IDX_W-1:0] in_onu_index = ing_data[LR_GR_ONU_LSB+:ONU_IDX_W];
  wire table_rd = walk_tail_rd || (ing_valid && onu_seen_q[in_onu_index]);
  wire [ONU_IDX_W-1:0] table_rd_index = walk_tail_rd ? walk_onu[ONU_IDX_W-1:0] : in_onu_index;
  wire table_rd_bank = onu_bank_q[table_rd_index];
  wire table_wr = s0_keep && s0_regular;
  wire table_wr_bank = table_rd ? !table_rd_bank : 1'b0;
  wire [ONU_ENTRY_W-1:0] table_rdata[0:1];
  reg table_bank_q;

  // Forward the entry written in the cycle of this record's read.
  reg fwd_valid_q;
  reg [ONU_IDX_W-1:0] fwd_onu_q;
  reg [ONU_ENTRY_W-1:0] fwd_entry_q;
  wire fwd_hit = fwd_valid_q && (fwd_onu_q == s0_onu_index);
  wire [ONU_ENTRY_W-1:0] s0_entry = fwd_hit ? fwd_entry_q : table_rdata[table_bank_q];
  wire [LINK_W-1:0] s0_tail = s0_entry[LINK_W-1:0];
  wire [ONU_IDX_W-1:0] s0_order = s0_seen ? s0_entry[LINK_W+:ONU_IDX_W] : order_cnt_q[ONU_IDX_W-1:0];
  wire [LINK_W-1:0] free_entry = free_q[LINK_W-1:0];
  wire [LINK_W-1:0] free_after = free_entry + 1'b1;

  // Choose the entry and the reserved successor. The first record of an ONU
  // goes into the entry reserved for the next burst head and reserves two.
  reg [LINK_W-1:0] s0_slot;
  reg [LINK_W-1:0] s0_next;
  reg [LINK_W-1:0] s0_head_next;
  reg [1:0] s0_take;
  always @(*) begin
    s0_slot = free_entry;
    s0_next = {LINK_W{1'b0}};
    s0_head_next = {LINK_W{1'b0}};
    s0_take = 2'd1;
    if (s0_regular && s0_seen) begin
      s0_slot = s0_tail;
      s0_next = free_entry;
    end else if (s0_regular) begin
      s0_slot = head_slot_q;
      s0_next = free_entry;
      s0_head_next = free_after;
      s0_take = 2'd2;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_table
      wire bank_rd = table_rd && (table_rd_bank == bank);
      wire bank_wr = table_wr && (table_wr_bank == bank);
      lr_spram #(
          .DEPTH(NONU),
          .WIDTH(ONU_ENTRY_W)
      ) u_onu (
          .clk(clk),
          .ram_ce(bank_rd || bank_wr),
          .ram_we(bank_wr),
          .ram_addr(bank_wr ? s0_onu_index : table_rd_index),
          .ram_wdata({s0_order, s0_next}),
          .ram_rdata(table_rdata[bank])
      );
    end
  endgenerate

  // anchor list membership, list 0 spread 8, list 1 spread 4 or 8, list 2 any
  wire [LR_BPL_NLIST-1:0] s0_lists = !s0_anchored ? 3'b000 :
      (s0_spread == LR_SPREAD_8) ? 3'b111 :
      (s0_spread == LR_SPREAD_4) ? 3'b110 : 3'b100;

  reg [LR_BPL_NLIST*(LINK_W+1)-1:0] s0_prev;
  always @(*) begin
    for (i = 0; i < LR_BPL_NLIST; i = i + 1) begin
      s0_prev[i*(LINK_W+1)+:LINK_W+1] = {anc_tail_valid_q[i] && s0_lists[i], anc_tail_q[i]};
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

  // split the anchored words over the eighths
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
      w_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      fwd_valid_q <= 1'b0;
      onu_seen_q <= {NONU{1'b0}};
      order_cnt_q <= {ORDER_W{1'b0}};
      free_q <= {{LINK_W{1'b0}}, 1'b1};
      head_slot_q <= {LINK_W{1'b0}};
      anc_tail_valid_q <= {LR_BPL_NLIST{1'b0}};
      for (i = 0; i < 8; i = i + 1) begin
        len_q[i] <= {LEN_W{1'b0}};
        cnt_q[i] <= {LR_GCNT_W{1'b0}};
      end
    end else if (ing_clear) begin
      s0_valid_q <= ing_valid;
      fwd_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      onu_seen_q <= {NONU{1'b0}};
      order_cnt_q <= {ORDER_W{1'b0}};
      free_q <= {{LINK_W{1'b0}}, 1'b1};
      head_slot_q <= {LINK_W{1'b0}};
      anc_tail_valid_q <= {LR_BPL_NLIST{1'b0}};
      for (i = 0; i < 8; i = i + 1) begin
        len_q[i] <= {LEN_W{1'b0}};
        cnt_q[i] <= {LR_GCNT_W{1'b0}};
      end
    end else begin
      s0_valid_q <= ing_valid;
      fwd_valid_q <= table_wr;
      w_valid_q  <= s0_keep;
      s2_valid_q <= s0_keep && s0_anchored;
      s3_valid_q <= s2_valid_q;

      // link the record
      if (s0_keep) begin
        free_q <= free_q + {{(LINK_W - 1) {1'b0}}, s0_take};
        if (s0_regular) begin
          onu_seen_q[s0_onu_index] <= 1'b1;
        end
        if (s0_regular && !s0_seen) begin
          order_cnt_q <= order_cnt_q + 1'b1;
          head_slot_q <= free_after;
        end
        for (i = 0; i < LR_BPL_NLIST; i = i + 1) begin
          if (s0_lists[i]) begin
            anc_tail_valid_q[i] <= 1'b1;
          end
        end
      end

      // add up the clusters
      if (s3_valid_q) begin
        for (i = 0; i < 8; i = i + 1) begin
          if (s3_nonzero_q[i]) begin
            len_q[i] <= len_q[i] + s3_add_q[i];
            cnt_q[i] <= cnt_q[i] + 1'b1;
          end
        end
      end
    end
  end

  // list datapath
  always @(posedge clk) begin
    if (ing_valid) begin
      s0_rec_q <= ing_data[LR_BPL_REC_W-1:0];
    end
    w_addr_q <= s0_slot;
    w_data_q <= {s0_order, s0_prev, s0_head_next, s0_next, s0_rec_q};
    table_bank_q <= table_rd_bank;
    fwd_onu_q <= s0_onu_index;
    fwd_entry_q <= {s0_order, s0_next};
    if (table_wr) begin
      onu_bank_q[s0_onu_index] <= table_wr_bank;
    end
    if (s0_keep) begin
      for (i = 0; i < LR_BPL_NLIST; i = i + 1) begin
        if (s0_lists[i]) begin
          anc_tail_q[i] <= s0_slot;
        end
      end
    end

    // stage 2, anchored shares
    s2_base_q <= s0_base;
    s2_inc_q <= s0_inc;
    s2_member_q <= s0_member;
    s2_oh_q <= ing_oh_table[s0_prof*OH_W+:OH_W];

    // stage 3, cluster increments
    for (i = 0; i < 8; i = i + 1) begin
      s3_add_q[i] <= {{(LEN_W - LR_WORD_W) {1'b0}}, s2_base_q} + {{(LEN_W - 1) {1'b0}}, s2_inc_q[i]}
          + {{(LEN_W - OH_W) {1'b0}}, s2_oh_q};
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
  assign ing_idle = !s0_valid_q && !w_valid_q && !s2_valid_q && !s3_valid_q;
  assign ing_free = free_q;
  assign ing_onu_tail = table_rdata[table_bank_q][LINK_W-1:0];

endmodule
