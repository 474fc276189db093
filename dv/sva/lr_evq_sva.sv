// lr_evq bound checkers

// queue of one port
module lr_evq_port_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] head_q,
    input logic [3:0] tail_q,
    input logic [4:0] level,
    input logic [4:0] rank,
    input logic [4:0] room,
    input logic overflow,
    input logic ovf_clear,
    input logic drop,
    input logic pop,
    input logic irq,
    input logic irq_en
);

  // level and pointers agree, and nothing is written past the room
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 5'd16);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(tail_q - head_q) == level[3:0]);
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) rank <= room);

  // the overflow flag is sticky until cleared, and set by every drop
  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) overflow && !ovf_clear |=> overflow);
  a_overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> overflow);
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> rank == room);

  // the interrupt follows the queue state
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (irq_en && (level != 5'd0 || overflow)));

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop && pop);

  // cover point of the test plan, a drop sets the overflow flag
  cp_evq_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

endmodule

// unit register bus
module lr_evq_sva #(
    parameter int NTGT = 3,
    parameter int TGT = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NTGT-1:0] csr_ur_req,
    input logic evq_ur_done,
    input logic [31:0] evq_ur_rdata,
    input logic evq_ur_err
);

  // exactly one answer, in the cycle after each request
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ur_req[TGT] |=> evq_ur_done);
  a_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) evq_ur_done |-> $past(csr_ur_req[TGT]));
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !evq_ur_done |-> evq_ur_rdata == 32'd0 && !evq_ur_err);

endmodule

bind lr_evq_port lr_evq_port_sva u_lr_evq_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .head_q(head_q),
    .tail_q(tail_q),
    .level(level),
    .rank(rank),
    .room(room),
    .overflow(overflow),
    .ovf_clear(ovf_clear),
    .drop(drop),
    .pop(do_pop),
    .irq(irq),
    .irq_en(irq_en)
);

bind lr_evq lr_evq_sva #(
    .NTGT(LR_UR_NTGT),
    .TGT (LR_UR_EVQ)
) u_lr_evq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ur_req(csr_ur_req),
    .evq_ur_done(evq_ur_done),
    .evq_ur_rdata(evq_ur_rdata),
    .evq_ur_err(evq_ur_err)
);
