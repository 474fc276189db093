// lr_tme bound checkers

// update pipeline and TM slice of one port
module lr_tme_port_sva #(
    parameter int ADDR_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic init_wr,
    input logic p1_rd,
    input logic issue,
    input logic write,
    input logic rd_q,
    input logic s1_q,
    input logic s2_q,
    input logic [ADDR_W-1:0] op_addr,
    input logic [ADDR_W-1:0] rd_addr_q,
    input logic [ADDR_W-1:0] s1_addr_q,
    input logic [ADDR_W-1:0] s2_addr_q,
    input logic rp_valid,
    input logic rp_ready,
    input logic used_valid,
    input logic used_ready,
    input logic busy
);

  // pass 1 and initialization own the slice
  a_issue_alone :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !p1_rd && !init_wr && !write);
  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !p1_rd && !init_wr);

  // read data always find stage 1 free
  a_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_q |-> !s1_q);

  // never two updates of one entry in flight
  a_one_per_entry_rd :
  assert property (@(posedge clk) disable iff (!rst_n) rd_q && s2_q |-> rd_addr_q != s2_addr_q);
  a_one_per_entry_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) s1_q && s2_q |-> s1_addr_q != s2_addr_q);
  a_issue_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) issue && s1_q |-> op_addr != s1_addr_q);

  // nothing is taken while an update is visible as idle
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !rd_q && !s1_q && !s2_q);
  a_busy_after_used :
  assert property (@(posedge clk) disable iff (!rst_n) used_valid && used_ready |=> busy);

  c_hazard :
  cover property (@(posedge clk) disable iff (!rst_n) s1_q && !issue && !rd_q && !s2_q && !p1_rd);
  c_write_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) s2_q && p1_rd);

endmodule

bind lr_tme_port lr_tme_port_sva #(
    .ADDR_W($clog2(NALLOC))
) u_lr_tme_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_wr(init_wr),
    .p1_rd(p1_rd),
    .issue(issue),
    .write(write),
    .rd_q(rd_q),
    .s1_q(s1_q),
    .s2_q(s2_q),
    .op_addr(op_addr),
    .rd_addr_q(rd_addr_q),
    .s1_addr_q(s1_addr_q),
    .s2_addr_q(s2_addr_q),
    .rp_valid(rp_valid),
    .rp_ready(rp_ready),
    .used_valid(used_valid),
    .used_ready(used_ready),
    .busy(busy)
);
