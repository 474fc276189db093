// Ingest FIFO proof harness
module lr_rpt_formal (
    input wire clk,
    input wire fifo_rec_en,
    input wire fs,
    input wire co,
    input wire st_valid,
    input wire [56:0] st_data,
    input wire fifo_head_pop,
    input wire track
);

  localparam integer DEPTH = 2048;
  localparam integer FE_W = 60;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire st_ready;
  wire fifo_head_valid;
  wire [FE_W-1:0] fifo_head_data;
  wire fifo_full;

  lr_rpt_fifo dut (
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
      .fifo_full(fifo_full)
  );

  // the port pops only a valid head
  always @(*) begin
    if (rst_n) begin
      assume (!fifo_head_pop || fifo_head_valid);
    end
  end

  // reference entries: the record of the last cycle with the barriers of this one
  reg ref_rec_valid = 1'b0;
  reg [56:0] ref_rec_data = 57'd0;
  reg [11:0] ref_level = 12'd0;
  wire st_xfer = st_valid && st_ready;
  wire ref_entry = co || fs || ref_rec_valid;
  wire [FE_W-1:0] ref_entry_data = {co, fs, ref_rec_valid, ref_rec_valid ? ref_rec_data : 57'd0};
  wire ref_pop = fifo_head_pop && fifo_head_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_rec_valid <= 1'b0;
      ref_level <= 12'd0;
    end else begin
      ref_rec_valid <= st_xfer;
      ref_rec_data <= st_data;
      ref_level <= ref_level + {11'd0, ref_entry} - {11'd0, ref_pop};
    end
  end

  // A barrier is never refused, so it must find room. The spare entries
  // above the record limit give that while the port drains its FIFO.
  always @(*) begin
    if (rst_n) begin
      assume (!(fs || co) || ref_level < DEPTH);
    end
  end

  // follow one entry chosen at will from its forming to its pop
  reg tracking_q = 1'b0;
  reg [11:0] track_ahead_q = 12'd0;
  reg [FE_W-1:0] track_data_q = {FE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (ref_pop) begin
        if (track_ahead_q == 12'd0) begin
          tracking_q <= 1'b0;
        end else begin
          track_ahead_q <= track_ahead_q - 12'd1;
        end
      end
    end else if (track && ref_entry) begin
      tracking_q <= 1'b1;
      track_ahead_q <= ref_level - {11'd0, ref_pop};
      track_data_q <= ref_entry_data;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // entries leave in order with their record and barriers
      assert (!tracking_q || track_ahead_q != 12'd0 || !fifo_head_valid ||
              fifo_head_data == track_data_q);

      // no head without an entry
      assert (!fifo_head_valid || ref_level != 12'd0);
    end
  end

`ifndef NO_INVARIANTS
  // Strengthen the induction: the entries are counted stage by stage and the
  // tracked entry sits in its stage.
  wire [2:0] stage_count = dut.stage_count_q;
  wire [11:0] ram_count = dut.ram_count_q;
  wire read_pending = dut.ram_rd_pending_q;
  wire [1:0] head_count = dut.head_count_q;
  wire [11:0] past_head = track_ahead_q - {10'd0, head_count} - {11'd0, read_pending};
  wire [11:0] past_ram = past_head - ram_count;
  wire in_head = track_ahead_q < {10'd0, head_count};
  wire in_read = !in_head && (track_ahead_q < {10'd0, head_count} + {11'd0, read_pending});
  wire in_ram = !in_head && !in_read && (past_head < ram_count);
  wire in_stage = !in_head && !in_read && !in_ram;

  always @(*) begin
    if (rst_n) begin
      assert (dut.rec_valid_s1 == ref_rec_valid);
      assert (!ref_rec_valid || dut.rec_data_s1 == ref_rec_data);
      assert (stage_count <= 3'd2);
      assert (ram_count <= DEPTH);
      assert ({1'b0, head_count} + {2'd0, read_pending} <= 3'd2);
      assert (dut.stage_wr_q - dut.stage_rd_q == stage_count[0]);
      assert (dut.head_wr_q - dut.head_rd_q == head_count[0]);
      assert (dut.ram_wr_ptr_q - dut.ram_rd_ptr_q == ram_count[10:0]);
      assert (ref_level == {10'd0, head_count} + {11'd0, read_pending} + ram_count + {9'd0, stage_count});
      assert (!tracking_q || track_ahead_q < ref_level);
      assert (!tracking_q || !in_head || dut.head_data_q[dut.head_rd_q+track_ahead_q[0]] == track_data_q);
      assert (!tracking_q || !in_read || dut.u_ram.ram_rdata == track_data_q);
      assert (!tracking_q || !in_ram ||
              dut.u_ram.g_flop.ram_array[dut.ram_rd_ptr_q+past_head[10:0]] == track_data_q);
      assert (!tracking_q || !in_stage || dut.stage_data_q[dut.stage_rd_q+past_ram[0]] == track_data_q);
    end
  end
`endif

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (tracking_q && track_ahead_q == 12'd3 && ref_pop && fifo_head_data[59] && fifo_head_data[58]);
      cover (st_valid && !st_ready && ref_pop);
    end
  end
`endif

endmodule
