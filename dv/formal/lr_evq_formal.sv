// Event queue proof harness
module lr_evq_formal (
    input wire clk,
    input wire [5:0] ev_valid,
    input wire [6*32-1:0] ev_data,
    input wire [15:0] ev_enable,
    input wire pop,
    input wire ovf_clear,
    input wire irq_en_write,
    input wire irq_en_value,
    input wire track,
    input wire [2:0] track_src
);

  localparam integer NSRC = 6;
  localparam integer EV_W = 32;
  localparam integer DEPTH = 16;
  localparam integer MASK_LSB = NSRC * EV_W;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [EV_W-1:0] pop_data;
  wire [4:0] level;
  wire overflow;
  wire irq_en;
  wire irq;

  lr_evq_port dut (
      .clk(clk),
      .rst_n(rst_n),
      .ev_valid(ev_valid),
      .ev_data(ev_data),
      .ev_enable(ev_enable),
      .pop(pop),
      .ovf_clear(ovf_clear),
      .irq_en_write(irq_en_write),
      .irq_en_value(irq_en_value),
      .pop_data(pop_data),
      .level(level),
      .overflow(overflow),
      .irq_en(irq_en),
      .irq(irq)
  );

  // pops at least two cycles apart, as the unit register bus issues them
  reg pop_q = 1'b0;
  always @(posedge clk) pop_q <= pop;
  always @(*) assume (!(pop && pop_q));

  // reference count, flags and queue decision
  reg [4:0] ref_level = 5'd0;
  reg ref_overflow = 1'b0;
  reg ref_irq_en = 1'b1;
  reg [NSRC-1:0] ref_queued;
  reg [4:0] ref_rank[0:NSRC-1];
  reg [4:0] ref_count;
  reg ref_drop;
  wire ref_pop = pop && (ref_level != 5'd0);
  integer s;

  always @(*) begin
    ref_count  = 5'd0;
    ref_drop   = 1'b0;
    ref_queued = {NSRC{1'b0}};
    for (s = 0; s < NSRC; s = s + 1) begin
      ref_rank[s] = ref_count;
      if (ev_valid[s] && ev_enable[ev_data[s*EV_W+:4]]) begin
        if (ref_level + ref_count < DEPTH) begin
          ref_queued[s] = 1'b1;
          ref_count = ref_count + 5'd1;
        end else begin
          ref_drop = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_level <= 5'd0;
      ref_overflow <= 1'b0;
      ref_irq_en <= 1'b1;
    end else begin
      ref_level <= ref_level + ref_count - {4'd0, ref_pop};
      ref_overflow <= ref_drop || (ref_overflow && !ovf_clear);
      if (irq_en_write) begin
        ref_irq_en <= irq_en_value;
      end
    end
  end

  // Follow one record chosen at will from its queueing to its read. Its
  // row and lane are kept only for the invariants below.
  reg tracking_q = 1'b0;
  reg check_q = 1'b0;
  reg [EV_W-1:0] track_data_q = {EV_W{1'b0}};
  reg [4:0] track_ahead_q = 5'd0;
  reg [3:0] track_row_q = 4'd0;
  reg [2:0] track_lane_q = 3'd0;
  wire track_start = rst_n && !tracking_q && track && (track_src < NSRC) && ref_queued[track_src];

  always @(posedge clk) begin
    check_q <= 1'b0;
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      track_data_q <= ev_data[track_src*EV_W+:EV_W];
      track_ahead_q <= ref_level + ref_rank[track_src] - {4'd0, ref_pop};
      track_row_q <= dut.tail_row_q;
      track_lane_q <= track_src;
    end else if (tracking_q && ref_pop) begin
      if (track_ahead_q == 5'd0) begin
        tracking_q <= 1'b0;
        check_q <= 1'b1;
      end else begin
        track_ahead_q <= track_ahead_q - 5'd1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // every enabled record that fits is written in its cycle, the rest dropped
      assert (dut.insert == ref_queued);
      assert (dut.drop == ref_drop);

      // nothing lost or duplicated
      assert (level == ref_level);

      // overflow set by every drop and only by one, sticky until cleared
      assert (overflow == ref_overflow);

      // interrupt from the queue state
      assert (irq_en == ref_irq_en);
      assert (irq == (ref_irq_en && (ref_level != 5'd0 || ref_overflow)));

      // records leave in queueing order with their data
      assert (!check_q || pop_data == track_data_q);
    end
  end

  // Strengthen the induction: the rows in use hold the queued records, the
  // read register holds the head row during a pop, and the followed record
  // sits in its row and lane with the right number of records ahead.
`ifndef NO_INVARIANTS
  function automatic [2:0] ones(input [5:0] bits);
    integer b;
    begin
      ones = 3'd0;
      for (b = 0; b < NSRC; b = b + 1) ones = ones + {2'd0, bits[b]};
    end
  endfunction

  reg [4:0] rows_used;
  reg [6:0] held;
  reg [6:0] ahead;
  reg rows_nonempty;
  reg [3:0] row;
  reg [5:0] mask;
  integer r;

  always @(*) begin
    rows_used = {1'b0, dut.tail_row_q - dut.head_row_q};
    if (rows_used == 5'd0 && (level != 5'd0 || dut.read_q)) begin
      rows_used = 5'd16;
    end
    held = 7'd0;
    ahead = 7'd0;
    rows_nonempty = 1'b1;
    for (r = 0; r < DEPTH; r = r + 1) begin
      row  = dut.head_row_q + r[3:0];
      mask = dut.u_ram.g_flop.ram_array[row][MASK_LSB+:NSRC];
      if (r < rows_used) begin
        held = held + {4'd0, ones(mask)};
        rows_nonempty = rows_nonempty && (mask != 6'd0);
        if (tracking_q && (row == track_row_q)) begin
          ahead = held - {4'd0, ones(mask)} + {4'd0, ones(mask & ((6'd1 << track_lane_q) - 6'd1))};
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (ref_level <= DEPTH);
      assert (rows_nonempty);
      assert (held == {2'd0, level} + {4'd0, dut.taken_q} + {6'd0, dut.read_q});
      assert (rows_used == 5'd0 || dut.taken_q < ones(
          dut.u_ram.g_flop.ram_array[dut.head_row_q][MASK_LSB+:NSRC]));
      assert (!dut.read_q || dut.u_ram.ram_rdata == dut.u_ram.g_flop.ram_array[dut.head_row_q]);
      assert (!dut.read_q || pop_q);
      assert (!tracking_q || track_ahead_q < ref_level);
      assert (!tracking_q || track_lane_q < NSRC);
      assert (!tracking_q || ({1'b0, track_row_q - dut.head_row_q} < rows_used));
      assert (!tracking_q || dut.u_ram.g_flop.ram_array[track_row_q][MASK_LSB+track_lane_q]);
      assert (!tracking_q ||
              dut.u_ram.g_flop.ram_array[track_row_q][track_lane_q*EV_W+:EV_W] == track_data_q);
      assert (!tracking_q ||
              ahead == {2'd0, track_ahead_q} + {4'd0, dut.taken_q} + {6'd0, dut.read_q});
      assert (!check_q || dut.read_q);
    end
  end
`endif

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (check_q && track_lane_q == 3'd5 && ref_level == 5'd15);
      cover (ref_drop && ref_count != 5'd0 && ref_overflow);
      cover (level == 5'd16 && rows_used == 5'd16);
    end
  end
`endif

endmodule
