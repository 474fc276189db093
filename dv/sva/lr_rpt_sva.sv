// lr_rpt bound checkers

// ingest staging, region and head of one port
module lr_rpt_ingest_sva #(
    parameter int DEPTH = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic rec_en,
    input logic st_valid,
    input logic st_ready,
    input logic stage_push,
    input logic wr_gnt,
    input logic accept,
    input logic [2:0] stage_count_q,
    input logic [1:0] stage_rd_q,
    input logic [2:0] stage_q[4],
    input logic [1:0] rec_count_q,
    input logic rec_pop,
    input logic [$clog2(DEPTH):0] ram_count_q,
    input logic head_valid,
    input logic head_pop,
    input logic fs,
    input logic co,
    input logic [56:0] st_data,
    input logic [59:0] head_data,
    input logic tail_valid_q,
    input logic [2:0] tail_q,
    input logic full
);

  // Reference entries, the record of the last cycle with the barriers of
  // this one. A barrier without a record waits while a record was offered in
  // the last cycle, and shares the entry of the next record without a
  // barrier. An entry arriving behind it in any other form pushes it out,
  // and waits a cycle itself if it carries a record.
  localparam int MODEL_DEPTH = DEPTH + 16;
  logic [59:0] model_q[MODEL_DEPTH];
  int model_head;
  int model_level;
  logic model_rec_valid;
  logic [56:0] model_rec_data;
  logic model_tail_valid;
  logic [2:0] model_tail_flags;
  logic [56:0] model_tail_rec;
  logic model_offer;
  int model_merged;
  logic st_xfer;

  assign st_xfer = st_valid && st_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head <= 0;
      model_level <= 0;
      model_rec_valid <= 1'b0;
      model_tail_valid <= 1'b0;
      model_offer <= 1'b0;
      model_merged <= 0;
    end else begin
      automatic logic slot = co || fs || model_rec_valid;
      automatic logic [2:0] slot_flags = {co, fs, model_rec_valid};
      automatic logic [56:0] slot_rec = model_rec_valid ? model_rec_data : 57'd0;
      automatic logic entry = 1'b0;
      automatic logic [59:0] entry_data = '0;
      automatic logic pop = head_pop && head_valid;
      if (model_tail_valid && !model_tail_flags[0] && slot_flags == 3'b001) begin
        entry = 1'b1;
        entry_data = {model_tail_flags[2:1], 1'b1, slot_rec};
        model_tail_valid <= 1'b0;
        model_merged <= model_merged + 1;
      end else if (model_tail_valid &&
                   (model_tail_flags[0] || slot || !model_offer)) begin
        entry = 1'b1;
        entry_data = {model_tail_flags, model_tail_rec};
        model_tail_valid <= slot;
        model_tail_flags <= slot_flags;
        model_tail_rec <= slot_rec;
      end else if (slot && model_rec_valid) begin
        entry = 1'b1;
        entry_data = {slot_flags, slot_rec};
      end else if (slot) begin
        model_tail_valid <= 1'b1;
        model_tail_flags <= slot_flags;
        model_tail_rec <= slot_rec;
      end
      if (entry) model_q[(model_head+model_level)%MODEL_DEPTH] <= entry_data;
      if (pop) model_head <= (model_head + 1) % MODEL_DEPTH;
      model_level <= model_level + int'(entry) - int'(pop);
      model_rec_valid <= st_xfer;
      model_rec_data <= st_data;
      model_offer <= st_valid;
    end
  end

  // the tail of the unit holds what the reference holds
  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_valid_q == model_tail_valid && (!tail_valid_q || tail_q == model_tail_flags));

  // Read the head entry outside the property, so that Verilator samples one
  // entry in each cycle instead of copying the whole reference queue. The
  // public flag stops Verilator from folding the entry back into the property.
  logic [59:0] model_head_entry  /* verilator public_flat_rd */;
  assign model_head_entry = model_q[model_head];

  // entries leave in order with their record and barriers
  a_model_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> model_level != 0 && head_data == model_head_entry);

  // the record queue, the staging and the region never over- or underflow
  a_record_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(st_xfer && !rec_pop && rec_count_q == 2'd2));
  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stage_push && stage_count_q == 3'd4));
  a_ram_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_gnt && ram_count_q == DEPTH));
  a_ram_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && ram_count_q == 0));
  a_head_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  // A strobe never finds two entries without a record in the staging and the
  // tail together, which the ingest proof takes as given.
  int strobe_only;
  always_comb begin
    strobe_only = int'(tail_valid_q && !tail_q[0]);
    for (int k = 0; k < 4; k++) begin
      if (k < int'(stage_count_q) && !stage_q[(int'(stage_rd_q)+k)%4][0]) strobe_only++;
    end
  end

  a_strobe_staging :
  assert property (@(posedge clk) disable iff (!rst_n) fs || co |-> strobe_only <= 1);

  // refused before initialization
  a_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_en |-> ##1 !st_ready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) st_valid && !st_ready && ram_count_q > DEPTH - 48);
  c_stage_three :
  cover property (@(posedge clk) disable iff (!rst_n) stage_count_q == 3'd3);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) st_xfer ##1 st_xfer ##1 st_xfer);
  c_head_stream :
  cover property (@(posedge clk) disable iff (!rst_n) head_pop ##1 head_pop ##1 head_pop);
  cp_ingest_full :
  cover property (@(posedge clk) disable iff (!rst_n) st_valid && !st_ready && full);
  c_barrier_rides :
  cover property (@(posedge clk) disable iff (!rst_n) tail_valid_q && !tail_q[0] && !fs && !co &&
                  model_rec_valid);
  c_barrier_alone :
  cover property (@(posedge clk) disable iff (!rst_n) tail_valid_q && !tail_q[0] && !fs && !co &&
                  !model_rec_valid && !model_offer);

endmodule

// banks of the ingest RAM
module lr_rpt_fifo_sva #(
    parameter int NPORT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [2*NPORT-1:0] bank_wr_gnt,
    input logic [2*NPORT-1:0] bank_rd_gnt
);

  // one access per bank and cycle
  a_bank0_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({bank_wr_gnt[0+:NPORT], bank_rd_gnt[0+:NPORT]}));
  a_bank1_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({bank_wr_gnt[NPORT+:NPORT], bank_rd_gnt[NPORT+:NPORT]}));

  c_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|bank_wr_gnt[0+:NPORT]) && (|bank_rd_gnt[NPORT+:NPORT]));

endmodule

// barriers of one port
module lr_rpt_port_sva (
    input logic clk,
    input logic rst_n,
    input logic fs_ready,
    input logic fs_release,
    input logic fs_pop,
    input logic fs_head,
    input logic fs_go,
    input logic step_co,
    input logic step_rec,
    input logic rp_ready,
    input logic [3:0] release_count_q,
    input logic head_pop,
    input logic head_valid,
    input logic tme_busy,
    input logic fs_mark,
    input logic fs_marked_q,
    input logic op_issue,
    input logic op_busy,
    input logic used_valid,
    input logic used_ready,
    input logic [25:0] used_data,
    input logic burst_valid,
    input logic burst_ready,
    input logic [56:0] burst_data,
    input logic report_apply,
    input logic report_corrupt,
    input logic [3:0] report_lag
);

  int release_wait_q;
  logic release_owed;

  a_release_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fs_release && !fs_pop && release_count_q == 4'hF));
  a_pop_released :
  assert property (@(posedge clk) disable iff (!rst_n) fs_pop |-> release_count_q != 4'd0);

  // A released barrier at the head, marked and not held by lr_tme, leaves in
  // the same cycle.
  assign release_owed = fs_go && release_count_q != 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_wait_q <= 0;
    end else begin
      release_wait_q <= (release_owed && !fs_pop) ? release_wait_q + 1 : 0;
    end
  end

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) release_wait_q < 1);
  a_released_pops :
  assert property (@(posedge clk) disable iff (!rst_n) release_owed |-> fs_pop);

  // a barrier is ready only at the head with its records taken
  a_fs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fs_ready |-> fs_head && !tme_busy && !op_busy);
  a_rp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rp_ready |-> step_co);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);
  a_issue_head :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue |-> step_co || step_rec);
  a_issue_used :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue && step_rec |-> !used_valid || used_ready);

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
  cover property (@(posedge clk) disable iff (!rst_n) fs_release && !fs_head);
  c_release_busy :
  cover property (@(posedge clk) disable iff (!rst_n) fs_head && release_count_q != 4'd0 && tme_busy);
  c_report_stream :
  cover property (@(posedge clk) disable iff (!rst_n) op_issue && step_rec ##1 op_issue && step_rec);

  // cover points of the test plan
  cp_tag_subtract1 :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag == 4'd1);
  cp_tag_subtract2 :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag == 4'd2);
  cp_tag_subtract3 :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag == 4'd3);
  cp_tag_stale :
  cover property (@(posedge clk) disable iff (!rst_n) report_apply && !report_corrupt && report_lag > 4'd3);

endmodule

// shared RMW pipeline and the report slices
module lr_rpt_rmw_sva #(
    parameter int NPORT  = 4,
    parameter int NALLOC    = 1024,
    parameter int E_W       = 121,
    parameter int SWEEP_GAP = 256,
    parameter int SWEEP_LAG = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic init_wr,
    input logic [$clog2(NALLOC)-1:0] init_addr,
    input logic p1_rd,
    input logic [1:0] p1_port,
    input logic [NPORT*3-1:0] rmw_req,
    input logic [NPORT*3-1:0] rmw_gnt,
    input logic s0_issue,
    input logic [1:0] s0_port,
    input logic [1:0] s0_kind,
    input logic [$clog2(NALLOC)-1:0] s0_addr,
    input logic [NPORT-1:0] op_issue,
    input logic [NPORT-1:0] op_busy,
    input logic s1_valid,
    input logic [1:0] s1_port,
    input logic [$clog2(NALLOC)-1:0] s1_addr,
    input logic s2_valid,
    input logic [1:0] s2_port,
    input logic [$clog2(NALLOC)-1:0] s2_addr,
    input logic [E_W-1:0] s2_entry,
    input logic s3_valid,
    input logic [1:0] s3_port,
    input logic [1:0] s3_kind,
    input logic s3_parked,
    input logic [$clog2(NALLOC)-1:0] s3_addr,
    input logic [E_W-1:0] s3_result,
    input logic s3_gnt,
    input logic s3_park,
    input logic s3_unpark,
    input logic [2:0] park_count_q,
    input logic rmw_en,
    input logic [NPORT-1:0] sweep_done,
    input logic [NPORT*$clog2(NALLOC)-1:0] sweep_addr_q
);

  // A round of the sweep may fall SWEEP_LAG visits behind its pace before
  // its visits go first. The margin covers a pass 1 and refused requests.
  localparam int SWEEP_ROUND_MAX = (NALLOC + SWEEP_LAG) * SWEEP_GAP + 4096;

  logic [E_W-1:0] shadow[NPORT][NALLOC];
  int sweep_round[NPORT];
  logic [NALLOC-1:0] shadow_valid[NPORT];
  logic [E_W-1:0] s3_entry;
  int issued[NPORT];
  int written[NPORT];

  genvar g;
  generate
    for (g = 0; g < NPORT; g++) begin : g_port
      // one request line at a time, held until granted
      a_req_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rmw_req[g*3+:3]));
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rmw_req[g*3+:3] & ~rmw_gnt[g*3+:3]) != 3'd0 |=> rmw_req[g*3+:3] == $past(rmw_req[g*3+:3]));

      // no background access during a pass 1 read or initialization
      a_pass1_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
          p1_rd && p1_port == g |-> !(|(rmw_gnt[g*3+:3] & rmw_req[g*3+:3])));
      a_init_alone :
      assert property (@(posedge clk) disable iff (!rst_n) init_wr |-> !(|rmw_req[g*3+:3]));

      // time the sweep rounds, each ending with the visit of the last entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sweep_round[g] <= 0;
        end else if (sweep_done[g] && sweep_addr_q[g*$clog2(NALLOC)+:$clog2(NALLOC)] == NALLOC - 1) begin
          sweep_round[g] <= 0;
        end else if (rmw_en) begin
          sweep_round[g] <= sweep_round[g] + 1;
        end
      end

      a_sweep_round :
      assert property (@(posedge clk) disable iff (!rst_n) sweep_round[g] <= SWEEP_ROUND_MAX);

      // every report and grant update issued is written exactly once
      a_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          written[g] <= issued[g] && (op_busy[g] || written[g] == issued[g]));
    end
  endgenerate

  // no read of a slice in the cycle of its write
  a_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) s0_issue && s3_gnt |-> s0_port != s3_port);

  // the park never overflows
  a_park_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_count_q <= 3'd4 && !(s3_park && !s3_unpark && park_count_q == 3'd4));

  // Every write must start from the entry as it stands when it lands, which
  // holds only if the pipeline forwarded every older result of its port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        shadow_valid[p] <= '0;
        issued[p] <= 0;
        written[p] <= 0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        if (init_wr) begin
          shadow[p][init_addr] <= '0;
          shadow_valid[p][init_addr] <= 1'b1;
        end
        if (op_issue[p]) issued[p] <= issued[p] + 1;
        if (s3_gnt && s3_port == p && s3_kind != 2'd3) written[p] <= written[p] + 1;
      end
      if (s2_valid) s3_entry <= s2_entry;
      if (s3_gnt) shadow[s3_port][s3_addr] <= s3_result;
    end
  end

  // Read the table entry outside the property, so that Verilator samples
  // one entry in each cycle instead of copying the whole table.
  logic [E_W-1:0] shadow_entry;
  logic shadow_known;
  assign shadow_entry = shadow[s3_port][s3_addr];
  assign shadow_known = shadow_valid[s3_port][s3_addr];

  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_gnt && shadow_known |-> s3_entry == shadow_entry)
  else $error("a_entry: port %0d entry %0d kind %0d parked %0d: read %h, table %h", s3_port, s3_addr, s3_kind,
                s3_parked, s3_entry, shadow_entry);

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) s3_park);
  c_unpark :
  cover property (@(posedge clk) disable iff (!rst_n) s3_unpark);

  // cover points of the test plan: forwarding from one and two cycles ahead
  cp_rmw_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s2_valid && s2_port == s1_port && s2_addr == s1_addr);
  cp_rmw_forward_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s3_valid && s3_port == s1_port && s3_addr == s1_addr);

endmodule

// barriers and readiness of every port against the shared pipeline
module lr_rpt_sva #(
    parameter int NPORT  = 4,
    parameter int NALLOC = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] fs,
    input logic [NPORT-1:0] st_valid,
    input logic [NPORT-1:0] st_ready,
    input logic [NPORT*57-1:0] st_data,
    input logic asg_p1_rd,
    input logic [1:0] asg_p1_port,
    input logic [9:0] asg_p1_index,
    input logic [NPORT-1:0] rpt_fs_ready
);

  genvar g;
  generate
    for (g = 0; g < NPORT; g++) begin : g_check
      int barriers_in;
      int barriers_out;
      logic [3:0] release_count;
      logic fs_pop;
      logic [56:0] rec;

      assign release_count = g_port[g].u_port.release_count_q;
      assign fs_pop = g_port[g].u_port.fs_pop;
      assign rec = st_data[g*57+:57];

      // count FS barriers taken in and removed
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          barriers_in  <= 0;
          barriers_out <= 0;
        end else begin
          barriers_in  <= barriers_in + int'(fs[g]);
          barriers_out <= barriers_out + int'(fs_pop);
        end
      end

      // every release belongs to exactly one barrier still in the FIFO
      a_release_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(release_count) <= barriers_in - barriers_out);

      // a job starts with no report or grant update of its port in flight
      a_fs_ready_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          rpt_fs_ready[g] |->
          !(u_rmw.s1_valid && u_rmw.s1_port == g && u_rmw.s1_kind != 2'd3) &&
          !(u_rmw.s2_valid && u_rmw.s2_port == g && u_rmw.s2_kind != 2'd3) &&
          !(u_rmw.s3_valid && u_rmw.s3_port == g && u_rmw.s3_kind != 2'd3) &&
          !u_rmw.park_has[g]);

      // cover point of the test plan
      cp_report_at_read :
      cover property (@(posedge clk) disable iff (!rst_n)
          st_valid[g] && st_ready[g] && rec[0] == 1'b0 && rec[27] && asg_p1_rd &&
          asg_p1_port == g && rec[1+:$clog2(NALLOC)] == asg_p1_index[$clog2(NALLOC)-1:0]);
    end
  endgenerate

endmodule

bind lr_rpt lr_rpt_sva #(
    .NPORT (NPORT),
    .NALLOC(NALLOC)
) u_lr_rpt_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fs(fs),
    .st_valid(st_valid),
    .st_ready(st_ready),
    .st_data(st_data),
    .asg_p1_rd(asg_p1_rd),
    .asg_p1_port(asg_p1_port),
    .asg_p1_index(asg_p1_index),
    .rpt_fs_ready(rpt_fs_ready)
);

bind lr_rpt_ingest lr_rpt_ingest_sva #(
    .DEPTH(DEPTH)
) u_lr_rpt_ingest_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rec_en(rec_en),
    .st_valid(st_valid),
    .st_ready(st_ready),
    .stage_push(stage_push),
    .wr_gnt(wr_gnt),
    .accept(accept),
    .stage_count_q(stage_count_q),
    .stage_rd_q(stage_rd_q),
    .stage_q(stage_q),
    .rec_count_q(rec_count_q),
    .rec_pop(rec_pop),
    .ram_count_q(ram_count_q),
    .head_valid(head_valid),
    .head_pop(head_pop),
    .fs(fs),
    .co(co),
    .st_data(st_data),
    .head_data(head_data),
    .tail_valid_q(tail_valid_q),
    .tail_q(tail_q),
    .full(full)
);

bind lr_rpt_fifo lr_rpt_fifo_sva #(
    .NPORT(NPORT)
) u_lr_rpt_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bank_wr_gnt(bank_wr_gnt),
    .bank_rd_gnt(bank_rd_gnt)
);

bind lr_rpt_port lr_rpt_port_sva u_lr_rpt_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fs_ready(fs_ready),
    .fs_release(fs_release),
    .fs_pop(fs_pop),
    .fs_head(fs_head),
    .fs_go(fs_go),
    .step_co(step_co),
    .step_rec(step_rec),
    .rp_ready(rp_ready),
    .release_count_q(release_count_q),
    .head_pop(head_pop),
    .head_valid(head_valid),
    .tme_busy(tme_busy),
    .fs_mark(fs_mark),
    .fs_marked_q(fs_marked_q),
    .op_issue(op_issue),
    .op_busy(op_busy),
    .used_valid(used_valid),
    .used_ready(used_ready),
    .used_data(used_data),
    .burst_valid(burst_valid),
    .burst_ready(burst_ready),
    .burst_data(burst_data),
    .report_apply(op_issue && step_rec),
    .report_corrupt(head_rec[LR_ST_CORRUPT]),
    .report_lag(rec_lag)
);

bind lr_rpt_rmw lr_rpt_rmw_sva #(
    .NPORT(NPORT),
    .NALLOC(NALLOC),
    .SWEEP_GAP(LR_RPT_SWEEP_GAP),
    .SWEEP_LAG(LR_RPT_SWEEP_LAG)
) u_lr_rpt_rmw_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_wr(init_wr),
    .init_addr(init_addr),
    .p1_rd(p1_rd),
    .p1_port(p1_port),
    .rmw_req(rmw_req),
    .rmw_gnt(rmw_gnt),
    .s0_issue(s0_issue),
    .s0_port(s0_port),
    .s0_kind(s0_kind),
    .s0_addr(s0_addr),
    .op_issue(op_issue),
    .op_busy(op_busy),
    .s1_valid(s1_valid),
    .s1_port(s1_port),
    .s1_addr(s1_addr),
    .s2_valid(s2_valid),
    .s2_port(s2_port),
    .s2_addr(s2_addr),
    .s2_entry(s2_entry),
    .s3_valid(s3_valid),
    .s3_port(s3_port),
    .s3_kind(s3_kind),
    .s3_parked(s3_parked),
    .s3_addr(s3_addr),
    .s3_result(s3_result),
    .s3_gnt(s3_gnt),
    .s3_park(s3_park),
    .s3_unpark(s3_unpark),
    .park_count_q(park_count_q),
    .rmw_en(rmw_en),
    .sweep_done(sweep_done),
    .sweep_addr_q(sweep_addr_q)
);
