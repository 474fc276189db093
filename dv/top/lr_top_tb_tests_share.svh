// Top-level sharing and engine tests

localparam integer ROLE_IDLE = 0;
localparam integer ROLE_LIMITED = 1;
localparam integer ROLE_SATURATED = 2;
localparam integer ROLE_ON_OFF = 3;
localparam integer SATURATED_RATE = 1 << 20;

integer share_role[0:NPORT*NALLOC-1];
integer share_backlog[0:NPORT*NALLOC-1];
integer share_warm = 128;
reg share_sample = 1'b0;

// copy the queue backlogs of the upstream framers on request
generate
  for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_share
    always @(negedge clk) begin : copy
      integer i;
      if (share_sample) for (i = 0; i < NALLOC; i = i + 1) share_backlog[gi*NALLOC+i] = g_port[gi].u_up.queue_words[i];
    end
  end
endgenerate

// names of the tests in this file
function automatic bit share_test_known(input string name);
  share_test_known = (name == "share_mixed" || name == "share_classes" || name == "share_on_off" ||
                      name == "fallback_order" || name == "onu_skip" || name == "rreq_last" ||
                      name == "admission" || name == "zero_overhead");
endfunction

// Check the water-filling on a case worked by hand: weights 1 to 4, 60 words, limits 5 and 100
// on allocations 1 and 3, then 5 and 20. Then check the headroom and the charge of unused words.
task automatic share_ideal_selfcheck;
  integer i;
  integer judged;
  longint headroom;
  begin
    u_model.mi_clear;
    for (i = 0; i < 4; i = i + 1) begin
      u_model.mi_member[i] = 1'b1;
      u_model.mi_weight[i] = i + 1;
    end
    u_model.mi_words[0] = 10;
    u_model.mi_words[1] = 5;
    u_model.mi_words[2] = 20;
    u_model.mi_words[3] = 25;
    u_model.mi_limit[1] = 5;
    u_model.mi_limit[3] = 100;
    u_model.mi_fill;
    tb_check(u_model.mi_num == 55 && u_model.mi_den == 8 && u_model.mi_capped[1] && !u_model.mi_capped[3],
             $sformatf("ideal self-check 1: level %0d / %0d", u_model.mi_num, u_model.mi_den));
    tb_check(u_model.mi_ideal(2) == 20.625 && !u_model.mi_outside(3, 27, 20, 1000) &&
             u_model.mi_outside(3, 27, 15, 1000),
             $sformatf("ideal self-check 1: allocation 2 ideal %0.3f", u_model.mi_ideal(2)));
    u_model.mi_limit[3] = 20;
    u_model.mi_fill;
    tb_check(u_model.mi_num == 35 && u_model.mi_den == 4 && u_model.mi_capped[3] &&
             u_model.mi_ideal(0) == 8.75,
             $sformatf("ideal self-check 2: level %0d / %0d", u_model.mi_num, u_model.mi_den));

    // headroom of allocations 1 and 3 alone, then of all four with two uncapped
    u_model.mi_limit[3] = 100;
    u_model.mi_judged[1] = 1'b1;
    u_model.mi_judged[3] = 1'b1;
    headroom = 0;
    judged = 0;
    u_model.mi_headroom_add(headroom, judged);
    tb_check(headroom == 75 && judged == 2 && u_model.mi_unused_charge(100, headroom, judged) == 75 &&
             u_model.mi_unused_charge(50, headroom, judged) == 50,
             $sformatf("charge self-check 1: headroom %0d of %0d allocations", headroom, judged));
    for (i = 0; i < 4; i = i + 1) u_model.mi_judged[i] = 1'b1;
    headroom = 0;
    judged = 0;
    u_model.mi_headroom_add(headroom, judged);
    tb_check(headroom < 0 && judged == 4 && u_model.mi_unused_charge(100, headroom, judged) == 100 &&
             u_model.mi_unused_charge(100, 0, 0) == 100,
             $sformatf("charge self-check 2: headroom %0d of %0d allocations", headroom, judged));
  end
endtask

// commit and require the model to admit the table, so that no test runs on a rejected one
task automatic commit_admitted(input integer p);
  begin
    commit(p);
    tb_check(u_model.exp_result[p] == 1, $sformatf("port %0d: table rejected, rule %0d index %0d total %0d", p,
                                                   u_model.exp_rule[p], u_model.exp_index[p], u_model.exp_total[p]));
  end
endtask

// bring the block up with strobes on the given ports only
task automatic share_bring_up(input integer port_mask);
  integer p;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    for (p = 0; p < nports; p = p + 1)
      if (port_mask[p]) u_strobe.start_port(p, 20 + draw(frame_cycles), co_offset, 0, 0);
    wait_init;
  end
endtask

// Judge the words of the block or of the model over the share window of a port, class by class,
// and add up the headroom of the judged allocations below their caps. Fixed, poll and PLOAM words
// are no share words.
task automatic share_judge(input integer p, input bit from_model, output integer outside, output bit be_zero,
                           output longint headroom, output integer judged);
  integer class_code;
  integer i;
  integer count;
  integer members;
  longint words;
  longint limit;
  longint na_words;
  reg [LR_CFG_W-1:0] entry;
  reg saturated;
  string label;
  begin
    outside = 0;
    be_zero = 1'b0;
    na_words = 0;
    headroom = 0;
    judged = 0;
    for (class_code = 2; class_code <= 3; class_code = class_code + 1) begin
      u_model.mi_clear;
      members = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        entry = u_model.cfg_active[p*NALLOC+i];
        if (entry[LR_CFG_VALID] && entry[LR_CFG_CLASS_LSB+:LR_CLASS_W] == class_code &&
            entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] != 0) begin
          words = from_model ? u_model.sw_model_words[p*NALLOC+i] : u_model.sw_block_words[p*NALLOC+i];
          words = words - u_model.sw_maps[p] * entry[LR_CFG_FIXED_LSB+:LR_WORD_W] - u_model.sw_poll_words[p*NALLOC+i];
          limit = (entry[LR_CFG_MAX_LSB+:LR_WORD_W] - entry[LR_CFG_FIXED_LSB+:LR_WORD_W]) * u_model.sw_maps[p] -
              u_model.sw_poll_words[p*NALLOC+i];
          saturated = share_role[p*NALLOC+i] == ROLE_SATURATED;
          members = members + 1;
          u_model.mi_member[i] = 1'b1;
          u_model.mi_judged[i] = saturated;
          u_model.mi_weight[i] = entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W];
          u_model.mi_words[i] = words;
          u_model.mi_limit[i] = saturated ? limit : words;
        end
      end
      u_model.mi_fill;
      u_model.mi_headroom_add(headroom, judged);
      label = $sformatf("port %0d class %0d, %s", p, class_code, from_model ? "model prediction" : "block");

      // best effort has no share beside a saturated non-assured allocation below its cap
      if (class_code == 2) begin
        na_words = u_model.mi_total;
        for (i = 0; i < NALLOC; i = i + 1)
          if (u_model.mi_member[i] && u_model.mi_judged[i] && u_model.mi_words[i] * 1000 < u_model.mi_limit[i] * 995)
            be_zero = 1'b1;
      end
      if (members == 0) continue;
      if (class_code == 3 && be_zero) u_model.mi_judge_zero(label, u_model.mi_total, na_words + u_model.mi_total, count);
      else u_model.mi_judge(label, count);
      outside = outside + count;
    end
  end
endtask

// Measure one window of the ports in the mask and apply the share verdict: every saturated
// allocation near its ideal, few words unused after the laps, and every lap ended where the
// traffic is static.
task automatic share_window(input integer port_mask, input integer first, input integer warm, input integer window,
                            input bit static_traffic, output integer failures);
  integer p;
  integer waited;
  integer outside;
  integer limit;
  integer judged;
  longint headroom;
  longint charged;
  bit done;
  bit be_zero;
  begin
    failures = 0;
    for (p = 0; p < nports; p = p + 1)
      if (port_mask[p]) u_model.share_window_arm(p, u_model.frame_num[p] + warm, window);

    // wait for every window, with a bound on how long one may take to open
    limit = warm + window + 128;
    waited = 0;
    done = 1'b0;
    while (!done && waited < limit) begin
      wait_frames(first, 1);
      waited = waited + 1;
      done = 1'b1;
      for (p = 0; p < nports; p = p + 1) if (port_mask[p] && !u_model.share_window_done(p)) done = 1'b0;
      if (waited % 10 == 0)
        $display("cycle %0d: %0d frames on port %0d, window opened at frame %0d, %0d of %0d maps", tb_cycle, waited,
                 first, u_model.sw_first[first], u_model.sw_maps[first], window);
    end
    repeat (10) @(posedge clk);

    // model figures for comparison
    u_model.mi_verdict_clear;
    for (p = 0; p < nports; p = p + 1)
      if (port_mask[p] && u_model.share_window_done(p)) share_judge(p, 1'b1, outside, be_zero, headroom, judged);
    u_model.mi_verdict_print("model prediction");

    // block figures, which decide
    u_model.mi_verdict_clear;
    for (p = 0; p < nports; p = p + 1) begin
      if (port_mask[p]) begin
        tb_check(u_model.share_window_done(p),
                 $sformatf("port %0d: share window incomplete after %0d frames, opened at frame %0d, %0d of %0d maps",
                           p, waited, u_model.sw_first[p], u_model.sw_maps[p], window));
        if (u_model.share_window_done(p)) begin
          $display("port %0d: window of %0d maps from frame %0d, period %0d to %0d, %0d rounds", p, u_model.sw_maps[p],
                   u_model.sw_first[p], u_model.sw_period_low[p], u_model.sw_period_high[p], u_model.sw_rounds[p]);
          check_port(p, window, 0);
          tb_check(u_model.sw_fallbacks[p] == 0, $sformatf("port %0d: %0d fallback maps in the window", p,
                                                           u_model.sw_fallbacks[p]));
          share_judge(p, 1'b0, outside, be_zero, headroom, judged);
          failures = failures + outside;
          tb_check(outside == 0, $sformatf("port %0d: %0d saturated allocations or classes outside their bounds", p,
                                           outside));
          share_check_served(p, be_zero);

          // words left after the laps and laps that did not end
          $display("port %0d: %0d of %0d class words unused after the laps (%0.3f%%), %0d laps not ended, %0d model faults",
                   p, u_model.sw_unused[p], u_model.sw_class_words[p],
                   u_model.sw_class_words[p] > 0 ? 100.0 * u_model.sw_unused[p] / u_model.sw_class_words[p] : 0.0,
                   u_model.sw_unended[p], u_model.sw_faults[p]);

          // charge the unused words up to the headroom of the block's words
          u_model.mi_unused_print($sformatf("port %0d", p), u_model.sw_unused[p], headroom, judged,
                                  u_model.sw_class_words[p]);
          charged = u_model.mi_unused_charge(u_model.sw_unused[p], headroom, judged);
          tb_check(charged * 100 < u_model.sw_class_words[p],
                   $sformatf("port %0d: %0d of %0d class words charged as unused (%0d unused)", p, charged,
                             u_model.sw_class_words[p], u_model.sw_unused[p]));
          if (static_traffic)
            tb_check(u_model.sw_unended[p] == 0, $sformatf("port %0d: %0d laps did not end", p, u_model.sw_unended[p]));
          tb_check(u_model.sw_faults[p] == 0, $sformatf("port %0d: %0d model values past their bound", p,
                                                        u_model.sw_faults[p]));
        end
      end
    end
    u_model.mi_verdict_print("block");
    tb_check(u_model.mi_small_mean() <= 0.1 && u_model.mi_small_mean() >= -0.1,
             $sformatf("mean signed error %0.4f words of the allocations below 200 words", u_model.mi_small_mean()));
    if (u_model.mi_small_mean() > 0.1 || u_model.mi_small_mean() < -0.1) failures = failures + 1;
  end
endtask

// The allocations that are not saturated must have been served their demand: their queues may
// hold at most 16 frames of their arrivals at the end of the window.
task automatic share_check_served(input integer p, input bit be_exempt);
  integer i;
  integer starved;
  integer worst;
  integer worst_index;
  integer backlog;
  begin
    share_sample = 1'b1;
    @(negedge clk);
    @(posedge clk);
    share_sample = 1'b0;
    starved = 0;
    worst = 0;
    worst_index = -1;
    for (i = 0; i < NALLOC; i = i + 1) begin
      if (share_role[p*NALLOC+i] == ROLE_LIMITED &&
          !(be_exempt && u_model.cfg_active[p*NALLOC+i][LR_CFG_CLASS_LSB+:LR_CLASS_W] == 3)) begin
        backlog = share_backlog[p*NALLOC+i];
        if (worst_index < 0 || backlog > worst) begin
          worst = backlog;
          worst_index = i;
        end
        if (backlog > 16 * traffic_rate[p*NALLOC+i]) starved = starved + 1;
      end
    end
    if (worst_index >= 0)
      $display("port %0d: demand-limited allocations, largest backlog %0d words (allocation %0d, %0d words a frame)",
               p, worst, worst_index, traffic_rate[p*NALLOC+worst_index]);
    tb_check(starved == 0, $sformatf("port %0d: %0d demand-limited allocations hold more than 16 frames of demand",
                                     p, starved));
  end
endtask

// Draw a table of sharing allocations with random weights and roles. The demand-limited
// allocations get half of the share they would have if every active allocation took the level
// of an even split, so they stay below their share.
task automatic share_table(input integer p, input integer dba_cycle, input integer na_percent,
                           input integer limited_role, input bit na_limited, input integer capacity);
  integer i;
  integer per_onu;
  integer class_code;
  integer weight[0:NALLOC-1];
  integer role;
  integer active_weight;
  integer rate;
  integer maximum;
  integer capped_percent;
  real level;
  begin
    capped_percent = 0;
    void'($value$plusargs("capped=%d", capped_percent));
    per_onu = NALLOC / NONU;
    set_port(p, capacity, dba_cycle, 1000, 10);
    active_weight = 0;
    for (i = 0; i < NALLOC; i = i + 1) begin
      weight[i] = 1 + draw(255);
      role = draw(3);
      share_role[p*NALLOC+i] = (role == 0) ? ROLE_IDLE : ((role == 1) ? limited_role : ROLE_SATURATED);
      if (share_role[p*NALLOC+i] != ROLE_IDLE) active_weight = active_weight + weight[i];
    end
    level = (capacity - 2000.0) / active_weight;
    for (i = 0; i < NALLOC; i = i + 1) begin
      class_code = (draw(100) < na_percent) ? 2 : 3;
      rate = $rtoi(level * weight[i] / 2.0);
      if (class_code == 2 && na_limited && share_role[p*NALLOC+i] != ROLE_IDLE) begin
        share_role[p*NALLOC+i] = limited_role;
        if (rate < 1) rate = 1;
      end
      if (share_role[p*NALLOC+i] != ROLE_SATURATED && share_role[p*NALLOC+i] != ROLE_IDLE && rate < 1)
        share_role[p*NALLOC+i] = ROLE_SATURATED;
      // hold some saturated allocations to a maximum rate of half the even-split level
      maximum = 38880;
      if (capped_percent > 0 && share_role[p*NALLOC+i] == ROLE_SATURATED && draw(100) < capped_percent) begin
        maximum = rate;
        if (maximum < 1) maximum = 1;
      end
      write_entry(p, i, ctrl_word(class_code, 0, i / per_onu, 1, 0, weight[i], 8), 0, 0, maximum);
      case (share_role[p*NALLOC+i])
        ROLE_IDLE: begin
          traffic_mode[p*NALLOC+i] = MODE_IDLE;
          traffic_rate[p*NALLOC+i] = 0;
        end
        ROLE_SATURATED: begin
          traffic_mode[p*NALLOC+i] = MODE_SATURATED;
          traffic_rate[p*NALLOC+i] = SATURATED_RATE;
        end
        ROLE_ON_OFF: begin
          traffic_mode[p*NALLOC+i] = MODE_ON_OFF;
          traffic_rate[p*NALLOC+i] = rate;
        end
        default: begin
          traffic_mode[p*NALLOC+i] = MODE_SATURATED;
          traffic_rate[p*NALLOC+i] = rate;
        end
      endcase
    end
    enable_onus(p, NONU);
    $display("port %0d: random weights, DBA cycle %0d frames, about %0d%% non-assured, even-split level %0.3f words per weight, %0d%% of the saturated held to a maximum rate",
             p, dba_cycle, na_percent, level, capped_percent);
  end
endtask

// Commit, then measure 64 DBA cycles on a round and DBA-cycle boundary after the warm-up. A
// longer DBA cycle is committed so that it flips at a frame number that is a multiple of 8,
// because its boundaries must meet those of the rounds.
task automatic share_run(input integer port_mask, input integer dba_cycle, input bit static_traffic,
                         output integer violations);
  integer p;
  integer first;
  integer warm;
  integer window;
  begin
    warm = share_warm;
    void'($value$plusargs("warm=%d", warm));
    window = (frames == 0) ? 64 * dba_cycle : frames;
    first = -1;
    for (p = 0; p < nports; p = p + 1) if (port_mask[p] && first < 0) first = p;
    traffic_epoch = traffic_epoch + 1;
    wait_bus;

    // read the frame number after the model has counted the frame start
    if (dba_cycle > 1) begin
      @(negedge clk);
      while (u_model.frame_num[first] % 8 != 7) begin
        wait_frames(first, 1);
        @(negedge clk);
      end
    end
    for (p = 0; p < nports; p = p + 1) if (port_mask[p]) commit_admitted(p);
    if (dba_cycle > 1 && u_model.last_flip_frame[first] % 8 != 0) begin
      tb_error($sformatf("port %0d: the commit flipped at frame %0d, so no DBA-cycle boundary meets a round",
                         first, u_model.last_flip_frame[first]));
      violations = 1;
    end else begin
      u_model.clear_statistics;
      share_window(port_mask, first, warm, window, static_traffic, violations);
    end
  end
endtask

// weighted shares of saturated sharing allocations over 64 DBA cycles
task automatic test_fair_share;
  integer p;
  integer ports;
  integer i;
  integer per_onu;
  integer warm;
  integer weight;
  integer failures;
  begin
    if (frames == 0) frames = 64;
    warm = 128;
    void'($value$plusargs("warm=%d", warm));
    ports = (NPORT > 1) ? 2 : 1;
    per_onu = NALLOC / NONU;
    bring_up(1'b0, 0);
    for (p = 0; p < ports; p = p + 1) begin
      set_port(p, 38000, 1, 1000, 10);
      for (i = 0; i < NALLOC; i = i + 1) begin
        if (p == 0) weight = (i < NALLOC / 2) ? 10 : 1;
        else weight = i % 8 + 1;
        write_entry(p, i, ctrl_word((p == 0) ? 3 : 2, 0, i / per_onu, 1, 0, weight, 8), 0, 0, 38880);
        traffic_mode[p*NALLOC+i] = MODE_SATURATED;
        traffic_rate[p*NALLOC+i] = 1 << 20;
        share_role[p*NALLOC+i] = ROLE_SATURATED;
      end
      enable_onus(p, NONU);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit(0);
      if (ports > 1) commit(1);
    join
    u_model.clear_statistics;
    share_window((ports > 1) ? 3 : 1, 0, warm, frames, 1'b1, failures);
  end
endtask

// weighted shares of saturated best-effort allocations with random weights
task automatic test_fair_share_random;
  integer p;
  integer i;
  integer per_onu;
  integer warm;
  integer weight;
  integer weight_sum;
  integer failures;
  begin
    if (frames == 0) frames = 64;
    warm = 128;
    void'($value$plusargs("warm=%d", warm));
    p = (NPORT > 2) ? 2 : NPORT - 1;
    per_onu = NALLOC / NONU;
    bring_up(1'b0, 0);

    // draw the weights from the test seed
    set_port(p, 38000, 1, 1000, 10);
    weight_sum = 0;
    for (i = 0; i < NALLOC; i = i + 1) begin
      weight = 1 + draw(255);
      weight_sum = weight_sum + weight;
      write_entry(p, i, ctrl_word(3, 0, i / per_onu, 1, 0, weight, 8), 0, 0, 38880);
      traffic_mode[p*NALLOC+i] = MODE_SATURATED;
      traffic_rate[p*NALLOC+i] = 1 << 20;
      share_role[p*NALLOC+i] = ROLE_SATURATED;
    end
    enable_onus(p, NONU);
    traffic_epoch = traffic_epoch + 1;
    $display("port %0d: %0d allocations, random weights 1 to 255, sum %0d", p, NALLOC, weight_sum);
    commit(p);
    u_model.clear_statistics;
    share_window(1 << p, p, warm, frames, 1'b1, failures);
  end
endtask

// random weights, a third idle and a third demand-limited, best-effort only
task automatic test_share_mixed;
  integer p;
  integer dba_cycle;
  integer violations;
  begin
    dba_cycle = 1;
    void'($value$plusargs("dba=%d", dba_cycle));
    p = (NPORT > 3) ? 3 : NPORT - 1;
    share_ideal_selfcheck;
    share_bring_up(1 << p);
    share_table(p, dba_cycle, 0, ROLE_LIMITED, 1'b0, 38000);
    share_run(1 << p, dba_cycle, 1'b1, violations);
  end
endtask

// Non-assured and best-effort allocations mixed on two ports. On port 0 the non-assured
// allocations are idle or demand-limited, so the best-effort class shares what they leave. On
// port 1 saturated non-assured allocations take the frame.
task automatic test_share_classes;
  integer violations;
  begin
    share_ideal_selfcheck;
    share_bring_up(3);
    share_table(0, 1, 30, ROLE_LIMITED, 1'b1, 38000);
    share_table(1, 1, 50, ROLE_LIMITED, 1'b0, 38000);
    share_run(3, 1, 1'b1, violations);
  end
endtask

// seeded on-off traffic on the allocations that are not saturated
task automatic test_share_on_off;
  integer p;
  integer violations;
  begin
    p = (NPORT > 3) ? 3 : NPORT - 1;
    share_ideal_selfcheck;
    share_bring_up(1 << p);
    share_table(p, 1, 0, ROLE_ON_OFF, 1'b0, 38000);
    share_run(1 << p, 1, 1'b0, violations);
  end
endtask

// run one test of this file
task automatic run_share_test(input string name);
  begin
    if (name == "share_mixed") test_share_mixed;
    else if (name == "share_classes") test_share_classes;
    else if (name == "share_on_off") test_share_on_off;
    else if (name == "fallback_order") test_fallback_order;
    else if (name == "onu_skip") test_onu_skip;
    else if (name == "rreq_last") test_rreq_last;
    else if (name == "admission") test_admission;
    else if (name == "zero_overhead") test_zero_overhead;
    else tb_error($sformatf("unknown test %s", name));
  end
endtask

// A commit on port 1 whose fallback build is queued while port 0's job runs passes 3 and 4 or
// while lr_bpl plans its map. The admission scan takes about 1,040 cycles and a map job about
// 4,200 cycles from its start (Assignment, Implementation), so COMMIT writes 1,500 to 4,500
// cycles after port 0's frame start queue the build from the middle of pass 3 to the end of the
// plan. Both ports carry a full table, so every plan is long and every fallback map is large.
task automatic test_fallback_order;
  integer round;
  integer offset;
  integer fallbacks;
  integer p;
  begin
    if (frames == 0) frames = 2;
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 20, co_offset, 0, 0);
    u_strobe.start_port(1, 20 + frame_cycles / 2, co_offset, 0, 0);
    wait_init;
    for (p = 0; p < 2; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, p);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit(0);
      commit(1);
    join
    tb_check(u_model.exp_result[0] == 1 && u_model.exp_result[1] == 1, "the tables of ports 0 and 1 were not admitted");
    u_model.clear_statistics;
    run_frames(0, 2);

    for (round = 0; round < 9; round = round + 1) begin
      offset = 1500 + round * 375;
      set_port(1, 38000 - round * 100, 1, 64, 3);
      load_full_table(1, round + 2);
      wait_bus;

      // time the COMMIT write from port 0's frame start
      wait_frames(0, 1);
      while (u_strobe.cycle < u_strobe.last_fs[0] + offset) @(negedge clk);
      $display("cycle %0d: round %0d, COMMIT on port 1 %0d cycles after port 0's frame start", tb_cycle,
               round, offset);
      commit(1);
      tb_check(u_model.exp_result[1] == 1, $sformatf("round %0d: the table of port 1 was not admitted", round));

      // show the new fallback map of port 1 with an early cut-off
      fallbacks = u_model.fallback_maps[1];
      wait_frames(1, 1);
      u_strobe.early_cutoff(1, 200);
      run_frames(1, frames);
      tb_check(u_model.fallback_maps[1] == fallbacks + 1,
               $sformatf("round %0d: %0d fallback maps on port 1, 1 expected", round,
                         u_model.fallback_maps[1] - fallbacks));
    end
    check_port(0, 20, 0);
    check_port(1, 20, -1);
    tb_check(u_model.flips[1] == 9, $sformatf("port 1: %0d flips, 9 expected", u_model.flips[1]));
  end
endtask

// words and overhead words of the last map used on port 0, and whether a group of ONUs is in it
task automatic last_map_words(input integer first_onu, input integer last_onu, output integer words,
                              output integer overhead, output bit seen);
  integer slot;
  integer k;
  integer alloc;
  integer onu;
  integer previous_onu;
  integer previous_end;
  reg [LR_GD_W-1:0] descriptor;
  begin
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    words = 0;
    overhead = 0;
    seen = 1'b0;
    previous_onu = -1;
    previous_end = -1;
    for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
      onu = u_model.cfg_active[alloc][LR_CFG_ONU_LSB+:LR_ONU_W];
      if (descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0) begin
        words = words + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
        if (onu != previous_onu || descriptor[LR_GD_START_LSB+:LR_WORD_W] != previous_end)
          overhead = overhead + u_model.active_overhead(0, descriptor[LR_GD_PROF_LSB+:LR_PROF_W]);
        if (onu >= first_onu && onu <= last_onu) seen = 1'b1;
        previous_onu = onu;
        previous_end = descriptor[LR_GD_START_LSB+:LR_WORD_W] + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
      end
    end
  end
endtask

// Disabled ONUs are skipped by the job, so their capacity goes to the enabled ONUs. Sixteen
// ONUs each hold one fixed and three saturated best-effort allocations of equal weight. ONUs 12
// to 15 are disabled in mid-frame: the map being built loses their descriptors at emission,
// and every later map must still fill the frame. They are enabled again by a write that
// completes at the edge that samples a frame start, which that frame's job must not see.
task automatic test_onu_skip;
  integer i;
  integer k;
  integer words;
  integer overhead;
  integer baseline;
  integer target;
  bit seen;
  bit error;
  reg [31:0] value;
  reg placed;
  begin
    if (frames == 0) frames = 4;
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 30000, 1, 64, 3);
    for (i = 0; i < 64; i = i + 1) begin
      if (i % 4 == 0) write_entry(0, i, ctrl_word(0, 0, i / 4, (i / 4) % 4, 0, 0, 0), 50, 0, 50);
      else write_entry(0, i, ctrl_word(3, 0, i / 4, (i / 4) % 4, 0, 4, 2), 0, 0, 38880);
      traffic_mode[i] = (i % 4 == 0) ? MODE_IDLE : MODE_SATURATED;
      traffic_rate[i] = (i % 4 == 0) ? 0 : SATURATED_RATE;
    end
    enable_onus(0, 16);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 10);

    // words of a full frame with every ONU enabled
    baseline = 0;
    for (k = 0; k < frames; k = k + 1) begin
      wait_frames(0, 1);
      last_map_words(12, 15, words, overhead, seen);
      if (baseline == 0 || words + overhead < baseline) baseline = words + overhead;
    end
    $display("port 0: a map with every ONU enabled holds at least %0d words with overheads", baseline);

    // disable ONUs 12 to 15 after a frame start
    wait_frames(0, 1);
    while (u_strobe.cycle < u_strobe.last_fs[0] + 500) @(negedge clk);
    value = u_model.onu_now[0][31:0];
    value[15:12] = 4'b0000;
    reg_write(port_reg(0, LR_P_ONU_EN0), value);
    $display("cycle %0d: ONUs 12 to 15 disabled 500 cycles after a frame start", tb_cycle);

    // the job of that frame start saw them enabled, so emission must drop their fixed grants
    wait_frames(0, 1);
    last_map_words(12, 15, words, overhead, seen);
    tb_check(!seen, "the map built before the disable sent a descriptor of a disabled ONU");
    wait_frames(0, 1);
    for (k = 0; k < frames; k = k + 1) begin
      wait_frames(0, 1);
      last_map_words(12, 15, words, overhead, seen);
      $display("port 0: map with ONUs 12 to 15 disabled holds %0d words and %0d overhead words", words, overhead);
      tb_check(!seen, "a descriptor of a disabled ONU was sent");
      tb_check(words + overhead >= baseline - baseline / 200,
               $sformatf("map with ONUs disabled holds %0d words with overheads, %0d with all enabled",
                         words + overhead, baseline));
    end

    // enable them again with a write at the edge that samples a frame start
    placed = 1'b0;
    while (!placed) begin
      @(negedge clk);
      target = u_strobe.next_fs[0];
      if (target - u_strobe.cycle > 50 && !u_apb.busy && cmd_head == cmd_tail) begin
        flip_follow_enable = 1'b0;
        while (u_strobe.cycle < target - 3) @(negedge clk);
        @(posedge clk);
        value[15:12] = 4'b1111;
        u_apb.apb_write(port_reg(0, LR_P_ONU_EN0), value, error);
        tb_check(!error, "ONU enable write at the frame start ended with PSLVERR");
        @(negedge clk);
        flip_follow_enable = 1'b1;
        placed = (u_model.log_cycle[u_model.log_count[0]-1] == u_model.last_fs_cycle[0]);
        tb_check(placed, $sformatf("ONU enable write completed %0d cycles away from the frame start edge",
                                   u_model.log_cycle[u_model.log_count[0]-1] - u_model.last_fs_cycle[0]));
      end else begin
        wait_frames(0, 1);
      end
    end
    $display("cycle %0d: ONUs 12 to 15 enabled at the edge of a frame start", tb_cycle);
    wait_frames(0, 1);
    last_map_words(12, 15, words, overhead, seen);
    tb_check(!seen, "the job of the frame start at the enable write granted the enabled ONUs");
    wait_frames(0, 2);
    last_map_words(12, 15, words, overhead, seen);
    tb_check(seen, "ONUs 12 to 15 still get nothing two frames after they were enabled");
    run_frames(0, frames);
    check_port(0, 3 * frames + 8, 0);
  end
endtask

// report-request flag on the last descriptor of each allocation
integer rreq_first_frame;
integer rreq_last_frame;
integer rreq_granted[0:NALLOC-1];
integer rreq_used[0:NALLOC-1];
integer rreq_moved;
integer rreq_split;
integer rreq_maps;
integer rreq_misplaced;

// count granted words and the flag positions of every used map of port 0 in the window
initial begin : rreq_grants
  integer seen_total;
  integer slot;
  integer k;
  integer m;
  integer alloc;
  integer first_index;
  integer last_index;
  integer last_start;
  reg [LR_GD_W-1:0] descriptor;
  seen_total = 0;
  rreq_first_frame = -1;
  rreq_last_frame = -1;
  forever begin
    @(negedge clk);
    while (seen_total < g_port[0].u_dn.used_total) begin
      slot = seen_total % g_port[0].u_dn.RING;
      seen_total = seen_total + 1;
      if (g_port[0].u_dn.used_frame[slot] >= rreq_first_frame && g_port[0].u_dn.used_frame[slot] <= rreq_last_frame &&
          rreq_first_frame >= 0) begin
        rreq_maps = rreq_maps + 1;
        for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
          descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
          alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
          rreq_granted[alloc] = rreq_granted[alloc] + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
          if (descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0 && !u_model.cfg_active[alloc][LR_CFG_TM]) begin

            // first, last and flagged descriptors of this allocation
            first_index = -1;
            last_index = -1;
            last_start = -1;
            for (m = 0; m < g_port[0].u_dn.used_count[slot]; m = m + 1) begin
              if (g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+m][LR_GD_ALLOC_LSB+:LR_ALLOC_W] == alloc &&
                  g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+m][LR_GD_SIZE_LSB+:LR_WORD_W] != 0) begin
                if (first_index < 0) first_index = m;
                last_index = m;
              end
            end
            if (descriptor[LR_GD_RREQ] != (k == last_index)) rreq_misplaced = rreq_misplaced + 1;
            if (k == last_index && k != first_index) rreq_moved = rreq_moved + 1;
            if (k == last_index && k != first_index && alloc % 2 == 1) rreq_split = rreq_split + 1;
          end
        end
      end
    end
  end
end

// count used words of the allocation records of port 0 by the frame of their burst
always @(posedge clk) begin : rreq_records
  reg [LR_ST_W-1:0] record;
  integer current;
  integer frame;
  integer tag;
  record = status_data[0+:LR_ST_W];
  tag = record[LR_ST_FTAG_LSB+:LR_FTAG_W];
  if (rst_n && status_valid[0] && status_ready[0] && record[LR_ST_KIND] == LR_ST_KIND_ALLOC &&
      rreq_first_frame >= 0) begin
    current = g_port[0].u_up.frame_number;
    frame = current - ((current - tag) % 16 + 16) % 16;
    if (frame >= rreq_first_frame && frame <= rreq_last_frame)
      rreq_used[record[LR_ST_ALLOC_LSB+:LR_ALLOC_W]] = rreq_used[record[LR_ST_ALLOC_LSB+:LR_ALLOC_W]] +
          record[LR_ST_USED_LSB+:LR_WORD_W];
  end
end

// Twelve ONUs each hold a spread-4 allocation with assured words and a large assured allocation,
// so every regular burst is split at clusters and the spread allocation has descriptors before
// and after its regular grant. Both are demand-limited, served every frame, and their traffic
// stops every other four frames so that the queues run empty. With the report taken after the
// allocation's last grant of the frame, no grant ever exceeds the words the ONU holds, so every
// granted word is used. A report taken earlier counts words that the later grants drain, and
// the grants after it find the queue empty. The maximum rates lie above the assured rates, so
// that the allocations are polled before their first report.
task automatic test_rreq_last;
  integer i;
  integer onu;
  integer wasted;
  integer worst;
  integer worst_index;
  integer start_frame;
  integer chunk;
  integer fixed_wasted;
  begin
    if (frames == 0) frames = 24;
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 38000, 1, 64, 3);
    for (i = 0; i < 24; i = i + 1) begin
      onu = i / 2;
      if (i % 2 == 0) write_entry(0, i, ctrl_word(1, 0, onu, onu % 4, 2, 0, 4), 16, 400, 800);
      else write_entry(0, i, ctrl_word(1, 0, onu, onu % 4, 0, 0, 4), 0, 2000, 2100);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = (i % 2 == 0) ? 300 : 1500;
    end
    enable_onus(0, 12);
    traffic_epoch = traffic_epoch + 1;
    commit_admitted(0);
    u_model.clear_statistics;
    run_frames(0, 8);

    // measure over the frames, then wait for their records
    for (i = 0; i < NALLOC; i = i + 1) begin
      rreq_granted[i] = 0;
      rreq_used[i] = 0;
    end
    rreq_moved = 0;
    rreq_split = 0;
    rreq_maps = 0;
    rreq_misplaced = 0;
    start_frame = g_port[0].u_dn.frame_number + 2;
    rreq_last_frame = start_frame + frames - 1;
    rreq_first_frame = start_frame;

    // stop and restart the traffic every four frames, so that queues run empty
    for (chunk = 0; chunk * 4 < frames + 4; chunk = chunk + 1) begin
      for (i = 0; i < 24; i = i + 1) traffic_mode[i] = (chunk % 2 == 0) ? MODE_SATURATED : MODE_IDLE;
      traffic_epoch = traffic_epoch + 1;
      run_frames(0, 4);
    end

    // fixed words are granted whatever the demand, so only allocations without them are held to zero
    wasted = 0;
    fixed_wasted = 0;
    worst = 0;
    worst_index = 0;
    for (i = 0; i < 24; i = i + 1) begin
      if (i % 2 == 0) begin
        fixed_wasted = fixed_wasted + rreq_granted[i] - rreq_used[i];
      end else begin
        wasted = wasted + rreq_granted[i] - rreq_used[i];
        if (rreq_granted[i] - rreq_used[i] > worst) begin
          worst = rreq_granted[i] - rreq_used[i];
          worst_index = i;
        end
      end
    end
    $display("port 0, frames %0d to %0d: %0d maps, %0d report requests after the first descriptor, %0d of them on split grants, %0d misplaced",
             rreq_first_frame, rreq_last_frame, rreq_maps, rreq_moved, rreq_split, rreq_misplaced);
    $display("port 0: %0d granted words unused by the allocations without fixed words (worst allocation %0d, %0d words), %0d by the spread allocations with their fixed words",
             wasted, worst_index, worst, fixed_wasted);
    tb_check(rreq_maps == frames, $sformatf("%0d maps measured of %0d", rreq_maps, frames));
    tb_check(rreq_moved >= frames, $sformatf("only %0d report requests fell after an allocation's first descriptor",
                                             rreq_moved));
    tb_check(rreq_split > 0, "no split grant carried the report request after its first piece");
    tb_check(rreq_misplaced == 0, $sformatf("%0d descriptors with the report-request flag misplaced", rreq_misplaced));
    tb_check(wasted == 0, $sformatf("%0d granted words found the queue empty", wasted));
    check_port(0, frames + 10, 0);
  end
endtask

// commit and compare the result with the values worked out from the admission rules
task automatic admission_case(input string name, input integer result, input integer rule, input integer index,
                              input integer total);
  reg [31:0] status;
  reg [31:0] detail;
  begin
    commit(0);
    reg_read(port_reg(0, LR_P_COMMIT_STATUS), status);
    reg_read(port_reg(0, LR_P_COMMIT_DETAIL), detail);
    $display("%s: result %0d, rule %0d, index %0d, total %0d", name, status[5:4], detail[3:0], detail[13:4],
             detail[31:16]);
    tb_check(status[5:4] == result && detail[3:0] == rule && detail[13:4] == index && detail[31:16] == total,
             $sformatf("%s: result %0d rule %0d index %0d total %0d, expected %0d %0d %0d %0d", name, status[5:4],
                       detail[3:0], detail[13:4], detail[31:16], result, rule, index, total));
  end
endtask

// Admission reserves and the zero-overhead rule. One hundred assured-only ONUs fill a capacity of
// 30,000 words exactly once each keeps one 7-word overhead, and every assured word must then be
// granted in every frame while best-effort allocations of the same ONUs press for more. The
// maximum rate lies 8 words above the assured rate, because a poll is an excess word and an
// allocation that is never polled never reports. The other cases are rejected by the capacity,
// overhead and burst rules.
task automatic test_admission;
  integer i;
  integer k;
  integer slot;
  integer alloc;
  integer short;
  integer words[0:199];
  reg [LR_GD_W-1:0] descriptor;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;

    // assured rates that fill the capacity with the reserved overheads
    set_port(0, 30000, 1, 64, 3);
    for (i = 0; i < 200; i = i + 1) begin
      if (i < 100) write_entry(0, i, ctrl_word(1, 0, i, 1, 0, 0, 4), 0, 293, 301);
      else write_entry(0, i, ctrl_word(3, 0, i - 100, 1, 0, 1, 8), 0, 0, 38880);
      traffic_mode[i] = MODE_SATURATED;
      traffic_rate[i] = SATURATED_RATE;
    end
    enable_onus(0, 100);
    traffic_epoch = traffic_epoch + 1;
    admission_case("assured-only ONUs at capacity", 1, 0, 0, 30000);
    u_model.clear_statistics;
    run_frames(0, 8);
    short = 0;
    for (k = 0; k < 6; k = k + 1) begin
      wait_frames(0, 1);
      slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
      for (i = 0; i < 200; i = i + 1) words[i] = 0;
      for (i = 0; i < g_port[0].u_dn.used_count[slot]; i = i + 1) begin
        descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+i];
        alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
        if (alloc < 200) words[alloc] = words[alloc] + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
      end
      for (i = 0; i < 100; i = i + 1) if (words[i] != 293) short = short + 1;
    end
    tb_check(short == 0, $sformatf("%0d assured grants of 293 words were not made in full over 6 frames", short));
    check_port(0, 8, 0);

    // seven more words break the capacity rule, 30,000 + 7 x 100
    for (i = 0; i < 100; i = i + 1) write_entry(0, i, ctrl_word(1, 0, i, 1, 0, 0, 4), 0, 300, 308);
    admission_case("assured rates without room for the overheads", 2, 6, 0, 30700);

    // a zero-overhead profile named by entry 57, and one named by no entry
    for (i = 0; i < 100; i = i + 1) write_entry(0, i, ctrl_word(1, 0, i, 1, 0, 0, 4), 0, 293, 301);
    queue_access(1'b1, port_reg(0, LR_P_PROFILE3), 32'd0);
    admission_case("zero-overhead profile named by no entry", 1, 0, 0, 30000);
    write_entry(0, 57, ctrl_word(1, 0, 57, 3, 0, 0, 4), 0, 293, 301);
    write_entry(0, 157, ctrl_word(3, 0, 57, 3, 0, 1, 8), 0, 0, 38880);
    admission_case("zero-overhead profile named by entry 57", 2, 10, 57, 29993);

    // 256 sharing-only ONUs reserve no regular burst, so a spread-2 allocation and its two
    // clusters fit
    queue_access(1'b1, port_reg(0, LR_P_PROFILE3), {8'd0, 8'd1, 8'd2, 8'd1});
    set_port(0, 38000, 1, 64, 3);
    for (i = 0; i < 256; i = i + 1) write_entry(0, i, ctrl_word(3, 0, i, 1, 0, 1, 8), 0, 0, 38880);
    write_entry(0, 256, ctrl_word(0, 0, 0, 1, 1, 0, 0), 8, 0, 8);
    admission_case("256 sharing-only ONUs and a spread allocation", 1, 0, 0, 256 * 7 + 8 + 2 * 7 + 2 * 33);

    // 256 ONUs with assured words reserve one burst each and leave none for the clusters
    for (i = 0; i < 256; i = i + 1) write_entry(0, i, ctrl_word(1, 0, i, 1, 0, 0, 4), 0, 1, 9);
    admission_case("256 assured ONUs and a spread allocation", 2, 9, 0, 256 * 8 + 8 + 2 * 7 + 2 * 33);
    for (i = 0; i < 256; i = i + 1) write_entry(0, i, ctrl_word(3, 0, i, 1, 0, 1, 8), 0, 0, 38880);
    write_entry(0, 256, 32'd0, 0, 0, 0);
    admission_case("256 served ONUs", 1, 0, 0, 256 * 7);
  end
endtask

// Zero-overhead profiles at the top level. Sixteen ONUs hold a 50-word fixed allocation and a
// saturated best-effort one on profile 1 (7 words), which is admitted with a total of
// 16 x 50 + 16 x 7 = 912. A zero profile that no valid entry names is admitted; one named by a
// sharing-only ONU, or by a spread allocation behind an invalid entry that names it too, is
// rejected with rule OVERHEAD; a one-word profile is admitted; and an entry that also breaks
// rule RATE reports that lower rule unless a lower index names a zero profile. Maps must keep
// matching the model, with the configuration of the last admitted commit.
task automatic test_zero_overhead;
  integer i;
  reg [31:0] ctrl;
  begin
    reset_block(10);
    repeat (20) @(posedge clk);
    watchdog_enable = 1'b1;
    u_strobe.frame_length = frame_cycles;
    u_strobe.start_port(0, 200, co_offset, 0, 0);
    wait_init;
    set_port(0, 38000, 1, 64, 3);
    for (i = 0; i < 16; i = i + 1) begin
      write_entry(0, i, ctrl_word(0, 0, i, 1, 0, 0, 0), 50, 0, 50);
      write_entry(0, 16 + i, ctrl_word(3, 0, i, 1, 0, 4, 8), 0, 0, 38880);
      traffic_mode[16+i] = MODE_SATURATED;
      traffic_rate[16+i] = SATURATED_RATE;
    end
    enable_onus(0, 32);
    traffic_epoch = traffic_epoch + 1;
    admission_case("fixed and best-effort table", 1, 0, 0, 912);
    u_model.clear_statistics;
    run_frames(0, 4);

    // a zero profile that no valid entry names, so H is 14 from profile 0
    queue_access(1'b1, port_reg(0, LR_P_PROFILE2), 32'd0);
    admission_case("zero-overhead profile 2 named by no entry", 1, 0, 0, 912);
    run_frames(0, 4);

    // a sharing-only ONU on the zero profile
    write_entry(0, 40, ctrl_word(3, 0, 20, 2, 0, 4, 8), 0, 0, 38880);
    admission_case("zero-overhead profile named by best-effort entry 40", 2, 10, 40, 912);

    // An invalid entry on the zero profile, then a spread-2 allocation of 8 fixed words on it.
    // Its two clusters of 4 words add 2 x (14 + 1) to the total of 808 + 112.
    ctrl = ctrl_word(3, 0, 20, 2, 0, 4, 8);
    ctrl[LR_CFG_VALID] = 1'b0;
    write_entry(0, 40, ctrl, 0, 0, 38880);
    write_entry(0, 41, ctrl_word(0, 0, 21, 2, 1, 0, 0), 8, 0, 8);
    admission_case("zero-overhead profile named by spread entry 41", 2, 10, 41, 950);

    // a one-word profile is admitted: 808 + 112 + 1 + 2 x 1 + 2 x 15
    queue_access(1'b1, port_reg(0, LR_P_PROFILE2), 32'd1);
    admission_case("one-word profile named by spread entry 41", 1, 0, 0, 953);
    run_frames(0, 4);

    // entry 42 breaks rule RATE on a zero profile, then entry 39 names the zero profile too
    queue_access(1'b1, port_reg(0, LR_P_PROFILE3), 32'd0);
    write_entry(0, 42, ctrl_word(1, 0, 22, 3, 0, 0, 0), 0, 10, 5);
    admission_case("rule RATE and a zero profile on entry 42", 2, 1, 42, 963);
    write_entry(0, 39, ctrl_word(3, 0, 23, 3, 0, 1, 8), 0, 0, 100);
    admission_case("zero-overhead profile named by entry 39 below entry 42", 2, 10, 39, 963);

    // maps still follow the last admitted table
    run_frames(0, 4);
    check_port(0, 14, 0);
  end
endtask

