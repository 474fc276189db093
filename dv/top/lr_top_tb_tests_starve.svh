// Top-level tests of starved and stale sharing

localparam integer STARVE_FRAMES = 512;
localparam integer QUEUE_FULL = (1 << LR_OCC_W) - 1;
localparam integer DEFICIT_BOUND = (1 << 24) - 1;

// names of the tests in this file
function automatic bit starve_test_known(input string name);
  starve_test_known = (name == "share_starve" || name == "share_stale_quantum" || name == "share_capped_dba4");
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

// run one test of this file
task automatic run_starve_test(input string name);
  begin
    if (name == "share_starve") test_share_starve;
    else if (name == "share_stale_quantum") test_share_stale_quantum;
    else if (name == "share_capped_dba4") test_share_capped_dba4;
  end
endtask
