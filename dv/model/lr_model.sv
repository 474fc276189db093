// Transaction-level model of the DBA cycle
module lr_model #(
    parameter integer NPORT = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [17:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr,
    input wire [NPORT-1:0] frame_start,
    input wire [NPORT-1:0] cutoff,
    input wire [NPORT-1:0] status_valid,
    input wire [NPORT-1:0] status_ready,
    input wire [NPORT*57-1:0] status_data,
    input wire [NPORT-1:0] grant_valid,
    input wire [NPORT-1:0] grant_ready,
    input wire [NPORT*47-1:0] grant_data
);

`include "lr_defs.vh"
`include "lr_regs.vh"

  localparam integer MDL_NALLOC = NALLOC;
  localparam integer MDL_NONU = NONU;
  localparam integer MDL_NGRANT = NGRANT;
  localparam integer MDL_NBURST = NBURST;
  localparam integer NREG = 12;
  localparam integer MAPD = 600;
  localparam integer RING = 8;
  localparam integer LOGN = 8;

`include "lr_model_asg.svh"
`include "lr_model_bpl.svh"
`include "lr_model_adm.svh"

  // exact ideal share
`include "lr_model_ideal.svh"

  // quiet-window and PLOAM requests, and the windows of the built and the used map
  localparam integer MDL_NPORT = NPORT;
`include "lr_model_qwn.svh"
  reg [LR_QW_MAX*LR_QWE_W-1:0] job_win[0:NPORT-1];
  integer used_win_count[0:NPORT-1];
  integer used_win_start[0:NPORT*LR_QW_MAX-1];
  integer used_win_length[0:NPORT*LR_QW_MAX-1];

  // windows of the map used last, for the framer check
  task automatic set_used_windows(input integer p, input bit fallback);
    integer k;
    begin
      used_win_count[p] = 0;
      for (k = 0; k < LR_QW_MAX; k = k + 1) begin
        if (!fallback && job_win[p][k*LR_QWE_W+LR_QWE_VALID]) begin
          used_win_start[p*LR_QW_MAX+used_win_count[p]] = job_win[p][k*LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W];
          used_win_length[p*LR_QW_MAX+used_win_count[p]] = job_win[p][k*LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W];
          used_win_count[p] = used_win_count[p] + 1;
        end
      end
    end
  endtask

  // results
  integer checks;
  integer errors;
  integer printed;
  integer cycle;
  reg unit_edge_rule;
  reg quiet;

  // configuration, shadow and active
  reg [LR_CFG_W-1:0] cfg_shadow[0:NPORT*NALLOC-1];
  reg [LR_CFG_W-1:0] cfg_active[0:NPORT*NALLOC-1];
  reg [31:0] reg_shadow[0:NPORT*NREG-1];
  reg [31:0] reg_active[0:NPORT*NREG-1];
  integer cluster_shadow[0:NPORT*8-1];
  integer cluster_active[0:NPORT*8-1];
  integer room_shadow_grants[0:NPORT-1];
  integer room_shadow_bursts[0:NPORT-1];
  reg [31:0] scratch;
  reg [31:0] qw_start[0:NPORT-1];
  reg [31:0] qw_length[0:NPORT-1];
  integer active_bank[0:NPORT-1];

  // ONU enables with a short change log
  reg [255:0] onu_now[0:NPORT-1];
  reg [255:0] log_vec[0:NPORT*LOGN-1];
  integer log_cycle[0:NPORT*LOGN-1];
  integer log_count[0:NPORT-1];

  // commit
  reg wait_flip[0:NPORT-1];
  integer commit_cycle[0:NPORT-1];
  integer commit_count[0:NPORT-1];
  integer exp_result[0:NPORT-1];
  integer exp_rule[0:NPORT-1];
  integer exp_index[0:NPORT-1];
  integer exp_total[0:NPORT-1];
  reg flip_query[0:NPORT-1];
  integer flip_query_cycle[0:NPORT-1];
  integer flips[0:NPORT-1];
  integer last_flip_frame[0:NPORT-1];

  // fallback maps, active and standby
  reg [LR_ME_W-1:0] fb_active[0:NPORT*MAPD-1];
  integer fb_active_len[0:NPORT-1];
  reg [LR_ME_W-1:0] fb_standby[0:NPORT*MAPD-1];
  integer fb_standby_len[0:NPORT-1];

  // frame state
  integer frame_num[0:NPORT-1];
  integer dba_index[0:NPORT-1];
  integer dba_tag[0:NPORT-1];
  integer dba_count[0:NPORT-1];
  integer last_fs_cycle[0:NPORT-1];
  integer last_co_cycle[0:NPORT-1];

  // report table, frames counted absolutely
  integer rt_occ[0:NPORT*NALLOC-1];
  integer rt_stamp[0:NPORT*NALLOC-1];
  integer rt_hold[0:NPORT*NALLOC-1];
  reg rt_hvalid[0:4*NPORT*NALLOC-1];
  integer rt_hframe[0:4*NPORT*NALLOC-1];
  integer rt_hwords[0:4*NPORT*NALLOC-1];
  integer rt_v[0:NPORT-1];
  reg rt_v_valid[0:NPORT-1];

  // snapshot of the report table at each frame start
  integer snap_occ[0:NPORT*NALLOC-1];
  integer snap_stamp[0:NPORT*NALLOC-1];
  integer snap_hold[0:NPORT*NALLOC-1];

  // engine state per port
  integer st_def[0:2*NPORT*NALLOC-1];
  integer st_acc[0:2*NPORT*NALLOC-1];
  integer st_acc_tag[0:2*NPORT*NALLOC-1];
  integer st_age[0:2*NPORT*NALLOC-1];
  reg st_owed[0:2*NPORT*NALLOC-1];
  reg st_apply[0:NPORT-1];

  // port state copies, phase offsets and the enables that each job uses
  localparam integer NPS = 15;
  longint st_port[0:NPORT*2*NPS-1];
  integer st_cg_v[0:NPORT*128-1];
  integer st_cg_e[0:NPORT*128-1];
  integer st_po[0:2*NPORT*NALLOC-1];
  reg [MR_PORT_W-1:0] st_rounds_port[0:NPORT*2-1];
  reg [MR_ENTRY_W-1:0] st_rounds_entry[0:2*NPORT*NALLOC-1];
  reg [255:0] job_onu[0:NPORT-1];
  reg [255:0] used_job_vector[0:NPORT-1];

  // job of the latest frame start
  reg job_pending[0:NPORT-1];
  reg job_ready[0:NPORT-1];
  integer job_frame[0:NPORT-1];
  integer job_tag[0:NPORT-1];
  reg [LR_ME_W-1:0] job_map[0:NPORT*MAPD-1];
  integer job_len[0:NPORT-1];
  reg [LR_GR_W-1:0] job_rec[0:NPORT*NALLOC-1];
  integer job_rec_count[0:NPORT-1];
  integer job_demand[0:NPORT*NALLOC-1];

  // emission as seen at the grant stream
  reg in_emission[0:NPORT-1];
  integer offer_cycle[0:NPORT-1];
  reg map_complete[0:NPORT-1];
  reg await_fallback[0:NPORT-1];
  integer fallback_frame[0:NPORT-1];
  integer fallback_co_cycle[0:NPORT-1];
  reg [LR_GD_W-1:0] cap_desc[0:NPORT*MAPD-1];
  integer cap_count[0:NPORT-1];

  // A fallback map is the map of its frame whatever the framer accepts of it, so it takes effect
  // at the next frame start or cut-off at the latest, and the rest of its emission is compared
  // with the descriptors kept here.
  reg fb_applied[0:NPORT-1];
  reg fb_bad[0:NPORT-1];
  reg [LR_GD_W-1:0] fb_expect[0:NPORT*MAPD-1];
  integer fb_expect_count[0:NPORT-1];
  integer fallbacks_early[0:NPORT-1];
  integer fallbacks_stopped[0:NPORT-1];
  reg compare_prefix;

  // used maps, for the tests
  integer used_maps[0:NPORT-1];
  integer fallback_maps[0:NPORT-1];
  integer compared_maps[0:NPORT-1];
  integer mismatched_maps[0:NPORT-1];
  integer used_frame_last[0:NPORT-1];
  reg used_fallback_last[0:NPORT-1];
  integer used_words[0:NPORT*NALLOC-1];
  integer eom_latency_worst[0:NPORT-1];
  integer eom_latency_last[0:NPORT-1];
  integer eom_latency_count[0:NPORT-1];
  integer edge_records[0:NPORT-1];
  integer map_words_last[0:NPORT*NALLOC-1];
  reg eom_offered[0:NPORT-1];
  reg [255:0] used_vector[0:NPORT-1];
  integer used_cycle_id[0:NPORT-1];
  integer job_cycle_id[0:NPORT-1];

  // rounds seen per port since reset, for the tests of the rounds
  integer rounds_jobs[0:NPORT-1];
  integer rounds_started[0:NPORT-1];
  integer rounds_late[0:NPORT-1];
  integer rounds_rises[0:NPORT-1];
  integer rounds_falls[0:NPORT-1];
  integer rounds_period[0:NPORT-1];
  integer rounds_first_period[0:NPORT-1];
  reg rounds_first_start[0:NPORT-1];
  integer window_job_frame[0:NPORT-1];

  // share window of a port, counted in job frames
  reg sw_armed[0:NPORT-1];
  integer sw_open_from[0:NPORT-1];
  integer sw_length[0:NPORT-1];
  integer sw_first[0:NPORT-1];
  integer sw_jobs[0:NPORT-1];
  integer sw_maps[0:NPORT-1];
  integer sw_fallbacks[0:NPORT-1];
  integer sw_rounds[0:NPORT-1];
  integer sw_unended[0:NPORT-1];
  integer sw_period_low[0:NPORT-1];
  integer sw_period_high[0:NPORT-1];
  integer sw_faults[0:NPORT-1];
  longint sw_class_words[0:NPORT-1];
  longint sw_unused[0:NPORT-1];
  longint sw_model_words[0:NPORT*NALLOC-1];
  longint sw_block_words[0:NPORT*NALLOC-1];
  longint sw_poll_words[0:NPORT*NALLOC-1];

  // Open the share window at the first DBA-cycle boundary after the warm-up, whatever the phase
  // and period of the rounds. The window then need not hold whole rounds.
  reg sw_any_phase = 1'b0;

  // demand of every allocation in the job of the map used last, -1 for a fallback map
  integer used_demand[0:NPORT*NALLOC-1];

  integer port_index;
  integer alloc_index;
  integer nport_count = NPORT;
  integer debug_port = -1;
  integer debug_alloc = -1;
  reg job_due[0:NPORT-1];
  reg use_due[0:NPORT-1];
  reg use_fallback[0:NPORT-1];
  integer use_frame[0:NPORT-1];
  integer use_window_start[0:NPORT-1];
  integer use_window_end[0:NPORT-1];
  integer flip_bank[0:NPORT-1];
  reg flip_resolved[0:NPORT-1];

  // monitoring, timeline and event queue
`include "lr_model_tln.svh"
`include "lr_model_evq.svh"
`include "lr_model_mon.svh"
`include "lr_model_tme.svh"

  initial begin
    checks = 0;
    errors = 0;
    printed = 0;
    cycle = 0;
    unit_edge_rule = 1'b1;
    quiet = 1'b0;
    compare_prefix = 1'b0;
    void'($value$plusargs("debug_port=%d", debug_port));
    void'($value$plusargs("debug_alloc=%d", debug_alloc));
    ma_rounds = 1;
    model_reset;
  end

  // count a check and print the first failures
  task automatic model_check(input bit condition, input string message);
    begin
      checks = checks + 1;
      if (!condition) begin
        errors = errors + 1;
        if (printed < 40) $display("ERROR cycle %0d: model: %s", cycle, message);
        printed = printed + 1;
      end
    end
  endtask

  // return every state to its value after reset and initialization
  task automatic model_reset;
    integer p;
    integer i;
    integer k;
    begin
      tln_reset;
      mon_reset;
      evq_reset;
      tme_reset;
      scratch = 32'd0;
      mq_reset;
      for (p = 0; p < nport_count; p = p + 1) begin
        for (k = 0; k < NREG; k = k + 1) begin
          reg_shadow[p*NREG+k] = (k == 1) ? 32'd1 : 32'd0;
          reg_active[p*NREG+k] = (k == 1) ? 32'd1 : 32'd0;
        end
        for (k = 0; k < 8; k = k + 1) begin
          cluster_shadow[p*8+k] = 0;
          cluster_active[p*8+k] = 0;
        end
        room_shadow_grants[p] = NGRANT;
        room_shadow_bursts[p] = NBURST;
        qw_start[p] = 0;
        qw_length[p] = 0;
        active_bank[p] = 0;
        onu_now[p] = 256'd0;
        log_count[p] = 1;
        log_vec[p*LOGN] = 256'd0;
        log_cycle[p*LOGN] = cycle;
        wait_flip[p] = 1'b0;
        commit_cycle[p] = 0;
        exp_result[p] = 0;
        flip_query[p] = 1'b0;
        fb_active_len[p] = 0;
        fb_standby_len[p] = 0;
        frame_num[p] = 0;
        dba_index[p] = 0;
        dba_tag[p] = 0;
        dba_count[p] = 0;
        last_fs_cycle[p] = -100000;
        last_co_cycle[p] = -100000;
        rt_v[p] = 0;
        rt_v_valid[p] = 1'b0;
        for (k = 0; k < 2 * NPS; k = k + 1) st_port[p*2*NPS+k] = 0;
        for (k = 0; k < 2; k = k + 1) st_rounds_port[p*2+k] = {MR_PORT_W{1'b0}};
        for (k = 0; k < 128; k = k + 1) begin
          st_cg_v[p*128+k] = 0;
          st_cg_e[p*128+k] = 0;
        end
        job_onu[p] = 256'd0;
        sw_armed[p] = 1'b0;
        sw_first[p] = -1;
        rounds_jobs[p] = 0;
        rounds_started[p] = 0;
        rounds_late[p] = 0;
        rounds_rises[p] = 0;
        rounds_falls[p] = 0;
        rounds_period[p] = 1;
        window_job_frame[p] = -1;
        job_win[p] = {LR_QW_MAX * LR_QWE_W{1'b0}};
        used_win_count[p] = 0;
        st_apply[p] = 1'b0;
        job_pending[p] = 1'b0;
        job_ready[p] = 1'b0;
        job_due[p] = 1'b0;
        use_due[p] = 1'b0;
        job_frame[p] = -1;
        in_emission[p] = 1'b0;
        map_complete[p] = 1'b0;
        await_fallback[p] = 1'b0;
        fb_applied[p] = 1'b0;
        fb_bad[p] = 1'b0;
        fb_expect_count[p] = 0;
        cap_count[p] = 0;
        eom_offered[p] = 1'b0;
        for (i = 0; i < NALLOC; i = i + 1) begin
          cfg_shadow[p*NALLOC+i] = {LR_CFG_W{1'b0}};
          cfg_active[p*NALLOC+i] = {LR_CFG_W{1'b0}};
          rt_occ[p*NALLOC+i] = 0;
          rt_stamp[p*NALLOC+i] = 0;
          rt_hold[p*NALLOC+i] = 0;
          for (k = 0; k < 4; k = k + 1) rt_hvalid[(p*NALLOC+i)*4+k] = 1'b0;
          for (k = 0; k < 2; k = k + 1) begin
            st_def[(k*NPORT+p)*NALLOC+i] = 0;
            st_acc[(k*NPORT+p)*NALLOC+i] = 0;
            st_acc_tag[(k*NPORT+p)*NALLOC+i] = 0;
            st_age[(k*NPORT+p)*NALLOC+i] = 0;
            st_owed[(k*NPORT+p)*NALLOC+i] = 1'b0;
            st_po[(k*NPORT+p)*NALLOC+i] = 0;
            st_rounds_entry[(k*NPORT+p)*NALLOC+i] = {MR_ENTRY_W{1'b0}};
          end
        end
      end
    end
  endtask

  // clear the statistics that tests read
  task automatic clear_statistics;
    integer p;
    integer i;
    begin
      for (p = 0; p < nport_count; p = p + 1) begin
        used_maps[p] = 0;
        fallback_maps[p] = 0;
        fallbacks_early[p] = 0;
        fallbacks_stopped[p] = 0;
        compared_maps[p] = 0;
        mismatched_maps[p] = 0;
        eom_latency_worst[p] = 0;
        eom_latency_count[p] = 0;
        edge_records[p] = 0;
        commit_count[p] = 0;
        flips[p] = 0;
        for (i = 0; i < NALLOC; i = i + 1) used_words[p*NALLOC+i] = 0;
      end
      mon_clear_statistics;
      evq_clear_statistics;
    end
  endtask

  initial clear_statistics;

  // port configuration vector of a register set and cluster lengths
  function automatic [LR_PCFG_W-1:0] make_pcfg(input integer p, input bit active);
    reg [LR_PCFG_W-1:0] pcfg;
    integer k;
    integer base;
    begin
      base = p * NREG;
      pcfg = {LR_PCFG_W{1'b0}};
      if (active) begin
        pcfg[LR_PCFG_CAP_LSB+:16] = reg_active[base+0][15:0];
        pcfg[LR_PCFG_DBA_LSB+:4] = reg_active[base+1][3:0];
        for (k = 0; k < 4; k = k + 1)
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+:24] = reg_active[base+2+k][23:0];
        pcfg[LR_PCFG_AGING_LSB+:16] = reg_active[base+6][15:0];
        pcfg[LR_PCFG_HOLD_LSB+:8] = reg_active[base+7][7:0];
        for (k = 0; k < 8; k = k + 1) pcfg[LR_PCFG_CLUSTER_LSB+k*16+:16] = cluster_active[p*8+k];
      end else begin
        pcfg[LR_PCFG_CAP_LSB+:16] = reg_shadow[base+0][15:0];
        pcfg[LR_PCFG_DBA_LSB+:4] = reg_shadow[base+1][3:0];
        for (k = 0; k < 4; k = k + 1)
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+:24] = reg_shadow[base+2+k][23:0];
        pcfg[LR_PCFG_AGING_LSB+:16] = reg_shadow[base+6][15:0];
        pcfg[LR_PCFG_HOLD_LSB+:8] = reg_shadow[base+7][7:0];
        for (k = 0; k < 8; k = k + 1) pcfg[LR_PCFG_CLUSTER_LSB+k*16+:16] = cluster_shadow[p*8+k];
      end
      make_pcfg = pcfg;
    end
  endfunction

  // overhead of a profile in the active configuration
  function automatic integer active_overhead(input integer p, input integer prof);
    reg [31:0] value;
    begin
      value = reg_active[p*NREG+2+prof];
      active_overhead = value[7:0] + value[15:8] + value[23:16];
    end
  endfunction

  // ONU enable vector in force at a cycle
  function automatic [255:0] onu_at(input integer p, input integer when);
    integer k;
    reg [255:0] vector;
    begin
      vector = log_vec[p*LOGN];
      for (k = 0; k < log_count[p]; k = k + 1) if (log_cycle[p*LOGN+k] <= when) vector = log_vec[p*LOGN+k];
      onu_at = vector;
    end
  endfunction

  task automatic log_onu(input integer p);
    integer k;
    begin
      if (log_count[p] == LOGN) begin
        for (k = 1; k < LOGN; k = k + 1) begin
          log_vec[p*LOGN+k-1] = log_vec[p*LOGN+k];
          log_cycle[p*LOGN+k-1] = log_cycle[p*LOGN+k];
        end
        log_count[p] = LOGN - 1;
      end
      log_vec[p*LOGN+log_count[p]] = onu_now[p];
      log_cycle[p*LOGN+log_count[p]] = cycle;
      log_count[p] = log_count[p] + 1;
    end
  endtask

  // merge write data under the byte strobes
  function automatic [31:0] merge(input [31:0] old, input [31:0] data, input [3:0] strobe);
    integer k;
    begin
      merge = old;
      for (k = 0; k < 4; k = k + 1) if (strobe[k]) merge[k*8+:8] = data[k*8+:8];
    end
  endfunction

  // field mask of a shadowed register
  function automatic [31:0] reg_mask(input integer k);
    case (k)
      0: reg_mask = 32'h0000_FFFF;
      1: reg_mask = 32'h0000_000F;
      2, 3, 4, 5: reg_mask = 32'h00FF_FFFF;
      6: reg_mask = 32'h0000_FFFF;
      7, 8: reg_mask = 32'h0000_00FF;
      9: reg_mask = 32'h0000_FFFF;
      10: reg_mask = 32'h000F_FFFF;
      default: reg_mask = 32'h0000_00FF;
    endcase
  endfunction

  // an APB transfer completed at this edge
  task automatic apb_done(input bit write, input [17:0] address, input [31:0] data,
                          input [3:0] strobe, input [31:0] read_data, input bit error);
    integer p;
    integer offset;
    integer i;
    integer column;
    integer k;
    reg [31:0] value;
    reg [31:0] expected;
    reg known;
    reg expect_error;
    begin
      known = 1'b0;
      expect_error = 1'b0;
      expected = 32'd0;
      if (address >= 18'h30000) mon_apb(write, address, read_data, error, known, expected, expect_error);

      // global registers
      if (address < 18'h01000) begin
        case (address & 18'h3FFFC)
          18'h00000: begin
            known = 1'b1;
            expected = LR_ID_VALUE;
            expect_error = write;
          end
          18'h00004: begin
            known = 1'b1;
            expected = LR_VERSION_VALUE;
            expect_error = write;
          end
          18'h00008: begin
            known = 1'b1;
            expected = NPORT | (NALLOC << 4) | (NONU << 16);
            expect_error = write;
          end
          18'h00010: begin
            known = 1'b1;
            expected = scratch;
            if (write && !error) scratch = merge(scratch, data, strobe);
          end
          default: ;
        endcase
      end

      // port registers
      if (address >= 18'h01000 && address < 18'h01000 + NPORT * 256) begin
        p = (address - 18'h01000) / 256;
        offset = address & 18'h000FC;
        if (offset < 8'h30) begin
          k = offset / 4;
          known = 1'b1;
          expected = reg_shadow[p*NREG+k];
          if (write && !error) reg_shadow[p*NREG+k] = merge(reg_shadow[p*NREG+k], data, strobe) & reg_mask(k);
        end else if (offset == 8'h40) begin
          if (write && !error && strobe[0] && data[0]) commit_start(p);
          if (!write) begin
            known = 1'b1;
            expected = 0;
          end
        end else if (offset == 8'h4C && !write && cycle - last_fs_cycle[p] > 4) begin
          known = 1'b1;
          expected = (frame_num[p] % 65536) | (dba_tag[p] << 16) | (dba_index[p] << 20);
        end else if (offset == 8'h50 && !write && cycle - last_fs_cycle[p] > 4) begin
          known = 1'b1;
          expected = active_bank[p];
        end else if (offset >= 8'h54 && offset <= 8'h60 && !write && cycle - last_fs_cycle[p] > 4) begin
          known = 1'b1;
          k = (offset - 8'h54) / 4;
          expected = cluster_active[p*8+2*k] | (cluster_active[p*8+2*k+1] << 16);
        end else if (offset == 8'h68) begin
          known = 1'b1;
          expected = qw_start[p];
          if (write && !error) qw_start[p] = merge(qw_start[p], data, strobe) & 32'hFFFF;
        end else if (offset == 8'h6C) begin
          known = 1'b1;
          expected = qw_length[p];
          if (write && !error) qw_length[p] = merge(qw_length[p], data, strobe) & 32'hFFFF;
        end else if (offset == 8'h70 || offset == 8'h74) begin
          known = !write;
          expected = 0;
          value = merge(32'd0, data, strobe);
          if (write && offset == 8'h70) expect_error = mq_push_window(p, qw_start[p], qw_length[p], value[9:0], cycle);
          if (write && offset == 8'h74) expect_error = mq_push_ploam(p, value[9:0], cycle);
          if (!quiet && write)
            $display("model: port %0d %s push for allocation %0d at cycle %0d%s", p, (offset == 8'h70) ? "window" : "PLOAM",
                     value[9:0], cycle, expect_error ? ", refused" : "");
        end else if (offset == 8'h78) begin
          expect_error = write;
          known = !write && last_co_cycle[p] > last_fs_cycle[p] && cycle - last_co_cycle[p] > 4;
          expected = mq_status(p);
        end else if (offset == 8'h7C) begin
          expect_error = 1'b1;
        end else if (offset >= 8'h80 && offset <= 8'h88) begin
          evq_apb(p, offset, write, data, strobe, read_data, error, known, expected, expect_error);
        end else if (offset == 8'h8C) begin
          expect_error = 1'b1;
        end else if (offset >= 8'hA0 && offset <= 8'hBC) begin
          k = (offset - 8'hA0) / 4;
          known = 1'b1;
          expected = (k * 32 < NONU) ? onu_now[p][k*32+:32] : 32'd0;
          if (write && !error && k * 32 < NONU) begin
            value = merge(onu_now[p][k*32+:32], data, strobe);
            for (i = 0; i < 32; i = i + 1) if (k * 32 + i >= NONU) value[i] = 1'b0;
            if (value != onu_now[p][k*32+:32]) begin
              onu_now[p][k*32+:32] = value;
              log_onu(p);
            end
          end
        end
      end

      // table windows
      if (address >= 18'h10000 && address < 18'h30000) begin
        p = (address & 18'h0FFFF) / 16384;
        i = ((address & 18'h03FFF) / 16);
        column = (address & 18'h0000C) / 4;
        if (p < NPORT && i < NALLOC) begin
          if (column == 3) begin
            expect_error = write;
            known = !write;
            expected = 0;
          end else if (address < 18'h20000) begin
            known = 1'b1;
            expected = cfg_shadow[p*NALLOC+i][column*32+:32];
            if (write && !error) cfg_shadow[p*NALLOC+i][column*32+:32] = data;
          end else begin
            expect_error = write;
            known = !write && (cycle - last_fs_cycle[p] > 2000);
            expected = cfg_active[p*NALLOC+i][column*32+:32];
          end
        end else begin
          expect_error = 1'b1;
        end
      end

      // compare what the model knows
      if (expect_error) model_check(error, $sformatf("APB %s at %h completed without PSLVERR",
                                                     write ? "write" : "read", address));
      else if (known && !write && !error)
        model_check(read_data == expected, $sformatf("APB read at %h returned %h, model %h",
                                                     address, read_data, expected));
    end
  endtask

  // commit request accepted on a port
  task automatic commit_start(input integer p);
    integer i;
    integer k;
    begin
      commit_count[p] = commit_count[p] + 1;
      for (i = 0; i < NALLOC; i = i + 1) mc_cfg[i] = cfg_shadow[p*NALLOC+i];
      mc_pcfg = make_pcfg(p, 1'b0);
      mc_check;
      exp_rule[p] = mc_rule;
      exp_index[p] = mc_index;
      exp_total[p] = mc_total;
      exp_result[p] = (mc_rule == 0) ? 1 : 2;

      // the scan result comes about a thousand cycles later, possibly in the next frame
      if (mc_rule != 0) evq_offer(p, LR_EV_COMMIT_REJECT, frame_num[p], mc_index, mc_rule, 1);
      if (mc_rule == 0) begin
        for (k = 0; k < 8; k = k + 1) cluster_shadow[p*8+k] = mc_cluster[k];
        room_shadow_grants[p] = mc_room_grants;
        room_shadow_bursts[p] = mc_room_bursts;

        // build the fallback map of the new configuration
        for (i = 0; i < NALLOC; i = i + 1) ma_cfg[i] = cfg_shadow[p*NALLOC+i];
        ma_fallback_job;
        for (i = 0; i < ma_gr_count; i = i + 1) mp_rec[i] = ma_gr[i];
        mp_rec_count = ma_gr_count;
        mp_pcfg = make_pcfg(p, 1'b0);
        mp_plan;
        model_check(mp_len <= NGRANT, $sformatf("port %0d: model fallback map has %0d descriptors", p, mp_len));
        fb_standby_len[p] = (mp_len > MAPD) ? MAPD : mp_len;
        for (i = 0; i < fb_standby_len[p]; i = i + 1) fb_standby[p*MAPD+i] = mp_entry[i];
        wait_flip[p] = 1'b1;
        commit_cycle[p] = cycle;
      end
      if (!quiet)
        $display("model: port %0d commit at cycle %0d, rule %0d index %0d total %0d", p, cycle,
                 mc_rule, mc_index, mc_total);
    end
  endtask

  // put the committed configuration in force
  task automatic do_flip(input integer p);
    integer i;
    integer k;
    begin
      for (i = 0; i < NALLOC; i = i + 1) cfg_active[p*NALLOC+i] = cfg_shadow[p*NALLOC+i];
      for (k = 0; k < NREG; k = k + 1) reg_active[p*NREG+k] = reg_shadow[p*NREG+k];
      for (k = 0; k < 8; k = k + 1) cluster_active[p*8+k] = cluster_shadow[p*8+k];
      mq_room_grants[p] = room_shadow_grants[p];
      mq_room_bursts[p] = room_shadow_bursts[p];
      for (i = 0; i < fb_standby_len[p]; i = i + 1) fb_active[p*MAPD+i] = fb_standby[p*MAPD+i];
      fb_active_len[p] = fb_standby_len[p];
      active_bank[p] = 1 - active_bank[p];
      wait_flip[p] = 1'b0;
      evq_offer(p, LR_EV_COMMIT_DONE, frame_num[p], 0, active_bank[p], 0);
      mon_threshold[p] = reg_active[p*NREG+8][7:0];
      flips[p] = flips[p] + 1;
      last_flip_frame[p] = frame_num[p];
      if (!quiet) $display("model: port %0d flips at frame %0d", p, frame_num[p]);
    end
  endtask

  // answer to a flip query, from the active bank read after the frame start
  task automatic flip_answer(input integer p, input integer bank);
    begin
      if (flip_query[p]) begin
        flip_bank[p] = bank;
        flip_resolved[p] = 1'b1;
      end
    end
  endtask

  // demand of one entry in pass 1
  function automatic integer snap_demand(input integer p, input integer i);
    integer age;
    integer aging;
    integer hold;
    begin
      aging = reg_active[p*NREG+6][15:0];
      hold = reg_active[p*NREG+7][7:0];
      age = frame_num[p] - snap_stamp[p*NALLOC+i];
      if (age > aging || age >= 32768 || snap_hold[p*NALLOC+i] > hold) snap_demand = 0;
      else snap_demand = snap_occ[p*NALLOC+i];
    end
  endfunction

  // engine port state of one port into the assignment model and back
  task automatic port_state_load(input integer p);
    integer k;
    integer base;
    begin
      for (k = 0; k < 128; k = k + 1) begin
        ma_cg_v[k] = st_cg_v[p*128+k];
        ma_cg_e[k] = st_cg_e[p*128+k];
      end
      for (k = 0; k < 2; k = k + 1) begin
        base = (p * 2 + k) * NPS;
        ma_r2[k] = st_port[base+0];
        ma_r3[k] = st_port[base+1];
        ma_r4[k] = st_port[base+2];
        ma_e[k] = st_port[base+3];
        ma_qn[k] = st_port[base+4];
        ma_qb[k] = st_port[base+5];
        ma_mn[k] = st_port[base+6];
        ma_mb[k] = st_port[base+7];
        ma_me[k] = st_port[base+8];
        ma_sn[k] = st_port[base+9];
        ma_dn[k] = st_port[base+10];
        ma_an[k] = st_port[base+11];
        ma_sb[k] = st_port[base+12];
        ma_db[k] = st_port[base+13];
        ma_ab[k] = st_port[base+14];
        mr_port_unpack(k, st_rounds_port[p*2+k]);
      end
    end
  endtask

  task automatic port_state_store(input integer p);
    integer k;
    integer base;
    begin
      for (k = 0; k < 128; k = k + 1) begin
        st_cg_v[p*128+k] = ma_cg_v[k];
        st_cg_e[p*128+k] = ma_cg_e[k];
      end
      for (k = 0; k < 2; k = k + 1) begin
        base = (p * 2 + k) * NPS;
        st_port[base+0] = ma_r2[k];
        st_port[base+1] = ma_r3[k];
        st_port[base+2] = ma_r4[k];
        st_port[base+3] = ma_e[k];
        st_port[base+4] = ma_qn[k];
        st_port[base+5] = ma_qb[k];
        st_port[base+6] = ma_mn[k];
        st_port[base+7] = ma_mb[k];
        st_port[base+8] = ma_me[k];
        st_port[base+9] = ma_sn[k];
        st_port[base+10] = ma_dn[k];
        st_port[base+11] = ma_an[k];
        st_port[base+12] = ma_sb[k];
        st_port[base+13] = ma_db[k];
        st_port[base+14] = ma_ab[k];
        st_rounds_port[p*2+k] = mr_port_pack(k);
      end
    end
  endtask

  task automatic rounds_record(input integer p);
    begin
      if (rounds_jobs[p] == 0) begin
        rounds_first_start[p] = mr_round_start;
        rounds_first_period[p] = 1 << mr_ej;
      end else if ((1 << mr_ej) > rounds_period[p]) begin
        rounds_rises[p] = rounds_rises[p] + 1;
      end else if ((1 << mr_ej) < rounds_period[p]) begin
        rounds_falls[p] = rounds_falls[p] + 1;
      end
      rounds_jobs[p] = rounds_jobs[p] + 1;
      rounds_period[p] = 1 << mr_ej;
      if (mr_round_start) rounds_started[p] = rounds_started[p] + 1;
      if (mr_round_start && !mr_ontime) rounds_late[p] = rounds_late[p] + 1;
      if (mq_win_count[p] > 0) window_job_frame[p] = frame_num[p];
    end
  endtask

  // Open the window at the first job from frame open_from that starts a round on time, on a
  // DBA-cycle boundary, with the period settled.
  task automatic share_window_arm(input integer p, input integer open_from, input integer length);
    integer i;
    begin
      sw_armed[p] = 1'b1;
      sw_open_from[p] = open_from;
      sw_length[p] = length;
      sw_first[p] = -1;
      sw_jobs[p] = 0;
      sw_maps[p] = 0;
      sw_fallbacks[p] = 0;
      sw_rounds[p] = 0;
      sw_unended[p] = 0;
      sw_period_low[p] = 64;
      sw_period_high[p] = 1;
      sw_faults[p] = 0;
      sw_class_words[p] = 0;
      sw_unused[p] = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        sw_model_words[p*NALLOC+i] = 0;
        sw_block_words[p*NALLOC+i] = 0;
        sw_poll_words[p*NALLOC+i] = 0;
      end
    end
  endtask

  // whether every map of the window has been used or discarded
  function automatic bit share_window_done(input integer p);
    share_window_done = sw_first[p] >= 0 && sw_maps[p] + sw_fallbacks[p] >= sw_length[p];
  endfunction

  // round figures of a job, the window opening included
  task automatic share_window_job(input integer p, input bit lap_before, input integer period_before);
    integer f;
    integer i;
    integer period;
    begin
      f = frame_num[p];
      period = 1 << mr_ej;
      if (sw_armed[p] && sw_first[p] < 0 && f >= sw_open_from[p] && dba_index[p] == 0 &&
          (sw_any_phase || (mr_round_start && mr_ontime && f % period == 0 && mr_ej == period_before &&
                            mr_xf_new <= mr_ej))) begin
        sw_first[p] = f;
        if (!quiet) $display("model: port %0d share window of %0d frames opens at frame %0d, period %0d", p,
                             sw_length[p], f, period);
      end
      if (sw_first[p] >= 0 && f < sw_first[p] + sw_length[p]) begin
        sw_jobs[p] = sw_jobs[p] + 1;
        if (period < sw_period_low[p]) sw_period_low[p] = period;
        if (period > sw_period_high[p]) sw_period_high[p] = period;
        sw_class_words[p] = sw_class_words[p] + ((mr_class_words > 0) ? mr_class_words : 0);
        sw_unused[p] = sw_unused[p] + ((ma_cl > 0) ? ma_cl : 0);
        sw_faults[p] = sw_faults[p] + mr_faults;
        if (mr_round_start) sw_rounds[p] = sw_rounds[p] + 1;
        if (mr_round_start && f > sw_first[p] && lap_before) begin
          sw_unended[p] = sw_unended[p] + 1;
          if (!quiet) $display("model: port %0d frame %0d: the lap of the round before did not end", p, f);
        end
        if (f == sw_first[p] + sw_length[p] - 1 && mr_ld[1] < NONU &&
            (!sw_any_phase || ((f - mr_rf[1]) & 65535) == period - 1)) begin
          sw_unended[p] = sw_unended[p] + 1;
          if (!quiet) $display("model: port %0d frame %0d: the last lap of the window did not end", p, f);
        end
        for (i = 0; i < NALLOC; i = i + 1) sw_poll_words[p*NALLOC+i] = sw_poll_words[p*NALLOC+i] + ma_pg[i];
      end
    end
  endtask

  // words of a used map of the window, predicted and sent, quiet-window grants left out
  task automatic share_window_map(input integer p, input integer frame, input bit fallback, input integer count);
    integer k;
    integer w;
    integer alloc;
    reg window_grant;
    reg [LR_GD_W-1:0] descriptor;
    begin
      if (sw_first[p] >= 0 && frame > sw_first[p] && frame <= sw_first[p] + sw_length[p]) begin
        if (fallback) begin
          sw_fallbacks[p] = sw_fallbacks[p] + 1;
        end else begin
          sw_maps[p] = sw_maps[p] + 1;
          for (k = 0; k < count; k = k + 1) begin
            alloc = mp_entry[k][LR_ME_ALLOC_LSB+:LR_ALLOC_W];
            if (!mp_entry[k][LR_ME_WINDOW])
              sw_model_words[p*NALLOC+alloc] = sw_model_words[p*NALLOC+alloc] + mp_entry[k][LR_ME_SIZE_LSB+:LR_WORD_W];
          end
          for (k = 0; k < cap_count[p] && k < MAPD; k = k + 1) begin
            descriptor = cap_desc[p*MAPD+k];
            alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
            window_grant = 1'b0;
            for (w = 0; w < used_win_count[p]; w = w + 1)
              if (descriptor[LR_GD_PLOAM] && descriptor[LR_GD_START_LSB+:LR_WORD_W] == used_win_start[p*LR_QW_MAX+w])
                window_grant = 1'b1;
            if (!window_grant && alloc < NALLOC)
              sw_block_words[p*NALLOC+alloc] = sw_block_words[p*NALLOC+alloc] + descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
          end
        end
      end
    end
  endtask

  // run the map job of the latest frame start
  task automatic run_job(input integer p);
    integer i;
    integer k;
    reg lap_before;
    integer period_before;
    begin
      for (i = 0; i < NALLOC; i = i + 1) begin
        ma_cfg[i] = cfg_active[p*NALLOC+i];
        ma_demand[i] = cfg_active[p*NALLOC+i][LR_CFG_TM] ? tme_demand(p, i) : snap_demand(p, i);
        job_demand[p*NALLOC+i] = ma_demand[i];
        for (k = 0; k < 2; k = k + 1) begin
          ma_def[k*NALLOC+i] = st_def[(k*NPORT+p)*NALLOC+i];
          ma_acc[k*NALLOC+i] = st_acc[(k*NPORT+p)*NALLOC+i];
          ma_acc_tag[k*NALLOC+i] = st_acc_tag[(k*NPORT+p)*NALLOC+i];
          ma_age[k*NALLOC+i] = st_age[(k*NPORT+p)*NALLOC+i];
          ma_owed[k*NALLOC+i] = st_owed[(k*NPORT+p)*NALLOC+i];
          ma_po[k*NALLOC+i] = st_po[(k*NPORT+p)*NALLOC+i];
          mr_entry_unpack(k, i, st_rounds_entry[(k*NPORT+p)*NALLOC+i]);
        end
      end
      port_state_load(p);
      ma_pcfg = make_pcfg(p, 1'b1);
      ma_frame = frame_num[p] % 65536;
      ma_tag = dba_tag[p];
      ma_apply = st_apply[p];
      ma_bank = active_bank[p];
      lap_before = mr_ld[st_apply[p] ? 1 : 0] < NONU;
      period_before = mr_e[st_apply[p] ? 1 : 0];

      // windows wait for the first job of a round
      mq_windows_open = mr_job_starts_round();
      mq_job(p, ma_pcfg, frame_num[p]);
      mq_windows_open = 1'b1;
      for (i = 0; i < NONU; i = i + 1) ma_onu_en[i] = job_onu[p][i];
      ma_nw = mq_win_count[p];
      for (i = 0; i < NALLOC; i = i + 1) ma_pf[i] = mq_ploam[p*NALLOC+i];
      ma_debug_index = (p == debug_port) ? debug_alloc : -1;
      ma_map_job;
      share_window_job(p, lap_before, period_before);
      rounds_record(p);
      for (i = 0; i < ma_gr_count; i = i + 1) mq_record(p, ma_gr[i]);
      mq_ploam_drops(p);

      // keep the state written by pass 4
      for (i = 0; i < NALLOC; i = i + 1) begin
        for (k = 0; k < 2; k = k + 1) begin
          st_def[(k*NPORT+p)*NALLOC+i] = ma_def[k*NALLOC+i];
          st_acc[(k*NPORT+p)*NALLOC+i] = ma_acc[k*NALLOC+i];
          st_acc_tag[(k*NPORT+p)*NALLOC+i] = ma_acc_tag[k*NALLOC+i];
          st_age[(k*NPORT+p)*NALLOC+i] = ma_age[k*NALLOC+i];
          st_owed[(k*NPORT+p)*NALLOC+i] = ma_owed[k*NALLOC+i];
          st_po[(k*NPORT+p)*NALLOC+i] = ma_po[k*NALLOC+i];
          st_rounds_entry[(k*NPORT+p)*NALLOC+i] = mr_entry_pack(k, i);
        end
      end
      port_state_store(p);
      for (i = 0; i < ma_gr_count; i = i + 1) begin
        mp_rec[i] = ma_gr[i];
        job_rec[p*NALLOC+i] = ma_gr[i];
      end
      job_rec_count[p] = ma_gr_count;
      mp_rec_count = ma_gr_count;
      mp_pcfg = ma_pcfg;
      mp_win = mq_win[p];
      job_win[p] = mq_win[p];
      mp_plan;
      mp_win = {LR_QW_MAX * LR_QWE_W{1'b0}};
      model_check(mp_len <= NGRANT && mp_bursts <= NBURST,
                  $sformatf("port %0d frame %0d: model map has %0d descriptors in %0d bursts", p,
                            frame_num[p], mp_len, mp_bursts));
      job_len[p] = (mp_len > MAPD) ? MAPD : mp_len;
      for (i = 0; i < job_len[p]; i = i + 1) job_map[p*MAPD+i] = mp_entry[i];
      job_ready[p] = 1'b1;
      job_pending[p] = 1'b0;
      job_frame[p] = frame_num[p];
      job_tag[p] = dba_tag[p];
      job_cycle_id[p] = dba_count[p];
    end
  endtask

  // frame start of a port
  task automatic frame_started(input integer p);
    integer i;
    reg boundary;
    begin
      if (await_fallback[p] && !fb_applied[p]) fallback_early(p);
      frame_num[p] = frame_num[p] + 1;
      last_fs_cycle[p] = cycle;
      if (frame_num[p] == 1) begin
        dba_index[p] = 0;
        boundary = 1'b1;
      end else begin
        dba_index[p] = (dba_index[p] + 1 >= reg_active[p*NREG+1][3:0]) ? 0 : dba_index[p] + 1;
        boundary = (dba_index[p] == 0);
      end
      if (boundary) begin
        dba_tag[p] = (dba_tag[p] + 1) % 16;
        dba_count[p] = dba_count[p] + 1;
      end
      mon_frame_start(p);
      if (job_pending[p]) model_check(1'b0, $sformatf("port %0d: flip of frame %0d never resolved", p, frame_num[p] - 1));

      // snapshot what the job reads, the enables as they were before this edge
      job_onu[p] = onu_at(p, cycle - 1);
      mq_frame_start(p, cycle);
      for (i = 0; i < NALLOC; i = i + 1) begin
        snap_occ[p*NALLOC+i] = rt_occ[p*NALLOC+i];
        snap_stamp[p*NALLOC+i] = rt_stamp[p*NALLOC+i];
        snap_hold[p*NALLOC+i] = rt_hold[p*NALLOC+i];
      end

      // flip now, never, or as observed
      job_ready[p] = 1'b0;
      if (boundary && wait_flip[p] && cycle > commit_cycle[p]) begin
        flip_query[p] = 1'b1;
        flip_resolved[p] = 1'b0;
        flip_query_cycle[p] = cycle;
        job_pending[p] = 1'b1;
      end else begin
        job_due[p] = 1'b1;
      end
    end
  endtask

  // descriptors of a map after the ONU filter
  task automatic filter_map(input integer p, input bit fallback, input [255:0] vector,
                            output integer count);
    integer i;
    integer length;
    reg [LR_ME_W-1:0] entry;
    begin
      count = 0;
      length = fallback ? fb_active_len[p] : job_len[p];
      for (i = 0; i < length; i = i + 1) begin
        entry = fallback ? fb_active[p*MAPD+i] : job_map[p*MAPD+i];
        if (vector[entry[LR_ME_ONU_LSB+:LR_ONU_W]] || entry[LR_ME_WINDOW]) begin
          mp_entry[count] = entry;
          count = count + 1;
        end
      end
    end
  endtask

  function automatic [LR_GD_W-1:0] to_descriptor(input [LR_ME_W-1:0] entry, input bit last);
    reg [LR_GD_W-1:0] descriptor;
    begin
      descriptor = entry[LR_GD_W-2:0];
      descriptor[LR_GD_EOM] = last;
      to_descriptor = descriptor;
    end
  endfunction

  // descriptor k of a map of count kept entries, an empty map being one end-of-map descriptor
  function automatic [LR_GD_W-1:0] expected_descriptor(input integer k, input integer count);
    begin
      if (count == 0) expected_descriptor = 47'd1 << LR_GD_EOM;
      else expected_descriptor = to_descriptor(mp_entry[k], k == count - 1);
    end
  endfunction

  // compare the captured map with one filter vector, or only what was captured of it
  function automatic integer map_differs(input integer p, input integer count);
    integer k;
    integer sent;
    integer limit;
    begin
      map_differs = -1;
      sent = (count == 0) ? 1 : count;
      limit = (compare_prefix && cap_count[p] < sent) ? cap_count[p] : sent;
      for (k = 0; k < limit && k < MAPD; k = k + 1)
        if (map_differs < 0 && (k >= cap_count[p] || cap_desc[p*MAPD+k] != expected_descriptor(k, count)))
          map_differs = k;
      if (map_differs < 0 && (compare_prefix ? cap_count[p] > sent : cap_count[p] != sent)) map_differs = limit;
    end
  endfunction

  // a used map takes effect: compare it, then apply its grants
  // Any enable vector in force between the strobe and the first offer may have been latched.
  task automatic map_used(input integer p, input integer frame, input bit fallback,
                          input integer window_start, input integer window_end);
    integer count;
    integer first_bad;
    integer k;
    integer alloc;
    integer size;
    reg [LR_GD_W-1:0] expected;
    reg [LR_GD_W-1:0] got;
    begin
      used_vector[p] = onu_at(p, window_end);
      filter_map(p, fallback, used_vector[p], count);
      first_bad = map_differs(p, count);
      for (k = 0; k < log_count[p] && first_bad >= 0; k = k + 1) begin
        if (log_cycle[p*LOGN+k] <= window_end && (log_cycle[p*LOGN+k] >= window_start ||
            k + 1 == log_count[p] || log_cycle[p*LOGN+k+1] >= window_start)) begin
          filter_map(p, fallback, log_vec[p*LOGN+k], count);
          first_bad = map_differs(p, count);
          if (first_bad < 0) used_vector[p] = log_vec[p*LOGN+k];
        end
      end
      if (first_bad >= 0) begin
        used_vector[p] = onu_at(p, window_end);
        filter_map(p, fallback, used_vector[p], count);
      end
      used_cycle_id[p] = fallback ? -1 : job_cycle_id[p];
      for (alloc = 0; alloc < NALLOC; alloc = alloc + 1)
        used_demand[p*NALLOC+alloc] = fallback ? -1 : job_demand[p*NALLOC+alloc];
      set_used_windows(p, fallback);
      share_window_map(p, frame, fallback, count);
      used_job_vector[p] = job_onu[p];
      compared_maps[p] = compared_maps[p] + 1;
      if (first_bad >= 0) begin
        mismatched_maps[p] = mismatched_maps[p] + 1;
        expected = (first_bad < ((count == 0) ? 1 : count)) ? expected_descriptor(first_bad, count) : 47'd0;
        got = (first_bad < cap_count[p]) ? cap_desc[p*MAPD+first_bad] : 47'd0;
        model_check(1'b0, $sformatf(
                    "port %0d frame %0d %s map, descriptor %0d of %0d (got %0d): expected alloc %0d start %0d size %0d prof %0d rreq %0d eom %0d, got alloc %0d start %0d size %0d prof %0d rreq %0d eom %0d",
                    p, frame, fallback ? "fallback" : "regular", first_bad, count, cap_count[p],
                    expected[9:0], expected[25:10], expected[41:26], expected[43:42], expected[44], expected[46],
                    got[9:0], got[25:10], got[41:26], got[43:42], got[44], got[46]));
      end else begin
        model_check(1'b1, "map");
      end

      // what the rest of a fallback emission must send
      if (fallback) begin
        fb_expect_count[p] = (count == 0) ? 1 : count;
        for (k = 0; k < fb_expect_count[p] && k < MAPD; k = k + 1) fb_expect[p*MAPD+k] = expected_descriptor(k, count);
        fb_bad[p] = (first_bad >= 0);
      end

      // grants of the map as the model predicts it
      for (alloc = 0; alloc < NALLOC; alloc = alloc + 1) map_words_last[p*NALLOC+alloc] = 0;
      for (k = 0; k < count; k = k + 1) begin
        alloc = mp_entry[k][LR_ME_ALLOC_LSB+:LR_ALLOC_W];
        size = mp_entry[k][LR_ME_SIZE_LSB+:LR_WORD_W];
        grant_update(p, alloc, size, frame);
        used_words[p*NALLOC+alloc] = used_words[p*NALLOC+alloc] + size;
        map_words_last[p*NALLOC+alloc] = map_words_last[p*NALLOC+alloc] + size;
      end
      rt_v[p] = frame;
      rt_v_valid[p] = 1'b1;

      // timeline, expected bursts and granted words of the replay
      tln_map_used(p, frame, count);
      mon_map_used(p, frame, count);
      tme_map_used(p, count);

      used_maps[p] = used_maps[p] + 1;
      used_frame_last[p] = frame;
      used_fallback_last[p] = fallback;
    end
  endtask

  // report table updates
  task automatic grant_update(input integer p, input integer i, input integer size, input integer frame);
    integer slot;
    integer base;
    begin
      if (size > 0) begin
        base = p * NALLOC + i;
        rt_occ[base] = (rt_occ[base] > size) ? rt_occ[base] - size : 0;
        slot = base * 4 + frame % 4;
        if (rt_hvalid[slot] && rt_hframe[slot] == frame)
          rt_hwords[slot] = (rt_hwords[slot] + size > 65535) ? 65535 : rt_hwords[slot] + size;
        else begin
          rt_hvalid[slot] = 1'b1;
          rt_hframe[slot] = frame;
          rt_hwords[slot] = size;
        end
      end
    end
  endtask

  task automatic status_record(input integer p, input [LR_ST_W-1:0] record);
    integer i;
    integer base;
    integer tag;
    integer distance;
    integer subtract;
    integer k;
    integer occupancy;
    begin
      mon_record(p, record);
      if (record[LR_ST_KIND] == LR_ST_KIND_ALLOC)
        tme_used_words(p, record[LR_ST_ALLOC_LSB+:LR_ALLOC_W], record[LR_ST_USED_LSB+:LR_WORD_W]);
      if (record[LR_ST_KIND] == LR_ST_KIND_ALLOC && record[LR_ST_RPRES]) begin
        i = record[LR_ST_ALLOC_LSB+:LR_ALLOC_W];
        base = p * NALLOC + i;
        tag = record[LR_ST_FTAG_LSB+:LR_FTAG_W];
        distance = rt_v_valid[p] ? ((rt_v[p] % 16) - tag + 16) % 16 : 0;
        if (i < NALLOC) begin
          if (record[LR_ST_CORRUPT] || distance >= 4) begin
            if (rt_hold[base] < 255) rt_hold[base] = rt_hold[base] + 1;
          end else begin
            subtract = 0;
            for (k = 0; k < 4; k = k + 1)
            if (rt_hvalid[base*4+k] && rt_v[p] - rt_hframe[base*4+k] < distance &&
                rt_v[p] >= rt_hframe[base*4+k])
              subtract = subtract + rt_hwords[base*4+k];
            occupancy = record[LR_ST_OCC_LSB+:LR_OCC_W];
            rt_occ[base] = (occupancy > subtract) ? occupancy - subtract : 0;
            rt_stamp[base] = frame_num[p];
            rt_hold[base] = 0;
          end
        end
      end
    end
  endtask

  // take the fallback map in emission into effect before its end-of-map, comparing what was sent
  task automatic fallback_early(input integer p);
    begin
      compare_prefix = 1'b1;
      map_used(p, fallback_frame[p], 1'b1, fallback_co_cycle[p], in_emission[p] ? offer_cycle[p] : cycle);
      compare_prefix = 1'b0;
      fb_applied[p] = 1'b1;
      fallbacks_early[p] = fallbacks_early[p] + 1;
      if (!quiet)
        $display("model: port %0d fallback map of frame %0d in effect with %0d descriptors accepted", p,
                 fallback_frame[p], cap_count[p]);
    end
  endtask

  // compare the rest of a fallback map taken into effect early, at its end-of-map or where it is stopped
  task automatic fallback_rest(input integer p, input bit stopped);
    integer k;
    integer first_bad;
    begin
      first_bad = -1;
      for (k = 0; k < cap_count[p] && k < MAPD; k = k + 1)
        if (first_bad < 0 && (k >= fb_expect_count[p] || cap_desc[p*MAPD+k] != fb_expect[p*MAPD+k])) first_bad = k;
      if (first_bad < 0 && (stopped ? cap_count[p] > fb_expect_count[p] : cap_count[p] != fb_expect_count[p]))
        first_bad = cap_count[p];
      if (first_bad >= 0 && !fb_bad[p]) begin
        mismatched_maps[p] = mismatched_maps[p] + 1;
        fb_bad[p] = 1'b1;
      end
      model_check(first_bad < 0, $sformatf("port %0d frame %0d fallback map %s: descriptor %0d of %0d (got %0d) differs",
                                           p, fallback_frame[p], stopped ? "stopped" : "ended", first_bad,
                                           fb_expect_count[p], cap_count[p]));
    end
  endtask

  // cut-off of a port
  task automatic cut_off(input integer p, input bit complete);
    integer frame;
    begin
      frame = frame_num[p] + 1;
      last_co_cycle[p] = cycle;

      // a fallback emission still running is stopped, its map staying the map of its frame
      if (await_fallback[p]) begin
        if (!fb_applied[p]) fallback_early(p);
        else fallback_rest(p, 1'b1);
        fallbacks_stopped[p] = fallbacks_stopped[p] + 1;
        await_fallback[p] = 1'b0;
        if (!quiet) $display("model: port %0d fallback map of frame %0d stopped by the cut-off", p, fallback_frame[p]);
      end
      mq_cut_off(p, complete && job_ready[p] && job_frame[p] == frame_num[p], frame);
      if (complete) begin
        if (!job_ready[p] || job_frame[p] != frame_num[p]) begin
          model_check(1'b0, $sformatf("port %0d frame %0d: a map was used but the model has no job for it", p, frame));
        end else begin
          use_due[p] = 1'b1;
          use_fallback[p] = 1'b0;
          use_frame[p] = frame;
          use_window_start[p] = last_fs_cycle[p];
          use_window_end[p] = offer_cycle[p];
          st_apply[p] = 1'b1;
        end
      end else begin
        st_apply[p] = 1'b0;
        await_fallback[p] = 1'b1;
        fb_applied[p] = 1'b0;
        fallback_frame[p] = frame;
        fallback_co_cycle[p] = cycle;
        fallback_maps[p] = fallback_maps[p] + 1;
        evq_offer(p, LR_EV_FALLBACK, frame, 0, 0, 0);
      end
      job_ready[p] = 1'b0;
      map_complete[p] = 1'b0;
      in_emission[p] = 1'b0;
      eom_offered[p] = 1'b0;
    end
  endtask

  // sample the pins at every edge
  always @(posedge clk) begin : sample
    integer p;
    reg [LR_GD_W-1:0] descriptor;
    reg [LR_ST_W-1:0] record;
    reg eom_now;
    reg records_first;
    cycle = cycle + 1;
    if (!rst_n) begin
      model_reset;
    end else begin

      // APB transfers
      if (psel && penable && pready) apb_done(pwrite, paddr, pwdata, pstrb, prdata, pslverr);

      for (p = 0; p < nport_count; p = p + 1) begin

        // flips resolved by the testbench
        if (flip_resolved[p] && flip_query[p]) begin
          flip_query[p] = 1'b0;
          flip_resolved[p] = 1'b0;
          if (flip_bank[p] != active_bank[p]) do_flip(p);
          job_due[p] = 1'b1;
        end

        // status records, behind a strobe of this edge
        records_first = !(unit_edge_rule && (frame_start[p] || cutoff[p]));
        record = status_data[p*LR_ST_W+:LR_ST_W];
        if (records_first && status_valid[p] && status_ready[p]) status_record(p, record);

        // grant stream
        eom_now = 1'b0;
        if (grant_valid[p] && !in_emission[p]) begin
          in_emission[p] = 1'b1;
          offer_cycle[p] = cycle;
        end
        descriptor = grant_data[p*LR_GD_W+:LR_GD_W];
        if (grant_valid[p] && descriptor[LR_GD_EOM] && !eom_offered[p] && !await_fallback[p]) begin
          eom_offered[p] = 1'b1;
          eom_latency_last[p] = cycle - last_fs_cycle[p];
          if (eom_latency_last[p] > eom_latency_worst[p]) eom_latency_worst[p] = eom_latency_last[p];
          eom_latency_count[p] = eom_latency_count[p] + 1;
        end
        if (grant_valid[p] && grant_ready[p]) begin
          if (map_complete[p]) model_check(1'b0, $sformatf("port %0d: descriptor after a complete map", p));
          if (cap_count[p] < MAPD) cap_desc[p*MAPD+cap_count[p]] = descriptor;
          cap_count[p] = cap_count[p] + 1;
          if (descriptor[LR_GD_EOM]) begin
            in_emission[p] = 1'b0;
            if (await_fallback[p] && fb_applied[p]) begin
              fallback_rest(p, 1'b0);
              cap_count[p] = 0;
              await_fallback[p] = 1'b0;
            end else if (await_fallback[p]) begin
              use_due[p] = 1'b1;
              use_fallback[p] = 1'b1;
              use_frame[p] = fallback_frame[p];
              use_window_start[p] = fallback_co_cycle[p];
              use_window_end[p] = offer_cycle[p];
              await_fallback[p] = 1'b0;
            end else begin
              eom_now = 1'b1;
              map_complete[p] = 1'b1;
            end
          end
        end

        // cut-off, the used map, then the frame start and the job
        if (cutoff[p]) cut_off(p, map_complete[p] && !(unit_edge_rule && eom_now));
        if (use_due[p]) begin
          map_used(p, use_frame[p], use_fallback[p], use_window_start[p], use_window_end[p]);
          use_due[p] = 1'b0;
          cap_count[p] = 0;
        end
        if (cutoff[p]) cap_count[p] = 0;
        if (frame_start[p]) frame_started(p);
        if (!records_first && status_valid[p] && status_ready[p]) status_record(p, record);
        if ((frame_start[p] || cutoff[p]) && status_valid[p] && status_ready[p])
          edge_records[p] = edge_records[p] + 1;
        if (job_due[p]) begin
          run_job(p);
          job_due[p] = 1'b0;
        end
      end
    end
  end

endmodule
