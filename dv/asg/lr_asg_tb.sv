// lr_asg unit testbench
`timescale 1ns / 1ps

module lr_asg_tb;

`ifdef LR_TB_SMALL
  localparam integer NPORT = 2;
  localparam integer NALLOC = 64;
  localparam integer NONU = 16;
  localparam integer NGRANT = 64;
  localparam integer NBURST = 32;
`else
  localparam integer NPORT = 2;
  localparam integer NALLOC = 1024;
  localparam integer NONU = 256;
  localparam integer NGRANT = 512;
  localparam integer NBURST = 256;
`endif
  localparam integer MAXREC = 2048;

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"
  `include "lr_tb_check.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // stimulus, driven at the falling edge
  logic job_start = 1'b0;
  logic [LR_PORT_W-1:0] job_port = '0;
  logic job_kind = 1'b0;
  logic job_bank = 1'b0;
  logic [LR_FNUM_W-1:0] job_frame = '0;
  logic [LR_DTAG_W-1:0] job_dba_tag = '0;
  logic job_dba_first = 1'b0;
  logic job_abort = 1'b0;
  logic [NPORT-1:0] map_co_valid = '0;
  logic [NPORT-1:0] map_co_used = '0;
  logic bpl_hold = 1'b0;
  logic [NPORT*2*LR_PCFG_W-1:0] csr_pcfg = '0;
  logic [LR_JC_W-1:0] csr_job_cfg = '0;
  logic [NPORT-1:0] fs = '0;
  logic [NPORT*NONU-1:0] onu_en = '1;
  logic [NPORT*NONU-1:0] onu_flip_after_fs = '0;

  wire asg_init_done;
  wire asg_busy;
  wire [2:0] asg_pass;
  wire asg_pass1_done;
  wire asg_job_done;
  wire asg_p1_rd;
  wire [LR_PORT_W-1:0] asg_p1_port;
  wire asg_p1_bank;
  wire [LR_ALLOC_W-1:0] asg_p1_index;
  wire asg_plan_start;
  wire [LR_PORT_W-1:0] asg_plan_port;
  wire asg_plan_kind;
  wire asg_plan_bank;
  wire [LR_FNUM_W-1:0] asg_plan_frame;
  wire asg_gr_valid;
  wire [LR_GR_W-1:0] asg_gr_data;
  wire asg_plan_end;
  wire asg_ploam_drop_valid;
  wire [LR_PORT_W-1:0] asg_ploam_drop_port;
  wire [LR_ALLOC_W-1:0] asg_ploam_drop_alloc;
  wire [1:0] asg_ploam_drop_reason;
  wire asg_job_round;

  // configuration, demand and pass 1 read responder
  logic [LR_CFG_W-1:0] cfg_mem[0:NPORT*2*NALLOC-1];
  integer rpt_mem[0:NPORT*NALLOC-1];
  integer tme_mem[0:NPORT*NALLOC-1];
  logic [LR_CFG_W-1:0] p1_cfg_d[1:3];
  logic [LR_OCC_W-1:0] p1_rpt_d[1:3];
  logic [LR_OCC_W-1:0] p1_tme_d[1:3];
  logic ploam_mem[0:NPORT*NALLOC-1];
  logic p1_ploam_d[1:3];
  logic [1:0] win_count = 2'd0;
  integer p1_reads = 0;

  // Window check of lr_qwn: a map job's count shows win_delay cycles after
  // its start and holds until the next job starts.
  integer win_delay = 7;
  integer win_wait = -1;
  logic win_valid = 1'b0;
  wire [1:0] win_shown = win_valid ? win_count : 2'd0;
  always @(posedge clk) begin
    if (job_start && !asg_busy) begin
      win_valid <= 1'b0;
      win_wait  <= (job_kind == LR_JOB_MAP) ? win_delay - 1 : -1;
    end else if (win_wait > 0) begin
      win_wait <= win_wait - 1;
    end else if (win_wait == 0) begin
      win_valid <= 1'b1;
      win_wait  <= -1;
    end
  end

  always @(posedge clk) begin
    if (asg_p1_rd) begin
      p1_cfg_d[1] <= cfg_mem[(asg_p1_port*2+asg_p1_bank)*NALLOC+asg_p1_index];
      p1_rpt_d[1] <= rpt_mem[asg_p1_port*NALLOC+asg_p1_index];
      p1_tme_d[1] <= tme_mem[asg_p1_port*NALLOC+asg_p1_index];
      p1_ploam_d[1] <= ploam_mem[asg_p1_port*NALLOC+asg_p1_index];
      p1_reads <= p1_reads + 1;
    end else begin
      p1_cfg_d[1] <= 'x;
      p1_rpt_d[1] <= 'x;
      p1_tme_d[1] <= 'x;
      p1_ploam_d[1] <= 1'bx;
    end
    p1_ploam_d[2] <= p1_ploam_d[1];
    p1_ploam_d[3] <= p1_ploam_d[2];
    p1_cfg_d[2] <= p1_cfg_d[1];
    p1_rpt_d[2] <= p1_rpt_d[1];
    p1_tme_d[2] <= p1_tme_d[1];
    p1_cfg_d[3] <= p1_cfg_d[2];
    p1_rpt_d[3] <= p1_rpt_d[2];
    p1_tme_d[3] <= p1_tme_d[2];
  end

  // planner: busy from plan start until some cycles after plan end
  logic bpl_plan_q = 1'b0;
  integer bpl_tail = 0;
  integer bpl_tail_len = 3;
  wire bpl_busy = bpl_plan_q || (bpl_tail > 0) || bpl_hold;

  reg [LR_GR_W-1:0] got[0:MAXREC-1];
  integer got_n = 0;
  integer plan_starts = 0;
  integer plan_ends = 0;

  // collect the dropped PLOAM requests of each job as port, allocation and reason
  integer drop_got[0:MAXREC-1];
  integer drop_n = 0;
  always @(posedge clk) begin
    if (job_start && !asg_busy) drop_n = 0;
    if (asg_ploam_drop_valid) begin
      if (asg_pass != LR_PASS_2) tb_error("PLOAM drop outside pass 2");
      if (drop_n < MAXREC) begin
        drop_got[drop_n] = asg_ploam_drop_port * 4096 + asg_ploam_drop_alloc * 4 +
            asg_ploam_drop_reason;
      end
      drop_n = drop_n + 1;
    end
  end

  always @(posedge clk) begin
    if (bpl_tail > 0) bpl_tail <= bpl_tail - 1;
    if (asg_plan_start) begin
      bpl_plan_q <= 1'b1;
      got_n = 0;
      plan_starts <= plan_starts + 1;
    end
    if (asg_gr_valid) begin
      if (!bpl_plan_q) tb_error("grant record outside a plan");
      if (got_n < MAXREC) got[got_n] = asg_gr_data;
      got_n = got_n + 1;
    end
    if (asg_plan_end) begin
      bpl_plan_q <= 1'b0;
      bpl_tail   <= bpl_tail_len;
      plan_ends  <= plan_ends + 1;
    end
  end

  lr_asg #(
      .NPORT (NPORT),
      .NALLOC(NALLOC),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(asg_init_done),
      .asg_init_done(asg_init_done),
      .job_start(job_start),
      .job_port(job_port),
      .job_kind(job_kind),
      .job_bank(job_bank),
      .job_frame(job_frame),
      .job_dba_tag(job_dba_tag),
      .job_dba_first(job_dba_first),
      .job_abort(job_abort),
      .asg_busy(asg_busy),
      .asg_pass(asg_pass),
      .asg_pass1_done(asg_pass1_done),
      .asg_job_done(asg_job_done),
      .asg_p1_rd(asg_p1_rd),
      .asg_p1_port(asg_p1_port),
      .asg_p1_bank(asg_p1_bank),
      .asg_p1_index(asg_p1_index),
      .csr_p1_cfg(p1_cfg_d[3]),
      .rpt_p1_demand(p1_rpt_d[3]),
      .tme_p1_demand(p1_tme_d[3]),
      .qwn_p1_flags(p1_ploam_d[3]),
      .qwn_job_win_count(win_shown),
      .qwn_job_win_valid(win_valid),
      .csr_job_cfg(csr_job_cfg),
      .map_co_valid(map_co_valid),
      .map_co_used(map_co_used),
      .fs(fs),
      .csr_onu_en(onu_en),
      .bpl_busy(bpl_busy),
      .asg_plan_start(asg_plan_start),
      .asg_plan_port(asg_plan_port),
      .asg_plan_kind(asg_plan_kind),
      .asg_plan_bank(asg_plan_bank),
      .asg_plan_frame(asg_plan_frame),
      .asg_gr_valid(asg_gr_valid),
      .asg_gr_data(asg_gr_data),
      .asg_plan_end(asg_plan_end),
      .asg_ploam_drop_valid(asg_ploam_drop_valid),
      .asg_ploam_drop_port(asg_ploam_drop_port),
      .asg_ploam_drop_alloc(asg_ploam_drop_alloc),
      .asg_ploam_drop_reason(asg_ploam_drop_reason),
      .asg_job_round(asg_job_round)
  );

  // one reference model per port
  lr_asg_tb_model #(
      .MDL_NALLOC(NALLOC),
      .MDL_NONU  (NONU),
      .MDL_NGRANT(NGRANT),
      .MDL_NBURST(NBURST)
  ) model0 ();

  lr_asg_tb_model #(
      .MDL_NALLOC(NALLOC),
      .MDL_NONU  (NONU),
      .MDL_NGRANT(NGRANT),
      .MDL_NBURST(NBURST)
  ) model1 ();

  // requests to the job process
  integer req_op = 0;
  integer req_port = 0;
  integer req_kind = 0;
  integer req_bank = 0;
  integer req_frame = 0;
  integer req_tag = 0;
  integer req_abort_pass = 0;
  integer req_abort_delay = 0;
  integer req_co4 = 0;
  integer req_used = 0;
  integer req_wrote = 0;
  string req_what;
  event req_go;
  event req_done;

  reg [LR_GR_W-1:0] expect_rec[0:MAXREC-1];
  integer expect_n = 0;
  reg [LR_GR_W-1:0] hand_rec[0:MAXREC-1];
  integer hand_n = 0;
  integer hand_drop[0:MAXREC-1];
  integer hand_drop_n = 0;

  // ---------------------------------------------------------------------
  // Configuration helpers
  // ---------------------------------------------------------------------

  task automatic set_entry(input integer port, input integer bank, input integer index,
                           input integer class_code, input integer onu, input integer prof,
                           input integer weight, input integer fixed, input integer assured,
                           input integer maximum);
    reg [LR_CFG_W-1:0] entry;
    begin
      entry = '0;
      entry[LR_CFG_VALID] = 1'b1;
      entry[LR_CFG_CLASS_LSB+:LR_CLASS_W] = class_code[1:0];
      entry[LR_CFG_ONU_LSB+:LR_ONU_W] = onu[7:0];
      entry[LR_CFG_PROF_LSB+:LR_PROF_W] = prof[1:0];
      entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = weight[7:0];
      entry[LR_CFG_FIXED_LSB+:16] = fixed[15:0];
      entry[LR_CFG_ASSURED_LSB+:16] = assured[15:0];
      entry[LR_CFG_MAX_LSB+:16] = maximum[15:0];
      cfg_mem[(port*2+bank)*NALLOC+index] = entry;
    end
  endtask

  task automatic set_field(input integer port, input integer bank, input integer index,
                           input integer lsb, input integer width, input integer value);
    integer b;
    begin
      for (b = 0; b < width; b = b + 1) cfg_mem[(port*2+bank)*NALLOC+index][lsb+b] = value[b];
    end
  endtask

  task automatic clear_tables;
    integer i;
    begin
      for (i = 0; i < NPORT * 2 * NALLOC; i = i + 1) cfg_mem[i] = '0;
      for (i = 0; i < NPORT * NALLOC; i = i + 1) begin
        rpt_mem[i] = 0;
        tme_mem[i] = 0;
        ploam_mem[i] = 1'b0;
      end
      csr_pcfg = '0;
    end
  endtask

  task automatic set_port(input integer port, input integer bank, input integer capacity,
                          input integer cycle);
    integer base;
    begin
      base = (port * 2 + bank) * LR_PCFG_W;
      csr_pcfg[base+LR_PCFG_CAP_LSB+:16] = capacity[15:0];
      csr_pcfg[base+LR_PCFG_DBA_LSB+:4] = cycle[3:0];
    end
  endtask

  `include "lr_tb_profile.svh"
  `include "lr_tb_pcfg.svh"

  // read the job row at the job start and hold it, as lr_csr does
  always @(posedge clk) begin
    if (job_start && !asg_busy) begin
      csr_job_cfg <= tb_job_row(csr_pcfg[{job_port, job_bank}*LR_PCFG_W+:LR_PCFG_W]);
    end
  end

  task automatic set_cluster(input integer port, input integer bank, input integer eighth,
                             input integer length);
    begin
      csr_pcfg[(port*2+bank)*LR_PCFG_W+LR_PCFG_CLUSTER_LSB+eighth*16+:16] = length[15:0];
    end
  endtask

  // ---------------------------------------------------------------------
  // Model calls
  // ---------------------------------------------------------------------

  // entry state of the design, pending copy, as written by pass 4
  reg [58:0] dut_state[0:NPORT*NALLOC-1];
  always @(posedge clk) begin
    if (dut.state_write) dut_state[dut.job_port_q*NALLOC+dut.wr_index] <= dut.wr_state[117:59];
  end

  // round words of the design, pending copy, as written at the job end
  reg [21:0] dut_ra[0:NPORT-1];
  always @(posedge clk) begin
    if (dut.port_commit) dut_ra[dut.job_port_q] <= dut.round_ra;
  end

  reg model_apply[0:NPORT-1];
  integer dump_fd = 0;

  task automatic model_reset;
    begin
      if (dump_fd != 0) $fdisplay(dump_fd, "reset");
      model0.ma_reset_state;
      model1.ma_reset_state;
      model0.ma_rounds = 1;
      model1.ma_rounds = 1;
      model_apply[0] = 1'b0;
      model_apply[1] = 1'b0;
    end
  endtask

  // job inputs and records written for an offline check, with +dump=file

  task automatic dump_job(input integer port, input integer kind, input integer bank,
                          input integer frame, input integer tag);
    integer i;
    integer k;
    reg [LR_CFG_W-1:0] entry;
    reg [LR_PCFG_W-1:0] pcfg;
    begin
      pcfg = csr_pcfg[(port*2+bank)*LR_PCFG_W+:LR_PCFG_W];
      $fdisplay(dump_fd, "job %0d %0d %0d %0d %0d %0d", port, kind, bank, frame, tag,
                model_apply[port]);
      $fwrite(dump_fd, "port %0d %0d", pcfg[LR_PCFG_CAP_LSB+:16], pcfg[LR_PCFG_DBA_LSB+:4]);
      for (k = 0; k < 4; k = k + 1) begin
        $fwrite(
            dump_fd, " %0d",
            pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] + pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] + pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8]);
      end
      for (k = 0; k < 8; k = k + 1) $fwrite(dump_fd, " %0d", pcfg[LR_PCFG_CLUSTER_LSB+k*16+:16]);
      $fdisplay(dump_fd, "");
      for (i = 0; i < NALLOC; i = i + 1) begin
        entry = cfg_mem[(port*2+bank)*NALLOC+i];
        if (entry[LR_CFG_VALID])
          $fdisplay(
              dump_fd,
              "e %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              i,
              entry[LR_CFG_CLASS_LSB+:2],
              entry[LR_CFG_TM],
              entry[LR_CFG_ONU_LSB+:8],
              entry[LR_CFG_PROF_LSB+:2],
              entry[LR_CFG_SPREAD_LSB+:2],
              entry[LR_CFG_WEIGHT_LSB+:8],
              entry[LR_CFG_POLL_LSB+:8],
              entry[LR_CFG_FIXED_LSB+:16],
              entry[LR_CFG_ASSURED_LSB+:16],
              entry[LR_CFG_MAX_LSB+:16],
              entry[LR_CFG_TM] ? tme_mem[port*NALLOC+i] : rpt_mem[port*NALLOC+i],
              onu_en[port*NONU+entry[LR_CFG_ONU_LSB+:8]]
          );
      end
    end
  endtask

  task automatic model_job_body(input integer port, input integer kind, input integer bank,
                                input integer frame, input integer tag);
    integer i;
    reg [LR_CFG_W-1:0] entry;
    integer demand;
    begin
      if (dump_fd != 0) dump_job(port, kind, bank, frame, tag);
      for (i = 0; i < NALLOC; i = i + 1) begin
        entry  = cfg_mem[(port*2+bank)*NALLOC+i];
        demand = entry[LR_CFG_TM] ? tme_mem[port*NALLOC+i] : rpt_mem[port*NALLOC+i];
        if (port == 0) begin
          model0.ma_cfg[i] = entry;
          model0.ma_demand[i] = demand;
        end else begin
          model1.ma_cfg[i] = entry;
          model1.ma_demand[i] = demand;
        end
      end
      for (i = 0; i < NONU; i = i + 1) begin
        if (port == 0) model0.ma_onu_en[i] = onu_en[port*NONU+i];
        else model1.ma_onu_en[i] = onu_en[port*NONU+i];
      end
      if (port == 0) begin
        model0.ma_pcfg  = csr_pcfg[(port*2+bank)*LR_PCFG_W+:LR_PCFG_W];
        model0.ma_frame = frame;
        model0.ma_tag   = tag;
        model0.ma_apply = model_apply[port];
        model0.ma_bank = bank;
        model0.ma_nw = (kind == LR_JOB_MAP) ? win_count : 0;
        if (kind == LR_JOB_MAP) model0.ma_map_job;
        else model0.ma_fallback_job;
        expect_n = model0.ma_gr_count;
        for (i = 0; i < expect_n; i = i + 1) expect_rec[i] = model0.ma_gr[i];
      end else begin
        model1.ma_pcfg  = csr_pcfg[(port*2+bank)*LR_PCFG_W+:LR_PCFG_W];
        model1.ma_frame = frame;
        model1.ma_tag   = tag;
        model1.ma_apply = model_apply[port];
        model1.ma_bank = bank;
        model1.ma_nw = (kind == LR_JOB_MAP) ? win_count : 0;
        if (kind == LR_JOB_MAP) model1.ma_map_job;
        else model1.ma_fallback_job;
        expect_n = model1.ma_gr_count;
        for (i = 0; i < expect_n; i = i + 1) expect_rec[i] = model1.ma_gr[i];
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------

  integer job_cycles = 0;
  integer last_aborted = 0;
  integer jobs_run = 0;
  integer records_checked = 0;

  // Run one job. abort_pass 1 to 3 aborts after abort_delay cycles in
  // that pass; co_in_pass4 sends the port's cut-off verdict during pass 4.
  task automatic run_job_body(input integer port, input integer kind, input integer bank,
                              input integer frame, input integer tag, input integer abort_pass,
                              input integer abort_delay, input integer co_in_pass4);
    integer cycles;
    integer in_pass;
    integer p1_done;
    integer pass_seen;
    integer starts;
    integer ends;
    begin
      @(negedge clk);
      fs[port] = 1'b1;
      @(negedge clk);
      fs = '0;
      onu_en = onu_en ^ onu_flip_after_fs;
      onu_flip_after_fs = '0;
      job_start = 1'b1;
      job_port = port[LR_PORT_W-1:0];
      job_kind = kind[0];
      job_bank = bank[0];
      job_frame = frame[LR_FNUM_W-1:0];
      job_dba_tag = tag[LR_DTAG_W-1:0];
      starts = plan_starts;
      ends = plan_ends;
      @(negedge clk);
      job_start = 1'b0;
      cycles = 1;
      last_aborted = 0;
      in_pass = 0;
      p1_done = 0;
      pass_seen = 0;
      while (!asg_job_done) begin
        if (asg_pass1_done) p1_done = p1_done + 1;
        if (asg_pass > pass_seen) pass_seen = asg_pass;
        if (abort_pass != 0 && asg_pass == abort_pass[2:0]) begin
          if (in_pass == abort_delay) begin
            last_aborted = 1;
            job_abort = 1'b1;
            @(negedge clk);
            job_abort = 1'b0;
            cycles = cycles + 1;
          end
          in_pass = in_pass + 1;
        end
        if (co_in_pass4 != 0 && asg_pass == LR_PASS_4 && in_pass == 0) begin
          map_co_valid[port] = 1'b1;
          map_co_used[port]  = 1'b0;
          @(negedge clk);
          map_co_valid = '0;
          map_co_used = '0;
          cycles = cycles + 1;
          in_pass = 1;
        end
        if (asg_job_done) break;
        @(negedge clk);
        cycles = cycles + 1;
        if (cycles > 20000) begin
          tb_error("job did not finish within 20,000 cycles");
          break;
        end
      end
      job_cycles = cycles;
      jobs_run   = jobs_run + 1;
      @(negedge clk);
      repeat (bpl_tail_len + 2) @(negedge clk);
      tb_check(!asg_busy, "engine idle after job done");
      if (abort_pass == 0) begin
        tb_check(plan_starts == starts + 1 && plan_ends == ends + 1, "one plan per job");
        if (kind == LR_JOB_MAP) tb_check(pass_seen == 4, "map job reached pass 4");
        tb_check(p1_done == 1, "one pass 1 done pulse");
      end else begin
        tb_check(last_aborted == 1, "abort was given in the requested pass");
        tb_check(plan_ends - ends == plan_starts - starts, "no plan left open by an abort");
        if (kind == LR_JOB_MAP) tb_check(plan_starts == starts, "aborted map job sent no plan");
      end
    end
  endtask

  // send the cut-off verdict of the port's last job
  task automatic cutoff_body(input integer port, input integer used, input integer job_wrote);
    begin
      @(negedge clk);
      map_co_valid[port] = 1'b1;
      map_co_used[port]  = used[0];
      @(negedge clk);
      map_co_valid = '0;
      map_co_used  = '0;
      if (job_wrote != 0) model_apply[port] = used[0];
    end
  endtask

  // compare the records of the last job with the hand result or the model,
  // printing the first five that differ
  task automatic compare_records(input bit hand, input string label, input string source);
    integer k;
    integer count;
    integer bad;
    reg [LR_GR_W-1:0] expected;
    begin
      count = hand ? hand_n : expect_n;
      bad = 0;
      tb_check(got_n == count, $sformatf("%0s: %0d records, %0s %0d", req_what, got_n, label, count
               ));
      for (k = 0; k < got_n && k < count; k = k + 1) begin
        expected = hand ? hand_rec[k] : expect_rec[k];
        if (got[k] !== expected) begin
          if (bad < 5) begin
            $display(
                "  record %0d: got alloc %0d size %0d anchor %0d, %0s alloc %0d size %0d anchor %0d",
                k, got[k][LR_GR_ALLOC_LSB+:10], got[k][LR_GR_SIZE_LSB+:16],
                got[k][LR_GR_ANCHOR_LSB+:16], label, expected[LR_GR_ALLOC_LSB+:10],
                expected[LR_GR_SIZE_LSB+:16], expected[LR_GR_ANCHOR_LSB+:16]);
          end
          bad = bad + 1;
        end
      end
      tb_check(bad == 0, $sformatf("%0s: %0d records differ from %0s", req_what, bad, source));
      records_checked = records_checked + got_n;
    end
  endtask

  // compare the records of the last job with the model
  task automatic check_model_body;
    integer k;
    reg [58:0] word;
    reg signed [24:0] deficit;
    begin
      if (dump_fd != 0) begin
        for (k = 0; k < got_n; k = k + 1)
        $fdisplay(
            dump_fd,
            "r %0d %0d %0d %0d %0d %0d %0d",
            got[k][LR_GR_ALLOC_LSB+:10],
            got[k][LR_GR_ONU_LSB+:8],
            got[k][LR_GR_PROF_LSB+:2],
            got[k][LR_GR_SIZE_LSB+:16],
            got[k][LR_GR_ANCHOR_LSB+:16],
            got[k][LR_GR_SPREAD_LSB+:2],
            got[k][LR_GR_RREQ]
        );
        for (k = 0; k < NALLOC; k = k + 1) begin
          word = dut_word(req_port, k);
          deficit = word[24:0];
          $fdisplay(dump_fd, "s %0d %0d %0d %0d %0d %0d %0d", k, deficit, word[43:25], word[47:44],
                    word[55:48], word[57:56], word[58]);
        end
        $fdisplay(dump_fd, "end %s", req_what);
      end
      if ($test$plusargs("rtrace") && req_port == 0) begin
        $display("  model: start %0d ontime %0d ej %0d fl %0d r %0d pool %0d w %0d/%0d ds %0d ct %0d lt %0d qn %0d qb %0d",
                 model0.mr_round_start, model0.mr_ontime, model0.mr_ej, model0.mr_fl, model0.mr_r,
                 model0.mr_pool, model0.mr_w_na, model0.mr_w_be, model0.mr_ds, model0.mr_ct,
                 model0.mr_lt, model0.mr_qn[1], model0.mr_qb[1]);
        $display("  model: uw %0d ul %0d uo %0d er %0d sup %0d k %0d nt %0d cuto %0d wc %0d ndl %0d nbl %0d ndw %0d nbw %0d full %0d xf %0d xh %0d ra %0d sw %0d ld %0d cut %0d",
                 model0.mr_uw, model0.mr_ul, model0.mr_uo, model0.mr_er, model0.mr_sup, model0.mr_k,
                 model0.mr_nt, model0.mr_cuto, model0.mr_wc, model0.mr_ndl, model0.mr_nbl,
                 model0.mr_ndw, model0.mr_nbw, model0.mr_full, model0.mr_xf_new, model0.mr_xh_new,
                 model0.mr_ra[1], model0.mr_sw, model0.mr_ld[1], model0.mr_cut[1]);
        $display("  dut:   start %0d ontime %0d ej %0d fl %0d qn %0d qb %0d k %0d nt %0d cut %0d cuto %0d ndw %0d nbw %0d full %0d xf %0d xh %0d ra %0d",
                 dut.job_rstart_q, dut.job_ontime_q, dut.job_ej_q, dut.job_fl_q, dut.job_qn,
                 dut.job_qb, dut.round_k, dut.lap_scan[8:0], dut.lap_scan[9], dut.lap_scan[17:10],
                 dut.lap_ndw, dut.lap_nbw, dut.lap_full, dut.round_xf, dut.round_xh, dut.round_ra);
        $display("  dut:   w %0d/%0d ds %0d ct %0d lt %0d/%0d wm %0d/%0d uw %0d ul %0d uo %0d ndl %0d nbl %0d er %0d ov %0d cc %0d",
                 dut.pipe_sums[17:0], dut.pipe_sums[35:18], $signed(dut.pipe_sums[70:36]),
                 dut.pipe_sums[102:71], dut.pipe_sums[128:103], dut.pipe_sums[162:137],
                 dut.pipe_sums[180:163], dut.pipe_sums[198:181], dut.pipe_sums[224:199],
                 dut.pipe_sums[250:225], dut.pipe_sums[267:251], dut.pipe_sums[278:268],
                 dut.pipe_sums[289:279], $signed(dut.pipe_sums[LR_SUMS_W-1:LR_SUM_ER_LSB]), dut.pipe_sums[310:291],
                 dut.pipe_sums[LR_SUM_CC]);
      end
      compare_records(1'b0, "model", "the model");
    end
  endtask

  // expected record computed by hand from the document
  task automatic hand_clear;
    begin
      hand_n = 0;
      hand_drop_n = 0;
    end
  endtask

  // expect a dropped PLOAM request, in visit order
  task automatic hand_drop_add(input integer port, input integer index, input integer reason);
    begin
      hand_drop[hand_drop_n] = port * 4096 + index * 4 + reason;
      hand_drop_n = hand_drop_n + 1;
    end
  endtask

  task automatic hand_add(input integer port, input integer bank, input integer index,
                          input integer size, input integer anchor);
    reg [LR_CFG_W-1:0] entry;
    reg [ LR_GR_W-1:0] record;
    begin
      entry = cfg_mem[(port*2+bank)*NALLOC+index];
      record = '0;
      record[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = index[9:0];
      record[LR_GR_ONU_LSB+:LR_ONU_W] = entry[LR_CFG_ONU_LSB+:LR_ONU_W];
      record[LR_GR_PROF_LSB+:LR_PROF_W] = entry[LR_CFG_PROF_LSB+:LR_PROF_W];
      record[LR_GR_SIZE_LSB+:16] = size[15:0];
      record[LR_GR_ANCHOR_LSB+:16] = anchor[15:0];
      if (anchor != 0) record[LR_GR_SPREAD_LSB+:2] = entry[LR_CFG_SPREAD_LSB+:2];
      record[LR_GR_RREQ] = !entry[LR_CFG_TM];
      hand_rec[hand_n] = record;
      hand_n = hand_n + 1;
    end
  endtask

  task automatic check_hand_body;
    integer k;
    begin
      compare_records(1'b1, "expected", "the hand result");

      // compare the dropped PLOAM requests
      tb_check(drop_n == hand_drop_n, $sformatf(
               "%0s: %0d PLOAM drops, expected %0d", req_what, drop_n, hand_drop_n));
      for (k = 0; k < drop_n && k < hand_drop_n; k = k + 1) begin
        tb_check(drop_got[k] == hand_drop[k], $sformatf(
                 "%0s: PLOAM drop %0d is allocation %0d reason %0d, expected allocation %0d reason %0d",
                 req_what, k, (drop_got[k] / 4) % 1024, drop_got[k] % 4, (hand_drop[k] / 4) % 1024,
                 hand_drop[k] % 4));
      end
    end
  endtask

  // run a map job that is used, check it against the model and the hand list
  task automatic used_job(input integer port, input integer bank, input integer frame,
                          input integer tag, input integer hand, input string what);
    begin
      model_job(port, LR_JOB_MAP, bank, frame, tag);
      run_job(port, LR_JOB_MAP, bank, frame, tag, 0, 0, 0);
      check_model(what);
      if (hand != 0) check_hand(what);
      cutoff(port, 1, 1);
    end
  endtask

  // One process runs the model and the jobs, so that every test calls them
  // through a small wrapper and the simulator compiles their bodies once.

  initial begin
    forever begin
      @(req_go);
      if (req_op == 0) model_job_body(req_port, req_kind, req_bank, req_frame, req_tag);
      else if (req_op == 2) check_model_body;
      else if (req_op == 3) check_hand_body;
      else if (req_op == 4) cutoff_body(req_port, req_used, req_wrote);
      else
        run_job_body(req_port, req_kind, req_bank, req_frame, req_tag, req_abort_pass,
                     req_abort_delay, req_co4);
      #0->req_done;
    end
  end

  task automatic model_job(input integer port, input integer kind, input integer bank,
                           input integer frame, input integer tag);
    begin
      req_op = 0;
      req_port = port;
      req_kind = kind;
      req_bank = bank;
      req_frame = frame;
      req_tag = tag;
      ->req_go;
      @(req_done);
    end
  endtask

  task automatic run_job(input integer port, input integer kind, input integer bank,
                         input integer frame, input integer tag, input integer abort_pass,
                         input integer abort_delay, input integer co_in_pass4);
    begin
      req_op = 1;
      req_port = port;
      req_kind = kind;
      req_bank = bank;
      req_frame = frame;
      req_tag = tag;
      req_abort_pass = abort_pass;
      req_abort_delay = abort_delay;
      req_co4 = co_in_pass4;
      ->req_go;
      @(req_done);
    end
  endtask

  task automatic check_model(input string what);
    begin
      req_op   = 2;
      req_what = what;
      ->req_go;
      @(req_done);
    end
  endtask

  task automatic check_hand(input string what);
    begin
      req_op   = 3;
      req_what = what;
      ->req_go;
      @(req_done);
    end
  endtask

  task automatic cutoff(input integer port, input integer used, input integer job_wrote);
    begin
      req_op = 4;
      req_port = port;
      req_used = used;
      req_wrote = job_wrote;
      ->req_go;
      @(req_done);
    end
  endtask


  // fields of the state word the design last wrote
  function automatic [58:0] dut_word(input integer port, input integer index);
    dut_word = dut_state[port*NALLOC+index];
  endfunction

  function automatic [24:0] dut_def(input integer port, input integer index);
    dut_def = 25'(dut_word(port, index));
  endfunction

  function automatic [18:0] dut_acc(input integer port, input integer index);
    dut_acc = 19'(dut_word(port, index) >> 25);
  endfunction

  function automatic [7:0] dut_age(input integer port, input integer index);
    dut_age = 8'(dut_word(port, index) >> 48);
  endfunction

  function automatic [1:0] dut_kind(input integer port, input integer index);
    dut_kind = 2'(dut_word(port, index) >> 56);
  endfunction

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  // Mixed classes on a 1,000-word port, expected records worked by hand.
  task automatic basic_table(input integer port);
    begin
      set_port(port, 0, 1000, 1);
      set_profile(port, 0, 0, 4, 3, 3);
      set_profile(port, 0, 1, 2, 2, 1);
      set_entry(port, 0, 0, LR_CLASS_FIXED, 1, 0, 0, 100, 0, 100);
      set_entry(port, 0, 1, LR_CLASS_ASSURED, 2, 0, 0, 0, 50, 200);
      set_entry(port, 0, 2, LR_CLASS_NONASSURED, 2, 0, 1, 0, 20, 300);
      set_entry(port, 0, 3, LR_CLASS_NONASSURED, 3, 1, 3, 0, 0, 1000);
      set_entry(port, 0, 4, LR_CLASS_BESTEFFORT, 4, 1, 2, 0, 0, 1000);
      set_entry(port, 0, 5, LR_CLASS_BESTEFFORT, 1, 0, 2, 0, 0, 50);
      rpt_mem[port*NALLOC+1] = 80;
      rpt_mem[port*NALLOC+2] = 500;
      rpt_mem[port*NALLOC+3] = 1000;
      rpt_mem[port*NALLOC+4] = 1000;
      rpt_mem[port*NALLOC+5] = 1000;
    end
  endtask

  task automatic test_basic;
    begin
      $display("basic: mixed classes, rounds of one frame, deficit carry, discarded map");
      basic_table(0);

      // Job 1 starts a late round. R is 800 words less the 5 reserved for
      // ONU 3, the one ONU with a non-assured entry and no burst, so the
      // non-assured quantum is 198.75 words per weight unit. The 5 words that
      // best effort reserves for ONU 4 fail its class, which gets nothing.
      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 1, 50, 0);
      hand_add(0, 0, 2, 218, 0);
      hand_add(0, 0, 3, 596, 0);
      used_job(0, 0, 1, 1, 1, "basic job 1");
      tb_check(dut_def(0, 2) == 192, "basic: deficit of entry 2 after job 1");
      tb_check(dut_def(0, 3) == 64, "basic: deficit of entry 3 after job 1");
      tb_check(dut_acc(0, 3) == 596, "basic: excess words of entry 3 after job 1");

      // Job 2 is on time. Job 1 measured 800 words without the lap's overhead,
      // and the 5 reserved words come off again, so R is 795. The pool takes
      // no fraction off, so the fractions of job 1 add to the new credits
      // (199.5 and 596.5 words). Its map is discarded.
      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 1, 50, 0);
      hand_add(0, 0, 2, 219, 0);
      hand_add(0, 0, 3, 596, 0);
      model_job(0, LR_JOB_MAP, 0, 2, 2);
      run_job(0, LR_JOB_MAP, 0, 2, 2, 0, 0, 0);
      check_model("basic job 2");
      check_hand("basic job 2");
      cutoff(0, 0, 1);

      // Job 3 starts from the state of job 1 and is late, because frame 2 is
      // lost. R is 795 as in job 2, with the same fractions carried.
      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 1, 50, 0);
      hand_add(0, 0, 2, 219, 0);
      hand_add(0, 0, 3, 596, 0);
      used_job(0, 0, 3, 3, 1, "basic job 3 after a discarded map");

      // job 4 continues from job 3 on time, with R = 795 and half a word left
      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 1, 50, 0);
      hand_add(0, 0, 2, 219, 0);
      hand_add(0, 0, 3, 596, 0);
      used_job(0, 0, 4, 4, 1, "basic job 4");
      $display("basic: full-table job took %0d cycles", job_cycles);
    end
  endtask

  // 520 assured entries of one word on port 0, over the descriptor limit
  task automatic descriptor_table;
    integer i;
    begin
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 520; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i / 4, 0, 0, 0, 1, 1);
        rpt_mem[i] = 5;
      end
    end
  endtask

  // Every count limit and the capacity binding in turn.
  task automatic test_limits;
    integer i;
    begin
      $display("limits: descriptor limit");
      descriptor_table;
      hand_clear;
      for (i = 0; i < 512; i = i + 1) hand_add(0, 0, i, 1, 0);
      used_job(0, 0, 1, 1, 1, "descriptor limit job 1");
      run_job(0, LR_JOB_MAP, 0, 2, 2, 3, 100, 0);
      cutoff(0, 0, 0);
      hand_clear;
      hand_add(0, 0, 0, 1, 0);
      for (i = 1; i < 504; i = i + 1) hand_add(0, 0, i, 1, 0);
      for (i = 512; i < 520; i = i + 1) hand_add(0, 0, i, 1, 0);
      used_job(0, 0, 2, 2, 1, "descriptor limit job 2");

      $display("limits: burst limit with anchored grants and obstacles");
      restart;
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 8; i = i + 1) set_cluster(0, 0, i, 100);
      for (i = 1000; i < 1008; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_FIXED, 200 + i - 1000, 0, 0, 8, 0, 8);
        set_field(0, 0, i, LR_CFG_SPREAD_LSB, 2, LR_SPREAD_8);
      end
      for (i = 0; i < 200; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i, 0, 0, 0, 1, 1);
        rpt_mem[i] = 1;
      end
      hand_clear;
      for (i = 0; i < 184; i = i + 1) hand_add(0, 0, i, 1, 0);
      for (i = 1000; i < 1008; i = i + 1) hand_add(0, 0, i, 0, 8);
      used_job(0, 0, 1, 1, 1, "burst limit");

      $display("limits: capacity");
      restart;
      set_port(0, 0, 1000, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 10; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, 0, 0, 0, 0, 200, 200);
        rpt_mem[i] = 300;
      end
      hand_clear;
      for (i = 0; i < 4; i = i + 1) hand_add(0, 0, i, 200, 0);
      hand_add(0, 0, 4, 190, 0);
      used_job(0, 0, 1, 1, 1, "capacity limit");
    end
  endtask

  // One best-effort allocation fills the frame to the last word.
  task automatic test_full;
    begin
      $display("full: one allocation takes the frame less the split reserve");
      set_port(0, 0, 500, 1);
      set_profile(0, 0, 1, 2, 2, 1);
      set_entry(0, 0, 10, LR_CLASS_BESTEFFORT, 7, 1, 1, 0, 0, 1000);
      rpt_mem[10] = 2000;
      hand_clear;
      hand_add(0, 0, 10, 490, 0);
      used_job(0, 0, 1, 1, 1, "full frame");
      tb_check(dut.u_pipe.cl_q == 5, "full: only the split reserve left in the frame");
    end
  endtask

  // A saturated best-effort allocation alone in its class, on an ONU that the
  // lap never pays because 248 assured bursts and 8 clusters take every burst,
  // is credited the whole pool in each round. A CAPACITY of 22,880 words keeps
  // the first credit near 20,000 words, below the BIG test at half the bound,
  // and P doubles every round because the lap asks for more, so the second
  // credit takes the deficit past half the bound. From then on the rounds stop
  // crediting it, and the checker asserts that no credit reaches the bound.
  task automatic test_saturate;
    integer i;
    integer f;
    integer deficit;
    integer highest;
    integer last;
    integer held;
    integer raised;
    begin
      $display("saturate: a starved deficit stays below its bound");
      set_port(0, 0, 22880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 8; i = i + 1) set_cluster(0, 0, i, 100);
      for (i = 1; i < 249; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i, 0, 0, 0, 1, 1);
        rpt_mem[i] = 5;
      end
      set_entry(0, 0, 600, LR_CLASS_BESTEFFORT, 0, 0, 255, 0, 0, 65535);
      rpt_mem[600] = 24'hffffff;
      highest = 0;
      last = 0;
      held = 0;
      raised = 0;
      for (f = 1; f <= 24; f = f + 1) begin
        used_job(0, 0, f, f, 0, $sformatf("saturate frame %0d", f));
        deficit = $signed(dut_def(0, 600));

        // count the frames held past half the bound and any rise there
        if (last >= (1 << 23)) begin
          held = held + 1;
          if (deficit > last) raised = raised + 1;
        end
        last = deficit;
        if (deficit > highest) highest = deficit;
        if ($test$plusargs("trace"))
          $display("saturate frame %0d: kind %0d, credit %0d, deficit %0d", f,
                   model0.mr_job_kind[600], model0.mr_credit[600], deficit);
      end
      $display("saturate: highest deficit of the starved allocation %0d (bound %0d)", highest,
               (1 << 24) - 1);
      $display("saturate: %0d frames held past half the bound, %0d of them credited", held,
               raised);
      tb_check(highest >= (1 << 22), "saturate: the starved allocation held a large credit");
      tb_check(held >= 8, "saturate: the deficit passed half the bound in time to be held");
      tb_check(raised == 0, "saturate: no credit past half the bound");
      tb_check(highest < (1 << 24) - 1, "saturate: the deficit stayed below its bound");
    end
  endtask

  // ---------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------

  // profiles of the share tables: overheads 14, 7, 32 and 4 words
  task automatic share_profiles(input integer port, input integer bank);
    begin
      set_profile(port, bank, 0, 6, 4, 4);
      set_profile(port, bank, 1, 2, 2, 3);
      set_profile(port, bank, 2, 12, 12, 8);
      set_profile(port, bank, 3, 1, 1, 2);
    end
  endtask

  // Words of a window, weights and caps of the allocations judged by
  // share_judge, which water-fills the words by weight up to each cap.
  integer share_words[0:NALLOC-1];
  integer share_weight[0:NALLOC-1];
  real share_cap[0:NALLOC-1];

  // Hold every allocation of ideal 200 words or more within 0.5% of its
  // capped weighted share, every other one within one word, and the mean
  // signed error of those within a tenth of a word.
  task automatic share_judge(input string label, input integer count);
    integer i;
    integer j;
    integer k;
    integer order[0:NALLOC-1];
    integer filled;
    integer outside;
    integer below;
    integer worst_index;
    real ideal[0:NALLOC-1];
    real total;
    real left;
    real weight_left;
    real level;
    real error;
    real worst;
    real below_sum;
    real below_worst;
    begin
      total = 0.0;
      weight_left = 0.0;
      for (i = 0; i < count; i = i + 1) begin
        total = total + share_words[i];
        weight_left = weight_left + share_weight[i];
        order[i] = i;
      end
      for (i = 0; i < count; i = i + 1) begin
        for (j = i + 1; j < count; j = j + 1) begin
          if (share_cap[order[j]] / share_weight[order[j]] <
              share_cap[order[i]] / share_weight[order[i]]) begin
            k = order[i];
            order[i] = order[j];
            order[j] = k;
          end
        end
      end
      left   = total;
      level  = left / weight_left;
      filled = 0;
      for (i = 0; i < count; i = i + 1) begin
        k = order[i];
        if (!filled && share_cap[k] <= share_weight[k] * level) begin
          left = left - share_cap[k];
          weight_left = weight_left - share_weight[k];
          if (weight_left > 0.0) level = left / weight_left;
        end else begin
          filled = 1;
        end
      end
      outside = 0;
      below = 0;
      below_sum = 0.0;
      below_worst = 0.0;
      worst = 0.0;
      worst_index = 0;
      for (i = 0; i < count; i = i + 1) begin
        ideal[i] = (share_cap[i] < share_weight[i] * level) ? share_cap[i] :
            share_weight[i] * level;
        error = share_words[i] - ideal[i];
        if (ideal[i] < 200.0) begin
          below = below + 1;
          below_sum = below_sum + error;
          if (error < 0.0) error = -error;
          if (error > below_worst) below_worst = error;
          if (error > 1.0) outside = outside + 1;
        end else begin
          error = error / ideal[i];
          if (error < 0.0) error = -error;
          if (error > worst) begin
            worst = error;
            worst_index = i;
          end
          if (error > 0.005) outside = outside + 1;
        end
      end
      $display("%0s: %0.0f words, fill level %0.3f words per weight unit", label, total, level);
      $display("%0s: worst error %0.3f%% (allocation %0d, weight %0d, %0d words against %0.1f)",
               label, worst * 100.0, worst_index, share_weight[worst_index],
               share_words[worst_index], ideal[worst_index]);
      $display("%0s: %0d allocations below 200 words, worst %0.2f words, mean %0.3f words", label,
               below, below_worst, (below > 0) ? below_sum / below : 0.0);
      $display("%0s: %0d of %0d allocations outside their bound", label, outside, count);
      tb_check(outside == 0, $sformatf("%0s: every allocation within its bound", label));
      tb_check(below == 0 || (below_sum / below <= 0.1 && below_sum / below >= -0.1), $sformatf(
               "%0s: mean error below 200 words within a tenth of a word", label));
    end
  endtask

  // Allocation 0 (weight 1, ONU 0) drains a 30,000-word report alone, then
  // allocations 1 and 2 (weight 100, both on ONU 1) report 60,000 and 20,000
  // words, and allocation 2 reports 20,000 again after every frame. Both
  // must be paid and no deficit may reach its bound.
  task automatic test_starve;
    integer i;
    integer f;
    integer k;
    integer demand[0:2];
    integer granted[0:2];
    integer paid[0:2];
    integer highest;
    begin
      $display("starve: two heavy allocations of one ONU after a light one drained alone");
      set_port(0, 0, 3000, 1);
      share_profiles(0, 0);
      set_entry(0, 0, 0, LR_CLASS_BESTEFFORT, 0, 1, 1, 0, 0, 38880);
      set_entry(0, 0, 1, LR_CLASS_BESTEFFORT, 1, 1, 100, 0, 0, 38880);
      set_entry(0, 0, 2, LR_CLASS_BESTEFFORT, 1, 1, 100, 0, 0, 38880);
      demand[0] = 30000;
      demand[1] = 0;
      demand[2] = 0;
      for (i = 0; i < 3; i = i + 1) paid[i] = 0;
      highest = 0;
      for (f = 1; f <= 32; f = f + 1) begin
        if (f == 4) begin
          demand[0] = 0;
          demand[1] = 60000;
        end
        if (f >= 4) demand[2] = 20000;
        for (i = 0; i < 3; i = i + 1) rpt_mem[i] = demand[i];
        used_job(0, 0, f, f, 0, $sformatf("starve frame %0d", f));
        for (i = 0; i < 3; i = i + 1) granted[i] = 0;
        for (k = 0; k < got_n; k = k + 1) begin
          i = got[k][LR_GR_ALLOC_LSB+:10];
          if (i < 3) granted[i] = granted[i] + got[k][LR_GR_SIZE_LSB+:16];
        end
        for (i = 0; i < 3; i = i + 1) begin
          demand[i] = (demand[i] > granted[i]) ? demand[i] - granted[i] : 0;
          if (f >= 4) paid[i] = paid[i] + granted[i];
          if ($signed(dut_def(0, i)) > highest) highest = $signed(dut_def(0, i));
        end
        if ($test$plusargs("trace"))
          $display("starve frame %0d: grants %0d %0d %0d, deficits %0d %0d %0d", f, granted[0],
                   granted[1], granted[2], $signed(dut_def(0, 0)), $signed(dut_def(0, 1)),
                   $signed(dut_def(0, 2)));
      end
      $display("starve: frames 4 to 32 paid allocation 1 %0d and allocation 2 %0d words", paid[1],
               paid[2]);
      $display("starve: highest deficit %0d (bound %0d)", highest, (1 << 24) - 1);
      tb_check(paid[1] > 0 && paid[2] > 0, "starve: both heavy allocations paid");
      tb_check(highest < (1 << 24) - 1, "starve: every deficit stayed below its bound");
    end
  endtask

  // Non-assured allocations k on ONU k with maxima of 10 to 60 words and
  // weights of 1 to 255, allocation 0 of weight 1 and maximum 47. For three
  // frames only allocation 0 reports a full queue, then every allocation
  // does. The words of frames 32 to 95, which start on a round boundary
  // for every period up to 32 frames, are judged against the capped
  // weighted share.
  task automatic test_stale(input integer seed);
    integer i;
    integer f;
    integer k;
    integer count;
    integer maximum[0:NALLOC-1];
    begin
      void'($urandom(seed));
      count = (NALLOC > 64) ? 80 : 30;
      $display("stale: %0d non-assured allocations on %0d words, one alone for three frames",
               count, (NALLOC > 64) ? 2000 : 600);
      set_port(0, 0, (NALLOC > 64) ? 2000 : 600, 1);
      share_profiles(0, 0);
      for (i = 0; i < count; i = i + 1) begin
        maximum[i] = (i == 0) ? 47 : 10 + $urandom_range(50);
        share_weight[i] = (i == 0) ? 1 : 1 + $urandom_range(254);
        set_entry(0, 0, i, LR_CLASS_NONASSURED, i % NONU, 1, share_weight[i], 0, 0, maximum[i]);
        share_words[i] = 0;
        share_cap[i] = 64.0 * maximum[i];
      end
      for (f = 1; f <= 95; f = f + 1) begin
        for (i = 0; i < count; i = i + 1) rpt_mem[i] = (i == 0 || f > 3) ? 24'hffffff : 0;
        used_job(0, 0, f, f, 0, $sformatf("stale frame %0d", f));
        if (f >= 32) begin
          for (k = 0; k < got_n; k = k + 1) begin
            i = got[k][LR_GR_ALLOC_LSB+:10];
            share_words[i] = share_words[i] + got[k][LR_GR_SIZE_LSB+:16];
          end
        end
      end
      share_judge("stale", count);
    end
  endtask

  // A model job of port 0, the block's run of it and the record compare,
  // with the map used.
  task automatic round_job(input integer bank, input integer frame, input string what);
    begin
      used_job(0, bank, frame, frame, 0, what);
    end
  endtask

  // ONU 5 holds two non-assured and two best-effort allocations. Fixed
  // one-word allocations take all but k descriptors, so the scan cuts ONU 5
  // and pays its first k allocations, non-assured first.
  task automatic test_lap_cut;
    integer i;
    integer k;
    integer f;
    integer cuts;
    begin
      for (k = 0; k <= 4; k = k + 1) begin
        restart;
        $display("lap cut: %0d descriptors left for the four allocations of ONU 5", k);
        set_port(0, 0, 38880, 1);
        set_profile(0, 0, 0, 4, 3, 3);
        for (i = 0; i < 512 - k; i = i + 1) begin
          set_entry(0, 0, 100 + i, LR_CLASS_FIXED, 16 + i / 8, 0, 0, 1, 0, 1);
        end
        set_entry(0, 0, 10, LR_CLASS_NONASSURED, 5, 0, 3, 0, 0, 65535);
        set_entry(0, 0, 11, LR_CLASS_BESTEFFORT, 5, 0, 1, 0, 0, 65535);
        set_entry(0, 0, 12, LR_CLASS_NONASSURED, 5, 0, 2, 0, 0, 65535);
        set_entry(0, 0, 13, LR_CLASS_BESTEFFORT, 5, 0, 4, 0, 0, 65535);
        for (i = 10; i < 14; i = i + 1) rpt_mem[i] = 24'hffffff;
        cuts = 0;
        for (f = 1; f <= 6; f = f + 1) begin
          round_job(0, f, $sformatf("lap cut %0d frame %0d", k, f));
          if (model0.mr_cuto == 5) cuts = cuts + 1;
        end
        $display("lap cut: ONU 5 cut in %0d of 6 frames", cuts);
        if (k < 4) tb_check(cuts > 0, $sformatf("lap cut: ONU 5 cut with %0d descriptors left", k));
      end
    end
  endtask

  // Assured demand that rises inside a round of two frames leaves the lap
  // fewer words than it expected, so the second frame spreads the shortfall.
  task automatic test_spread;
    integer i;
    integer f;
    integer spreads;
    begin
      $display("spread: assured demand rises inside a round");
      set_port(0, 0, 20000, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 700; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i % 200, 0, 1 + i % 7, 0, 0, 65535);
        rpt_mem[i] = 24'hffffff;
      end
      set_entry(0, 0, 900, LR_CLASS_ASSURED, 250, 0, 0, 0, 12000, 12000);
      rpt_mem[900] = 0;
      spreads = 0;
      for (f = 1; f <= 24; f = f + 1) begin
        rpt_mem[900] = (f >= 8 && f % 2 == 1) ? 12000 : 0;
        round_job(0, f, $sformatf("spread frame %0d", f));
        if (model0.mr_k > 0 && model0.mr_k < 65536) spreads = spreads + 1;
      end
      $display("spread: %0d frames spread a shortfall", spreads);
      tb_check(spreads > 0, "spread: a frame scaled the lap wants");
    end
  endtask

  // 700 saturated allocations on 200 ONUs need two frames per lap. When 500
  // of them and 140 ONUs go idle, one frame does again.
  task automatic test_period;
    integer i;
    integer f;
    integer rose;
    integer fell;
    begin
      $display("period: P rises to 2 and falls back to 1");
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 700; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i % 200, 0, 1 + i % 5, 0, 0, 65535);
        rpt_mem[i] = 24'hffffff;
      end
      rose = 0;
      fell = 0;
      for (f = 1; f <= 16; f = f + 1) begin
        round_job(0, f, $sformatf("period frame %0d", f));
        if (model0.mr_ej > 0) rose = 1;
      end
      for (i = 0; i < 700; i = i + 1) if (i % 200 >= 60 || i >= 200) rpt_mem[i] = 0;
      for (f = 17; f <= 40; f = f + 1) begin
        round_job(0, f, $sformatf("period frame %0d", f));
        if (rose != 0 && model0.mr_ej == 0) fell = 1;
      end
      tb_check(rose != 0, "period: P rose");
      tb_check(fell != 0, "period: P fell");
    end
  endtask

  // A bank change and a discarded round-start map each start a late round.
  task automatic test_late;
    integer i;
    integer f;
    integer late;
    integer done;
    begin
      $display("late: rounds after a bank change and after a discarded map");
      for (i = 0; i < 2; i = i + 1) begin
        set_port(0, i, 30000, 1);
        set_profile(0, i, 0, 4, 3, 3);
      end
      for (i = 0; i < 700; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i % 200, 0, 1 + i % 5, 0, 0, 65535);
        set_entry(0, 1, i, LR_CLASS_BESTEFFORT, i % 200, 0, 1 + i % 3, 0, 0, 65535);
        rpt_mem[i] = 24'hffffff;
      end
      late = 0;
      for (f = 1; f <= 12; f = f + 1) round_job(0, f, $sformatf("late frame %0d", f));
      for (f = 13; f <= 20; f = f + 1) begin
        round_job(1, f, $sformatf("late frame %0d on bank 1", f));
        if (f == 13 && model0.mr_round_start && !model0.mr_ontime) late = late + 1;
      end
      // discard the map of the next round start
      f = 21;
      done = 0;
      while (done == 0 && f < 60) begin
        model_job(0, LR_JOB_MAP, 1, f, f);
        run_job(0, LR_JOB_MAP, 1, f, f, 0, 0, 0);
        check_model($sformatf("late frame %0d", f));
        done = model0.mr_round_start ? 1 : 0;
        cutoff(0, (done != 0) ? 0 : 1, 1);
        f = f + 1;
      end
      round_job(1, f, $sformatf("late frame %0d after a discarded map", f));
      if (model0.mr_round_start && !model0.mr_ontime) late = late + 1;
      round_job(1, f + 1, $sformatf("late frame %0d", f + 1));
      tb_check(late == 2, "late: both late rounds seen");
    end
  endtask

  // A capped and a large non-assured allocation are served in every frame
  // beside a lap of best-effort allocations at P = 2.
  task automatic test_every;
    integer i;
    integer f;
    integer capped;
    integer big;
    begin
      $display("every: capped and large allocations beside the lap");
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 700; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i % 200, 0, 1 + i % 5, 0, 0, 65535);
        rpt_mem[i] = 24'hffffff;
      end
      set_entry(0, 0, 800, LR_CLASS_NONASSURED, 220, 0, 200, 0, 0, 40);
      set_entry(0, 0, 801, LR_CLASS_NONASSURED, 221, 0, 1, 0, 0, 60000);
      rpt_mem[800] = 24'hffffff;
      rpt_mem[801] = 24'hffffff;
      capped = 0;
      big = 0;
      for (f = 1; f <= 24; f = f + 1) begin
        round_job(0, f, $sformatf("every frame %0d", f));
        if (model0.mr_job_kind[800] == model0.MR_CAP) capped = capped + 1;
        if (model0.mr_job_kind[801] == model0.MR_BIG) big = big + 1;
      end
      $display("every: capped in %0d frames, large in %0d frames", capped, big);
      tb_check(capped > 0, "every: the capped allocation joined the every-frame set");
      tb_check(big > 0, "every: the large allocation joined the every-frame set");
    end
  endtask

  // Thirty fixed allocations anchored in all eight eighths take 240 bursts
  // in pass 1 and the clusters 8 more, so 8 bursts are left. Sixteen capped
  // non-assured allocations on ONUs of their own then join the every-frame
  // set once P rises, and pass 3 finds a burst for the first 8 of them only.
  task automatic test_burst_cut;
    integer i;
    integer k;
    integer f;
    integer onu;
    integer asked;
    integer granted;
    integer every_frames;
    integer cut_frames;
    integer spread_bursts;
    reg onu_granted[0:15];
    begin
      $display("burst cut: 8 bursts left after pass 1 for 16 capped allocations");
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);

      // anchor each fixed allocation in every eighth, one word and a 10-word overhead
      for (i = 0; i < 30; i = i + 1) begin
        set_entry(0, 0, 900 + i, LR_CLASS_FIXED, 200 + i, 0, 0, 8, 0, 8);
        set_field(0, 0, 900 + i, LR_CFG_SPREAD_LSB, 2, LR_SPREAD_8);
      end
      for (k = 0; k < 8; k = k + 1) set_cluster(0, 0, k, 30 * (1 + 10));
      spread_bursts = 30 * 8;

      // cap the saturated non-assured allocations at 40 words a frame
      for (i = 0; i < 16; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_NONASSURED, i, 0, 1 + i % 4, 0, 0, 40);
        rpt_mem[i] = 24'hffffff;
      end

      every_frames = 0;
      cut_frames = 0;
      for (f = 1; f <= 24; f = f + 1) begin
        round_job(0, f, $sformatf("burst cut frame %0d", f));

        // count the capped allocations that asked and the ONUs the records grant
        asked = 0;
        for (i = 0; i < 16; i = i + 1) begin
          onu_granted[i] = 1'b0;
          if (model0.mr_job_kind[i] == model0.MR_CAP && model0.ma_limit[i] > 0) asked = asked + 1;
        end
        for (k = 0; k < got_n; k = k + 1) begin
          onu = got[k][LR_GR_ONU_LSB+:LR_ONU_W];
          if (onu < 16 && got[k][LR_GR_SIZE_LSB+:16] != 0) onu_granted[onu] = 1'b1;
        end
        granted = 0;
        for (i = 0; i < 16; i = i + 1) if (onu_granted[i]) granted = granted + 1;
        $display("burst cut frame %0d: P %0d, %0d capped asked, %0d ONUs granted, count cut %0d", f,
                 1 << model0.mr_ej, asked, granted, model0.mr_cc);
        tb_check(dut.pipe_sums[LR_SUM_CC] == model0.mr_cc, $sformatf(
                 "burst cut frame %0d: count cut flag %0d, model %0d", f, dut.pipe_sums[LR_SUM_CC],
                 model0.mr_cc));

        // stop every capped frame at the bursts that pass 1 left
        if (asked == 16) begin
          every_frames = every_frames + 1;
          tb_check(granted == NBURST - 8 - spread_bursts, $sformatf(
                   "burst cut frame %0d: %0d ONUs granted, %0d bursts left after pass 1", f,
                   granted, NBURST - 8 - spread_bursts));
          tb_check(model0.mr_cc == 1'b1 && model0.ma_bl == 0, $sformatf(
                   "burst cut frame %0d: the model cut no every-frame grant for bursts", f));
          if (granted < asked && model0.mr_cc) cut_frames = cut_frames + 1;
        end
      end
      $display("burst cut: %0d frames with all 16 in the every-frame set, %0d of them cut",
               every_frames, cut_frames);
      tb_check(cut_frames > 0, "burst cut: an every-frame grant was cut for want of a burst");
    end
  endtask

  // One saturated best-effort allocation on each of the 256 ONUs needs a
  // burst per ONU, one more than a frame leaves beside the split, so P rises
  // to 2. At 3,000 words the 32-word H is over 1% of the frame, so a frame of
  // a longer round adds its words less what its split cost to RA.
  task automatic test_split;
    integer i;
    integer f;
    integer own;
    integer charged;
    begin
      $display("split: 256 ONUs on 3,000 words, rounds of two frames");
      set_port(0, 0, 3000, 1);
      share_profiles(0, 0);
      for (i = 0; i < 256; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i, 1, 1 + i % 5, 0, 0, 65535);
        rpt_mem[i] = 24'hffffff;
      end
      own = 0;
      charged = 0;
      for (f = 1; f <= 32; f = f + 1) begin
        round_job(0, f, $sformatf("split frame %0d", f));
        tb_check(dut_ra[0] == model0.mr_ra[1], $sformatf(
                 "split frame %0d: round words %0d, model %0d", f, dut_ra[0], model0.mr_ra[1]));

        // count the frames that took the split cost instead of H
        if (model0.mr_ej > 0 && 100 * model0.ma_h > model0.mr_class_words) begin
          own = own + 1;
          if (model0.mr_sp > 0) charged = charged + 1;
        end
      end
      $display("split: %0d frames took their split cost instead of H, %0d of them above zero", own,
               charged);
      tb_check(own > 0, "split: a frame of a longer round took its split cost");
      tb_check(charged > 0, "split: a frame made a split");
    end
  endtask

  // Four allocations of one ONU at consecutive indexes add to its want row
  // in consecutive cycles of pass 3, before the previous write has landed.
  task automatic test_want_forward;
    integer i;
    integer f;
    begin
      $display("want forward: consecutive lap wants of one ONU");
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 400; i = i + 1) begin
        set_entry(0, 0, i, (i % 3 == 0) ? LR_CLASS_NONASSURED : LR_CLASS_BESTEFFORT, i / 4, 0,
                  1 + i % 9, 0, 0, 65535);
        rpt_mem[i] = (i % 11 == 0) ? 40 : 24'hffffff;
      end
      for (f = 1; f <= 8; f = f + 1) begin
        round_job(0, f, $sformatf("want forward frame %0d", f));
        tb_check(dut.pipe_sums[224:199] == model0.mr_uw, $sformatf(
                 "want forward frame %0d: lap wants %0d, model %0d", f, dut.pipe_sums[224:199],
                 model0.mr_uw));
        tb_check(dut.pipe_sums[278:268] == model0.mr_ndl, $sformatf(
                 "want forward frame %0d: lap descriptors %0d, model %0d", f,
                 dut.pipe_sums[278:268], model0.mr_ndl));
      end
    end
  endtask

  // 400 allocations of weight 255 share 390 words: the quantum is below
  // one word per allocation, so only exact rounding serves them all. Every
  // frame must grant at least SC - ceil((n + 64) / 128) words, with at most
  // n = 400 eligible allocations and SC = 390.
  task automatic test_remainder;
    integer i;
    integer f;
    integer k;
    integer total[0:399];
    integer least;
    integer most;
    integer sum;
    integer frame_words;
    integer frame_least;
    begin
      $display("remainder: 400 allocations of weight 255 share 390 words");
      set_port(0, 0, 390, 1);
      for (i = 0; i < 400; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_NONASSURED, i % 200, 2, 255, 0, 0, 1000);
        rpt_mem[i] = 1000;
        total[i]   = 0;
      end
      frame_least = 390;
      for (f = 1; f <= 40; f = f + 1) begin
        used_job(0, 0, f, f, 0, $sformatf("remainder frame %0d", f));
        frame_words = 0;
        for (k = 0; k < got_n; k = k + 1) begin
          i = got[k][LR_GR_ALLOC_LSB+:10];
          total[i] = total[i] + got[k][LR_GR_SIZE_LSB+:16];
          frame_words = frame_words + got[k][LR_GR_SIZE_LSB+:16];
        end
        if (frame_words < frame_least) frame_least = frame_words;
        tb_check(frame_words >= 386 && frame_words <= 390, $sformatf(
                 "remainder: frame %0d grants %0d words, within the rounding bound", f, frame_words
                 ));
      end
      $display("remainder: fewest words in a frame %0d of 390, bound 386", frame_least);
      least = total[0];
      most  = total[0];
      sum   = 0;
      for (i = 0; i < 400; i = i + 1) begin
        if (total[i] < least) least = total[i];
        if (total[i] > most) most = total[i];
        sum = sum + total[i];
      end
      $display("remainder: 40 frames, words per allocation %0d to %0d, %0d in all", least, most,
               sum);
      tb_check(least >= 30, "remainder: every allocation served over time");
      tb_check(most - least <= 2, "remainder: equal weights get equal words");
      tb_check(sum >= 390 * 37, "remainder: no share lost to rounding");
    end
  endtask

  // Saturated best-effort table at the grant limit with unequal weights,
  // judged as the share tests of the block are: a window of 64 DBA cycles
  // that opens on a round boundary after 128 frames of warm-up, against the
  // exact weighted share of the words the class received.
  task automatic test_share;
    integer i;
    integer f;
    integer k;
    integer warm;
    integer first;
    integer last;
    integer weight_sum;
    real total_words;
    real ideal;
    real error;
    real worst_light;
    real worst_heavy;
    longint class_words;
    longint unused;
    integer served[0:NALLOC-1];
    integer least_served;
    integer most_served;
    begin
      $display("share: 1,024 saturated best-effort allocations, weights 10 and 1");
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 20, 20, 20);
      weight_sum = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i % 256, 0, (i < 512) ? 10 : 1, 0, 0, 65535);
        rpt_mem[i] = 24'hffffff;
        weight_sum = weight_sum + ((i < 512) ? 10 : 1);
        share_words[i] = 0;
        share_weight[i] = (i < 512) ? 10 : 1;
        share_cap[i] = 65535.0 * 64.0;
        served[i] = 0;
      end
      warm = 128;
      first = 0;
      last = 0;
      class_words = 0;
      unused = 0;
      f = 0;
      while (first == 0 || f < last) begin
        f = f + 1;
        used_job(0, 0, f, f, 0, $sformatf("share frame %0d", f));
        if ($test$plusargs("trace"))
          $display(
              "frame %0d: %0d records, period %0d, cut %0d at %0d, words left %0d",
              f,
              got_n,
              dut.job_ej_q,
              dut.u_pipe.cut_found_q,
              dut.u_pipe.cut_index_q,
              dut.u_pipe.cl_q
          );

        // open the window on the first round start after the warm-up
        if (first == 0 && f > warm && model0.mr_round_start) begin
          first = f;
          last  = f + 63;
          $display("share: window of 64 frames opens at frame %0d, period %0d", f,
                   1 << model0.mr_ej);
        end
        if (first == 0 && f > warm + 128) begin
          tb_error("share: no round boundary within 128 frames after the warm-up");
          break;
        end

        // add the grants and the class words of the window
        if (first != 0) begin
          for (k = 0; k < got_n; k = k + 1) begin
            i = got[k][LR_GR_ALLOC_LSB+:10];
            share_words[i] = share_words[i] + got[k][LR_GR_SIZE_LSB+:16];
            served[i] = served[i] + 1;
          end
          if (model0.mr_class_words > 0) class_words = class_words + model0.mr_class_words;
          if (model0.ma_cl > 0) unused = unused + model0.ma_cl;
        end
      end

      // report the spread of the two weights
      total_words = 0.0;
      for (i = 0; i < NALLOC; i = i + 1) total_words = total_words + share_words[i];
      worst_light = 0.0;
      worst_heavy = 0.0;
      least_served = 64;
      most_served = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        ideal = total_words * share_weight[i] / weight_sum;
        error = (share_words[i] - ideal) / ideal;
        if (error < 0.0) error = -error;
        if (i < 512 && error > worst_heavy) worst_heavy = error;
        if (i >= 512 && error > worst_light) worst_light = error;
        if (served[i] < least_served) least_served = served[i];
        if (served[i] > most_served) most_served = served[i];
      end
      $display("share: a job on the full table took %0d cycles", job_cycles);
      $display("share: %0.0f words in frames %0d to %0d, served %0d to %0d times", total_words,
               first, last, least_served, most_served);
      $display("share: largest error of weight 10 %0.3f%%, of weight 1 %0.3f%%",
               worst_heavy * 100.0, worst_light * 100.0);
      $display("share: %0d of %0d class words unused (%0.3f%%)", unused, class_words,
               (class_words > 0) ? 100.0 * unused / class_words : 0.0);
      tb_check(first != 0, "share: the window opened");
      share_judge("share", NALLOC);
      tb_check(class_words > 0 && unused * 100 < class_words,
               "share: under 1% of the class words unused");
    end
  endtask

  // Random weights 1 to 255 at the grant limit, measured against the exact
  // weighted max-min share of the words that the class received. With mix
  // set, a random third of the allocations is idle and a third is fed at a
  // rate below its share through a queue that the grants drain.
  task automatic test_share_random(input integer mix, input integer seed);
    integer i;
    integer j;
    integer f;
    integer k;
    integer warm;
    integer frames;
    integer kind[0:NALLOC-1];
    integer weight[0:NALLOC-1];
    integer rate[0:NALLOC-1];
    integer backlog[0:NALLOC-1];
    integer words[0:NALLOC-1];
    integer granted[0:NALLOC-1];
    integer order[0:NALLOC-1];
    reg [5:0] phase[0:NALLOC-1];
    real cap[0:NALLOC-1];
    real ideal[0:NALLOC-1];
    real active_weight;
    real fair;
    real total;
    real left;
    real weight_left;
    real level;
    real error;
    real worst;
    real worst_big;
    real worst_fine;
    real worst_words;
    integer below_fine;
    integer outside_fine;
    integer worst_index;
    integer outside;
    integer saturated;
    integer last_move;
    integer filled;
    begin
      void'($urandom(seed));
      warm   = 24;
      frames = 64;
      $display("share_random: 1,024 best-effort allocations, random weights 1 to 255%0s",
               (mix != 0) ? ", a third idle and a third rate-limited" : "");
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      active_weight = 0.0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        weight[i] = 1 + $urandom_range(254);
        kind[i]   = (mix != 0) ? $urandom_range(2) : 0;
        set_entry(0, 0, i, LR_CLASS_BESTEFFORT, i / 4, 0, weight[i], 0, 0, 65535);
        if (kind[i] != 1) active_weight = active_weight + weight[i];
        backlog[i] = 0;
        words[i]   = 0;
        phase[i]   = 6'd0;
      end

      // rate-limited allocations take 10% to 60% of their share
      fair = (38880.0 - 2560.0) / active_weight;
      for (i = 0; i < NALLOC; i = i + 1) begin
        rate[i] = 0;
        if (kind[i] == 2) rate[i] = $rtoi(fair * weight[i] * (10 + $urandom_range(50)) / 100.0);
      end

      last_move = 0;
      for (f = 1; f <= warm + frames; f = f + 1) begin
        for (i = 0; i < NALLOC; i = i + 1) begin
          if (kind[i] == 0) rpt_mem[i] = 24'hffffff;
          else if (kind[i] == 1) rpt_mem[i] = 0;
          else begin
            backlog[i] = backlog[i] + rate[i];
            rpt_mem[i] = backlog[i];
          end
          if (f == warm + 1) cap[i] = backlog[i] - rate[i];
          granted[i] = 0;
        end
        used_job(0, 0, f, f, 0, $sformatf("share_random frame %0d", f));
        for (k = 0; k < got_n; k = k + 1) begin
          i = got[k][LR_GR_ALLOC_LSB+:10];
          granted[i] = got[k][LR_GR_SIZE_LSB+:16];
        end
        for (i = 0; i < NALLOC; i = i + 1) begin
          if (kind[i] == 2) begin
            backlog[i] = backlog[i] - granted[i];
            if (backlog[i] < 0) backlog[i] = 0;
          end
          if (f > warm) words[i] = words[i] + granted[i];
          if (dut_state[i][62:57] != phase[i]) last_move = f;
          phase[i] = dut_state[i][62:57];
        end
      end

      // caps of the window: saturated none, idle zero, rate-limited what they
      // drained, which is everything they asked for at their due frames
      total = 0.0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        total = total + words[i];
        if (kind[i] == 0) cap[i] = 1.0e12;
        else if (kind[i] == 1) cap[i] = 0.0;
        else cap[i] = cap[i] + rate[i] * frames - backlog[i];
        order[i] = i;
      end

      // water-fill: lowest cap per weight first
      for (i = 0; i < NALLOC; i = i + 1) begin
        for (j = i + 1; j < NALLOC; j = j + 1) begin
          if (cap[order[j]] / weight[order[j]] < cap[order[i]] / weight[order[i]]) begin
            k = order[i];
            order[i] = order[j];
            order[j] = k;
          end
        end
      end
      left = total;
      weight_left = 0.0;
      for (i = 0; i < NALLOC; i = i + 1) weight_left = weight_left + weight[i];
      level  = left / weight_left;
      filled = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        k = order[i];
        if (!filled && cap[k] <= weight[k] * level) begin
          left = left - cap[k];
          weight_left = weight_left - weight[k];
          if (weight_left > 0.0) level = left / weight_left;
        end else begin
          filled = 1;
        end
      end
      for (i = 0; i < NALLOC; i = i + 1) begin
        ideal[i] = (cap[i] < weight[i] * level) ? cap[i] : weight[i] * level;
      end

      // compare the saturated allocations
      worst = 0.0;
      worst_big = 0.0;
      worst_fine = 0.0;
      below_fine = 0;
      outside_fine = 0;
      worst_words = 0.0;
      worst_index = 0;
      outside = 0;
      saturated = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        if (kind[i] == 0) begin
          saturated = saturated + 1;
          error = (words[i] - ideal[i]) / ideal[i];
          if (error < 0.0) error = -error;
          if (error > worst) begin
            worst = error;
            worst_index = i;
          end
          if (ideal[i] >= 1000.0 && error > worst_big) worst_big = error;
          if (ideal[i] < 200.0) below_fine = below_fine + 1;
          else if (error > worst_fine) worst_fine = error;
          if (ideal[i] >= 200.0 && error > 0.005) outside_fine = outside_fine + 1;
          if (error * ideal[i] > worst_words) worst_words = error * ideal[i];
          if (error > 0.005) outside = outside + 1;
        end
      end
      $display("share_random: %0.0f words in %0d frames, fill level %0.2f words per weight unit",
               total, frames, level);
      $display("share_random: phases last moved in frame %0d, warm-up %0d frames", last_move, warm);
      $display(
          "share_random: worst error %0.3f%% (allocation %0d, weight %0d, %0d words against %0.1f)",
          worst * 100.0, worst_index, weight[worst_index], words[worst_index], ideal[worst_index]);
      $display("share_random: %0d of %0d saturated allocations outside 0.5%%, worst %0.2f words",
               outside, saturated, worst_words);
      $display("share_random: worst error %0.3f%% where the ideal is 1,000 words or more",
               worst_big * 100.0);
      $display(
          "share_random: worst error %0.3f%% where the ideal is 200 words or more, %0d outside 0.5%%, %0d below 200 words",
          worst_fine * 100.0, outside_fine, below_fine);
      tb_check(last_move <= warm, "share_random: no phase moves after the warm-up");
      tb_check(outside == 0, "share_random: every saturated allocation within 0.5% of its share");
    end
  endtask

  // A disabled ONU gets nothing and its words go to the enabled ONUs. The
  // enables are those in force at the frame start: a change one cycle after
  // the strobe waits for the next job.
  task automatic test_disabled;
    begin
      $display("disabled: ONU 2 disabled, then enabled, then disabled after the frame start");
      set_port(0, 0, 1000, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      set_entry(0, 0, 0, LR_CLASS_FIXED, 1, 0, 0, 100, 0, 100);
      set_entry(0, 0, 1, LR_CLASS_FIXED, 2, 0, 0, 50, 0, 50);
      set_entry(0, 0, 2, LR_CLASS_ASSURED, 2, 0, 0, 0, 40, 40);
      set_entry(0, 0, 3, LR_CLASS_BESTEFFORT, 1, 0, 1, 0, 0, 1000);
      set_entry(0, 0, 4, LR_CLASS_ASSURED, 3, 0, 0, 0, 30, 30);
      rpt_mem[2] = 100;
      rpt_mem[3] = 2000;
      rpt_mem[4] = 30;
      onu_en[2]  = 1'b0;

      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 3, 840, 0);
      hand_add(0, 0, 4, 30, 0);
      used_job(0, 0, 1, 1, 1, "disabled job 1");

      // ONU 1 is cut with the 750 words left, 90 words stay in the deficit
      onu_en[2] = 1'b1;
      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 1, 50, 0);
      hand_add(0, 0, 2, 40, 0);
      hand_add(0, 0, 3, 750, 0);
      hand_add(0, 0, 4, 30, 0);
      used_job(0, 0, 2, 2, 1, "disabled job 2, ONU enabled");

      // the next round credits 650 words, so the deficit holds 740
      onu_flip_after_fs[2] = 1'b1;
      hand_clear;
      hand_add(0, 0, 0, 100, 0);
      hand_add(0, 0, 1, 50, 0);
      hand_add(0, 0, 2, 40, 0);
      hand_add(0, 0, 3, 740, 0);
      hand_add(0, 0, 4, 30, 0);
      used_job(0, 0, 3, 3, 1, "disabled job 3, disabled after the frame start");
      tb_check(onu_en[2] == 1'b0, "disabled: ONU 2 disabled after the frame start");
      onu_en = '1;
    end
  endtask

  // Idle reporting allocation polled every third frame, a traffic-monitored
  // fixed allocation and an assured one served every frame.
  task automatic poll_table;
    begin
      set_port(0, 0, 1000, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      set_entry(0, 0, 0, LR_CLASS_ASSURED, 1, 0, 0, 0, 0, 100);
      set_field(0, 0, 0, LR_CFG_POLL_LSB, 8, 3);
      set_entry(0, 0, 1, LR_CLASS_FIXED, 2, 0, 0, 2, 0, 2);
      set_field(0, 0, 1, LR_CFG_POLL_LSB, 8, 3);
      set_field(0, 0, 1, LR_CFG_TM, 1, 1);
      set_entry(0, 0, 2, LR_CLASS_ASSURED, 3, 0, 0, 0, 10, 100);
      set_field(0, 0, 2, LR_CFG_POLL_LSB, 8, 1);
      rpt_mem[2] = 5;
    end
  endtask

  // expected records of the poll table, by resume index and poll
  task automatic poll_expect(input integer polled);
    begin
      hand_clear;
      if (polled != 0) hand_add(0, 0, 0, 1, 0);
      hand_add(0, 0, 1, 2, 0);
      hand_add(0, 0, 2, 5, 0);
    end
  endtask

  // Poll grants by interval, the report-request flag and the poll age.
  task automatic test_poll;
    integer f;
    begin
      $display("poll: interval 3 polls an idle reporting allocation");
      poll_table;
      for (f = 1; f <= 6; f = f + 1) begin
        poll_expect((f % 3) == 0);
        used_job(0, 0, f, f, 1, $sformatf("poll frame %0d", f));
        if (f == 2) tb_check(dut_age(0, 0) == 2, "poll: age counts frames without a grant");
        if (f == 3) tb_check(dut_age(0, 0) == 0, "poll: age cleared by the poll grant");
        if (f == 3) tb_check(dut_acc(0, 0) == 1, "poll: the poll word counts as an excess word");
      end
    end
  endtask

  // An abort in each of passes 1 to 3 leaves no trace: the resume index and
  // the poll age of the next job are those of the last used map.
  task automatic test_abort;
    integer pass;
    begin
      $display("abort: passes 1 to 3");
      poll_table;
      poll_expect(0);
      used_job(0, 0, 1, 1, 1, "abort frame 1");
      poll_expect(0);
      used_job(0, 0, 2, 2, 1, "abort frame 2");
      for (pass = 1; pass <= 3; pass = pass + 1) begin
        run_job(0, LR_JOB_MAP, 0, 3, 3, pass, 300, 0);
        cutoff(0, 0, 0);
      end
      poll_expect(1);
      used_job(0, 0, 3, 3, 1, "job after three aborts");

      // an abort in the first cycle of each pass, and near its end
      for (pass = 1; pass <= 3; pass = pass + 1) begin
        run_job(0, LR_JOB_MAP, 0, 4, 4, pass, 0, 0);
        cutoff(0, 0, 0);
        run_job(0, LR_JOB_MAP, 0, 4, 4, pass, (pass == 1) ? 1020 : 1030, 0);
        cutoff(0, 0, 0);
      end
      poll_expect(0);
      used_job(0, 0, 4, 4, 1, "job after early and late aborts");

      // a cut-off in pass 4 discards the map but keeps the state writes
      poll_expect(0);
      model_job(0, LR_JOB_MAP, 0, 5, 5);
      run_job(0, LR_JOB_MAP, 0, 5, 5, 0, 0, 1);
      check_model("job with a cut-off in pass 4");
      check_hand("job with a cut-off in pass 4");
      model_apply[0] = 1'b0;
      poll_expect(0);
      used_job(0, 0, 5, 5, 1, "job after a cut-off in pass 4");
      poll_expect(1);
      used_job(0, 0, 6, 6, 1, "job after that");
    end
  endtask

  // Fallback build on the shadow bank, fixed grants only and no state.
  task automatic test_fallback;
    integer k;
    begin
      $display("fallback: fixed grants of the shadow bank");
      poll_table;
      set_port(0, 1, 1000, 1);
      set_profile(0, 1, 0, 4, 3, 3);
      set_profile(0, 1, 1, 2, 2, 1);
      set_entry(0, 1, 0, LR_CLASS_FIXED, 1, 0, 0, 100, 0, 100);
      set_entry(0, 1, 7, LR_CLASS_FIXED, 5, 1, 0, 40, 0, 40);
      set_field(0, 1, 7, LR_CFG_SPREAD_LSB, 2, LR_SPREAD_2);
      set_field(0, 1, 7, LR_CFG_TM, 1, 1);
      set_entry(0, 1, 9, LR_CLASS_ASSURED, 6, 1, 0, 0, 40, 40);
      set_entry(0, 1, 3, LR_CLASS_FIXED, 9, 1, 0, 50, 0, 50);
      set_field(0, 1, 3, LR_CFG_VALID, 1, 0);
      rpt_mem[9] = 100;

      poll_expect(0);
      used_job(0, 0, 1, 1, 1, "map job before the fallback build");
      hand_clear;
      hand_add(0, 1, 0, 100, 0);
      hand_add(0, 1, 7, 0, 40);
      model_job(0, LR_JOB_FALLBACK, 1, 1, 1);
      bpl_hold = 1'b1;
      k = plan_starts;
      fork
        run_job(0, LR_JOB_FALLBACK, 1, 1, 1, 0, 0, 0);
        begin
          repeat (50) @(negedge clk);
          tb_check(plan_starts == k, "fallback: no plan start while the planner is busy");
          bpl_hold = 1'b0;
        end
      join
      check_model("fallback build");
      check_hand("fallback build");

      // the state is untouched by the fallback build
      poll_expect(0);
      used_job(0, 0, 2, 2, 1, "map job after the fallback build");
      poll_expect(1);
      used_job(0, 0, 3, 3, 1, "second map job after the fallback build");
    end
  endtask

  // The directed cases that the hand results cover, one after the other.
  // ---------------------------------------------------------------------
  // PLOAM grants, held assured overheads, assured-rate polls and windows
  // ---------------------------------------------------------------------

  // mark the last expected record as carrying the PLOAM grant
  task automatic hand_ploam;
    hand_rec[hand_n-1][LR_GR_PLOAM] = 1'b1;
  endtask

  // run a used map job and check it against the hand list only
  task automatic hand_job(input integer frame, input string what);
    begin
      run_job(0, LR_JOB_MAP, 0, frame, frame, 0, 0, 0);
      check_hand(what);
      cutoff(0, 1, 1);
    end
  endtask

  // An idle poll-due allocation visited before an assured-only ONU on a
  // 40-word port: the poll must leave the overhead of the later burst.
  task automatic held_table(input integer capacity);
    begin
      set_port(0, 0, capacity, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      set_entry(0, 0, 0, LR_CLASS_ASSURED, 2, 0, 0, 0, 5, 30);
      set_field(0, 0, 0, LR_CFG_POLL_LSB, 8, 1);
      set_entry(0, 0, 1, LR_CLASS_ASSURED, 1, 0, 0, 0, 20, 20);
      rpt_mem[1] = 20;
    end
  endtask

  task automatic test_ploam;
    integer i;
    begin
      $display("ploam: grants with and without assured words, traffic-monitored, invalid entry");
      set_port(0, 0, 1000, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      set_entry(0, 0, 0, LR_CLASS_ASSURED, 1, 0, 0, 0, 50, 200);
      set_entry(0, 0, 1, LR_CLASS_BESTEFFORT, 2, 0, 0, 0, 0, 100);
      set_entry(0, 0, 2, LR_CLASS_BESTEFFORT, 3, 0, 0, 0, 0, 100);
      set_field(0, 0, 2, LR_CFG_TM, 1, 1);
      rpt_mem[0] = 30;
      for (i = 0; i < 4; i = i + 1) ploam_mem[i] = 1'b1;
      hand_clear;
      hand_add(0, 0, 0, 42, 0);
      hand_ploam;
      hand_add(0, 0, 1, 12, 0);
      hand_ploam;
      hand_add(0, 0, 2, 12, 0);
      hand_ploam;
      hand_drop_add(0, 3, 0);
      hand_job(1, "ploam job 1");
      tb_check(dut_acc(0, 0) == 12 && dut_acc(0, 1) == 12, "ploam: PLOAM words not counted as excess");

      // the flags are gone in the next job
      for (i = 0; i < 4; i = i + 1) ploam_mem[i] = 1'b0;
      hand_clear;
      hand_add(0, 0, 0, 30, 0);
      hand_job(2, "ploam job 2");

      $display("ploam: a poll keeps the overhead of a later assured-only ONU");
      restart;
      held_table(40);
      hand_clear;
      hand_add(0, 0, 1, 20, 0);
      hand_job(1, "held overhead, no poll");

      $display("ploam: a PLOAM grant that just fits, and one that does not");
      restart;
      held_table(52);
      ploam_mem[0] = 1'b1;
      hand_clear;
      hand_add(0, 0, 0, 12, 0);
      hand_ploam;
      hand_add(0, 0, 1, 20, 0);
      hand_job(1, "PLOAM grant that fits");
      restart;
      held_table(51);
      ploam_mem[0] = 1'b1;
      hand_clear;
      hand_add(0, 0, 0, 1, 0);
      hand_add(0, 0, 1, 20, 0);
      hand_job(1, "PLOAM grant too large, poll instead");
      tb_check(dut_acc(0, 0) == 1, "ploam: the poll word with excess room counts as excess");

      $display("ploam: no PLOAM grant without 12 words of excess room");
      restart;
      held_table(1000);
      set_entry(0, 0, 0, LR_CLASS_ASSURED, 2, 0, 0, 0, 5, 16);
      set_field(0, 0, 0, LR_CFG_POLL_LSB, 8, 1);
      ploam_mem[0] = 1'b1;
      hand_clear;
      hand_add(0, 0, 0, 1, 0);
      hand_add(0, 0, 1, 20, 0);
      hand_drop_add(0, 0, 2);
      hand_job(1, "PLOAM grant beyond the maximum rate, poll instead");

      $display("ploam: requests dropped for a disabled ONU, no excess room and an invalid entry");
      restart;
      held_table(1000);
      for (i = 0; i < 6; i = i + 1) ploam_mem[i] = 1'b1;
      onu_en[2] = 1'b0;
      hand_clear;
      hand_add(0, 0, 1, 20, 0);
      hand_drop_add(0, 0, 1);
      hand_drop_add(0, 1, 2);
      for (i = 2; i < 6; i = i + 1) hand_drop_add(0, i, 0);
      hand_job(1, "PLOAM requests dropped");
      onu_en = '1;

      $display("ploam: an allocation with maximum = fixed + assured is polled from its assured rate");
      restart;
      set_port(0, 0, 1000, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      set_entry(0, 0, 0, LR_CLASS_ASSURED, 1, 0, 0, 0, 10, 10);
      set_field(0, 0, 0, LR_CFG_POLL_LSB, 8, 2);
      hand_clear;
      hand_job(1, "assured poll frame 1");
      hand_add(0, 0, 0, 1, 0);
      hand_job(2, "assured poll frame 2");
      tb_check(dut_acc(0, 0) == 0, "ploam: the assured-rate poll counted as excess");
      tb_check(dut_age(0, 0) == 0, "ploam: the assured-rate poll left the age");

      $display("ploam: two windows take four descriptors and four bursts");
      restart;
      win_count = 2'd2;
      descriptor_table;
      hand_clear;
      for (i = 0; i < 508; i = i + 1) hand_add(0, 0, i, 1, 0);
      hand_job(1, "descriptor limit with two windows");
      restart;
      win_count = 2'd1;
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < 256; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i, 0, 0, 0, 1, 1);
        rpt_mem[i] = 5;
      end
      hand_clear;
      for (i = 0; i < 254; i = i + 1) hand_add(0, 0, i, 1, 0);
      hand_job(1, "burst limit with one window");
      win_count = 2'd0;
    end
  endtask

  // Window counts that arrive after pass 1 in the reduced build, where the
  // check can outlast the 64 reads of pass 1. Each window takes two
  // descriptors and two bursts, so the job must wait for the count.
  task automatic test_win_late;
    integer i;
    begin
      $display("win_late: two windows at the descriptor limit, count after pass 1");
      win_count = 2'd2;
      win_delay = 143;
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < NALLOC; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i % NONU, 0, 0, 0, 1, 1);
        rpt_mem[i] = 5;
      end
      hand_clear;
      for (i = 0; i < NGRANT - 4; i = i + 1) hand_add(0, 0, i, 1, 0);
      used_job(0, 0, 1, 1, 1, "descriptor limit, two windows after pass 1");
      $display("win_late: job took %0d cycles", job_cycles);

      $display("win_late: one window at the burst limit, count after pass 1");
      restart;
      win_count = 2'd1;
      win_delay = 120;
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < NONU; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i, 0, 0, 0, 1, 1);
        rpt_mem[i] = 5;
      end
      for (i = 40; i < 42; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_FIXED, NONU - 42 + i, 0, 0, 8, 0, 8);
        set_field(0, 0, i, LR_CFG_SPREAD_LSB, 2, LR_SPREAD_8);
      end
      hand_clear;
      for (i = 0; i < NBURST - 2 - 16; i = i + 1) hand_add(0, 0, i, 1, 0);
      for (i = 40; i < 42; i = i + 1) hand_add(0, 0, i, 0, 8);
      used_job(0, 0, 1, 1, 1, "burst limit, one window after pass 1");

      $display("win_late: two windows, count inside pass 1");
      restart;
      win_count = 2'd2;
      win_delay = 40;
      set_port(0, 0, 38880, 1);
      set_profile(0, 0, 0, 4, 3, 3);
      for (i = 0; i < NALLOC; i = i + 1) begin
        set_entry(0, 0, i, LR_CLASS_ASSURED, i % NONU, 0, 0, 0, 1, 1);
        rpt_mem[i] = 5;
      end
      hand_clear;
      for (i = 0; i < NGRANT - 4; i = i + 1) hand_add(0, 0, i, 1, 0);
      used_job(0, 0, 1, 1, 1, "descriptor limit, two windows inside pass 1");
      win_count = 2'd0;
      win_delay = 7;
    end
  endtask

  task automatic test_directed;
    begin
      test_basic;
      restart;
      test_limits;
      restart;
      test_full;
      restart;
      test_saturate;
      restart;
      test_poll;
      restart;
      test_abort;
      restart;
      test_fallback;
      restart;
      test_disabled;
    end
  endtask

  // ---------------------------------------------------------------------
  // Random tables
  // ---------------------------------------------------------------------

  task automatic random_table(input integer port, input integer bank);
    integer i;
    integer k;
    integer polls;
    integer class_code;
    integer onu;
    integer fixed;
    integer assured;
    integer maximum;
    integer spread;
    begin
      set_port(port, bank, 8000 + $urandom_range(30880), 1 + $urandom_range(7));

      // half the tables poll nobody, so that the poll interval does not cap the period
      polls = $urandom_range(1);
      for (k = 0; k < 4; k = k + 1)
      set_profile(port, bank, k, $urandom_range(12), $urandom_range(12), $urandom_range(6));
      for (k = 0; k < 8; k = k + 1)
      set_cluster(port, bank, k, ($urandom_range(3) == 0) ? 1 + $urandom_range(500) : 0);
      for (i = 0; i < NALLOC; i = i + 1) begin
        cfg_mem[(port*2+bank)*NALLOC+i] = '0;
        if ($urandom_range(9) < 7) begin
          class_code = $urandom_range(3);
          onu = $urandom_range(255);
          fixed = 0;
          assured = 0;
          spread = 0;
          if (class_code == 0 || $urandom_range(9) == 0) fixed = $urandom_range(30);
          if (class_code != 0 && $urandom_range(3) == 0) assured = $urandom_range(40);
          if (fixed >= 8 && $urandom_range(15) == 0) spread = 1 + $urandom_range(2);
          maximum = fixed + assured + $urandom_range(($urandom_range(3) == 0) ? 20000 : 300);
          if (maximum > 65535) maximum = 65535;
          set_entry(port, bank, i, class_code, onu, onu % 4, $urandom_range(255), fixed, assured,
                    maximum);
          set_field(port, bank, i, LR_CFG_SPREAD_LSB, 2, spread);
          set_field(port, bank, i, LR_CFG_POLL_LSB, 8, (polls != 0 && $urandom_range(3) == 0) ?
                    $urandom_range(8) : 0);
          set_field(port, bank, i, LR_CFG_TM, 1, ($urandom_range(7) == 0) ? 1 : 0);
        end
      end
    end
  endtask

  task automatic random_demand(input integer port);
    integer i;
    begin
      for (i = 0; i < NALLOC; i = i + 1) begin
        case ($urandom_range(
            5
        ))
          0: rpt_mem[port*NALLOC+i] = 0;
          1: rpt_mem[port*NALLOC+i] = $urandom_range(20);
          2: rpt_mem[port*NALLOC+i] = $urandom_range(500);
          3: rpt_mem[port*NALLOC+i] = $urandom_range(5000);
          4: rpt_mem[port*NALLOC+i] = 65000 + $urandom_range(100000);
          default: rpt_mem[port*NALLOC+i] = $urandom_range(200);
        endcase
        tme_mem[port*NALLOC+i] = ($urandom_range(3) == 0) ? $urandom_range(3000) : 0;
      end
    end
  endtask

  integer opening_ask = 0;

  // Draw a table whose lap fits in one frame at P = 1 and which polls nobody,
  // so that its first period walk after reset must ask for P = 1.
  task automatic light_table(input integer port, input integer bank);
    integer i;
    integer k;
    integer count;
    integer onu;
    begin
      set_port(port, bank, 20000 + $urandom_range(18880), 1 + $urandom_range(7));
      for (k = 0; k < 4; k = k + 1)
      set_profile(port, bank, k, $urandom_range(12), $urandom_range(12), $urandom_range(6));
      for (k = 0; k < 8; k = k + 1) set_cluster(port, bank, k, 0);
      for (i = 0; i < NALLOC; i = i + 1) begin
        cfg_mem[(port*2+bank)*NALLOC+i] = '0;
        rpt_mem[port*NALLOC+i] = 0;
        tme_mem[port*NALLOC+i] = 0;
      end

      count = 8 + $urandom_range(56);
      for (i = 0; i < count; i = i + 1) begin
        onu = $urandom_range(255);
        set_entry(port, bank, i, ($urandom_range(1) == 0) ? LR_CLASS_NONASSURED :
                  LR_CLASS_BESTEFFORT, onu, onu % 4, 1 + $urandom_range(254), 0, 0,
                  300 + $urandom_range(3000));
        rpt_mem[port*NALLOC+i] = 1 + $urandom_range(300);
      end
    end
  endtask

  // Open the traffic after a reset with three used jobs on a light table of
  // bank 1. The first job holds the first period walk since reset, and the
  // second starts its round at an even frame, where a walk that skipped P = 1
  // would double P. Bank 1 is drawn again afterwards.
  task automatic light_opening(input integer port, input integer first);
    integer f;
    begin
      $display("random: light opening on port %0d at frame %0d", port, first);
      light_table(port, 1);
      for (f = first; f < first + 3; f = f + 1) begin
        model_job(port, LR_JOB_MAP, 1, f, f);
        run_job(port, LR_JOB_MAP, 1, f, f, 0, 0, 0);
        check_model($sformatf("random opening frame %0d port %0d", f, port));
        if (f == first) begin
          if (port == 0) opening_ask = model0.mr_xf_new;
          else opening_ask = model1.mr_xf_new;
        end
        cutoff(port, 1, 1);
      end
      tb_check(opening_ask == 0, $sformatf("random: light opening asks P = 1, model asks 2^%0d",
                                           opening_ask));
      random_table(port, 1);
    end
  endtask

  // Reset again after a light opening unless commit is set. A commit from the
  // light table to a large one can fire the lap guard assertion, which is a
  // known issue kept in its own test.
  task automatic opening_end(input integer commit);
    begin
      if (commit == 0) begin
        $display("random: reset after the opening");
        model_reset;
        do_reset;
      end
    end
  endtask

  task automatic test_random(input integer seed, input integer commit);
    integer widest;
    integer n;
    integer port;
    integer frame  [0:NPORT-1];
    integer choice;
    integer bank;
    begin
      $display("random: seed %0d", seed);
      void'($urandom(seed));
      random_table(0, 0);
      random_table(0, 1);
      random_table(1, 0);
      random_table(1, 1);
      frame[0] = 1;
      frame[1] = 1;
      widest = 0;
      port = $urandom_range(1);
      light_opening(port, frame[port]);
      opening_end(commit);
      frame[port] = frame[port] + 3;
      for (n = 0; n < 24; n = n + 1) begin
        port = $urandom_range(1);

        // reset in the middle of the traffic on bank 0
        if (n == 8) begin
          $display("random: reset before job %0d", n);
          restart;
          random_table(0, 0);
          random_table(1, 0);
          if (frame[port] % 2 == 0) frame[port] = frame[port] + 1;
          light_opening(port, frame[port]);
          opening_end(commit);
          random_table(1 - port, 1);
          frame[port] = frame[port] + 3;
        end

        random_demand(port);
        bank = (n >= 12) ? 1 : 0;
        if (n == 12) begin
          random_table(0, 0);
          random_table(1, 0);
        end
        bpl_tail_len = $urandom_range(40);
        if ($urandom_range(5) == 0) random_table(port, 1 - bank);
        choice = $urandom_range(9);
        if (choice == 0) begin
          // fallback build on the other bank
          model_job(port, LR_JOB_FALLBACK, 1 - bank, frame[port], frame[port]);
          run_job(port, LR_JOB_FALLBACK, 1 - bank, frame[port], frame[port], 0, 0, 0);
          check_model($sformatf("random job %0d fallback", n));
        end else if (choice == 1) begin
          // aborted map job
          run_job(port, LR_JOB_MAP, bank, frame[port], frame[port], 1 + $urandom_range(2),
                  $urandom_range(1000), 0);
          cutoff(port, 0, 0);
          frame[port] = frame[port] + 1;
        end else begin
          model_job(port, LR_JOB_MAP, bank, frame[port], frame[port]);
          run_job(port, LR_JOB_MAP, bank, frame[port], frame[port], 0, 0, 0);
          check_model($sformatf("random job %0d port %0d", n, port));
          if (port == 0 && model0.mr_ej > widest) widest = model0.mr_ej;
          cutoff(port, (choice == 2) ? 0 : 1, 1);
          frame[port] = frame[port] + 1;
        end
      end
      $display("random: largest period exponent on port 0 %0d", widest);
    end
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  task automatic restart;
    begin
      clear_tables;
      model_reset;
      do_reset;
    end
  endtask

  task automatic do_reset;
    begin
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      while (!asg_init_done) @(negedge clk);
    end
  endtask

  reg [8*24-1:0] test_name;
  reg [8*64-1:0] dump_name;
  integer seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("test %0s", test_name);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("dump=%s", dump_name)) dump_fd = $fopen(dump_name, "w");
    restart;
    case (test_name)
      "basic": test_basic;
      "limits": test_limits;
      "full": test_full;
      "saturate": test_saturate;
      "lap_cut": test_lap_cut;
      "spread": test_spread;
      "period": test_period;
      "late": test_late;
      "every": test_every;
      "burst_cut": test_burst_cut;
      "want_forward": test_want_forward;
      "split": test_split;
      "remainder": test_remainder;
      "share": test_share;
      "share_random": test_share_random(0, seed);
      "share_mixed": test_share_random(1, seed);
      "abort": test_abort;
      "poll": test_poll;
      "directed": test_directed;
      "fallback": test_fallback;
      "disabled": test_disabled;
      "ploam": test_ploam;
      "win_late": test_win_late;
      "starve": test_starve;
      "stale": test_stale(seed);
      "random": test_random(seed, 0);
      "random_commit": test_random(seed, 1);
      "randoms": begin
        test_random(1, 0);
        restart;
        test_random(2, 0);
        restart;
        test_random(3, 0);
      end
      default: tb_error($sformatf("unknown test %0s", test_name));
    endcase
    $display("%0d jobs, %0d records checked", jobs_run, records_checked);
    tb_finish;
  end

endmodule
