// Timeline proof harness
module lr_tln_formal #(
    parameter integer NBURST = 2,
    parameter integer BOUND  = 8
) (
    input wire clk,
    input wire co,
    input wire csr_bank,
    input wire [319:0] pcfg_bank0,
    input wire [319:0] pcfg_bank1,
    input wire rp_valid,
    input wire [59:0] rp_data,
    input wire tl_ready,
    input wire track
);

  localparam integer PROF_LSB = 20;
  localparam integer PROF_W = 24;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire rp_ready;
  wire tl_valid;
  wire [30:0] tl_data;

  lr_tln_port #(
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .co(co),
      .csr_bank(csr_bank),
      .pcfg_bank0(pcfg_bank0),
      .pcfg_bank1(pcfg_bank1),
      .rp_valid(rp_valid),
      .rp_ready(rp_ready),
      .rp_data(rp_data),
      .tl_valid(tl_valid),
      .tl_ready(tl_ready),
      .tl_data(tl_data)
  );

  // replay fields
  wire rp_xfer = rp_valid && rp_ready;
  wire [15:0] rp_start = rp_data[25:10];
  wire [15:0] rp_size = rp_data[41:26];
  wire [1:0] rp_prof = rp_data[43:42];
  wire [7:0] rp_onu = rp_data[53:46];
  wire rp_window = rp_data[54];
  wire [3:0] rp_ftag = rp_data[58:55];
  wire rp_last = rp_data[59];

  // reference profiles, copied at the cut-off
  reg [4*PROF_W-1:0] ref_profiles = {4 * PROF_W{1'b0}};
  wire [319:0] pcfg = csr_bank ? pcfg_bank1 : pcfg_bank0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_profiles <= {4 * PROF_W{1'b0}};
    end else if (co) begin
      ref_profiles <= pcfg[PROF_LSB+:4*PROF_W];
    end
  end

  // reference burst cut of the replay
  reg ref_open = 1'b0;
  reg ref_prev_valid = 1'b0;
  reg ref_prev_window = 1'b0;
  reg [7:0] ref_prev_onu = 8'd0;
  reg [15:0] ref_prev_end = 16'd0;
  wire rp_nonzero = rp_size != 16'd0;
  wire ref_new = rp_nonzero && (!ref_prev_valid || rp_window || ref_prev_window ||
      rp_onu != ref_prev_onu || rp_start != ref_prev_end);

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_open <= 1'b0;
      ref_prev_valid <= 1'b0;
      ref_prev_window <= 1'b0;
    end else if (rp_xfer) begin
      ref_open <= !rp_last;
      if (rp_nonzero) begin
        ref_prev_valid <= !rp_last;
        ref_prev_window <= rp_window;
        ref_prev_onu <= rp_onu;
        ref_prev_end <= rp_start + rp_size;
      end else if (rp_last) begin
        ref_prev_valid <= 1'b0;
      end
    end
  end

  // Take the cut-off between replays, as the receiver wrapper rules give it.
  always @(*) begin
    if (rst_n) begin
      assume (!co || (!ref_open && !rp_valid));
    end
  end

  // reference stamps of a starting burst
  wire [PROF_W-1:0] profile = ref_profiles[rp_prof*PROF_W+:PROF_W];
  wire [15:0] guard = {8'd0, profile[7:0]};
  wire [15:0] lead = {8'd0, profile[15:8]} + {8'd0, profile[23:16]};
  wire [15:0] ref_enable = rp_window ? rp_start : rp_start - lead;
  wire [15:0] ref_reset = rp_window ? rp_start : rp_start - lead - guard;

  // reference event count and type
  reg [3:0] ref_pending = 4'd0;
  reg ref_phase = 1'b0;
  wire tl_xfer = tl_valid && tl_ready;
  wire burst_done = tl_xfer && ref_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_pending <= 4'd0;
      ref_phase   <= 1'b0;
    end else begin
      ref_pending <= ref_pending + {3'd0, rp_xfer && ref_new} - {3'd0, burst_done};
      if (tl_xfer) begin
        ref_phase <= !ref_phase;
      end
    end
  end

  // follow one burst chosen at will from the replay to its enable event
  reg tracking_q = 1'b0;
  reg [3:0] track_ahead_q = 4'd0;
  reg [29:0] track_event_q = 30'd0;
  reg [15:0] track_enable_q = 16'd0;
  reg [15:0] track_start_q = 16'd0;
  reg track_window_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (burst_done) begin
        if (track_ahead_q == 4'd0) begin
          tracking_q <= 1'b0;
        end else begin
          track_ahead_q <= track_ahead_q - 4'd1;
        end
      end
    end else if (track && rp_xfer && ref_new) begin
      tracking_q <= 1'b1;
      track_ahead_q <= ref_pending - {3'd0, burst_done};
      track_event_q <= {rp_ftag, rp_prof, rp_onu, ref_reset};
      track_enable_q <= ref_enable;
      track_start_q <= rp_start;
      track_window_q <= rp_window;
    end
  end

  // count cycles with a burst owed and no event offered
  reg [4:0] idle_q = 5'd0;

  always @(posedge clk) begin
    if (!rst_n || ref_pending == 4'd0 || tl_valid) begin
      idle_q <= 5'd0;
    end else begin
      idle_q <= idle_q + 5'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // every burst leaves in replay order as a reset and an enable event
      assert (!tracking_q || track_ahead_q != 4'd0 || !tl_valid ||
              tl_data == {track_event_q[29:16], ref_phase ? track_enable_q : track_event_q[15:0],
                          ref_phase});

      // no event without a burst, none held back past the bound
      assert (!tl_valid || ref_pending != 4'd0);
      assert (idle_q < BOUND);
    end
  end

`ifndef NO_INVARIANTS
  // Strengthen the induction: the reference state matches the unit, the
  // bursts in flight are counted, and the tracked burst sits in its stage.
  wire fifo_head = dut.u_fifo.head_valid_q;
  wire fifo_read = dut.u_fifo.rd_pending_q;
  wire [2:0] fifo_count = dut.u_fifo.ram_count_q;
  wire [3:0] in_flight = {3'd0, fifo_head} + {3'd0, fifo_read} + {1'd0, fifo_count} +
      {3'd0, dut.valid_s2} + {3'd0, dut.valid_s1};
  wire [45:0] track_entry = {track_event_q[29:16], track_enable_q, track_event_q[15:0]};
  wire [3:0] past_head = track_ahead_q - {3'd0, fifo_head} - {3'd0, fifo_read};
  wire [1:0] track_addr = dut.u_fifo.rd_ptr_q + past_head[1:0];
  wire in_head = track_ahead_q < {3'd0, fifo_head};
  wire in_read = !in_head && (track_ahead_q < {3'd0, fifo_head} + {3'd0, fifo_read});
  wire in_ram = !in_head && !in_read && (past_head < {1'd0, fifo_count});
  wire in_s2 = !in_head && !in_read && !in_ram && (past_head == {1'd0, fifo_count}) && dut.valid_s2;
  wire in_s1 = !in_head && !in_read && !in_ram && !in_s2;

  always @(*) begin
    if (rst_n) begin
      assert (dut.profiles_q == ref_profiles);
      assert (dut.phase_q == ref_phase);
      assert (dut.prev_valid_q == ref_prev_valid);
      assert (!ref_prev_valid || (dut.prev_window_q == ref_prev_window &&
                                  dut.prev_onu_q == ref_prev_onu && dut.prev_end_q == ref_prev_end));
      assert (fifo_count <= 3'd4);
      assert (!fifo_read || !fifo_head);
      assert (dut.u_fifo.wr_ptr_q - dut.u_fifo.rd_ptr_q == fifo_count[1:0]);
      assert (in_flight == ref_pending);
      assert (!tracking_q || track_ahead_q < ref_pending);
      assert (!tracking_q || !in_head || dut.u_fifo.head_data_q == track_entry);
      assert (!tracking_q || !in_read || dut.u_fifo.u_ram.ram_rdata == track_entry);
      assert (!tracking_q || !in_ram || dut.u_fifo.u_ram.g_flop.ram_array[track_addr] == track_entry);
      assert (!tracking_q || !in_s2 || dut.push_data == track_entry);
      assert (!tracking_q || !in_s1 || (dut.valid_s1 && dut.ftag_s1 == track_event_q[29:26] &&
                                        dut.prof_s1 == track_event_q[25:24] &&
                                        dut.onu_s1 == track_event_q[23:16] &&
                                        dut.start_s1 == track_start_q &&
                                        dut.window_s1 == track_window_q));
    end
  end
`endif

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (tracking_q && track_ahead_q == 4'd4 && burst_done);
      cover (rp_valid && !rp_ready && tl_xfer);
    end
  end
`endif

endmodule
