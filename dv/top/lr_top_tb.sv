// Top-level testbench
`timescale 1ns / 1ps

module lr_top_tb;

`ifdef LR_TB_SMALL
  localparam integer NPORT = 2;
  localparam integer NALLOC = 64;
  localparam integer NONU = 16;
  localparam integer NGRANT = 64;
  localparam integer NBURST = 32;
`else
  localparam integer NPORT = 4;
  localparam integer NALLOC = 1024;
  localparam integer NONU = 256;
  localparam integer NGRANT = 512;
  localparam integer NBURST = 256;
`endif

`include "lr_defs.vh"
`include "lr_regs.vh"
`include "lr_tb_check.svh"

  localparam integer TARGET_CYCLES = 40000;
  localparam integer MODE_IDLE = 0;
  localparam integer MODE_SATURATED = 1;
  localparam integer MODE_ON_OFF = 2;

  // clock and reset
  reg clk;
  reg rst_n;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // block pins
  wire psel;
  wire penable;
  wire pwrite;
  wire [LR_PADDR_W-1:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [NPORT-1:0] frame_start;
  wire [NPORT-1:0] cutoff;
  wire [NPORT-1:0] status_valid;
  wire [NPORT-1:0] status_ready;
  wire [NPORT*LR_ST_W-1:0] status_data;
  wire [NPORT-1:0] grant_valid;
  wire [NPORT-1:0] grant_ready;
  wire [NPORT*LR_GD_W-1:0] grant_data;
  wire [NPORT-1:0] timeline_valid;
  wire [NPORT-1:0] timeline_ready;
  wire [NPORT*LR_TL_W-1:0] timeline_data;
  wire [NPORT-1:0] irq;

  // check the control outputs in the first cycle after each reset
  // The reduction finds an unknown bit, because $isunknown of a concatenation is wrong in Icarus.
  always @(posedge rst_n) begin
    @(posedge clk);
    #0.5;
    if (rst_n)
      tb_check((^{pready, pslverr, status_ready, grant_valid, timeline_valid, irq}) !== 1'bx,
             $sformatf("a control output is unknown after reset: pready %b pslverr %b status_ready %b grant_valid %b timeline_valid %b irq %b",
                       pready, pslverr, status_ready, grant_valid, timeline_valid, irq));
  end

  // loop bounds held in variables, so that loops around large tasks are not unrolled
  integer nports = NPORT;
  integer nonus = NONU;
  integer word_bits = 32;
  integer nprofiles = LR_NPROF;

  // options
  localparam integer GROUP_NONE = 0;
  localparam integer GROUP_CORE = 1;
  localparam integer GROUP_FAIR = 2;
  localparam integer GROUP_SHARE = 3;
  localparam integer GROUP_WIN = 4;
  localparam integer GROUP_CLOSURE = 5;
  localparam integer GROUP_CAP = 6;
  localparam integer GROUP_MON = 7;
  localparam integer GROUP_APB = 8;
  localparam integer GROUP_ROUNDS = 9;
  localparam integer GROUP_REDUCED = 10;
  localparam integer GROUP_STARVE = 11;
  localparam integer GROUP_PORTS = 12;
  integer test_group = GROUP_NONE;
  string test_name;
  integer seed;
  integer frames;
  integer frame_cycles;
  integer co_offset;
  reg [31:0] rng;

  // per-port controls read by the port processes
  integer ready_percent[0:NPORT-1];
  integer traffic_mode[0:NPORT*NALLOC-1];
  integer traffic_rate[0:NPORT*NALLOC-1];
  integer corrupt_permille[0:NPORT-1];
  integer traffic_epoch;
  reg measure;
  reg flip_follow_enable;

  // per-port results written by the port processes
  integer framer_maps[0:NPORT-1];
  integer framer_faults[0:NPORT-1];
  integer framer_fallbacks[0:NPORT-1];
  integer observed_words[0:NPORT*NALLOC-1];
  integer observed_maps[0:NPORT-1];
  integer framer_fs[0:NPORT-1];

  // The gate-level netlist of the reduced build has its sizes fixed and no parameters.
`ifdef LR_TB_GATE
  lr_top u_dut (
`else
  lr_top #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) u_dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .frame_start(frame_start),
      .cutoff(cutoff),
      .status_valid(status_valid),
      .status_ready(status_ready),
      .status_data(status_data),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant_data(grant_data),
      .timeline_valid(timeline_valid),
      .timeline_ready(timeline_ready),
      .timeline_data(timeline_data),
      .irq(irq)
  );

  lr_apb_bfm u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  lr_strobe_bfm #(
      .NPORT(NPORT)
  ) u_strobe (
      .clk(clk),
      .frame_start(frame_start),
      .cutoff(cutoff)
  );

  lr_model #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) u_model (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .frame_start(frame_start),
      .cutoff(cutoff),
      .status_valid(status_valid),
      .status_ready(status_ready),
      .status_data(status_data),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant_data(grant_data)
  );

  // watchdog on block activity
  wire progress = (|(grant_valid & grant_ready)) || (psel && penable && pready) ||
      (|(status_valid & status_ready));
  reg watchdog_enable;
  wire watchdog_expired;

  lr_watchdog #(
      .LIMIT(200000)
  ) u_watchdog (
      .clk(clk),
      .enable(watchdog_enable),
      .progress(progress),
      .expired(watchdog_expired)
  );

  always @(posedge clk) begin
    if (watchdog_expired) begin
      tb_error($sformatf("watchdog: no transfer for %0d cycles, test %s, seed %0d", u_watchdog.limit,
                         test_name, seed));
      finish_test;
    end
  end

  // framers of each port
  genvar gi;
  generate
    for (gi = 0; gi < NPORT; gi = gi + 1) begin : g_port
      lr_dn_framer_bfm #(
          .PORT  (gi),
          .NALLOC(NALLOC),
          .NONU  (NONU),
          .NGRANT(NGRANT),
          .NBURST(NBURST)
      ) u_dn (
          .clk(clk),
          .rst_n(rst_n),
          .frame_start(frame_start[gi]),
          .cutoff(cutoff[gi]),
          .grant_valid(grant_valid[gi]),
          .grant_ready(grant_ready[gi]),
          .grant_data(grant_data[gi*LR_GD_W+:LR_GD_W])
      );

      lr_up_framer_bfm #(
          .PORT  (gi),
          .NALLOC(NALLOC)
      ) u_up (
          .clk(clk),
          .rst_n(rst_n),
          .frame_start(frame_start[gi]),
          .status_valid(status_valid[gi]),
          .status_ready(status_ready[gi]),
          .status_data(status_data[gi*LR_ST_W+:LR_ST_W])
      );

      integer maps_done;
      integer epoch_seen;
      integer early_seen;
      integer discards_seen;
      reg context_due;
      reg context_held;
      initial begin
        maps_done = 0;
        epoch_seen = -1;
        early_seen = 0;
        discards_seen = 0;
        context_due = 1'b0;
        context_held = 1'b0;
        framer_maps[gi] = 0;
        framer_faults[gi] = 0;
        framer_fallbacks[gi] = 0;
        observed_maps[gi] = 0;
      end

      // check each used map, then hand it to the upstream framer
      always @(negedge clk) begin : follow
        integer slot;
        integer i;
        integer k;
        integer alloc;
        integer size;
        integer faults;
        reg [LR_GD_W-1:0] descriptor;
        u_dn.ready_percent = ready_percent[gi];
        u_up.frame_cycles = frame_cycles;
        if (epoch_seen != traffic_epoch) begin
          for (i = 0; i < NALLOC; i = i + 1)
            u_up.set_traffic(i, traffic_mode[gi*NALLOC+i], traffic_rate[gi*NALLOC+i]);
          u_up.corrupt_permille = corrupt_permille[gi];
          u_up.set_seed(seed * 4 + gi);
          epoch_seen = traffic_epoch;
        end

        // A fallback map that the model takes into effect before its end-of-map keeps the context
        // of that moment, because a flip can come before the framer has the whole map.
        if (u_model.fallbacks_early[gi] != early_seen) begin
          if (u_model.fallbacks_early[gi] > early_seen) context_due = 1'b1;
          early_seen = u_model.fallbacks_early[gi];
        end
        if (u_dn.discarded_fallbacks != discards_seen) begin
          discards_seen = u_dn.discarded_fallbacks;
          context_held = 1'b0;
        end
        while (maps_done < u_dn.used_total || context_due) begin
          slot = maps_done % u_dn.RING;
          if (!context_held || context_due) begin
            for (i = 0; i < NALLOC; i = i + 1) begin
              u_dn.ctx_valid[i] = u_model.cfg_active[gi*NALLOC+i][LR_CFG_VALID];
              u_dn.ctx_onu[i] = u_model.cfg_active[gi*NALLOC+i][LR_CFG_ONU_LSB+:LR_ONU_W];
              u_dn.ctx_prof[i] = u_model.cfg_active[gi*NALLOC+i][LR_CFG_PROF_LSB+:LR_PROF_W];
              u_dn.ctx_fixed[i] = u_model.cfg_active[gi*NALLOC+i][LR_CFG_FIXED_LSB+:LR_WORD_W];
              u_dn.ctx_max[i] = u_model.cfg_active[gi*NALLOC+i][LR_CFG_MAX_LSB+:LR_WORD_W];
            end
            for (i = 0; i < NONU; i = i + 1) begin
              u_dn.ctx_onu_on[i] = u_model.used_vector[gi][i];
              u_dn.ctx_onu_job[i] = u_model.used_job_vector[gi][i];
            end
            for (k = 0; k < nprofiles; k = k + 1) u_dn.ctx_overhead[k] = u_model.active_overhead(gi, k);
            u_dn.ctx_capacity = u_model.reg_active[gi*12][15:0];
            u_dn.ctx_dba_len = u_model.reg_active[gi*12+1][3:0];
            u_dn.ctx_cycle_id = u_model.used_cycle_id[gi];
            u_dn.ctx_qw_count = u_model.used_win_count[gi];
            for (k = 0; k < u_model.used_win_count[gi]; k = k + 1) begin
              u_dn.ctx_qw_start[k] = u_model.used_win_start[gi*LR_QW_MAX+k];
              u_dn.ctx_qw_length[k] = u_model.used_win_length[gi*LR_QW_MAX+k];
            end
          end
          if (context_due) begin
            context_due = 1'b0;
            context_held = 1'b1;
            continue;
          end
          context_held = 1'b0;
          faults = u_dn.check_errors;
          u_dn.check_map(slot);
          framer_maps[gi] = framer_maps[gi] + 1;
          if (u_dn.check_errors != faults) framer_faults[gi] = framer_faults[gi] + 1;
          if (u_dn.used_fallback[slot]) framer_fallbacks[gi] = framer_fallbacks[gi] + 1;

          // grants for the upstream side and the share measurement
          u_up.begin_map(u_dn.used_frame[slot]);
          for (k = 0; k < u_dn.used_count[slot]; k = k + 1) begin
            descriptor = u_dn.used_desc[slot*u_dn.MAXD+k];
            alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
            size = descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
            if (size > 0 && alloc < NALLOC) begin
              u_up.add_grant(u_dn.used_frame[slot], descriptor, u_dn.ctx_onu[alloc]);
              for (i = 0; i < u_dn.ctx_qw_count; i = i + 1)
                if (descriptor[LR_GD_PLOAM] && descriptor[LR_GD_START_LSB+:LR_WORD_W] == u_dn.ctx_qw_start[i])
                  u_up.mark_window(u_dn.used_frame[slot]);
              if (measure) observed_words[gi*NALLOC+alloc] = observed_words[gi*NALLOC+alloc] + size;
            end
          end
          if (measure) observed_maps[gi] = observed_maps[gi] + 1;
          maps_done = maps_done + 1;
        end
      end
    end
  endgenerate

  // resolve flips that the model cannot decide alone
  initial begin : flip_follow
    integer p;
    reg [31:0] value;
    bit error;
    forever begin
      @(negedge clk);
      for (p = 0; p < nports; p = p + 1) begin
        if (flip_follow_enable && rst_n && u_model.flip_query[p] &&
            u_model.cycle - u_model.flip_query_cycle[p] >= 8) begin
          u_apb.apb_read(LR_REG_STATUS, value, error);
          @(negedge clk);
          if (u_model.flip_query[p]) begin
            $display("flip of port %0d at frame %0d read back as bank %0d", p, u_model.frame_num[p],
                     value[8+p]);
            u_model.flip_answer(p, value[8+p]);
          end
        end
      end
    end
  end

  // A split image (LR_TB_SPLIT) runs only the test groups that its file list defines, and every
  // other image runs them all. Verilator inlines each task into every process that calls it, so
  // the processes of the groups make up most of the C++ of this testbench.
`ifndef LR_TB_SPLIT
`define LR_TB_GROUP_CORE
`define LR_TB_GROUP_FAIR
`define LR_TB_GROUP_SHARE
`define LR_TB_GROUP_WIN
`define LR_TB_GROUP_CLOSURE
`define LR_TB_GROUP_CAP
`define LR_TB_GROUP_MON
`define LR_TB_GROUP_APB
`define LR_TB_GROUP_ROUNDS
`define LR_TB_GROUP_REDUCED
`define LR_TB_GROUP_STARVE
`define LR_TB_GROUP_PORTS
`endif

`include "lr_top_tb_tasks.svh"
`include "lr_top_tb_tests.svh"
`include "lr_top_tb_tests_share.svh"
`include "lr_top_tb_tests_mon.svh"
`include "lr_top_tb_tests_win.svh"
`include "lr_top_tb_tests_closure.svh"
`include "lr_top_tb_tests_cap.svh"
`include "lr_top_tb_tests_apb.svh"
`include "lr_top_tb_tests_rounds.svh"
`include "lr_top_tb_tests_reduced.svh"
`include "lr_top_tb_tests_starve.svh"
`include "lr_top_tb_tests_ports.svh"

  // Give the reset synchronizer a falling edge after time 0, so that it starts asserted in both
  // simulators whatever the initial state. A change made within time 0 is not an edge in Verilator.
  initial begin
    rst_n = 1'b1;
    #0.25;
    rst_n = 1'b0;
  end

  // run the selected test
  initial begin
    integer p;
    integer i;
    watchdog_enable = 1'b0;
    measure = 1'b0;
    flip_follow_enable = 1'b1;
    traffic_epoch = 0;
    test_name = "smoke";
    seed = 1;
    frames = 0;
    frame_cycles = 50000;
    co_offset = 46000;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("frame_cycles=%d", frame_cycles));
    void'($value$plusargs("co_offset=%d", co_offset));
    rng = 32'h6A09_E667 ^ seed;
    for (p = 0; p < nports; p = p + 1) begin
      ready_percent[p] = 100;
      corrupt_permille[p] = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        traffic_mode[p*NALLOC+i] = MODE_IDLE;
        traffic_rate[p*NALLOC+i] = 0;
        observed_words[p*NALLOC+i] = 0;
      end
    end
    $display("test %s, seed %0d, %0d ports, %0d allocations, %0d ONUs", test_name, seed, NPORT, NALLOC,
             NONU);

    // start after the falling edge of the reset pulse
    #0.5;
    if (share_test_known(test_name)) test_group = GROUP_SHARE;
    else if (starve_test_known(test_name)) test_group = GROUP_STARVE;
    else if (win_test_known(test_name)) test_group = GROUP_WIN;
    else if (closure_test_known(test_name)) test_group = GROUP_CLOSURE;
    else if (cap_test_known(test_name)) test_group = GROUP_CAP;
    else if (apb_test_known(test_name)) test_group = GROUP_APB;
    else if (rounds_test_known(test_name)) test_group = GROUP_ROUNDS;
    else if (reduced_test_known(test_name)) test_group = GROUP_REDUCED;
    else if (ports_test_known(test_name)) test_group = GROUP_PORTS;
    else if (test_name.substr(0, 3) == "mon_" || test_name.substr(0, 3) == "evq_" ||
             test_name.substr(0, 3) == "tme_") test_group = GROUP_MON;
    else if (test_name == "fair_share" || test_name == "fair_share_random") test_group = GROUP_FAIR;
    else test_group = GROUP_CORE;
  end

  // fail a test whose group this image leaves out
  task automatic group_missing;
    tb_error($sformatf("test %s is not compiled into this image, see LR_TB_SPLIT", test_name));
  endtask

  // Each group of tests runs in a process of its own. Verilator inlines every
  // task into the process that calls it, and one process holding every test
  // becomes a single C++ function that takes the compiler many minutes.
  initial begin : run_core
    wait (test_group == GROUP_CORE);
`ifdef LR_TB_GROUP_CORE
    if (test_name == "smoke") test_smoke;
    else if (test_name == "build_time") test_loaded(1'b1);
    else if (test_name == "no_fallback") test_loaded(1'b0);
    else if (test_name == "commit_traffic") test_commit_traffic;
    else if (test_name == "commit_boundary") test_commit_boundary;
    else if (test_name == "report_during_pass1") test_report_during_pass1;
    else if (test_name == "early_cutoff") test_early_cutoff;
    else if (test_name == "onu_disable") test_onu_disable;
    else if (test_name == "reset_traffic") test_reset_traffic;
    else if (test_name == "reset_state") test_reset_state;
    else tb_error($sformatf("unknown test %s", test_name));
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_fair
    wait (test_group == GROUP_FAIR);
`ifdef LR_TB_GROUP_FAIR
    if (test_name == "fair_share") test_fair_share;
    else test_fair_share_random;
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_share
    wait (test_group == GROUP_SHARE);
`ifdef LR_TB_GROUP_SHARE
    run_share_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_win
    wait (test_group == GROUP_WIN);
`ifdef LR_TB_GROUP_WIN
    run_win_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_closure
    wait (test_group == GROUP_CLOSURE);
`ifdef LR_TB_GROUP_CLOSURE
    run_closure_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_cap
    wait (test_group == GROUP_CAP);
`ifdef LR_TB_GROUP_CAP
    run_cap_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_rounds
    wait (test_group == GROUP_ROUNDS);
`ifdef LR_TB_GROUP_ROUNDS
    run_rounds_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_starve
    wait (test_group == GROUP_STARVE);
`ifdef LR_TB_GROUP_STARVE
    run_starve_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_mon
    wait (test_group == GROUP_MON);
`ifdef LR_TB_GROUP_MON
    run_mon_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_reduced
    wait (test_group == GROUP_REDUCED);
`ifdef LR_TB_GROUP_REDUCED
    run_reduced_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_apb
    wait (test_group == GROUP_APB);
`ifdef LR_TB_GROUP_APB
    run_apb_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

  initial begin : run_ports
    wait (test_group == GROUP_PORTS);
`ifdef LR_TB_GROUP_PORTS
    run_ports_test(test_name);
`else
    group_missing;
`endif
    finish_test;
  end

endmodule
