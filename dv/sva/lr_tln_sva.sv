// Timeline checks of one port
module lr_tln_port_sva #(
    parameter int TL_W   = 31,
    parameter int RP_W   = 61,
    parameter int NBURST = 256,
    parameter int NPORT  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic tl_valid,
    input logic tl_ready,
    input logic [TL_W-1:0] tl_data,
    input logic phase_q,
    input logic rp_valid,
    input logic rp_ready,
    input logic [RP_W-1:0] rp_data,
    input logic [2*72-1:0] rp_cfg
);

  // reference burst cut, stamps and event order, with the profiles of the
  // bank named in each replay record
  logic model_prev_valid;
  logic model_prev_window;
  logic [7:0] model_prev_onu;
  logic [15:0] model_prev_end;
  localparam int MODEL_DEPTH = 2 * NBURST + 4;
  localparam int BOUND = 2 * NPORT + 4;
  logic [45:0] model_q[MODEL_DEPTH];
  int model_head;
  int model_count;
  logic model_phase;
  int idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_prev_valid <= 1'b0;
      model_head <= 0;
      model_count <= 0;
      model_phase <= 1'b0;
      idle <= 0;
    end else begin
      automatic int pushed = 0;
      automatic int popped = 0;
      if (rp_valid && rp_ready) begin
        automatic logic [15:0] start = rp_data[25:10];
        automatic logic [15:0] size = rp_data[41:26];
        automatic logic [1:0] prof = rp_data[43:42];
        automatic logic [7:0] onu = rp_data[53:46];
        automatic logic window = rp_data[54];
        automatic logic last = rp_data[59];
        automatic logic [71:0] fields = rp_cfg[rp_data[60]*72+:72];
        automatic logic [15:0] profile = fields[prof*16+:16];
        automatic logic [15:0] lead = 16'(profile[7:0]);
        automatic logic [15:0] overhead = 16'(profile[15:8]);
        automatic logic [15:0] enable = window ? start : start - lead;
        automatic logic [15:0] reset = window ? start : start - overhead;
        if (size != 0) begin
          if (!model_prev_valid || window || model_prev_window || onu != model_prev_onu ||
              start != model_prev_end) begin
            model_q[(model_head+model_count)%MODEL_DEPTH] <= {
              rp_data[58:55], prof, onu, enable, reset
            };
            pushed = 1;
          end
          model_prev_valid <= !last;
          model_prev_window <= window;
          model_prev_onu <= onu;
          model_prev_end <= start + size;
        end else if (last) begin
          model_prev_valid <= 1'b0;
        end
      end
      if (tl_valid && tl_ready) begin
        model_phase <= !model_phase;
        if (model_phase && model_count != 0) begin
          model_head <= (model_head + 1) % MODEL_DEPTH;
          popped = 1;
        end
      end
      model_count <= model_count + pushed - popped;
      idle <= (model_count != 0 && !tl_valid) ? idle + 1 : 0;
    end
  end

  // Read the head entry outside the property, so that Verilator samples one
  // entry in each cycle instead of copying the whole reference queue.
  logic [45:0] model_head_entry;
  assign model_head_entry = model_q[model_head];

  // every burst leaves in replay order as its two events, within the bound
  a_tl_owed :
  assert property (@(posedge clk) disable iff (!rst_n) tl_valid |-> model_count != 0);
  a_tl_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_valid && model_count != 0 |-> tl_data == {model_head_entry[45:32],
      model_phase ? model_head_entry[31:16] : model_head_entry[15:0], model_phase});
  a_tl_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle < BOUND);

  // an offered event holds until taken
  a_tl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_valid && !tl_ready |=> tl_valid && $stable(
      tl_data
  ));

  // the event type follows the phase, reset first
  a_tl_type :
  assert property (@(posedge clk) disable iff (!rst_n) tl_valid |-> tl_data[0] == phase_q);
  a_enable_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_valid && tl_ready && !phase_q |=> tl_valid && phase_q);

  // Nothing is offered in reset. The check starts one edge in, because a
  // reset held from time zero takes effect at the first edge.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !tl_valid);

  c_replay_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rp_valid && !rp_ready);

  // cover point of the test plan, the replay waits on a full FIFO
  cp_timeline_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      rp_valid && !rp_ready && model_count >= 2 * NBURST);

endmodule

// One checker per port of the shared timeline builder
module lr_tln_sva #(
    parameter int NPORT  = 4,
    parameter int NBURST = 256
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] tl_valid,
    input logic [NPORT-1:0] tl_ready,
    input logic [NPORT*31-1:0] tl_data,
    input logic [NPORT-1:0] phase,
    input logic [NPORT-1:0] rp_valid,
    input logic [NPORT-1:0] rp_ready,
    input logic [NPORT*61-1:0] rp_data,
    input logic [NPORT*2*72-1:0] rp_cfg
);

  for (genvar gport = 0; gport < NPORT; gport++) begin : g_port
    lr_tln_port_sva #(
        .NBURST(NBURST),
        .NPORT (NPORT)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .tl_valid(tl_valid[gport]),
        .tl_ready(tl_ready[gport]),
        .tl_data(tl_data[gport*31+:31]),
        .phase_q(phase[gport]),
        .rp_valid(rp_valid[gport]),
        .rp_ready(rp_ready[gport]),
        .rp_data(rp_data[gport*61+:61]),
        .rp_cfg(rp_cfg[gport*144+:144])
    );
  end

endmodule

bind lr_tln lr_tln_sva #(
    .NPORT (NPORT),
    .NBURST(NBURST)
) u_lr_tln_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tl_valid(tl_valid),
    .tl_ready(tl_ready),
    .tl_data(tl_data),
    .phase(tln_phase_q),
    .rp_valid(tln_rp_valid),
    .rp_ready(tln_rp_ready),
    .rp_data(map_rp_data),
    .rp_cfg(csr_rp_cfg)
);
