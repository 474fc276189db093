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

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [EV_W-1:0] head_data;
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
      .head_data(head_data),
      .level(level),
      .overflow(overflow),
      .irq_en(irq_en),
      .irq(irq)
  );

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

  // follow one record chosen at will from its queueing to its read
  reg tracking_q = 1'b0;
  reg [EV_W-1:0] track_data_q = {EV_W{1'b0}};
  reg [4:0] track_ahead_q = 5'd0;
  wire track_start = rst_n && !tracking_q && track && (track_src < NSRC) && ref_queued[track_src];

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      track_data_q <= ev_data[track_src*EV_W+:EV_W];
      track_ahead_q <= ref_level + ref_rank[track_src] - {4'd0, ref_pop};
    end else if (tracking_q && ref_pop) begin
      if (track_ahead_q == 5'd0) begin
        tracking_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 5'd1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // nothing lost or duplicated
      assert (level == ref_level);

      // overflow set by every drop and only by one, sticky until cleared
      assert (overflow == ref_overflow);

      // interrupt from the queue state
      assert (irq_en == ref_irq_en);
      assert (irq == (ref_irq_en && (ref_level != 5'd0 || ref_overflow)));

      // records leave in queueing order with their data
      assert (!tracking_q || track_ahead_q != 5'd0 || head_data == track_data_q);
    end
  end

  // Strengthen the induction: the pointers agree with the reference and the
  // tracked record sits in its entry.
`ifndef NO_INVARIANTS
  always @(*) begin
    if (rst_n) begin
      assert (ref_level <= DEPTH);
      assert (dut.tail_q - dut.head_q == ref_level[3:0]);
      assert (!tracking_q || track_ahead_q < ref_level);
      assert (!tracking_q || dut.queue_q[dut.head_q+track_ahead_q[3:0]] == track_data_q);
    end
  end
`endif

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (tracking_q && track_ahead_q == 5'd15 && ref_pop);
      cover (ref_drop && ref_count != 5'd0 && ref_overflow);
    end
  end
`endif

endmodule
