// lr_rpt bound checkers

// ingest FIFO of one port
module lr_rpt_fifo_sva (
    input logic clk,
    input logic rst_n,
    input logic fifo_rec_en,
    input logic st_valid,
    input logic st_ready,
    input logic slot_valid,
    input logic ram_write,
    input logic ram_read,
    input logic [2:0] stage_count_q,
    input logic [11:0] ram_count_q,
    input logic [1:0] head_count_q,
    input logic ram_rd_pending_q,
    input logic fifo_head_valid,
    input logic fifo_head_pop,
    input logic fs,
    input logic co,
    input logic [56:0] st_data,
    input logic [59:0] fifo_head_data,
    input logic fifo_full
);

  // reference entries, the record of the last cycle with the barriers of this one
  localparam int MODEL_DEPTH = 2056;
  logic [59:0] model_q[MODEL_DEPTH];
  int model_head;
  int model_level;
  logic model_rec_valid;
  logic [56:0] model_rec_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head <= 0;
      model_level <= 0;
      model_rec_valid <= 1'b0;
    end else begin
      automatic logic entry = co || fs || model_rec_valid;
      automatic logic pop = fifo_head_pop && fifo_head_valid;
      if (entry) begin
        model_q[(model_head+model_level)%MODEL_DEPTH] <= {
          co, fs, model_rec_valid, model_rec_valid ? model_rec_data : 57'd0
        };
      end
      if (pop) model_head <= (model_head + 1) % MODEL_DEPTH;
      model_level <= model_level + int'(entry) - int'(pop);
      model_rec_valid <= st_valid && st_ready;
      model_rec_data <= st_data;
    end
  end

  // entries leave in order with their record and barriers
  a_model_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_head_valid |-> model_level != 0 && fifo_head_data == model_q[model_head]);

  // staging never overflows, the SRAM never over- or underflows
  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_valid && !ram_write && stage_count_q == 3'd2));
  a_ram_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ram_count_q == 12'd2048));
  a_ram_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_count_q == 12'd0));
  a_ram_level :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count_q <= 12'd2048);
  a_head_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_rd_pending_q && !fifo_head_pop && head_count_q == 2'd2));
  a_head_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_head_pop |-> fifo_head_valid);

  // records are refused before initialization and after every transfer
  a_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_rec_en |-> ##1 !st_ready);
  a_ready_rate :
  assert property (@(posedge clk) disable iff (!rst_n) st_valid && st_ready |=> !st_ready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) st_valid && !st_ready && ram_count_q > 12'd2000);
  cp_ingest_full :
  cover property (@(posedge clk) disable iff (!rst_n) st_valid && !st_ready && fifo_full);

endmodule

// barriers of one port
module lr_rpt_port_sva (
    input logic clk,
    input logic rst_n,
    input logic fs,
    input logic fs_ready,
    input logic fs_release,
    input logic fs_pop,
    input logic step_co,
    input logic step_fs,
    input logic rp_ready,
    input logic rmw_busy,
    input logic [3:0] release_count_q,
    input logic head_pop,
    input logic head_valid,
    input logic tme_busy,
    input logic fs_mark,
    input logic fs_marked_q,
    input logic used_valid,
    input logic used_ready,
    input logic [25:0] used_data,
    input logic burst_valid,
    input logic burst_ready,
    input logic [56:0] burst_data,
    input logic report_at_read,
    input logic report_apply,
    input logic report_corrupt,
    input logic [3:0] report_lag
);

  int barriers_in;
  int barriers_out;

  // count FS barriers taken in and removed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barriers_in  <= 0;
      barriers_out <= 0;
    end else begin
      barriers_in  <= barriers_in + int'(fs);
      barriers_out <= barriers_out + int'(fs_pop);
    end
  end

  // every release belongs to exactly one barrier still in the FIFO
  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(release_count_q) <= barriers_in - barriers_out);
  a_release_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fs_release && !fs_pop && release_count_q == 4'hF));
  a_pop_released :
  assert property (@(posedge clk) disable iff (!rst_n) fs_pop |-> release_count_q != 4'd0);
  a_released_pops :
  assert property (@(posedge clk) disable iff (!rst_n) step_fs && release_count_q != 4'd0 |-> fs_pop);

  // a barrier is ready only at the head with nothing ahead in flight
  a_fs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fs_ready |-> step_fs && !rmw_busy);
  a_rp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rp_ready |-> step_co);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);
  a_fs_ready_tme :
  assert property (@(posedge clk) disable iff (!rst_n) fs_ready |-> !tme_busy);

  // outputs hold until taken, and the FS mark and the replay wait for them
  a_used_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_valid && !used_ready |=> used_valid && $stable(used_data));
  a_burst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && !burst_ready |=> burst_valid && $stable(burst_data));
  a_mark_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fs_mark |-> !used_valid && !burst_valid);
  a_mark_before_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fs_pop || fs_ready |-> fs_mark || fs_marked_q);
  a_rp_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rp_ready |-> !used_valid && !burst_valid);

  c_early_release :
  cover property (@(posedge clk) disable iff (!rst_n) fs_release && !step_fs);

  // cover points of the test plan
  cp_report_at_read :
  cover property (@(posedge clk) disable iff (!rst_n) report_at_read);
  cp_tag_subtract1 :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag == 4'd1);
  cp_tag_subtract2 :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag == 4'd2);
  cp_tag_subtract3 :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag == 4'd3);
  cp_tag_stale :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag > 4'd3);

endmodule

// RMW pipeline and report slice of one port
module lr_rpt_rmw_sva #(
    parameter int NALLOC = 1024,
    parameter int E_W = 133,
    parameter int NBUF = 2,
    parameter int PTR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_wr,
    input logic [$clog2(NALLOC)-1:0] init_addr,
    input logic p1_rd,
    input logic [2:0] rmw_req,
    input logic [2:0] rmw_gnt,
    input logic req_write,
    input logic [PTR_W-1:0] buf_head_q,
    input logic [PTR_W-1:0] buf_cp_q,
    input logic [PTR_W-1:0] buf_rd_q,
    input logic [PTR_W-1:0] buf_tail_q,
    input logic compute,
    input logic [PTR_W-2:0] compute_idx_q,
    input logic [$clog2(NALLOC)-1:0] compute_addr,
    input logic [E_W-1:0] compute_entry,
    input logic [E_W-1:0] compute_result,
    input logic forwarded
);

  logic [E_W-1:0] shadow[NALLOC];
  logic [NALLOC-1:0] shadow_valid;
  logic forward_ok;

  // one request line at a time, held until granted
  a_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rmw_req));
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rmw_gnt & rmw_req));
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|rmw_req) && !(|(rmw_gnt & rmw_req)) |=> rmw_req == $past(
      rmw_req
  ) && req_write == $past(
      req_write
  ));

  // no background access during a pass 1 read or initialization
  a_pass1_alone :
  assert property (@(posedge clk) disable iff (!rst_n) p1_rd |-> !(|(rmw_gnt & rmw_req)));
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n) init_wr |-> !p1_rd && !(|rmw_req));

  // pointer order: head, computed, read, tail
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(buf_cp_q - buf_head_q) <= PTR_W'(buf_rd_q - buf_head_q) &&
      PTR_W'(buf_rd_q - buf_head_q) <= PTR_W'(buf_tail_q - buf_head_q) &&
      PTR_W'(buf_tail_q - buf_head_q) <= PTR_W'(NBUF));

  // Forwarding is done at the capture only, which relies on the updates
  // computing in order.
  a_compute_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      compute |-> buf_cp_q[PTR_W-2:0] == compute_idx_q);

  // Every update must start from the result of the previous update of its
  // entry, whether or not that result has reached the SRAM.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      if (init_wr) begin
        shadow[init_addr] <= '0;
        shadow_valid[init_addr] <= 1'b1;
      end
      if (compute) begin
        shadow[compute_addr] <= compute_result;
      end
    end
  end

  assign forward_ok = !compute || !shadow_valid[compute_addr] ||
      (compute_entry == shadow[compute_addr]);

  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n) forward_ok);

  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
      compute && PTR_W'(buf_rd_q - buf_cp_q) > PTR_W'(1));
  cp_rmw_forward :
  cover property (@(posedge clk) disable iff (!rst_n) forwarded);

endmodule

bind lr_rpt_fifo lr_rpt_fifo_sva u_lr_rpt_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_rec_en(fifo_rec_en),
    .st_valid(st_valid),
    .st_ready(st_ready),
    .slot_valid(slot_valid),
    .ram_write(ram_write),
    .ram_read(ram_read),
    .stage_count_q(stage_count_q),
    .ram_count_q(ram_count_q),
    .head_count_q(head_count_q),
    .ram_rd_pending_q(ram_rd_pending_q),
    .fifo_head_valid(fifo_head_valid),
    .fifo_head_pop(fifo_head_pop),
    .fs(fs),
    .co(co),
    .st_data(st_data),
    .fifo_head_data(fifo_head_data),
    .fifo_full(fifo_full)
);

bind lr_rpt_port lr_rpt_port_sva u_lr_rpt_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fs(fs),
    .fs_ready(fs_ready),
    .fs_release(fs_release),
    .fs_pop(fs_pop),
    .step_co(step_co),
    .step_fs(step_fs),
    .rp_ready(rp_ready),
    .rmw_busy(rmw_busy),
    .release_count_q(release_count_q),
    .head_pop(head_pop),
    .head_valid(head_valid),
    .tme_busy(tme_busy),
    .fs_mark(fs_mark),
    .fs_marked_q(fs_marked_q),
    .used_valid(used_valid),
    .used_ready(used_ready),
    .used_data(used_data),
    .burst_valid(burst_valid),
    .burst_ready(burst_ready),
    .burst_data(burst_data),
    .report_at_read(st_valid && st_ready && (st_data[LR_ST_KIND] == LR_ST_KIND_ALLOC) && st_data[LR_ST_RPRES] &&
                    p1_rd && (st_data[LR_ST_ALLOC_LSB+:ADDR_W] == p1_index)),
    .report_apply(rec_go && rec_needs_update && op_ready),
    .report_corrupt(head_rec[LR_ST_CORRUPT]),
    .report_lag(rec_lag)
);

bind lr_rpt_rmw lr_rpt_rmw_sva #(
    .NALLOC(NALLOC),
    .NBUF  (NBUF),
    .PTR_W (PTR_W)
) u_lr_rpt_rmw_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_wr(init_wr),
    .init_addr(init_addr),
    .p1_rd(p1_rd),
    .rmw_req(rmw_req),
    .rmw_gnt(rmw_gnt),
    .req_write(req_write),
    .buf_head_q(buf_head_q),
    .buf_cp_q(buf_cp_q),
    .buf_rd_q(buf_rd_q),
    .buf_tail_q(buf_tail_q),
    .compute(compute),
    .compute_idx_q(compute_idx_q),
    .compute_addr(compute_addr),
    .compute_entry(compute_entry_q),
    .compute_result(compute_result),
    .forwarded(capture_q && (capture_entry != table_rdata))
);
