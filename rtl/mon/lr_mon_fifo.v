// SRAM FIFO with a registered head
module lr_mon_fifo #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 28
) (
    clk,
    rst_n,
    fifo_push,
    fifo_push_data,
    fifo_pop,
    fifo_head_valid,
    fifo_head_data,
    fifo_ram_count,
    fifo_empty
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;

  input wire clk;
  input wire rst_n;

  input wire fifo_push;
  input wire [WIDTH-1:0] fifo_push_data;
  input wire fifo_pop;

  output wire fifo_head_valid;
  output wire [WIDTH-1:0] fifo_head_data;
  output wire [CNT_W-1:0] fifo_ram_count;
  output wire fifo_empty;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg rd_pending_q;
  reg head_valid_q;
  reg [WIDTH-1:0] head_data_q;

  wire ram_read;
  wire [WIDTH-1:0] ram_rdata;

  // Pushes take the SRAM first. The head is refilled only when it is empty
  // or popped, so one read is in flight at most.
  assign ram_read = !fifo_push && (ram_count_q != {CNT_W{1'b0}}) && !rd_pending_q &&
      (!head_valid_q || fifo_pop);

  lr_spram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ram_ce(fifo_push | ram_read),
      .ram_we(fifo_push),
      .ram_addr(fifo_push ? wr_ptr_q : rd_ptr_q),
      .ram_wdata(fifo_push_data),
      .ram_rdata(ram_rdata)
  );

  // advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      rd_pending_q <= 1'b0;
    end else begin
      if (fifo_push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      ram_count_q  <= ram_count_q + {{(CNT_W - 1) {1'b0}}, fifo_push} -
          {{(CNT_W - 1) {1'b0}}, ram_read};
      rd_pending_q <= ram_read;
    end
  end

  // load the head from the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (rd_pending_q) begin
      head_valid_q <= 1'b1;
    end else if (fifo_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_pending_q) begin
      head_data_q <= ram_rdata;
    end
  end

  assign fifo_head_valid = head_valid_q;
  assign fifo_head_data = head_data_q;
  assign fifo_ram_count = ram_count_q;
  assign fifo_empty = !head_valid_q && !rd_pending_q && (ram_count_q == {CNT_W{1'b0}});

endmodule
