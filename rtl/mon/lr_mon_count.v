// Granted and used word counters
module lr_mon_count #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    run_en,
    init_wr,
    init_addr,
    rp_valid,
    rp_ready,
    rp_alloc,
    rp_held_size,
    used_valid,
    used_ready,
    used_data,
    rd_start,
    rd_port,
    rd_used,
    rd_alloc,
    rd_ack,
    rd_data
);

  `include "lr_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer CNT_W = 48;
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam integer NKIND = 2;

  input wire clk;
  input wire rst_n;

  // clearing sweep
  input wire run_en;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;

  // granted words from the replay
  input wire [NPORT-1:0] rp_valid;
  output wire [NPORT-1:0] rp_ready;
  input wire [NPORT*LR_ALLOC_W-1:0] rp_alloc;
  // granted words of the buffered replay record, held outside until it is
  // taken and valid only for records of size one or more
  input wire [NPORT*LR_WORD_W-1:0] rp_held_size;

  // used words from allocation records
  input wire [NPORT-1:0] used_valid;
  output wire [NPORT-1:0] used_ready;
  input wire [NPORT*USED_W-1:0] used_data;

  // counter read, rd_start pulses with the request held until rd_ack
  input wire rd_start;
  input wire [LR_PORT_W-1:0] rd_port;
  input wire rd_used;
  input wire [ADDR_W-1:0] rd_alloc;
  output wire rd_ack;
  output wire [CNT_W-1:0] rd_data;

  // update buffers, element k*NPORT+p, kind 0 granted and 1 used
  reg [NKIND*NPORT-1:0] buf_valid_q;
  reg [ADDR_W-1:0] buf_addr_q[0:NKIND*NPORT-1];
  reg [LR_WORD_W-1:0] buf_words_q[0:NPORT-1];

  reg rd_wait_q;
  reg rd_kind_q;

  wire [NKIND*NPORT-1:0] in_valid;
  wire [NKIND*NPORT-1:0] in_ready;
  wire [NKIND*NPORT*ADDR_W-1:0] in_addr;
  wire [NPORT*LR_WORD_W-1:0] in_words;
  wire [NKIND*NPORT-1:0] issue;
  reg [NKIND-1:0] rd_take;
  wire [NKIND-1:0] kind_ack;
  wire [NKIND*CNT_W-1:0] kind_count;

  genvar gk;
  genvar gp;

  // Reduced builds use the low bits of the allocation fields only.
  wire unused_alloc_bits = ^{rp_alloc, used_data};

  // gather both kinds of input
  generate
    for (gp = 0; gp < NPORT; gp = gp + 1) begin : g_in
      assign in_valid[gp] = rp_valid[gp];
      assign in_valid[NPORT+gp] = used_valid[gp];
      assign in_addr[gp*ADDR_W+:ADDR_W] = rp_alloc[gp*LR_ALLOC_W+:ADDR_W];
      assign in_addr[(NPORT+gp)*ADDR_W+:ADDR_W] = used_data[gp*USED_W+:ADDR_W];
      assign in_words[gp*LR_WORD_W+:LR_WORD_W] = used_data[gp*USED_W+LR_ALLOC_W+:LR_WORD_W];
      assign rp_ready[gp] = in_ready[gp];
      assign used_ready[gp] = in_ready[NPORT+gp];
    end
  endgenerate

  // A waiting counter read goes ahead of the updates of its kind.
  always @(*) begin : take_reads
    integer k;
    for (k = 0; k < NKIND; k = k + 1) begin
      rd_take[k] = run_en && rd_wait_q && (rd_used == (k == 1));
    end
  end

  // start one update per kind and cycle, the waiting ports in turn
  generate
    for (gk = 0; gk < NKIND; gk = gk + 1) begin : g_arb
      if (NPORT > 1) begin : g_rr
        lr_arb_rr #(
            .NREQ(NPORT)
        ) u_arb (
            .clk(clk),
            .rst_n(rst_n),
            .rr_block(!run_en || rd_take[gk]),
            .rr_req(buf_valid_q[gk*NPORT+:NPORT]),
            .rr_gnt(issue[gk*NPORT+:NPORT])
        );
      end else begin : g_single
        assign issue[gk] = run_en && !rd_take[gk] && buf_valid_q[gk];
      end
    end
  endgenerate

  // take records into empty buffers, or into the one started now
  assign in_ready = {(NKIND * NPORT) {run_en}} & (~buf_valid_q | issue);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= {(NKIND * NPORT) {1'b0}};
    end else begin
      buf_valid_q <= (buf_valid_q & ~issue) | (in_valid & in_ready);
    end
  end

  always @(posedge clk) begin : load_buffers
    integer k;
    for (k = 0; k < NKIND * NPORT; k = k + 1) begin
      if (in_valid[k] && in_ready[k]) begin
        buf_addr_q[k] <= in_addr[k*ADDR_W+:ADDR_W];
      end
    end
    for (k = 0; k < NPORT; k = k + 1) begin
      if (in_valid[NPORT+k] && in_ready[NPORT+k]) begin
        buf_words_q[k] <= in_words[k*LR_WORD_W+:LR_WORD_W];
      end
    end
  end

  // hold a counter read until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= 1'b0;
    end else begin
      if (rd_start) begin
        rd_wait_q <= 1'b1;
      end else if (|rd_take) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (|rd_take) begin
      rd_kind_q <= rd_used;
    end
  end

  assign rd_ack  = |kind_ack;
  assign rd_data = rd_kind_q ? kind_count[CNT_W+:CNT_W] : kind_count[0+:CNT_W];

  // Each kind keeps its counters in two single-port banks and a live-value
  // table (LVT) that names, per entry, the bank holding the value or zero.
  // An update reads the LVT, then the bank it names, and writes the sum one
  // cycle later into the bank that the next update does not read, so a lone
  // port is counted at one update per cycle. The clearing sweep only clears
  // the LVT, one allocation of every port per row.
  generate
    for (gk = 0; gk < NKIND; gk = gk + 1) begin : g_kind
      localparam integer BANK_DEPTH = NPORT * NALLOC;
      localparam integer BANK_ADDR_W = $clog2(BANK_DEPTH);
      localparam integer SEL_W = BANK_ADDR_W - ADDR_W;
      localparam integer ROW_W = 2 * NPORT;

      wire [NPORT-1:0] take = issue[gk*NPORT+:NPORT];
      reg [LR_PORT_W-1:0] issue_port;
      reg [ADDR_W-1:0] issue_addr;
      reg [LR_WORD_W-1:0] issue_add;
      wire issue_valid = rd_take[gk] || (|take);
      wire [ROW_W-1:0] lvt_rdata;

      // LVT read stage
      reg s1_valid_q;
      reg s1_update_q;
      reg [LR_PORT_W-1:0] s1_port_q;
      reg [ADDR_W-1:0] s1_addr_q;
      reg [LR_WORD_W-1:0] s1_add_q;

      // bank read stage
      reg s2_valid_q;
      reg s2_update_q;
      reg [LR_PORT_W-1:0] s2_port_q;
      reg [ADDR_W-1:0] s2_addr_q;
      reg [LR_WORD_W-1:0] s2_add_q;
      reg [ROW_W-1:0] s2_row_q;
      reg [1:0] s2_code_q;
      reg s2_forward_q;

      // last write, kept for the forwards
      reg s3_update_q;
      reg [ADDR_W-1:0] s3_addr_q;
      reg [ROW_W-1:0] s3_row_q;
      reg [CNT_W-1:0] s3_sum_q;

      reg [ROW_W-1:0] s1_row;
      reg [1:0] s1_code;
      reg [ROW_W-1:0] s2_row_new;
      reg [1:0] s2_code_new;
      wire s1_same_row2 = s2_update_q && (s2_addr_q == s1_addr_q);
      wire s1_same_row3 = s3_update_q && (s3_addr_q == s1_addr_q);
      wire s1_forward = s1_same_row2 && (s2_port_q == s1_port_q);
      wire s1_read;
      wire s1_bank;
      wire s2_bank;
      wire [CNT_W-1:0] bank_a_rdata;
      wire [CNT_W-1:0] bank_b_rdata;
      wire [CNT_W-1:0] count;
      wire [CNT_W-1:0] sum;
      wire [BANK_ADDR_W-1:0] s1_bank_addr = {s1_port_q[SEL_W-1:0], s1_addr_q};
      wire [BANK_ADDR_W-1:0] s2_bank_addr = {s2_port_q[SEL_W-1:0], s2_addr_q};

      // select the update or the counter read
      always @(*) begin : pick_issue
        integer p;
        issue_port = rd_port;
        issue_addr = rd_alloc;
        issue_add  = {LR_WORD_W{1'b0}};
        for (p = 0; p < NPORT; p = p + 1) begin
          if (take[p]) begin
            issue_port = p[LR_PORT_W-1:0];
            issue_addr = buf_addr_q[gk*NPORT+p];
            issue_add  = (gk == 0) ? rp_held_size[p*LR_WORD_W+:LR_WORD_W] : buf_words_q[p];
          end
        end
      end

      // The LVT row read in the cycle of the last write is not defined, and
      // the row of the update ahead is not written yet, so both are
      // forwarded.
      always @(*) begin : forward_row
        integer p;
        s1_row = s1_same_row3 ? s3_row_q : lvt_rdata;
        if (s1_same_row2) begin
          s1_row = s2_row_q;
        end
        s1_code = 2'd0;
        for (p = 0; p < NPORT; p = p + 1) begin
          if (s1_port_q == p[LR_PORT_W-1:0]) begin
            s1_code = s1_row[2*p+:2];
          end
        end
      end

      // read the bank that holds the value, write the other one
      assign s1_read = s1_valid_q && !s1_forward && (s1_code != 2'd0);
      assign s1_bank = s1_code[1];
      assign s2_bank = s1_read && !s1_bank;

      always @(*) begin : mark_row
        integer p;
        s2_code_new = s2_bank ? 2'd2 : 2'd1;
        s2_row_new  = s2_row_q;
        for (p = 0; p < NPORT; p = p + 1) begin
          if (s2_port_q == p[LR_PORT_W-1:0]) begin
            s2_row_new[2*p+:2] = s2_code_new;
          end
        end
      end

      lr_tpram #(
          .DEPTH(NALLOC),
          .WIDTH(ROW_W)
      ) u_lvt (
          .clk(clk),
          .ram_re(issue_valid),
          .ram_raddr(issue_addr),
          .ram_rdata(lvt_rdata),
          .ram_we(init_wr || s2_update_q),
          .ram_waddr(init_wr ? init_addr : s2_addr_q),
          .ram_wdata(init_wr ? {ROW_W{1'b0}} : s2_row_new)
      );

      lr_spram #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CNT_W)
      ) u_bank_a (
          .clk(clk),
          .ram_ce((s1_read && !s1_bank) || (s2_update_q && !s2_bank)),
          .ram_we(s2_update_q && !s2_bank),
          .ram_addr((s2_update_q && !s2_bank) ? s2_bank_addr : s1_bank_addr),
          .ram_wdata(sum),
          .ram_rdata(bank_a_rdata)
      );

      lr_spram #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CNT_W)
      ) u_bank_b (
          .clk(clk),
          .ram_ce((s1_read && s1_bank) || (s2_update_q && s2_bank)),
          .ram_we(s2_update_q && s2_bank),
          .ram_addr((s2_update_q && s2_bank) ? s2_bank_addr : s1_bank_addr),
          .ram_wdata(sum),
          .ram_rdata(bank_b_rdata)
      );

      // add to the value read, or to the sum written in the read cycle
      assign count = s2_forward_q ? s3_sum_q : (s2_code_q == 2'd0) ? {CNT_W{1'b0}} :
          s2_code_q[1] ? bank_b_rdata : bank_a_rdata;
      assign sum = count + {{(CNT_W - LR_WORD_W) {1'b0}}, s2_add_q};

      assign kind_ack[gk] = s2_valid_q && !s2_update_q;
      assign kind_count[gk*CNT_W+:CNT_W] = count;

      // advance the stages
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid_q  <= 1'b0;
          s1_update_q <= 1'b0;
          s2_valid_q  <= 1'b0;
          s2_update_q <= 1'b0;
          s3_update_q <= 1'b0;
        end else begin
          s1_valid_q  <= issue_valid;
          s1_update_q <= |take;
          s2_valid_q  <= s1_valid_q;
          s2_update_q <= s1_valid_q && s1_update_q;
          s3_update_q <= s2_update_q;
        end
      end

      always @(posedge clk) begin
        s1_port_q <= issue_port;
        s1_addr_q <= issue_addr;
        s1_add_q <= issue_add;
        s2_port_q <= s1_port_q;
        s2_addr_q <= s1_addr_q;
        s2_add_q <= s1_add_q;
        s2_row_q <= s1_same_row2 ? s2_row_new : s1_row;
        s2_code_q <= s1_code;
        s2_forward_q <= s1_forward;
        s3_addr_q <= s2_addr_q;
        s3_row_q <= s2_row_new;
        s3_sum_q <= sum;
      end
    end
  endgenerate

endmodule
