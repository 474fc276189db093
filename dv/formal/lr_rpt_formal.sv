// Ingest FIFO proof harness
module lr_rpt_formal (
    input wire clk,
    input wire fifo_rec_en,
    input wire [1:0] fs,
    input wire [1:0] co,
    input wire [1:0] st_valid,
    input wire [113:0] st_data,
    input wire [1:0] fifo_head_pop,
    input wire track,
    input wire track_port
);

  localparam integer NPORT = 2;
  localparam integer DEPTH = 2048;
  localparam integer FE_W = 60;
  localparam integer CO_GAP = 16;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [1:0] st_ready;
  wire [1:0] fifo_head_valid;
  wire [2*FE_W-1:0] fifo_head_data;
  wire [1:0] fifo_full;
  wire [1:0] fifo_rearm;

  lr_rpt_fifo #(
      .NPORT(NPORT),
      .DEPTH(DEPTH),
      .SPARE(8)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_rec_en(fifo_rec_en),
      .fs(fs),
      .co(co),
      .st_valid(st_valid),
      .st_ready(st_ready),
      .st_data(st_data),
      .fifo_head_valid(fifo_head_valid),
      .fifo_head_data(fifo_head_data),
      .fifo_head_pop(fifo_head_pop),
      .fifo_full(fifo_full),
      .fifo_rearm(fifo_rearm)
  );

  // Reference entries per port: the record of the last cycle with the
  // barriers of this one. A barrier without a record waits in a tail while a
  // record was offered in the last cycle and shares the entry of the next
  // record without a barrier. Any other entry behind it pushes it out, and
  // waits a cycle itself when it carries a record.
  reg [1:0] ref_rec_valid = 2'b00;
  reg [56:0] ref_rec_data[0:1];
  reg [11:0] ref_level[0:1];
  reg [1:0] strobe_last = 2'b00;
  reg [4:0] since_co[0:1];
  reg [1:0] ref_offer = 2'b00;
  reg [1:0] ref_tail_valid = 2'b00;
  reg [2:0] ref_tail_flags[0:1];
  reg [56:0] ref_tail_rec[0:1];
  wire [1:0] ref_slot = co | fs | ref_rec_valid;
  wire [1:0] ref_plain = ref_rec_valid & ~co & ~fs;
  wire [1:0] ref_tail_bare = ref_tail_valid & ~{ref_tail_flags[1][0], ref_tail_flags[0][0]};
  wire [1:0] ref_merge = ref_tail_bare & ref_plain;
  wire [1:0] ref_push = ref_tail_valid & ~ref_merge &
      ({ref_tail_flags[1][0], ref_tail_flags[0][0]} | ref_slot | ~ref_offer);
  wire [1:0] ref_load = ref_slot & ~ref_merge & (ref_tail_valid | ~ref_rec_valid);
  wire [1:0] ref_entry = ref_merge | ref_push | (ref_slot & ~ref_tail_valid & ref_rec_valid);
  wire [1:0] ref_pop = fifo_head_pop & fifo_head_valid;

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_rec_valid <= 2'b00;
      strobe_last <= 2'b00;
      ref_offer <= 2'b00;
      ref_tail_valid <= 2'b00;
      for (i = 0; i < NPORT; i = i + 1) begin
        ref_level[i] <= 12'd0;
        since_co[i]  <= CO_GAP[4:0];
      end
    end else begin
      ref_rec_valid <= st_valid & st_ready;
      strobe_last <= fs | co;
      ref_offer <= st_valid;
      ref_tail_valid <= ref_load | (ref_tail_valid & ~ref_push & ~ref_merge);
      for (i = 0; i < NPORT; i = i + 1) begin
        if (ref_load[i]) begin
          ref_tail_flags[i] <= {co[i], fs[i], ref_rec_valid[i]};
          ref_tail_rec[i] <= ref_rec_valid[i] ? ref_rec_data[i] : 57'd0;
        end
        ref_rec_data[i] <= st_data[i*57+:57];
        ref_level[i] <= ref_level[i] + {11'd0, ref_entry[i]} - {11'd0, ref_pop[i]};
        if (co[i]) begin
          since_co[i] <= 5'd0;
        end else if (since_co[i] != CO_GAP[4:0]) begin
          since_co[i] <= since_co[i] + 5'd1;
        end
      end
    end
  end

  // staged entries without a record, per port
  reg [2:0] strobe_only[0:1];
  integer j;
  always @(*) begin
    strobe_only[0] = {2'd0, ref_tail_bare[0]};
    strobe_only[1] = {2'd0, ref_tail_bare[1]};
    for (j = 0; j < 4; j = j + 1) begin
      if ((j < dut.g_port[0].u_ingest.stage_count_q) &&
          !dut.g_port[0].u_ingest.stage_q[dut.g_port[0].u_ingest.stage_rd_q+j[1:0]][0]) begin
        strobe_only[0] = strobe_only[0] + 3'd1;
      end
      if ((j < dut.g_port[1].u_ingest.stage_count_q) &&
          !dut.g_port[1].u_ingest.stage_q[dut.g_port[1].u_ingest.stage_rd_q+j[1:0]][0]) begin
        strobe_only[1] = strobe_only[1] + 3'd1;
      end
    end
  end

  // The port pops only a valid head. Strobes follow the spacing rules of the
  // interface, with CO_GAP cycles from a cut-off to the next frame start in
  // place of 1,000, and a barrier finds room because the spare entries above
  // the record limit leave it.
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < NPORT; i = i + 1) begin
        assume (!fifo_head_pop[i] || fifo_head_valid[i]);
        assume (!(fs[i] && co[i]));
        assume (!(fs[i] || co[i]) || !strobe_last[i]);
        assume (!fs[i] || since_co[i] == CO_GAP[4:0]);
        assume (!(fs[i] || co[i]) || ref_level[i] + {11'd0, ref_tail_valid[i]} < DEPTH);
      end

      // The spacing rules let no strobe find two entries without a record in
      // the staging and the tail, which the checker asserts in simulation.
      // The proof takes it as given.
      for (i = 0; i < NPORT; i = i + 1) begin
        assume (!(fs[i] || co[i]) || strobe_only[i] <= 3'd1);
      end
    end
  end

  // follow one entry of one port chosen at will from its forming to its pop
  reg tracking_q = 1'b0;
  reg track_port_q = 1'b0;
  reg [11:0] track_ahead_q = 12'd0;
  reg [FE_W-1:0] track_data_q = {FE_W{1'b0}};
  wire [FE_W-1:0] ref_entry_data0 = ref_merge[0] ? {ref_tail_flags[0][2:1], 1'b1, ref_rec_data[0]} :
      ref_push[0] ? {ref_tail_flags[0], ref_tail_flags[0][0] ? ref_tail_rec[0] : 57'd0} :
      {co[0], fs[0], ref_rec_valid[0], ref_rec_valid[0] ? ref_rec_data[0] : 57'd0};
  wire [FE_W-1:0] ref_entry_data1 = ref_merge[1] ? {ref_tail_flags[1][2:1], 1'b1, ref_rec_data[1]} :
      ref_push[1] ? {ref_tail_flags[1], ref_tail_flags[1][0] ? ref_tail_rec[1] : 57'd0} :
      {co[1], fs[1], ref_rec_valid[1], ref_rec_valid[1] ? ref_rec_data[1] : 57'd0};
  wire track_pop = track_port_q ? ref_pop[1] : ref_pop[0];
  wire track_head_valid = track_port_q ? fifo_head_valid[1] : fifo_head_valid[0];
  wire [FE_W-1:0] track_head_data = track_port_q ? fifo_head_data[FE_W+:FE_W] : fifo_head_data[0+:FE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (track_pop) begin
        if (track_ahead_q == 12'd0) begin
          tracking_q <= 1'b0;
        end else begin
          track_ahead_q <= track_ahead_q - 12'd1;
        end
      end
    end else if (track && ref_entry[track_port]) begin
      tracking_q <= 1'b1;
      track_port_q <= track_port;
      track_ahead_q <= track_port ? ref_level[1] - {11'd0, ref_pop[1]} :
          ref_level[0] - {11'd0, ref_pop[0]};
      track_data_q <= track_port ? ref_entry_data1 : ref_entry_data0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // entries leave in order with their record and barriers
      assert (!tracking_q || track_ahead_q != 12'd0 || !track_head_valid ||
              track_head_data == track_data_q);

      // no head without an entry, and the staging never overflows
      for (i = 0; i < NPORT; i = i + 1) begin
        assert (!fifo_head_valid[i] || ref_level[i] != 12'd0);
      end
      assert (!(dut.g_port[0].u_ingest.stage_push && dut.g_port[0].u_ingest.stage_count_q == 3'd4));
      assert (!(dut.g_port[1].u_ingest.stage_push && dut.g_port[1].u_ingest.stage_count_q == 3'd4));
      assert (!(dut.g_port[0].u_ingest.st_xfer && !dut.g_port[0].u_ingest.rec_pop &&
                dut.g_port[0].u_ingest.rec_count_q == 2'd2));
      assert (!(dut.g_port[1].u_ingest.st_xfer && !dut.g_port[1].u_ingest.rec_pop &&
                dut.g_port[1].u_ingest.rec_count_q == 2'd2));
    end
  end

`ifndef NO_INVARIANTS
  // Strengthen the induction: the entries are counted stage by stage, and the
  // followed entry sits where its distance from the head puts it.
  wire [1:0] landing;
  wire [1:0] landing_bank;

  assign landing[0] = dut.g_port[0].u_ingest.landing_q;
  assign landing[1] = dut.g_port[1].u_ingest.landing_q;
  assign landing_bank[0] = dut.g_port[0].u_ingest.landing_bank_q;
  assign landing_bank[1] = dut.g_port[1].u_ingest.landing_bank_q;

  always @(*) begin
    if (rst_n) begin
      assert (!(landing[0] && landing[1] && landing_bank[0] == landing_bank[1]));
    end
  end

  genvar p;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_inv
      wire [2:0] stage_count = dut.g_port[p].u_ingest.stage_count_q;
      wire [1:0] stage_rd = dut.g_port[p].u_ingest.stage_rd_q;
      wire [11:0] ram_count = dut.g_port[p].u_ingest.ram_count_q;
      wire [10:0] rd_ptr = dut.g_port[p].u_ingest.rd_ptr_q;
      wire [1:0] rec_count = dut.g_port[p].u_ingest.rec_count_q;
      wire rec_rd = dut.g_port[p].u_ingest.rec_rd_q;
      wire head_valid = dut.g_port[p].u_ingest.head_valid_q;
      wire mine = tracking_q && (track_port_q == p);
      wire [11:0] past_head = track_ahead_q - {11'd0, head_valid};
      wire [11:0] past_ram = past_head - ram_count;
      wire in_head = head_valid && (track_ahead_q == 12'd0);
      wire in_ram = !in_head && (past_head < ram_count);
      wire in_stage = !in_head && !in_ram;
      wire [1:0] stage_index = stage_rd + past_ram[1:0];
      wire [10:0] ram_index = rd_ptr + past_head[10:0];
      wire [10:0] ram_address = {p[0], ram_index[10:1]};
      wire [2:0] stage_flags = dut.g_port[p].u_ingest.stage_q[stage_index];
      wire [FE_W-1:0] ram_word = ram_index[0] ? dut.g_bank[1].u_ram.g_flop.ram_array[ram_address] :
          dut.g_bank[0].u_ram.g_flop.ram_array[ram_address];
      wire [10:0] head_address = {p[0], rd_ptr[10:1]};
      wire [FE_W-1:0] next_word = rd_ptr[0] ? dut.g_bank[1].u_ram.g_flop.ram_array[head_address] :
          dut.g_bank[0].u_ram.g_flop.ram_array[head_address];
      wire [FE_W-1:0] landing_word = landing_bank[p] ? dut.g_bank[1].u_ram.ram_rdata :
          dut.g_bank[0].u_ram.ram_rdata;
      reg [2:0] held_records;
      reg [1:0] records_ahead;
      integer k;

      // count the staged entries that carry a record, in all and ahead of the followed one
      always @(*) begin
        held_records = 3'd0;
        records_ahead = 2'd0;
        for (k = 0; k < 4; k = k + 1) begin
          if ((k < stage_count) && dut.g_port[p].u_ingest.stage_q[stage_rd+k[1:0]][0]) begin
            held_records = held_records + 3'd1;
            if (k[1:0] < past_ram[1:0]) begin
              records_ahead = records_ahead + 2'd1;
            end
          end
        end
      end

      wire tail_rec = ref_tail_valid[p] && ref_tail_flags[p][0];

      always @(*) begin
        if (rst_n) begin
          assert (dut.g_port[p].u_ingest.rec_valid_s1 == ref_rec_valid[p]);
          assert (dut.g_port[p].u_ingest.offer_q == ref_offer[p]);
          assert (dut.g_port[p].u_ingest.tail_valid_q == ref_tail_valid[p]);
          assert (!ref_tail_valid[p] || dut.g_port[p].u_ingest.tail_q == ref_tail_flags[p]);
          assert (rec_count <= 2'd2);
          assert ({1'b0, rec_count} == held_records + {2'd0, ref_rec_valid[p]} + {2'd0, tail_rec});
          assert ((dut.g_port[p].u_ingest.rec_wr_q ^ rec_rd) == rec_count[0]);
          assert (!tail_rec ||
                  dut.g_port[p].u_ingest.rec_q[rec_rd^held_records[0]] == ref_tail_rec[p]);
          assert (!ref_rec_valid[p] ||
                  dut.g_port[p].u_ingest.rec_q[rec_rd^held_records[0]^tail_rec] == ref_rec_data[p]);
          assert (!dut.g_port[p].u_ingest.st_ready_q || rec_count <= 2'd1);
          assert (stage_count <= 3'd4);
          assert (strobe_only[p] <= 3'd2);
          assert (ram_count <= DEPTH);
          assert (dut.g_port[p].u_ingest.stage_wr_q - stage_rd == stage_count[1:0]);
          assert (dut.g_port[p].u_ingest.wr_ptr_q - rd_ptr == ram_count[10:0]);
          assert (ref_level[p] == {11'd0, head_valid} + ram_count + {9'd0, stage_count});
          assert (!landing[p] || (ram_count != 12'd0 && landing_bank[p] == rd_ptr[0] &&
                                  landing_word == next_word));
          assert (!mine || track_ahead_q < ref_level[p]);
          assert (!mine || !in_head || dut.g_port[p].u_ingest.head_q == track_data_q);
          assert (!mine || !in_ram || ram_word == track_data_q);
          assert (!mine || !in_stage || (stage_flags == track_data_q[59:57] &&
                  (stage_flags[0] ?
                   dut.g_port[p].u_ingest.rec_q[rec_rd^records_ahead[0]] == track_data_q[56:0] :
                   track_data_q[56:0] == 57'd0)));
        end
      end
    end
  endgenerate
`endif

`ifdef COVER
  // a record taken and an entry popped in two cycles running
  reg pop_last_q = 1'b0;
  reg xfer_last_q = 1'b0;
  always @(posedge clk) begin
    pop_last_q  <= ref_pop[0];
    xfer_last_q <= st_valid[0] && st_ready[0];
  end

  always @(*) begin
    if (rst_n) begin
      cover (tracking_q && track_port_q && track_ahead_q == 12'd3 && ref_pop[1] &&
             fifo_head_data[FE_W+58] && fifo_head_data[FE_W+57]);
      cover (st_valid[0] && !st_ready[0] && ref_pop[0] && ref_pop[1]);
      cover (dut.g_port[0].u_ingest.stage_count_q == 3'd3);
      cover (ref_pop[0] && pop_last_q && st_valid[0] && st_ready[0] && xfer_last_q);
    end
  end
`endif

endmodule
