// Top-level tests

// count grant transfers of one port
integer grant_transfers[0:NPORT-1];
integer status_transfers;
integer first_status_cycle;
integer tb_cycle;

initial begin : count_transfers
  integer p;
  status_transfers = 0;
  first_status_cycle = -1;
  tb_cycle = 0;
  for (p = 0; p < nports; p = p + 1) grant_transfers[p] = 0;
  forever begin
    @(posedge clk);
    tb_cycle = tb_cycle + 1;
    for (p = 0; p < nports; p = p + 1) if (grant_valid[p] && grant_ready[p]) grant_transfers[p] = grant_transfers[p] + 1;
    if (|(status_valid & status_ready)) begin
      status_transfers = status_transfers + 1;
      if (first_status_cycle < 0) first_status_cycle = tb_cycle;
    end
  end
end

// wait for frames while printing progress
task automatic run_frames(input integer p, input integer count);
  integer done;
  begin
    for (done = 0; done < count; done = done + 1) begin
      wait_frames(p, 1);
      if (done % 10 == 9 || done == count - 1)
        $display("cycle %0d: %0d of %0d frames on port %0d, %0d maps compared", tb_cycle, done + 1, count,
                 p, u_model.compared_maps[p]);
    end
  end
endtask

// reset, registers, one small table, ten frames
task automatic test_smoke;
  reg [31:0] value;
  integer i;
  integer p;
  begin
    if (frames == 0) frames = 10;
    bring_up(1'b0, 3);

    // registers
    reg_read(LR_REG_ID, value);
    tb_check(value == LR_ID_VALUE, $sformatf("ID reads %h", value));
    reg_read(LR_REG_VERSION, value);
    tb_check(value == LR_VERSION_VALUE, $sformatf("VERSION reads %h", value));
    reg_read(LR_REG_PARAMS, value);
    reg_write(LR_REG_SCRATCH, 32'hA5C3_0F96);
    reg_read(LR_REG_SCRATCH, value);
    tb_check(value == 32'hA5C3_0F96, $sformatf("SCRATCH reads %h", value));
    reg_read(port_reg(0, LR_P_DBA_CYCLE), value);
    tb_check(value == 1, $sformatf("DBA_CYCLE resets to %0d", value));

    // one small table on port 0
    set_port(0, 38000, 2, 32, 2);
    load_small_table(0, 0);
    enable_onus(0, 8);
    for (i = 0; i < 18; i = i + 1) begin
      traffic_mode[i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_ON_OFF;
      traffic_rate[i] = 300;
    end
    traffic_epoch = traffic_epoch + 1;
    commit(0);
    u_model.clear_statistics;
    run_frames(0, frames);
    check_port(0, frames - 1, 0);
    tb_check(u_model.used_maps[0] >= frames - 1, "port 0 used maps");
    for (p = 1; p < nports; p = p + 1) check_port(p, frames - 2, 0);
  end
endtask

// four loaded ports: map build time, or fallback maps over a long run
task automatic test_loaded(input bit timing);
  integer p;
  integer slowest;
  integer done;
  integer fallbacks;
  integer start_frames[0:NPORT-1];
  begin
    if (frames == 0) frames = timing ? 12 : 40;
    bring_up(timing, 300);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, p % 3 + 1, 64, 3);
      load_full_table(p, 0);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
      if (!timing) corrupt_permille[p] = 5;
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit_admitted(0);
      if (NPORT > 1) commit_admitted(1);
      if (NPORT > 2) commit_admitted(2);
      if (NPORT > 3) commit_admitted(3);
    join

    // settle one frame, then run until every port has seen its frames
    run_frames(0, 2);
    u_model.clear_statistics;
    for (p = 0; p < nports; p = p + 1) start_frames[p] = u_strobe.fs_count[p];
    done = 0;
    slowest = 0;
    while (slowest < frames) begin
      @(posedge clk);
      slowest = u_strobe.fs_count[0] - start_frames[0];
      for (p = 1; p < nports; p = p + 1)
        if (u_strobe.fs_count[p] - start_frames[p] < slowest) slowest = u_strobe.fs_count[p] - start_frames[p];
      if (slowest != done && (slowest % 10 == 0 || slowest == frames)) begin
        fallbacks = 0;
        for (p = 0; p < nports; p = p + 1) fallbacks = fallbacks + u_model.fallback_maps[p];
        $display("cycle %0d: every port has run %0d of %0d frames, %0d fallback maps so far", tb_cycle, slowest,
                 frames, fallbacks);
      end
      done = slowest;
    end
    for (p = 0; p < nports; p = p + 1) begin

      // the ports drift, so each is held to the frames it saw
      check_port(p, u_strobe.fs_count[p] - start_frames[p] - 1, 0);
      $display("port %0d: %0d frames, %0d maps compared, %0d fallback maps, worst end-of-map offered %0d cycles after frame start, target %0d",
               p, u_strobe.fs_count[p] - start_frames[p], u_model.compared_maps[p], u_model.fallback_maps[p],
               u_model.eom_latency_worst[p], TARGET_CYCLES);
      if (timing)
        tb_check(u_model.eom_latency_worst[p] <= TARGET_CYCLES &&
                 u_model.eom_latency_count[p] >= u_strobe.fs_count[p] - start_frames[p] - 1,
                 $sformatf("port %0d: map complete %0d cycles after frame start, target %0d", p,
                           u_model.eom_latency_worst[p], TARGET_CYCLES));
    end
    $display("every port ran at least %0d frames with its fallback maps counted", frames);
  end
endtask

// commits with a flip while the ports carry traffic
task automatic test_commit_traffic;
  integer round;
  integer p;
  integer ports;
  begin
    if (frames == 0) frames = 3;
    ports = (NPORT > 1) ? 2 : 1;
    bring_up(1'b0, 200);
    for (p = 0; p < ports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, 0);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_ON_OFF, (2 * 38000) / NALLOC + 1);
      ready_percent[p] = 70;
    end
    fork
      commit(0);
      if (ports > 1) commit(1);
    join
    u_model.clear_statistics;
    for (round = 1; round <= 3; round = round + 1) begin
      $display("commit round %0d", round);
      for (p = 0; p < ports; p = p + 1) begin
        set_port(p, 38000 - round * 500, round % 3 + 1, 64, 3);
        load_full_table(p, round);
      end
      fork
        commit(0);
        if (ports > 1) commit(1);
      join
      run_frames(0, frames);
    end
    for (p = 0; p < ports; p = p + 1) begin
      check_port(p, 3 * frames, 0);
      tb_check(u_model.flips[p] == 3, $sformatf("port %0d: %0d flips, 3 expected", p, u_model.flips[p]));
    end
  end
endtask

// a commit written in the cycle of a DBA-cycle boundary
task automatic test_commit_boundary;
  integer p;
  integer ports;
  integer target;
  integer boundary_frame;
  integer bank_before;
  reg [31:0] value;
  bit error;
  reg placed;
  begin
    if (frames == 0) frames = 3;
    ports = (NPORT > 1) ? 2 : 1;
    bring_up(1'b0, 0);
    for (p = 0; p < ports; p = p + 1) begin
      set_port(p, 38000, (p == 0) ? 1 : 3, 64, 3);
      load_small_table(p, 0);
      enable_onus(p, 8);
      ready_percent[p] = 80;
    end
    fork
      commit(0);
      if (ports > 1) commit(1);
    join
    u_model.clear_statistics;

    for (p = 0; p < ports; p = p + 1) begin
      load_small_table(p, 7);
      placed = 1'b0;
      while (!placed) begin

        // find a frame start that is a boundary and line the write up with it
        @(negedge clk);
        target = u_strobe.next_fs[p];
        if (u_model.dba_index[p] + 1 >= u_model.reg_active[p*12+1][3:0] && target - u_strobe.cycle > 50 &&
            !u_apb.busy && cmd_head == cmd_tail) begin
          flip_follow_enable = 1'b0;
          while (u_strobe.cycle < target - 3) @(negedge clk);
          @(posedge clk);
          bank_before = u_model.active_bank[p];
          u_apb.apb_write(port_reg(p, LR_P_COMMIT), 32'd1, error);
          tb_check(!error, "COMMIT at the boundary ended with PSLVERR");
          @(negedge clk);
          flip_follow_enable = 1'b1;
          boundary_frame = u_model.frame_num[p];
          tb_check(u_model.commit_cycle[p] == u_model.last_fs_cycle[p],
                   $sformatf("port %0d: commit completed %0d cycles away from the frame start edge", p,
                             u_model.commit_cycle[p] - u_model.last_fs_cycle[p]));
          placed = 1'b1;
        end else begin
          wait_frames(p, 1);
        end
      end

      // the flip must wait for a later boundary
      repeat (40) @(posedge clk);
      reg_read(port_reg(p, LR_P_BANK), value);
      tb_check(value[0] == bank_before, $sformatf("port %0d: bank flipped at the boundary of the commit", p));
      commit_wait(p);
      tb_check(u_model.flips[p] == 1 && u_model.last_flip_frame[p] > boundary_frame,
               $sformatf("port %0d: flip at frame %0d, commit at boundary frame %0d", p,
                         u_model.last_flip_frame[p], boundary_frame));
      run_frames(p, frames);
    end
    for (p = 0; p < ports; p = p + 1) check_port(p, 2 * frames, 0);
  end
endtask

// reports streaming to allocations that pass 1 is reading
task automatic test_report_during_pass1;
  integer round;
  integer lead;
  integer i;
  integer tag;
  begin
    if (frames == 0) frames = 8;
    bring_up(1'b0, 0);
    set_port(0, 38000, 1, 64, 3);
    load_full_table(0, 0);
    enable_onus(0, NONU);
    set_table_traffic(0, MODE_ON_OFF, (2 * 38000) / NALLOC + 1);
    commit(0);
    u_model.clear_statistics;
    for (round = 0; round < frames; round = round + 1) begin
      lead = (round % 4) * 400 + 100;
      while (u_strobe.next_fs[0] - u_strobe.cycle != lead) @(negedge clk);
      tag = (g_port[0].u_up.frame_number) % 16;
      $display("cycle %0d: reports for all %0d allocations start %0d cycles before frame start", tb_cycle,
               NALLOC, lead);
      for (i = 0; i < NALLOC; i = i + 1) g_port[0].u_up.inject_report(i, draw(4000), tag);
      run_frames(0, 1);
    end
    run_frames(0, 2);
    check_port(0, frames + 1, 0);
    $display("port 0: %0d status records transferred at a strobe edge", u_model.edge_records[0]);
    tb_check(u_model.edge_records[0] > 0, "no status record was transferred at the edge of a strobe");
  end
endtask

// early cut-off while the job is queued, running, planned and emitted
task automatic test_early_cutoff;
  integer p;
  integer step;
  integer fallbacks;
  integer transfers;
  integer offsets[0:3];
  begin
    if (frames == 0) frames = 2;
    bring_up(1'b1, 0);
    for (p = 0; p < nports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, p);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_ON_OFF, (2 * 38000) / NALLOC + 1);
    end
    traffic_epoch = traffic_epoch + 1;
    fork
      commit(0);
      if (NPORT > 1) commit(1);
      if (NPORT > 2) commit(2);
      if (NPORT > 3) commit(3);
    join
    u_model.clear_statistics;
    run_frames(0, 1);

    // last port cut off while its job waits behind the others
    p = NPORT - 1;
    fallbacks = u_model.fallback_maps[p];
    wait_frames(p, 1);
    u_strobe.early_cutoff(p, 1500);
    $display("cycle %0d: port %0d cut off 1,500 cycles after its frame start", tb_cycle, p);
    run_frames(p, 1 + frames);
    tb_check(u_model.fallback_maps[p] == fallbacks + 1,
             $sformatf("port %0d: a queued job cut off gave %0d fallback maps", p, u_model.fallback_maps[p] - fallbacks));

    // port 0 cut off in passes 1, 2 or 3, and 4 or planning
    offsets[0] = 800;
    offsets[1] = 2600;
    offsets[2] = 3800;
    offsets[3] = 4300;
    for (step = 0; step < 4; step = step + 1) begin
      wait_frames(0, 1);
      u_strobe.early_cutoff(0, offsets[step]);
      $display("cycle %0d: port 0 cut off %0d cycles after its frame start", tb_cycle, offsets[step]);
      run_frames(0, 1 + frames);
    end

    // port 1 cut off during a slow emission
    p = (NPORT > 1) ? 1 : 0;
    ready_percent[p] = 3;
    fallbacks = u_model.fallback_maps[p];
    wait_frames(p, 1);
    transfers = grant_transfers[p];
    while (grant_transfers[p] < transfers + 20) @(posedge clk);
    u_strobe.early_cutoff(p, 0);
    $display("cycle %0d: port %0d cut off during emission", tb_cycle, p);
    wait_frames(p, 1);
    ready_percent[p] = 100;
    tb_check(u_model.fallback_maps[p] == fallbacks + 1,
             $sformatf("port %0d: cut-off during emission gave %0d fallback maps", p, u_model.fallback_maps[p] - fallbacks));
    run_frames(p, frames);
    for (p = 0; p < nports; p = p + 1) check_port(p, frames + 1, -1);
  end
endtask

// ONU disabled with grants in a built map, an emitting map and the fallback map
task automatic test_onu_disable;
  integer i;
  integer k;
  integer count;
  integer transfers;
  integer onu;
  integer slot;
  reg [LR_GD_W-1:0] descriptor;
  reg found;
  begin
    if (frames == 0) frames = 2;
    bring_up(1'b0, 0);
    set_port(0, 38000, 1, 64, 3);
    load_small_table(0, 0);
    enable_onus(0, 8);
    for (i = 0; i < 18; i = i + 1) begin
      traffic_mode[i] = (i % 4 == 0 || i == 16) ? MODE_IDLE : MODE_SATURATED;
      traffic_rate[i] = 300;
    end
    traffic_epoch = traffic_epoch + 1;
    commit(0);
    u_model.clear_statistics;
    run_frames(0, 1);

    // disabled just before the frame start, so the job still grants it and emission drops it
    while (u_strobe.next_fs[0] - u_strobe.cycle != 300) @(negedge clk);
    set_onu(0, 2, 1'b0);
    $display("cycle %0d: ONU 2 disabled before the frame start of the map that grants it", tb_cycle);
    wait_frames(0, 2);
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    found = 1'b0;
    for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      if (descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] != 0 && descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] / 4 == 2 &&
          descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] < 16)
        found = 1'b1;
    end
    tb_check(!found, "a descriptor of disabled ONU 2 was sent");
    set_onu(0, 2, 1'b1);
    run_frames(0, frames);

    // disabled while the map is being sent
    ready_percent[0] = 5;
    wait_frames(0, 1);
    transfers = grant_transfers[0];
    while (grant_transfers[0] < transfers + 3) @(posedge clk);
    set_onu(0, 3, 1'b0);
    $display("cycle %0d: ONU 3 disabled while its map is sent", tb_cycle);
    wait_frames(0, 1);
    ready_percent[0] = 100;
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    found = 1'b0;
    for (k = 0; k < g_port[0].u_dn.used_count[slot]; k = k + 1) begin
      descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD+k];
      if (descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W] == 12) found = 1'b1;
    end
    tb_check(found, "the map in emission lost the fixed grant of ONU 3");
    set_onu(0, 3, 1'b1);
    run_frames(0, frames);

    // only ONU 4 has fixed words, then it is disabled and the fallback map is sent
    for (i = 0; i < 16; i = i + 1)
      if (i % 4 == 0) write_entry(0, i, ctrl_word(1, 0, i / 4, (i / 4) % 4, 0, 0, 4), 0, 100, 200);
    commit(0);
    run_frames(0, frames);
    set_onu(0, 4, 1'b0);
    wait_frames(0, 1);
    u_strobe.early_cutoff(0, 100);
    $display("cycle %0d: ONU 4 disabled, port 0 cut off early", tb_cycle);
    wait_frames(0, 1);
    slot = (g_port[0].u_dn.used_total - 1) % g_port[0].u_dn.RING;
    descriptor = g_port[0].u_dn.used_desc[slot*g_port[0].u_dn.MAXD];
    tb_check(g_port[0].u_dn.used_fallback[slot] && g_port[0].u_dn.used_count[slot] == 1 &&
             descriptor == (47'd1 << LR_GD_EOM),
             $sformatf("fallback map of a disabled ONU: fallback %0d, %0d descriptors, first %h",
                       g_port[0].u_dn.used_fallback[slot], g_port[0].u_dn.used_count[slot], descriptor));
    set_onu(0, 4, 1'b1);
    run_frames(0, frames);
    check_port(0, 4 * frames, -1);
  end
endtask

// reset from an unknown state, then every control output known while idle and through
// the initialization sweep; the gate-level netlist runs this too
task automatic test_reset_state;
  reg [31:0] value;
  integer cycle;
  begin
    reset_block(10);
    for (cycle = 0; cycle < 64; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      tb_check((^{pready, pslverr, status_ready, grant_valid, timeline_valid, irq}) !== 1'bx,
               $sformatf("cycle %0d after reset: a control output is unknown: pready %b pslverr %b status_ready %b grant_valid %b timeline_valid %b irq %b",
                         cycle, pready, pslverr, status_ready, grant_valid, timeline_valid, irq));
    end
    wait_init;
    reg_read(LR_REG_ID, value);
    tb_check(value == LR_ID_VALUE, $sformatf("ID reads %h", value));
    reg_read(LR_REG_STATUS, value);
    tb_check((^value) !== 1'bx, $sformatf("STATUS reads %b", value));
    tb_check((^{pready, pslverr, status_ready, grant_valid, timeline_valid, irq}) !== 1'bx,
             "a control output is unknown after initialization");
    tb_check(grant_valid == {NPORT{1'b0}} && timeline_valid == {NPORT{1'b0}} && irq == {NPORT{1'b0}},
             $sformatf("outputs active with no strobe: grant_valid %b timeline_valid %b irq %b",
                       grant_valid, timeline_valid, irq));
  end
endtask

// reset in mid-traffic, then accesses in the first cycle after reset
task automatic test_reset_traffic;
  integer p;
  integer ports;
  integer i;
  integer init_cycle;
  reg [31:0] value;
  reg [31:0] table_value;
  bit error;
  bit table_error;
  begin
    if (frames == 0) frames = 3;
    ports = (NPORT > 1) ? 2 : 1;
    bring_up(1'b0, 100);
    for (p = 0; p < ports; p = p + 1) begin
      set_port(p, 38000, 2, 64, 3);
      load_full_table(p, 0);
      enable_onus(p, NONU);
      set_table_traffic(p, MODE_SATURATED, (2 * 38000) / NALLOC + 1);
      ready_percent[p] = 50;
    end
    fork
      commit(0);
      if (ports > 1) commit(1);
    join
    run_frames(0, frames);

    // reset twice while port 0 sends a map, with a register and then a table access first
    for (i = 0; i < 2; i = i + 1) begin
      if (i == 1) begin
        for (p = 0; p < nports; p = p + 1) u_strobe.start_port(p, 20 + draw(frame_cycles), co_offset, 0, 0);
        for (p = 0; p < ports; p = p + 1) begin
          set_port(p, 38000, 2, 64, 3);
          load_small_table(p, 0);
          enable_onus(p, 8);
        end
        commit(0);
        run_frames(0, 1);
      end
      while (!grant_valid[0]) @(posedge clk);
      repeat (7) @(posedge clk);
      flip_follow_enable = 1'b0;
      wait_bus;
      while (u_apb.busy) @(posedge clk);
      @(negedge clk);
      $display("cycle %0d: reset asserted with port 0 sending a map", tb_cycle);
      rst_n = 1'b0;
      for (p = 0; p < nports; p = p + 1) u_strobe.stop_port(p);
      repeat (17) @(negedge clk);
      rst_n = 1'b1;

      // the block leaves reset at the second edge, the accesses start in the next cycle
      @(negedge clk);
      g_port[0].u_up.inject_report(1, 1234, 0);
      first_status_cycle = -1;
      @(posedge clk);
      if (i == 0) begin
        u_apb.apb_read(LR_REG_ID, value, error);
        tb_check(!error && value == LR_ID_VALUE, $sformatf("ID read in the first cycle after reset: %h, error %0d", value, error));
        value = 0;
        init_cycle = tb_cycle;
        while (!value[0]) begin
          init_cycle = tb_cycle;
          reg_read(LR_REG_STATUS, value);
        end
        $display("cycle %0d: initialization done", tb_cycle);
      end else begin
        u_apb.apb_read(entry_address(LR_WIN_CFG_SHADOW, 0, 1, LR_E_RATES), table_value, table_error);
        tb_check(!table_error && table_value == 0,
                 $sformatf("table read in the first cycle after reset: %h, error %0d", table_value, table_error));
        init_cycle = tb_cycle - 4;
        $display("cycle %0d: table read after reset completed", tb_cycle);
      end
      repeat (50) @(posedge clk);
      tb_check(first_status_cycle > init_cycle,
               $sformatf("status record accepted at cycle %0d, initialization seen at cycle %0d", first_status_cycle,
                         init_cycle));
      flip_follow_enable = 1'b1;
    end

    // restart and run the configured traffic again
    for (p = 0; p < nports; p = p + 1) u_strobe.start_port(p, 20 + draw(frame_cycles), co_offset, 0, 0);
    for (p = 0; p < ports; p = p + 1) begin
      set_port(p, 38000, 1, 64, 3);
      load_full_table(p, 1);
      enable_onus(p, NONU);
    end
    fork
      commit(0);
      if (ports > 1) commit(1);
    join
    u_model.clear_statistics;
    run_frames(0, frames);
    for (p = 0; p < ports; p = p + 1) check_port(p, frames - 1, 0);
    tb_check(first_status_cycle >= 0, "no status record accepted after reset");
  end
endtask
