// lr_tme bound checkers

// shared update pipeline and TM slices
module lr_tme_sva #(
    parameter int NPORT  = 4,
    parameter int ADDR_W = 10,
    parameter int PORT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_active_q,
    input logic [NPORT-1:0] port_p1_now,
    input logic [NPORT-1:0] issue,
    input logic [NPORT-1:0] issue_read,
    input logic [NPORT-1:0] wr_en,
    input logic [NPORT*ADDR_W-1:0] op_addr,
    input logic rd_q,
    input logic rd_forward_q,
    input logic [PORT_W-1:0] rd_port_q,
    input logic [ADDR_W-1:0] rd_addr_q,
    input logic s1_q,
    input logic [PORT_W-1:0] s1_port_q,
    input logic [ADDR_W-1:0] s1_addr_q,
    input logic park_q,
    input logic [PORT_W-1:0] park_port_q,
    input logic s1_park,
    input logic park_pop,
    input logic [NPORT-1:0] map_rp_valid,
    input logic [NPORT-1:0] tme_rp_ready,
    input logic [NPORT-1:0] rpt_used_valid,
    input logic [NPORT-1:0] tme_used_ready,
    input logic [NPORT-1:0] tme_busy
);

  // one update enters the pipeline per cycle
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue));

  // the parked entry always leaves before another is parked
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) s1_park && park_q |-> park_pop);

  // a forwarded entry comes from the update just ahead, on the same entry
  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n) rd_q && rd_forward_q |->
                   s1_q && s1_port_q == rd_port_q && s1_addr_q == rd_addr_q);

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    // one access per slice and cycle
    a_slice_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $onehot0({init_active_q, port_p1_now[p], wr_en[p], issue_read[p]}));

    // a slice read never passes a write of its port still to come
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n) issue_read[p] |->
                     !(s1_q && s1_port_q == PORT_W'(p)) && !(park_q && park_port_q == PORT_W'(p)) &&
                     !(rd_q && rd_port_q == PORT_W'(p) && rd_addr_q == op_addr[p*ADDR_W+:ADDR_W]));

    // nothing is taken while the port is visible as idle
    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !tme_busy[p] |->
                     !(rd_q && rd_port_q == PORT_W'(p)) && !(s1_q && s1_port_q == PORT_W'(p)) &&
                     !(park_q && park_port_q == PORT_W'(p)));
    a_busy_after_used :
    assert property (@(posedge clk) disable iff (!rst_n) rpt_used_valid[p] && tme_used_ready[p] |=> tme_busy[p]);

    // one port issuing in consecutive cycles, and on one entry
    c_port_full_rate :
    cover property (@(posedge clk) disable iff (!rst_n) issue[p] ##1 issue[p]);
    c_port_forward :
    cover property (@(posedge clk) disable iff (!rst_n) issue[p] && !issue_read[p]);
  end

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) s1_park);
  c_park_pop_with_park :
  cover property (@(posedge clk) disable iff (!rst_n) park_pop && s1_park);

  // Count the used-word records that lr_tme held back, printed at the end
  // of every Verilator run so that the drain rate of a flood can be read.
  longint used_taken = 0;
  longint used_held = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        if (rpt_used_valid[p] && tme_used_ready[p]) used_taken++;
        if (rpt_used_valid[p] && !tme_used_ready[p] && !init_active_q) used_held++;
      end
    end
  end

  final begin
    if (used_taken > 0)
      $display("lr_tme: %0d used-word records taken, %0d port cycles with a record held back",
               used_taken, used_held);
  end

endmodule

bind lr_tme lr_tme_sva #(
    .NPORT (NPORT),
    .ADDR_W($clog2(NALLOC)),
    .PORT_W(LR_PORT_W)
) u_lr_tme_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_active_q(init_active_q),
    .port_p1_now(port_p1_now),
    .issue(issue),
    .issue_read(issue_read),
    .wr_en(wr_en),
    .op_addr(op_addr),
    .rd_q(rd_q),
    .rd_forward_q(rd_forward_q),
    .rd_port_q(rd_port_q),
    .rd_addr_q(rd_addr_q),
    .s1_q(s1_q),
    .s1_port_q(s1_port_q),
    .s1_addr_q(s1_addr_q),
    .park_q(park_q),
    .park_port_q(park_port_q),
    .s1_park(s1_park),
    .park_pop(park_pop),
    .map_rp_valid(map_rp_valid),
    .tme_rp_ready(tme_rp_ready),
    .rpt_used_valid(rpt_used_valid),
    .tme_used_ready(tme_used_ready),
    .tme_busy(tme_busy)
);
