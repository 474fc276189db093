// Top-level tests of the map limits and of commits beside the map job

// names of the tests in this file
function automatic bit reduced_test_known(input string name);
  reduced_test_known = (name == "rd_admission_limits" || name == "rd_window_budget" ||
                        name == "rd_commit_slices");
endfunction

// read back the result of the last commit of a port
task automatic rd_commit_result(input integer p, output integer result, output integer rule);
  reg [31:0] status;
  reg [31:0] detail;
  begin
    reg_read(port_reg(p, LR_P_COMMIT_STATUS), status);
    reg_read(port_reg(p, LR_P_COMMIT_DETAIL), detail);
    result = status[5:4];
    rule = detail[3:0];
  end
endtask

// invalidate every entry of port 0 below a bound
function automatic void rd_clear_entries(input integer count);
  integer i;
  begin
    for (i = 0; i < count && i < NALLOC; i = i + 1) write_entry(0, i, 32'd0, 0, 0, 0);
  end
endfunction

// commit a table of port 0 that the admission rules must reject with one rule
task automatic rd_expect_reject(input string label, input integer rule, inout integer faults);
  integer result;
  integer got_rule;
  begin
    commit(0);
    rd_commit_result(0, result, got_rule);
    $display("cycle %0d: %s: RESULT %0d RULE %0d, expected RESULT 2 RULE %0d (model rule %0d)", tb_cycle, label,
             result, got_rule, rule, u_model.exp_rule[0]);
    tb_check(u_model.exp_rule[0] == rule, $sformatf("%s: the model gives rule %0d, not %0d", label,
                                                   u_model.exp_rule[0], rule));
    if (result != 2 || got_rule != rule) faults = faults + 1;
    tb_check(result == 2 && got_rule == rule, $sformatf("%s: RESULT %0d RULE %0d, expected RESULT 2 RULE %0d", label,
                                                       result, got_rule, rule));
    run_frames(0, 2);
  end
endtask

// Admission at the build's own limits. Spread-8 fixed allocations of 8 words, one per ONU, each
// take 9 descriptors and 8 bursts besides the 8 anchor clusters. Enough of them pass NGRANT
// (RULE 8), fewer pass only NBURST (RULE 9). Then assured allocations on NBURST - 17 ONUs and one
// spread-8 allocation on another ONU leave a room of one burst, and a window of 100 words, which
// needs two, must be rejected.
task automatic test_rd_admission_limits;
  integer i;
  integer grants_case;
  integer bursts_case;
  integer assured_onus;
  integer faults;
  integer earlier;
  integer count;
  integer windows;
  integer rejects;
  begin
    faults = 0;
    grants_case = (NGRANT - 8) / 9 + 3;
    bursts_case = (NBURST - 8) / 8 + 1;
    assured_onus = NBURST - 17;
    cl_port0_up(36000);
    enable_onus(0, NONU);

    // too many descriptors
    $display("step 1: %0d spread-8 allocations, G + C = %0d against NGRANT %0d", grants_case, 9 * grants_case + 8,
             NGRANT);
    for (i = 0; i < grants_case; i = i + 1) write_entry(0, i, ctrl_word(0, 0, i, i % 4, 3, 0, 0), 8, 0, 8);
    rd_expect_reject("step 1", 8, faults);

    // too many bursts
    quiet_point;
    rd_clear_entries(grants_case);
    $display("step 2: %0d spread-8 allocations, G + C = %0d, B + C = %0d against NBURST %0d", bursts_case,
             9 * bursts_case + 8, 8 * bursts_case + 8, NBURST);
    for (i = 0; i < bursts_case; i = i + 1) write_entry(0, i, ctrl_word(0, 0, i, i % 4, 3, 0, 0), 8, 0, 8);
    rd_expect_reject("step 2", 9, faults);

    // room of one burst
    quiet_point;
    rd_clear_entries(grants_case);
    for (i = 0; i < assured_onus; i = i + 1) begin
      write_entry(0, i, ctrl_word(1, 0, i, i % 4, 0, 0, 4), 0, 40, 40);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = 400;
    end
    write_entry(0, assured_onus, ctrl_word(0, 0, assured_onus, assured_onus % 4, 3, 0, 0), 16, 0, 16);
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    $display("step 3: %0d assured ONUs and a spread-8 allocation, room %0d descriptors and %0d bursts",
             assured_onus, u_model.mq_room_grants[0], u_model.mq_room_bursts[0]);
    tb_check(u_model.mq_room_bursts[0] == 1, $sformatf("the model leaves a room of %0d bursts, 1 expected",
                                                      u_model.mq_room_bursts[0]));
    u_model.clear_statistics;
    run_frames(0, 2);
    windows = g_port[0].u_dn.windows_seen;
    rejects = u_model.mq_rejects[0];
    cl_events_read(0, LR_EV_QW_REJECT, earlier);
    quiet_point;
    push_window(10000, 100, 3);
    cl_next_cutoff;
    cl_events_read(0, LR_EV_QW_REJECT, count);
    $display("cycle %0d: step 3: %0d QW_REJECT read, %0d windows in used maps", tb_cycle, count - earlier,
             g_port[0].u_dn.windows_seen - windows);
    tb_check(u_model.mq_rejects[0] == rejects + 1, "the model did not reject the window");
    if (count != earlier + 1 || g_port[0].u_dn.windows_seen != windows) faults = faults + 1;
    tb_check(count == earlier + 1, $sformatf("%0d QW_REJECT read for a window without room, 1 expected",
                                             count - earlier));
    tb_check(g_port[0].u_dn.windows_seen == windows, "a window without room reached a used map");
    run_frames(0, 2);
    $display("admission at the build limits: %0d of 3 steps wrong", faults);
    events_settle(0);
    check_port(0, 4, 0);
  end
endtask

// Two spread-8 fixed allocations and NBURST - 28 fixed allocations on ONUs of their own leave a
// room of exactly four bursts, two windows. Best-effort allocations on the other ONUs report
// full queues, and two windows are pushed after every cut-off when the queue has room for them.
// Each job must keep two descriptors and two bursts for every window it takes.
task automatic test_rd_window_budget;
  integer i;
  integer k;
  integer fixed_onus;
  integer next;
  integer onu;
  integer windows;
  integer pushed;
  integer skipped;
  integer maps;
  integer first_eighth;
  integer second_eighth;
  reg [31:0] value;
  begin
    if (frames == 0) frames = 16;
    fixed_onus = NBURST - 28;
    cl_port0_up(36000);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 3, 0, 0), 80, 0, 80);
    write_entry(0, 1, ctrl_word(0, 0, 1, 1, 3, 0, 0), 80, 0, 80);
    for (i = 0; i < fixed_onus; i = i + 1)
      write_entry(0, 2 + i, ctrl_word(0, 0, 2 + i, (2 + i) % 4, 0, 0, 0), 60, 0, 60);
    next = 2 + fixed_onus;
    for (onu = 2 + fixed_onus; onu < NONU; onu = onu + 1)
      for (k = 0; k < 2; k = k + 1) begin
        write_entry(0, next, ctrl_word(3, 0, onu, onu % 4, 0, 1 + next % 8, 8), 0, 0, 38880);
        traffic_mode[next] = MODE_SATURATED;
        traffic_rate[next] = SATURATED_RATE;
        next = next + 1;
      end
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    $display("port 0: %0d fixed ONUs, %0d best-effort allocations, room %0d descriptors and %0d bursts", fixed_onus,
             next - 2 - fixed_onus, u_model.mq_room_grants[0], u_model.mq_room_bursts[0]);
    tb_check(u_model.mq_room_bursts[0] == 4, $sformatf("the model leaves a room of %0d bursts, 4 expected",
                                                      u_model.mq_room_bursts[0]));
    u_model.clear_statistics;
    run_frames(0, 2);

    // two windows after each cut-off, in eighths apart from the clusters
    windows = g_port[0].u_dn.windows_seen;
    maps = u_model.compared_maps[0];
    pushed = 0;
    skipped = 0;
    for (i = 0; i < frames; i = i + 1) begin
      wait_frames(0, 1);
      while (u_strobe.cycle < u_strobe.last_fs[0] + co_offset + (frame_cycles - co_offset) / 4) @(negedge clk);
      reg_read(port_reg(0, LR_P_REQ_STATUS), value);
      if (value[2:0] > 2) begin
        skipped = skipped + 1;
      end else begin
        first_eighth = 1 + draw(3);
        second_eighth = 4 + draw(3);
        push_window(first_eighth * LR_EIGHTH_WORDS + 600 + draw(2000), 100 + draw(200), 2 + fixed_onus);
        push_window(second_eighth * LR_EIGHTH_WORDS + 600 + draw(2000), 100 + draw(200), 3 + fixed_onus);
        pushed = pushed + 2;
      end
    end
    run_frames(0, 4);
    $display("cycle %0d: %0d windows pushed, %0d pushes skipped with the queue full, %0d windows in %0d used maps",
             tb_cycle, pushed, skipped, g_port[0].u_dn.windows_seen - windows, u_model.compared_maps[0] - maps);
    tb_check(g_port[0].u_dn.windows_seen - windows >= 2, "no window reached a used map");
    events_settle(0);
    check_port(0, frames, 0);
  end
endtask

// one random entry of the commit test, on the ONUs below three quarters of the build's count
function automatic void rd_random_entry(input integer p, input integer i);
  integer onu;
  integer kind;
  integer fixed;
  integer assured;
  begin
    onu = draw((nonus * 3) / 4);
    kind = draw(16);
    if (kind == 0) begin
      write_entry(p, i, 32'd0, 0, 0, 0);
      traffic_mode[p*NALLOC+i] = MODE_IDLE;
    end else if (kind < 3) begin
      fixed = 8 + draw(33);
      write_entry(p, i, ctrl_word(0, 0, onu, onu % 4, 0, 0, 0), fixed, 0, fixed);
      traffic_mode[p*NALLOC+i] = MODE_IDLE;
    end else if (kind < 5) begin
      assured = 10 + draw(51);
      write_entry(p, i, ctrl_word(1, 0, onu, onu % 4, 0, 0, 4), 0, assured, assured + draw(200));
      traffic_mode[p*NALLOC+i] = MODE_ON_OFF;
    end else if (kind < 10) begin
      write_entry(p, i, ctrl_word(2, (draw(8) == 0) ? 1 : 0, onu, onu % 4, 0, 1 + draw(255), 4 + draw(5)), 0, 0,
                  100 + draw(1900));
      traffic_mode[p*NALLOC+i] = (draw(2) == 0) ? MODE_SATURATED : MODE_ON_OFF;
    end else begin
      write_entry(p, i, ctrl_word(3, 0, onu, onu % 4, 0, 1 + draw(255), 4 + draw(9)), 0, 0, 100 + draw(3900));
      traffic_mode[p*NALLOC+i] = (draw(2) == 0) ? MODE_SATURATED : MODE_ON_OFF;
    end
    traffic_rate[p*NALLOC+i] = 20 + draw((4 * 38000) / NALLOC);
  end
endfunction

// A random table on port 0 with its reports, and a COMMIT written 0 to 180 cycles after the
// port's frame start in every frame where the previous commit has ended, so that the admission
// scan and the fallback-build job run beside the map job and the report updates. The upstream
// framer offers reports of random allocations in every cycle that no record of a burst is due,
// so that report updates meet every pass 1. Each commit first changes a few random entries. The
// slice arbiter's checker watches every request.
task automatic test_rd_commit_slices;
  integer i;
  integer k;
  integer offset;
  integer done_offset;
  integer strobe;
  integer spread_at;
  integer histogram[0:3];
  begin
    if (frames == 0) frames = 16;
    bring_up(1'b0, 40);
    set_port(0, 38000, 1, 64, 3);
    for (i = 0; i < NALLOC; i = i + 1) rd_random_entry(0, i);
    spread_at = draw(NALLOC);
    write_entry(0, spread_at, ctrl_word(0, 0, 0, 0, 2, 0, 0), 40, 0, 40);
    traffic_mode[spread_at] = MODE_IDLE;
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    cl_commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 2);
    for (k = 0; k < 4; k = k + 1) histogram[k] = 0;
    cl_flood_one[0] = 1'b1;

    for (k = 0; k < frames; k = k + 1) begin
      for (i = 0; i < 4; i = i + 1) begin
        offset = draw(NALLOC);
        if (offset != spread_at) rd_random_entry(0, offset);
      end
      traffic_epoch = traffic_epoch + 1;
      wait_bus;

      // aim the COMMIT write at the next frame start plus the drawn offset
      wait_in_frame(0, frame_cycles / 2);
      strobe = u_strobe.next_fs[0];
      offset = draw(181);
      flip_follow_enable = 1'b0;
      cl_write_at(strobe, offset + 3, port_reg(0, LR_P_COMMIT), 32'd1, done_offset);
      flip_follow_enable = 1'b1;
      $display("cycle %0d: commit %0d of %0d written %0d cycles after the frame start (aimed at %0d)", tb_cycle,
               k + 1, frames, done_offset, offset);
      i = (done_offset < 0) ? 0 : ((done_offset > 183) ? 3 : 1 + done_offset / 92);
      histogram[i] = histogram[i] + 1;
      commit_wait(0);
      tb_check(u_model.exp_result[0] == 1, $sformatf("commit %0d rejected, rule %0d index %0d", k + 1,
                                                     u_model.exp_rule[0], u_model.exp_index[0]));
    end
    $display("commit writes: %0d before the frame start, %0d at 0 to 91 cycles, %0d at 92 to 183, %0d later",
             histogram[0], histogram[1], histogram[2], histogram[3]);
    tb_check(histogram[0] == 0 && histogram[3] == 0, "a COMMIT write missed the span after the frame start");
    cl_flood_one[0] = 1'b0;
    run_frames(0, 2);
    events_settle(0);
    check_port(0, 2 * frames, 0);
  end
endtask

// run one test of this file
task automatic run_reduced_test(input string name);
  begin
    if (name == "rd_admission_limits") test_rd_admission_limits;
    else if (name == "rd_window_budget") test_rd_window_budget;
    else if (name == "rd_commit_slices") test_rd_commit_slices;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
