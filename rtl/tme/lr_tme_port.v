// TM table and update pipeline of one port
module lr_tme_port #(
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    run_en,
    used_en,
    init_wr,
    init_addr,
    rp_valid,
    rp_ready,
    rp_data,
    rp_high,
    used_valid,
    used_ready,
    used_data,
    p1_rd,
    p1_index,
    table_rdata,
    busy
);

  `include "lr_defs.vh"
  `include "lr_tme_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam integer SUM_W = LR_TME_AVG_W + 1;

  input wire clk;
  input wire rst_n;
  input wire run_en;
  input wire used_en;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;

  input wire rp_valid;
  output wire rp_ready;
  input wire [LR_RP_W-1:0] rp_data;
  input wire [LR_TME_HIGH_W-1:0] rp_high;

  input wire used_valid;
  output wire used_ready;
  input wire [USED_W-1:0] used_data;

  input wire p1_rd;
  input wire [ADDR_W-1:0] p1_index;
  output wire [LR_TME_E_W-1:0] table_rdata;

  output wire busy;

  // input buffers, one record each
  reg used_buf_q;
  reg [ADDR_W-1:0] used_addr_q;
  reg [LR_WORD_W-1:0] used_words_q;
  reg rp_buf_q;
  reg [ADDR_W-1:0] rp_addr_q;
  reg [LR_WORD_W-1:0] rp_size_q;
  reg [LR_TME_SEQ_W-1:0] rp_seq_q;
  reg [LR_TME_HIGH_W-1:0] rp_high_q;
  reg rp_older_q;
  reg [LR_TME_SEQ_W-1:0] seq_q;

  // update whose read is in flight
  reg rd_q;
  reg rd_grant_q;
  reg [ADDR_W-1:0] rd_addr_q;
  reg [LR_WORD_W-1:0] rd_words_q;
  reg [LR_TME_SEQ_W-1:0] rd_seq_q;
  reg [LR_TME_HIGH_W-1:0] rd_high_q;

  // stage 1: entry after the add or the fold of the averages
  reg s1_q;
  reg s1_fold_q;
  reg [ADDR_W-1:0] s1_addr_q;
  reg [LR_TME_E_W-1:0] s1_entry_q;
  reg [LR_TME_HIGH_W-1:0] s1_high_q;

  // stage 2: entry to write
  reg s2_q;
  reg [ADDR_W-1:0] s2_addr_q;
  reg [LR_TME_E_W-1:0] s2_entry_q;

  wire rp_xfer;
  wire rp_load;
  wire used_xfer;
  wire pick_grant;
  wire op_valid;
  wire [ADDR_W-1:0] op_addr;
  wire hazard;
  wire issue;
  wire write;

  reg [LR_TME_E_W-1:0] s1_entry;
  reg s1_fold;
  reg [SUM_W-1:0] used_sum;
  reg [SUM_W-1:0] grant_sum;
  reg [LR_WORD_W:0] add_sum;
  reg [LR_TME_E_W-1:0] s2_entry;
  reg [LR_TME_AVG_W+LR_TME_HIGH_W-1:0] used_scaled;
  reg [LR_TME_AVG_W+LR_TME_HIGH_W-1:0] grant_scaled;
  reg [LR_TME_AVG_W+1:0] times_three;
  reg [LR_TME_AVG_W-3:0] high_est;
  reg [LR_TME_AVG_W-3:0] quarter_est;
  reg [LR_TME_AVG_W+2:0] times_five;
  wire [LR_TME_AVG_W-1:0] s1_avg_used;
  wire [LR_TME_AVG_W-1:0] s1_avg_grant;

  // take records into empty buffers
  assign rp_ready = run_en && !rp_buf_q;
  assign used_ready = run_en && used_en && !used_buf_q;
  assign rp_xfer = rp_valid && rp_ready;
  assign rp_load = rp_xfer && (rp_data[LR_ME_SIZE_LSB+:LR_WORD_W] != {LR_WORD_W{1'b0}});
  assign used_xfer = used_valid && used_ready;

  // issue the older buffered update, one every second cycle at most
  assign pick_grant = rp_buf_q && (!used_buf_q || rp_older_q);
  assign op_valid = rp_buf_q || used_buf_q;
  assign op_addr = pick_grant ? rp_addr_q : used_addr_q;
  assign hazard = s1_q && (s1_addr_q == op_addr);
  assign write = s2_q && !init_wr && !p1_rd;
  assign issue = run_en && op_valid && !hazard && !rd_q && !s2_q && !init_wr && !p1_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_buf_q <= 1'b0;
      rp_buf_q <= 1'b0;
      rp_older_q <= 1'b0;
      seq_q <= {LR_TME_SEQ_W{1'b0}};
    end else begin
      if (used_xfer) begin
        used_buf_q <= 1'b1;
      end else if (issue && !pick_grant) begin
        used_buf_q <= 1'b0;
      end
      if (rp_load) begin
        rp_buf_q <= 1'b1;
      end else if (issue && pick_grant) begin
        rp_buf_q <= 1'b0;
      end

      // a record taken while the other buffer holds one is the newer
      if (rp_load) begin
        rp_older_q <= 1'b0;
      end else if (used_xfer) begin
        rp_older_q <= rp_buf_q && !(issue && pick_grant);
      end

      if (rp_xfer && rp_data[LR_RP_LAST]) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (used_xfer) begin
      used_addr_q  <= used_data[ADDR_W-1:0];
      used_words_q <= used_data[LR_ALLOC_W+:LR_WORD_W];
    end
    if (rp_load) begin
      rp_addr_q <= rp_data[LR_ME_ALLOC_LSB+:ADDR_W];
      rp_size_q <= rp_data[LR_ME_SIZE_LSB+:LR_WORD_W];
      rp_seq_q  <= seq_q;
      rp_high_q <= rp_high;
    end
  end

  // TM table slice
  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(LR_TME_E_W)
  ) u_table (
      .clk(clk),
      .ram_ce(init_wr || p1_rd || write || issue),
      .ram_we(init_wr || write),
      .ram_addr(init_wr ? init_addr : p1_rd ? p1_index : write ? s2_addr_q : op_addr),
      .ram_wdata(init_wr ? {LR_TME_E_W{1'b0}} : s2_entry_q),
      .ram_rdata(table_rdata)
  );

  // stage 1: add used or granted words, or fold the averages
  always @(*) begin
    s1_entry = table_rdata;
    s1_fold = 1'b0;
    used_sum = {1'b0, table_rdata[LR_TME_E_AVGU_LSB+:LR_TME_AVG_W]} +
        {1'b0, table_rdata[LR_TME_E_USED_LSB+:LR_WORD_W], 4'd0};
    grant_sum = {1'b0, table_rdata[LR_TME_E_AVGG_LSB+:LR_TME_AVG_W]} +
        {1'b0, table_rdata[LR_TME_E_GNT_LSB+:LR_WORD_W], 4'd0};
    add_sum = {1'b0, rd_words_q};
    if (!rd_grant_q) begin
      add_sum = {1'b0, table_rdata[LR_TME_E_USED_LSB+:LR_WORD_W]} + {1'b0, rd_words_q};
      s1_entry[LR_TME_E_USED_LSB+:LR_WORD_W] = add_sum[LR_WORD_W] ? {LR_WORD_W{1'b1}} :
          add_sum[LR_WORD_W-1:0];
    end else if (table_rdata[LR_TME_E_SEQ_LSB+:LR_TME_SEQ_W] == rd_seq_q) begin
      add_sum = {1'b0, table_rdata[LR_TME_E_GNT_LSB+:LR_WORD_W]} + {1'b0, rd_words_q};
      s1_entry[LR_TME_E_GNT_LSB+:LR_WORD_W] = add_sum[LR_WORD_W] ? {LR_WORD_W{1'b1}} :
          add_sum[LR_WORD_W-1:0];
    end else begin
      s1_fold = 1'b1;
      s1_entry[LR_TME_E_AVGU_LSB+:LR_TME_AVG_W] = used_sum[SUM_W-1:1];
      s1_entry[LR_TME_E_AVGG_LSB+:LR_TME_AVG_W] = grant_sum[SUM_W-1:1];
      s1_entry[LR_TME_E_USED_LSB+:LR_WORD_W] = {LR_WORD_W{1'b0}};
      s1_entry[LR_TME_E_GNT_LSB+:LR_WORD_W] = rd_words_q;
      s1_entry[LR_TME_E_SEQ_LSB+:LR_TME_SEQ_W] = rd_seq_q;
    end
  end

  // The fold halves each sum, so its low bit is dropped. Reduced builds use
  // only the low allocation bits, and a replay record carries more than a
  // grant.
  wire unused_bits = ^{used_sum[0], grant_sum[0], used_data, rp_data};

  // stage 2: the estimate of a fold
  assign s1_avg_used  = s1_entry_q[LR_TME_E_AVGU_LSB+:LR_TME_AVG_W];
  assign s1_avg_grant = s1_entry_q[LR_TME_E_AVGG_LSB+:LR_TME_AVG_W];

  always @(*) begin
    s2_entry = s1_entry_q;
    used_scaled = {s1_avg_used, {LR_TME_HIGH_W{1'b0}}};
    grant_scaled = s1_avg_grant * s1_high_q;
    times_three = {1'b0, s1_avg_used, 1'b0} + {2'b00, s1_avg_used};
    high_est = times_three[LR_TME_AVG_W+1:4] + {{(LR_TME_AVG_W - 3) {1'b0}}, |times_three[3:0]};
    times_five = {1'b0, s1_avg_used, 2'b00} + {3'b000, s1_avg_used};
    quarter_est = times_five[LR_TME_AVG_W+2:6] + {{(LR_TME_AVG_W - 4) {1'b0}}, |times_five[5:0]};
    if (s1_fold_q) begin
      if ((s1_high_q != {LR_TME_HIGH_W{1'b0}}) && (used_scaled >= grant_scaled)) begin
        s2_entry[LR_TME_E_EST_LSB+:LR_WORD_W] = (|high_est[LR_TME_AVG_W-3:LR_WORD_W]) ?
            {LR_WORD_W{1'b1}} : high_est[LR_WORD_W-1:0];
      end else begin
        s2_entry[LR_TME_E_EST_LSB+:LR_WORD_W] = (|quarter_est[LR_TME_AVG_W-3:LR_WORD_W]) ?
            {LR_WORD_W{1'b1}} : quarter_est[LR_WORD_W-1:0];
      end
    end
  end

  // advance the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
      s1_q <= 1'b0;
      s2_q <= 1'b0;
    end else begin
      rd_q <= issue;
      if (rd_q) begin
        s1_q <= 1'b1;
      end else if (s1_q && !s2_q) begin
        s1_q <= 1'b0;
      end
      if (s1_q && !s2_q) begin
        s2_q <= 1'b1;
      end else if (write) begin
        s2_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rd_grant_q <= pick_grant;
      rd_addr_q  <= op_addr;
      rd_words_q <= pick_grant ? rp_size_q : used_words_q;
      rd_seq_q   <= rp_seq_q;
      rd_high_q  <= rp_high_q;
    end
    if (rd_q) begin
      s1_fold_q  <= s1_fold;
      s1_addr_q  <= rd_addr_q;
      s1_entry_q <= s1_entry;
      s1_high_q  <= rd_high_q;
    end
    if (s1_q && !s2_q) begin
      s2_addr_q  <= s1_addr_q;
      s2_entry_q <= s2_entry;
    end
  end

  assign busy = used_buf_q || rp_buf_q || rd_q || s1_q || s2_q;

endmodule
