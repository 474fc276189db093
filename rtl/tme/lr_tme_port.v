// TM table slice and input buffers of one port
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
    op_valid,
    op_grant,
    op_addr,
    op_words,
    op_seq,
    op_high,
    issue,
    issue_read,
    p1_rd,
    p1_index,
    wr_en,
    wr_addr,
    wr_data,
    table_rdata
);

  `include "lr_defs.vh"
  `include "lr_tme_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;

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

  // oldest buffered update, offered to the shared pipeline
  output wire op_valid;
  output wire op_grant;
  output wire [ADDR_W-1:0] op_addr;
  output wire [LR_WORD_W-1:0] op_words;
  output wire [LR_TME_SEQ_W-1:0] op_seq;
  output wire [LR_TME_HIGH_W-1:0] op_high;
  input wire issue;
  input wire issue_read;

  // slice accesses granted by lr_tme
  input wire p1_rd;
  input wire [ADDR_W-1:0] p1_index;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [LR_TME_E_W-1:0] wr_data;
  output wire [LR_TME_E_W-1:0] table_rdata;

  reg used_buf_q;
  reg [ADDR_W-1:0] used_addr_q;
  reg [LR_WORD_W-1:0] used_words_q;
  reg used_skid_q;
  reg [ADDR_W-1:0] used_skid_addr_q;
  reg [LR_WORD_W-1:0] used_skid_words_q;
  reg rp_buf_q;
  reg [ADDR_W-1:0] rp_addr_q;
  reg [LR_WORD_W-1:0] rp_size_q;
  reg rp_last_q;
  reg [LR_TME_HIGH_W-1:0] rp_high_q;
  reg [1:0] rp_after_q;
  reg [1:0] used_count;
  reg [LR_TME_SEQ_W-1:0] seq_q;

  wire pick_grant;
  wire rp_xfer;
  wire rp_load;
  wire used_xfer;
  wire used_issue;
  wire used_to_skid;
  wire used_refill;

  // issue the older buffered update
  assign pick_grant = rp_buf_q && (rp_after_q == 2'd0);
  assign op_valid = rp_buf_q || used_buf_q;
  assign op_grant = pick_grant;
  assign op_addr = pick_grant ? rp_addr_q : used_addr_q;
  assign op_words = pick_grant ? rp_size_q : used_words_q;
  assign op_high = rp_high_q;

  // A buffered last record has already advanced the replay number.
  assign op_seq = seq_q - {{(LR_TME_SEQ_W - 1) {1'b0}}, rp_last_q};

  // Take a used-word record while the skid register is empty. The ready
  // then leaves a flop, because the issue comes too late for it.
  assign rp_ready = run_en && (!rp_buf_q || (issue && pick_grant));
  assign used_ready = run_en && used_en && !used_skid_q;
  assign rp_xfer = rp_valid && rp_ready;
  assign rp_load = rp_xfer && (rp_data[LR_ME_SIZE_LSB+:LR_WORD_W] != {LR_WORD_W{1'b0}});
  assign used_xfer = used_valid && used_ready;
  assign used_issue = issue && !pick_grant;
  assign used_to_skid = used_xfer && used_buf_q && !used_issue;
  assign used_refill = used_issue && used_skid_q;

  // count the used-word records left after this edge
  always @(*) begin
    used_count = {1'b0, used_buf_q} + {1'b0, used_skid_q} + {1'b0, used_xfer} -
        {1'b0, used_issue};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_buf_q <= 1'b0;
      used_skid_q <= 1'b0;
      rp_buf_q <= 1'b0;
      rp_after_q <= 2'd0;
      seq_q <= {LR_TME_SEQ_W{1'b0}};
    end else begin
      used_buf_q  <= used_count != 2'd0;
      used_skid_q <= used_count == 2'd2;
      if (rp_load) begin
        rp_buf_q <= 1'b1;
      end else if (issue && pick_grant) begin
        rp_buf_q <= 1'b0;
      end

      // Count the used-word records ahead of the buffered replay record. A
      // used-word record taken at the same edge counts as older.
      if (rp_load) begin
        rp_after_q <= used_count;
      end else if (used_issue && rp_buf_q) begin
        rp_after_q <= rp_after_q - 1'b1;
      end

      if (rp_xfer && rp_data[LR_RP_LAST]) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (used_refill) begin
      used_addr_q  <= used_skid_addr_q;
      used_words_q <= used_skid_words_q;
    end else if (used_xfer && !used_to_skid) begin
      used_addr_q  <= used_data[ADDR_W-1:0];
      used_words_q <= used_data[LR_ALLOC_W+:LR_WORD_W];
    end
    if (used_to_skid) begin
      used_skid_addr_q  <= used_data[ADDR_W-1:0];
      used_skid_words_q <= used_data[LR_ALLOC_W+:LR_WORD_W];
    end
    if (rp_load) begin
      rp_addr_q <= rp_data[LR_ME_ALLOC_LSB+:ADDR_W];
      rp_size_q <= rp_data[LR_ME_SIZE_LSB+:LR_WORD_W];
      rp_last_q <= rp_data[LR_RP_LAST];
      rp_high_q <= rp_high;
    end
  end

  // Reduced builds use only the low allocation bits, and a replay record
  // carries more than a grant.
  wire unused_bits = ^{used_data, rp_data};

  // TM table slice
  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(LR_TME_E_W)
  ) u_table (
      .clk(clk),
      .ram_ce(init_wr || p1_rd || wr_en || issue_read),
      .ram_we(init_wr || wr_en),
      .ram_addr(init_wr ? init_addr : p1_rd ? p1_index : wr_en ? wr_addr : op_addr),
      .ram_wdata(wr_data),
      .ram_rdata(table_rdata)
  );

endmodule
