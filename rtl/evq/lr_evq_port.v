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
    head_data,
    level,
    overflow,
    irq_en,
    irq
);

  `include "lr_defs.vh"
  `include "lr_evq_defs.vh"

  localparam integer NSRC = LR_EVS_N;

  input wire clk;
  input wire rst_n;
  input wire [NSRC-1:0] ev_valid;
  input wire [NSRC*LR_EV_W-1:0] ev_data;
  input wire [15:0] ev_enable;
  input wire pop;
  input wire ovf_clear;
  input wire irq_en_write;
  input wire irq_en_value;
  output wire [LR_EV_W-1:0] head_data;
  output reg [LR_EVQ_LEVEL_W-1:0] level;
  output reg overflow;
  output reg irq_en;
  output reg irq;

  reg [LR_EV_W-1:0] queue_q[0:LR_EVQ_DEPTH-1];
  reg [LR_EVQ_PTR_W-1:0] head_q;
  reg [LR_EVQ_PTR_W-1:0] tail_q;

  reg [NSRC-1:0] accept;
  reg [NSRC-1:0] insert;
  reg [NSRC*LR_EVQ_PTR_W-1:0] slot;
  reg [LR_EVQ_LEVEL_W-1:0] rank;
  reg [LR_EVQ_LEVEL_W-1:0] room;
  reg drop;
  wire [LR_EVQ_LEVEL_W-1:0] level_next;
  wire overflow_next;
  wire irq_en_next;
  wire do_pop;
  integer s;

  // rank the enabled records in source order and fit them into the room
  always @(*) begin
    room   = LR_EVQ_DEPTH[LR_EVQ_LEVEL_W-1:0] - level;
    rank   = {LR_EVQ_LEVEL_W{1'b0}};
    accept = {NSRC{1'b0}};
    insert = {NSRC{1'b0}};
    slot   = {(NSRC * LR_EVQ_PTR_W) {1'b0}};
    drop   = 1'b0;
    for (s = 0; s < NSRC; s = s + 1) begin
      accept[s] = ev_valid[s] && ev_enable[ev_data[s*LR_EV_W+LR_EV_CODE_LSB+:4]];
      slot[s*LR_EVQ_PTR_W+:LR_EVQ_PTR_W] = tail_q + rank[LR_EVQ_PTR_W-1:0];
      if (accept[s]) begin
        if (rank < room) begin
          insert[s] = 1'b1;
          rank = rank + 1'b1;
        end else begin
          drop = 1'b1;
        end
      end
    end
  end

  // write the inserted records
  always @(posedge clk) begin
    for (s = 0; s < NSRC; s = s + 1) begin
      if (insert[s]) begin
        queue_q[slot[s*LR_EVQ_PTR_W+:LR_EVQ_PTR_W]] <= ev_data[s*LR_EV_W+:LR_EV_W];
      end
    end
  end

  // pointers, flags and the interrupt
  assign do_pop = pop && (level != {LR_EVQ_LEVEL_W{1'b0}});
  assign level_next = level + rank - {{(LR_EVQ_LEVEL_W - 1) {1'b0}}, do_pop};
  assign overflow_next = drop || (overflow && !ovf_clear);
  assign irq_en_next = irq_en_write ? irq_en_value : irq_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {LR_EVQ_PTR_W{1'b0}};
      tail_q <= {LR_EVQ_PTR_W{1'b0}};
      level <= {LR_EVQ_LEVEL_W{1'b0}};
      overflow <= 1'b0;
      irq_en <= 1'b1;
      irq <= 1'b0;
    end else begin
      if (do_pop) begin
        head_q <= head_q + 1'b1;
      end
      tail_q <= tail_q + rank[LR_EVQ_PTR_W-1:0];
      level <= level_next;
      overflow <= overflow_next;
      irq_en <= irq_en_next;
      irq <= irq_en_next && ((level_next != {LR_EVQ_LEVEL_W{1'b0}}) || overflow_next);
    end
  end

  assign head_data = queue_q[head_q];

endmodule
