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
  localparam integer NBANK = 1 << LR_EVQ_BANK_W;
  localparam integer ROW_W = LR_EVQ_PTR_W - LR_EVQ_BANK_W;
  localparam integer EV_SHIFT = $clog2(LR_EV_W);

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
  reg [NSRC*LR_EVQ_BANK_W-1:0] src_rank;
  reg [LR_EVQ_LEVEL_W-1:0] rank;
  reg [NBANK*LR_EV_W-1:0] packed_data;
  wire [2*NBANK*LR_EV_W-1:0] doubled_data;
  wire [2*NBANK*LR_EV_W-1:0] shifted_data;
  wire [NBANK*LR_EV_W-1:0] bank_data;
  reg [NBANK-1:0] bank_write;
  reg [NBANK*ROW_W-1:0] bank_row;
  reg [LR_EVQ_BANK_W-1:0] bank_offset;
  reg [LR_EVQ_LEVEL_W-1:0] room;
  reg drop;
  wire [LR_EVQ_LEVEL_W-1:0] level_next;
  wire overflow_next;
  wire irq_en_next;
  wire do_pop;
  integer s;
  integer r;
  integer b;

  // rank the enabled records in source order and fit them into the room
  always @(*) begin
    room = LR_EVQ_DEPTH[LR_EVQ_LEVEL_W-1:0] - level;
    rank = {LR_EVQ_LEVEL_W{1'b0}};
    accept = {NSRC{1'b0}};
    insert = {NSRC{1'b0}};
    src_rank = {(NSRC * LR_EVQ_BANK_W) {1'b0}};
    drop = 1'b0;
    for (s = 0; s < NSRC; s = s + 1) begin
      accept[s] = ev_valid[s] && ev_enable[ev_data[s*LR_EV_W+LR_EV_CODE_LSB+:4]];
      src_rank[s*LR_EVQ_BANK_W+:LR_EVQ_BANK_W] = rank[LR_EVQ_BANK_W-1:0];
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

  // pack the inserted records by rank, rank r coming from source r or above
  always @(*) begin
    packed_data = {(NBANK * LR_EV_W) {1'b0}};
    for (r = 0; r < NSRC; r = r + 1) begin
      for (s = r; s < NSRC; s = s + 1) begin
        if (insert[s] && (src_rank[s*LR_EVQ_BANK_W+:LR_EVQ_BANK_W] == r[LR_EVQ_BANK_W-1:0])) begin
          packed_data[r*LR_EV_W+:LR_EV_W] = ev_data[s*LR_EV_W+:LR_EV_W];
        end
      end
    end
  end

  // Rotate the packed records onto the banks from the tail on. A cycle
  // brings at most NSRC records and NSRC is below NBANK, so every bank takes
  // at most one record and each entry needs no data multiplexer.
  assign doubled_data = {packed_data, packed_data};
  assign shifted_data = doubled_data << {tail_q[LR_EVQ_BANK_W-1:0], {EV_SHIFT{1'b0}}};
  assign bank_data = shifted_data[2*NBANK*LR_EV_W-1:NBANK*LR_EV_W];
  wire unused_shift = ^shifted_data[NBANK*LR_EV_W-1:0];

  always @(*) begin
    bank_write = {NBANK{1'b0}};
    bank_row = {(NBANK * ROW_W) {1'b0}};
    bank_offset = {LR_EVQ_BANK_W{1'b0}};
    for (b = 0; b < NBANK; b = b + 1) begin
      bank_offset = b[LR_EVQ_BANK_W-1:0] - tail_q[LR_EVQ_BANK_W-1:0];
      bank_write[b] = {{(LR_EVQ_LEVEL_W - LR_EVQ_BANK_W) {1'b0}}, bank_offset} < rank;
      bank_row[b*ROW_W+:ROW_W] = tail_q[LR_EVQ_PTR_W-1:LR_EVQ_BANK_W] +
          {{(ROW_W - 1) {1'b0}}, b[LR_EVQ_BANK_W-1:0] < tail_q[LR_EVQ_BANK_W-1:0]};
    end
  end

  // write the inserted records
  always @(posedge clk) begin
    for (b = 0; b < NBANK; b = b + 1) begin
      if (bank_write[b]) begin
        queue_q[{bank_row[b*ROW_W+:ROW_W], b[LR_EVQ_BANK_W-1:0]}] <= bank_data[b*LR_EV_W+:LR_EV_W];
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
