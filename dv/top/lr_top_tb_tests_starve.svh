// Top-level tests of starved, stale and weighted sharing

localparam integer STARVE_FRAMES = 512;
localparam integer QUEUE_FULL = (1 << LR_OCC_W) - 1;
localparam integer DEFICIT_BOUND = (1 << 24) - 1;

// names of the tests in this file
function automatic bit starve_test_known(input string name);
  starve_test_known = (name == "share_starve" || name == "share_stale_quantum" || name == "share_capped_dba4" ||
                       name == "share_fail_limits" || name == "share_heavy_weights" ||
                       name == "share_full_credit" || name == "share_binding_max" || name == "share_random_class");
endfunction

// words of allocations 0 to 2 in every used map of port 0, by frame
reg starve_collect = 1'b0;
integer starve_words[0:3*STARVE_FRAMES-1];
integer starve_faults;
integer starve_jobs;
integer starve_period;
longint starve_deficit[0:2];

initial begin : starve_grants
  integer seen_total;
  integer slot;
  integer frame;
  integer k;
  integer alloc;
  reg [LR_GD_W-1:0] descriptor;
  seen_total = 0;
  forever begin
    @(negedge clk);
    while (seen_total < g_port[0].u_dn.used_total) begin
      slot = seen_total % g_port[0].u_dn.RING;
      seen_total = seen_total + 1;
      frame = g_port[0].u_dn.used_frame[slot];
      if (starve_collect && frame >= 0 && frame < STARVE_FRAMES) begin
        for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
          descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
          alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
          if (alloc < 3)
            starve_words[alloc*STARVE_FRAMES+frame] = starve_words[alloc*STARVE_FRAMES+frame] +
                descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
        end
      end
    end
  end
end

// Add up the model's faults of every map job of port 0, with its period and the largest deficits
// of both state copies. The model clears its count at the start of each job, so it is read as
// soon as the job count moves.
initial begin : starve_model
  integer k;
  integer i;
  forever begin
    @(negedge clk);
    if (starve_collect && u_model.rounds_jobs[0] > starve_jobs) begin
      starve_jobs = u_model.rounds_jobs[0];
      starve_faults = starve_faults + u_model.mr_faults;
      if (u_model.rounds_period[0] > starve_period) starve_period = u_model.rounds_period[0];
      for (i = 0; i < 3; i = i + 1)
        for (k = 0; k < 2; k = k + 1)
          if (u_model.st_def[(k*NPORT)*NALLOC+i] > starve_deficit[i]) starve_deficit[i] = u_model.st_def[(k*NPORT)*NALLOC+i];
    end
  end
end

// start counting grants and model faults from the next map job
task automatic starve_clear;
  integer i;
  begin
    for (i = 0; i < 3 * STARVE_FRAMES; i = i + 1) starve_words[i] = 0;
    for (i = 0; i < 3; i = i + 1) starve_deficit[i] = 0;
    starve_faults = 0;
    starve_period = 1;
    starve_jobs = u_model.rounds_jobs[0];
    starve_collect = 1'b1;
  end
endtask

// wait for the given cycle of the frame that port 0 is in
task automatic starve_wait_offset(input integer offset);
  begin
    while (u_strobe.cycle < u_strobe.last_fs[0] + offset) @(negedge clk);
  end
endtask

// set the queue of an allocation of port 0 and report it with the tag of the current frame
task automatic starve_report(input integer alloc, input integer words);
  begin
    g_port[0].u_up.queue_words[alloc] = words;
    g_port[0].u_up.inject_report(alloc, words, g_port[0].u_up.frame_number % 16);
  end
endtask

// Three best-effort allocations on a capacity of 3,000 words: allocation 0 of weight 1 alone on
// ONU 0, then allocations 1 and 2 of weight 100 on ONU 1. Allocation 0 reports 30,000 words, and
// three frames later 0, while allocation 1 reports 60,000 and allocation 2 reports 20,000 after
// every frame. Reports are injected after the records of the frame's map, a quarter of a frame
// after its start, so that the next job sees them. A demand-limited queue is served within 2P
// frames of its report, so allocation 2 must receive words in one of the 2P maps that follow each
// of its reports, and no deficit may reach its bound.
task automatic test_share_starve;
  integer i;
  integer f;
  integer k;
  integer first;
  integer last;
  integer offset;
  integer reports;
  integer late;
  integer first_late;
  integer gap;
  integer worst_gap;
  integer paid;
  integer received[0:2];
  bit served;
  begin
    if (frames == 0) frames = 32;
    offset = frame_cycles / 4;
    share_bring_up(1);
    set_port(0, 3000, 1, 1000, 10);
    write_entry(0, 0, ctrl_word(3, 0, 0, 1, 0, 1, 0), 0, 0, 38880);
    write_entry(0, 1, ctrl_word(3, 0, 1, 1, 0, 100, 0), 0, 0, 38880);
    write_entry(0, 2, ctrl_word(3, 0, 1, 1, 0, 100, 0), 0, 0, 38880);
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 2);
    starve_clear;

    // allocation 0 alone
    wait_frames(0, 1);
    starve_wait_offset(offset);
    starve_report(0, 30000);
    $display("cycle %0d: frame %0d, allocation 0 reports 30,000 words", tb_cycle, g_port[0].u_up.frame_number);
    run_frames(0, 3);

    // allocations 1 and 2 take over, and allocation 2 reports after every frame
    starve_wait_offset(offset);
    first = g_port[0].u_up.frame_number;
    starve_report(0, 0);
    starve_report(1, 60000);
    starve_report(2, 20000);
    $display("cycle %0d: frame %0d, allocation 0 reports 0, allocation 1 60,000 and allocation 2 20,000 words",
             tb_cycle, first);
    for (f = 1; f < frames; f = f + 1) begin
      wait_frames(0, 1);
      starve_wait_offset(offset);
      starve_report(2, 20000);
      if (f % 8 == 0)
        $display("cycle %0d: frame %0d, allocation 2 has %0d words queued, model period %0d, %0d model faults",
                 tb_cycle, g_port[0].u_up.frame_number, g_port[0].u_up.queue_words[2], starve_period, starve_faults);
    end
    last = g_port[0].u_up.frame_number;
    run_frames(0, 2 * starve_period + 2);
    starve_collect = 1'b0;

    // service of allocation 2 within 2P maps of each report
    reports = 0;
    late = 0;
    first_late = -1;
    for (f = first; f <= last; f = f + 1) begin
      served = 1'b0;
      for (k = f + 1; k <= f + 2 * starve_period && k < STARVE_FRAMES; k = k + 1)
        if (starve_words[2*STARVE_FRAMES+k] > 0) served = 1'b1;
      reports = reports + 1;
      if (!served) begin
        late = late + 1;
        if (first_late < 0) first_late = f;
      end
    end

    // words of each allocation from the first report of allocation 2, and its longest gap
    paid = 0;
    gap = 0;
    worst_gap = 0;
    for (i = 0; i < 3; i = i + 1) received[i] = 0;
    for (f = first + 1; f <= last + 2 * starve_period && f < STARVE_FRAMES; f = f + 1) begin
      for (i = 0; i < 3; i = i + 1) received[i] = received[i] + starve_words[i*STARVE_FRAMES+f];
      if (starve_words[2*STARVE_FRAMES+f] > 0) begin
        paid = paid + 1;
        gap = 0;
      end else begin
        gap = gap + 1;
        if (gap > worst_gap) worst_gap = gap;
      end
    end
    $display("port 0: maps of frames %0d to %0d: allocation 0 received %0d words, allocation 1 %0d and allocation 2 %0d, in %0d maps, longest run without a grant %0d maps, model period at most %0d",
             first + 1, last + 2 * starve_period, received[0], received[1], received[2], paid, worst_gap,
             starve_period);
    $display("port 0: largest model deficits %0d, %0d and %0d in 1/256 word (bound %0d), %0d model faults in %0d jobs",
             starve_deficit[0], starve_deficit[1], starve_deficit[2], DEFICIT_BOUND, starve_faults,
             starve_jobs);
    tb_check(late == 0, $sformatf("port 0: %0d of %0d reports of allocation 2 got no grant within 2P = %0d maps, the first from frame %0d",
                                  late, reports, 2 * starve_period, first_late));
    tb_check(starve_faults == 0, $sformatf("port 0: the model counted %0d values past their bound", starve_faults));
    check_port(0, last - first, 0);
  end
endtask

// Non-assured allocations k on ONU k mod NONU with maxima of 10 to 60 words and weights of 1 to
// 255, allocation 0 of weight 1. Allocation 0 alone reports a full queue for three frames, so the
// quantum of the class is formed with its weight only. Then every allocation reports a full
// queue, and the share window measures 64 frames after the warm-up.
task automatic test_share_stale_quantum;
  integer i;
  integer count;
  integer capacity;
  integer weight;
  integer maximum;
  integer warm;
  integer violations;
  begin
    count = (NALLOC > 64) ? 80 : 30;
    capacity = (NALLOC > 64) ? 2000 : 600;
    warm = 128;
    void'($value$plusargs("warm=%d", warm));
    share_ideal_selfcheck;
    share_bring_up(1);
    set_port(0, capacity, 1, 1000, 10);
    for (i = 0; i < NALLOC; i = i + 1) share_role[i] = ROLE_IDLE;
    for (i = 0; i < count; i = i + 1) begin
      weight = (i == 0) ? 1 : 1 + draw(255);
      maximum = 10 + draw(51);
      write_entry(0, i, ctrl_word(2, 0, i % NONU, 1, 0, weight, 8), 0, 0, maximum);
      share_role[i] = ROLE_SATURATED;
    end
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    $display("port 0: %0d non-assured allocations, capacity %0d, maxima 10 to 60 words, allocation 0 of weight 1",
             count, capacity);
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 2);

    // allocation 0 alone for three frames
    wait_frames(0, 1);
    starve_wait_offset(frame_cycles / 4);
    traffic_mode[0] = MODE_SATURATED;
    traffic_rate[0] = SATURATED_RATE;
    traffic_epoch = traffic_epoch + 1;
    starve_report(0, QUEUE_FULL);
    $display("cycle %0d: frame %0d, allocation 0 alone reports a full queue", tb_cycle, g_port[0].u_up.frame_number);
    run_frames(0, 3);

    // every allocation full
    starve_wait_offset(frame_cycles / 4);
    for (i = 0; i < count; i = i + 1) begin
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
      starve_report(i, QUEUE_FULL);
    end
    traffic_epoch = traffic_epoch + 1;
    $display("cycle %0d: frame %0d, every allocation reports a full queue", tb_cycle, g_port[0].u_up.frame_number);
    u_model.clear_statistics;
    share_window(1, 0, warm, (frames == 0) ? 64 : frames, 1'b1, violations);
  end
endtask

// Non-assured allocations k on ONU k mod NONU with weights of 1 to 255 and maxima of 1 to 120
// words, every queue full, a DBA cycle of four frames, and a capacity below the sum of the maxima,
// so that the maxima of some allocations bind and the others share the rest. The share window
// measures 64 DBA cycles from a DBA-cycle boundary.
task automatic test_share_capped_dba4;
  integer i;
  integer count;
  integer low;
  integer high;
  integer capacity;
  integer weight;
  integer maximum;
  integer maxima;
  integer violations;
  begin
    count = (NALLOC > 64) ? 100 : 40;
    low = (NALLOC > 64) ? 3000 : 1000;
    high = (NALLOC > 64) ? 13000 : 2500;
    share_ideal_selfcheck;
    share_bring_up(1);
    for (i = 0; i < NALLOC; i = i + 1) share_role[i] = ROLE_IDLE;
    maxima = 0;
    for (i = 0; i < count; i = i + 1) begin
      weight = 1 + draw(255);
      maximum = 1 + draw(120);
      maxima = maxima + maximum;
      write_entry(0, i, ctrl_word(2, 0, i % NONU, 1, 0, weight, 8), 0, 0, maximum);
      share_role[i] = ROLE_SATURATED;
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
      g_port[0].u_up.queue_words[i] = QUEUE_FULL;
    end

    // draw the capacity below the sum of the maxima
    if (maxima - 1 < high) high = maxima - 1;
    capacity = low + draw(high - low + 1);
    tb_check(capacity >= low && capacity < maxima,
             $sformatf("port 0: capacity %0d not below the maxima of %0d words", capacity, maxima));
    set_port(0, capacity, 4, 1000, 10);
    enable_onus(0, NONU);
    $display("port 0: %0d non-assured allocations, capacity %0d, maxima 1 to 120 words adding up to %0d, DBA cycle 4 frames",
             count, capacity, maxima);
    share_run(1, 4, 1'b1, violations);
  end
endtask

// Tables of the sharing rules: weights in rounds whose limits fail, a class of large total weight,
// and best effort paid its full credit. Port 0 alone, every sharing allocation saturated and no poll.
localparam integer RULES_FRAMES = 1024;
integer rules_map_words[0:RULES_FRAMES-1];
integer rules_map_overhead[0:RULES_FRAMES-1];

// Write the used maps of port 0 and the table to the file named by +share_dump=FILE, for the
// share audit script. No file is written without the plusarg.
integer rules_dump = 0;
initial begin : rules_dump_open
  string name;
  if ($value$plusargs("share_dump=%s", name)) begin
    rules_dump = $fopen(name, "w");
    tb_check(rules_dump != 0, $sformatf("share dump %s not opened", name));
  end
end

// add up the grant and overhead words of every used map of port 0, by frame
initial begin : rules_maps
  integer seen_total;
  integer slot;
  integer frame;
  integer k;
  integer onu;
  integer previous_onu;
  integer previous_end;
  reg [LR_GD_W-1:0] descriptor;
  for (k = 0; k < RULES_FRAMES; k = k + 1) begin
    rules_map_words[k] = 0;
    rules_map_overhead[k] = 0;
  end
  seen_total = 0;
  forever begin
    @(negedge clk);
    while (seen_total < g_port[0].u_dn.used_total) begin
      slot = seen_total % g_port[0].u_dn.RING;
      seen_total = seen_total + 1;
      frame = g_port[0].u_dn.used_frame[slot];
      if (frame >= 0 && frame < RULES_FRAMES) begin
        previous_onu = -1;
        previous_end = -1;
        rules_map_words[frame] = 0;
        rules_map_overhead[frame] = 0;
        if (rules_dump != 0)
          $fdisplay(rules_dump, "map %0d %0d %0d", frame, g_port[0].u_dn.used_fallback[slot],
                    g_port[0].u_dn.used_count[slot]);
        for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
          descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
          if (rules_dump != 0 && descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0)
            $fdisplay(rules_dump, "grant %0d %0d %0d %0d %0d %0d %0d", frame, descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W],
                      descriptor[LR_GD_START_LSB+:LR_WORD_W], descriptor[LR_GD_SIZE_LSB+:LR_WORD_W],
                      descriptor[LR_GD_PROF_LSB+:LR_PROF_W], descriptor[LR_GD_RREQ], descriptor[LR_GD_PLOAM]);
          onu = u_model.cfg_active[descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W]][LR_CFG_ONU_LSB+:LR_ONU_W];
          if (descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0) begin
            rules_map_words[frame] = rules_map_words[frame] + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
            if (onu != previous_onu || descriptor[LR_GD_START_LSB+:LR_WORD_W] != previous_end)
              rules_map_overhead[frame] = rules_map_overhead[frame] +
                  u_model.active_overhead(0, descriptor[LR_GD_PROF_LSB+:LR_PROF_W]);
            previous_onu = onu;
            previous_end = descriptor[LR_GD_START_LSB+:LR_WORD_W] + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
          end
        end
      end
    end
  end
end

// clear port 0 of every allocation role and its traffic
task automatic rules_clear;
  integer i;
  begin
    for (i = 0; i < NALLOC; i = i + 1) begin
      share_role[i] = ROLE_IDLE;
      traffic_mode[i] = MODE_IDLE;
      traffic_rate[i] = 0;
    end
  end
endtask

// write one allocation of port 0, a sharing one saturated
task automatic rules_entry(input integer index, input integer class_code, input integer onu, input integer prof,
                           input integer rate, input integer weight, input integer maximum);
  begin
    if (class_code == 0) begin
      write_entry(0, index, ctrl_word(0, 0, onu, prof, 0, 0, 0), rate, 0, maximum);
    end else begin
      write_entry(0, index, ctrl_word(class_code, 0, onu, prof, 0, weight, 0), 0, 0, maximum);
      share_role[index] = ROLE_SATURATED;
      traffic_mode[index] = MODE_SATURATED;
      traffic_rate[index] = SATURATED_RATE;
    end
  end
endtask

// Write the entries of one class from a list such as "0 73/0 48:242, 38 118/3 39:146" (index,
// ONU/profile, maximum:weight), or "171 207/0 17" (index, ONU/profile, fixed rate) for fixed
// allocations, whose maximum is 100.
task automatic rules_entries(input integer class_code, input string text);
  integer start;
  integer stop;
  integer fields;
  integer index;
  integer onu;
  integer prof;
  integer value;
  integer weight;
  string item;
  begin
    start = 0;
    while (start < text.len()) begin
      stop = start;
      while (stop < text.len() && text.substr(stop, stop) != ",") stop = stop + 1;
      item = text.substr(start, stop - 1);
      weight = 0;
      if (class_code == 0) fields = $sscanf(item, "%d %d/%d %d", index, onu, prof, value) + 1;
      else fields = $sscanf(item, "%d %d/%d %d:%d", index, onu, prof, value, weight);
      tb_check(fields == 5 && index >= 0 && index < NALLOC, $sformatf("table entry '%s' not read", item));
      if (class_code == 0) rules_entry(index, 0, onu, prof, value, 0, 100);
      else rules_entry(index, class_code, onu, prof, 0, weight, value);
      start = stop + 1;
    end
  end
endtask

// Report a full queue for every sharing allocation once the commit is in force, because no
// allocation is polled and none would report before its first grant.
task automatic rules_report_after_commit(input integer flips_before);
  integer i;
  integer count;
  integer last;
  begin
    last = u_strobe.fs_count[0] + 32;
    while (u_model.flips[0] == flips_before && u_strobe.fs_count[0] < last) @(negedge clk);
    tb_check(u_model.flips[0] != flips_before, "port 0: no flip within 32 frames of the commit");
    count = 0;
    for (i = 0; i < NALLOC; i = i + 1) begin
      if (share_role[i] == ROLE_SATURATED) begin
        starve_report(i, QUEUE_FULL);
        count = count + 1;
      end
    end
    $display("cycle %0d: frame %0d, %0d sharing allocations report a full queue after the flip", tb_cycle,
             g_port[0].u_up.frame_number, count);
  end
endtask

// Commit the table of port 0 and measure 64 DBA cycles with the share verdict, then print the
// class words and the words of CAPACITY left without a grant or an overhead in the maps of the
// window. The warm-up counts the flip frame as its first frame, so at a DBA cycle of one frame
// the window holds the maps of frames 49 to 112 counted from there.
task automatic rules_run(input integer dba_cycle, input integer capacity);
  integer i;
  integer f;
  integer first;
  integer last;
  integer flips_before;
  integer violations;
  integer class_code;
  longint class_words[0:3];
  longint idle;
  longint granted;
  longint overhead;
  integer any_phase;
  reg [LR_CFG_W-1:0] entry;
  begin
    enable_onus(0, NONU);
    traffic_epoch = traffic_epoch + 1;
    share_warm = 47;

    // let +dba_window=1 open the window whatever the phase of the rounds
    any_phase = 0;
    void'($value$plusargs("dba_window=%d", any_phase));
    u_model.sw_any_phase = any_phase != 0;
    flips_before = u_model.flips[0];
    fork
      share_run(1, dba_cycle, 1'b1, violations);
      rules_report_after_commit(flips_before);
    join

    // class words and idle words of CAPACITY over the window
    if (u_model.share_window_done(0)) begin
      for (class_code = 0; class_code < 4; class_code = class_code + 1) class_words[class_code] = 0;
      for (i = 0; i < NALLOC; i = i + 1)
        if (u_model.cfg_active[i][LR_CFG_VALID])
          class_words[u_model.cfg_active[i][LR_CFG_CLASS_LSB+:LR_CLASS_W]] =
              class_words[u_model.cfg_active[i][LR_CFG_CLASS_LSB+:LR_CLASS_W]] + u_model.sw_block_words[i];
      first = u_model.sw_first[0] + 1;
      last = u_model.sw_first[0] + u_model.sw_length[0];
      granted = 0;
      overhead = 0;
      for (f = first; f <= last && f < RULES_FRAMES; f = f + 1) begin
        granted = granted + rules_map_words[f];
        overhead = overhead + rules_map_overhead[f];
      end
      idle = capacity * u_model.sw_maps[0] - granted - overhead;
      $display("port 0: maps of frames %0d to %0d (%0d to %0d from the flip frame), fixed %0d words, non-assured %0d, best effort %0d (%0.3f%% of the sharing words)",
               first, last, first - u_model.last_flip_frame[0] + 1, last - u_model.last_flip_frame[0] + 1,
               class_words[0], class_words[2], class_words[3], (class_words[2] + class_words[3] > 0) ?
               100.0 * class_words[3] / (class_words[2] + class_words[3]) : 0.0);
      $display("port 0: %0d of %0d words of CAPACITY without a grant or an overhead (%0.3f%%), %0d overhead words",
               idle, capacity * u_model.sw_maps[0], 100.0 * idle / (capacity * u_model.sw_maps[0]), overhead);
    end

    // write the table and the window beside the dumped maps
    if (rules_dump != 0) begin
      $fdisplay(rules_dump, "port %0d %0d %0d", capacity, dba_cycle, u_model.last_flip_frame[0]);
      if (u_model.share_window_done(0))
        $fdisplay(rules_dump, "window %0d %0d", u_model.sw_first[0] + 1, u_model.sw_first[0] + u_model.sw_length[0]);
      for (i = 0; i < 4; i = i + 1) $fdisplay(rules_dump, "profile %0d %0d", i, u_model.active_overhead(0, i));
      for (i = 0; i < NALLOC; i = i + 1) begin
        entry = u_model.cfg_active[i];
        if (entry[LR_CFG_VALID])
          $fdisplay(rules_dump, "alloc %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", i, entry[LR_CFG_CLASS_LSB+:LR_CLASS_W],
                    entry[LR_CFG_ONU_LSB+:LR_ONU_W], entry[LR_CFG_PROF_LSB+:LR_PROF_W],
                    entry[LR_CFG_FIXED_LSB+:LR_WORD_W], entry[LR_CFG_ASSURED_LSB+:LR_WORD_W],
                    entry[LR_CFG_MAX_LSB+:LR_WORD_W], entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W],
                    entry[LR_CFG_POLL_LSB+:LR_POLL_W], entry[LR_CFG_TM]);
      end
      $fclose(rules_dump);
      rules_dump = 0;
    end
  end
endtask

// print the words of chosen allocations over the window
task automatic rules_show(input integer index);
  reg [LR_CFG_W-1:0] entry;
  begin
    entry = u_model.cfg_active[index];
    $display("port 0: allocation %0d (class %0d, ONU %0d, weight %0d, maximum %0d) received %0d words, model %0d",
             index, entry[LR_CFG_CLASS_LSB+:LR_CLASS_W], entry[LR_CFG_ONU_LSB+:LR_ONU_W],
             entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W], entry[LR_CFG_MAX_LSB+:LR_WORD_W], u_model.sw_block_words[index],
             u_model.sw_model_words[index]);
  end
endtask

// fail a table that the reduced build cannot hold
task automatic rules_full_size(input string name, output bit fits);
  begin
    fits = (NALLOC >= 1024 && NONU >= 256);
    if (!fits) tb_error($sformatf("%s needs the default build of 1,024 allocations and 256 ONUs", name));
  end
endtask

`ifndef LR_TB_SMALL
// Ten fixed, 100 non-assured and 100 best-effort allocations drawn by formula, ONU profile ONU mod
// 4. At a DBA cycle of one frame the capacity is 5,513 words, at any other 4,933, unless +capacity
// gives it.
task automatic test_share_fail_limits;
  integer k;
  integer onu;
  integer maxima;
  integer dba_cycle;
  integer capacity;
  bit fits;
  begin
    dba_cycle = 1;
    void'($value$plusargs("dba=%d", dba_cycle));
    capacity = (dba_cycle == 1) ? 5513 : 4933;
    void'($value$plusargs("capacity=%d", capacity));
    rules_full_size("share_fail_limits", fits);
    if (fits) begin
      share_ideal_selfcheck;
      share_bring_up(1);
      set_port(0, capacity, dba_cycle, 65535, 255);
      rules_clear;
      maxima = 0;
      for (k = 0; k < 10; k = k + 1) begin
        onu = 7 * k + 1;
        rules_entry(k, 0, onu, onu % 4, 1 + (11 * k) % 30, 0, 100);
      end
      for (k = 0; k < 100; k = k + 1) begin
        onu = (53 * k + 3) % 256;
        rules_entry(10 + k, 2, onu, onu % 4, 0, 1 + (37 * k) % 255, 1 + (29 * k) % 60);
        maxima = maxima + 1 + (29 * k) % 60;
        onu = (101 * k + 5) % 256;
        rules_entry(110 + k, 3, onu, onu % 4, 0, 1 + (91 * k) % 255, 1 + (23 * k) % 60);
      end
      $display("port 0: capacity %0d, DBA cycle %0d frames, 10 fixed, 100 non-assured with maxima of %0d words a frame, 100 best-effort allocations",
               capacity, dba_cycle, maxima);
      rules_run(dba_cycle, capacity);
      rules_show(86);
      rules_show(79);
      rules_show(11);
      rules_show(12);

      // best-effort allocations of small maxima
      rules_show(128);
      rules_show(131);
      rules_show(143);
      rules_show(157);
      rules_show(165);
      rules_show(170);
      rules_show(191);
      rules_show(199);
    end
  end
endtask
`endif

// Best-effort allocations of weight 255 and maximum 38,880, four to an ONU of profile 3: 400 on a
// capacity of 430 words, or 64 on 80 words in the reduced build.
task automatic test_share_heavy_weights;
  integer i;
  integer count;
  integer capacity;
  begin
    count = (NALLOC > 64) ? 400 : 64;
    capacity = (NALLOC > 64) ? 430 : 80;
    share_ideal_selfcheck;
    share_bring_up(1);
    set_port(0, capacity, 1, 65535, 255);
    rules_clear;
    for (i = 0; i < count; i = i + 1) rules_entry(i, 3, i / 4, 3, 0, 255, 38880);
    $display("port 0: capacity %0d, %0d best-effort allocations of weight 255 on ONUs 0 to %0d, weight sum %0d",
             capacity, count, count / 4 - 1, 255 * count);
    rules_run(1, capacity);
    rules_show(0);
    rules_show(count - 1);
  end
endtask

`ifndef LR_TB_SMALL
// The listed table of 10 fixed, 100 non-assured and 100 best-effort allocations on a capacity of
// 5,924 words, at a DBA cycle of four frames or of one (+dba=1).
task automatic test_share_full_credit;
  integer dba_cycle;
  bit fits;
  begin
    dba_cycle = 4;
    void'($value$plusargs("dba=%d", dba_cycle));
    rules_full_size("share_full_credit", fits);
    if (fits) begin
      share_ideal_selfcheck;
      share_bring_up(1);
      set_port(0, 5924, dba_cycle, 65535, 255);
      rules_clear;
      rules_entries(0, {"171 207/0 17, 193 202/3 28, 274 8/3 2, 308 202/3 19, 551 104/1 20, 557 117/1 4",
                         ", 646 1/1 29, 651 95/3 13, 686 176/3 30, 1010 2/1 30"});
      rules_entries(2, {"0 73/0 48:242, 38 118/3 39:146, 52 132/1 50:232, 67 64/0 51:97, 78 83/0 60:214",
                         ", 81 213/2 49:85, 87 186/3 18:48, 95 96/0 6:73, 106 185/1 27:27, 126 230/0 24:74",
                         ", 140 133/1 11:165, 161 28/2 37:129, 176 49/2 53:154, 177 180/3 19:69, 178 104/1 56:193",
                         ", 196 51/1 37:105, 198 150/3 21:127, 204 218/0 46:220, 209 134/0 24:94, 211 201/3 32:89",
                         ", 216 137/1 38:200, 240 21/2 44:92, 241 196/3 19:74, 249 14/1 55:237, 263 57/0 23:97",
                         ", 267 161/1 23:147, 268 42/1 7:207, 269 236/2 32:142, 270 171/1 8:79, 286 12/3 11:142",
                         ", 291 243/2 42:191, 318 196/3 42:34, 355 230/0 35:57, 389 66/0 55:141, 394 81/1 52:166",
                         ", 406 51/1 35:61, 407 125/0 53:210, 411 147/3 33:105, 413 120/1 17:130, 422 2/1 2:11",
                         ", 427 113/3 24:169, 437 34/0 31:92, 442 89/3 31:118, 462 166/3 1:243, 472 120/1 9:18",
                         ", 474 128/3 1:212, 485 52/0 35:142, 497 182/0 60:77, 498 160/2 42:72, 502 86/0 41:168",
                         ", 503 22/2 30:53, 505 144/1 38:41, 509 236/2 5:112, 537 184/0 23:241, 568 198/2 43:31",
                         ", 571 2/1 29:114, 580 49/2 58:79, 582 5/3 13:212, 589 95/3 44:79, 592 85/3 13:30",
                         ", 628 16/0 36:11, 644 116/0 36:140, 661 176/3 51:175, 665 126/1 13:164, 670 224/2 28:118",
                         ", 711 85/3 50:64, 719 175/3 27:161, 736 224/2 48:199, 740 214/1 11:241, 741 246/2 25:219",
                         ", 747 180/3 60:51, 752 241/3 50:201, 776 244/3 16:209, 785 105/2 39:217, 793 238/1 19:227",
                         ", 798 197/2 8:230, 802 131/3 53:48, 815 71/0 27:166, 820 20/3 17:79, 827 9/2 17:71",
                         ", 830 212/0 56:79, 845 70/2 19:164, 849 47/1 9:134, 852 84/1 45:77, 871 245/0 18:17",
                         ", 879 133/1 60:105, 880 116/0 50:88, 894 253/0 18:211, 906 239/2 44:239, 910 236/2 25:248",
                         ", 911 139/3 26:130, 919 44/2 21:220, 925 41/2 28:1, 937 161/1 31:204, 942 105/2 32:116",
                         ", 952 102/0 29:75, 988 67/0 57:255, 1006 124/0 36:159, 1021 6/1 31:253, 1022 155/3 12:148"});
      rules_entries(3, {"14 24/2 50:251, 15 233/2 19:124, 20 102/0 31:78, 22 66/0 6:235, 25 222/2 32:104",
                         ", 27 176/3 46:98, 33 43/1 7:105, 49 216/3 43:207, 51 4/1 48:2, 77 84/1 1:229",
                         ", 115 34/0 34:181, 136 156/2 4:111, 147 245/0 36:113, 187 190/2 35:147, 189 186/3 22:198",
                         ", 197 32/3 44:107, 206 17/2 13:76, 214 233/2 2:37, 232 45/3 20:179, 260 136/2 28:94",
                         ", 273 83/0 50:163, 292 3/1 45:101, 310 179/0 32:153, 315 179/0 40:89, 319 121/2 58:4",
                         ", 320 241/3 25:235, 325 218/0 4:48, 348 210/0 13:92, 354 81/1 32:223, 363 96/0 55:68",
                         ", 366 176/3 30:51, 369 181/3 48:136, 370 65/2 26:174, 379 83/0 2:191, 383 47/1 5:17",
                         ", 384 191/1 41:33, 400 144/1 59:104, 415 243/2 30:64, 420 77/1 51:177, 426 246/2 37:196",
                         ", 430 150/3 1:249, 435 83/0 7:40, 447 139/3 14:141, 468 201/3 52:119, 482 5/3 48:123",
                         ", 484 41/2 35:116, 488 137/1 2:59, 490 9/2 17:227, 492 87/2 25:192, 496 49/2 57:222",
                         ", 499 146/3 39:135, 504 183/1 9:75, 519 123/0 10:174, 525 184/0 18:105, 546 71/0 25:220",
                         ", 565 178/2 48:211, 577 212/0 26:85, 590 1/1 34:114, 595 232/3 33:80, 611 131/3 4:235",
                         ", 615 85/3 33:151, 625 19/1 53:92, 631 227/2 52:170, 645 225/3 40:131, 655 153/1 25:186",
                         ", 675 130/1 20:7, 677 110/1 46:125, 678 219/0 17:19, 682 162/2 3:70, 685 96/0 18:10",
                         ", 700 136/2 58:109, 703 127/2 32:188, 716 220/0 41:110, 735 85/3 36:61, 748 185/1 44:6",
                         ", 770 137/1 8:102, 774 205/1 21:250, 781 149/3 11:65, 788 251/3 51:27, 795 250/1 55:38",
                         ", 796 90/1 32:200, 821 253/0 27:247, 843 78/3 21:73, 847 225/3 22:95, 866 170/3 30:250",
                         ", 867 39/2 24:86, 870 82/0 57:30, 878 144/1 15:183, 881 233/2 19:38, 882 164/3 2:146",
                         ", 913 220/0 57:132, 928 239/2 54:70, 964 39/2 43:116, 967 107/2 4:166, 984 108/2 30:16",
                         ", 985 219/0 54:168, 999 10/3 37:147, 1008 58/2 33:233, 1016 61/0 6:81, 1019 134/0 43:243"});
      $display("port 0: capacity 5924, DBA cycle %0d frames, the listed table of 10 fixed, 100 non-assured and 100 best-effort allocations",
               dba_cycle);
      rules_run(dba_cycle, 5924);
      rules_show(682);
      rules_show(51);
      rules_show(319);
      rules_show(748);
    end
  end
endtask
`endif

// Print how far the saturated allocations of port 0 stayed below their maxima over the window.
// The figures are printed only, beside the share verdict.
task automatic binding_headroom;
  integer i;
  integer below;
  integer members;
  integer worst_index;
  longint cap;
  longint headroom;
  longint worst;
  begin
    if (u_model.share_window_done(0)) begin
      below = 0;
      members = 0;
      headroom = 0;
      worst = 0;
      worst_index = -1;
      for (i = 0; i < NALLOC; i = i + 1) begin
        if (share_role[i] == ROLE_SATURATED) begin
          members = members + 1;
          cap = u_model.cfg_active[i][LR_CFG_MAX_LSB+:LR_WORD_W] * u_model.sw_maps[0];
          if (u_model.sw_block_words[i] < cap) begin
            below = below + 1;
            headroom = headroom + cap - u_model.sw_block_words[i];
            if (cap - u_model.sw_block_words[i] > worst) begin
              worst = cap - u_model.sw_block_words[i];
              worst_index = i;
            end
          end
        end
      end
      $display("port 0: %0d of %0d saturated allocations below their maximum over the window, %0d words below the maxima in all (%0.3f%% of the class words), most %0d words (allocation %0d)",
               below, members, headroom,
               u_model.sw_class_words[0] > 0 ? 100.0 * headroom / u_model.sw_class_words[0] : 0.0, worst,
               worst_index);
      if (worst_index >= 0) rules_show(worst_index);
    end
  end
endtask

// Non-assured allocations at drawn indexes with weights of 1 to 255 and maxima of 1 to 120 words,
// ONU 37k + 11 of the build's ONUs for the k-th drawn, of profile ONU mod 4, on the capacity of
// +capacity at a DBA cycle of four frames: 100 on ONUs of their own, or 40 in the reduced build, two
// or three to each of its 16 ONUs. The share harness draws the same table from the same seed.
task automatic test_share_binding_max;
  integer k;
  integer index;
  integer onu;
  integer weight;
  integer maximum;
  integer count;
  integer capacity;
  integer weight_sum;
  integer maximum_sum;
  integer index_sum;
  reg taken[0:NALLOC-1];
  begin
    count = (NALLOC > 64) ? 100 : 40;
    capacity = 0;
    void'($value$plusargs("capacity=%d", capacity));
    if (capacity <= 0) begin
      tb_error("share_binding_max needs +capacity=WORDS");
    end else begin
      share_ideal_selfcheck;
      share_bring_up(1);
      set_port(0, capacity, 4, 65535, 255);
      rules_clear;

      // draw the table
      for (k = 0; k < NALLOC; k = k + 1) taken[k] = 1'b0;
      weight_sum = 0;
      maximum_sum = 0;
      index_sum = 0;
      for (k = 0; k < count; k = k + 1) begin
        index = draw(NALLOC);
        while (taken[index]) index = (index + 1) % NALLOC;
        taken[index] = 1'b1;
        onu = (37 * k + 11) % NONU;
        weight = 1 + draw(255);
        maximum = 1 + draw(120);
        rules_entry(index, 2, onu, onu % 4, 0, weight, maximum);
        weight_sum = weight_sum + weight;
        maximum_sum = maximum_sum + maximum;
        index_sum = index_sum + index;
      end
      $display("port 0: capacity %0d, DBA cycle 4 frames, %0d non-assured allocations, weights adding up to %0d, maxima to %0d words a frame, indexes to %0d",
               capacity, count, weight_sum, maximum_sum, index_sum);

      rules_run(4, capacity);
      binding_headroom;
    end
  end
endtask

// Four fixed allocations and +count best-effort allocations of weights 1 to 255 and maxima of
// 1,000 to 38,880 words, each on a drawn ONU of profile ONU mod 4, on the capacity of +capacity at a
// DBA cycle of one frame. The share harness draws the same table from the same seed.
task automatic test_share_random_class;
  integer k;
  integer onu;
  integer rate;
  integer weight;
  integer maximum;
  integer count;
  integer capacity;
  integer weight_sum;
  begin
    count = 0;
    capacity = 0;
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("capacity=%d", capacity));
    if (count <= 0 || count > NALLOC - 4 || capacity <= 0) begin
      tb_error($sformatf("share_random_class needs +count=1 to %0d and +capacity=WORDS", NALLOC - 4));
    end else begin
      share_ideal_selfcheck;
      share_bring_up(1);
      set_port(0, capacity, 1, 65535, 255);
      rules_clear;

      // draw the table
      for (k = 0; k < 4; k = k + 1) begin
        onu = draw(NONU);
        rate = 1 + draw(30);
        rules_entry(k, 0, onu, onu % 4, rate, 0, 100);
      end
      weight_sum = 0;
      for (k = 0; k < count; k = k + 1) begin
        onu = draw(NONU);
        weight = 1 + draw(255);
        maximum = 1000 + draw(37881);
        rules_entry(4 + k, 3, onu, onu % 4, 0, weight, maximum);
        weight_sum = weight_sum + weight;
      end
      $display("port 0: capacity %0d, DBA cycle 1 frame, 4 fixed and %0d best-effort allocations, weights adding up to %0d",
               capacity, count, weight_sum);

      rules_run(1, capacity);
    end
  end
endtask

// run one test of this file
task automatic run_starve_test(input string name);
  begin
    if (name == "share_starve") test_share_starve;
    else if (name == "share_stale_quantum") test_share_stale_quantum;
    else if (name == "share_capped_dba4") test_share_capped_dba4;
    else if (name == "share_heavy_weights") test_share_heavy_weights;
    else if (name == "share_binding_max") test_share_binding_max;
    else if (name == "share_random_class") test_share_random_class;
`ifndef LR_TB_SMALL
    else if (name == "share_fail_limits") test_share_fail_limits;
    else if (name == "share_full_credit") test_share_full_credit;
`else
    else if (name == "share_fail_limits" || name == "share_full_credit")
      tb_error($sformatf("test %s needs the default build of 1,024 allocations and 256 ONUs", name));
`endif
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
