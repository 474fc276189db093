// Event queue of one port
module lr_evq_port (
    clk,
    rst_n,
    ev_valid,
    ev_data,
    ev_enable,
    pop,
    ovf_clear,
    irq_en_write,
    irq_en_value,
    pop_data,
    level,
    overflow,
    irq_en,
    irq
);

  `include "lr_defs.vh"
  `include "lr_evq_defs.vh"

  localparam integer NSRC = LR_EVS_N;
  localparam integer ROW_DATA_W = NSRC * LR_EV_W;
  localparam integer RAM_W = ROW_DATA_W + NSRC;

  input wire clk;
  input wire rst_n;
  input wire [NSRC-1:0] ev_valid;
  input wire [NSRC*LR_EV_W-1:0] ev_data;
  input wire [15:0] ev_enable;
  input wire pop;
  input wire ovf_clear;
  input wire irq_en_write;
  input wire irq_en_value;
  output reg [LR_EV_W-1:0] pop_data;
  output reg [LR_EVQ_LEVEL_W-1:0] level;
  output reg overflow;
  output reg irq_en;
  output reg irq;

  // row pointers and the read of the head row
  reg [LR_EVQ_ROW_W-1:0] head_row_q;
  reg [LR_EVQ_ROW_W-1:0] tail_row_q;
  reg [LR_EVQ_COUNT_W-1:0] taken_q;
  reg read_q;

  reg [NSRC-1:0] accept;
  reg [NSRC-1:0] insert;
  reg [LR_EVQ_LEVEL_W-1:0] room;
  reg [LR_EVQ_LEVEL_W-1:0] count;
  reg drop;
  reg [LR_EVQ_COUNT_W-1:0] seen;
  reg [LR_EVQ_COUNT_W-1:0] lane;
  reg last_of_row;
  wire row_write;
  wire do_pop;
  wire [RAM_W-1:0] row_rdata;
  wire [NSRC-1:0] row_mask;
  wire [LR_EVQ_LEVEL_W-1:0] level_next;
  wire overflow_next;
  wire irq_en_next;
  integer s;

  // Fit the enabled records into the room in source order. Each source
  // counts the enabled sources ahead of it, so that no insert waits on the
  // decision of the one ahead.
  reg [LR_EVQ_COUNT_W-1:0] ahead;
  always @(*) begin
    room   = LR_EVQ_DEPTH[LR_EVQ_LEVEL_W-1:0] - level;
    accept = {NSRC{1'b0}};
    insert = {NSRC{1'b0}};
    ahead = {LR_EVQ_COUNT_W{1'b0}};
    for (s = 0; s < NSRC; s = s + 1) begin
      accept[s] = ev_valid[s] && ev_enable[ev_data[s*LR_EV_W+LR_EV_CODE_LSB+:4]];
      insert[s] = accept[s] && ({{(LR_EVQ_LEVEL_W - LR_EVQ_COUNT_W) {1'b0}}, ahead} < room);
      ahead = ahead + {{(LR_EVQ_COUNT_W - 1) {1'b0}}, accept[s]};
    end
    drop  = {{(LR_EVQ_LEVEL_W - LR_EVQ_COUNT_W) {1'b0}}, ahead} > room;
    count = drop ? room : {{(LR_EVQ_LEVEL_W - LR_EVQ_COUNT_W) {1'b0}}, ahead};
  end

  // A cycle with records writes one row, every source in its own lane and
  // the inserted lanes as a mask, so that no record ever waits for a write.
  assign row_write = (accept != {NSRC{1'b0}}) && (level != LR_EVQ_DEPTH[LR_EVQ_LEVEL_W-1:0]);

  // read the head row for the oldest record
  assign do_pop = pop && (level != {LR_EVQ_LEVEL_W{1'b0}});

  lr_tpram #(
      .DEPTH(LR_EVQ_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk(clk),
      .ram_re(do_pop),
      .ram_raddr(head_row_q),
      .ram_rdata(row_rdata),
      .ram_we(row_write),
      .ram_waddr(tail_row_q),
      .ram_wdata({insert, ev_data})
  );

  // Find the lane of the popped record, the n-th set bit of the row mask
  // with n records of the row already read. The head row moves on in the
  // cycle after the pop, once its mask is known, so pops must be at least
  // two cycles apart. The unit register bus never issues them closer.
  assign row_mask = row_rdata[RAM_W-1:ROW_DATA_W];

  always @(*) begin
    lane = {LR_EVQ_COUNT_W{1'b0}};
    seen = {LR_EVQ_COUNT_W{1'b0}};
    last_of_row = 1'b0;
    for (s = 0; s < NSRC; s = s + 1) begin
      if (row_mask[s]) begin
        last_of_row = seen == taken_q;
        if (seen == taken_q) begin
          lane = s[LR_EVQ_COUNT_W-1:0];
        end
        seen = seen + 1'b1;
      end
    end
  end

  always @(*) begin
    pop_data = row_rdata[LR_EV_W-1:0];
    for (s = 1; s < NSRC; s = s + 1) begin
      if (lane == s[LR_EVQ_COUNT_W-1:0]) begin
        pop_data = row_rdata[s*LR_EV_W+:LR_EV_W];
      end
    end
  end

  // pointers, flags and the interrupt
  assign level_next = level + count - {{(LR_EVQ_LEVEL_W - 1) {1'b0}}, do_pop};
  assign overflow_next = drop || (overflow && !ovf_clear);
  assign irq_en_next = irq_en_write ? irq_en_value : irq_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_row_q <= {LR_EVQ_ROW_W{1'b0}};
      tail_row_q <= {LR_EVQ_ROW_W{1'b0}};
      taken_q <= {LR_EVQ_COUNT_W{1'b0}};
      read_q <= 1'b0;
      level <= {LR_EVQ_LEVEL_W{1'b0}};
      overflow <= 1'b0;
      irq_en <= 1'b1;
      irq <= 1'b0;
    end else begin
      read_q <= do_pop;
      if (read_q) begin
        if (last_of_row) begin
          head_row_q <= head_row_q + 1'b1;
          taken_q <= {LR_EVQ_COUNT_W{1'b0}};
        end else begin
          taken_q <= taken_q + 1'b1;
        end
      end
      if (row_write) begin
        tail_row_q <= tail_row_q + 1'b1;
      end
      level <= level_next;
      overflow <= overflow_next;
      irq_en <= irq_en_next;
      irq <= irq_en_next && ((level_next != {LR_EVQ_LEVEL_W{1'b0}}) || overflow_next);
    end
  end

endmodule
