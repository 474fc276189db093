// Map region reader with ONU filter
module lr_map_reader #(
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512
) (
    clk,
    rst_n,
    rd_start,
    rd_start_region,
    rd_start_len,
    rd_start_filter,
    rd_stop,
    rd_busy,
    rd_region,
    rd_filter,
    ram_req,
    ram_gnt,
    ram_addr,
    ram_rdata,
    out_valid,
    out_ready,
    out_entry,
    out_last
);

  `include "lr_defs.vh"

  localparam integer ADDR_W = $clog2(NGRANT);
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_PTR_W = 2;
  localparam integer COUNT_W = 3;

  input wire clk;
  input wire rst_n;

  // start and stop
  input wire rd_start;
  input wire [1:0] rd_start_region;
  input wire [LR_GCNT_W-1:0] rd_start_len;
  input wire [NONU-1:0] rd_start_filter;
  input wire rd_stop;
  output wire rd_busy;
  output wire [1:0] rd_region;
  output wire [NONU-1:0] rd_filter;

  // region read port
  output wire ram_req;
  input wire ram_gnt;
  output wire [ADDR_W-1:0] ram_addr;
  input wire [LR_ME_W-1:0] ram_rdata;

  // kept entries
  output wire out_valid;
  input wire out_ready;
  output wire [LR_ME_W-1:0] out_entry;
  output wire out_last;

  reg rd_busy_q;
  reg [1:0] rd_region_q;
  reg [LR_GCNT_W-1:0] rd_len_q;
  reg [LR_GCNT_W-1:0] rd_next_q;
  reg [NONU-1:0] rd_filter_q;
  reg rd_s1_valid_q;
  reg rd_s1_last_q;
  reg rd_end_seen_q;
  reg rd_sent_any_q;

  reg [LR_ME_W-1:0] rd_fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] rd_wr_ptr_q;
  reg [FIFO_PTR_W-1:0] rd_rd_ptr_q;
  reg [COUNT_W-1:0] rd_count_q;

  wire rd_more;
  wire rd_room;
  wire rd_keep;
  wire rd_push;
  wire rd_pop;
  wire rd_done;
  wire [LR_ONU_W-1:0] rd_onu;

  // issue reads while the FIFO has room for every read in flight
  assign rd_more = rd_next_q < rd_len_q;
  assign rd_room = (rd_count_q + {{(COUNT_W - 1) {1'b0}}, rd_s1_valid_q}) < FIFO_DEPTH[COUNT_W-1:0];
  assign ram_req = rd_busy_q && !rd_stop && rd_more && rd_room;
  assign ram_addr = rd_next_q[ADDR_W-1:0];

  // filter the returning entry, keeping quiet windows, which name no ONU
  assign rd_onu = ram_rdata[LR_ME_ONU_LSB+:LR_ONU_W];
  assign rd_keep = rd_filter_q[rd_onu] || ram_rdata[LR_ME_WINDOW];
  assign rd_push = rd_s1_valid_q && rd_keep;

  // Hold the head until the next kept entry or the region end is known, so
  // that the last flag always marks the last entry sent.
  assign out_valid = rd_busy_q && ((rd_count_q >= 3'd2) || (rd_end_seen_q &&
      (rd_count_q == 3'd1 || (rd_count_q == 3'd0 && !rd_sent_any_q))));
  assign out_last = rd_end_seen_q && (rd_count_q <= 3'd1);
  assign out_entry = (rd_count_q == 3'd0) ? {LR_ME_W{1'b0}} : rd_fifo_q[rd_rd_ptr_q];
  assign rd_pop = out_valid && out_ready && (rd_count_q != 3'd0);
  assign rd_done = out_valid && out_ready && out_last;

  assign rd_busy = rd_busy_q;
  assign rd_region = rd_region_q;
  assign rd_filter = rd_filter_q;

  // control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rd_region_q <= 2'd0;
      rd_len_q <= {LR_GCNT_W{1'b0}};
      rd_next_q <= {LR_GCNT_W{1'b0}};
      rd_s1_valid_q <= 1'b0;
      rd_s1_last_q <= 1'b0;
      rd_end_seen_q <= 1'b0;
      rd_sent_any_q <= 1'b0;
      rd_wr_ptr_q <= {FIFO_PTR_W{1'b0}};
      rd_rd_ptr_q <= {FIFO_PTR_W{1'b0}};
      rd_count_q <= {COUNT_W{1'b0}};
    end else if (rd_stop) begin
      rd_busy_q <= 1'b0;
      rd_s1_valid_q <= 1'b0;
      rd_end_seen_q <= 1'b0;
      rd_count_q <= {COUNT_W{1'b0}};
      rd_wr_ptr_q <= {FIFO_PTR_W{1'b0}};
      rd_rd_ptr_q <= {FIFO_PTR_W{1'b0}};
    end else if (rd_start) begin
      rd_busy_q <= 1'b1;
      rd_region_q <= rd_start_region;
      rd_len_q <= rd_start_len;
      rd_next_q <= {LR_GCNT_W{1'b0}};
      rd_s1_valid_q <= 1'b0;
      rd_s1_last_q <= 1'b0;
      rd_end_seen_q <= (rd_start_len == {LR_GCNT_W{1'b0}});
      rd_sent_any_q <= 1'b0;
      rd_count_q <= {COUNT_W{1'b0}};
      rd_wr_ptr_q <= {FIFO_PTR_W{1'b0}};
      rd_rd_ptr_q <= {FIFO_PTR_W{1'b0}};
    end else begin
      // advance the reads
      rd_s1_valid_q <= ram_req && ram_gnt;
      rd_s1_last_q  <= (rd_next_q + 1'b1) == rd_len_q;
      if (ram_req && ram_gnt) begin
        rd_next_q <= rd_next_q + 1'b1;
      end
      if (rd_s1_valid_q && rd_s1_last_q) begin
        rd_end_seen_q <= 1'b1;
      end

      // move the FIFO
      if (rd_push) begin
        rd_wr_ptr_q <= rd_wr_ptr_q + 1'b1;
      end
      if (rd_pop) begin
        rd_rd_ptr_q <= rd_rd_ptr_q + 1'b1;
      end
      rd_count_q <= rd_count_q + {{(COUNT_W - 1) {1'b0}}, rd_push} - {{(COUNT_W - 1) {1'b0}}, rd_pop};
      if (out_valid && out_ready) begin
        rd_sent_any_q <= 1'b1;
      end
      if (rd_done) begin
        rd_busy_q <= 1'b0;
      end
    end
  end

  // filter vector and FIFO storage
  always @(posedge clk) begin
    if (rd_start && !rd_stop) begin
      rd_filter_q <= rd_start_filter;
    end
    if (rd_push && !rd_stop && !rd_start) begin
      rd_fifo_q[rd_wr_ptr_q] <= ram_rdata;
    end
  end

endmodule
