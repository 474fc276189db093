// Top-level quiet-window, PLOAM and poll tests

// Cut-off offsets from the frame start. The window check ends at most 143 cycles after the job
// starts, so the first cut-off finds the job queued or in its check, and the second finds it in
// pass 2 or 3.
localparam integer WIN_CUT_IN_CHECK = 40;
localparam integer WIN_CUT_IN_JOB = 2600;

// event codes of the windows and the fallback
localparam [15:0] WIN_EVENTS = (16'd1 << LR_EV_FALLBACK) | (16'd1 << LR_EV_QW_REJECT) |
    (16'd1 << LR_EV_QW_DONE) | (16'd1 << LR_EV_PLOAM_DONE);

// names of the tests in this file
function automatic bit win_test_known(input string name);
  win_test_known = (name == "polls" || name == "windows" || name == "qwn_discarded_request" ||
                    name == "win_ranging" || name == "win_ploam");
endfunction

// Report polls of idle allocations with several intervals. A poll is a one-word grant with the
// report request, so an idle allocation of interval PI is granted exactly every PI frames. Two
// assured allocations have a maximum rate equal to their assured rate, so their polls count
// against the assured rate.
task automatic test_polls;
  integer i;
  integer k;
  integer n;
  integer slot;
  integer seen_total;
  integer alloc;
  integer granted_alloc;
  integer interval[0:9];
  integer last_frame[0:9];
  integer polls[0:9];
  integer wrong;
  reg [LR_GD_W-1:0] descriptor;
  begin
    if (frames == 0) frames = 40;
    interval[0] = 1;
    interval[1] = 2;
    interval[2] = 3;
    interval[3] = 5;
    interval[4] = 8;
    interval[5] = 13;
    interval[6] = 0;
    interval[7] = 4;
    interval[8] = 2;
    interval[9] = 3;
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 38000, 1, 64, 3);

    // idle allocations with intervals, one traffic-monitored, and saturated neighbours
    for (i = 0; i < 8; i = i + 1) begin
      write_entry(0, i, ctrl_word((i % 2 == 0) ? 2 : 3, (i == 7) ? 1 : 0, i, i % 4, 0, 4, interval[i]), 0, 0,
                  38880);
      traffic_mode[i] = MODE_IDLE;
      write_entry(0, 8 + i, ctrl_word(3, 0, i, i % 4, 0, 2, 8), 0, 0, 38880);
      traffic_mode[8+i] = MODE_SATURATED;
      traffic_rate[8+i] = SATURATED_RATE;
    end
    write_entry(0, 16, ctrl_word(1, 0, 8, 0, 0, 0, interval[8]), 0, 100, 100);
    traffic_mode[16] = MODE_IDLE;
    write_entry(0, 17, ctrl_word(1, 0, 9, 1, 0, 0, interval[9]), 0, 50, 50);
    traffic_mode[17] = MODE_IDLE;
    enable_onus(0, 10);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 4);

    // gaps between the grants of each idle allocation
    for (i = 0; i < 10; i = i + 1) begin
      last_frame[i] = -1;
      polls[i] = 0;
    end
    wrong = 0;
    seen_total = g_port[0].u_dn.used_total;
    for (n = 0; n < frames; n = n + 1) begin
      wait_frames(0, 1);
      while (seen_total < g_port[0].u_dn.used_total) begin
        slot = seen_total % g_port[0].u_dn.RING;
        seen_total = seen_total + 1;
        for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
          descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
          granted_alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
          alloc = (granted_alloc < 8) ? granted_alloc : ((granted_alloc == 16) ? 8 : ((granted_alloc == 17) ? 9 : -1));
          if (alloc >= 0 && descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0) begin
            if (descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 1 || !descriptor[LR_GD_RREQ]) wrong = wrong + 1;
            if (last_frame[alloc] >= 0 && g_port[0].u_dn.used_frame[slot] - last_frame[alloc] != interval[alloc]) begin
              $display("allocation %0d polled in frames %0d and %0d, interval %0d", granted_alloc, last_frame[alloc],
                       g_port[0].u_dn.used_frame[slot], interval[alloc]);
              wrong = wrong + 1;
            end
            last_frame[alloc] = g_port[0].u_dn.used_frame[slot];
            polls[alloc] = polls[alloc] + 1;
          end
        end
      end
    end
    for (i = 0; i < 10; i = i + 1) begin
      $display("allocation %0d, interval %0d: %0d polls in %0d frames", (i < 8) ? i : i + 8, interval[i], polls[i],
               frames);
      if (interval[i] == 0 || i == 7) tb_check(polls[i] == 0, $sformatf("allocation %0d was polled", i));
      else tb_check(polls[i] >= frames / interval[i] - 1 && polls[i] <= frames / interval[i] + 1,
                    $sformatf("allocation %0d: %0d polls in %0d frames at interval %0d", i, polls[i], frames,
                              interval[i]));
    end
    tb_check(wrong == 0, $sformatf("%0d poll grants of the wrong size or interval", wrong));
    check_port(0, frames + 2, 0);
  end
endtask

// queue a quiet window on port 0
task automatic push_window(input integer start, input integer length, input integer alloc);
  begin
    reg_write(port_reg(0, LR_P_QW_START), start);
    reg_write(port_reg(0, LR_P_QW_LENGTH), length);
    reg_write(port_reg(0, LR_P_QW_PUSH), alloc);
  end
endtask

// push windows in the quiet part of a frame, well before the next frame start
task automatic quiet_point;
  begin
    wait_frames(0, 1);
    while (u_strobe.cycle < u_strobe.last_fs[0] + frame_cycles / 2) @(negedge clk);
  end
endtask

// Quiet windows at the frame start and end, over anchor clusters at mid-frame, two in one
// frame, one rejected for want of space, and one taken by a job whose map is discarded. A
// spread-8 allocation gives a 24-word cluster in every eighth and saturated best-effort
// allocations fill the rest of the frame, so every window meets bursts and clusters. The
// early cut-off comes in pass 2 or 3 of the job that took the window, because a map job of
// one port is planned about 4,200 cycles after its start and a later cut-off finds the map
// complete and uses it.
task automatic test_windows;
  integer i;
  integer windows;
  integer fallbacks;
  integer rejects;
  reg [31:0] value;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 36000, 1, 64, 3);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 3, 0, 0), 80, 0, 80);
    for (i = 1; i < 64; i = i + 1) begin
      write_entry(0, i, ctrl_word(3, 0, i % 32, (i % 32) % 4, 0, 1 + i % 5, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
    end
    enable_onus(0, 32);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 3);
    windows = g_port[0].u_dn.windows_seen;

    // serial-number windows at the frame start and the frame end
    quiet_point;
    push_window(0, 300, 40);
    run_frames(0, 3);
    quiet_point;
    push_window(LR_FRAME_WORDS - 300, 300, 41);
    run_frames(0, 3);
    tb_check(g_port[0].u_dn.windows_seen == windows + 2, $sformatf("%0d windows seen of 2",
                                                                    g_port[0].u_dn.windows_seen - windows));

    // ranging windows over the clusters of eighths 4 and 1, then two in one frame
    quiet_point;
    push_window(19400, 600, 42);
    run_frames(0, 3);
    quiet_point;
    push_window(4800, 30, 43);
    push_window(4870, 100, 44);
    run_frames(0, 3);
    tb_check(g_port[0].u_dn.windows_seen == windows + 5, $sformatf("%0d windows seen of 5",
                                                                    g_port[0].u_dn.windows_seen - windows));

    // a window larger than the space that CAPACITY leaves is rejected
    rejects = u_model.mq_rejects[0];
    quiet_point;
    push_window(10000, 2850, 45);
    run_frames(0, 3);
    tb_check(u_model.mq_rejects[0] == rejects + 1, "the oversized window was not rejected by the model");
    tb_check(g_port[0].u_dn.windows_seen == windows + 5, "the rejected window reached a used map");

    // a window and a PLOAM request taken by a job whose map is discarded
    quiet_point;
    push_window(25000, 200, 46);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 5);
    fallbacks = u_model.fallback_maps[0];
    wait_frames(0, 1);
    u_strobe.early_cutoff(0, WIN_CUT_IN_JOB);
    $display("cycle %0d: port 0 cut off %0d cycles after its frame start, in the job that took the window",
             tb_cycle, WIN_CUT_IN_JOB);
    wait_frames(0, 1);
    tb_check(u_model.fallback_maps[0] == fallbacks + 1, "the early cut-off gave no fallback map");
    tb_check(g_port[0].u_dn.windows_seen == windows + 5, "the window of the discarded map was counted");
    run_frames(0, 2);
    tb_check(g_port[0].u_dn.windows_seen == windows + 6, "the window of the discarded map was not offered again");

    // every request has left its queue
    while (u_strobe.cycle < u_strobe.last_fs[0] + co_offset + 100) @(negedge clk);
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value == 0, $sformatf("REQ_STATUS reads %h after every request was used", value));
    check_port(0, 20, 1);
  end
endtask

// Port 0 with a spread-8 fixed allocation on ONU 0, whose 24-word clusters sit at every eighth,
// and saturated best-effort allocations on 32 ONUs. Window events go to the model's event queue,
// and the tests drain the queue themselves at the points they check, with the background reader off.
task automatic win_setup(input integer capacity);
  integer i;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, capacity, 1, 64, 3);
    queue_access(1'b1, port_reg(0, LR_P_EVENT_EN), WIN_EVENTS);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 3, 0, 0), 80, 0, 80);
    for (i = 1; i < 64; i = i + 1) begin
      write_entry(0, i, ctrl_word(3, 0, i % 32, (i % 32) % 4, 0, 1 + i % 5, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
    end
    enable_onus(0, 32);
    traffic_epoch = traffic_epoch + 1;
    u_model.mq_offer_events = 1'b1;
    evq_reader_on[0] = 1'b0;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 3);
  end
endtask

// wait for the next cut-off of port 0, then a few cycles for the decision to apply
task automatic win_wait_cutoff;
  integer target;
  begin
    target = u_strobe.co_count[0] + 1;
    while (u_strobe.co_count[0] < target) @(posedge clk);
    repeat (40) @(posedge clk);
  end
endtask

// events of one code read so far on port 0, after draining the queue
task automatic win_events_read(input [3:0] code, output integer count);
  integer drained;
  bit overflow;
  begin
    wait_bus;
    events_drain(0, 1'b0, drained, overflow);
    tb_check(!overflow, "port 0: event queue overflow");
    count = u_model.evq_read[code];
  end
endtask

// Push a window and a PLOAM request, let the job of the next frame take them, cut that frame
// off early at one of three points, and require both requests back in the queue with no done
// event, a fallback map with its event, and then one used map that carries the window and the
// done events. mode 0 cuts off while the job is queued or in its window check, 1 in pass 2 or 3
// and 2 during a slow emission of the complete map.
task automatic win_discard_case(input integer mode, input integer window_alloc, input integer ploam_alloc,
                                input integer start);
  integer fallbacks;
  integer windows;
  integer transfers;
  integer done_before;
  integer ploam_before;
  integer done_count;
  integer ploam_count;
  integer fallback_events;
  reg [31:0] value;
  begin
    quiet_point;
    push_window(start, 200, window_alloc);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), ploam_alloc);
    win_events_read(LR_EV_QW_DONE, done_before);
    win_events_read(LR_EV_PLOAM_DONE, ploam_before);
    fallback_events = u_model.evq_read[LR_EV_FALLBACK];
    fallbacks = u_model.fallback_maps[0];
    windows = g_port[0].u_dn.windows_seen;
    wait_frames(0, 1);
    if (mode == 0) begin
      u_strobe.early_cutoff(0, WIN_CUT_IN_CHECK);
      $display("cycle %0d: port 0 cut off %0d cycles after its frame start, job queued or in its window check",
               tb_cycle, WIN_CUT_IN_CHECK);
    end else if (mode == 1) begin
      u_strobe.early_cutoff(0, WIN_CUT_IN_JOB);
      $display("cycle %0d: port 0 cut off %0d cycles after its frame start, in pass 2 or 3", tb_cycle,
               WIN_CUT_IN_JOB);
    end else begin
      ready_percent[0] = 3;
      transfers = grant_transfers[0];
      while (grant_transfers[0] < transfers + 4) @(posedge clk);
      u_strobe.early_cutoff(0, 0);
      $display("cycle %0d: port 0 cut off while the map with the window is sent", tb_cycle);
    end
    win_wait_cutoff;
    ready_percent[0] = 100;

    // both requests are back in the queue and nothing is done
    tb_check(u_model.fallback_maps[0] == fallbacks + 1, $sformatf("case %0d: the early cut-off gave %0d fallback maps",
                                                                  mode, u_model.fallback_maps[0] - fallbacks));
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    $display("cycle %0d: REQ_STATUS %h after the discarded map", tb_cycle, value);
    tb_check(value[2:0] == 1 && value[6:4] == 0 && value[10:8] == 1 && value[14:12] == 0,
             $sformatf("case %0d: REQ_STATUS %h after the discarded map, one waiting window and PLOAM request expected",
                       mode, value));
    win_events_read(LR_EV_QW_DONE, done_count);
    win_events_read(LR_EV_PLOAM_DONE, ploam_count);
    tb_check(done_count == done_before && ploam_count == ploam_before,
             $sformatf("case %0d: %0d QW_DONE and %0d PLOAM_DONE read after the discarded map", mode,
                       done_count - done_before, ploam_count - ploam_before));
    tb_check(u_model.evq_read[LR_EV_FALLBACK] == fallback_events + 1,
             $sformatf("case %0d: %0d fallback events read", mode, u_model.evq_read[LR_EV_FALLBACK] - fallback_events));

    // the next job takes them again and its map is used
    win_wait_cutoff;
    tb_check(g_port[0].u_dn.windows_seen == windows + 1,
             $sformatf("case %0d: %0d windows in used maps after the re-offer, 1 expected", mode,
                       g_port[0].u_dn.windows_seen - windows));
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value == 0, $sformatf("case %0d: REQ_STATUS %h after the used map", mode, value));
    win_events_read(LR_EV_QW_DONE, done_count);
    win_events_read(LR_EV_PLOAM_DONE, ploam_count);
    tb_check(done_count == done_before + 1 && ploam_count == ploam_before + 1,
             $sformatf("case %0d: %0d QW_DONE and %0d PLOAM_DONE read after the used map", mode,
                       done_count - done_before, ploam_count - ploam_before));
  end
endtask

// A window and a PLOAM request taken by a job whose map is discarded, at three points of the
// job, are offered again to the next job and raise their done events only with the used map.
task automatic test_qwn_discarded_request;
  begin
    win_setup(36000);
    win_discard_case(0, 40, 5, 12000);
    win_discard_case(1, 41, 6, 25000);
    win_discard_case(2, 42, 7, 30000);
    events_settle(0);
    tb_check(g_port[0].u_dn.window_faults == 0, "the framer found bursts in quiet windows");
    check_port(0, 10, 3);
  end
endtask

// print the descriptors of one allocation in the latest used map of port 0
task automatic win_show_alloc(input integer alloc, input string label);
  integer slot;
  integer k;
  reg [LR_GD_W-1:0] descriptor;
  begin
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      if (descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] == alloc && descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0)
        $display("%s: frame %0d allocation %0d at word %0d, %0d words, PLOAM %0d", label,
                 g_port[0].u_dn.used_frame[slot], alloc, descriptor[LR_GD_START_LSB+:LR_WORD_W],
                 descriptor[LR_GD_SIZE_LSB+:LR_WORD_W], descriptor[LR_GD_PLOAM]);
    end
  end
endtask

// push one window, run until two maps were used after it, and count its windows and events
task automatic win_step(input integer start, input integer length, input integer alloc, input bit accepted,
                        input string label);
  integer windows;
  integer rejects;
  integer done_before;
  integer reject_before;
  integer count;
  begin
    windows = g_port[0].u_dn.windows_seen;
    rejects = u_model.mq_rejects[0];
    win_events_read(LR_EV_QW_DONE, done_before);
    win_events_read(LR_EV_QW_REJECT, reject_before);
    quiet_point;
    push_window(start, length, alloc);
    $display("cycle %0d: %s, words %0d to %0d", tb_cycle, label, start, start + length - 1);
    wait_frames(0, 1);
    win_wait_cutoff;
    win_show_alloc(0, label);
    win_wait_cutoff;
    tb_check(g_port[0].u_dn.windows_seen == windows + (accepted ? 1 : 0),
             $sformatf("%s: %0d windows in used maps", label, g_port[0].u_dn.windows_seen - windows));
    tb_check(u_model.mq_rejects[0] == rejects + (accepted ? 0 : 1),
             $sformatf("%s: the model rejected %0d windows", label, u_model.mq_rejects[0] - rejects));
    win_events_read(LR_EV_QW_DONE, count);
    tb_check(count == done_before + (accepted ? 1 : 0), $sformatf("%s: %0d QW_DONE read", label, count - done_before));
    win_events_read(LR_EV_QW_REJECT, count);
    tb_check(count == reject_before + (accepted ? 0 : 1),
             $sformatf("%s: %0d QW_REJECT read", label, count - reject_before));
  end
endtask

// Ranging windows where interval-one fixed grants must fit. A spread-8 allocation has a
// 1,000-word cluster at every eighth and eight allocations have regular fixed grants, all of
// which the framer checks in every frame, while saturated best-effort allocations fill the
// rest of CAPACITY. Windows move the clusters before and after them, sit at the frame start
// and end, come two in one frame, and one is rejected because the cluster it moves would
// pass the frame end.
task automatic test_win_ranging;
  integer i;
  integer windows;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 31000, 1, 64, 3);
    queue_access(1'b1, port_reg(0, LR_P_EVENT_EN), WIN_EVENTS);
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 3, 0, 0), 8 * 986, 0, 8 * 986);
    for (i = 1; i < 9; i = i + 1) write_entry(0, i, ctrl_word(0, 0, i, i % 4, 0, 0, 0), 300, 0, 300);
    for (i = 9; i < 64; i = i + 1) begin
      write_entry(0, i, ctrl_word(3, 0, 9 + i % 23, (9 + i % 23) % 4, 0, 1 + i % 5, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
    end
    enable_onus(0, 32);
    traffic_epoch = traffic_epoch + 1;
    u_model.mq_offer_events = 1'b1;
    evq_reader_on[0] = 1'b0;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 3);
    win_show_alloc(0, "no window");
    windows = g_port[0].u_dn.windows_seen;

    win_step(19000, 2000, 50, 1'b1, "ranging window over eighth 4, cluster before it");
    win_step(0, 2000, 51, 1'b1, "ranging window at the frame start, cluster after it");
    win_step(LR_FRAME_WORDS - 2000, 2000, 52, 1'b1, "ranging window at the frame end");
    win_step(31000, 7000, 53, 1'b0, "ranging window that moves the cluster of eighth 7 past the frame end");

    // two windows around the cluster of eighth 2, which moves past the second
    quiet_point;
    push_window(9000, 600, 54);
    push_window(10300, 700, 55);
    run_frames(0, 3);
    win_show_alloc(0, "two windows around eighth 2");
    tb_check(g_port[0].u_dn.windows_seen == windows + 5,
             $sformatf("%0d windows in used maps, 5 expected", g_port[0].u_dn.windows_seen - windows));

    events_settle(0);
    $display("port 0: %0d grants checked against quiet windows, %0d window faults",
             g_port[0].u_dn.window_grants_checked, g_port[0].u_dn.window_faults);
    tb_check(g_port[0].u_dn.window_grants_checked > 0, "no grant was checked against a quiet window");
    tb_check(g_port[0].u_dn.window_faults == 0, "the framer found bursts in quiet windows");
    check_port(0, 15, 0);
  end
endtask

// find the PLOAM descriptor of an allocation in the latest used map of port 0
task automatic win_find_ploam(input integer alloc, output integer found, output integer in_window,
                              output integer words);
  integer slot;
  integer k;
  integer w;
  integer start;
  integer size;
  reg [LR_GD_W-1:0] descriptor;
  begin
    found = 0;
    in_window = 0;
    words = 0;
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      start = descriptor[LR_GD_START_LSB+:LR_WORD_W];
      size = descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
      if (descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] == alloc && size != 0) begin
        words = words + size;
        if (descriptor[LR_GD_PLOAM]) begin
          found = found + 1;
          for (w = 0; w < g_port[0].u_dn.ctx_qw_count; w = w + 1)
          if (start == g_port[0].u_dn.ctx_qw_start[w] && size == g_port[0].u_dn.ctx_qw_length[w])
            in_window = in_window + 1;
        end
      end
    end
  end
endtask

// Run to the cut-off of the map that the next job builds, then drain the events and require
// the given numbers of new QW_DONE and PLOAM_DONE events.
task automatic win_expect_done(input integer windows, input integer ploams, input string label);
  integer done_before;
  integer ploam_before;
  integer count;
  begin
    win_events_read(LR_EV_QW_DONE, done_before);
    win_events_read(LR_EV_PLOAM_DONE, ploam_before);
    wait_frames(0, 1);
    win_wait_cutoff;
    win_events_read(LR_EV_QW_DONE, count);
    tb_check(count == done_before + windows, $sformatf("%s: %0d QW_DONE read, %0d expected", label,
                                                       count - done_before, windows));
    win_events_read(LR_EV_PLOAM_DONE, count);
    tb_check(count == ploam_before + ploams, $sformatf("%s: %0d PLOAM_DONE read, %0d expected", label,
                                                       count - ploam_before, ploams));
  end
endtask

// PLOAM grants outside a window, in the regular bursts of a saturated, an idle and an assured
// allocation, and inside a window, each followed by its done event from the map that carried
// it. A request for a disabled ONU is dropped with PLOAM_DROPPED by the next used map, a second
// request for the same allocation waits for the next job, and a window is sent while ONU 0,
// which its descriptor names, is disabled.
task automatic test_win_ploam;
  integer i;
  integer found;
  integer in_window;
  integer words;
  reg [31:0] value;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 36000, 1, 64, 3);
    queue_access(1'b1, port_reg(0, LR_P_EVENT_EN), WIN_EVENTS | (16'd1 << 11));
    write_entry(0, 0, ctrl_word(0, 0, 0, 0, 3, 0, 0), 80, 0, 80);
    write_entry(0, 1, ctrl_word(1, 0, 1, 1, 0, 0, 0), 0, 200, 400);
    traffic_mode[1] = MODE_SATURATED;
    traffic_rate[1] = SATURATED_RATE;
    write_entry(0, 2, ctrl_word(3, 0, 2, 2, 0, 4, 0), 0, 0, 2000);
    traffic_mode[2] = MODE_IDLE;
    for (i = 3; i < 48; i = i + 1) begin
      write_entry(0, i, ctrl_word(3, 0, i % 24, (i % 24) % 4, 0, 1 + i % 5, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
    end
    enable_onus(0, 24);
    traffic_epoch = traffic_epoch + 1;
    u_model.mq_offer_events = 1'b1;
    evq_reader_on[0] = 1'b0;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 3);

    // outside a window: saturated best-effort, idle best-effort and assured allocations
    quiet_point;
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 10);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 2);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 1);
    win_expect_done(0, 3, "PLOAM grants in regular bursts");
    for (i = 0; i < 3; i = i + 1) begin
      win_find_ploam((i == 0) ? 10 : ((i == 1) ? 2 : 1), found, in_window, words);
      $display("allocation %0d: %0d PLOAM descriptors, %0d words in the map", (i == 0) ? 10 : ((i == 1) ? 2 : 1), found,
               words);
      tb_check(found == 1 && in_window == 0 && words >= LR_PLOAM_WORDS,
               $sformatf("PLOAM grant %0d: %0d PLOAM descriptors of %0d words", i, found, words));
    end

    // inside a window, and a window and a PLOAM request of one allocation in one map
    quiet_point;
    push_window(20000, 300, 11);
    win_expect_done(1, 0, "PLOAM grant in a window");
    win_find_ploam(11, found, in_window, words);
    tb_check(found == 1 && in_window == 1, $sformatf("window grant: %0d PLOAM descriptors, %0d in the window", found,
                                                     in_window));
    quiet_point;
    push_window(LR_FRAME_WORDS - 400, 400, 12);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 12);
    win_expect_done(1, 1, "window and PLOAM request of one allocation");
    win_find_ploam(12, found, in_window, words);
    tb_check(found == 2 && in_window == 1, $sformatf("allocation 12: %0d PLOAM descriptors, %0d in the window", found,
                                                     in_window));

    // two requests for one allocation take two jobs
    quiet_point;
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 13);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 13);
    win_expect_done(0, 1, "first of two PLOAM requests for one allocation");
    win_expect_done(0, 1, "second of two PLOAM requests for one allocation");

    // a request for a disabled ONU is dropped by the next used map
    quiet_point;
    set_onu(0, 20, 1'b0);
    reg_write(port_reg(0, LR_P_PLOAM_PUSH), 20);
    win_expect_done(0, 0, "PLOAM request for a disabled ONU");
    tb_check(u_model.evq_read[11] == 1, $sformatf("%0d PLOAM_DROPPED read for the disabled ONU", u_model.evq_read[11]));
    reg_read(port_reg(0, LR_P_REQ_STATUS), value);
    tb_check(value == 0, $sformatf("REQ_STATUS %h after the request of ONU 20 was dropped", value));
    quiet_point;
    set_onu(0, 20, 1'b1);
    win_expect_done(0, 0, "no PLOAM grant after the ONU is enabled again");

    // a window descriptor names ONU 0 and is kept while ONU 0 is disabled
    quiet_point;
    set_onu(0, 0, 1'b0);
    push_window(15000, 200, 14);
    win_expect_done(1, 0, "window with ONU 0 disabled");
    win_find_ploam(14, found, in_window, words);
    tb_check(found == 1 && in_window == 1, $sformatf("window with ONU 0 disabled: %0d PLOAM descriptors, %0d in the window",
                                                     found, in_window));
    quiet_point;
    set_onu(0, 0, 1'b1);

    events_settle(0);
    tb_check(g_port[0].u_dn.window_faults == 0, "the framer found bursts in quiet windows");
    check_port(0, 15, 0);
  end
endtask

// run one test of this file
task automatic run_win_test(input string name);
  begin
    if (name == "polls") test_polls;
    else if (name == "windows") test_windows;
    else if (name == "qwn_discarded_request") test_qwn_discarded_request;
    else if (name == "win_ranging") test_win_ranging;
    else if (name == "win_ploam") test_win_ploam;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
