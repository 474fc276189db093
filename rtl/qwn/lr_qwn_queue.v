// Ordered request queue of one port
module lr_qwn_queue #(
    parameter integer DATA_W = 10
) (
    clk,
    rst_n,
    push,
    push_data,
    mark,
    take_mask,
    release_taken,
    remove_mask,
    q_valid,
    q_state,
    q_data,
    q_level,
    q_taken_count
);

  `include "lr_qwn_defs.vh"

  localparam [LR_QWN_LEVEL_W-1:0] FULL_LEVEL = LR_QWN_DEPTH[LR_QWN_LEVEL_W-1:0];

  input wire clk;
  input wire rst_n;

  // updates, applied in the order mark, take, release, remove, push
  input wire push;
  input wire [DATA_W-1:0] push_data;
  input wire mark;
  input wire [LR_QWN_DEPTH-1:0] take_mask;
  input wire release_taken;
  input wire [LR_QWN_DEPTH-1:0] remove_mask;

  // slots, oldest in slot 0
  output wire [LR_QWN_DEPTH-1:0] q_valid;
  output wire [2*LR_QWN_DEPTH-1:0] q_state;
  output wire [LR_QWN_DEPTH*DATA_W-1:0] q_data;
  output wire [LR_QWN_LEVEL_W-1:0] q_level;
  output wire [LR_QWN_LEVEL_W-1:0] q_taken_count;

  reg [LR_QWN_DEPTH-1:0] queue_valid_q;
  reg [2*LR_QWN_DEPTH-1:0] queue_state_q;
  reg [LR_QWN_DEPTH*DATA_W-1:0] queue_data_q;

  reg [2*LR_QWN_DEPTH-1:0] queue_state_upd;
  reg [LR_QWN_DEPTH-1:0] queue_valid_nxt;
  reg [2*LR_QWN_DEPTH-1:0] queue_state_nxt;
  reg [LR_QWN_DEPTH*DATA_W-1:0] queue_data_nxt;
  reg [LR_QWN_LEVEL_W-1:0] queue_rank;
  reg [LR_QWN_LEVEL_W-1:0] queue_level;
  reg [LR_QWN_LEVEL_W-1:0] queue_taken;

  integer slot;

  // move states, then close up the removed slots and append the push
  always @(*) begin
    queue_valid_nxt = {LR_QWN_DEPTH{1'b0}};
    queue_state_nxt = {2 * LR_QWN_DEPTH{1'b0}};
    queue_data_nxt = {LR_QWN_DEPTH * DATA_W{1'b0}};
    queue_state_upd = queue_state_q;
    queue_rank = {LR_QWN_LEVEL_W{1'b0}};
    for (slot = 0; slot < LR_QWN_DEPTH; slot = slot + 1) begin
      if (mark && (queue_state_q[2*slot+:2] == LR_QWN_WAIT)) begin
        queue_state_upd[2*slot+:2] = LR_QWN_READY;
      end
      if (take_mask[slot] && (queue_state_q[2*slot+:2] == LR_QWN_READY)) begin
        queue_state_upd[2*slot+:2] = LR_QWN_TAKEN;
      end
      if (release_taken && (queue_state_q[2*slot+:2] == LR_QWN_TAKEN)) begin
        queue_state_upd[2*slot+:2] = LR_QWN_READY;
      end
    end
    for (slot = 0; slot < LR_QWN_DEPTH; slot = slot + 1) begin
      if (queue_valid_q[slot] && !remove_mask[slot]) begin
        queue_valid_nxt[queue_rank[LR_QWN_SLOT_W-1:0]] = 1'b1;
        queue_state_nxt[2*queue_rank[LR_QWN_SLOT_W-1:0]+:2] = queue_state_upd[2*slot+:2];
        queue_data_nxt[queue_rank[LR_QWN_SLOT_W-1:0]*DATA_W+:DATA_W] = queue_data_q[slot*DATA_W+:DATA_W];
        queue_rank = queue_rank + 1'b1;
      end
    end
    if (push && (queue_rank < FULL_LEVEL)) begin
      queue_valid_nxt[queue_rank[LR_QWN_SLOT_W-1:0]] = 1'b1;
      queue_state_nxt[2*queue_rank[LR_QWN_SLOT_W-1:0]+:2] = LR_QWN_WAIT;
      queue_data_nxt[queue_rank[LR_QWN_SLOT_W-1:0]*DATA_W+:DATA_W] = push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= {LR_QWN_DEPTH{1'b0}};
      queue_state_q <= {2 * LR_QWN_DEPTH{1'b0}};
      queue_data_q  <= {LR_QWN_DEPTH * DATA_W{1'b0}};
    end else begin
      queue_valid_q <= queue_valid_nxt;
      queue_state_q <= queue_state_nxt;
      queue_data_q  <= queue_data_nxt;
    end
  end

  // count held and taken requests
  always @(*) begin
    queue_level = {LR_QWN_LEVEL_W{1'b0}};
    queue_taken = {LR_QWN_LEVEL_W{1'b0}};
    for (slot = 0; slot < LR_QWN_DEPTH; slot = slot + 1) begin
      queue_level = queue_level + {{(LR_QWN_LEVEL_W - 1) {1'b0}}, queue_valid_q[slot]};
      queue_taken = queue_taken + {{(LR_QWN_LEVEL_W - 1) {1'b0}},
                                   queue_valid_q[slot] && (queue_state_q[2*slot+:2] == LR_QWN_TAKEN)};
    end
  end

  assign q_valid = queue_valid_q;
  assign q_state = queue_state_q;
  assign q_data = queue_data_q;
  assign q_level = queue_level;
  assign q_taken_count = queue_taken;

endmodule
