// Top-level tests of the sharing rounds

// names of the tests in this file
function automatic bit rounds_test_known(input string name);
  rounds_test_known = (name == "rounds_p_change" || name == "rounds_window_hold" || name == "rounds_engine_reset");
endfunction

// Four saturated best-effort allocations of random weight on each ONU, polled every 8 frames, so
// that a lap of 1,024 descriptors needs P = 4
task automatic rounds_table(input integer p, input integer capacity);
  integer i;
  integer per_onu;
  begin
    per_onu = NALLOC / NONU;
    set_port(p, capacity, 1, 1000, 10);
    for (i = 0; i < NALLOC; i = i + 1) begin
      write_entry(p, i, ctrl_word(3, 0, i / per_onu, 1, 0, 1 + draw(255), 8), 0, 0, 38880);
      traffic_mode[p*NALLOC+i] = MODE_SATURATED;
      traffic_rate[p*NALLOC+i] = SATURATED_RATE;
    end
  end
endtask

// print the rounds that the model saw on a port since reset
task automatic rounds_print(input integer p);
  $display("port %0d: %0d jobs since reset, %0d rounds, %0d late, P rose %0d and fell %0d times, P now %0d", p,
           u_model.rounds_jobs[p], u_model.rounds_started[p], u_model.rounds_late[p], u_model.rounds_rises[p],
           u_model.rounds_falls[p], u_model.rounds_period[p]);
endtask

// P rises, falls and rises again on four loaded ports with drifting phases, while ports 1 and 2
// commit new weights
task automatic test_rounds_p_change;
  integer p;
  integer rises[0:NPORT-1];
  integer falls[0:NPORT-1];
  integer late[0:NPORT-1];
  begin
    if (frames == 0) frames = 16;
    bring_up(1'b0, 100);
    for (p = 0; p < nports; p = p + 1) begin
      rounds_table(p, 38000);
      enable_onus(p, NONU);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (nports > 1) commit_admitted(1);
      if (nports > 2) commit_admitted(2);
      if (nports > 3) commit_admitted(3);
    join
    u_model.clear_statistics;
    run_frames(0, 2 * frames);
    for (p = 0; p < nports; p = p + 1) begin
      rounds_print(p);
      tb_check(u_model.rounds_period[p] >= 4, $sformatf("port %0d: P is %0d, at least 4 expected", p,
                                                         u_model.rounds_period[p]));
    end

    // three quarters of the ONUs leave every port, and port 1 commits in the same frames
    $display("cycle %0d: ONUs %0d and above disabled on every port, commit on port 1", tb_cycle, NONU / 4);
    for (p = 0; p < nports; p = p + 1) begin
      falls[p] = u_model.rounds_falls[p];
      late[p] = u_model.rounds_late[p];
      enable_onus(p, NONU / 4);
    end
    rounds_table(1 % nports, 38000);
    commit_admitted(1 % nports);
    run_frames(0, frames);
    for (p = 0; p < nports; p = p + 1) begin
      rounds_print(p);
      tb_check(u_model.rounds_falls[p] > falls[p], $sformatf("port %0d: P did not fall", p));
    end
    tb_check(u_model.rounds_late[1%nports] > late[1%nports], "the commit on port 1 started no late round");

    // they come back, and port 2 commits while P rises
    $display("cycle %0d: every ONU enabled again, commit on port 2", tb_cycle);
    for (p = 0; p < nports; p = p + 1) begin
      rises[p] = u_model.rounds_rises[p];
      late[p] = u_model.rounds_late[p];
      enable_onus(p, NONU);
    end
    rounds_table(2 % nports, 38000);
    commit_admitted(2 % nports);
    run_frames(0, 2 * frames);
    for (p = 0; p < nports; p = p + 1) begin
      rounds_print(p);
      check_port(p, 5 * frames - 4, 0);
      tb_check(u_model.rounds_rises[p] > rises[p], $sformatf("port %0d: P did not rise again", p));
    end
    tb_check(u_model.rounds_late[2%nports] > late[2%nports], "the commit on port 2 started no late round");
  end
endtask

// Quiet windows pushed so that the next job lies at each position of a round in turn wait for
// the round's next start, at most P frames later than the next job
task automatic test_rounds_window_hold;
  integer k;
  integer period;
  integer pushed;
  integer taken;
  integer waited;
  integer windows;
  integer held;
  begin
    if (frames == 0) frames = 8;
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    rounds_table(0, 36000);
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 40);
    rounds_print(0);
    period = u_model.rounds_period[0];
    tb_check(period >= 4, $sformatf("P is %0d after 40 frames, at least 4 expected", period));

    held = 0;
    for (k = 0; k < frames; k = k + 1) begin

      // push in the middle of a frame whose next job lies at round position k mod P
      period = u_model.rounds_period[0];
      wait_frames(0, 1);
      @(negedge clk);
      while ((u_model.frame_num[0] + 1) % period != k % period) begin
        wait_frames(0, 1);
        @(negedge clk);
      end
      while (u_strobe.cycle < u_strobe.last_fs[0] + frame_cycles / 2) @(negedge clk);
      pushed = u_model.frame_num[0];
      windows = g_port[0].u_dn.windows_seen;
      push_window(2000 + 3000 * k, 300, 4 * k + 1);
      $display("cycle %0d: window %0d pushed in frame %0d, next job at round position %0d of P = %0d", tb_cycle, k,
               pushed, (pushed + 1) % period, period);

      // the job that takes it starts a round
      waited = 0;
      while (u_model.window_job_frame[0] <= pushed && waited < period + 2) begin
        wait_frames(0, 1);
        waited = waited + 1;
      end
      taken = u_model.window_job_frame[0];
      $display("window %0d taken by the job of frame %0d, %0d frames after the next job", k, taken,
               taken - pushed - 1);
      tb_check(taken > pushed, $sformatf("window %0d pushed in frame %0d never taken", k, pushed));
      tb_check(taken % period == 0, $sformatf("window %0d taken by the job of frame %0d, no round start at P = %0d",
                                              k, taken, period));
      tb_check(taken - pushed - 1 <= period, $sformatf("window %0d waited %0d frames more, P = %0d", k,
                                                       taken - pushed - 1, period));
      if (taken - pushed - 1 > 0) held = held + 1;

      // the framer sees it in the map of that job
      wait_frames(0, 2);
      tb_check(g_port[0].u_dn.windows_seen == windows + 1,
               $sformatf("window %0d: %0d windows seen in used maps, 1 expected", k,
                         g_port[0].u_dn.windows_seen - windows));
    end
    tb_check(held > 0, "no window was held for a round start");
    tb_check(g_port[0].u_dn.window_faults == 0, "the framer found bursts in quiet windows");
    check_port(0, 40 + 3 * frames, 0);
  end
endtask

// Reset in the middle of a round, 1,500 cycles after a frame start, while the job runs. The first
// job after reset starts a round with P = 1, and the rounds build up again under the same traffic.
task automatic test_rounds_engine_reset;
  integer p;
  integer ports;
  integer period;
  begin
    if (frames == 0) frames = 24;
    ports = (nports > 1) ? 2 : 1;
    bring_up(1'b0, 0);
    for (p = 0; p < ports; p = p + 1) begin
      rounds_table(p, 38000);
      enable_onus(p, NONU);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (ports > 1) commit_admitted(1);
    join
    run_frames(0, frames);
    rounds_print(0);
    period = u_model.rounds_period[0];
    tb_check(period >= 2, $sformatf("P is %0d before the reset, no round to cut", period));

    // reset at the second frame of a round of port 0
    wait_frames(0, 1);
    @(negedge clk);
    while (period >= 2 && u_model.frame_num[0] % period != 1) begin
      wait_frames(0, 1);
      @(negedge clk);
    end
    while (u_strobe.cycle < u_strobe.last_fs[0] + 1500) @(negedge clk);
    flip_follow_enable = 1'b0;
    wait_bus;
    while (u_apb.busy) @(posedge clk);
    @(negedge clk);
    $display("cycle %0d: reset in frame %0d of port 0, position %0d of a round of %0d", tb_cycle,
             u_model.frame_num[0], u_model.frame_num[0] % period, period);
    rst_n = 1'b0;
    for (p = 0; p < nports; p = p + 1) u_strobe.stop_port(p);
    repeat (17) @(negedge clk);
    rst_n = 1'b1;

    // traffic again on the same tables, once the block has left reset
    repeat (20) @(posedge clk);
    flip_follow_enable = 1'b1;
    start_strobes(1'b0, 0);
    wait_init;
    for (p = 0; p < ports; p = p + 1) begin
      rounds_table(p, 38000);
      enable_onus(p, NONU);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (ports > 1) commit_admitted(1);
    join
    u_model.clear_statistics;
    run_frames(0, frames);
    for (p = 0; p < ports; p = p + 1) begin
      rounds_print(p);
      check_port(p, frames - 1, 0);
      tb_check(u_model.rounds_first_start[p] && u_model.rounds_first_period[p] == 1,
               $sformatf("port %0d: the first job after reset started %0s round of P = %0d", p,
                         u_model.rounds_first_start[p] ? "a" : "no", u_model.rounds_first_period[p]));
      tb_check(u_model.rounds_rises[p] >= 1, $sformatf("port %0d: P never rose after the reset", p));
    end
  end
endtask

// run one test of this file
task automatic run_rounds_test(input string name);
  begin
    if (name == "rounds_p_change") test_rounds_p_change;
    else if (name == "rounds_window_hold") test_rounds_window_hold;
    else if (name == "rounds_engine_reset") test_rounds_engine_reset;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
