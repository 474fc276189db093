// Monitoring, timeline, event and traffic-monitor tests

localparam [15:0] EVENTS_ALL = 16'h07FF;
localparam integer EVQ_LEVEL_W = 5;
localparam integer EVQ_OVERFLOW = 8;
localparam integer EVQ_IRQ = 10;

// event readers of the ports
reg evq_reader_on[0:NPORT-1];
reg evq_overflow_ok[0:NPORT-1];
integer evq_reader_period = 400;
integer evq_overflows[0:NPORT-1];

// wrapper figures per port, copied by the compare process
integer rx_compared[0:NPORT-1];
integer rx_stalled[0:NPORT-1];
integer rx_backlog[0:NPORT-1];

// upstream framer figures per port, copied by the same process
integer up_lost[0:NPORT-1];
integer up_ordered[0:NPORT-1];
integer up_order_errors[0:NPORT-1];
integer up_injected[0:NPORT-1];
integer up_late[0:NPORT-1];

// receiver wrappers, compared with the timeline the model predicts
generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_rx
    lr_rx_wrapper_bfm #(
        .PORT(gi)
    ) u_rx (
        .clk(clk),
        .rst_n(rst_n),
        .cutoff(cutoff[gi]),
        .timeline_valid(timeline_valid[gi]),
        .timeline_ready(timeline_ready[gi]),
        .timeline_data(timeline_data[gi*LR_TL_W+:LR_TL_W])
    );

    reg cutoff_edge;
    reg start_edge;
    initial begin
      cutoff_edge = 1'b0;
      start_edge = 1'b0;
      rx_backlog[gi] = 0;
    end
    always @(posedge clk) begin
      cutoff_edge <= rst_n && cutoff[gi];
      start_edge <= rst_n && frame_start[gi];
    end

    always @(negedge clk) begin : compare
      reg [LR_TL_W-1:0] expected;
      reg [LR_TL_W-1:0] got;
      integer due;
      bit valid;
      integer tag;
      integer word;
      integer onu;

      // every accepted event against the prediction, in order
      while (rst_n && u_rx.compared < u_rx.rx_count && u_rx.compared < u_model.tln_tail[gi]) begin
        expected = u_model.tln_event[gi*u_model.TLN_RING+u_rx.compared%u_model.TLN_RING];
        got = u_rx.rx_event[u_rx.compared%u_rx.RING];
        u_model.model_check(got == expected, $sformatf(
                            "port %0d timeline event %0d: got %s, model %s", gi, u_rx.compared, u_rx.text(got),
                            u_rx.text(expected)));
        u_rx.compared = u_rx.compared + 1;
      end

      // the maps used up to the current frame must be accepted by its cut-off
      if (cutoff_edge && rst_n) begin
        due = u_model.tln_due(gi, u_model.frame_num[gi]);
        u_model.model_check(u_rx.rx_count >= due, $sformatf(
                            "port %0d: %0d timeline events accepted by the cut-off of frame %0d, %0d due", gi,
                            u_rx.rx_count, u_model.frame_num[gi], due));
      end

      // a replay ends before the next frame starts, so nothing unpredicted may have come
      if (start_edge && rst_n)
        u_model.model_check(u_rx.rx_count <= u_model.tln_tail[gi], $sformatf(
                            "port %0d: %0d timeline events accepted, the model predicts %0d", gi,
                            u_rx.rx_count, u_model.tln_tail[gi]));

      if (u_rx.hold_errors != 0) begin
        u_model.model_check(1'b0, $sformatf("port %0d: a timeline event on offer was withdrawn or changed", gi));
        u_rx.hold_errors = 0;
      end
      rx_compared[gi] = u_rx.compared;
      up_lost[gi] = g_port[gi].u_up.bursts_lost;
      up_ordered[gi] = g_port[gi].u_up.order_checked;
      up_order_errors[gi] = g_port[gi].u_up.order_errors;
      up_injected[gi] = g_port[gi].u_up.records_injected;
      up_late[gi] = g_port[gi].u_up.records_late;
      rx_stalled[gi] = u_rx.stalled_cycles;
      if (u_model.tln_tail[gi] - u_rx.rx_count > rx_backlog[gi]) rx_backlog[gi] = u_model.tln_tail[gi] - u_rx.rx_count;

      // rogue energy seen by the wrapper becomes a burst record
      u_rx.take_rogue(valid, tag, word, onu);
      while (valid) begin
        g_port[gi].u_up.push_burst_record(onu, word, LR_VERDICT_ROGUE, tag, 0);
        u_rx.take_rogue(valid, tag, word, onu);
      end
    end
  end
endgenerate

// print the monitoring figures of a port
task automatic mon_summary(input integer p);
  integer k;
  integer read;
  integer masked;
  begin
    read = 0;
    masked = 0;
    for (k = 0; k < 16; k = k + 1) begin
      read = read + u_model.evq_read[p*16+k];
      masked = masked + u_model.evq_masked[p*16+k];
    end
    $display("port %0d: %0d bursts expected, %0d received, %0d missing by record, %0d skipped, %0d at frame close, %0d rogue, %0d protocol, %0d alarms",
             p, u_model.mon_expected[p], u_model.mon_received[p], u_model.mon_missing_record[p],
             u_model.mon_missing_skipped[p], u_model.mon_missing_close[p], u_model.mon_rogue[p],
             u_model.mon_protocol[p], u_model.mon_alarms[p]);
    $display("port %0d: %0d timeline events compared (%0d bursts, %0d windows), %0d counter reads", p,
             rx_compared[p], u_model.tln_bursts[p], u_model.tln_windows[p], u_model.mon_counter_reads[p]);
    $display("port %0d: %0d events read and compared, %0d of disabled codes not queued", p, read, masked);
  end
endtask

// Every test reads the events that the model predicts, so each missing verdict, each protocol
// event and each alarm is compared. QW_REJECT, QW_DONE and PLOAM_DONE stay disabled because the
// model does not predict them, and INGEST_FULL because the cycle in which the ingest FIFO fills
// is not fixed at the pins. A test that needs them enables them itself.
localparam [15:0] EVENTS_PREDICTED = (16'd1 << LR_EV_COMMIT_DONE) | (16'd1 << LR_EV_COMMIT_REJECT) |
    (16'd1 << LR_EV_FALLBACK) | (16'd1 << LR_EV_MISSING) | (16'd1 << LR_EV_ROGUE) |
    (16'd1 << LR_EV_PROTOCOL) | (16'd1 << LR_EV_ALARM);
localparam integer MONITOR_THRESHOLD = 3;
reg monitor_checks = 1'b1;

// turn on events, the alarm and the event reader of a port whose registers a test sets
function automatic void monitor_port(input integer p);
  begin
    if (monitor_checks) begin
      queue_access(1'b1, port_reg(p, LR_P_ALARM), MONITOR_THRESHOLD);
      queue_access(1'b1, port_reg(p, LR_P_EVENT_EN), EVENTS_PREDICTED);
      evq_reader_on[p] = 1'b1;
    end
  end
endfunction

// settle the events of a port that a test monitored
task automatic monitor_settle(input integer p);
  begin
    if (p < nports && evq_reader_on[p] && u_strobe.running[p]) events_settle(p);
  end
endtask

// At the end of every test: the queued events of every monitored port are read and compared,
// and the verdicts the model gave agree with the bursts the upstream framer lost or invented.
task automatic monitor_finish;
  integer p;
  integer missing;
  begin
    if (monitor_checks && rst_n && !watchdog_expired) begin
      $display("cycle %0d: reading the remaining events of every monitored port", tb_cycle);
      fork
        monitor_settle(0);
        monitor_settle(1);
        monitor_settle(2);
        monitor_settle(3);
      join
      for (p = 0; p < nports; p = p + 1) begin
        missing = u_model.mon_missing_record[p] + u_model.mon_missing_skipped[p] + u_model.mon_missing_close[p];
        mon_summary(p);
        $display("port %0d: upstream framer lost %0d bursts, sent %0d burst records in reception order (%0d late), %0d queued by the test, %0d fallback maps not played",
                 p, up_lost[p], up_ordered[p], up_late[p],
                 up_injected[p], framer_unplayed[p]);
        tb_check(up_order_errors[p] == 0,
                 $sformatf("port %0d: %0d burst records sent out of reception order", p, up_order_errors[p]));
        if (up_lost[p] == 0 && up_injected[p] == 0 &&
            up_late[p] == 0 && framer_unplayed[p] == 0)
          tb_check(missing == 0 && u_model.mon_protocol[p] == 0 && u_model.mon_received[p] + 3 * NBURST >= u_model.mon_expected[p],
                   $sformatf("port %0d: no burst lost, but the model gave %0d missing verdicts and %0d protocol events for %0d expected and %0d received bursts",
                             p, missing, u_model.mon_protocol[p], u_model.mon_expected[p], u_model.mon_received[p]));
      end
    end
  end
endtask

// alarm threshold and event enables of a port, shadowed until the next commit
function automatic void set_monitoring(input integer p, input integer threshold, input [15:0] enables);
  begin
    queue_access(1'b1, port_reg(p, LR_P_ALARM), threshold);
    queue_access(1'b1, port_reg(p, LR_P_EVENT_EN), enables);
  end
endfunction

// wait until a given number of cycles after the latest frame start of a port
task automatic wait_in_frame(input integer p, input integer offset);
  begin
    while (u_strobe.cycle - u_strobe.last_fs[p] != offset) @(negedge clk);
  end
endtask

// configure one port with monitoring on, a table and traffic, and commit it
task automatic mon_setup(input integer p, input integer threshold, input bit small_table);
  integer i;
  begin
    set_port(p, 38000, 1, 64, 3);
    set_monitoring(p, threshold, EVENTS_ALL);
    if (small_table) begin
      load_small_table(p, 0);
      enable_onus(p, 8);
      for (i = 0; i < 18; i = i + 1) begin
        traffic_mode[p*NALLOC+i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_ON_OFF;
        traffic_rate[p*NALLOC+i] = 300;
      end
    end else begin

      // one ONU with a fixed and a best-effort allocation, so each frame has one burst
      write_entry(p, 0, ctrl_word(0, 0, 0, 0, 0, 0, 0), 100, 0, 100);
      write_entry(p, 1, ctrl_word(3, 0, 0, 0, 0, 4, 4), 0, 0, 2000);
      enable_onus(p, 1);
      traffic_mode[p*NALLOC+1] = MODE_ON_OFF;
      traffic_rate[p*NALLOC+1] = 300;
    end
    traffic_epoch = traffic_epoch + 1;
    evq_reader_on[p] = 1'b1;
    commit(p);
  end
endtask

// lost bursts followed by the next frame's burst of the same ONU and start word
task automatic test_mon_frame_tag_match;
  integer f;
  begin
    if (frames == 0) frames = 10;
    bring_up(1'b0, 3);
    mon_setup(0, 2, 1'b0);
    u_model.clear_statistics;
    run_frames(0, 2);

    // single misses between received bursts, then two in a row for the alarm
    f = g_port[0].u_up.frame_number + 2;
    g_port[0].u_up.lose_onu(0, f, 1);
    g_port[0].u_up.lose_onu(0, f + 2, 1);
    g_port[0].u_up.lose_onu(0, f + 5, 2);
    $display("cycle %0d: ONU 0 loses its burst in frames %0d, %0d, %0d and %0d", tb_cycle, f, f + 2, f + 5, f + 6);
    run_frames(0, 10);
    events_settle(0);
    tb_check(u_model.mon_missing_skipped[0] >= 3,
             $sformatf("%0d misses found by a record of a newer frame, at least 3 expected",
                       u_model.mon_missing_skipped[0]));
    tb_check(u_model.mon_alarms[0] == 1, $sformatf("%0d alarms predicted, 1 expected", u_model.mon_alarms[0]));

    // several ONUs, one of them losing a burst in the middle of the frame
    mon_setup(0, 2, 1'b1);
    run_frames(0, 2);
    f = g_port[0].u_up.frame_number + 2;
    g_port[0].u_up.lose_onu(1, f, 1);
    g_port[0].u_up.lose_onu(4, f + 1, 1);
    run_frames(0, frames);
    events_settle(0);
    check_port(0, frames + 10, 0);
    mon_summary(0);
  end
endtask

// burst records of one frame sent out of reception order, which costs a missing verdict and a protocol event
task automatic test_mon_out_of_order;
  integer f;
  integer k;
  begin
    if (frames == 0) frames = 6;
    bring_up(1'b0, 3);
    mon_setup(0, 2, 1'b1);
    u_model.clear_statistics;
    run_frames(0, 2);

    // the first two records of a frame swapped, twice, then normal frames
    for (k = 0; k < 2; k = k + 1) begin
      f = g_port[0].u_up.frame_number + 2;
      g_port[0].u_up.swap_frame = f;
      $display("cycle %0d: the first two burst records of frame %0d are sent in reverse order", tb_cycle, f);
      run_frames(0, 3);
    end
    run_frames(0, frames - 6);
    events_settle(0);
    tb_check(g_port[0].u_up.records_swapped == 2, $sformatf("%0d frames with swapped records, 2 expected",
                                                           g_port[0].u_up.records_swapped));
    tb_check(u_model.mon_missing_skipped[0] == 2 && u_model.mon_protocol[0] == 2 &&
             u_model.mon_missing_close[0] == 0 && u_model.mon_missing_record[0] == 0,
             $sformatf("model: %0d skipped, %0d protocol, %0d at close, %0d by record; 2, 2, 0 and 0 expected",
                       u_model.mon_missing_skipped[0], u_model.mon_protocol[0], u_model.mon_missing_close[0],
                       u_model.mon_missing_record[0]));
    check_port(0, frames, 0);
    mon_summary(0);
  end
endtask

// runs of misses below, at and past the alarm threshold, silent and reported
task automatic test_mon_miss_alarm;
  integer f;
  begin
    if (frames == 0) frames = 16;
    bring_up(1'b0, 3);
    mon_setup(0, 3, 1'b1);
    u_model.clear_statistics;
    run_frames(0, 2);
    f = g_port[0].u_up.frame_number + 2;

    // ONU 1: two misses, one received, five misses, two received, three misses
    g_port[0].u_up.lose_onu(1, f, 2);
    g_port[0].u_up.lose_onu(1, f + 3, 5);
    g_port[0].u_up.lose_onu(1, f + 10, 3);

    // ONU 2 and ONU 4 lose every burst for a while, ONU 4 has two bursts per frame
    g_port[0].u_up.lose_onu(2, f + 1, 4);
    g_port[0].u_up.lose_onu(4, f + 2, 2);
    $display("cycle %0d: runs of lost bursts from frame %0d, alarm threshold 3", tb_cycle, f);
    run_frames(0, 14);
    events_settle(0);

    // the same runs again, reported by the framer with the missing verdict
    g_port[0].u_up.missing_report_permille = 1000;
    f = g_port[0].u_up.frame_number + 2;
    g_port[0].u_up.lose_onu(1, f, 4);
    g_port[0].u_up.lose_onu(3, f + 1, 2);
    g_port[0].u_up.missing_permille = 30;
    run_frames(0, frames - 8);
    g_port[0].u_up.missing_permille = 0;
    run_frames(0, 3);
    g_port[0].u_up.missing_report_permille = 0;
    events_settle(0);
    tb_check(u_model.mon_alarms[0] >= 4, $sformatf("%0d alarms predicted, at least 4 expected", u_model.mon_alarms[0]));
    tb_check(u_model.mon_missing_record[0] > 0, "no missing verdict came from a record");
    check_port(0, frames + 12, 0);
    mon_summary(0);
  end
endtask

// rogue records alone and in bursts, and records that match nothing
task automatic test_mon_rogue;
  integer f;
  integer tag;
  integer k;
  begin
    if (frames == 0) frames = 4;
    bring_up(1'b0, 3);
    mon_setup(0, 4, 1'b1);
    u_model.clear_statistics;
    run_frames(0, 2);

    // one rogue record in the middle of a frame
    wait_in_frame(0, frame_cycles * 2 / 5);
    tag = g_port[0].u_up.frame_number % 16;
    g_port[0].u_up.push_burst_record(7, 30001, LR_VERDICT_ROGUE, tag, 0);
    $display("cycle %0d: one rogue record", tb_cycle);
    run_frames(0, 1);

    // rogue energy around most bursts, several records each
    g_rx[0].u_rx.rogue_permille = 400;
    g_rx[0].u_rx.rogue_per_burst = 2;
    run_frames(0, frames);
    g_rx[0].u_rx.rogue_permille = 0;
    $display("cycle %0d: rogue records in bursts done", tb_cycle);

    // a record before every expected burst, a record of a closed frame, and a repeated record
    wait_in_frame(0, frame_cycles * 2 / 5);
    tag = g_port[0].u_up.frame_number % 16;
    g_port[0].u_up.push_burst_record(7, 0, LR_VERDICT_RECEIVED, tag, 0);
    g_port[0].u_up.push_burst_record(7, 0, LR_VERDICT_MISSING, (tag + 13) % 16, 0);
    run_frames(0, 1);
    wait_in_frame(0, co_offset + frame_cycles / 50);
    for (k = 0; k < 2; k = k + 1)
      g_port[0].u_up.push_burst_record(u_model.mon_last_onu[0], u_model.mon_last_start[0], LR_VERDICT_RECEIVED,
                                       u_model.mon_last_frame[0] % 16, 0);
    $display("cycle %0d: record of ONU %0d at word %0d of frame %0d repeated twice", tb_cycle, u_model.mon_last_onu[0],
             u_model.mon_last_start[0], u_model.mon_last_frame[0]);
    run_frames(0, 2);

    // every ONU off, so the queue empties, then one more record
    enable_onus(0, 0);
    run_frames(0, 4);
    wait_in_frame(0, frame_cycles * 2 / 5);
    tb_check(u_model.mon_head[0] == u_model.mon_tail[0], "the expected-burst queue is not empty with every ONU off");
    tag = g_port[0].u_up.frame_number % 16;
    g_port[0].u_up.push_burst_record(3, 500, LR_VERDICT_RECEIVED, tag, 0);
    run_frames(0, 1);
    enable_onus(0, 8);
    run_frames(0, 2);
    events_settle(0);
    tb_check(u_model.mon_rogue[0] > 10, $sformatf("only %0d rogue records sent", u_model.mon_rogue[0]));
    tb_check(u_model.mon_protocol[0] >= 4, $sformatf("only %0d protocol events predicted", u_model.mon_protocol[0]));
    check_port(0, frames + 10, 0);
    mon_summary(0);
  end
endtask

// burst records of frame f arriving just before FS(f+2), with the frame-start barrier held by the job backlog
task automatic test_mon_late_records;
  integer p;
  integer delay;
  begin
    if (frames == 0) frames = 6;
    bring_up(1'b1, 0);
    for (p = 0; p < nports; p = p + 1) mon_setup(p, 2, 1'b1);
    u_model.clear_statistics;

    // Records of the bursts in the first eighth of frame f come in the last quarter of frame f+1, just
    // before FS(f+2). Those of the anchors in the second half come after it, so they meet a closed frame.
    delay = 2 * frame_cycles - frame_cycles / 4;
    g_port[NPORT-1].u_up.report_delay = delay;
    $display("cycle %0d: records of port %0d delayed by %0d cycles", tb_cycle, NPORT - 1, delay);
    run_frames(0, frames);
    g_port[NPORT-1].u_up.report_delay = 2000;
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) events_settle(p);
    tb_check(u_model.mon_received[NPORT-1] > frames * 4 && u_model.mon_missing_close[NPORT-1] > 0 &&
             u_model.mon_protocol[NPORT-1] > 0,
             $sformatf("port %0d: %0d bursts received, %0d missing at the mark, %0d late records", NPORT - 1,
                       u_model.mon_received[NPORT-1], u_model.mon_missing_close[NPORT-1], u_model.mon_protocol[NPORT-1]));
    for (p = 0; p < nports; p = p + 1) begin
      check_port(p, frames, 0);
      mon_summary(p);
    end
  end
endtask

// read one counter, low word then high word, through the model's compare
task automatic read_counter(input integer p, input integer i, input integer which);
  reg [31:0] low;
  reg [31:0] high;
  begin
    reg_read(LR_WIN_COUNTERS + p * LR_WIN_PORT_STRIDE + i * LR_WIN_ENTRY_STRIDE + which * 8, low);
    reg_read(LR_WIN_COUNTERS + p * LR_WIN_PORT_STRIDE + i * LR_WIN_ENTRY_STRIDE + which * 8 + 4, high);
  end
endtask

// an access that must end with PSLVERR, made outside the checking bus queue
task automatic expect_slverr(input bit write, input [LR_PADDR_W-1:0] address);
  reg [31:0] value;
  bit error;
  begin
    wait_bus;
    u_apb.apb_transfer(write, address, 32'h1234_5678, value, error);
    tb_check(error && (write || value == 0), $sformatf("APB %s at %h: error %0d, data %h, PSLVERR and zero expected",
                                                      write ? "write" : "read", address, error, value));
  end
endtask

// granted and used counters read after many frames and while they change
task automatic test_mon_counters;
  integer i;
  integer round;
  integer reads;
  integer p;
  integer ports;
  begin
    if (frames == 0) frames = 12;
    ports = (NPORT > 1) ? 2 : 1;
    bring_up(1'b0, 3);
    for (p = 0; p < ports; p = p + 1) mon_setup(p, 0, 1'b1);
    for (p = 0; p < ports; p = p + 1)
      for (i = 0; i < 18; i = i + 1) traffic_mode[p*NALLOC+i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_SATURATED;
    traffic_epoch = traffic_epoch + 1;
    u_model.clear_statistics;

    // reads that meet replay updates and used words, right after each cut-off
    for (round = 0; round < frames; round = round + 1) begin
      while (!cutoff[0]) @(posedge clk);
      for (i = 0; i < 18; i = i + 1) begin
        read_counter(0, i, 0);
        read_counter(0, i, 1);
      end
      run_frames(0, 1);
    end

    // no more traffic, then every counter of both ports between the frame's records and its cut-off
    for (p = 0; p < ports; p = p + 1)
      for (i = 0; i < NALLOC; i = i + 1) traffic_mode[p*NALLOC+i] = MODE_IDLE;
    traffic_epoch = traffic_epoch + 1;
    run_frames(0, 2);
    wait_in_frame(0, frame_cycles * 3 / 5);
    u_model.mon_window = 2000;
    reads = u_model.mon_counter_reads[0];
    for (p = 0; p < ports; p = p + 1)
      for (i = 0; i < 24; i = i + 1) begin
        read_counter(p, i, 0);
        read_counter(p, i, 1);
      end
    u_model.mon_window = 60000;
    tb_check(u_model.mon_counter_reads[0] - reads == 96, "counter reads of port 0 not seen by the model");
    $display("port 0: allocation 2 granted %0d and used %0d words", u_model.mon_granted[2], u_model.mon_used[2]);
    tb_check(u_model.mon_used[2] > 0 && u_model.mon_granted[2] >= u_model.mon_used[2],
             "allocation 2 has no used words to compare");

    // writes, and indexes or ports the build does not have
    expect_slverr(1'b1, LR_WIN_COUNTERS + 16 * 3);
    expect_slverr(1'b1, LR_WIN_COUNTERS + 16 * 3 + 4);
    if (NALLOC < 1024) expect_slverr(1'b0, LR_WIN_COUNTERS + NALLOC * LR_WIN_ENTRY_STRIDE);
    if (NPORT < 4) expect_slverr(1'b0, LR_WIN_COUNTERS + 3 * LR_WIN_PORT_STRIDE);
    read_counter(0, 3, 0);
    for (p = 0; p < ports; p = p + 1) check_port(p, frames, 0);
    mon_summary(0);
  end
endtask

// a full map of NBURST bursts, with the wrapper stalling until shortly before the cut-off
task automatic test_mon_timeline_full;
  integer i;
  integer held;
  integer full_bursts;
  begin
    if (frames == 0) frames = 3;
    bring_up(1'b0, 3);
    set_port(0, 38000, 1, 64, 3);
    set_monitoring(0, 0, EVENTS_ALL);
    evq_reader_on[0] = 1'b1;

    // admission keeps four bursts for quiet windows, so a full map has NBURST - 4 regular bursts
    full_bursts = NBURST - 4;
    for (i = 0; i < full_bursts && i < NONU; i = i + 1)
      write_entry(0, i, ctrl_word(0, 0, i, i % 4, 0, 0, 0), 38000 / NBURST - 40, 0, 38000 / NBURST - 40);
    enable_onus(0, NONU);
    commit(0);
    u_model.clear_statistics;

    // random backpressure
    g_rx[0].u_rx.ready_percent = 15;
    run_frames(0, frames);

    // ready low from the cut-off until the guard time before the next one
    held = rx_stalled[0];
    for (i = 0; i <= frames; i = i + 1) begin
      while (!cutoff[0]) @(posedge clk);
      if (i > 0)
        $display("cycle %0d: timeline held for a frame, %0d cycles stalled, at most %0d predicted events not yet accepted",
                 tb_cycle, rx_stalled[0] - held, rx_backlog[0]);
      held = rx_stalled[0];
      if (i < frames) g_rx[0].u_rx.hold_until = g_rx[0].u_rx.cycle + frame_cycles;
      run_frames(0, 1);
    end
    g_rx[0].u_rx.ready_percent = 100;
    run_frames(0, 2);
    tb_check(u_model.tln_bursts[0] >= (2 * frames + 1) * full_bursts,
             $sformatf("%0d bursts predicted, full maps of %0d expected", u_model.tln_bursts[0], full_bursts));
    tb_check(rx_stalled[0] > frames * frame_cycles / 2, $sformatf("only %0d stalled cycles", rx_stalled[0]));
    events_settle(0);
    check_port(0, 2 * frames + 1, 0);
    mon_summary(0);
  end
endtask

// read the queued events of a port, each compared with the model by its APB hook
// The reader gives way while a test times the bus itself, which it shows by holding flip_follow_enable low,
// and while the model waits for the testbench to tell it whether a bank flipped, because the event of the
// flip is only predicted once that is known.
function automatic bit reader_waits(input integer p);
  reader_waits = !flip_follow_enable || u_model.flip_query[p];
endfunction

task automatic events_drain(input integer p, input bit yield, output integer count, output bit overflow);
  reg [31:0] status;
  reg [31:0] record;
  integer level;
  begin
    count = 0;
    reg_read(port_reg(p, LR_P_EVQ_STATUS), status);
    overflow = status[EVQ_OVERFLOW];
    while (status[EVQ_LEVEL_W-1:0] != 0 && count < 4096 && !(yield && reader_waits(p))) begin
      for (level = status[EVQ_LEVEL_W-1:0]; level > 0 && !(yield && reader_waits(p)); level = level - 1) begin
        reg_read(port_reg(p, LR_P_EVQ_DATA), record);
        count = count + 1;
      end
      if (!(yield && reader_waits(p))) begin
        reg_read(port_reg(p, LR_P_EVQ_STATUS), status);
        overflow = overflow | status[EVQ_OVERFLOW];
      end
    end
  end
endtask


// The queue holds 16 events, so a reader drains every port while a test runs.
initial begin : event_reader
  integer p;
  integer count;
  bit overflow;
  for (p = 0; p < nports; p = p + 1) begin
    evq_reader_on[p] = 1'b0;
    evq_overflow_ok[p] = 1'b0;
    evq_overflows[p] = 0;
  end
  forever begin
    repeat (evq_reader_period) @(posedge clk);
    for (p = 0; p < nports; p = p + 1) begin
      if (evq_reader_on[p] && rst_n && !reader_waits(p)) begin
        events_drain(p, 1'b1, count, overflow);
        if (overflow && !evq_overflow_ok[p]) begin
          evq_overflows[p] = evq_overflows[p] + 1;
          tb_error($sformatf("port %0d: event queue overflow while read every %0d cycles", p, evq_reader_period));
          reg_write(port_reg(p, LR_P_EVQ_CTRL), {30'd0, 1'b1, u_model.evq_irq_en[p]});
        end
      end
    end
  end
end

// in a quiet part of a frame, every predicted event must have been read and irq must be low
task automatic events_settle(input integer p);
  integer count;
  bit overflow;
  reg was_on;
  begin
    wait_frames(p, 1);
    wait_in_frame(p, frame_cycles * 3 / 5);
    was_on = evq_reader_on[p];
    evq_reader_on[p] = 1'b0;
    wait_bus;
    events_drain(p, 1'b0, count, overflow);
    $display("cycle %0d: port %0d: %0d events read, %0d still expected by the model", tb_cycle, p, count,
             u_model.evq_pending(p));
    tb_check(!overflow || evq_overflow_ok[p], $sformatf("port %0d: event queue overflow", p));
    tb_check(u_model.evq_pending(p) == 0, $sformatf("port %0d: %0d predicted events were not read", p,
                                                    u_model.evq_pending(p)));
    repeat (4) @(posedge clk);
    tb_check(!irq[p], $sformatf("port %0d: irq high with the event queue read empty", p));
    evq_reader_on[p] = was_on;
  end
endtask

// read a port's EVQ_STATUS through the checking bus queue
task automatic evq_status(input integer p, output [31:0] status);
  begin
    reg_read(port_reg(p, LR_P_EVQ_STATUS), status);
  end
endtask

// flood a port with allocation records while its frame-start barrier is held, until the ingest is full
// Flood the last port and report whether it refused records for 200 cycles in a row. The
// INGEST_FULL of the flood is predicted at the first refused cycle, because the block raises it
// then and the event reader may read it long before the 200 cycles have passed.
task automatic ingest_flood(input integer count, input integer frame, output bit full);
  integer k;
  integer low;
  integer p;
  bit predicted;
  begin
    p = NPORT - 1;
    for (k = 0; k < count; k = k + 1) g_port[NPORT-1].u_up.push_used_record(k % 16, 1, 0, 0);
    low = 0;
    full = 1'b0;
    predicted = 1'b0;
    for (k = 0; k < 4 * count && !full; k = k + 1) begin
      @(posedge clk);
      if (status_valid[p] && !status_ready[p]) low = low + 1;
      else low = 0;
      if (low == 1 && !predicted) begin
        u_model.evq_offer(p, LR_EV_INGEST_FULL, frame, 0, 0, 0);
        predicted = 1'b1;
      end
      if (low >= 200) full = 1'b1;
    end
  end
endtask

// every source of events, each compared with the model on the port it concerns
task automatic test_evq_sources;
  integer p;
  integer code;
  integer f;
  integer frame;
  bit full;
  bit error;
  reg [31:0] value;
  begin
    bring_up(1'b1, 0);
    for (p = 0; p < nports - 1; p = p + 1) mon_setup(p, 2, 1'b1);

    // the last port has an empty table, so the flood below is its only traffic
    p = nports - 1;
    set_port(p, 38000, 1, 64, 3);
    set_monitoring(p, 2, EVENTS_ALL);
    evq_reader_on[p] = 1'b1;
    commit(p);
    u_model.clear_statistics;
    run_frames(0, 2);

    // commit rejected for a fixed rate above the maximum
    write_entry(1, 5, ctrl_word(0, 0, 1, 1, 0, 0, 0), 300, 0, 200);
    commit(1);
    write_entry(1, 5, ctrl_word(0, 0, 1, 1, 0, 0, 0), 100, 0, 200);
    commit(1);

    // fallback map after an early cut-off
    wait_frames(0, 1);
    u_strobe.early_cutoff(0, 200);
    run_frames(0, 2);

    // a window request that fails the space check
    wait_in_frame(0, frame_cycles / 5);
    queue_access(1'b1, port_reg(0, LR_P_QW_START), 1000);
    queue_access(1'b1, port_reg(0, LR_P_QW_LENGTH), 2000);
    wait_bus;
    u_apb.apb_write(port_reg(0, LR_P_QW_PUSH), 32'd6, error);
    tb_check(!error, "QW_PUSH of a window ended with PSLVERR");
    wait_frames(0, 1);
    @(negedge clk);
    if (!error) u_model.evq_offer(0, LR_EV_QW_REJECT, u_model.frame_num[0] + 1, 6, 0, 0);

    // missing bursts and an alarm, rogue energy and a record that matches nothing
    f = g_port[1].u_up.frame_number + 2;
    g_port[1].u_up.lose_onu(1, f, 2);
    wait_in_frame(1, frame_cycles * 2 / 5);
    g_port[1].u_up.push_burst_record(6, 2000, LR_VERDICT_ROGUE, g_port[1].u_up.frame_number % 16, 0);
    g_port[1].u_up.push_burst_record(6, 0, LR_VERDICT_RECEIVED, g_port[1].u_up.frame_number % 16, 0);
    run_frames(1, 4);

    // A full ingest FIFO on the last port, whose job waits behind the others.
    // The job of the port whose FS barrier is ready first starts first, so a
    // frame in which the last port's job starts first is skipped.
    p = nports - 1;
    f = 0;
    code = p;
`ifdef LR_TB_GATE
    // Fail here in the gate-level build, because its netlist keeps no job signals to watch.
    tb_check(1'b0, "the job signals of lr_top are not in the gate-level netlist");
`else
    while (code == p && f < 10) begin
      while (!frame_start[p]) @(posedge clk);
      @(posedge clk);
      while (!u_dut.job_start) @(posedge clk);
      code = u_dut.job_port;
      f = f + 1;
    end
`endif
    tb_check(code != p, $sformatf("port %0d: its job started first in %0d frames", p, f));
    $display("cycle %0d: port %0d job starts first, after %0d frames", tb_cycle, code, f);
    repeat (95) @(posedge clk);
    frame = u_model.frame_num[p];
    ingest_flood(2200, frame, full);
    tb_check(full, $sformatf("port %0d: the ingest FIFO never refused records for 200 cycles", p));
    $display("cycle %0d: port %0d ingest full %0d in frame %0d", tb_cycle, p, full, frame);
    run_frames(p, 2);

    for (p = 0; p < nports; p = p + 1) events_settle(p);
    for (code = 0; code <= 10; code = code + 1) begin
      value = 0;
      for (p = 0; p < nports; p = p + 1) value = value + u_model.evq_read[p*16+code];
      $display("event code %0d: %0d read", code, value);
      if (code != LR_EV_QW_DONE && code != LR_EV_PLOAM_DONE)
        tb_check(value > 0, $sformatf("no event of code %0d was read", code));
    end
    for (p = 0; p < nports; p = p + 1) check_port(p, 6, -1);
  end
endtask

// overflow of a full queue, two sources raising at once, and the overflow flag clear
task automatic test_evq_overflow;
  integer f;
  integer k;
  integer count;
  bit overflow;
  reg [31:0] status;
  begin
    bring_up(1'b0, 3);
    mon_setup(0, 1, 1'b1);
    u_model.clear_statistics;
    run_frames(0, 2);

    // With threshold 1 every first miss raises MISSING and ALARM together on two sources.
    evq_reader_on[0] = 1'b0;
    evq_overflow_ok[0] = 1'b1;
    wait_bus;
    f = g_port[0].u_up.frame_number + 1;
    for (k = 0; k < 4; k = k + 1) g_port[0].u_up.lose_onu(k, f + k, 1);
    g_rx[0].u_rx.rogue_permille = 500;
    run_frames(0, 5);
    g_rx[0].u_rx.rogue_permille = 0;
    wait_frames(0, 1);
    wait_in_frame(0, frame_cycles * 3 / 5);
    evq_status(0, status);
    $display("cycle %0d: EVQ_STATUS %h after the storm, %0d events predicted", tb_cycle, status,
             u_model.evq_pending(0));
    tb_check(status[EVQ_LEVEL_W-1:0] == 16 && status[EVQ_OVERFLOW] && status[EVQ_IRQ],
             $sformatf("EVQ_STATUS %h, a full queue with overflow and IRQ expected", status));
    tb_check(u_model.evq_pending(0) > 16, "the storm did not predict more than 16 events");
    repeat (4) @(posedge clk);
    tb_check(irq[0], "irq low with a full queue");

    // the queue keeps the first events of each source
    for (k = 0; k < 16; k = k + 1) reg_read(port_reg(0, LR_P_EVQ_DATA), status);
    evq_status(0, status);
    tb_check(status[EVQ_LEVEL_W-1:0] == 0 && status[EVQ_OVERFLOW], $sformatf("EVQ_STATUS %h after 16 reads", status));
    expect_slverr(1'b0, port_reg(0, LR_P_EVQ_DATA));
    repeat (4) @(posedge clk);
    tb_check(irq[0], "irq low with the overflow flag set");
    reg_write(port_reg(0, LR_P_EVQ_CTRL), 32'h3);
    repeat (4) @(posedge clk);
    tb_check(!irq[0], "irq high after the overflow flag was cleared");
    evq_status(0, status);
    tb_check(status[EVQ_OVERFLOW] == 0, $sformatf("EVQ_STATUS %h after OVF_CLR", status));
    u_model.evq_resync(0);
    evq_overflow_ok[0] = 1'b0;

    // normal reading again
    evq_reader_on[0] = 1'b1;
    f = g_port[0].u_up.frame_number + 2;
    g_port[0].u_up.lose_onu(5, f, 1);
    run_frames(0, 3);
    events_settle(0);
    check_port(0, 10, 0);
    mon_summary(0);
  end
endtask

// interrupt enable, disabled codes and the unmapped offset
task automatic test_evq_irq;
  integer k;
  integer tag;
  integer masked;
  integer read;
  integer missing;
  reg [31:0] status;
  begin
    bring_up(1'b0, 3);
    mon_setup(0, 0, 1'b1);
    u_model.clear_statistics;
    run_frames(0, 1);
    events_settle(0);

    // queued events with IRQ_EN clear keep irq low
    evq_reader_on[0] = 1'b0;
    reg_write(port_reg(0, LR_P_EVQ_CTRL), 32'h0);
    tag = g_port[0].u_up.frame_number % 16;
    for (k = 0; k < 3; k = k + 1) g_port[0].u_up.push_burst_record(2, 100 * k, LR_VERDICT_ROGUE, tag, 0);
    wait_frames(0, 1);
    wait_in_frame(0, frame_cycles * 3 / 5);
    evq_status(0, status);
    tb_check(status[EVQ_LEVEL_W-1:0] == 3 && !status[EVQ_IRQ], $sformatf("EVQ_STATUS %h with IRQ_EN clear", status));
    tb_check(!irq[0], "irq high with IRQ_EN clear");
    reg_write(port_reg(0, LR_P_EVQ_CTRL), 32'h1);
    repeat (4) @(posedge clk);
    tb_check(irq[0], "irq low with IRQ_EN set and three events queued");
    events_settle(0);
    expect_slverr(1'b0, port_reg(0, LR_P_EVQ_DATA));
    expect_slverr(1'b0, port_reg(0, 8'h8C));

    // rogue disabled, missing enabled
    set_monitoring(0, 0, EVENTS_ALL & ~(16'd1 << LR_EV_ROGUE));
    commit(0);
    masked = u_model.evq_masked[LR_EV_ROGUE];
    read = u_model.evq_read[LR_EV_ROGUE];
    missing = u_model.evq_read[LR_EV_MISSING];
    evq_reader_on[0] = 1'b1;
    g_rx[0].u_rx.rogue_permille = 300;
    g_port[0].u_up.missing_permille = 100;
    run_frames(0, 3);
    g_rx[0].u_rx.rogue_permille = 0;
    g_port[0].u_up.missing_permille = 0;
    events_settle(0);
    tb_check(u_model.evq_masked[LR_EV_ROGUE] > masked && u_model.evq_read[LR_EV_ROGUE] == read,
             $sformatf("%0d rogue events masked, %0d read", u_model.evq_masked[LR_EV_ROGUE] - masked,
                       u_model.evq_read[LR_EV_ROGUE] - read));
    tb_check(u_model.evq_read[LR_EV_MISSING] > missing, "no missing event read");
    check_port(0, 5, 0);
    mon_summary(0);
  end
endtask

// words granted to one allocation in the newest map used on port 0
function automatic integer port0_words(input integer alloc);
  integer slot;
  integer k;
  integer words;
  reg [LR_GD_W-1:0] descriptor;
  begin
    words = 0;
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      if (descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] == alloc) words = words + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
    end
    port0_words = words;
  end
endfunction

// a traffic-monitored allocation 20 on ONU 1 beside a fixed allocation on ONU 0
task automatic tme_setup(input integer high, input integer probe_size, input integer probe_period);
  begin
    set_port(0, 38000, 1, 64, 3);
    set_monitoring(0, 0, EVENTS_ALL);
    queue_access(1'b1, port_reg(0, LR_P_TM_PROBE), (probe_period << 16) | probe_size);
    queue_access(1'b1, port_reg(0, LR_P_TM_HIGH), high);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 0, 0, 0), 100, 0, 100);
    write_entry(0, 20, ctrl_word(1, 1, 1, 1, 0, 0, 0), 0, 8000, 8000);
    enable_onus(0, 2);
    evq_reader_on[0] = 1'b1;
    commit(0);
  end
endtask

// run one frame and print the grant and estimate of allocation 20
task automatic tme_frame(output integer words);
  begin
    run_frames(0, 1);
    wait_in_frame(0, frame_cycles / 10);
    words = port0_words(20);
    $display("frame %0d: allocation 20 granted %0d words, model estimate %0d, queue %0d words", u_model.frame_num[0],
             words, u_model.tme_estimate[20], g_port[0].u_up.queue_words[20]);
  end
endtask

// traffic stepping up and down, the estimate following within the frames the specification states
// Every frame carries a probe of 50 words, so the block's estimate is the grant less 50.
task automatic test_tme_step;
  integer k;
  integer words;
  integer low;
  integer high_rate;
  integer bound;
  integer reached;
  integer start_estimate;
  real target;
  begin
    low = 100;
    high_rate = 2000;
    bring_up(1'b0, 3);
    tme_setup(220, 50, 0);
    traffic_mode[20] = MODE_SATURATED;
    traffic_rate[20] = low;
    traffic_epoch = traffic_epoch + 1;
    u_model.clear_statistics;
    for (k = 0; k < 16; k = k + 1) tme_frame(words);

    // step up: an estimate of at least R within ceil(log(R / E) / log 1.5) + 2 granted frames
    start_estimate = u_model.tme_estimate[20];
    bound = $rtoi($ceil($ln(1.0 * high_rate / start_estimate) / $ln(1.5))) + 2;
    traffic_rate[20] = high_rate;
    traffic_epoch = traffic_epoch + 1;
    $display("cycle %0d: traffic of allocation 20 steps from %0d to %0d words, estimate %0d, bound %0d frames", tb_cycle,
             low, high_rate, start_estimate, bound);
    reached = -1;
    for (k = 1; k <= bound + 20; k = k + 1) begin
      tme_frame(words);
      if (reached < 0 && words - 50 >= high_rate) reached = k;
    end
    tb_check(reached > 0 && reached <= bound, $sformatf("estimate reached %0d words after %0d frames, bound %0d",
                                                       high_rate, reached, bound));
    tb_check(g_port[0].u_up.queue_words[20] < high_rate, $sformatf("backlog of %0d words before the step down",
                                                                  g_port[0].u_up.queue_words[20]));

    // step down: within one eighth of 1.25 r after ceil(log2(8 (U0 - r) / r)) + 3 granted frames
    bound = $rtoi($ceil($ln(8.0 * (high_rate - low) / low) / $ln(2.0))) + 3;
    target = 1.25 * low;
    traffic_rate[20] = low;
    traffic_epoch = traffic_epoch + 1;
    $display("cycle %0d: traffic steps down to %0d words, bound %0d frames", tb_cycle, low, bound);
    reached = -1;
    for (k = 1; k <= bound + 6; k = k + 1) begin
      tme_frame(words);
      if (reached < 0 && words - 50 >= target - target / 8 && words - 50 <= target + target / 8) reached = k;
    end
    tb_check(reached > 0 && reached <= bound, $sformatf("estimate within one eighth of %0.1f words after %0d frames, bound %0d",
                                                       target, reached, bound));
    tb_check(u_model.tme_folds[0] > 40, $sformatf("only %0d folds", u_model.tme_folds[0]));
    events_settle(0);
    check_port(0, 60, 0);
  end
endtask

// an idle monitored allocation receives its probes, then shows new traffic
task automatic test_tme_probe;
  integer k;
  integer words;
  integer probes;
  integer wrong;
  integer frame;
  begin
    bring_up(1'b0, 3);
    tme_setup(220, 40, 2);
    u_model.clear_statistics;
    run_frames(0, 1);
    probes = 0;
    wrong = 0;
    for (k = 0; k < 16; k = k + 1) begin
      tme_frame(words);

      // the map used for frame n + 1 comes from the job of frame n
      frame = u_model.frame_num[0] - 1;
      if (words != 0) probes = probes + 1;
      if ((words != 0) != ((frame + 20) % 4 == 0)) wrong = wrong + 1;
    end
    tb_check(probes == 4 && wrong == 0, $sformatf("%0d probe grants in 16 frames, %0d in the wrong frame", probes, wrong));

    // traffic appears and the estimate takes over from the probes
    traffic_mode[20] = MODE_SATURATED;
    traffic_rate[20] = 600;
    traffic_epoch = traffic_epoch + 1;
    for (k = 0; k < 24; k = k + 1) tme_frame(words);
    tb_check(words >= 600, $sformatf("allocation 20 granted %0d words after 24 frames of 600", words));
    events_settle(0);
    check_port(0, 40, 0);
  end
endtask

// tests of this file by name
task automatic run_mon_test(input string name);
  begin
    if (name == "mon_frame_tag_match") test_mon_frame_tag_match;
    else if (name == "mon_miss_alarm") test_mon_miss_alarm;
    else if (name == "mon_rogue") test_mon_rogue;
    else if (name == "mon_late_records") test_mon_late_records;
    else if (name == "mon_out_of_order") test_mon_out_of_order;
    else if (name == "mon_counters") test_mon_counters;
    else if (name == "mon_timeline_full") test_mon_timeline_full;
    else if (name == "evq_sources") test_evq_sources;
    else if (name == "evq_overflow") test_evq_overflow;
    else if (name == "evq_irq") test_evq_irq;
    else if (name == "tme_step") test_tme_step;
    else if (name == "tme_probe") test_tme_probe;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
