// Granted and used word counters of one port
module lr_mon_count #(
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
    rd_used,
    rd_alloc,
    rd_ack,
    rd_data
);

  `include "lr_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer CNT_W = 48;

  input wire clk;
  input wire rst_n;

  // clearing sweep
  input wire run_en;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;

  // granted words from the replay
  input wire rp_valid;
  output wire rp_ready;
  input wire [LR_ALLOC_W-1:0] rp_alloc;
  input wire [LR_WORD_W-1:0] rp_size;

  // used words from allocation records
  input wire used_valid;
  output wire used_ready;
  input wire [LR_ALLOC_W+LR_WORD_W-1:0] used_data;

  // counter read, rd_start pulses with the counter held until rd_ack
  input wire rd_start;
  input wire rd_used;
  input wire [ADDR_W-1:0] rd_alloc;
  output wire rd_ack;
  output wire [CNT_W-1:0] rd_data;

  reg rd_wait_q;
  reg rd_wait_used_q;
  reg rd_ack_q;
  reg rd_ack_used_q;

  reg granted_wb_q;
  reg [ADDR_W-1:0] granted_addr_q;
  reg [LR_WORD_W-1:0] granted_add_q;
  reg used_wb_q;
  reg [ADDR_W-1:0] used_addr_q;
  reg [LR_WORD_W-1:0] used_add_q;

  wire granted_rd;
  wire used_rd;
  wire granted_upd;
  wire used_upd;
  wire [CNT_W-1:0] granted_rdata;
  wire [CNT_W-1:0] used_rdata;
  wire [CNT_W-1:0] granted_sum;
  wire [CNT_W-1:0] used_sum;
  wire [ADDR_W-1:0] used_alloc;

  // Reduced builds use the low bits of the allocation fields only.
  wire unused_alloc_bits = ^{rp_alloc, used_data[LR_ALLOC_W-1:0]};

  assign used_alloc = used_data[ADDR_W-1:0];

  // hold a counter read until its slice is free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= 1'b0;
      rd_wait_used_q <= 1'b0;
    end else if (rd_start) begin
      rd_wait_q <= 1'b1;
      rd_wait_used_q <= rd_used;
    end else if ((granted_rd && !rd_wait_used_q) || (used_rd && rd_wait_used_q)) begin
      rd_wait_q <= 1'b0;
    end
  end

  // A write-back owns the slice in the cycle after its read, then a waiting
  // counter read, then a new update.
  assign granted_rd = run_en && !granted_wb_q && rd_wait_q && !rd_wait_used_q;
  assign used_rd = run_en && !used_wb_q && rd_wait_q && rd_wait_used_q;
  assign rp_ready = run_en && !granted_wb_q && !(rd_wait_q && !rd_wait_used_q);
  assign used_ready = run_en && !used_wb_q && !(rd_wait_q && rd_wait_used_q);
  assign granted_upd = rp_valid && rp_ready;
  assign used_upd = used_valid && used_ready;

  assign granted_sum = granted_rdata + {{(CNT_W - LR_WORD_W) {1'b0}}, granted_add_q};
  assign used_sum = used_rdata + {{(CNT_W - LR_WORD_W) {1'b0}}, used_add_q};

  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(CNT_W)
  ) u_granted (
      .clk(clk),
      .ram_ce(init_wr | granted_wb_q | granted_rd | granted_upd),
      .ram_we(init_wr | granted_wb_q),
      .ram_addr(init_wr ? init_addr : granted_wb_q ? granted_addr_q : granted_rd ? rd_alloc :
          rp_alloc[ADDR_W-1:0]),
      .ram_wdata(init_wr ? {CNT_W{1'b0}} : granted_sum),
      .ram_rdata(granted_rdata)
  );

  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(CNT_W)
  ) u_used (
      .clk(clk),
      .ram_ce(init_wr | used_wb_q | used_rd | used_upd),
      .ram_we(init_wr | used_wb_q),
      .ram_addr(init_wr ? init_addr : used_wb_q ? used_addr_q : used_rd ? rd_alloc : used_alloc),
      .ram_wdata(init_wr ? {CNT_W{1'b0}} : used_sum),
      .ram_rdata(used_rdata)
  );

  // schedule the write-backs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_wb_q <= 1'b0;
      used_wb_q <= 1'b0;
      rd_ack_q <= 1'b0;
      rd_ack_used_q <= 1'b0;
    end else begin
      granted_wb_q <= granted_upd;
      used_wb_q <= used_upd;
      rd_ack_q <= granted_rd | used_rd;
      rd_ack_used_q <= used_rd;
    end
  end

  always @(posedge clk) begin
    if (granted_upd) begin
      granted_addr_q <= rp_alloc[ADDR_W-1:0];
      granted_add_q  <= rp_size;
    end
    if (used_upd) begin
      used_addr_q <= used_alloc;
      used_add_q  <= used_data[LR_ALLOC_W+:LR_WORD_W];
    end
  end

  assign rd_ack  = rd_ack_q;
  assign rd_data = rd_ack_used_q ? used_rdata : granted_rdata;

endmodule
