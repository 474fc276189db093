// lr_evq bound checkers

// queue of one port
module lr_evq_port_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] head_row_q,
    input logic [3:0] tail_row_q,
    input logic [4:0] level,
    input logic [4:0] count,
    input logic [4:0] room,
    input logic [5:0] accept,
    input logic [5:0] insert,
    input logic row_write,
    input logic overflow,
    input logic ovf_clear,
    input logic drop,
    input logic pop,
    input logic irq,
    input logic irq_en,
    input logic [5:0] ev_valid,
    input logic [6*32-1:0] ev_data,
    input logic [15:0] ev_enable,
    input logic [31:0] pop_data
);

  // reference queue, filled in source order up to 16 records
  logic [31:0] model_q[16];
  int model_head;
  int model_level;
  logic model_overflow;
  logic [31:0] model_popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head <= 0;
      model_level <= 0;
      model_overflow <= 1'b0;
    end else begin
      automatic int   added = 0;
      automatic logic dropped = 1'b0;
      for (int s = 0; s < 6; s++) begin
        if (ev_valid[s] && ev_enable[ev_data[s*32+:4]]) begin
          if (model_level + added < 16) begin
            model_q[(model_head+model_level+added)%16] <= ev_data[s*32+:32];
            added++;
          end else begin
            dropped = 1'b1;
          end
        end
      end
      if (pop) begin
        model_popped <= model_q[model_head];
        model_head   <= (model_head + 1) % 16;
      end
      model_level <= model_level + added - int'(pop);
      model_overflow <= dropped || (model_overflow && !ovf_clear);
    end
  end

  // records leave in source order, none lost or repeated, drops set overflow
  a_model_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) == model_level);
  a_model_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> pop_data == model_popped);
  a_model_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == model_overflow);

  // No offered record is lost while the queue has room: every enabled
  // record that fits is written in its cycle, and a drop fills the queue.
  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(accept) <= int'(room) |-> insert == accept && !drop);
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> count == room);
  a_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) row_write == (insert != 6'd0));

  // the head row is never read while it is written
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 5'd16);
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> !pop);
  a_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pop && row_write && head_row_q == tail_row_q));

  // the overflow flag is sticky until cleared, and set by every drop
  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) overflow && !ovf_clear |=> overflow);
  a_overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> overflow);

  // the interrupt follows the queue state
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (irq_en && (level != 5'd0 || overflow)));

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop && pop);
  c_six :
  cover property (@(posedge clk) disable iff (!rst_n) insert == 6'h3F);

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

  // requests at least two cycles apart, which the pops of lr_evq_port need
  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ur_req[TGT] |=> !csr_ur_req[TGT]);
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !evq_ur_done |-> evq_ur_rdata == 32'd0 && !evq_ur_err);

endmodule

bind lr_evq_port lr_evq_port_sva u_lr_evq_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .head_row_q(head_row_q),
    .tail_row_q(tail_row_q),
    .level(level),
    .count(count),
    .room(room),
    .accept(accept),
    .insert(insert),
    .row_write(row_write),
    .overflow(overflow),
    .ovf_clear(ovf_clear),
    .drop(drop),
    .pop(do_pop),
    .irq(irq),
    .irq_en(irq_en),
    .ev_valid(ev_valid),
    .ev_data(ev_data),
    .ev_enable(ev_enable),
    .pop_data(pop_data)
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
