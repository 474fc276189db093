// Map region, emission and replay checks
module lr_map_sva #(
    parameter integer GD_W   = 47,
    parameter integer RP_W   = 61,
    parameter integer RP_LAST = 59,
    parameter integer ADDR_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic co,
    input logic gd_valid,
    input logic gd_ready,
    input logic [GD_W-1:0] gd_data,
    input logic rp_valid,
    input logic rp_ready,
    input logic [RP_W-1:0] rp_data,
    input logic wr_en,
    input logic [1:0] wr_region,
    input logic emit_start,
    input logic emit_busy,
    input logic [1:0] emit_region,
    input logic rp_start,
    input logic rp_busy,
    input logic [1:0] rp_region,
    input logic rp_ram_req,
    input logic rp_ram_gnt,
    input logic [ADDR_W-1:0] rp_ram_addr,
    input logic co_valid,
    input logic built_waiting
);

  logic gd_eom;
  logic rp_last;
  assign gd_eom  = gd_data[GD_W-1];
  assign rp_last = rp_data[RP_LAST];

  // track one emission from its start to its end-of-map or cut-off
  logic emitting_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) emitting_q <= 1'b0;
    else if (co) emitting_q <= 1'b0;
    else if (emit_start) emitting_q <= 1'b1;
    else if (gd_valid && gd_ready && gd_eom) emitting_q <= 1'b0;
  end

  // track the replay read order
  logic replaying_q;
  logic first_read_q;
  logic [ADDR_W-1:0] last_addr_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replaying_q  <= 1'b0;
      first_read_q <= 1'b0;
      last_addr_q  <= '0;
    end else begin
      if (rp_start) begin
        replaying_q  <= 1'b1;
        first_read_q <= 1'b1;
      end else if (rp_valid && rp_ready && rp_last) begin
        replaying_q <= 1'b0;
      end
      if (rp_ram_req && rp_ram_gnt) begin
        first_read_q <= 1'b0;
        last_addr_q  <= rp_ram_addr;
      end
    end
  end

  // descriptors and replay records hold until accepted; a cut-off may drop a descriptor
  a_gd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gd_valid && !gd_ready |=> co || (gd_valid && $stable(
      gd_data
  )));
  a_rp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_valid && !rp_ready |=> rp_valid && $stable(
      rp_data
  ));
  a_gd_co :
  assert property (@(posedge clk) disable iff (!rst_n) co |-> !gd_valid);

  // one end-of-map per emitted map and nothing outside an emission
  a_gd_inside :
  assert property (@(posedge clk) disable iff (!rst_n) gd_valid |-> emitting_q);
  a_emit_start :
  assert property (@(posedge clk) disable iff (!rst_n) emit_start |-> !emitting_q);
  a_emit_end :
  assert property (@(posedge clk) disable iff (!rst_n) gd_valid && gd_ready && gd_eom |=> !emitting_q);

  // no write to a region in emission or in replay
  a_write_emit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !(emit_busy && wr_region == emit_region));
  a_write_replay :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !(rp_busy && wr_region == rp_region));

  // replay records in region order, one last record per replay
  a_rp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_ram_req && rp_ram_gnt |-> (first_read_q ? rp_ram_addr == '0 : rp_ram_addr == last_addr_q + 1'b1));
  a_rp_inside :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid |-> replaying_q);
  a_rp_start :
  assert property (@(posedge clk) disable iff (!rst_n) rp_start |-> !replaying_q);

  // one verdict per cut-off
  a_co_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) co |=> co_valid);
  a_co_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) co_valid |-> $past(co));

  // cover points of the test plan
  cp_co_emit :
  cover property (@(posedge clk) disable iff (!rst_n) co && emitting_q);
  // the cut-off withdraws an end-of-map that the framer has not yet taken
  cp_co_emit_eom :
  cover property (@(posedge clk) disable iff (!rst_n) gd_valid && gd_eom && !gd_ready ##1 co);
  cp_wait_emission :
  cover property (@(posedge clk) disable iff (!rst_n) co && built_waiting);

endmodule

bind lr_map_port lr_map_sva #(
    .GD_W  (LR_GD_W),
    .RP_W  (LR_RP_W),
    .RP_LAST(LR_RP_LAST),
    .ADDR_W(ADDR_W)
) u_lr_map_sva (
    .clk(clk),
    .rst_n(rst_n),
    .co(co),
    .gd_valid(gd_valid),
    .gd_ready(gd_ready),
    .gd_data(gd_data),
    .rp_valid(rp_valid),
    .rp_ready(rp_ready),
    .rp_data(rp_data),
    .wr_en(wr_en),
    .wr_region(map_wr_region),
    .emit_start(emit_start),
    .emit_busy(emit_busy),
    .emit_region(emit_region),
    .rp_start(rp_start),
    .rp_busy(rp_busy),
    .rp_region(rp_region),
    .rp_ram_req(rp_ram_req),
    .rp_ram_gnt(rp_ram_gnt),
    .rp_ram_addr(rp_ram_addr),
    .co_valid(co_valid),
    .built_waiting(map_pend_q && !map_pend_started_q && emit_busy)
);

// Reader FIFO checks
module lr_map_reader_sva #(
    parameter integer FIFO_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic rd_stop,
    input logic rd_start,
    input logic rd_push,
    input logic rd_pop,
    input logic [2:0] rd_count_q,
    input logic ram_req,
    input logic rd_s1_valid_q,
    input logic out_valid,
    input logic out_last,
    input logic rd_busy_q,
    input logic all_filtered
);

  // no overflow, no underflow, and room for every read in flight
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_stop && !rd_start |-> int'(rd_count_q) + int'(rd_push) - int'(rd_pop) <= FIFO_DEPTH);
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> rd_count_q != 3'd0);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_req |-> int'(rd_count_q) + int'(rd_s1_valid_q) < FIFO_DEPTH);

  // output only while busy, and the last record empties the FIFO
  a_out_busy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> rd_busy_q);
  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_last |-> rd_count_q <= 3'd1);

  // cover point of the test plan
  cp_onu_filter_empty :
  cover property (@(posedge clk) disable iff (!rst_n) all_filtered);

endmodule

bind lr_map_reader lr_map_reader_sva #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_lr_map_reader_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_stop(rd_stop),
    .rd_start(rd_start),
    .rd_push(rd_push),
    .rd_pop(rd_pop),
    .rd_count_q(rd_count_q),
    .ram_req(ram_req),
    .rd_s1_valid_q(rd_s1_valid_q),
    .out_valid(out_valid),
    .out_last(out_last),
    .rd_busy_q(rd_busy_q),
    .all_filtered(out_valid && out_ready && out_last && (rd_count_q == 3'd0) && !rd_sent_any_q &&
                  (rd_len_q != {LR_GCNT_W{1'b0}}))
);
