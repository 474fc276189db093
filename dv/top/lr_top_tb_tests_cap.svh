// Capacity tests

function automatic bit cap_test_known(input string name);
  cap_test_known = (name == "cap_window_split");
endfunction

localparam integer CAP_PUSHED_MAX = 256;

// windows pushed by the test, so that a map's window descriptors are known without the model
integer cap_pushed_count;
integer cap_pushed_alloc[0:CAP_PUSHED_MAX-1];
integer cap_pushed_start[0:CAP_PUSHED_MAX-1];
integer cap_pushed_length[0:CAP_PUSHED_MAX-1];

// figures of the used maps of port 0
reg cap_watch;
integer cap_maps_done;
integer cap_maps;
integer cap_window_maps;
integer cap_split_maps;
integer cap_over_maps;
integer cap_over_worst;
integer cap_ploam_grants;
integer cap_faults;

initial begin
  cap_watch = 1'b0;
  cap_pushed_count = 0;
  cap_maps_done = 0;
  cap_maps = 0;
  cap_window_maps = 0;
  cap_split_maps = 0;
  cap_over_maps = 0;
  cap_over_worst = 0;
  cap_ploam_grants = 0;
  cap_faults = 0;
end

// descriptor of a window that the test pushed
function automatic bit cap_is_window(input [LR_GD_W-1:0] descriptor);
  integer k;
  begin
    cap_is_window = 1'b0;
    for (k = 0; k < cap_pushed_count; k = k + 1)
      if (descriptor[LR_GD_PLOAM] && descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] == cap_pushed_alloc[k] &&
          descriptor[LR_GD_START_LSB+:LR_WORD_W] == cap_pushed_start[k] &&
          descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] == cap_pushed_length[k])
        cap_is_window = 1'b1;
  end
endfunction

// Check one used map of port 0 against CAPACITY. A regular burst whose last descriptor ends at
// a window's start and whose ONU opens again after the window was split there, and its second
// overhead lies in the window's reserve outside CAPACITY (Quiet windows, section "Window check").
task automatic cap_check_map(input integer slot);
  integer k;
  integer count;
  integer capacity;
  integer start;
  integer size;
  integer alloc;
  integer onu;
  integer overhead;
  integer words;
  integer overheads;
  integer split_words;
  integer splits;
  integer windows;
  integer last_end;
  integer previous_onu;
  integer split_onu;
  integer burst_words;
  reg regular_since_window;
  reg [LR_GD_W-1:0] descriptor;
  begin
    capacity = u_model.reg_active[0][15:0];
    count = g_port[0].u_dn.used_count[slot];
    descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD];
    if (count == 1 && descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] == 0) count = 0;
    words = 0;
    overheads = 0;
    split_words = 0;
    splits = 0;
    windows = 0;
    last_end = 0;
    previous_onu = -1;
    split_onu = -1;
    regular_since_window = 1'b1;

    // walk the map in start order
    for (k = 0; k < count; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      start = descriptor[LR_GD_START_LSB+:LR_WORD_W];
      size = descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
      alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
      if (start + size > LR_FRAME_WORDS) begin
        $display("ERROR: port 0 frame %0d: descriptor %0d ends at word %0d past the frame",
                 g_port[0].u_dn.used_frame[slot], k, start + size);
        cap_faults = cap_faults + 1;
      end
      if (cap_is_window(descriptor)) begin
        windows = windows + 1;
        if (regular_since_window) split_onu = (k > 0 && last_end == start) ? previous_onu : -1;
        regular_since_window = 1'b0;
        previous_onu = -1;
        last_end = start + size;
        continue;
      end
      if (descriptor[LR_GD_PLOAM]) cap_ploam_grants = cap_ploam_grants + 1;
      onu = u_model.cfg_active[alloc][LR_CFG_ONU_LSB+:LR_ONU_W];
      overhead = u_model.active_overhead(0, descriptor[LR_GD_PROF_LSB+:LR_PROF_W]);
      if (k == 0 || onu != previous_onu || start != last_end) begin
        overheads = overheads + overhead;
        if (start < overhead) begin
          $display("ERROR: port 0 frame %0d: burst of descriptor %0d starts before word 0",
                   g_port[0].u_dn.used_frame[slot], k);
          cap_faults = cap_faults + 1;
        end
        if (onu == split_onu) begin
          splits = splits + 1;
          split_words = split_words + overhead;
          split_onu = -1;
        end
      end
      regular_since_window = 1'b1;
      words = words + size;
      previous_onu = onu;
      last_end = start + size;
    end

    // grants alone, then grants and overheads less the window reserve
    burst_words = words + overheads;
    $display("port 0 frame %0d: %0d grant words, %0d overhead words, %0d windows, %0d bursts split at a window with %0d overhead words, CAPACITY %0d",
             g_port[0].u_dn.used_frame[slot], words, overheads, windows, splits, split_words, capacity);
    if (words > capacity || burst_words - split_words > capacity || splits > windows) begin
      $display("ERROR: port 0 frame %0d: %0d grant words and %0d overhead words, %0d of them in the reserve of %0d windows, over CAPACITY %0d",
               g_port[0].u_dn.used_frame[slot], words, overheads, split_words, windows, capacity);
      cap_faults = cap_faults + 1;
    end
    cap_maps = cap_maps + 1;
    if (windows > 0) cap_window_maps = cap_window_maps + 1;
    if (splits > 0) cap_split_maps = cap_split_maps + 1;
    if (burst_words > capacity) begin
      cap_over_maps = cap_over_maps + 1;
      if (burst_words - capacity > cap_over_worst) cap_over_worst = burst_words - capacity;
    end
  end
endtask

// follow the used maps of port 0 while the test watches them
always @(posedge clk) begin
  if (!cap_watch) cap_maps_done = g_port[0].u_dn.used_total;
  else
    while (cap_maps_done < g_port[0].u_dn.used_total) begin
      if (!g_port[0].u_dn.used_fallback[cap_maps_done%g_port[0].u_dn.RING])
        cap_check_map(cap_maps_done % g_port[0].u_dn.RING);
      cap_maps_done = cap_maps_done + 1;
    end
end

task automatic cap_push_window(input integer start, input integer length, input integer alloc);
  begin
    push_window(start, length, alloc);
    if (cap_pushed_count < CAP_PUSHED_MAX) begin
      cap_pushed_alloc[cap_pushed_count] = alloc;
      cap_pushed_start[cap_pushed_count] = start;
      cap_pushed_length[cap_pushed_count] = length;
      cap_pushed_count = cap_pushed_count + 1;
    end
  end
endtask

// A full table of 1,024 allocations on 128 ONUs, each ONU with a saturated assured allocation
// and seven saturated sharing ones, so that every frame spends its whole budget and no
// reserved overhead is left unused. No allocation is spread, so no cluster reserve absorbs a
// split. Every frame takes two windows at drawn positions, which split regular bursts, and
// PLOAM requests for assured allocations with 40 words of excess room.
task automatic test_cap_window_split;
  integer i;
  integer onu;
  integer frame;
  integer pushed;
  integer free_windows;
  integer free_ploam;
  reg [31:0] value;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 34000, 1, 64, 3);
    for (i = 0; i < NALLOC; i = i + 1) begin
      onu = i / 8;
      if (i % 8 == 0) write_entry(0, i, ctrl_word(1, 0, onu, onu % 4, 0, 0, 2), 0, 24, 64);
      else if (i % 8 < 4) write_entry(0, i, ctrl_word(2, 0, onu, onu % 4, 0, 1 + i % 5, 8), 0, 0, 38880);
      else write_entry(0, i, ctrl_word(3, 0, onu, onu % 4, 0, 1 + i % 3, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
    end
    enable_onus(0, NALLOC / 8);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    $display("port 0: %0d allocations on %0d ONUs admitted, total %0d of CAPACITY 34000", NALLOC, NALLOC / 8,
             u_model.exp_total[0]);
    u_model.clear_statistics;
    run_frames(0, 4);

    // two windows and up to two PLOAM requests a frame, as far as the queues take them
    if (frames == 0) frames = 12;
    cap_watch = 1'b1;
    pushed = 0;
    for (frame = 0; frame < frames; frame = frame + 1) begin
      quiet_point;
      reg_read(port_reg(0, LR_P_REQ_STATUS), value);
      free_windows = 4 - value[2:0];
      free_ploam = 4 - value[10:8];
      if (free_windows >= 2) begin
        cap_push_window(2000 + draw(14000), 500 + draw(1000), 8 * draw(NALLOC / 8) + 1);
        cap_push_window(20000 + draw(14000), 500 + draw(1000), 8 * draw(NALLOC / 8) + 4);
        pushed = pushed + 2;
      end
      for (i = 0; i < 2 && i < free_ploam; i = i + 1) reg_write(port_reg(0, LR_P_PLOAM_PUSH), 8 * draw(NALLOC / 8));
    end
    run_frames(0, 2);
    cap_watch = 1'b0;

    $display("port 0: %0d windows pushed, %0d used maps checked, %0d with windows, %0d with a burst split at a window",
             pushed, cap_maps, cap_window_maps, cap_split_maps);
    $display("port 0: %0d maps above CAPACITY within the window reserve, by at most %0d words, %0d PLOAM grants",
             cap_over_maps, cap_over_worst, cap_ploam_grants);
    $display("port 0: framer model found %0d maps above CAPACITY within the window reserve, by at most %0d words",
             g_port[0].u_dn.window_reserve_maps, g_port[0].u_dn.window_reserve_worst);
    tb_check(cap_faults == 0, $sformatf("%0d capacity or frame-end faults in used maps", cap_faults));
    tb_check(cap_split_maps > 0 && cap_over_maps > 0, "no used map split a burst at a window above CAPACITY");
    tb_check(cap_ploam_grants > 0, "no used map carried a PLOAM grant");
    check_port(0, frames, 0);
  end
endtask

// run one test of this file
task automatic run_cap_test(input string name);
  begin
    if (name == "cap_window_split") test_cap_window_split;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask
