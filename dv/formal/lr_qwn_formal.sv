// Request queue proof harness
module lr_qwn_formal #(
    parameter integer DATA_W = 10
) (
    input wire clk,
    input wire push,
    input wire [DATA_W-1:0] push_data,
    input wire mark,
    input wire [3:0] take_mask,
    input wire release_taken,
    input wire [3:0] remove_mask,
    input wire track
);

  localparam integer DEPTH = 4;
  localparam [1:0] WAIT = 2'd0;
  localparam [1:0] READY = 2'd1;
  localparam [1:0] TAKEN = 2'd2;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [DEPTH-1:0] q_valid;
  wire [2*DEPTH-1:0] q_state;
  wire [DEPTH*DATA_W-1:0] q_data;
  wire [2:0] q_level;
  wire [2:0] q_taken_count;

  lr_qwn_queue #(
      .DATA_W(DATA_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .mark(mark),
      .take_mask(take_mask),
      .release_taken(release_taken),
      .remove_mask(remove_mask),
      .q_valid(q_valid),
      .q_state(q_state),
      .q_data(q_data),
      .q_level(q_level),
      .q_taken_count(q_taken_count)
  );

  // reference level, held requests packed from slot 0
  reg [2:0] ref_level = 3'd0;
  reg [2:0] ref_kept;
  reg [DEPTH-1:0] ref_valid;
  integer slot;

  always @(*) begin
    ref_kept  = 3'd0;
    ref_valid = {DEPTH{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      ref_valid[slot] = slot < ref_level;
      if (slot < ref_level && !remove_mask[slot]) begin
        ref_kept = ref_kept + 3'd1;
      end
    end
  end

  // lr_qwn pushes only into a queue with room after the removals
  always @(*) begin
    if (rst_n) begin
      assume (!push || ref_kept < DEPTH);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_level <= 3'd0;
    end else begin
      ref_level <= ref_kept + {2'd0, push};
    end
  end

  // follow one request chosen at will from its push to its removal
  reg tracking_q = 1'b0;
  reg [1:0] track_slot_q = 2'd0;
  reg [1:0] track_state_q = WAIT;
  reg [DATA_W-1:0] track_data_q = {DATA_W{1'b0}};
  reg [2:0] track_below;
  reg [1:0] track_state_next;

  always @(*) begin
    track_below = 3'd0;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (slot < track_slot_q && !remove_mask[slot]) begin
        track_below = track_below + 3'd1;
      end
    end
    track_state_next = track_state_q;
    if (mark && track_state_q == WAIT) begin
      track_state_next = READY;
    end
    if (take_mask[track_slot_q] && track_state_q == READY) begin
      track_state_next = TAKEN;
    end
    if (release_taken && track_state_q == TAKEN) begin
      track_state_next = READY;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (remove_mask[track_slot_q]) begin
        tracking_q <= 1'b0;
      end else begin
        track_slot_q  <= track_below[1:0];
        track_state_q <= track_state_next;
      end
    end else if (push && track) begin
      tracking_q <= 1'b1;
      track_slot_q <= ref_kept[1:0];
      track_state_q <= WAIT;
      track_data_q <= push_data;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // held requests packed from slot 0, none lost or duplicated
      assert (q_valid == ref_valid);
      assert (q_level == ref_level);

      // a request keeps its place in push order, its data and its state
      assert (!tracking_q || q_data[track_slot_q*DATA_W+:DATA_W] == track_data_q);
      assert (!tracking_q || q_state[2*track_slot_q+:2] == track_state_q);
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (tracking_q && track_slot_q == 2'd0 && track_state_q == TAKEN && q_level == 3'd4);
      cover (tracking_q && track_slot_q == 2'd1 && remove_mask[0] && push);
    end
  end
`endif

endmodule
