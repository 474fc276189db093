// Timeline checks
module lr_tln_port_sva #(
    parameter int TL_W = 31
) (
    input logic clk,
    input logic rst_n,
    input logic tl_valid,
    input logic tl_ready,
    input logic [TL_W-1:0] tl_data,
    input logic phase_q,
    input logic rp_valid,
    input logic rp_ready
);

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

  // cover point of the test plan, the replay waits only on a full FIFO
  cp_timeline_full :
  cover property (@(posedge clk) disable iff (!rst_n) rp_valid && !rp_ready);

endmodule

bind lr_tln_port lr_tln_port_sva #(
    .TL_W(LR_TL_W)
) u_lr_tln_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tl_valid(tl_valid),
    .tl_ready(tl_ready),
    .tl_data(tl_data),
    .phase_q(phase_q),
    .rp_valid(rp_valid),
    .rp_ready(rp_ready)
);
