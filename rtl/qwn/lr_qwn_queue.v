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

  wire [LR_QWN_DEPTH-1:0] queue_kept = queue_valid_q & ~remove_mask;
  reg [LR_QWN_DEPTH*LR_QWN_LEVEL_W-1:0] queue_slot_rank;

  integer slot;
  integer out_slot;
  integer count_slot;

  // move states, then close up the removed slots and append the push
  always @(*) begin
    queue_valid_nxt = {LR_QWN_DEPTH{1'b0}};
    queue_state_nxt = {2 * LR_QWN_DEPTH{1'b0}};
    queue_data_nxt  = {LR_QWN_DEPTH * DATA_W{1'b0}};
    queue_state_upd = queue_state_q;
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

    // rank of every kept slot among the kept ones
    queue_rank = {LR_QWN_LEVEL_W{1'b0}};
    for (slot = 0; slot < LR_QWN_DEPTH; slot = slot + 1) begin
      queue_slot_rank[slot*LR_QWN_LEVEL_W+:LR_QWN_LEVEL_W] = queue_rank;
      if (queue_kept[slot]) begin
        queue_rank = queue_rank + 1'b1;
      end
    end

    // each slot takes the kept slot of its own rank, or the push after the last one
    for (out_slot = 0; out_slot < LR_QWN_DEPTH; out_slot = out_slot + 1) begin
      for (slot = out_slot; slot < LR_QWN_DEPTH; slot = slot + 1) begin
        if (queue_kept[slot] &&
            (queue_slot_rank[slot*LR_QWN_LEVEL_W+:LR_QWN_LEVEL_W] == out_slot[LR_QWN_LEVEL_W-1:0])) begin
          queue_valid_nxt[out_slot] = 1'b1;
          queue_state_nxt[2*out_slot+:2] = queue_state_upd[2*slot+:2];
          queue_data_nxt[out_slot*DATA_W+:DATA_W] = queue_data_q[slot*DATA_W+:DATA_W];
        end
      end
      if (push && (queue_rank == out_slot[LR_QWN_LEVEL_W-1:0])) begin
        queue_valid_nxt[out_slot] = 1'b1;
        queue_state_nxt[2*out_slot+:2] = LR_QWN_WAIT;
        queue_data_nxt[out_slot*DATA_W+:DATA_W] = push_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= {LR_QWN_DEPTH{1'b0}};
      queue_state_q <= {2 * LR_QWN_DEPTH{1'b0}};
    end else begin
      queue_valid_q <= queue_valid_nxt;
      queue_state_q <= queue_state_nxt;
    end
  end

  // request data, meaningful only in valid slots
  always @(posedge clk) begin
    queue_data_q <= queue_data_nxt;
  end

  // count held and taken requests
  always @(*) begin
    queue_level = {LR_QWN_LEVEL_W{1'b0}};
    queue_taken = {LR_QWN_LEVEL_W{1'b0}};
    for (count_slot = 0; count_slot < LR_QWN_DEPTH; count_slot = count_slot + 1) begin
      queue_level = queue_level + {{(LR_QWN_LEVEL_W - 1) {1'b0}}, queue_valid_q[count_slot]};
      queue_taken = queue_taken + {{(LR_QWN_LEVEL_W - 1) {1'b0}},
                                   queue_valid_q[count_slot] &&
                                   (queue_state_q[2*count_slot+:2] == LR_QWN_TAKEN)};
    end
  end

  assign q_valid = queue_valid_q;
  assign q_state = queue_state_q;
  assign q_data = queue_data_q;
  assign q_level = queue_level;
  assign q_taken_count = queue_taken;

endmodule
