// Event queue proof harness
module lr_evq_formal (
    input wire clk,
    input wire [5:0] ev_valid,
    input wire [6*32-1:0] ev_data,
    input wire [15:0] enable,
    input wire ur_req,
    input wire ur_write,
    input wire [1:0] ur_offset,
    input wire [31:0] ur_wdata,
    input wire [3:0] ur_strb,
    input wire track,
    input wire [2:0] track_src
);

  localparam integer NSRC = 6;
  localparam integer EV_W = 32;
  localparam integer DEPTH = 16;
  localparam integer PCFG_W = 320;
  localparam integer EVEN_LSB = 148;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // one port, the enables in both banks
  wire [2*PCFG_W-1:0] pcfg = {
    {(PCFG_W - EVEN_LSB - 16) {1'b0}},
    enable,
    {EVEN_LSB{1'b0}},
    {(PCFG_W - EVEN_LSB - 16) {1'b0}},
    enable,
    {EVEN_LSB{1'b0}}
  };
  wire [7:0] offset = 8'h80 + {4'd0, ur_offset, 2'b00};
  wire done;
  wire [31:0] rdata;
  wire err;
  wire irq;

  lr_evq #(
      .NPORT(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_pcfg(pcfg),
      .csr_bank(1'b0),
      .ev_valid(ev_valid),
      .ev_data(ev_data),
      .csr_ur_req({1'b0, ur_req, 1'b0}),
      .csr_ur_write(ur_write),
      .csr_ur_port(2'd0),
      .csr_ur_addr({8'd0, offset}),
      .csr_ur_wdata(ur_wdata),
      .csr_ur_strb(ur_strb),
      .evq_ur_done(done),
      .evq_ur_rdata(rdata),
      .evq_ur_err(err),
      .irq(irq)
  );

  // reference of the rules: slots, turn, level, flags
  reg [NSRC-1:0] ref_waiting = {NSRC{1'b0}};
  reg [2:0] ref_next = 3'd6;
  reg [4:0] ref_level = 5'd0;
  reg ref_overflow = 1'b0;
  reg ref_irq_en = 1'b1;

  wire ref_pop = ur_req && !ur_write && ur_offset == 2'd0 && ref_level != 5'd0;
  wire ref_ctrl = ur_req && ur_write && ur_offset == 2'd2 && ur_strb[0];
  reg [NSRC-1:0] ref_offer;
  reg [NSRC-1:0] ref_accept;
  reg ref_drop;
  reg ref_serve_any;
  reg [2:0] ref_serve;
  reg [4:0] ref_room;
  integer s;
  integer k;

  always @(*) begin
    for (s = 0; s < NSRC; s = s + 1) begin
      ref_offer[s] = ev_valid[s] && enable[ev_data[s*EV_W+:4]];
    end

    // a slot offered again first, else the first waiting from the turn on
    ref_serve_any = 1'b0;
    ref_serve = 3'd0;
    for (s = NSRC - 1; s >= 0; s = s - 1) begin
      if (ref_waiting[s] && ref_offer[s]) begin
        ref_serve_any = 1'b1;
        ref_serve = s[2:0];
      end
    end
    if (!ref_serve_any) begin
      for (k = 2 * NSRC - 1; k >= 0; k = k - 1) begin
        if (k >= ref_next && ref_waiting[k%NSRC]) begin
          ref_serve_any = 1'b1;
          ref_serve = k % NSRC;
        end
      end
    end

    // offers in source order into the room
    ref_room = DEPTH - ref_level;
    for (s = 0; s < NSRC; s = s + 1) begin
      if (ref_waiting[s]) ref_room = ref_room - 5'd1;
    end
    ref_accept = {NSRC{1'b0}};
    ref_drop   = 1'b0;
    for (s = 0; s < NSRC; s = s + 1) begin
      if (ref_offer[s]) begin
        if (ref_room != 5'd0 && (!ref_waiting[s] || (ref_serve_any && ref_serve == s))) begin
          ref_accept[s] = 1'b1;
          ref_room = ref_room - 5'd1;
        end else begin
          ref_drop = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_waiting <= {NSRC{1'b0}};
      ref_next <= 3'd6;
      ref_level <= 5'd0;
      ref_overflow <= 1'b0;
      ref_irq_en <= 1'b1;
    end else begin
      ref_waiting <= (ref_waiting & ~(ref_serve_any ? (6'd1 << ref_serve) : 6'd0)) | ref_accept;
      if (ref_serve_any) ref_next <= ref_serve + 3'd1;
      ref_level <= ref_level + {4'd0, ref_serve_any} - {4'd0, ref_pop};
      ref_overflow <= ref_drop || (ref_overflow && !(ref_ctrl && ur_wdata[1]));
      if (ref_ctrl) ref_irq_en <= ur_wdata[0];
    end
  end

  // follow one record chosen at will from its offer to its read
  reg tracking_q = 1'b0;
  reg queued_q = 1'b0;
  reg [2:0] track_slot_q = 3'd0;
  reg [EV_W-1:0] track_data_q = {EV_W{1'b0}};
  reg [4:0] track_ahead_q = 5'd0;
  reg expect_q = 1'b0;
  wire track_start = rst_n && !tracking_q && track && (track_src < NSRC) && ref_accept[track_src];
  wire track_written = tracking_q && !queued_q && ref_serve_any && ref_serve == track_slot_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      queued_q <= 1'b0;
      expect_q <= 1'b0;
    end else begin
      expect_q <= 1'b0;
      if (track_start) begin
        tracking_q <= 1'b1;
        queued_q <= 1'b0;
        track_slot_q <= track_src;
        track_data_q <= ev_data[track_src*EV_W+:EV_W];
      end else if (track_written) begin
        queued_q <= 1'b1;
        track_ahead_q <= ref_level - {4'd0, ref_pop};
      end else if (queued_q && ref_pop) begin
        if (track_ahead_q == 5'd0) begin
          tracking_q <= 1'b0;
          queued_q <= 1'b0;
          expect_q <= 1'b1;
        end else begin
          track_ahead_q <= track_ahead_q - 5'd1;
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // nothing lost or duplicated
      assert (dut.level_q == ref_level);
      assert (dut.slot_valid_q == ref_waiting);

      // overflow set by every drop and only by one, sticky until cleared
      assert (dut.overflow_q[0] == ref_overflow);

      // interrupt from the queue state
      assert (dut.irq_en_q[0] == ref_irq_en);
      assert (irq == (ref_irq_en && (ref_level != 5'd0 || ref_overflow)));

      // the followed record is read with its data
      assert (!expect_q || (done && rdata == track_data_q));
    end
  end

  // Strengthen the induction: pointers, turn and the place of the followed
  // record agree with the reference.
`ifndef NO_INVARIANTS
  always @(*) begin
    if (rst_n) begin
      assert (ref_level + {2'd0, ref_waiting[0]} + ref_waiting[1] + ref_waiting[2] + ref_waiting[3] +
              ref_waiting[4] + ref_waiting[5] <= DEPTH);
      assert (ref_next != 3'd0 && ref_next <= 3'd6);
      assert (dut.turn_mask_q == ((6'h3f << ref_next) & 6'h3f));
      assert (dut.tail_q - dut.head_q == ref_level[3:0]);
      assert (!tracking_q || track_slot_q < NSRC);
      assert (!tracking_q || queued_q || ref_waiting[track_slot_q]);
      assert (!tracking_q || queued_q || dut.slot_data_q[track_slot_q] == track_data_q);
      assert (!queued_q || track_ahead_q < ref_level);
      assert (!queued_q || dut.u_ram.g_flop.ram_array[dut.head_q+track_ahead_q[3:0]] == track_data_q);
      assert (!expect_q || dut.data_read_q);
    end
  end
`endif

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (expect_q && ref_level >= 5'd8);
      cover (ref_drop && ref_accept != 6'd0 && ref_overflow);
      cover (ref_serve_any && (ref_waiting & ref_offer) != 6'd0 && ref_accept[ref_serve]);
    end
  end
`endif

endmodule
