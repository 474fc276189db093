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
    rp_size,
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
  input wire [NPORT*LR_WORD_W-1:0] rp_size;

  // used words from allocation records
  input wire [NPORT-1:0] used_valid;
  output wire [NPORT-1:0] used_ready;
  input wire [NPORT*USED_W-1:0] used_data;

  // counter read, rd_start pulses with the request held until rd_ack
  input wire rd_start;
  input wire [LR_PORT_W-1:0] rd_port;
  input wire rd_used;
  input wire [ADDR_W-1:0] rd_alloc;
  output reg rd_ack;
  output reg [CNT_W-1:0] rd_data;

  // update buffers, element k*NPORT+p, kind 0 granted and 1 used
  reg [NKIND*NPORT-1:0] buf_valid_q;
  reg [ADDR_W-1:0] buf_addr_q[0:NKIND*NPORT-1];
  reg [LR_WORD_W-1:0] buf_words_q[0:NKIND*NPORT-1];

  reg rd_wait_q;

  // write-back stage per kind
  reg [NKIND-1:0] wb_valid_q;
  reg [LR_PORT_W-1:0] wb_port_q[0:NKIND-1];
  reg [ADDR_W-1:0] wb_addr_q[0:NKIND-1];
  reg [LR_WORD_W-1:0] wb_add_q[0:NKIND-1];
  reg rd_kind_q;

  // last write per kind, for a read of the same entry in the write cycle
  reg [NKIND-1:0] fw_valid_q;
  reg [LR_PORT_W-1:0] fw_port_q[0:NKIND-1];
  reg [ADDR_W-1:0] fw_addr_q[0:NKIND-1];
  reg [CNT_W-1:0] fw_sum_q[0:NKIND-1];

  wire [NKIND*NPORT-1:0] in_valid;
  wire [NKIND*NPORT-1:0] in_ready;
  wire [NKIND*NPORT*ADDR_W-1:0] in_addr;
  wire [NKIND*NPORT*LR_WORD_W-1:0] in_words;
  wire [NKIND*NPORT*CNT_W-1:0] ram_rdata;
  wire [NKIND*NPORT-1:0] issue;
  reg [NKIND-1:0] issue_any;
  reg [NKIND-1:0] rd_take;
  reg [NKIND-1:0] forward;
  reg [CNT_W-1:0] count[0:NKIND-1];
  reg [CNT_W-1:0] sum[0:NKIND-1];
  reg [ADDR_W-1:0] write_addr[0:NKIND-1];
  reg [CNT_W-1:0] write_data[0:NKIND-1];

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
      assign in_words[gp*LR_WORD_W+:LR_WORD_W] = rp_size[gp*LR_WORD_W+:LR_WORD_W];
      assign in_words[(NPORT+gp)*LR_WORD_W+:LR_WORD_W] = used_data[gp*USED_W+LR_ALLOC_W+:LR_WORD_W];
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

  always @(*) begin : any_issue
    integer k;
    for (k = 0; k < NKIND; k = k + 1) begin
      issue_any[k] = |issue[k*NPORT+:NPORT];
    end
  end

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
        buf_addr_q[k]  <= in_addr[k*ADDR_W+:ADDR_W];
        buf_words_q[k] <= in_words[k*LR_WORD_W+:LR_WORD_W];
      end
    end
  end

  // hold a counter read until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= 1'b0;
      rd_ack <= 1'b0;
      wb_valid_q <= {NKIND{1'b0}};
      fw_valid_q <= {NKIND{1'b0}};
    end else begin
      if (rd_start) begin
        rd_wait_q <= 1'b1;
      end else if (|rd_take) begin
        rd_wait_q <= 1'b0;
      end
      rd_ack <= |rd_take;
      wb_valid_q <= issue_any;
      fw_valid_q <= wb_valid_q;
    end
  end

  // The write-back of an update and the read of the next one share a cycle,
  // so the entry and sum written are kept one cycle for the forward.
  always @(posedge clk) begin : load_write_back
    integer k;
    integer p;
    if (|rd_take) begin
      rd_kind_q <= rd_used;
    end
    for (k = 0; k < NKIND; k = k + 1) begin
      if (rd_take[k]) begin
        wb_port_q[k] <= rd_port;
        wb_addr_q[k] <= rd_alloc;
      end
      for (p = 0; p < NPORT; p = p + 1) begin
        if (issue[k*NPORT+p]) begin
          wb_port_q[k] <= p[LR_PORT_W-1:0];
          wb_addr_q[k] <= buf_addr_q[k*NPORT+p];
          wb_add_q[k]  <= buf_words_q[k*NPORT+p];
        end
      end
      fw_port_q[k] <= wb_port_q[k];
      fw_addr_q[k] <= wb_addr_q[k];
      fw_sum_q[k]  <= sum[k];
    end
  end

  // Take the count read for an update or a counter read, which both leave
  // their port in wb_port_q, or the sum written in the read cycle, and add.
  always @(*) begin : add_count
    integer k;
    integer p;
    for (k = 0; k < NKIND; k = k + 1) begin
      count[k] = ram_rdata[k*NPORT*CNT_W+:CNT_W];
      for (p = 1; p < NPORT; p = p + 1) begin
        if (wb_port_q[k] == p[LR_PORT_W-1:0]) begin
          count[k] = ram_rdata[(k*NPORT+p)*CNT_W+:CNT_W];
        end
      end
      forward[k] = fw_valid_q[k] && (fw_port_q[k] == wb_port_q[k]) && (fw_addr_q[k] == wb_addr_q[k]);
      if (forward[k]) begin
        count[k] = fw_sum_q[k];
      end
      sum[k] = count[k] + {{(CNT_W - LR_WORD_W) {1'b0}}, wb_add_q[k]};
      write_addr[k] = init_wr ? init_addr : wb_addr_q[k];
      write_data[k] = init_wr ? {CNT_W{1'b0}} : sum[k];
    end
    rd_data = rd_kind_q ? count[1] : count[0];
  end

  // counter slices, one per port and kind
  generate
    for (gk = 0; gk < NKIND; gk = gk + 1) begin : g_kind
      for (gp = 0; gp < NPORT; gp = gp + 1) begin : g_port
        localparam integer E = gk * NPORT + gp;
        wire write = wb_valid_q[gk] && (wb_port_q[gk] == gp);
        wire read_rd = rd_take[gk] && (rd_port == gp);

        lr_tpram #(
            .DEPTH(NALLOC),
            .WIDTH(CNT_W)
        ) u_slice (
            .clk(clk),
            .ram_re(read_rd || issue[E]),
            .ram_raddr(read_rd ? rd_alloc : buf_addr_q[E]),
            .ram_rdata(ram_rdata[E*CNT_W+:CNT_W]),
            .ram_we(init_wr || write),
            .ram_waddr(write_addr[gk]),
            .ram_wdata(write_data[gk])
        );
      end
    end
  endgenerate

endmodule
