// Burst planner unit testbench

module lr_bpl_tb;

  `include "lr_defs.vh"
  `include "lr_tb_check.svh"

  // reference model of the planner
  localparam integer MDL_NALLOC = 1024;
  localparam integer MDL_NONU = 256;
  localparam integer MDL_NGRANT = 512;
  localparam integer MDL_NBURST = 256;
  `include "lr_model_bpl.svh"

  localparam integer NPORT = 4;
  localparam integer NONU = 256;
  localparam integer NGRANT = 512;
  localparam integer NBURST = 256;
  localparam integer MAXREC = 1024;
  localparam integer PLAN_TIMEOUT = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [NPORT-1:0] co = '0;
  reg asg_plan_start = 1'b0;
  reg [LR_PORT_W-1:0] asg_plan_port = '0;
  reg asg_plan_kind = 1'b0;
  reg asg_plan_bank = 1'b0;
  reg [LR_FNUM_W-1:0] asg_plan_frame = '0;
  reg asg_gr_valid = 1'b0;
  reg [LR_GR_W-1:0] asg_gr_data = '0;
  reg asg_plan_end = 1'b0;
  reg [NPORT*2*LR_PCFG_W-1:0] csr_pcfg = '0;
  wire [LR_JC_W-1:0] csr_job_cfg;
  reg [NPORT*LR_QW_MAX*LR_QWE_W-1:0] qwn_win = '0;
  wire bpl_busy;
  wire bpl_wr_en;
  wire [LR_PORT_W-1:0] bpl_wr_port;
  wire bpl_wr_kind;
  wire [LR_GIDX_W-1:0] bpl_wr_addr;
  wire [LR_ME_W-1:0] bpl_wr_data;
  wire bpl_done;
  wire [LR_PORT_W-1:0] bpl_done_port;
  wire bpl_done_kind;
  wire [LR_GCNT_W-1:0] bpl_done_len;
  wire bpl_done_ok;

  always #5 clk = ~clk;

  lr_bpl #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .co(co),
      .asg_plan_start(asg_plan_start),
      .asg_plan_port(asg_plan_port),
      .asg_plan_kind(asg_plan_kind),
      .asg_plan_bank(asg_plan_bank),
      .asg_plan_frame(asg_plan_frame),
      .asg_gr_valid(asg_gr_valid),
      .asg_gr_data(asg_gr_data),
      .asg_plan_end(asg_plan_end),
      .csr_job_cfg(csr_job_cfg),
      .qwn_win(qwn_win),
      .bpl_busy(bpl_busy),
      .bpl_wr_en(bpl_wr_en),
      .bpl_wr_port(bpl_wr_port),
      .bpl_wr_kind(bpl_wr_kind),
      .bpl_wr_addr(bpl_wr_addr),
      .bpl_wr_data(bpl_wr_data),
      .bpl_done(bpl_done),
      .bpl_done_port(bpl_done_port),
      .bpl_done_kind(bpl_done_kind),
      .bpl_done_len(bpl_done_len),
      .bpl_done_ok(bpl_done_ok)
  );

  // records of the plan being driven
  integer nrec;
  integer rec_alloc[MAXREC];
  integer rec_onu[MAXREC];
  integer rec_prof[MAXREC];
  integer rec_size[MAXREC];
  integer rec_anchor[MAXREC];
  integer rec_spread[MAXREC];
  integer rec_rreq[MAXREC];
  integer rec_ploam[MAXREC];

  // quiet windows of the plan, ascending start; win_skip puts a single
  // window into the second entry behind an empty first one
  integer nwin;
  integer win_alloc[LR_QW_MAX];
  integer win_start[LR_QW_MAX];
  integer win_len[LR_QW_MAX];
  bit win_skip = 0;

  // expected descriptors of a directed case
  integer nexp;
  integer exp_alloc[NGRANT];
  integer exp_start[NGRANT];
  integer exp_size[NGRANT];
  integer exp_prof[NGRANT];
  integer exp_rreq[NGRANT];
  integer exp_ploam[NGRANT];
  integer exp_onu[NGRANT];

  // map region as written by the planner
  reg [LR_ME_W-1:0] map_entry[NGRANT];
  integer map_writes[NGRANT];
  integer stray_writes;
  integer plan_port;
  integer plan_kind;
  integer plan_bank;
  bit tight = 0;
  bit start_now = 0;

  // plan end observed
  integer cycle = 0;
  integer done_count = 0;
  integer done_cycle;
  integer done_len;
  integer done_ok;
  integer done_port;
  integer done_kind;
  integer last_write_cycle;
  integer end_cycle;
  integer plan_cycles;
  integer max_plan_cycles = 0;
  integer max_plan_len = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && bpl_wr_en) begin
      last_write_cycle = cycle;
      if (bpl_wr_port != plan_port[LR_PORT_W-1:0] || bpl_wr_kind != plan_kind[0]) begin
        stray_writes = stray_writes + 1;
      end
      map_entry[bpl_wr_addr]  = bpl_wr_data;
      map_writes[bpl_wr_addr] = map_writes[bpl_wr_addr] + 1;
    end
    if (rst_n && bpl_done) begin
      done_count = done_count + 1;
      done_cycle = cycle;
      done_len = bpl_done_len;
      done_ok = bpl_done_ok;
      done_port = bpl_done_port;
      done_kind = bpl_done_kind;
      if (!bpl_done_ok) $display("plan of port %0d aborted at cycle %0d", bpl_done_port, cycle);
    end
  end

  // cycle of the last co pulse
  integer co_seen_cycle = -1;
  always @(posedge clk) begin
    if (co != 0) co_seen_cycle = cycle;
  end

  // present the job row of the plan's port and bank, as lr_csr holds it for
  // the job that lr_asg runs while it opens the plan
  `include "lr_tb_pcfg.svh"
  assign csr_job_cfg = tb_job_row(csr_pcfg[{asg_plan_port, asg_plan_bank}*LR_PCFG_W+:LR_PCFG_W]);

  // profile overheads
  function automatic integer overhead(input integer port, input integer bank, input integer prof);
    integer base;
    begin
      base = (port * 2 + bank) * LR_PCFG_W + LR_PCFG_PROF_LSB + prof * LR_PCFG_PROF_W;
      overhead = csr_pcfg[base+LR_PROF_GUARD_LSB+:8] + csr_pcfg[base+LR_PROF_PRE_LSB+:8]
          + csr_pcfg[base+LR_PROF_DELIM_LSB+:8];
    end
  endfunction

  `include "lr_tb_profile.svh"

  // fill every profile of every port and bank with a distinct overhead
  task automatic scramble_profiles;
    integer port;
    integer bank;
    integer prof;
    begin
      for (port = 0; port < NPORT; port++) begin
        for (bank = 0; bank < 2; bank++) begin
          for (prof = 0; prof < LR_NPROF; prof++) begin
            set_profile(port, bank, prof, 40 + port * 8 + bank * 4 + prof, 61, 7);
          end
        end
      end
    end
  endtask

  // scramble the profiles, then give profiles 0 and 1 of one port and bank
  // the overheads the hand-worked cases use
  task automatic two_profiles(input integer port, input integer bank);
    begin
      scramble_profiles();
      set_profile(port, bank, 0, 4, 8, 2);
      set_profile(port, bank, 1, 10, 20, 3);
    end
  endtask

  task automatic clear_plan;
    begin
      nrec = 0;
      nexp = 0;
      nwin = 0;
      win_skip = 0;
    end
  endtask

  task automatic add_window(input integer alloc, input integer start, input integer len);
    begin
      win_alloc[nwin] = alloc;
      win_start[nwin] = start;
      win_len[nwin] = len;
      nwin = nwin + 1;
    end
  endtask

  // a new plan with one window so far
  task automatic first_window(input integer alloc, input integer start, input integer len);
    begin
      clear_plan();
      add_window(alloc, start, len);
    end
  endtask

  // window entries of one port as lr_qwn presents them
  function automatic [LR_QW_MAX*LR_QWE_W-1:0] pack_windows;
    reg [LR_QW_MAX*LR_QWE_W-1:0] list;
    reg [LR_QWE_W-1:0] entry;
    integer index;
    integer slot;
    begin
      list = '0;
      for (index = 0; index < nwin; index++) begin
        slot = (win_skip && nwin == 1) ? 1 : index;
        entry = '0;
        entry[LR_QWE_VALID] = 1'b1;
        entry[LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = win_alloc[index][LR_ALLOC_W-1:0];
        entry[LR_QWE_START_LSB+:LR_WORD_W] = win_start[index][LR_WORD_W-1:0];
        entry[LR_QWE_LEN_LSB+:LR_WORD_W] = win_len[index][LR_WORD_W-1:0];
        list[slot*LR_QWE_W+:LR_QWE_W] = entry;
      end
      pack_windows = list;
    end
  endfunction

  // windows that the plan must carry, none for a fallback-kind plan
  function automatic integer planned_windows;
    begin
      planned_windows = (plan_kind == LR_JOB_MAP) ? nwin : 0;
    end
  endfunction

  task automatic add_rec(input integer alloc, input integer onu, input integer prof,
                         input integer size, input integer anchor, input integer spread,
                         input integer rreq, input integer ploam);
    begin
      rec_alloc[nrec] = alloc;
      rec_onu[nrec] = onu;
      rec_prof[nrec] = prof;
      rec_size[nrec] = size;
      rec_anchor[nrec] = anchor;
      rec_spread[nrec] = spread;
      rec_rreq[nrec] = rreq;
      rec_ploam[nrec] = ploam;
      nrec = nrec + 1;
    end
  endtask

  task automatic add_exp(input integer alloc, input integer start, input integer size,
                         input integer prof, input integer rreq, input integer ploam,
                         input integer onu);
    begin
      exp_alloc[nexp] = alloc;
      exp_start[nexp] = start;
      exp_size[nexp] = size;
      exp_prof[nexp] = prof;
      exp_rreq[nexp] = rreq;
      exp_ploam[nexp] = ploam;
      exp_onu[nexp] = onu;
      nexp = nexp + 1;
    end
  endtask

  function automatic [LR_GR_W-1:0] pack_rec(input integer index);
    reg [LR_GR_W-1:0] data;
    begin
      data = '0;
      data[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = rec_alloc[index][LR_ALLOC_W-1:0];
      data[LR_GR_ONU_LSB+:LR_ONU_W] = rec_onu[index][LR_ONU_W-1:0];
      data[LR_GR_PROF_LSB+:LR_PROF_W] = rec_prof[index][LR_PROF_W-1:0];
      data[LR_GR_SIZE_LSB+:LR_WORD_W] = rec_size[index][LR_WORD_W-1:0];
      data[LR_GR_ANCHOR_LSB+:LR_WORD_W] = rec_anchor[index][LR_WORD_W-1:0];
      data[LR_GR_SPREAD_LSB+:LR_SPREAD_W] = rec_spread[index][LR_SPREAD_W-1:0];
      data[LR_GR_RREQ] = rec_rreq[index][0];
      data[LR_GR_PLOAM] = rec_ploam[index][0];
      pack_rec = data;
    end
  endfunction

  // drive one plan; gaps adds idle cycles between records, abort_at pulses
  // co of abort_port that many cycles after the plan start (-1 never)
  task automatic drive_plan(input integer port, input integer kind, input integer bank,
                            input integer gaps, input integer abort_port, input integer abort_at);
    integer index;
    integer idle;
    integer start_cycle;
    integer waited;
    integer done_before;
    begin
      for (index = 0; index < NGRANT; index++) begin
        map_writes[index] = 0;
      end
      stray_writes = 0;
      plan_port = port;
      plan_kind = kind;
      plan_bank = bank;
      done_before = done_count;
      for (index = 0; index < NPORT * LR_QW_MAX * LR_QWE_W; index += 32) begin
        qwn_win[index+:32] = $urandom;
      end
      qwn_win[port*LR_QW_MAX*LR_QWE_W+:LR_QW_MAX*LR_QWE_W] = pack_windows();
      last_write_cycle = -1;

      // A plan that follows a reset starts in the first cycle after it.
      if (start_now) begin
        rst_n = 1'b1;
        start_now = 0;
      end else begin
        @(posedge clk);
        #1;
      end
      asg_plan_start = 1'b1;
      asg_plan_port = port[LR_PORT_W-1:0];
      asg_plan_kind = kind[0];
      asg_plan_bank = bank[0];
      asg_plan_frame = asg_plan_frame + 1'b1;
      start_cycle = cycle;

      // A tight plan sends its first record and, when it has none, its end
      // in the start cycle, and its end with its last record.
      if (tight && nrec > 0) begin
        asg_gr_valid = 1'b1;
        asg_gr_data  = pack_rec(0);
        asg_plan_end = nrec == 1;
      end else if (tight) begin
        asg_plan_end = 1'b1;
      end
      end_cycle = cycle;
      @(posedge clk);
      #1;
      asg_plan_start = 1'b0;
      asg_plan_port  = $urandom;
      asg_plan_bank  = $urandom;
      asg_gr_valid   = 1'b0;
      asg_plan_end   = 1'b0;

      // send the records, one per cycle at most
      fork
        begin
          for (index = tight ? 1 : 0; index < nrec; index++) begin
            asg_gr_valid = 1'b1;
            asg_gr_data  = pack_rec(index);
            if (tight && index == nrec - 1) begin
              asg_plan_end = 1'b1;
              end_cycle = cycle;
            end
            @(posedge clk);
            #1;
            asg_gr_valid = 1'b0;
            asg_plan_end = 1'b0;
            asg_gr_data  = $urandom;
            if (gaps != 0 && index < nrec - 1) begin
              idle = $urandom_range(0, gaps);
              repeat (idle) begin
                @(posedge clk);
                #1;
              end
            end
          end
          if (!tight) begin
            asg_plan_end = 1'b1;
            end_cycle = cycle;
            @(posedge clk);
            #1;
            asg_plan_end = 1'b0;
          end
        end
        begin
          if (abort_at >= 0) begin
            repeat (abort_at) begin
              @(posedge clk);
              #1;
            end
            co[abort_port] = 1'b1;
            @(posedge clk);
            #1;
            co[abort_port] = 1'b0;
          end
        end
      join

      // wait for the end of the plan
      waited = 0;
      while (done_count == done_before && waited < PLAN_TIMEOUT) begin
        @(posedge clk);
        #1;
        waited++;
      end
      if (done_count == done_before) begin
        tb_error($sformatf("plan on port %0d did not end within %0d cycles", port, PLAN_TIMEOUT));
      end else begin
        plan_cycles = done_cycle - end_cycle;
      end
      repeat (3) begin
        @(posedge clk);
        #1;
      end
      tb_check(done_count == done_before + 1, "exactly one bpl_done per plan");
      tb_check(done_port == port && done_kind == kind, "bpl_done names the plan's port and kind");
      tb_check(stray_writes == 0, "every write names the plan's port and kind");
      tb_check(!bpl_busy, "bpl_busy low after the plan");
    end
  endtask

  // compare the map with the expected descriptors
  task automatic check_exact(input string name);
    integer index;
    reg [LR_ME_W-1:0] entry;
    integer errors_before;
    begin
      errors_before = tb_errors;
      tb_check(done_ok == 1, $sformatf("%s: plan completes", name));
      tb_check(done_len == nexp, $sformatf("%s: length %0d, expected %0d", name, done_len, nexp));
      for (index = 0; index < nexp && index < NGRANT; index++) begin
        entry = map_entry[index];
        tb_check(map_writes[index] == 1, $sformatf(
                 "%s: entry %0d written once (%0d)", name, index, map_writes[index]));
        tb_check(
            entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] == exp_alloc[index] &&
            entry[LR_ME_START_LSB+:LR_WORD_W] == exp_start[index] &&
            entry[LR_ME_SIZE_LSB+:LR_WORD_W] == exp_size[index] &&
            entry[LR_ME_PROF_LSB+:LR_PROF_W] == exp_prof[index] &&
            entry[LR_ME_RREQ] == exp_rreq[index][0] && entry[LR_ME_PLOAM] == exp_ploam[index][0] &&
            entry[LR_ME_ONU_LSB+:LR_ONU_W] == exp_onu[index],
            $sformatf(
            "%s: entry %0d is alloc %0d start %0d size %0d prof %0d rreq %0d ploam %0d onu %0d, expected %0d %0d %0d %0d %0d %0d %0d",
            name,
            index,
            entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W],
            entry[LR_ME_START_LSB+:LR_WORD_W],
            entry[LR_ME_SIZE_LSB+:LR_WORD_W],
            entry[LR_ME_PROF_LSB+:LR_PROF_W],
            entry[LR_ME_RREQ],
            entry[LR_ME_PLOAM],
            entry[LR_ME_ONU_LSB+:LR_ONU_W],
            exp_alloc[index],
            exp_start[index],
            exp_size[index],
            exp_prof[index],
            exp_rreq[index],
            exp_ploam[index],
            exp_onu[index]
            ));
      end
      for (index = nexp; index < NGRANT; index++) begin
        tb_check(map_writes[index] == 0, $sformatf("%s: no write past the end at %0d", name, index
                 ));
      end
      if (tb_errors == errors_before) begin
        $display("%s: %0d descriptors match, %0d cycles after asg_plan_end", name, nexp,
                 plan_cycles);
      end
      check_model(name, plan_port, plan_bank);
    end
  endtask

  // compare the map with the reference model's plan of the same records
  integer model_plans = 0;
  task automatic check_model(input string name, input integer port, input integer bank);
    integer index;
    integer errors_before;
    begin
      errors_before = tb_errors;
      for (index = 0; index < nrec; index++) begin
        mp_rec[index] = pack_rec(index);
      end
      mp_rec_count = nrec;
      mp_pcfg = csr_pcfg[(port*2+bank)*LR_PCFG_W+:LR_PCFG_W];
      mp_win = (plan_kind == LR_JOB_MAP) ? pack_windows() : '0;
      mp_plan();
      tb_check(done_ok == 1 && done_len == mp_len, $sformatf(
               "%s: length %0d, model %0d", name, done_len, mp_len));
      for (index = 0; index < mp_len && index < NGRANT; index++) begin
        tb_check(map_entry[index] == mp_entry[index], $sformatf(
                 "%s: entry %0d is %h, model %h", name, index, map_entry[index], mp_entry[index]));
      end
      model_plans++;
      if (tb_errors == errors_before) begin
        $display("%s: %0d descriptors match the model, %0d burst windows", name, mp_len, mp_bursts);
      end
    end
  endtask

  // anchored share k of a record
  function automatic integer share(input integer anchor, input integer spread, input integer k);
    integer count;
    begin
      count = 1 << spread;
      share = anchor / count + ((k < anchor % count) ? 1 : 0);
    end
  endfunction

  // invariants of every completed plan, from the record list alone
  task automatic check_invariants(input string name, input integer port, input integer bank);
    integer index;
    integer other;
    integer len;
    integer start;
    integer size;
    integer prof;
    integer onu;
    integer alloc;
    integer prev_end;
    integer prev_onu;
    integer windows;
    integer words;
    integer want;
    integer flagged;
    integer count;
    integer last;
    integer last_start;
    integer k;
    integer eighth;
    integer seen;
    integer is_window;
    integer after_window;
    integer found;
    integer window_entries;
    reg [LR_ME_W-1:0] entry;
    integer errors_before;
    begin
      errors_before = tb_errors;
      len = done_len;
      tb_check(done_ok == 1, $sformatf("%s: plan completes", name));
      tb_check(len <= NGRANT, $sformatf("%s: %0d descriptors within the grant limit", name, len));
      for (index = 0; index < NGRANT; index++) begin
        tb_check(map_writes[index] == (index < len ? 1 : 0), $sformatf(
                 "%s: entry %0d written %0d times", name, index, map_writes[index]));
      end

      // order, frame end and burst windows
      prev_end = 0;
      prev_onu = -1;
      windows = 0;
      after_window = 0;
      window_entries = 0;
      for (index = 0; index < len; index++) begin
        entry = map_entry[index];
        start = entry[LR_ME_START_LSB+:LR_WORD_W];
        size = entry[LR_ME_SIZE_LSB+:LR_WORD_W];
        prof = entry[LR_ME_PROF_LSB+:LR_PROF_W];
        onu = entry[LR_ME_ONU_LSB+:LR_ONU_W];
        is_window = entry[LR_ME_WINDOW];
        window_entries += is_window;
        tb_check(size > 0, $sformatf("%s: entry %0d has words", name, index));
        tb_check(start + size <= LR_FRAME_WORDS, $sformatf(
                 "%s: entry %0d ends at %0d", name, index, start + size));
        if (index > 0) begin
          tb_check(start >= prev_end, $sformatf(
                   "%s: entry %0d starts at %0d before %0d", name, index, start, prev_end));
        end
        // A contiguous grant of the same ONU may continue its burst, every
        // other grant needs its overhead clear of the previous window. A
        // quiet window is a burst window of its own without an overhead.
        if (is_window || after_window || !(index > 0 && start == prev_end && onu == prev_onu)) begin
          windows++;
          tb_check(start - (is_window ? 0 : overhead(port, bank, prof)) >= prev_end, $sformatf(
                   "%s: window of entry %0d overlaps the previous one", name, index));
        end
        prev_end = start + size;
        prev_onu = onu;
        after_window = is_window;
      end
      tb_check(windows <= NBURST, $sformatf("%s: %0d burst windows", name, windows));

      // every quiet window holds its own grant, nothing else
      tb_check(window_entries == planned_windows(), $sformatf(
               "%s: %0d window grants, %0d windows", name, window_entries, planned_windows()));
      for (k = 0; k < planned_windows(); k++) begin
        found = 0;
        for (index = 0; index < len; index++) begin
          entry = map_entry[index];
          if (entry[LR_ME_WINDOW] && entry[LR_ME_START_LSB+:LR_WORD_W] == win_start[k]) begin
            found++;
            tb_check(
                entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] == win_alloc[k] &&
                         entry[LR_ME_SIZE_LSB+:LR_WORD_W] == win_len[k] &&
                         entry[LR_ME_PLOAM] && !entry[LR_ME_RREQ] &&
                         entry[LR_ME_PROF_LSB+:LR_PROF_W] == 0 &&
                         entry[LR_ME_ONU_LSB+:LR_ONU_W] == 0,
                $sformatf("%s: grant of window %0d at %0d", name, k, win_start[k]));
          end
        end
        tb_check(found == 1, $sformatf(
                 "%s: window %0d at %0d has %0d grants", name, k, win_start[k], found));
      end

      // words, flags and anchored grants of every record
      for (index = 0; index < nrec; index++) begin
        words = 0;
        flagged = 0;
        count = 0;
        last = -1;
        last_start = -1;
        for (other = 0; other < len; other++) begin
          entry = map_entry[other];
          if (entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] == rec_alloc[index] && !entry[LR_ME_WINDOW]) begin
            start = entry[LR_ME_START_LSB+:LR_WORD_W];
            if (start > last_start) begin
              last = other;
              last_start = start;
            end
            words += entry[LR_ME_SIZE_LSB+:LR_WORD_W];
            flagged += entry[LR_ME_RREQ] + 2 * entry[LR_ME_PLOAM];
            count++;
            tb_check(
                entry[LR_ME_ONU_LSB+:LR_ONU_W] == rec_onu[index] &&
                         entry[LR_ME_PROF_LSB+:LR_PROF_W] == rec_prof[index],
                $sformatf("%s: alloc %0d keeps its ONU and profile", name, rec_alloc[index]));
          end
        end
        want = rec_size[index] + (rec_spread[index] != 0 ? rec_anchor[index] : 0);
        tb_check(words == want, $sformatf(
                 "%s: alloc %0d gets %0d words, granted %0d", name, rec_alloc[index], words, want));
        if (want > 0) begin
          tb_check(flagged == rec_rreq[index] + 2 * rec_ploam[index], $sformatf(
                   "%s: alloc %0d carries its flags once", name, rec_alloc[index]));
          entry = map_entry[last];
          tb_check(entry[LR_ME_RREQ] == rec_rreq[index][0], $sformatf(
                   "%s: alloc %0d has its report request on its last descriptor at %0d",
                   name,
                   rec_alloc[index],
                   last_start
                   ));
        end

        // an anchored-only record has one grant per eighth of its spread
        if (rec_size[index] == 0 && rec_spread[index] != 0 && rec_anchor[index] > 0) begin
          tb_check(count == (1 << rec_spread[index]), $sformatf(
                   "%s: alloc %0d has %0d anchored grants", name, rec_alloc[index], count));
          k = 0;
          for (other = 0; other < len; other++) begin
            entry = map_entry[other];
            if (entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] == rec_alloc[index] && !entry[LR_ME_WINDOW]) begin
              // A window can move a cluster ahead of its eighth.
              eighth = k * (8 >> rec_spread[index]);
              seen   = entry[LR_ME_START_LSB+:LR_WORD_W];
              tb_check(entry[LR_ME_SIZE_LSB+:LR_WORD_W] == share(
                       rec_anchor[index], rec_spread[index], k
                       ) && (planned_windows() > 0 || seen >= eighth * LR_EIGHTH_WORDS + overhead(
                       port, bank, rec_prof[index])), $sformatf(
                       "%s: anchored grant %0d of alloc %0d", name, k, rec_alloc[index]));
              k++;
            end
          end
        end
      end
      if (tb_errors == errors_before) begin
        $display("%s: invariants hold for %0d records, %0d descriptors, %0d windows, %0d cycles",
                 name, nrec, len, windows, plan_cycles);
      end
      if (plan_cycles > max_plan_cycles) max_plan_cycles = plan_cycles;
      if (len > max_plan_len) max_plan_len = len;
    end
  endtask

  // shuffle the record order
  task automatic shuffle_records;
    integer index;
    integer pick;
    integer temp;
    begin
      for (index = nrec - 1; index > 0; index--) begin
        pick = $urandom_range(0, index);
        temp = rec_alloc[index];
        rec_alloc[index] = rec_alloc[pick];
        rec_alloc[pick] = temp;
        temp = rec_onu[index];
        rec_onu[index] = rec_onu[pick];
        rec_onu[pick] = temp;
        temp = rec_prof[index];
        rec_prof[index] = rec_prof[pick];
        rec_prof[pick] = temp;
        temp = rec_size[index];
        rec_size[index] = rec_size[pick];
        rec_size[pick] = temp;
        temp = rec_anchor[index];
        rec_anchor[index] = rec_anchor[pick];
        rec_anchor[pick] = temp;
        temp = rec_spread[index];
        rec_spread[index] = rec_spread[pick];
        rec_spread[pick] = temp;
        temp = rec_rreq[index];
        rec_rreq[index] = rec_rreq[pick];
        rec_rreq[pick] = temp;
        temp = rec_ploam[index];
        rec_ploam[index] = rec_ploam[pick];
        rec_ploam[pick] = temp;
      end
    end
  endtask

  // Random records within the budget of the assignment engine: the frame
  // less every overhead and C x (H + 1), 512 - C grants and 256 - C bursts.
  // Style 0 mixes everything, 1 fills the frame to its last word, 2 binds
  // the grant and burst limits, 3 lets clusters collide.
  integer onu_prof[NONU];
  integer onu_used[NONU];
  // Place the clusters of lay_len around the windows of the plan and tell
  // whether the last one ends inside the frame. This is the check that lr_qwn
  // makes when it accepts a window; it only keeps the random plans legal.
  integer lay_len[8];
  function automatic bit clusters_fit;
    integer eighth;
    integer previous;
    integer position;
    integer near;
    integer k;
    integer other;
    bit placed;
    begin
      previous = 0;
      for (eighth = 0; eighth < 8; eighth++) begin
        if (lay_len[eighth] > 0) begin
          position = (previous > eighth * LR_EIGHTH_WORDS) ? previous : eighth * LR_EIGHTH_WORDS;
          placed   = 0;
          for (k = 0; k < nwin; k++) begin
            if (!placed && win_start[k] < position + lay_len[eighth] &&
                win_start[k] + win_len[k] > position) begin
              near = previous;
              for (other = 0; other < k; other++) begin
                if (win_start[other] + win_len[other] > near)
                  near = win_start[other] + win_len[other];
              end
              if (win_start[k] - near >= lay_len[eighth]) begin
                position = win_start[k] - lay_len[eighth];
                placed   = 1;
              end else begin
                position = win_start[k] + win_len[k];
              end
            end
          end
          previous = position + lay_len[eighth];
        end
      end
      clusters_fit = previous <= LR_FRAME_WORDS;
    end
  endfunction

  task automatic make_random(input integer port, input integer bank, input integer style);
    integer prof;
    integer hmax;
    integer oh;
    integer nanchor;
    integer index;
    integer spread;
    integer anchor;
    integer count;
    integer k;
    integer eighth;
    integer cluster_len [8];
    integer layout_end;
    integer clusters;
    integer words_left;
    integer grants_left;
    integer bursts_left;
    integer onu;
    integer size;
    integer alloc;
    integer tries;
    integer cost;
    integer start;
    integer first;
    integer guard;
    integer preamble;
    begin
      clear_plan();
      for (prof = 0; prof < LR_NPROF; prof++) begin
        if ($urandom_range(0, 7) == 0) begin
          // A long profile still adds up to 255 words at most, because the
          // APB refuses a larger one and the job row carries 8 bits.
          guard = $urandom_range(0, 255);
          preamble = $urandom_range(0, 255 - guard);
          set_profile(port, bank, prof, guard, preamble, $urandom_range(0, 255 - guard - preamble));
        end else begin
          set_profile(port, bank, prof, $urandom_range(0, 16), $urandom_range(0, 40),
                      $urandom_range(0, 8));
        end
      end
      hmax = 0;
      for (prof = 0; prof < LR_NPROF; prof++) begin
        if (overhead(port, bank, prof) > hmax) hmax = overhead(port, bank, prof);
      end
      for (onu = 0; onu < NONU; onu++) begin
        onu_prof[onu] = $urandom_range(0, LR_NPROF - 1);
        onu_used[onu] = 0;
      end
      for (eighth = 0; eighth < 8; eighth++) cluster_len[eighth] = 0;
      alloc = $urandom_range(0, 1023);

      // anchored records
      nanchor = (style == 3) ? $urandom_range(2, 5) : $urandom_range(0, 6);
      grants_left = NGRANT;
      bursts_left = NBURST;
      for (index = 0; index < nanchor; index++) begin
        spread = $urandom_range(1, 3);
        count = 1 << spread;
        onu = $urandom_range(0, NONU - 1);
        oh = overhead(port, bank, onu_prof[onu]);
        anchor = (style == 3) ? $urandom_range(count, count * 3000) :
            $urandom_range(count, count * 400);
        if (bursts_left - count < 16 || grants_left - count < 16) continue;
        for (k = 0; k < count; k++) begin
          cluster_len[k*(8>>spread)] += share(anchor, spread, k) + oh;
        end
        add_rec(alloc, onu, onu_prof[onu], 0, anchor, spread, $urandom_range(0, 1), $urandom_range(
                0, 1));
        alloc = (alloc + 1) % 1024;
        grants_left -= count;
        bursts_left -= count;
      end

      // cluster layout to bound the frame end
      layout_end = 0;
      clusters   = 0;
      words_left = LR_FRAME_WORDS;
      for (eighth = 0; eighth < 8; eighth++) begin
        if (cluster_len[eighth] > 0) begin
          clusters++;
          if (layout_end < eighth * LR_EIGHTH_WORDS) layout_end = eighth * LR_EIGHTH_WORDS;
          layout_end += cluster_len[eighth];
          words_left -= cluster_len[eighth];
        end
      end
      if (layout_end > LR_FRAME_WORDS) begin
        // drop the anchors, the clusters would cross the frame end
        clear_plan();
        clusters = 0;
        words_left = LR_FRAME_WORDS;
        grants_left = NGRANT;
        bursts_left = NBURST;
      end
      words_left -= clusters * (hmax + 1);
      grants_left -= clusters;
      bursts_left -= clusters;

      // Quiet windows at the frame start, at the frame end, over a cluster
      // span or anywhere. Each costs its words, its grant and the obstacle
      // reserve. The set is dropped when it overlaps itself, when a moved
      // cluster would cross the frame end or when the budget runs out.
      if ($urandom_range(0, 1) == 0) begin
        count = $urandom_range(1, LR_QW_MAX);
        for (k = 0; k < count; k++) begin
          size = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 40) : $urandom_range(1, 3000);
          case ($urandom_range(
              0, 3
          ))
            0: start = 0;
            1: start = LR_FRAME_WORDS - size;
            2: begin
              eighth = $urandom_range(0, 7);
              start = eighth * LR_EIGHTH_WORDS + $urandom_range(0, cluster_len[eighth] + 40) -
                  $urandom_range(0, size);
            end
            default: start = $urandom_range(0, LR_FRAME_WORDS - size);
          endcase
          if (start < 0) start = 0;
          if (start > LR_FRAME_WORDS - size) start = LR_FRAME_WORDS - size;
          add_window($urandom_range(0, 1023), start, size);
        end
        if (nwin == 2 && win_start[1] < win_start[0]) begin
          first = win_start[0];
          win_start[0] = win_start[1];
          win_start[1] = first;
          first = win_len[0];
          win_len[0] = win_len[1];
          win_len[1] = first;
        end
        if (nwin == 2 && win_start[0] + win_len[0] > win_start[1]) nwin = 1;
        cost = 0;
        for (k = 0; k < nwin; k++) cost += win_len[k] + hmax + 1;
        for (eighth = 0; eighth < 8; eighth++) lay_len[eighth] = cluster_len[eighth];
        if (!clusters_fit() || cost > words_left || grants_left < 2 * nwin + 16 ||
            bursts_left < 2 * nwin + 16) begin
          nwin = 0;
          cost = 0;
        end
        words_left -= cost;
        grants_left -= 2 * nwin;
        bursts_left -= 2 * nwin;
        win_skip = (nwin == 1) && ($urandom_range(0, 1) == 0);
      end

      // some spread allocations also get regular words
      for (index = 0; index < nrec; index++) begin
        onu  = rec_onu[index];
        size = $urandom_range(1, 500);
        cost = size + (onu_used[onu] ? 0 : overhead(port, bank, onu_prof[onu]));
        if ($urandom_range(0, 2) == 0 && cost <= words_left && bursts_left > 0) begin
          rec_size[index] = size;
          if (!onu_used[onu]) bursts_left--;
          onu_used[onu] = 1;
          words_left -= cost;
          grants_left--;
        end
      end

      // regular records
      tries = 0;
      while (tries < 4000 && grants_left > 0) begin
        tries++;
        if (style == 2) begin
          onu  = (nrec < NONU) ? nrec : $urandom_range(0, NONU - 1);
          size = 1 + $urandom_range(0, 5);
        end else begin
          onu  = $urandom_range(0, ($urandom_range(0, 3) == 0) ? NONU - 1 : 24);
          size = (style == 1) ? $urandom_range(1, 4000) : $urandom_range(1, 1500);
        end
        cost = size + (onu_used[onu] ? 0 : overhead(port, bank, onu_prof[onu]));
        if (cost > words_left || (!onu_used[onu] && bursts_left == 0)) begin
          if (style != 1) continue;
          // shrink the grant to the words left, filling the frame
          if (onu_used[onu]) size = words_left;
          else size = words_left - overhead(port, bank, onu_prof[onu]);
          if (size <= 0 || (!onu_used[onu] && bursts_left == 0)) continue;
          cost = words_left;
        end
        add_rec(alloc, onu, onu_prof[onu], size, 0, 0, $urandom_range(0, 1), ($urandom_range(0, 15
                ) == 0) ? 1 : 0);
        alloc = (alloc + 1) % 1024;
        if (!onu_used[onu]) bursts_left--;
        onu_used[onu] = 1;
        words_left -= cost;
        grants_left--;
        if (words_left == 0) break;
      end

      // spread allocations name the profile of their ONU
      for (index = 0; index < nrec; index++) begin
        rec_prof[index] = onu_prof[rec_onu[index]];
      end
      shuffle_records();
    end
  endtask

  // directed cases, expected descriptors worked out by hand from the
  // planning rules
  task automatic case_simple;
    begin
      two_profiles(0, 0);
      clear_plan();
      add_rec(5, 1, 0, 100, 0, 0, 0, 0);
      add_rec(7, 2, 1, 50, 0, 0, 0, 0);
      add_rec(9, 1, 0, 30, 0, 0, 1, 0);
      add_exp(5, 14, 100, 0, 0, 0, 1);
      add_exp(9, 114, 30, 0, 1, 0, 1);
      add_exp(7, 177, 50, 1, 0, 0, 2);
      drive_plan(0, LR_JOB_MAP, 0, 0, 0, -1);
      check_exact("simple");
    end
  endtask

  // reset in mid-plan, then a plan from the first cycle after the reset
  task automatic case_reset(input integer reset_at, input string name);
    integer onu;
    integer index;
    integer step;
    begin
      scramble_profiles();
      set_profile(2, 0, 0, 4, 8, 2);
      clear_plan();
      qwn_win = '0;
      for (onu = 0; onu < 250; onu++) begin
        add_rec(onu, onu, 0, 70, 0, 0, 0, 0);
        add_rec(512 + onu, onu, 0, 3, 0, 0, 1, 0);
      end
      add_rec(1000, 9, 0, 0, 800, LR_SPREAD_2, 0, 0);

      // drive the records cycle by cycle until the reset
      @(posedge clk);
      #1;
      asg_plan_start = 1'b1;
      asg_plan_port = 2;
      asg_plan_kind = LR_JOB_MAP;
      asg_plan_bank = 0;
      index = 0;
      for (step = 0; step < reset_at; step++) begin
        @(posedge clk);
        #1;
        asg_plan_start = 1'b0;
        asg_gr_valid = index < nrec;
        asg_gr_data = (index < nrec) ? pack_rec(index) : '0;
        asg_plan_end = index == nrec;
        index++;
      end
      tb_check(bpl_busy, $sformatf("%s: the plan runs when the reset comes", name));
      rst_n = 1'b0;
      asg_gr_valid = 1'b0;
      asg_plan_end = 1'b0;
      repeat (3) begin
        @(posedge clk);
        #1;
        tb_check(!bpl_busy && !bpl_wr_en && !bpl_done, $sformatf("%s: outputs idle in reset", name
                 ));
      end
      $display("%s: reset %0d cycles after the plan start, %0d records sent", name, reset_at,
               index > nrec ? nrec : index);

      // a clean plan right after the reset
      start_now = 1;
      case_simple();
    end
  endtask

  // three spreads, a split, a grant ending on an obstacle, and moves
  task automatic case_anchors(input integer port, input integer kind, input integer bank,
                              input integer gaps, input integer abort_port, input integer abort_at,
                              input string name);
    begin
      two_profiles(port, bank);
      clear_plan();
      add_rec(20, 10, 0, 0, 11, LR_SPREAD_4, 1, 0);
      add_rec(1, 1, 0, 4000, 0, 0, 0, 0);
      add_rec(2, 2, 1, 1500, 0, 0, 1, 0);
      add_rec(21, 11, 1, 0, 17, LR_SPREAD_8, 0, 0);
      add_rec(3, 3, 0, 3971, 0, 0, 0, 0);
      add_rec(4, 4, 1, 100, 0, 0, 0, 0);
      add_rec(22, 12, 0, 0, 5, LR_SPREAD_2, 0, 0);
      add_rec(6, 1, 0, 50, 0, 0, 0, 0);
      add_rec(8, 3, 0, 10, 0, 0, 0, 0);
      add_rec(11, 5, 0, 4627, 0, 0, 0, 0);
      add_rec(12, 6, 1, 20, 0, 0, 0, 0);
      add_exp(20, 14, 3, 0, 0, 0, 10);
      add_exp(21, 50, 3, 1, 0, 0, 11);
      add_exp(22, 67, 3, 0, 0, 0, 12);
      add_exp(1, 84, 4000, 0, 0, 0, 1);
      add_exp(6, 4084, 50, 0, 0, 0, 1);
      add_exp(2, 4167, 693, 1, 0, 0, 2);
      add_exp(21, 4893, 2, 1, 0, 0, 11);
      add_exp(2, 4928, 807, 1, 1, 0, 2);
      add_exp(3, 5749, 3971, 0, 0, 0, 3);
      add_exp(20, 9734, 3, 0, 0, 0, 10);
      add_exp(21, 9770, 2, 1, 0, 0, 11);
      add_exp(8, 9786, 10, 0, 0, 0, 3);
      add_exp(4, 9829, 100, 1, 0, 0, 4);
      add_exp(11, 9943, 4627, 0, 0, 0, 5);
      add_exp(21, 14613, 2, 1, 0, 0, 11);
      add_exp(12, 14648, 20, 1, 0, 0, 6);
      add_exp(20, 19454, 3, 0, 0, 0, 10);
      add_exp(21, 19490, 2, 1, 0, 0, 11);
      add_exp(22, 19506, 2, 0, 0, 0, 12);
      add_exp(21, 24333, 2, 1, 0, 0, 11);
      add_exp(20, 29174, 2, 0, 1, 0, 10);
      add_exp(21, 29209, 2, 1, 0, 0, 11);
      add_exp(21, 34053, 2, 1, 0, 0, 11);
      drive_plan(port, kind, bank, gaps, abort_port, abort_at);
      if (abort_at < 0 || abort_port != port || kind != LR_JOB_MAP) begin
        check_exact(name);
      end else begin
        tb_check(done_ok == 0 && done_len == 0, $sformatf("%s: ends with ok 0 and length 0", name));
        tb_check(done_cycle == co_seen_cycle + 1, $sformatf(
                 "%s: bpl_done in the cycle after co (%0d, %0d)", name, co_seen_cycle, done_cycle));
        tb_check(last_write_cycle <= co_seen_cycle, $sformatf("%s: no write after co", name));
        $display("%s: aborted at cycle %0d, %0d entries written before", name, co_seen_cycle,
                 count_writes());
      end
    end
  endtask

  function automatic integer count_writes;
    integer index;
    begin
      count_writes = 0;
      for (index = 0; index < NGRANT; index++) count_writes += map_writes[index];
    end
  endfunction

  // clusters of eighths 0 and 4 run past the starts of eighths 1 and 5
  task automatic case_collide;
    begin
      two_profiles(3, 0);
      clear_plan();
      add_rec(32, 22, 0, 9000, 0, 0, 0, 0);
      add_rec(30, 20, 0, 0, 9800, LR_SPREAD_2, 0, 1);
      add_rec(31, 21, 1, 0, 80, LR_SPREAD_8, 0, 0);
      add_exp(30, 14, 4900, 0, 0, 1, 20);
      add_exp(31, 4947, 10, 1, 0, 0, 21);
      add_exp(31, 4990, 10, 1, 0, 0, 21);
      add_exp(32, 5014, 4706, 0, 0, 0, 22);
      add_exp(31, 9753, 10, 1, 0, 0, 21);
      add_exp(32, 9777, 4294, 0, 0, 0, 22);
      add_exp(31, 14613, 10, 1, 0, 0, 21);
      add_exp(30, 19454, 4900, 0, 0, 0, 20);
      add_exp(31, 24387, 10, 1, 0, 0, 21);
      add_exp(31, 24430, 10, 1, 0, 0, 21);
      add_exp(31, 29193, 10, 1, 0, 0, 21);
      add_exp(31, 34053, 10, 1, 0, 0, 21);
      drive_plan(3, LR_JOB_MAP, 0, 0, 0, -1);
      check_exact("collide");
    end
  endtask

  // one ONU with many allocations, one burst after one overhead
  task automatic case_one_onu;
    integer index;
    integer position;
    begin
      scramble_profiles();
      set_profile(1, 1, 2, 30, 64, 4);
      clear_plan();
      position = 98;
      for (index = 0; index < 200; index++) begin
        add_rec(1023 - index, 77, 2, 1 + index, 0, 0, index % 2, (index % 7) == 0);
        add_exp(1023 - index, position, 1 + index, 2, index % 2, (index % 7) == 0, 77);
        position += 1 + index;
      end
      drive_plan(1, LR_JOB_MAP, 1, 0, 0, -1);
      check_exact("one ONU, 200 allocations");
    end
  endtask

  // 256 ONUs with two allocations each bind both count limits
  task automatic case_limits;
    integer onu;
    integer position;
    begin
      scramble_profiles();
      set_profile(2, 0, 0, 4, 8, 2);
      set_profile(2, 0, 3, 10, 20, 3);
      clear_plan();
      for (onu = 0; onu < NONU; onu++) begin
        add_rec(onu, 255 - onu, (onu % 2) * 3, 60, 0, 0, 0, 0);
      end
      for (onu = 0; onu < NONU; onu++) begin
        add_rec(512 + onu, 255 - onu, (onu % 2) * 3, 1 + onu % 3, 0, 0, 1, 0);
      end
      position = 0;
      for (onu = 0; onu < NONU; onu++) begin
        position += (onu % 2) ? 33 : 14;
        add_exp(onu, position, 60, (onu % 2) * 3, 0, 0, 255 - onu);
        position += 60;
        add_exp(512 + onu, position, 1 + onu % 3, (onu % 2) * 3, 1, 0, 255 - onu);
        position += 1 + onu % 3;
      end
      drive_plan(2, LR_JOB_MAP, 0, 0, 0, -1);
      check_exact("512 grants in 256 bursts");
      check_invariants("512 grants in 256 bursts", 2, 0);
    end
  endtask

  // one burst that ends on the last word of the frame
  task automatic case_full_frame;
    begin
      scramble_profiles();
      set_profile(0, 1, 1, 10, 20, 3);
      clear_plan();
      add_rec(100, 3, 1, 30000, 0, 0, 1, 0);
      add_rec(101, 3, 1, 8847, 0, 0, 0, 0);
      add_exp(100, 33, 30000, 1, 1, 0, 3);
      add_exp(101, 30033, 8847, 1, 0, 0, 3);
      drive_plan(0, LR_JOB_MAP, 1, 0, 0, -1);
      check_exact("full frame");
    end
  endtask

  // no record, and records without words
  task automatic case_empty;
    begin
      clear_plan();
      drive_plan(1, LR_JOB_MAP, 0, 0, 0, -1);
      check_exact("empty plan");
      tight = 1;
      drive_plan(3, LR_JOB_MAP, 1, 0, 0, -1);
      check_exact("empty plan, end with start");
      tight = 0;
      add_rec(3, 3, 0, 0, 0, 0, 1, 1);
      add_rec(4, 4, 0, 0, 0, LR_SPREAD_4, 0, 0);
      drive_plan(2, LR_JOB_FALLBACK, 1, 2, 0, -1);
      check_exact("records without words");
    end
  endtask

  // cut-off of the plan's port while the records arrive and while the walk runs
  task automatic case_abort;
    begin
      // while the records arrive, then a clean plan must follow
      case_anchors(1, LR_JOB_MAP, 0, 3, 1, 6, "abort in ingest");
      tb_check(count_writes() == 0, "abort in ingest writes nothing");
      case_simple();

      // during the walk
      case_anchors(1, LR_JOB_MAP, 0, 0, 1, 40, "abort in walk");
      tb_check(count_writes() > 0 && count_writes() < 23, "abort in walk stops part way");

      // co of another port does nothing
      case_anchors(1, LR_JOB_MAP, 0, 0, 2, 40, "co of another port");

      // a fallback-kind plan ignores co of its own port
      case_anchors(2, LR_JOB_FALLBACK, 1, 0, 2, 30, "fallback plan with co in walk");
      case_anchors(2, LR_JOB_FALLBACK, 1, 2, 2, 5, "fallback plan with co in ingest");
    end
  endtask

  // start word of the k-th descriptor of an allocation, windows left out
  function automatic integer grant_start(input integer alloc, input integer k);
    integer index;
    integer seen;
    reg [LR_ME_W-1:0] entry;
    begin
      grant_start = -1;
      seen = 0;
      for (index = 0; index < done_len; index++) begin
        entry = map_entry[index];
        if (entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] == alloc && !entry[LR_ME_WINDOW]) begin
          if (seen == k) grant_start = entry[LR_ME_START_LSB+:LR_WORD_W];
          seen++;
        end
      end
    end
  endfunction

  // One spread-8 record of 80 anchored words with a 14-word profile makes
  // every cluster 24 words long. The cluster start of each case is worked out
  // by hand from the window rules of the planning specification.
  task automatic window_case(input string name, input integer port, input integer kind,
                             input integer eighth, input integer cluster_start,
                             input integer anchor, input integer fill);
    begin
      two_profiles(port, 0);
      add_rec(40, 30, 0, 0, anchor, LR_SPREAD_8, 1, 1);
      if (fill > 0) begin
        add_rec(1, 1, 0, fill, 0, 0, 1, 0);
        add_rec(2, 2, 1, fill / 2, 0, 0, 1, 1);
        add_rec(3, 1, 0, fill / 3, 0, 0, 0, 0);
      end
      drive_plan(port, kind, 0, 0, 0, -1);
      check_invariants(name, port, 0);
      if (cluster_start >= 0) begin
        tb_check(grant_start(40, eighth) == cluster_start + 14, $sformatf(
                 "%s: cluster %0d starts at %0d, expected %0d",
                 name,
                 eighth,
                 grant_start(
                     40, eighth
                 ) - 14,
                 cluster_start
                 ));
      end
      check_model(name, port, 0);
    end
  endtask

  // single windows at the frame start, mid-frame over a cluster span and at
  // the frame end, and the windows of a fallback-kind plan
  task automatic case_window_placement;
    begin
      $display("window placement");
      first_window(900, 0, 100);
      win_skip = 1;
      window_case("window at the frame start", 0, LR_JOB_MAP, 0, 100, 80, 0);

      first_window(901, 0, 100);
      window_case("window at the frame start with regular bursts", 1, LR_JOB_MAP, 0, 100, 80, 9000);

      first_window(902, 9700, 40);
      window_case("window over the span of cluster 2", 2, LR_JOB_MAP, 2, 9676, 80, 6000);

      first_window(909, 4836, 24);
      window_case("window ending at the cluster start", 0, LR_JOB_MAP, 1, 4860, 80, 3000);

      first_window(909, 4884, 16);
      window_case("window starting at the cluster end", 1, LR_JOB_MAP, 1, 4860, 80, 3000);

      first_window(903, 4900, 501);
      window_case("window over a cluster that starts before it", 3, LR_JOB_MAP, 1, 4740, 1168,
                  4000);

      first_window(904, 38400, 480);
      window_case("window at the frame end", 0, LR_JOB_MAP, 7, 34020, 80, 20000);

      first_window(905, 38800, 80);
      window_case("window at the frame end, regular bursts ending before it", 1, LR_JOB_MAP, 7,
                  34020, 80, 12000);

      first_window(40, 20000, 300);
      window_case("window for an allocation with its own record", 2, LR_JOB_MAP, 4, 19440, 80,
                  5000);

      first_window(906, 9700, 40);
      window_case("fallback-kind plan ignores the windows", 3, LR_JOB_FALLBACK, 2, 9720, 80, 6000);

      first_window(907, 300, 200);
      add_window(908, 20000, 1000);
      drive_plan(1, LR_JOB_MAP, 0, 0, 0, -1);
      check_invariants("windows without records", 1, 0);
      check_model("windows without records", 1, 0);
    end
  endtask

  // two windows in one frame
  task automatic case_two_windows;
    begin
      $display("two windows");
      first_window(910, 10, 20);
      add_window(911, 40, 100);
      window_case("cluster 0 moved past two windows", 0, LR_JOB_MAP, 0, 140, 80, 6000);

      first_window(912, 10, 20);
      add_window(913, 60, 100);
      window_case("cluster 0 between two windows", 1, LR_JOB_MAP, 0, 30, 80, 6000);

      first_window(914, 4800, 30);
      add_window(915, 4870, 100);
      window_case("cluster 1 fits between two windows", 2, LR_JOB_MAP, 1, 4846, 80, 7000);

      first_window(922, 4800, 22);
      add_window(923, 4846, 100);
      window_case("cluster 1 fits exactly between two windows", 3, LR_JOB_MAP, 1, 4822, 80, 7000);

      first_window(916, 4800, 50);
      add_window(917, 4870, 100);
      window_case("cluster 1 moved past two windows", 3, LR_JOB_MAP, 1, 4970, 80, 7000);

      first_window(918, 5000, 3000);
      add_window(919, 14000, 200);
      window_case("regular bursts split at two windows", 0, LR_JOB_MAP, 3, 14580, 80, 16000);

      first_window(920, 2000, 20);
      add_window(921, 2020, 30);
      window_case("two touching windows", 1, LR_JOB_MAP, 0, 0, 80, 4000);
    end
  endtask


  integer seed;
  integer plans;
  integer plan;
  integer style;
  integer port;
  integer bank;
  integer kind;
  string  case_name;
  integer window_plans = 0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("plans=%d", plans)) plans = 200;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    $display("lr_bpl_tb: seed %0d, %0d random plans", seed, plans);
    void'($urandom(seed));
    scramble_profiles();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // a named directed case runs alone
    if (case_name == "window_placement") begin
      case_window_placement();
      tb_finish();
    end else if (case_name == "two_windows") begin
      case_two_windows();
      tb_finish();
    end else if (case_name != "") begin
      tb_error($sformatf("unknown case %s", case_name));
      tb_finish();
    end

    $display("directed cases");
    case_empty();
    case_simple();
    case_anchors(0, LR_JOB_MAP, 0, 0, 0, -1, "anchors, split and move");
    case_anchors(3, LR_JOB_MAP, 1, 3, 0, -1, "anchors with record gaps");
    tight = 1;
    case_anchors(2, LR_JOB_MAP, 0, 0, 0, -1, "anchors, records from the start cycle");
    tight = 0;
    case_collide();
    case_one_onu();
    case_limits();
    case_full_frame();
    case_abort();
    case_reset(200, "reset in ingest");
    case_reset(800, "reset in walk");
    case_reset(502, "reset at plan end");

    $display("random plans");
    for (plan = 0; plan < plans; plan++) begin
      style = plan % 4;
      port  = $urandom_range(0, NPORT - 1);
      bank  = $urandom_range(0, 1);
      kind  = ($urandom_range(0, 4) == 0) ? LR_JOB_FALLBACK : LR_JOB_MAP;
      scramble_profiles();
      make_random(port, bank, style);
      tight = $urandom_range(0, 3) == 0;
      drive_plan(port, kind, bank, ($urandom_range(0, 2) == 0) ? 3 : 0, 0, -1);
      check_invariants($sformatf("random plan %0d style %0d", plan, style), port, bank);
      if (planned_windows() > 0) window_plans++;
      check_model($sformatf("random plan %0d style %0d", plan, style), port, bank);
    end
    tight = 0;
    $display("longest plan %0d cycles after asg_plan_end, largest %0d descriptors",
             max_plan_cycles, max_plan_len);
    $display("%0d plans compared with the reference model, %0d random plans with windows",
             model_plans, window_plans);
    tb_finish();
  end

endmodule
