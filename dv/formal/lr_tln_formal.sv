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
    input wire [60:0] rp_data,
    input wire tl_ready,
    input wire track
);

  localparam integer PROF_LSB = 20;
  localparam integer PROF_W = 24;

  // Form the replay fields that lr_csr presents. The APB refuses a profile
  // whose bytes add up past 255, so the harness assumes none.
  function [71:0] replay_fields;
    input [319:0] pcfg;
    integer k;
    reg [7:0] lead;
    begin
      replay_fields = 72'd0;
      for (k = 0; k < 4; k = k + 1) begin
        lead = pcfg[PROF_LSB+k*PROF_W+8+:8] + pcfg[PROF_LSB+k*PROF_W+16+:8];
        replay_fields[k*16+:8] = lead;
        replay_fields[k*16+8+:8] = lead + pcfg[PROF_LSB+k*PROF_W+:8];
      end
      replay_fields[64+:8] = pcfg[184+:8];
    end
  endfunction

  function profile_ok;
    input [319:0] pcfg;
    integer k;
    begin
      profile_ok = 1'b1;
      for (k = 0; k < 4; k = k + 1) begin
        if ({2'd0, pcfg[PROF_LSB+k*PROF_W+:8]} + {2'd0, pcfg[PROF_LSB+k*PROF_W+8+:8]} +
            {2'd0, pcfg[PROF_LSB+k*PROF_W+16+:8]} > 10'd255) begin
          profile_ok = 1'b0;
        end
      end
    end
  endfunction

  always @(*) begin
    assume (profile_ok(pcfg_bank0) && profile_ok(pcfg_bank1));
  end

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire rp_ready;
  wire tl_valid;
  wire [30:0] tl_data;

  lr_tln #(
      .NPORT (1),
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .co(co),
      .csr_bank(csr_bank),
      .csr_rp_cfg({replay_fields(pcfg_bank1), replay_fields(pcfg_bank0)}),
      .tln_rp_valid(rp_valid),
      .tln_rp_ready(rp_ready),
      .map_rp_data(rp_data),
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
  wire rp_bank = rp_data[60];

  // The profiles of a bank stay fixed while a map built from it is replayed,
  // which the harness takes as fixed configuration.
  reg [319:0] pcfg0_q = 320'd0;
  reg [319:0] pcfg1_q = 320'd0;
  always @(posedge clk) begin
    pcfg0_q <= pcfg_bank0;
    pcfg1_q <= pcfg_bank1;
  end
  always @(*) begin
    if (rst_n) begin
      assume (pcfg_bank0 == pcfg0_q && pcfg_bank1 == pcfg1_q);
    end
  end
  wire [319:0] pcfg = rp_bank ? pcfg_bank1 : pcfg_bank0;
  wire [4*PROF_W-1:0] ref_profiles = pcfg[PROF_LSB+:4*PROF_W];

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

  // The live bank and the cut-off play no part in the timeline.
  wire unused_inputs = ^{co, csr_bank, ref_open};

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
  reg track_bank_q = 1'b0;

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
      track_bank_q <= rp_bank;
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
  // Strengthen the induction: the reference state matches the unit once the
  // record in the input register is taken, the bursts in flight are
  // counted, and the tracked burst sits in its stage.
  wire in_valid = dut.tln_in_valid_q[0];
  wire [48:0] in_rec = dut.tln_in_q[0];
  wire [15:0] in_start = in_rec[15:0];
  wire [15:0] in_size = in_rec[31:16];
  wire [7:0] in_onu = in_rec[39:32];
  wire [1:0] in_prof = in_rec[41:40];
  wire [3:0] in_ftag = in_rec[45:42];
  wire in_window = in_rec[46];
  wire in_last = in_rec[47];
  wire in_nonzero = in_size != 16'd0;
  wire in_new = in_valid && in_nonzero && (!dut.tln_prev_valid_q[0] || in_window ||
      dut.tln_prev_window_q[0] || in_onu != dut.tln_prev_onu_q[0] ||
      in_start != dut.tln_prev_end_q[0]);
  wire exp_prev_valid = !in_valid ? dut.tln_prev_valid_q[0] :
      (in_nonzero ? !in_last : (in_last ? 1'b0 : dut.tln_prev_valid_q[0]));
  wire exp_prev_window = (in_valid && in_nonzero) ? in_window : dut.tln_prev_window_q[0];
  wire [7:0] exp_prev_onu = (in_valid && in_nonzero) ? in_onu : dut.tln_prev_onu_q[0];
  wire [15:0] exp_prev_end = (in_valid && in_nonzero) ? in_start + in_size : dut.tln_prev_end_q[0];

  wire out_valid = dut.tln_out_valid_q[0];
  wire s1_valid = dut.tln_s1_valid_q;
  wire [2:0] fifo_count = dut.tln_count_q[0];
  wire [3:0] in_flight = {3'd0, out_valid} + {1'd0, fifo_count} + {3'd0, s1_valid} + {3'd0, in_new};
  wire [45:0] track_entry = {track_event_q[29:16], track_enable_q, track_event_q[15:0]};
  wire [3:0] past_head = track_ahead_q - {3'd0, out_valid};
  wire [1:0] track_addr = dut.tln_rd_ptr_q[0] + past_head[1:0];
  wire in_out = track_ahead_q < {3'd0, out_valid};
  wire in_ram = !in_out && (past_head < {1'd0, fifo_count});
  wire in_s1 = !in_out && !in_ram && (past_head == {1'd0, fifo_count}) && s1_valid;
  wire in_in = !in_out && !in_ram && !in_s1;

  // stamps of the tracked burst from the fixed profiles of its bank
  wire [319:0] track_pcfg = track_bank_q ? pcfg_bank1 : pcfg_bank0;
  wire [PROF_W-1:0] track_profile = track_pcfg[PROF_LSB+track_event_q[25:24]*PROF_W+:PROF_W];
  wire [15:0] track_lead = {8'd0, track_profile[15:8]} + {8'd0, track_profile[23:16]};
  wire [15:0] track_enable = track_window_q ? track_start_q : track_start_q - track_lead;
  wire [15:0] track_reset = track_window_q ? track_start_q :
      track_start_q - track_lead - {8'd0, track_profile[7:0]};

  always @(*) begin
    if (rst_n) begin
      assert (dut.tln_phase_q[0] == ref_phase);
      assert (dut.tln_s1_port_q == 1'b0);
      assert (out_valid || !dut.tln_phase_q[0]);
      assert (exp_prev_valid == ref_prev_valid);
      assert (!ref_prev_valid || (exp_prev_window == ref_prev_window &&
                                  exp_prev_onu == ref_prev_onu && exp_prev_end == ref_prev_end));
      assert (fifo_count <= 3'd4);
      assert (dut.tln_wr_ptr_q[0] - dut.tln_rd_ptr_q[0] == fifo_count[1:0]);
      assert (in_flight == ref_pending);
      assert (!tracking_q || track_ahead_q < ref_pending);
      assert (!tracking_q || !in_out || dut.g_fifo[0].u_fifo.ram_rdata == track_entry);
      assert (!tracking_q || !in_ram || dut.g_fifo[0].u_fifo.g_flop.ram_array[track_addr] == track_entry);
      assert (!tracking_q || (track_event_q[15:0] == track_reset && track_enable_q == track_enable));
      assert (!tracking_q || !in_s1 || dut.s1_entry == track_entry);
      assert (!tracking_q || !in_in || (in_new && in_ftag == track_event_q[29:26] &&
                                        in_prof == track_event_q[25:24] &&
                                        in_onu == track_event_q[23:16] &&
                                        in_start == track_start_q &&
                                        in_window == track_window_q &&
                                        in_rec[48] == track_bank_q));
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
