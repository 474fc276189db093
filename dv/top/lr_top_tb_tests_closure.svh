// Top-level tests of the window room, PLOAM drops, shared pipelines and resets

localparam [3:0] CL_EV_PLOAM_DROPPED = 4'd11;
localparam [15:0] CL_EVENTS = EVENTS_PREDICTED | (16'd1 << LR_EV_QW_REJECT) | (16'd1 << LR_EV_QW_DONE) |
    (16'd1 << LR_EV_PLOAM_DONE) | (16'd1 << CL_EV_PLOAM_DROPPED);

// status flood of every port, passed on to the upstream framer models
reg cl_flood_on = 1'b0;
reg cl_flood_used = 1'b0;
integer cl_flood_stalled[0:NPORT-1];
integer cl_status_accepted[0:NPORT-1];

// names of the tests in this file
function automatic bit closure_test_known(input string name);
  closure_test_known = (name == "cl_full_onus" || name == "cl_ploam_drop" || name == "cl_timeline_full256" ||
                        name == "cl_profile_replay" || name == "cl_status_rate" || name == "cl_slow_framer" ||
                        name == "cl_reset_offer" || name == "cl_apb_strobe_edge" ||
                        name == "cl_barrier_release" || name == "cl_standby_stall" ||
                        name == "cl_wait_emission" || name == "cl_status_lone" || name == "cl_status_all" ||
                        name == "cl_status_windows");
endfunction

reg cl_inject[0:NPORT-1];
reg cl_flood_one[0:NPORT-1];
reg cl_force_ready[0:NPORT-1];

// Hold status_valid high on every port with reports when no queued record is due, and count
// the records taken and the cycles in which one waits.
generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_cl_flood
    initial begin
      cl_flood_stalled[gi] = 0;
      cl_status_accepted[gi] = 0;
      cl_inject[gi] = 1'b0;
      cl_flood_one[gi] = 1'b0;
      cl_force_ready[gi] = 1'b0;
    end

    always @(negedge clk) begin
      if (rst_n && status_valid[gi] && status_ready[gi]) cl_status_accepted[gi] = cl_status_accepted[gi] + 1;
      g_port[gi].u_up.flood_on = cl_flood_on || cl_flood_one[gi];
      g_port[gi].u_up.flood_used = cl_flood_used;
      g_port[gi].u_dn.force_ready = cl_force_ready[gi];
      if ((cl_flood_on || cl_flood_one[gi]) && rst_n && status_valid[gi] && !status_ready[gi])
        cl_flood_stalled[gi] = cl_flood_stalled[gi] + 1;
      if (cl_inject[gi]) begin
        g_port[gi].u_up.inject_report(1, 1000 + gi, 0);
        cl_inject[gi] = 1'b0;
      end
    end
  end
endgenerate

task automatic cl_commit_admitted(input integer p);
  begin
    commit(p);
    tb_check(u_model.exp_result[p] == 1, $sformatf("port %0d: table rejected, rule %0d index %0d total %0d", p,
                                                   u_model.exp_rule[p], u_model.exp_index[p], u_model.exp_total[p]));
  end
endtask

// bring up port 0 alone with every event that the model predicts for windows and PLOAM requests
task automatic cl_port0_up(input integer capacity);
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, capacity, 1, 64, 3);
    queue_access(1'b1, port_reg(0, LR_P_EVENT_EN), CL_EVENTS);
    u_model.mq_offer_events = 1'b1;
  end
endtask

// events of one code read on a port, after draining its queue
task automatic cl_events_read(input integer p, input [3:0] code, output integer count);
  integer drained;
  bit overflow;
  begin
    wait_bus;
    events_drain(p, 1'b0, drained, overflow);
    tb_check(!overflow, $sformatf("port %0d: event queue overflow", p));
    count = u_model.evq_read[p*16+code];
  end
endtask

// run past the next cut-off of port 0 and let its decision apply
task automatic cl_next_cutoff;
  integer target;
  begin
    wait_frames(0, 1);
    target = u_strobe.co_count[0] + 1;
    while (u_strobe.co_count[0] < target) @(posedge clk);
    repeat (40) @(posedge clk);
  end
endtask

// Measure the assured words of the allocations 0 to NONU-1, one per ONU, over the next used
// maps. Each map is held against the demand of the job that built it, because the assured rate
// is owed only up to the demand (Assignment, section "Pass 1"), an allocation that has not yet
// reported has none, and a fallback map carries fixed words only.
task automatic cl_assured_maps(input integer maps, input integer assured, output integer served,
                               output integer missed, output integer above, output integer unreported);
  integer i;
  integer m;
  integer seen;
  integer expected;
  integer previous[0:NONU-1];
  integer granted[0:4*NONU-1];
  integer demand[0:4*NONU-1];
  reg fallback[0:3];
  string line;
  begin
    for (i = 0; i < NONU; i = i + 1) previous[i] = observed_words[i];
    seen = observed_maps[0];
    measure = 1'b1;
    for (m = 0; m < maps; m = m + 1) begin
      while (observed_maps[0] == seen) @(posedge clk);
      seen = observed_maps[0];
      fallback[m] = (u_model.used_cycle_id[0] < 0);
      for (i = 0; i < NONU; i = i + 1) begin
        granted[m*NONU+i] = observed_words[i] - previous[i];
        previous[i] = observed_words[i];
        demand[m*NONU+i] = u_model.used_demand[i];
      end
    end
    measure = 1'b0;

    // print every ONU and count the shortfalls
    served = 0;
    missed = 0;
    above = 0;
    unreported = 0;
    for (m = 0; m < maps; m = m + 1) if (!fallback[m]) served = served + 1;
    for (i = 0; i < NONU; i = i + 1) begin
      line = $sformatf("ONU %0d: assured %0d, demand", i, assured);
      for (m = 0; m < maps; m = m + 1)
        if (fallback[m]) line = {line, " fallback"};
        else line = {line, $sformatf(" %0d", demand[m*NONU+i])};
      line = {line, ", granted"};
      for (m = 0; m < maps; m = m + 1) line = {line, $sformatf(" %0d", granted[m*NONU+i])};
      $display("%s", line);
      for (m = 0; m < maps; m = m + 1)
      if (!fallback[m]) begin
        expected = (demand[m*NONU+i] < assured) ? demand[m*NONU+i] : assured;
        if (granted[m*NONU+i] < expected) missed = missed + 1;
        if (granted[m*NONU+i] > expected) above = above + 1;
        if (demand[m*NONU+i] < assured) unreported = unreported + 1;
      end
    end
  end
endtask

// One assured allocation on each of the 256 ONUs, admitted because admission keeps nothing for
// windows. Without a poll interval an allocation that has never been granted never reports, so
// its demand stays 0 and it rightly receives nothing. With polls every ONU reports a saturated
// queue and is granted its assured rate in every map. A window is then rejected for want of
// bursts, and accepted once a commit with two ONUs fewer frees room.
task automatic test_cl_full_onus;
  integer i;
  integer count;
  integer earlier;
  integer windows;
  integer served;
  integer missed;
  integer above;
  integer unreported;
  begin
    cl_port0_up(38000);
    for (i = 0; i < NONU; i = i + 1) begin
      write_entry(0, i, ctrl_word(1, 0, i, i % 4, 0, 0, 0), 0, 100, 100);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = 400;
    end
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    $display("port 0: %0d ONUs admitted, room %0d descriptors and %0d bursts", NONU, u_model.mq_room_grants[0],
             u_model.mq_room_bursts[0]);
    tb_check(u_model.mq_room_bursts[0] == NBURST - NONU, "room of the full table differs from the burst limit less the ONUs");
    run_frames(0, 4);

    // no poll and no report, so no demand and no grant
    $display("port 0: assured allocations without a poll interval");
    cl_assured_maps(4, 100, served, missed, above, unreported);
    $display("port 0: %0d of 4 maps measured, %0d ONU maps short of min(demand, assured) and %0d above it, %0d with demand below the assured rate",
             served, missed, above, unreported);
    tb_check(served >= 3 && missed == 0 && above == 0,
             $sformatf("%0d ONU maps below and %0d above min(demand, assured) over %0d maps without polls", missed,
                       above, served));

    // poll every 4 frames so that every ONU reports its queue
    quiet_point;
    for (i = 0; i < NONU; i = i + 1) write_entry(0, i, ctrl_word(1, 0, i, i % 4, 0, 0, 4), 0, 100, 100);
    cl_commit_admitted(0);
    run_frames(0, 4);
    $display("port 0: assured allocations polled every 4 frames");
    cl_assured_maps(4, 100, served, missed, above, unreported);
    $display("port 0: %0d of 4 maps measured, %0d ONU maps short of min(demand, assured) and %0d above it, %0d with demand below the assured rate",
             served, missed, above, unreported);
    tb_check(served >= 3 && missed == 0 && above == 0,
             $sformatf("%0d ONU maps below and %0d above min(demand, assured) over %0d maps", missed, above, served));
    tb_check(unreported == 0, $sformatf("%0d ONU maps with a saturated queue reported below the assured rate", unreported));

    // no room for a window
    cl_events_read(0, LR_EV_QW_REJECT, earlier);
    quiet_point;
    push_window(20000, 200, 3);
    cl_next_cutoff;
    cl_events_read(0, LR_EV_QW_REJECT, count);
    tb_check(count == earlier + 1, $sformatf("%0d QW_REJECT read for a window without room", count - earlier));

    // two ONUs fewer leave room for one window
    quiet_point;
    for (i = NONU - 2; i < NONU; i = i + 1) write_entry(0, i, 32'd0, 0, 0, 0);
    cl_commit_admitted(0);
    tb_check(u_model.mq_room_bursts[0] == NBURST - NONU + 2, "room after the smaller table");
    windows = g_port[0].u_dn.windows_seen;
    cl_events_read(0, LR_EV_QW_DONE, earlier);
    quiet_point;
    push_window(20000, 200, 3);
    cl_next_cutoff;
    cl_events_read(0, LR_EV_QW_DONE, count);
    tb_check(count == earlier + 1, $sformatf("%0d QW_DONE read after the commit that freed room", count - earlier));
    tb_check(g_port[0].u_dn.windows_seen == windows + 1,
             $sformatf("%0d windows in used maps, 1 expected", g_port[0].u_dn.windows_seen - windows));
    events_settle(0);
    check_port(0, 8, 0);
  end
endtask

// PLOAM requests for an invalid allocation, a disabled ONU and an allocation without 12 words
// of excess room, each dropped with its reason, beside one that is granted.
task automatic test_cl_ploam_drop;
  integer i;
  integer count;
  integer dropped;
  integer done;
  reg [31:0] value;
  begin
    cl_port0_up(36000);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 0, 0, 0), 80, 0, 80);
    write_entry(0, 1, ctrl_word(1, 0, 1, 1, 0, 0, 0), 0, 200, 200);
    traffic_mode[1] = MODE_SATURATED;
    traffic_rate[1] = 400;
    for (i = 2; i < 48; i = i + 1) begin
      write_entry(0, i, ctrl_word(3, 0, i % 24, (i % 24) % 4, 0, 1 + i % 5, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = 2000;
    end
    enable_onus(0, 24);
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 3);

    cl_events_read(0, CL_EV_PLOAM_DROPPED, dropped);
    cl_events_read(0, LR_EV_PLOAM_DONE, done);
    quiet_point;
    set_onu(0, 5, 1'b0);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 60);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 5);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 1);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 7);
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value[10:8] == 4, $sformatf("REQ_STATUS %h with four PLOAM requests pushed", value));
    cl_next_cutoff;
    cl_events_read(0, CL_EV_PLOAM_DROPPED, count);
    $display("port 0: %0d PLOAM_DROPPED read, %0d PLOAM_DONE read", count - dropped,
             u_model.evq_read[LR_EV_PLOAM_DONE] - done);
    tb_check(count == dropped + 3, $sformatf("%0d PLOAM_DROPPED read, 3 expected", count - dropped));
    cl_events_read(0, LR_EV_PLOAM_DONE, count);
    tb_check(count == done + 1, $sformatf("%0d PLOAM_DONE read, 1 expected", count - done));
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value == 0, $sformatf("REQ_STATUS %h after the drops", value));

    // a dropped request is removed only with a used map
    quiet_point;
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 61);
    wait_frames(0, 1);
    u_strobe.early_cutoff(0, 2600);
    count = u_strobe.co_count[0] + 1;
    while (u_strobe.co_count[0] < count) @(posedge clk);
    repeat (40) @(posedge clk);
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value[10:8] == 1, $sformatf("REQ_STATUS %h after a discarded map, the request must stay", value));
    cl_next_cutoff;
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value == 0, $sformatf("REQ_STATUS %h after the next used map", value));
    set_onu(0, 5, 1'b1);
    events_settle(0);
    check_port(0, 8, -1);
  end
endtask

// The timeline filled with maps of NBURST bursts, each ONU one fixed burst, the receiver wrapper
// holding it for a whole frame.
task automatic test_cl_timeline_full256;
  integer i;
  integer held;
  begin
    if (frames == 0) frames = 3;
    bring_up(1'b0, 3);
    set_port(0, 38000, 1, 64, 3);
    set_monitoring(0, 0, EVENTS_ALL);
    evq_reader_on[0] = 1'b1;
    for (i = 0; i < NBURST && i < NONU; i = i + 1)
      write_entry(0, i, ctrl_word(0, 0, i, i % 4, 0, 0, 0), 38000 / NBURST - 40, 0, 38000 / NBURST - 40);
    enable_onus(0, NONU);
    cl_commit_admitted(0);
    u_model.clear_statistics;
    g_rx[0].u_rx.ready_percent = 15;
    run_frames(0, frames);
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
    tb_check(u_model.tln_bursts[0] >= (2 * frames + 1) * NBURST,
             $sformatf("%0d bursts predicted, full maps of %0d expected", u_model.tln_bursts[0], NBURST));
    events_settle(0);
    check_port(0, 2 * frames + 1, 0);
  end
endtask

// four ports with full tables, aligned, and traffic
task automatic cl_four_ports(input integer dba_cycle);
  integer p;
  begin
    bring_up(1'b1, 0);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, dba_cycle, 64, 3);
      load_full_table(p, p);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      cl_commit_admitted(0);
      if (NPORT > 1) cl_commit_admitted(1);
      if (NPORT > 2) cl_commit_admitted(2);
      if (NPORT > 3) cl_commit_admitted(3);
    join
    u_model.clear_statistics;
  end
endtask

// Hold the timeline of every port from each cut-off until 2,000 cycles into the next frame, so
// that the replays run past the frame start whatever their speed, and print the backlog there.
reg cl_replay_hold = 1'b0;
integer cl_replay_backlog[0:NPORT-1];

generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_cl_hold
    initial cl_replay_backlog[gi] = 0;
    always @(negedge clk) begin
      if (cl_replay_hold && rst_n && cutoff[gi]) g_rx[gi].u_rx.hold_until = g_rx[gi].u_rx.cycle + 3000;
      if (cl_replay_hold && rst_n && frame_start[gi]) begin
        cl_replay_backlog[gi] = u_model.tln_tail[gi] - g_rx[gi].u_rx.rx_count;
        $display("cycle %0d: port %0d frame start with %0d timeline events of the last replay not yet taken", tb_cycle, gi,
                 cl_replay_backlog[gi]);
      end
    end
  end
endgenerate

// A commit that lengthens the guard of profile 0 on every port, flipping at a frame start while
// the replays of the previous maps of all four ports still run. The cut-off comes 1,000 cycles
// before the frame start and the timeline is held past it.
task automatic test_cl_profile_replay;
  integer p;
  integer i;
  integer flips[0:NPORT-1];
  begin
    if (frames == 0) frames = 3;
    cl_four_ports(1);
    run_frames(0, 5);
    for (p = 0; p < nports; p = p + 1)
      $display("port %0d: %0d descriptors in the last model map", p, u_model.job_len[p]);

    // the flip waits for the fallback builds, then lands on one frame start of every port
    for (p = 0; p < nports; p = p + 1) begin
      flips[p] = u_model.flips[p];
      queue_access(1'b1, port_reg(p, LR_P_PROFILE0), {8'd0, 8'd2, 8'd8, 8'd12});
    end
    cl_replay_hold = 1'b1;
    fork
      cl_commit_admitted(0);
      if (NPORT > 1) cl_commit_admitted(1);
      if (NPORT > 2) cl_commit_admitted(2);
      if (NPORT > 3) cl_commit_admitted(3);
    join
    run_frames(0, frames);
    cl_replay_hold = 1'b0;
    for (p = 0; p < nports; p = p + 1) begin
      tb_check(u_model.flips[p] == flips[p] + 1, $sformatf("port %0d: %0d flips", p, u_model.flips[p] - flips[p]));
      tb_check(cl_replay_backlog[p] > 0, $sformatf("port %0d: the replay had ended at the last frame start", p));
    end

    // granted and used counters of a sample of allocations of every port
    for (p = 0; p < nports; p = p + 1)
      for (i = 0; i < NALLOC; i = i + 61) begin
        read_counter(p, i, 0);
        read_counter(p, i, 1);
      end
    for (p = 0; p < nports; p = p + 1) begin
      events_settle(p);
      check_port(p, frames + 2, 0);
      mon_summary(p);
    end
  end
endtask

// The status streams of all four ports held valid for a whole frame and more, with reports of
// random allocations, while the maps that read them are compared.
task automatic test_cl_status_rate;
  integer p;
  integer accepted[0:NPORT-1];
  integer start_cycle;
  begin
    if (frames == 0) frames = 2;
    cl_four_ports(1);
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) begin
      accepted[p] = cl_status_accepted[p];
      cl_flood_stalled[p] = 0;
    end
    start_cycle = tb_cycle;
    cl_flood_on = 1'b1;
    run_frames(0, frames);
    cl_flood_on = 1'b0;
    for (p = 0; p < nports; p = p + 1) begin
      $display("port %0d: %0d records accepted in %0d cycles with valid held high, %0d cycles waiting",
               p, cl_status_accepted[p] - accepted[p], tb_cycle - start_cycle, cl_flood_stalled[p]);
      tb_check(cl_status_accepted[p] - accepted[p] >= frames * 800,
               $sformatf("port %0d: only %0d records accepted", p, cl_status_accepted[p] - accepted[p]));
    end
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) begin
      events_settle(p);
      check_port(p, frames + 3, 0);
    end
  end
endtask

// All four grant streams taken by framers that accept about one descriptor in four cycles.
task automatic test_cl_slow_framer;
  integer p;
  begin
    if (frames == 0) frames = 3;
    cl_four_ports(1);
    for (p = 0; p < nports; p = p + 1) ready_percent[p] = 25;
    run_frames(0, frames + 1);
    for (p = 0; p < nports; p = p + 1) begin
      $display("port %0d: worst end-of-map %0d cycles after frame start, cut-off at %0d", p,
               u_model.eom_latency_worst[p], co_offset);
      tb_check(u_model.eom_latency_worst[p] < co_offset,
               $sformatf("port %0d: end-of-map %0d cycles after frame start", p, u_model.eom_latency_worst[p]));
      ready_percent[p] = 100;
      events_settle(p);
      check_port(p, frames, 0);
    end
  end
endtask

// accesses in the middle of the first cycle after reset, armed by the reset test
// The check waits a quarter cycle past the falling edge, where the APB model drives the setup phase.
reg cl_first_check = 1'b0;
reg cl_first_checked = 1'b0;

always @(negedge clk) begin
  if (cl_first_check) begin
    #0.25;
    $display("cycle %0d: first cycle after reset: psel %b penable %b paddr %h, status_valid %b, grant_ready %b, timeline_ready %b",
             tb_cycle, psel, penable, paddr, status_valid, grant_ready, timeline_ready);
    tb_check(psel && !penable && paddr == port_reg(0, LR_P_EVQ_DATA) && (&status_valid) && (&grant_ready) &&
             (&timeline_ready), "a stream port or the APB is not accessed in the first cycle after reset");
    tb_check(!(|grant_valid) && !(|timeline_valid) && !(|status_ready),
             "a stream offers or accepts a transfer in the first cycle after reset");
    cl_first_check = 1'b0;
    cl_first_checked = 1'b1;
  end
end

// Reset asserted when port 0 offers a descriptor and a status record at the same edge. Nothing
// is taken while the block is in reset. In the first cycle after it leaves reset every stream
// port is accessed: a status record offered and grant_ready and timeline_ready high on every
// port, and the setup phase of an APB read of the event queue, which reset has emptied.
task automatic test_cl_reset_offer;
  integer p;
  integer transfers;
  integer init_cycle;
  reg [31:0] value;
  bit error;
  reg met;
  begin
    if (frames == 0) frames = 2;
    bring_up(1'b0, 100);
    set_port(0, 38000, 1, 64, 3);
    load_full_table(0, 0);
    enable_onus(0, NONU);
    set_table_traffic(0, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
    ready_percent[0] = 50;
    cl_commit_admitted(0);
    run_frames(0, 1);

    // a descriptor and a status record on offer at the edge before reset
    cl_flood_on = 1'b1;
    wait_bus;
    flip_follow_enable = 1'b0;
    met = 1'b0;
    while (!met) begin
      @(negedge clk);
      met = grant_valid[0] && status_valid[0] && !u_apb.busy;
    end
    @(posedge clk);
    @(negedge clk);
    $display("cycle %0d: reset asserted with a descriptor and a status record on offer", tb_cycle);
    cl_flood_on = 1'b0;
    rst_n = 1'b0;
    for (p = 0; p < nports; p = p + 1) u_strobe.stop_port(p);
    transfers = 0;
    repeat (17) begin
      @(posedge clk);
      if (|(grant_valid & grant_ready) || |(status_valid & status_ready) || |(timeline_valid & timeline_ready))
        transfers = transfers + 1;
      tb_check(!(|grant_valid) && !(|timeline_valid) && !(|status_ready) && !pready && !(|irq),
               "an output is active while the block is in reset");
    end
    tb_check(transfers == 0, $sformatf("%0d transfers while the block was in reset", transfers));
    for (p = 0; p < nports; p = p + 1) cl_force_ready[p] = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    // the block leaves reset at the second edge, the accesses start in the next cycle
    for (p = 0; p < nports; p = p + 1) cl_inject[p] = 1'b1;
    @(negedge clk);
    first_status_cycle = -1;
    @(posedge clk);
    cl_first_check = 1'b1;
    u_apb.apb_read(port_reg(0, LR_P_EVQ_DATA), value, error);
    tb_check(error && value == 0, $sformatf("EVQ_DATA read in the first cycle after reset: %h, error %0d", value, error));
    tb_check(cl_first_checked, "the first cycle after reset was not checked");
    for (p = 0; p < nports; p = p + 1) cl_force_ready[p] = 1'b0;
    u_apb.apb_read(LR_REG_ID, value, error);
    tb_check(!error && value == LR_ID_VALUE, $sformatf("ID read after reset: %h, error %0d", value, error));
    value = 0;
    init_cycle = tb_cycle;
    while (!value[0]) begin
      init_cycle = tb_cycle;
      reg_read(LR_REG_STATUS, value);
    end
    repeat (50) @(posedge clk);
    tb_check(first_status_cycle > init_cycle, $sformatf("status record accepted at cycle %0d, initialization seen at %0d",
                                                        first_status_cycle, init_cycle));
    flip_follow_enable = 1'b1;

    // restart and compare the maps
    u_strobe.start_port(0, 300, co_offset, 0, 0);
    set_port(0, 38000, 1, 64, 3);
    load_full_table(0, 1);
    enable_onus(0, NONU);
    cl_commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, frames + 1);
    ready_percent[0] = 100;
    events_settle(0);
    check_port(0, frames, 0);
  end
endtask

// start an APB write so that it completes a given number of cycles from a strobe of port 0
task automatic cl_write_at(input integer strobe_cycle, input integer offset, input [LR_PADDR_W-1:0] address,
                           input [31:0] data, output integer done_offset);
  bit error;
  begin
    while (u_strobe.cycle < strobe_cycle + offset - 4) @(negedge clk);
    u_apb.apb_write(address, data, error);
    tb_check(!error, $sformatf("write %h ended with PSLVERR", address));
    done_offset = u_strobe.cycle - strobe_cycle;
  end
endtask

// ONU enable writes and PLOAM pushes that complete a few cycles earlier, at and after the edge
// that samples frame_start, and ONU enable writes around an early cut-off, whose fallback map
// the enables filter. The model decides each case from the cycle in which the write completed.
task automatic test_cl_apb_strobe_edge;
  integer offset;
  integer done_offset;
  integer strobe;
  integer i;
  integer sides[0:2];
  reg [31:0] value;
  begin
    cl_port0_up(36000);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 0, 0, 0), 80, 0, 80);
    for (i = 1; i < 32; i = i + 1) begin
      write_entry(0, i, ctrl_word((i % 2 == 0) ? 0 : 3, 0, i % 16, (i % 16) % 4, 0, 2, 8),
                  (i % 2 == 0) ? 50 : 0, 0, (i % 2 == 0) ? 50 : 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = 1000;
    end
    enable_onus(0, 16);
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 2);
    for (i = 0; i < 3; i = i + 1) sides[i] = 0;

    // around the frame start
    for (offset = -3; offset <= 3; offset = offset + 1) begin
      wait_in_frame(0, frame_cycles / 2);
      wait_bus;
      strobe = u_strobe.next_fs[0];
      value = u_model.onu_now[0][31:0];
      value[2 + (offset + 3) % 8] = ~value[2 + (offset + 3) % 8];
      cl_write_at(strobe, offset, port_reg(0, LR_P_ONU_EN0), value, done_offset);
      $display("cycle %0d: ONU enable write completed %0d cycles from frame start", tb_cycle, done_offset);
      i = (done_offset < 0) ? 0 : ((done_offset == 0) ? 1 : 2);
      sides[i] = sides[i] + 1;
      wait_frames(0, 1);
      wait_in_frame(0, frame_cycles / 2);
      strobe = u_strobe.next_fs[0];
      cl_write_at(strobe, offset, port_reg(0, LR_P_PLOAM_PUSH), 9 + 2 * ((offset + 3) % 4) + 16 * ((offset + 3) / 4),
                  done_offset);
      $display("cycle %0d: PLOAM push completed %0d cycles from frame start", tb_cycle, done_offset);
      wait_frames(0, 2);
    end

    // around an early cut-off, whose fallback map follows at once
    for (offset = -3; offset <= 3; offset = offset + 1) begin
      wait_frames(0, 1);
      u_strobe.early_cutoff(0, 3000);
      strobe = u_strobe.last_fs[0] + 3000;
      value = u_model.onu_now[0][31:0];
      value[0] = ~value[0];
      cl_write_at(strobe, offset, port_reg(0, LR_P_ONU_EN0), value, done_offset);
      $display("cycle %0d: ONU enable write completed %0d cycles from the cut-off", tb_cycle, done_offset);
      wait_frames(0, 2);
    end
    $display("frame-start writes: %0d earlier, %0d at and %0d after the sampling edge", sides[0], sides[1], sides[2]);
    tb_check(sides[0] > 0 && sides[2] > 0, "the writes did not straddle the frame-start edge");
    events_settle(0);
    check_port(0, 20, -1);
  end
endtask

// The last port's job, queued behind the other three, is dropped by an early cut-off while its
// ingest FIFO is full of records held by its frame-start barrier. The barrier must be released
// at the drop, the FIFO must drain, and the next maps must match the model.
task automatic test_cl_barrier_release;
  integer p;
  integer fallbacks;
  integer accepted;
  integer stalled;
  bit full;
  begin
    if (frames == 0) frames = 3;
    cl_four_ports(1);
    run_frames(0, 2);
    p = nports - 1;
    fallbacks = u_model.fallback_maps[p];
    while (!frame_start[p]) @(posedge clk);
    repeat (20) @(posedge clk);
    u_strobe.early_cutoff(p, 8000);
    accepted = cl_status_accepted[p];

    // reports offered in every cycle until the FIFO refuses them for 200 cycles in a row
    cl_flood_on = 1'b1;
    full = 1'b0;
    stalled = 0;
    while (!full && u_strobe.cycle < u_strobe.last_fs[p] + 8000) begin
      @(posedge clk);
      if (status_valid[p] && !status_ready[p]) stalled = stalled + 1;
      else stalled = 0;
      if (stalled >= 200) full = 1'b1;
    end
    $display("cycle %0d: port %0d ingest full %0d with its job queued, %0d cycles after its frame start", tb_cycle,
             p, full, u_strobe.cycle - u_strobe.last_fs[p]);
    tb_check(full && u_strobe.cycle < u_strobe.last_fs[p] + 8000,
             $sformatf("port %0d: the ingest FIFO did not refuse records for 200 cycles before the cut-off", p));
    while (u_strobe.cycle < u_strobe.last_fs[p] + 8000) @(posedge clk);
    accepted = cl_status_accepted[p];
    repeat (4000) @(posedge clk);
    cl_flood_on = 1'b0;
    $display("cycle %0d: port %0d accepted %0d records in the 4,000 cycles after the drop", tb_cycle, p,
             cl_status_accepted[p] - accepted);
    tb_check(cl_status_accepted[p] - accepted >= 1000,
             $sformatf("port %0d: ingest did not drain after the dropped job", p));
    run_frames(p, frames);
    tb_check(u_model.fallback_maps[p] == fallbacks + 1,
             $sformatf("port %0d: %0d fallback maps, one expected", p, u_model.fallback_maps[p] - fallbacks));
    for (p = 0; p < nports; p = p + 1) begin
      events_settle(p);
      check_port(p, frames, -1);
    end
  end
endtask

// The small table of port 0 with on-off traffic, running
task automatic cl_small_port0;
  integer i;
  begin
    cl_port0_up(36000);
    load_small_table(0, 0);
    enable_onus(0, 8);
    for (i = 0; i < 18; i = i + 1) begin
      traffic_mode[i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_ON_OFF;
      traffic_rate[i] = 300;
    end
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 2);
  end
endtask

// Hold the next fallback map of port 0 after some descriptors, until a framer cycle.
task automatic cl_hold_fallback(input integer after, input integer end_cycle);
  begin
    g_port[0].u_dn.hold_after = after;
    g_port[0].u_dn.hold_until = end_cycle;
    g_port[0].u_dn.hold_fallbacks = 1;
  end
endtask

// wait for the next cut-off of port 0
task automatic cl_wait_cutoff;
  integer target;
  begin
    target = u_strobe.co_count[0] + 1;
    while (u_strobe.co_count[0] < target) @(posedge clk);
  end
endtask

// framer cycle of the next frame start of port 0 plus an offset
function automatic integer cl_after_next_fs(input integer offset);
  cl_after_next_fs = g_port[0].u_dn.cycle + (u_strobe.next_fs[0] - u_strobe.cycle) + offset;
endfunction

// Fallback maps that the framer holds. The first is held after two descriptors past the next
// cut-off, where the next map is complete and waits for it: the fallback is stopped, the waiting
// map discarded, and the fallback sent again for the next frame with a second event. The second
// is held until 20,000 cycles into the next frame, and the map that waited is used.
task automatic test_cl_wait_emission;
  integer fallbacks;
  integer stopped;
  integer discarded;
  integer late;
  integer late_events;
  integer read;
  integer count;
  integer frame;
  begin
    if (frames == 0) frames = 3;
    cl_small_port0;
    $display("port 0: fallback map of %0d entries", u_model.fb_active_len[0]);
    tb_check(u_model.fb_active_len[0] >= 3, "the fallback map is too short to be held after two descriptors");

    // held past the next cut-off
    wait_frames(0, 1);
    repeat (4) @(posedge clk);
    fallbacks = u_model.fallback_maps[0];
    stopped = u_model.fallbacks_stopped[0];
    discarded = g_port[0].u_dn.discarded_fallbacks;
    cl_events_read(0, LR_EV_FALLBACK, read);
    late_events = u_model.evq_fallback_late[0];
    frame = u_model.frame_num[0];
    cl_hold_fallback(2, g_port[0].u_dn.cycle + 3 * frame_cycles);
    u_strobe.early_cutoff(0, 1500);
    cl_wait_cutoff;
    $display("cycle %0d: port 0 cut off early in frame %0d, fallback map held after 2 descriptors", tb_cycle, frame);
    cl_wait_cutoff;
    repeat (400) @(posedge clk);
    $display("cycle %0d: next cut-off, %0d fallback maps, %0d stopped, %0d discarded by the framer", tb_cycle,
             u_model.fallback_maps[0] - fallbacks, u_model.fallbacks_stopped[0] - stopped,
             g_port[0].u_dn.discarded_fallbacks - discarded);
    tb_check(u_model.fallback_maps[0] == fallbacks + 2,
             $sformatf("%0d fallback maps around the held one, 2 expected", u_model.fallback_maps[0] - fallbacks));
    tb_check(u_model.fallbacks_stopped[0] == stopped + 1, "the held fallback map was not stopped at the cut-off");
    tb_check(g_port[0].u_dn.discarded_fallbacks == discarded + 1, "the framer did not discard the held fallback map");
    tb_check(u_model.used_fallback_last[0] && u_model.used_frame_last[0] == frame + 2,
             $sformatf("frame %0d: the fallback map was not sent again and used", frame + 2));
    cl_events_read(0, LR_EV_FALLBACK, count);
    $display("port 0: %0d FALLBACK events read, %0d of them for a complete map that waited", count - read,
             u_model.evq_fallback_late[0] - late_events);
    tb_check(count == read + 2, $sformatf("%0d FALLBACK events read, 2 expected", count - read));
    tb_check(u_model.evq_fallback_late[0] == late_events + 1,
             "no FALLBACK event names a complete map that waited for the held emission");
    run_frames(0, 1);

    // released in the next frame, so the map that waited is used
    wait_frames(0, 1);
    repeat (4) @(posedge clk);
    fallbacks = u_model.fallback_maps[0];
    stopped = u_model.fallbacks_stopped[0];
    late = g_port[0].u_dn.late_fallbacks;
    frame = u_model.frame_num[0];
    cl_hold_fallback(1, 0);
    u_strobe.early_cutoff(0, 1500);
    cl_wait_cutoff;
    g_port[0].u_dn.hold_until = cl_after_next_fs(20000);
    $display("cycle %0d: port 0 cut off early in frame %0d, fallback map held until 20,000 cycles into the next frame",
             tb_cycle, frame);
    cl_wait_cutoff;
    repeat (400) @(posedge clk);
    tb_check(u_model.fallback_maps[0] == fallbacks + 1,
             $sformatf("%0d fallback maps around the released one, 1 expected", u_model.fallback_maps[0] - fallbacks));
    tb_check(u_model.fallbacks_stopped[0] == stopped, "the released fallback map was stopped");
    tb_check(g_port[0].u_dn.late_fallbacks == late + 1, "the released fallback map did not end after its frame start");
    tb_check(!u_model.used_fallback_last[0] && u_model.used_frame_last[0] == frame + 2,
             $sformatf("frame %0d: the map that waited was not used", frame + 2));
    $display("cycle %0d: released fallback map ended at framer cycle %0d, map of frame %0d used", tb_cycle,
             g_port[0].u_dn.used_done_cycle[(g_port[0].u_dn.used_total - 2) % g_port[0].u_dn.RING], frame + 2);

    run_frames(0, frames);
    events_settle(0);
    check_port(0, frames + 6, -1);
  end
endtask

// A commit flips while the fallback map of the old configuration, sent after an early cut-off
// from the active fallback region, is held by the framer, so that the region is standby and in
// emission. The map of the flip frame is built before the commit's fallback build, so the framer
// also refuses it until the cut-off. The commit stays in its copy phase until the emission ends, and the next commit's
// fallback build, which writes that region, follows. The hold ends 10,000 cycles into the flip
// frame in the first step and reaches the next cut-off in the second, which stops the emission
// and sends the new fallback map.
task automatic test_cl_standby_stall;
  integer step;
  integer flips;
  integer fallbacks;
  integer stopped;
  integer copy_polls;
  integer polls;
  integer flip_fs;
  reg [31:0] status;
  begin
    if (frames == 0) frames = 3;
    cl_small_port0;

    for (step = 0; step < 2; step = step + 1) begin
      flips = u_model.flips[0];
      fallbacks = u_model.fallback_maps[0];
      stopped = u_model.fallbacks_stopped[0];

      // a commit built and waiting for its flip, then an early cut-off
      wait_frames(0, 1);
      ready_percent[0] = 0;
      load_small_table(0, step + 1);
      wait_bus;
      commit_request(0);
      status = 0;
      while (status[3:1] != 4 && u_strobe.cycle < u_strobe.last_fs[0] + 30000) begin
        repeat (100) @(posedge clk);
        reg_read(port_reg(0, LR_P_COMMIT_STATUS), status);
      end
      $display("cycle %0d: step %0d commit in phase %0d, %0d cycles after the frame start", tb_cycle, step,
               status[3:1], u_strobe.cycle - u_strobe.last_fs[0]);
      tb_check(status[3:1] == 4, $sformatf("step %0d: the commit is not waiting for its flip", step));
      cl_hold_fallback(2, 0);
      u_strobe.early_cutoff(0, u_strobe.cycle - u_strobe.last_fs[0] + 200);
      cl_wait_cutoff;
      ready_percent[0] = 100;
      g_port[0].u_dn.hold_until = (step == 0) ? cl_after_next_fs(10000) : cl_after_next_fs(3 * frame_cycles);
      flip_fs = u_strobe.next_fs[0];

      // the copy waits while the standby region is emitted
      copy_polls = 0;
      polls = 0;
      while (u_strobe.cycle < flip_fs + 9000) begin
        repeat (200) @(posedge clk);
        if (u_strobe.cycle > flip_fs + 200) begin
          polls = polls + 1;
          reg_read(port_reg(0, LR_P_COMMIT_STATUS), status);
          if (status[0] && status[3:1] == 5) copy_polls = copy_polls + 1;
          else $display("cycle %0d: step %0d COMMIT_STATUS %h while the old fallback map is held", tb_cycle, step, status);
        end
      end
      $display("cycle %0d: step %0d, %0d flips, %0d of %0d polls in the copy phase while the old fallback map is held",
               tb_cycle, step, u_model.flips[0] - flips, copy_polls, polls);
      tb_check(u_model.flips[0] == flips + 1, $sformatf("step %0d: %0d flips", step, u_model.flips[0] - flips));
      tb_check(g_port[0].u_dn.fallback_held && polls >= 20 && copy_polls == polls,
               $sformatf("step %0d: the commit left its copy phase while the standby region was emitted", step));
      commit_wait(0);

      // the next commit's fallback build writes the region that was held
      load_small_table(0, step + 5);
      commit(0);
      $display("cycle %0d: step %0d second commit done, %0d fallback maps, %0d stopped", tb_cycle, step,
               u_model.fallback_maps[0] - fallbacks, u_model.fallbacks_stopped[0] - stopped);
      tb_check(u_model.fallbacks_stopped[0] == stopped + step,
               $sformatf("step %0d: %0d fallback maps stopped", step, u_model.fallbacks_stopped[0] - stopped));
      run_frames(0, 1);
      wait_frames(0, 1);
      u_strobe.early_cutoff(0, 3000);
      run_frames(0, 2);
      tb_check(u_model.fallback_maps[0] >= fallbacks + 2 + step,
               $sformatf("step %0d: %0d fallback maps", step, u_model.fallback_maps[0] - fallbacks));
    end
    events_settle(0);
    check_port(0, 8, -1);
  end
endtask

// Status records offered in every cycle, on port 0 alone or on every port. A flood of 1,500
// cycles from 20,000 cycles after a frame start, where no barrier holds records and the queue of
// 2,048 entries cannot fill, gives the acceptance rate while the queue has room: one record a
// cycle for a lone busy port and at least one in four cycles for each of four (interface
// specification, section "Performance"). A flood of whole frames then gives the rate at which
// the reports are applied, counted from 20,000 cycles after each frame start to 1,000 cycles
// before the cut-off, which must reach one in two cycles for a lone port.
integer cl_window_cycles[0:NPORT-1];
integer cl_window_records[0:NPORT-1];
reg cl_window_on = 1'b0;
reg cl_window_any = 1'b0;

generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_cl_window
    initial begin
      cl_window_cycles[gi] = 0;
      cl_window_records[gi] = 0;
    end
    always @(negedge clk) begin
      if (cl_window_on && rst_n && status_valid[gi] &&
          (cl_window_any || (u_strobe.last_fs[gi] >= 0 && u_strobe.cycle >= u_strobe.last_fs[gi] + 20000 &&
                             u_strobe.cycle < u_strobe.last_fs[gi] + co_offset - 1000))) begin
        cl_window_cycles[gi] = cl_window_cycles[gi] + 1;
        if (status_ready[gi]) cl_window_records[gi] = cl_window_records[gi] + 1;
      end
    end
  end
endgenerate

// count the records of the busy ports over a flood, either every cycle or between barriers
task automatic cl_window_start(input integer busy, input bit any);
  integer p;
  begin
    for (p = 0; p < busy; p = p + 1) begin
      cl_window_cycles[p] = 0;
      cl_window_records[p] = 0;
      cl_flood_one[p] = 1'b1;
    end
    cl_window_any = any;
    cl_window_on = 1'b1;
  end
endtask

task automatic cl_window_stop(input integer busy);
  integer p;
  begin
    cl_window_on = 1'b0;
    for (p = 0; p < busy; p = p + 1) cl_flood_one[p] = 1'b0;
  end
endtask

task automatic test_cl_status_drain(input bit all_ports);
  integer p;
  integer busy;
  integer accepted[0:NPORT-1];
  integer start_cycle;
  integer cycles;
  begin
    if (frames == 0) frames = 2;
    busy = all_ports ? nports : 1;
    if (all_ports) begin
      cl_four_ports(1);
    end else begin
      reset_block(10);
      repeat (20) @(posedge clk);
      watchdog_enable = 1'b1;
      u_strobe.frame_length = frame_cycles;
      u_strobe.start_port(0, 200, co_offset, 0, 0);
      wait_init;
      set_port(0, 38000, 1, 64, 3);
      load_full_table(0, 0);
      enable_onus(0, NONU);
      set_table_traffic(0, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
      cl_commit_admitted(0);
      u_model.clear_statistics;
    end
    run_frames(0, 2);

    // acceptance while the queue has room
    wait_in_frame(0, 20000);
    cl_window_start(busy, 1'b1);
    repeat (1500) @(posedge clk);
    cl_window_stop(busy);
    for (p = 0; p < busy; p = p + 1) begin
      $display("port %0d of %0d busy: %0d records accepted in %0d cycles with valid high, queue with room (%0.3f a cycle)",
               p, busy, cl_window_records[p], cl_window_cycles[p], 1.0 * cl_window_records[p] / cl_window_cycles[p]);
      tb_check(cl_window_cycles[p] >= 1400, $sformatf("port %0d: valid high in only %0d cycles", p, cl_window_cycles[p]));
      if (all_ports)
        tb_check(4 * cl_window_records[p] >= cl_window_cycles[p],
                 $sformatf("port %0d: %0d records in %0d cycles, below one in four cycles with %0d busy ports", p,
                           cl_window_records[p], cl_window_cycles[p], busy));
      else
        tb_check(cl_window_records[p] == cl_window_cycles[p],
                 $sformatf("port %0d: %0d records in %0d cycles, below one a cycle for a lone busy port", p,
                           cl_window_records[p], cl_window_cycles[p]));
    end

    // drain rate of a flood of reports over whole frames
    run_frames(0, 1);
    for (p = 0; p < busy; p = p + 1) accepted[p] = cl_status_accepted[p];
    start_cycle = tb_cycle;
    cl_window_start(busy, 1'b0);
    run_frames(0, frames);
    cl_window_stop(busy);
    cycles = tb_cycle - start_cycle;
    for (p = 0; p < busy; p = p + 1) begin
      $display("port %0d of %0d busy: %0d records in %0d cycles of flood (%0.3f a cycle)", p, busy,
               cl_status_accepted[p] - accepted[p], cycles, 1.0 * (cl_status_accepted[p] - accepted[p]) / cycles);
      $display("port %0d of %0d busy: %0d records in %0d cycles between barriers (%0.3f a cycle)", p, busy,
               cl_window_records[p], cl_window_cycles[p], 1.0 * cl_window_records[p] / cl_window_cycles[p]);
      tb_check(cl_window_cycles[p] >= frames * 20000,
               $sformatf("port %0d: only %0d cycles measured between barriers", p, cl_window_cycles[p]));
      if (!all_ports)
        tb_check(2 * cl_window_records[p] >= cl_window_cycles[p],
                 $sformatf("port %0d: %0d reports in %0d cycles, below one in two cycles for a lone busy port", p,
                           cl_window_records[p], cl_window_cycles[p]));
    end
    run_frames(0, 2);
    for (p = 0; p < busy; p = p + 1) begin
      events_settle(p);
      check_port(p, frames + 4, 0);
    end
  end
endtask

// Acceptance of every busy port in every window of 4,000 cycles in which its valid stayed high
// and its ingest queue never filled, counted at each cycle for the window that ends there. The
// queue's full flag comes from the ingest probe, because the pins do not show it.
localparam integer CW_SPAN = 4000;
reg cw_on = 1'b0;
reg cw_bits[0:NPORT*CW_SPAN-1];
integer cw_count[0:NPORT-1];
integer cw_sum[0:NPORT-1];
integer cw_clean_from[0:NPORT-1];
integer cw_windows[0:NPORT-1];
integer cw_excluded[0:NPORT-1];
integer cw_short[0:NPORT-1];
integer cw_worst[0:NPORT-1];
integer cw_worst_end[0:NPORT-1];
integer cw_worst_fs[0:NPORT-1];
integer cw_full_cycles[0:NPORT-1];
integer cw_full_ready[0:NPORT-1];

generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_cl_windows
    initial begin
      cw_count[gi] = 0;
      cw_windows[gi] = 0;
    end
    always @(negedge clk) begin : count
      reg taken;
      reg full;
      integer slot;
      if (cw_on) begin
`ifdef LR_TB_INGEST_PROBE
        full = lr_tb_probe_pkg::ingest_full[gi];
`else
        full = 1'b1;
`endif
        taken = status_valid[gi] && status_ready[gi];
        slot = gi * CW_SPAN + cw_count[gi] % CW_SPAN;
        if (cw_count[gi] >= CW_SPAN) cw_sum[gi] = cw_sum[gi] - cw_bits[slot];
        cw_bits[slot] = taken;
        cw_sum[gi] = cw_sum[gi] + taken;
        if (full || !status_valid[gi] || !rst_n) cw_clean_from[gi] = cw_count[gi] + 1;
        if (full) cw_full_cycles[gi] = cw_full_cycles[gi] + 1;
        if (full && status_ready[gi]) cw_full_ready[gi] = cw_full_ready[gi] + 1;
        cw_count[gi] = cw_count[gi] + 1;
        if (cw_count[gi] >= CW_SPAN) begin
          if (cw_count[gi] - cw_clean_from[gi] >= CW_SPAN) begin
            cw_windows[gi] = cw_windows[gi] + 1;
            if (4 * cw_sum[gi] < CW_SPAN) cw_short[gi] = cw_short[gi] + 1;
            if (cw_sum[gi] < cw_worst[gi]) begin
              cw_worst[gi] = cw_sum[gi];
              cw_worst_end[gi] = u_strobe.cycle;
              cw_worst_fs[gi] = u_strobe.last_fs[gi];
            end
          end else begin
            cw_excluded[gi] = cw_excluded[gi] + 1;
          end
        end
      end
    end
  end
endgenerate

// Four loaded ports with random phases that drift apart, every port offering a used-word record
// in every cycle over many frame starts, cut-offs, jobs and replays. Each port must take at least
// one record in four cycles in every window in which its queue had room (interface
// specification, section "Performance").
task automatic test_cl_status_windows;
  integer p;
  integer i;
  integer accepted[0:NPORT-1];
  integer start_cycle;
  begin
    if (frames == 0) frames = 6;
    bring_up(1'b0, 300);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, p);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      cl_commit_admitted(0);
      if (NPORT > 1) cl_commit_admitted(1);
      if (NPORT > 2) cl_commit_admitted(2);
      if (NPORT > 3) cl_commit_admitted(3);
    join
    u_model.clear_statistics;
    run_frames(0, 2);
`ifdef LR_TB_INGEST_PROBE
    for (p = 0; p < nports; p = p + 1)
      tb_check(lr_tb_probe_pkg::ingest_probes[p] == 1,
               $sformatf("port %0d: %0d ingest probes bound, 1 expected", p, lr_tb_probe_pkg::ingest_probes[p]));
`else
    tb_error("the ingest probe is not compiled into this image, see LR_TB_INGEST_PROBE");
`endif

    // used-word records offered in every cycle on every port
    for (p = 0; p < nports; p = p + 1) begin
      cw_count[p] = 0;
      cw_sum[p] = 0;
      cw_clean_from[p] = 0;
      cw_windows[p] = 0;
      cw_excluded[p] = 0;
      cw_short[p] = 0;
      cw_worst[p] = CW_SPAN;
      cw_worst_end[p] = -1;
      cw_worst_fs[p] = -1;
      cw_full_cycles[p] = 0;
      cw_full_ready[p] = 0;
      accepted[p] = cl_status_accepted[p];
    end
    start_cycle = tb_cycle;
    cl_flood_used = 1'b1;
    cl_flood_on = 1'b1;
    cw_on = 1'b1;
    run_frames(0, frames);
    cw_on = 1'b0;
    cl_flood_on = 1'b0;
    cl_flood_used = 1'b0;
    for (p = 0; p < nports; p = p + 1) begin
      $display("port %0d: %0d records in %0d cycles, %0d frame starts, %0d windows with room and %0d in which the queue was full (%0d full cycles, %0d of them ready)",
               p, cl_status_accepted[p] - accepted[p], tb_cycle - start_cycle, u_strobe.fs_count[p],
               cw_windows[p], cw_excluded[p], cw_full_cycles[p], cw_full_ready[p]);
      $display("port %0d: %0d windows below %0d records, fewest %0d in the window ending at cycle %0d, %0d cycles after the port's frame start",
               p, cw_short[p], CW_SPAN / 4, cw_worst[p], cw_worst_end[p], cw_worst_end[p] - cw_worst_fs[p]);
      tb_check(cw_windows[p] >= frame_cycles,
               $sformatf("port %0d: only %0d windows with room measured", p, cw_windows[p]));
      tb_check(cw_short[p] == 0, $sformatf("port %0d: %0d windows of %0d cycles with room took fewer than %0d records, fewest %0d",
                                           p, cw_short[p], CW_SPAN, CW_SPAN / 4, cw_worst[p]));
    end
    run_frames(0, 2);
    for (p = 0; p < nports; p = p + 1) begin
      events_settle(p);
      check_port(p, frames + 3, 0);
    end
  end
endtask

// run one test of this file
task automatic run_closure_test(input string name);
  begin
    if (name == "cl_full_onus") test_cl_full_onus;
    else if (name == "cl_ploam_drop") test_cl_ploam_drop;
    else if (name == "cl_timeline_full256") test_cl_timeline_full256;
    else if (name == "cl_profile_replay") test_cl_profile_replay;
    else if (name == "cl_status_rate") test_cl_status_rate;
    else if (name == "cl_slow_framer") test_cl_slow_framer;
    else if (name == "cl_reset_offer") test_cl_reset_offer;
    else if (name == "cl_apb_strobe_edge") test_cl_apb_strobe_edge;
    else if (name == "cl_barrier_release") test_cl_barrier_release;
    else if (name == "cl_standby_stall") test_cl_standby_stall;
    else if (name == "cl_wait_emission") test_cl_wait_emission;
    else if (name == "cl_status_lone") test_cl_status_drain(1'b0);
    else if (name == "cl_status_all") test_cl_status_drain(1'b1);
    else if (name == "cl_status_windows") test_cl_status_windows;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
