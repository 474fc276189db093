// Expected-burst queues of every port
module lr_mon_fifo #(
    parameter integer NPORT = 4,
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 28
) (
    clk,
    rst_n,
    fifo_push,
    fifo_push_port,
    fifo_push_data,
    fifo_read,
    fifo_read_port,
    fifo_read_done,
    fifo_read_data,
    fifo_pop,
    fifo_count
);

  `include "lr_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer RAM_DEPTH = NPORT * DEPTH;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer SEL_W = RAM_ADDR_W - PTR_W;

  input wire clk;
  input wire rst_n;

  input wire fifo_push;
  input wire [LR_PORT_W-1:0] fifo_push_port;
  input wire [WIDTH-1:0] fifo_push_data;

  // head read, data in the next cycle when done
  input wire fifo_read;
  input wire [LR_PORT_W-1:0] fifo_read_port;
  output wire fifo_read_done;
  output wire [WIDTH-1:0] fifo_read_data;

  // pop the head of the port being read
  input wire fifo_pop;
  output wire [NPORT*CNT_W-1:0] fifo_count;

  reg [CNT_W-1:0] wr_ptr_q[0:NPORT-1];
  reg [CNT_W-1:0] rd_ptr_q[0:NPORT-1];
  reg [CNT_W-1:0] push_ptr;
  reg [CNT_W-1:0] read_ptr;
  wire [CNT_W-1:0] push_next;
  wire [CNT_W-1:0] read_next;
  reg [RAM_ADDR_W-1:0] push_addr;
  reg [RAM_ADDR_W-1:0] read_addr;

  genvar gp;
  integer p;

  // Pushes take the SRAM first, and a read in the same cycle is not done.
  assign fifo_read_done = fifo_read && !fifo_push;

  // pick the region and pointer of each access
  always @(*) begin
    push_ptr = wr_ptr_q[0];
    read_ptr = rd_ptr_q[0];
    for (p = 1; p < NPORT; p = p + 1) begin
      if (fifo_push_port == p[LR_PORT_W-1:0]) begin
        push_ptr = wr_ptr_q[p];
      end
      if (fifo_read_port == p[LR_PORT_W-1:0]) begin
        read_ptr = rd_ptr_q[p];
      end
    end
    push_addr = {fifo_push_port[SEL_W-1:0], push_ptr[PTR_W-1:0]};
    read_addr = {fifo_read_port[SEL_W-1:0], read_ptr[PTR_W-1:0]};
  end

  // step one pointer of each kind
  assign push_next = push_ptr + 1'b1;
  assign read_next = read_ptr + 1'b1;

  lr_spram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ram_ce(fifo_push | fifo_read),
      .ram_we(fifo_push),
      .ram_addr(fifo_push ? push_addr : read_addr),
      .ram_wdata(fifo_push_data),
      .ram_rdata(fifo_read_data)
  );

  // advance the pointers of each port
  generate
    for (gp = 0; gp < NPORT; gp = gp + 1) begin : g_port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q[gp] <= {CNT_W{1'b0}};
          rd_ptr_q[gp] <= {CNT_W{1'b0}};
        end else begin
          if (fifo_push && (fifo_push_port == gp)) begin
            wr_ptr_q[gp] <= push_next;
          end
          if (fifo_pop && (fifo_read_port == gp)) begin
            rd_ptr_q[gp] <= read_next;
          end
        end
      end

      assign fifo_count[gp*CNT_W+:CNT_W] = wr_ptr_q[gp] - rd_ptr_q[gp];
    end
  endgenerate

endmodule
