// lr_evq bound checkers

// queues, slots and the unit register bus
module lr_evq_sva #(
    parameter int NPORT = 4,
    parameter int NSRC = 6,
    parameter int NTGT = 3,
    parameter int TGT = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT*NSRC-1:0] offer,
    input logic [NPORT*NSRC-1:0] accept,
    input logic [NPORT*NSRC-1:0] slot_valid_q,
    input logic [NPORT*NSRC-1:0] serve,
    input logic [NPORT*NSRC-1:0] collide,
    input logic [NPORT-1:0] drop,
    input logic [NPORT-1:0] pop,
    input logic [NPORT-1:0] overflow_q,
    input logic [NPORT-1:0] irq_en_q,
    input logic [NPORT-1:0] irq,
    input logic [NPORT*5-1:0] level,
    input logic [NPORT*4-1:0] head,
    input logic [NPORT*4-1:0] tail,
    input logic ram_re,
    input logic ram_we,
    input logic [$clog2(NPORT*16)-1:0] ram_raddr,
    input logic [$clog2(NPORT*16)-1:0] ram_waddr,
    input logic [31:0] ram_wdata,
    input logic [31:0] ram_rdata,
    input logic data_read_q,
    input logic [NTGT-1:0] csr_ur_req,
    input logic evq_ur_done,
    input logic [31:0] evq_ur_rdata,
    input logic evq_ur_err
);

  localparam int NSLOT = NPORT * NSRC;

  // A record lost to a busy slot is allowed only where a testbench offers
  // faster than the block's sources do.
  bit overrun_ok;
  initial overrun_ok = $test$plusargs("evq_overrun_ok");

  // reference queue per port, fed by the RAM writes
  logic [31:0] model_q[NPORT][16];
  int model_head[NPORT];
  int model_level[NPORT];
  logic [31:0] model_expect;
  logic model_expect_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        model_head[p]  <= 0;
        model_level[p] <= 0;
      end
      model_expect_valid <= 1'b0;
    end else begin
      model_expect_valid <= 1'b0;
      for (int p = 0; p < NPORT; p++) begin
        automatic bit written = ram_we && (int'(ram_waddr) / 16 == p);
        if (written) model_q[p][(model_head[p]+model_level[p])%16] <= ram_wdata;
        if (pop[p]) begin
          model_expect <= model_q[p][model_head[p]];
          model_expect_valid <= 1'b1;
          model_head[p] <= (model_head[p] + 1) % 16;
        end
        model_level[p] <= model_level[p] + int'(written) - int'(pop[p]);
      end
    end
  end

  // records leave each region in the order written, none lost or repeated
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    a_level :
    assert property (@(posedge clk) disable iff (!rst_n) int'(level[p*5+:5]) == model_level[p]);
    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(level[p*5+:5]) + $countones(slot_valid_q[p*NSRC+:NSRC]) <= 16);
    a_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        4'(tail[p*4+:4] - head[p*4+:4]) == level[p*5+:4]);
    a_overflow_set :
    assert property (@(posedge clk) disable iff (!rst_n) drop[p] |=> overflow_q[p]);
    a_irq :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq[p] == (irq_en_q[p] && (level[p*5+:5] != 5'd0 || overflow_q[p])));
    a_pop_held :
    assert property (@(posedge clk) disable iff (!rst_n) pop[p] |-> level[p*5+:5] != 5'd0);
  end
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) model_expect_valid |-> ram_rdata == model_expect);
  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) data_read_q |-> evq_ur_rdata == ram_rdata);

  // the read of a held record never meets the write of a waiting one
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_re && ram_we && ram_raddr == ram_waddr));

  // one slot written per cycle, and only a waiting one
  a_serve_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(serve) && (serve & ~slot_valid_q) == '0);
  a_serve_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (|slot_valid_q) == ram_we && (|serve) == ram_we);
  a_accept_offer :
  assert property (@(posedge clk) disable iff (!rst_n) (accept & ~offer) == '0);
  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) (accept & slot_valid_q & ~serve) == '0);

  // an offered record is lost to a busy slot only where allowed
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun_ok || (offer & slot_valid_q & ~serve) == '0);

  // A waiting record is written within NSLOT cycles, unless a slot whose
  // source offered again took the write in the meantime.
  logic [NSLOT-1:0] preempted;
  int age[NSLOT];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preempted <= '0;
      for (int i = 0; i < NSLOT; i++) age[i] <= 0;
    end else begin
      for (int i = 0; i < NSLOT; i++) begin
        if (!slot_valid_q[i] || serve[i]) begin
          age[i] <= 0;
          preempted[i] <= 1'b0;
        end else begin
          age[i] <= age[i] + 1;
          if (|collide) preempted[i] <= 1'b1;
        end
      end
    end
  end
  for (genvar i = 0; i < NSLOT; i++) begin : g_slot
    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n) age[i] < NSLOT || preempted[i]);
  end

  // exactly one answer, in the cycle after each request
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ur_req[TGT] |=> evq_ur_done);
  a_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) evq_ur_done |-> $past(csr_ur_req[TGT]));
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !evq_ur_done |-> evq_ur_rdata == 32'd0 && !evq_ur_err);

  c_collide :
  cover property (@(posedge clk) disable iff (!rst_n) |collide);
  c_drop_pop :
  cover property (@(posedge clk) disable iff (!rst_n) |(drop & pop));

  // cover point of the test plan, a drop sets the overflow flag
  cp_evq_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) |drop);

endmodule

bind lr_evq lr_evq_sva #(
    .NPORT(NPORT),
    .NSRC (LR_EVS_N),
    .NTGT (LR_UR_NTGT),
    .TGT  (LR_UR_EVQ)
) u_lr_evq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .offer(offer),
    .accept(accept),
    .slot_valid_q(slot_valid_q),
    .serve(serve),
    .collide(collide),
    .drop(drop),
    .pop(pop),
    .overflow_q(overflow_q),
    .irq_en_q(irq_en_q),
    .irq(irq),
    .level(level_q),
    .head(head_q),
    .tail(tail_q),
    .ram_re(ram_re),
    .ram_we(serve_any),
    .ram_raddr(ram_raddr),
    .ram_waddr(ram_waddr),
    .ram_wdata(serve_data),
    .ram_rdata(ram_rdata),
    .data_read_q(data_read_q),
    .csr_ur_req(csr_ur_req),
    .evq_ur_done(evq_ur_done),
    .evq_ur_rdata(evq_ur_rdata),
    .evq_ur_err(evq_ur_err)
);
