// Reference model self-check
module lr_model_tb;

`include "lr_defs.vh"
`include "lr_tb_check.svh"

`ifdef LR_TB_SMALL
  localparam integer MDL_NALLOC = 64;
  localparam integer MDL_NONU = 16;
  localparam integer MDL_NGRANT = 64;
  localparam integer MDL_NBURST = 32;
`else
  localparam integer MDL_NALLOC = 1024;
  localparam integer MDL_NONU = 256;
  localparam integer MDL_NGRANT = 512;
  localparam integer MDL_NBURST = 256;
`endif
  localparam integer MAXD = 520;
  localparam integer MDL_NPORT = 1;

`include "lr_model_asg.svh"
`include "lr_model_bpl.svh"
`include "lr_model_adm.svh"
`include "lr_model_qwn.svh"

  // The window model offers its events only when a test asks for it, which this one never does.
  task automatic evq_offer(input integer p, input [3:0] code, input integer frame, input integer index,
                           input integer aux, input integer slack);
    tb_error($sformatf("event %0d offered without an event queue model", code));
  endtask

  reg clk;
  reg [31:0] rng;
  integer trials;
  integer frames;
  integer admitted;
  integer rejected;
  integer maps;
  integer cut_maps;
  integer busy_maps;
  integer discarded;
  integer window_maps;
  integer ploam_grants;
  integer ploam_drops;
  integer window_rejects;
  integer use_windows;
  integer use_ploam;
  integer spare_draws;
  integer expect_reserve;
  integer use_rounds;
  reg starts_round;

  // rounds: saturated allocations of the trial and the round being followed
  reg saturated[0:MDL_NALLOC-1];
  longint round_start_def[0:MDL_NALLOC-1];
  longint round_paid[0:MDL_NALLOC-1];
  longint round_credit[0:MDL_NALLOC-1];
  integer round_kind[0:MDL_NALLOC-1];
  reg round_lm[0:MDL_NALLOC-1];
  integer onu_paid[0:MDL_NONU-1];
  integer last_cut;
  longint round_quantum_na;
  longint round_quantum_be;
  longint round_class_words;
  longint round_shared;
  reg round_clean;
  integer rounds_seen;
  integer laps_ended;
  integer laps_checked;
  integer allocations_checked;
  integer short_frames;
  integer cut_frames;
  integer late_rounds;
  integer long_rounds;
  integer every_frame_entries;
  integer limited_entries;

  lr_dn_framer_bfm #(
      .PORT(0),
      .NALLOC(MDL_NALLOC),
      .NONU(MDL_NONU),
      .NGRANT(MDL_NGRANT),
      .NBURST(MDL_NBURST)
  ) u_check (
      .clk(clk),
      .rst_n(1'b0),
      .frame_start(1'b0),
      .cutoff(1'b0),
      .grant_valid(1'b0),
      .grant_ready(),
      .grant_data(47'd0)
  );

  function automatic integer draw(input integer bound);
    begin
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 17);
      rng = rng ^ (rng << 5);
      draw = (bound <= 1) ? 0 : (rng % bound);
    end
  endfunction

  // random port configuration
  task automatic random_port;
    integer k;
    integer guard;
    integer preamble;
    integer delimiter;
    begin
      mc_pcfg = {LR_PCFG_W{1'b0}};
      mc_pcfg[LR_PCFG_CAP_LSB+:16] = 20000 + draw(18881);
      mc_pcfg[LR_PCFG_DBA_LSB+:4] = 1 + draw(8);
      for (k = 0; k < 4; k = k + 1) begin
        guard = draw(4) == 0 ? 0 : draw(16);
        preamble = draw(40);
        delimiter = draw(8);
        mc_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] = guard;
        mc_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] = preamble;
        mc_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8] = delimiter;
      end
      mc_pcfg[LR_PCFG_AGING_LSB+:16] = 16;
      mc_pcfg[LR_PCFG_HOLD_LSB+:8] = 2;
    end
  endtask

  // random allocation table
  task automatic random_table;
    integer i;
    integer onus;
    integer onu;
    integer class_code;
    integer fixed;
    integer assured;
    integer maximum;
    integer spread;
    integer density;
    reg [LR_CFG_W-1:0] entry;
    begin
      onus = 1 + draw(MDL_NONU);
      density = 20 + draw(81);
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        entry = {LR_CFG_W{1'b0}};
        if (draw(100) < density) begin
          onu = draw(onus);
          class_code = draw(4);
          spread = 0;
          fixed = 0;
          assured = 0;
          if (class_code == 0 || draw(8) == 0) fixed = draw(8) == 0 ? 8 + draw(200) : 1 + draw(40);
          if (class_code == 0 && draw(10) == 0) spread = 1 + draw(3);
          if (spread != 0 && fixed < (1 << spread)) fixed = 1 << spread;
          if (class_code == 1) assured = draw(120);
          maximum = fixed + assured + ((class_code >= 2) ? draw(3000) : draw(50));
          entry[LR_CFG_VALID] = 1'b1;
          entry[LR_CFG_CLASS_LSB+:LR_CLASS_W] = class_code;
          entry[LR_CFG_TM] = (draw(10) == 0);
          entry[LR_CFG_ONU_LSB+:LR_ONU_W] = onu;
          entry[LR_CFG_PROF_LSB+:LR_PROF_W] = onu % 4;
          entry[LR_CFG_SPREAD_LSB+:LR_SPREAD_W] = spread;
          entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = (draw(10) == 0) ? 0 : 1 + draw(255);
          entry[LR_CFG_POLL_LSB+:LR_POLL_W] = draw(3) == 0 ? draw(8) : 0;
          entry[LR_CFG_FIXED_LSB+:LR_WORD_W] = fixed;
          entry[LR_CFG_ASSURED_LSB+:LR_WORD_W] = assured;
          entry[LR_CFG_MAX_LSB+:LR_WORD_W] = maximum;
        end
        mc_cfg[i] = entry;
      end
    end
  endtask

  // Draw a table where most allocations share, about half of them saturated, with a few fixed,
  // assured, capped and idle ones, and no polls, so that a saturated allocation's lap words are
  // its credit alone.
  task automatic random_share_table;
    integer i;
    integer onus;
    integer class_code;
    integer fixed;
    integer assured;
    integer maximum;
    integer density;
    integer kind;
    reg [LR_CFG_W-1:0] entry;
    begin
      onus = 1 + draw(MDL_NONU);
      density = 40 + draw(61);
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        entry = {LR_CFG_W{1'b0}};
        saturated[i] = 1'b0;
        if (draw(100) < density) begin
          kind = draw(20);
          class_code = (kind == 0) ? 0 : (kind == 1) ? 1 : 2 + draw(2);
          fixed = (class_code == 0 || draw(10) == 0) ? 1 + draw(20) : 0;
          assured = (class_code == 1) ? draw(60) : 0;
          maximum = 65535;
          if (class_code >= 2 && draw(8) == 0) maximum = fixed + draw(200);
          if (class_code < 2) maximum = fixed + assured + draw(30);
          saturated[i] = class_code >= 2 && maximum == 65535 && draw(2) == 0;
          entry[LR_CFG_VALID] = 1'b1;
          entry[LR_CFG_CLASS_LSB+:LR_CLASS_W] = class_code;
          entry[LR_CFG_ONU_LSB+:LR_ONU_W] = draw(onus);
          entry[LR_CFG_PROF_LSB+:LR_PROF_W] = entry[LR_CFG_ONU_LSB+:2];
          entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = (class_code >= 2 && draw(16) == 0) ? 0 : 1 + draw(255);
          entry[LR_CFG_FIXED_LSB+:LR_WORD_W] = fixed;
          entry[LR_CFG_ASSURED_LSB+:LR_WORD_W] = assured;
          entry[LR_CFG_MAX_LSB+:LR_WORD_W] = maximum;
          if (entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] == 0) saturated[i] = 1'b0;
        end
        mc_cfg[i] = entry;
      end
    end
  endtask

  // Work two one-frame rounds by hand: one non-assured allocation of weight 1 on ONU 0 and two
  // best-effort ones of weights 3 and 1 on ONUs 1 and 2, all saturated, 14-word overheads and a
  // capacity of 1,000 words. The first round has no predecessor, so R = 1,000 - 14 - 3 x 14 = 944
  // and Q_NA = 944 x 256. The second is on time with R = RA = 1,000 - 14 - 14 = 972. Best effort
  // gets nothing, because the non-assured quantum takes the whole pool.
  task automatic check_rounds_by_hand;
    integer i;
    integer k;
    integer hand_r;
    reg [LR_CFG_W-1:0] entry;
    begin
      ma_reset_state;
      ma_pcfg = {LR_PCFG_W{1'b0}};
      ma_pcfg[LR_PCFG_CAP_LSB+:16] = 1000;
      ma_pcfg[LR_PCFG_DBA_LSB+:4] = 1;
      for (k = 0; k < 4; k = k + 1) begin
        ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] = 4;
        ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] = 8;
        ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8] = 2;
      end
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        entry = {LR_CFG_W{1'b0}};
        if (i < 3) begin
          entry[LR_CFG_VALID] = 1'b1;
          entry[LR_CFG_CLASS_LSB+:LR_CLASS_W] = (i == 0) ? 2 : 3;
          entry[LR_CFG_ONU_LSB+:LR_ONU_W] = i;
          entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = (i == 1) ? 3 : 1;
          entry[LR_CFG_MAX_LSB+:LR_WORD_W] = 65535;
        end
        ma_cfg[i] = entry;
        ma_demand[i] = (i < 3) ? 100000 : 0;
      end
      ma_nw = 0;
      ma_bank = 0;
      ma_frame = 1;
      ma_tag = 1;
      ma_map_job;
      // under the reserve split the two best-effort ONUs, which get no word, leave their overheads to R
      hand_r = (mr_reserve != 0) ? 972 : 944;
      tb_check(mr_round_start && !mr_ontime && mr_ej == 0 && mr_fl == 1 && mr_r == hand_r && mr_w_na == 1 && mr_w_be == 4,
               $sformatf("rounds by hand, job 1: start %0d on time %0d E %0d FL %0d R %0d W %0d %0d", mr_round_start,
                         mr_ontime, mr_ej, mr_fl, mr_r, mr_w_na, mr_w_be));
      tb_check(mr_qn[1] == hand_r * 256 && mr_qb[1] == 0 && mr_k == MR_K_ONE && mr_nt == MDL_NONU && mr_lap_end,
               $sformatf("rounds by hand, job 1: QN %0d QB %0d K %0d NT %0d", mr_qn[1], mr_qb[1], mr_k, mr_nt));
      tb_check(ma_reg[0] == hand_r && ma_reg[1] == 0 && ma_reg[2] == 0 && ma_def[MDL_NALLOC] == 0 && mr_ra[1] == 986,
               $sformatf("rounds by hand, job 1: grants %0d %0d %0d, deficit %0d, RA %0d", ma_reg[0], ma_reg[1],
                         ma_reg[2], ma_def[MDL_NALLOC], mr_ra[1]));
      ma_apply = 1'b1;
      ma_frame = 2;
      ma_tag = 2;
      ma_map_job;
      tb_check(mr_round_start && mr_ontime && mr_r == hand_r && mr_qn[1] == hand_r * 256 && mr_qb[1] == 0 &&
               ma_reg[0] == hand_r &&
               ma_reg[1] == 0 && mr_ra[1] == 986 && mr_ls[1] == 0 && mr_ld[1] == MDL_NONU,
               $sformatf("rounds by hand, job 2: on time %0d R %0d QN %0d QB %0d grant %0d RA %0d lap %0d+%0d",
                         mr_ontime, mr_r, mr_qn[1], mr_qb[1], ma_reg[0], mr_ra[1], mr_ls[1], mr_ld[1]));
      ma_apply = 1'b0;
    end
  endtask

  // port of the worked examples: the profiles of the share tests (overheads 14, 7, 32 and 4 words)
  task automatic example_port(input integer capacity, input integer ncycle);
    integer k;
    integer overhead[0:3];
    begin
      overhead[0] = 14;
      overhead[1] = 7;
      overhead[2] = 32;
      overhead[3] = 4;
      ma_pcfg = {LR_PCFG_W{1'b0}};
      ma_pcfg[LR_PCFG_CAP_LSB+:16] = capacity;
      ma_pcfg[LR_PCFG_DBA_LSB+:4] = ncycle;
      for (k = 0; k < 4; k = k + 1) ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] = overhead[k];
      for (k = 0; k < MDL_NALLOC; k = k + 1) begin
        ma_cfg[k] = {LR_CFG_W{1'b0}};
        ma_demand[k] = 0;
      end
      ma_nw = 0;
      ma_bank = 0;
    end
  endtask

  // one valid entry of the worked examples, on profile 1
  task automatic example_entry(input integer i, input integer class_code, input integer onu, input integer weight,
                               input integer assured, input integer maximum, input integer demand);
    begin
      ma_cfg[i] = {LR_CFG_W{1'b0}};
      ma_cfg[i][LR_CFG_VALID] = 1'b1;
      ma_cfg[i][LR_CFG_CLASS_LSB+:LR_CLASS_W] = class_code;
      ma_cfg[i][LR_CFG_ONU_LSB+:LR_ONU_W] = onu;
      ma_cfg[i][LR_CFG_PROF_LSB+:LR_PROF_W] = 1;
      ma_cfg[i][LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = weight;
      ma_cfg[i][LR_CFG_ASSURED_LSB+:LR_WORD_W] = assured;
      ma_cfg[i][LR_CFG_MAX_LSB+:LR_WORD_W] = maximum;
      ma_demand[i] = demand;
    end
  endtask

  // base port state of the worked examples, with every sharing entry of the given kind
  task automatic example_state(input integer e, input integer rf, input longint ra, input integer ld,
                               input longint qn, input longint qb, input integer kind);
    integer i;
    begin
      ma_reset_state;
      mr_e[0] = e;
      mr_xf[0] = e;
      mr_xh[0] = e;
      mr_rv[0] = 1'b1;
      mr_rb[0] = 0;
      mr_rf[0] = rf;
      mr_ra[0] = ra;
      mr_ls[0] = 0;
      mr_ld[0] = ld;
      mr_cut[0] = 1'b0;
      mr_qn[0] = qn;
      mr_qb[0] = qb;
      for (i = 0; i < MDL_NALLOC; i = i + 1) mr_kind[i] = mr_sharing(i) ? kind : MR_NONE;
      ma_apply = 1'b0;
    end
  endtask

  // Check the worked examples of the Sharing in rounds document value by value.
  task automatic check_rounds_examples;
    integer i;
    integer frame;
    integer shortfall;
    integer example_r;
    integer expect_def[0:4];
    begin

      // a round with a cut ONU, and the same round with a shortfall in its second frame
      for (shortfall = 0; shortfall < 2; shortfall = shortfall + 1) begin
        example_port(300, 1);
        example_entry(0, 3, 0, 1, 0, 38880, 65535);
        example_entry(1, 3, 0, 3, 0, 38880, 65535);
        example_entry(2, 3, 1, 2, 0, 38880, 65535);
        example_entry(3, 3, 2, 4, 0, 38880, 65535);
        example_entry(4, 3, 3, 6, 0, 38880, 65535);
        example_entry(5, 1, 4, 0, 93, 93, 0);
        example_state(1, 98, 500, MDL_NONU, 0, 8000, MR_LAP);
        ma_def[0] = 128;
        ma_def[2] = 64;
        ma_def[4] = 200;
        ma_frame = 100;
        ma_tag = 4;
        ma_map_job;
        // the reserve split keeps the 28 reserved words out of R and takes them off the best-effort share
        example_r = (mr_reserve != 0) ? 500 : 472;
        tb_check(mr_round_start && mr_ontime && mr_ej == 1 && mr_fl == 2 && mr_w_be == 16 && mr_ds == 0 &&
                 mr_r == example_r && mr_pool == 256 * example_r && mr_qb[1] == 7552 && mr_k == MR_K_ONE,
                 $sformatf("cut example, frame 100: start %0d on time %0d E %0d FL %0d W %0d DS %0d R %0d POOL %0d QB %0d K %0d",
                           mr_round_start, mr_ontime, mr_ej, mr_fl, mr_w_be, mr_ds, mr_r, mr_pool, mr_qb[1], mr_k));
        expect_def[0] = 0;
        expect_def[1] = 128;
        expect_def[2] = 4160;
        expect_def[3] = 0;
        expect_def[4] = 45512;
        for (i = 0; i < 5; i = i + 1)
          tb_check(ma_def[MDL_NALLOC+i] == expect_def[i] && mr_kind[MDL_NALLOC+i] == MR_LAP,
                   $sformatf("cut example, frame 100: allocation %0d keeps %0d, expected %0d", i, ma_def[MDL_NALLOC+i],
                             expect_def[i]));
        tb_check(ma_reg[0] == 30 && ma_reg[1] == 88 && ma_reg[2] == 43 && ma_reg[3] == 118 && ma_reg[4] == 0 &&
                 mr_wn[2] == 59 && mr_wn[4] == 177 && mr_cuto == 1 && mr_wc == 43 && mr_nt == MDL_NONU / 2 &&
                 mr_ld[1] == MDL_NONU / 2 && mr_cut[1] && mr_sw == 293 && mr_ra[1] == 293,
                 $sformatf("cut example, frame 100: grants %0d %0d %0d %0d %0d, cut ONU %0d WC %0d NT %0d SW %0d RA %0d",
                           ma_reg[0], ma_reg[1], ma_reg[2], ma_reg[3], ma_reg[4], mr_cuto, mr_wc, mr_nt, mr_sw, mr_ra[1]));
        tb_check(mr_full && mr_ndw == 3 && mr_nbw == 2 && mr_xf[1] == 0 && mr_xh[1] == 0,
                 $sformatf("cut example, frame 100: FULL %0d NDW %0d NBW %0d XF %0d XH %0d", mr_full, mr_ndw, mr_nbw,
                           mr_xf[1], mr_xh[1]));

        // the round's last frame
        ma_apply = 1'b1;
        ma_frame = 101;
        ma_tag = 5;
        if (shortfall != 0) ma_demand[5] = 93;
        ma_map_job;
        if (shortfall == 0) begin
          tb_check(!mr_round_start && mr_fl == 1 && mr_uw == 193 && mr_uo == 14 && mr_sup == 286 && mr_k == MR_K_ONE &&
                   ma_reg[2] == 16 && ma_reg[4] == 177 && mr_lap_end && ma_cl == 93 && ma_def[MDL_NALLOC+2] == 64 &&
                   ma_def[MDL_NALLOC+4] == 200 && mr_sw == 300 && mr_ra[1] == 593,
                   $sformatf("cut example, frame 101: UW %0d UO %0d SUP %0d K %0d grants %0d %0d, %0d words left, keeps %0d %0d, SW %0d RA %0d",
                             mr_uw, mr_uo, mr_sup, mr_k, ma_reg[2], ma_reg[4], ma_cl, ma_def[MDL_NALLOC+2],
                             ma_def[MDL_NALLOC+4], mr_sw, mr_ra[1]));

          // the next round falls to one frame
          ma_frame = 102;
          ma_tag = 6;
          ma_map_job;
          example_r = (mr_reserve != 0) ? 296 : 268;
          tb_check(mr_round_start && mr_ontime && mr_ej == 0 && mr_r == example_r && mr_ds == 0 &&
                   mr_pool == 256 * example_r && mr_qb[1] == 4288,
                   $sformatf("cut example, frame 102: E %0d R %0d DS %0d POOL %0d QB %0d", mr_ej, mr_r, mr_ds, mr_pool,
                             mr_qb[1]));
        end else begin
          tb_check(ma_reg[5] == 93 && mr_sup == 186 && mr_uw == 193 && mr_k == 63159 && ma_reg[2] == 15 &&
                   ma_reg[4] == 170 && mr_lap_end && ma_cl == 1 && ma_def[MDL_NALLOC+2] == 320 &&
                   ma_def[MDL_NALLOC+4] == 1992 && mr_sw == 200 && mr_ra[1] == 493,
                   $sformatf("shortfall example, frame 101: assured %0d SUP %0d K %0d grants %0d %0d, %0d left, keeps %0d %0d, SW %0d RA %0d",
                             ma_reg[5], mr_sup, mr_k, ma_reg[2], ma_reg[4], ma_cl, ma_def[MDL_NALLOC+2],
                             ma_def[MDL_NALLOC+4], mr_sw, mr_ra[1]));
        end
      end

      // a period that rises and falls: 700 allocations on 200 ONUs, then 500 of them on 140 ONUs idle
      if (MDL_NALLOC >= 700 && MDL_NONU >= 200) begin
        example_port(38000, 1);
        for (i = 0; i < 700; i = i + 1)
          example_entry(i, 3, (i < 200) ? i % 60 : 60 + (i - 200) % 140, 1, 0, 38880, 65535);
        ma_reset_state;
        for (frame = 1; frame <= 12; frame = frame + 1) begin
          if (frame == 7) for (i = 200; i < 700; i = i + 1) ma_demand[i] = 0;
          ma_frame = frame;
          ma_tag = frame % 16;
          ma_map_job;
          ma_apply = 1'b1;
          if (frame == 1)
            tb_check(mr_ndl == 700 && mr_nbl == 200 && mr_xf[1] == 1 && mr_xh[1] == 2,
                     $sformatf("period example, frame 1: NDL %0d NBL %0d XF %0d XH %0d", mr_ndl, mr_nbl, mr_xf[1],
                               mr_xh[1]));
          if (frame >= 2 && frame <= 8)
            tb_check(mr_ej == 1 && mr_round_start == (frame % 2 == 0),
                     $sformatf("period example, frame %0d: E %0d start %0d", frame, mr_ej, mr_round_start));
          if (frame >= 2 && frame <= 6)
            tb_check(mr_xf[1] == 1 && mr_xh[1] == 2, $sformatf("period example, frame %0d: XF %0d XH %0d", frame,
                                                               mr_xf[1], mr_xh[1]));
          if (frame == 8 || frame == 9)
            tb_check(mr_ndl == 200 && mr_nbl == 60 && mr_xf[1] == 0 && mr_xh[1] == 0,
                     $sformatf("period example, frame %0d: NDL %0d NBL %0d XF %0d XH %0d", frame, mr_ndl, mr_nbl,
                               mr_xf[1], mr_xh[1]));
          if (frame >= 10)
            tb_check(mr_ej == 0 && mr_round_start, $sformatf("period example, frame %0d: E %0d start %0d", frame, mr_ej,
                                                             mr_round_start));
        end
      end

      // Every-frame and large entries at P = 4 with a previous quantum of 297, at DBA cycles 1 and 3.
      // The lone non-assured entry is BIG only at cycle 1, because at cycle 3 its demand lies
      // within the cycle's room and below its credit, so it is predicted limited.
      for (i = 1; i <= 3; i = i + 2) begin
        example_port(38000, i);
        example_entry(0, 3, 0, 200, 0, 150, 65535);
        example_entry(1, 3, 1, 200, 0, 40, 65535);
        example_entry(2, 3, 2, 1, 0, 38880, 65535);
        example_entry(3, 2, 3, 1, 0, 38880, 65535);
        example_state(2, 96, 1000, MDL_NONU, 38000000, 297, MR_LAP);
        ma_frame = 100;
        ma_tag = 0;
        ma_map_job;
        tb_check(mr_round_start && mr_ontime && mr_ej == 2 && mr_kind[MDL_NALLOC] == ((i == 1) ? MR_BIG : MR_LAP) &&
                 mr_kind[MDL_NALLOC+1] == MR_CAP && mr_ct == 160 && (i != 1 || mr_kind[MDL_NALLOC+3] == MR_BIG),
                 $sformatf("large example, cycle %0d: E %0d kinds %0d %0d %0d, CT %0d", i, mr_ej, mr_kind[MDL_NALLOC],
                           mr_kind[MDL_NALLOC+1], mr_kind[MDL_NALLOC+3], mr_ct));
      end

      // the same non-assured entry at P = 1 with the quantum of one frame
      example_state(0, 99, 1000, MDL_NONU, 9500000, 297, MR_LAP);
      ma_frame = 100;
      ma_map_job;
      tb_check(mr_round_start && mr_ej == 0 && mr_kind[MDL_NALLOC+3] == MR_BIG,
               $sformatf("large example at P = 1: E %0d kind %0d", mr_ej, mr_kind[MDL_NALLOC+3]));

      // a class without weight in the last round divides a large new quantum, so pass 3 makes it BIG
      example_port(38000, 1);
      example_entry(0, 3, 0, 1, 0, 38880, 65535);
      example_state(2, 96, 40000, MDL_NONU, 0, 0, MR_LAP);
      ma_frame = 100;
      ma_map_job;
      tb_check(mr_round_start && mr_qb[1] == 10238208 && mr_kind[MDL_NALLOC] == MR_BIG && mr_credit[0] == 2559552 &&
               mr_every_grant[0] == 9998 && ma_def[MDL_NALLOC] == 64,
               $sformatf("large new quantum: QB %0d kind %0d credit %0d grant %0d keeps %0d", mr_qb[1],
                         mr_kind[MDL_NALLOC], mr_credit[0], mr_every_grant[0], ma_def[MDL_NALLOC]));

      // a BIG entry inside a round is credited a quarter of 200 x 297 and granted 58 words
      example_port(38000, 1);
      example_entry(0, 3, 0, 200, 0, 150, 65535);
      example_state(2, 100, 1000, 0, 0, 297, MR_BIG);
      ma_frame = 101;
      ma_map_job;
      tb_check(!mr_round_start && mr_credit[0] == 14850 && mr_every_grant[0] == 58 && ma_def[MDL_NALLOC] == 2,
               $sformatf("large example inside a round: credit %0d grant %0d keeps %0d", mr_credit[0], mr_every_grant[0],
                         ma_def[MDL_NALLOC]));
      ma_apply = 1'b0;
    end
  endtask

  // check the lap order against worked values and that it visits every ONU once
  task automatic check_lap_order;
    integer k;
    integer seen[0:MDL_NONU-1];
    begin
      if (MDL_NONU == 256)
        tb_check(mr_lp(1) == 128 && mr_lp(2) == 64 && mr_lp(3) == 192 && mr_lp(100) == 38 && mr_lp(255) == 255,
                 $sformatf("lap positions %0d %0d %0d %0d %0d", mr_lp(1), mr_lp(2), mr_lp(3), mr_lp(100), mr_lp(255)));
      if (MDL_NONU == 16)
        tb_check(mr_lp(1) == 8 && mr_lp(2) == 4 && mr_lp(3) == 12 && mr_lp(6) == 6 && mr_lp(11) == 13,
                 $sformatf("lap positions %0d %0d %0d %0d %0d", mr_lp(1), mr_lp(2), mr_lp(3), mr_lp(6), mr_lp(11)));
      for (k = 0; k < MDL_NONU; k = k + 1) seen[k] = 0;
      for (k = 0; k < MDL_NONU; k = k + 1) seen[mr_lp(k)] = seen[mr_lp(k)] + 1;
      for (k = 0; k < MDL_NONU; k = k + 1)
        tb_check(seen[k] == 1 && mr_lp(mr_lp(k)) == k, $sformatf("lap position %0d taken %0d times", k, seen[k]));
    end
  endtask

  // check the restoring divider against the division operator
  task automatic check_divider;
    integer k;
    longint numerator;
    longint divisor;
    longint quotient;
    longint expected;
    begin
      for (k = 0; k < 2000; k = k + 1) begin
        numerator = draw(1 << 30);
        numerator = numerator >> draw(20);
        divisor = 1 + draw((k % 3 == 0) ? 300 : 300000);
        mr_faults = 0;
        mr_divide(numerator, divisor, MR_Q_W, quotient);
        expected = numerator / divisor;
        tb_check(quotient == expected && mr_faults == 0, $sformatf("divider: %0d / %0d gives %0d, expected %0d",
                                                                   numerator, divisor, quotient, expected));
      end
    end
  endtask

  // Check one rounds job: the lap pays only the ONUs that the scan passed from the cursor, in ONU
  // order, and the cut ONU, the guard never cuts a taken ONU, and the sharing grants and their
  // overheads stay within the class words that passes 1 and 2 left.
  task automatic check_lap_scan(input integer frame);
    integer i;
    integer o;
    integer position;
    integer shared;
    integer passed_before;
    begin
      shared = 0;
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        shared = shared + mr_lap_grant[i] + mr_every_grant[i];
        o = ma_f_onu(i);
        position = (mr_lp(o) - mr_scan_from + MDL_NONU) % MDL_NONU;
        if (mr_lap_grant[i] > 0)
          tb_check(position < mr_nt || o == mr_cuto, $sformatf("frame %0d: allocation %0d of ONU %0d paid at %0d past the cursor %0d, %0d taken",
                                                               frame, i, o, position, mr_scan_from, mr_nt));
        if (mr_wn[i] > 0 && position < mr_nt)
          tb_check(mr_lap_grant[i] == (mr_lim[MDL_NALLOC+i] ? mr_wn[i] : ((mr_wn[i] * mr_k) >>> 16)),
                   $sformatf("frame %0d: allocation %0d of a taken ONU paid %0d of its want %0d at K %0d, limited %0d",
                             frame, i, mr_lap_grant[i], mr_wn[i], mr_k, mr_lim[MDL_NALLOC+i]));
      end
      tb_check(shared + mr_ov <= mr_class_words, $sformatf("frame %0d: %0d words and %0d overhead shared of %0d class words",
                                                   frame, shared, mr_ov, mr_class_words));
      tb_check(mr_faults == 0, $sformatf("frame %0d: %0d values passed their bound or width", frame, mr_faults));
      passed_before = mr_round_start ? 0 : mr_ld[0];
      tb_check(mr_ld[1] == passed_before + mr_nt && mr_ld[1] <= MDL_NONU &&
               (mr_ls[1] + mr_ld[1]) % MDL_NONU == (mr_scan_from + mr_nt) % MDL_NONU &&
               (mr_round_start || mr_ls[1] == mr_ls[0]),
               $sformatf("frame %0d: lap start %0d passed %0d after %0d taken from %0d", frame, mr_ls[1], mr_ld[1],
                         mr_nt, mr_scan_from));
      tb_check(mr_ej == mr_e[0] || (mr_round_start && mr_ontime && (mr_ej == mr_e[0] + 1 || mr_ej < mr_e[0])),
               $sformatf("frame %0d: exponent %0d after %0d, round start %0d on time %0d", frame, mr_ej, mr_e[0],
                         mr_round_start, mr_ontime));
      if (mr_round_start) tb_check(mr_ls[1] == (mr_ls[0] + mr_ld[0]) % MDL_NONU,
                              $sformatf("frame %0d: round starts its lap at %0d, cursor was %0d", frame, mr_ls[1],
                                        (mr_ls[0] + mr_ld[0]) % MDL_NONU));
    end
  endtask

  // Follow the rounds of a trial. A round is checked only when every map of it was used, because
  // a discarded map moves no state, and only when no frame of it was short of words. In a round
  // whose lap ends, every saturated allocation paid by the lap is paid the whole words of its
  // deficit plus weight x Q, and keeps the fraction.
  task automatic follow_round(input integer frame, input bit used);
    integer i;
    integer o;
    longint quantum;
    longint expected;
    longint share;
    begin
      if (mr_k != MR_K_ONE) short_frames = short_frames + 1;
      if (mr_cuto >= 0) cut_frames = cut_frames + 1;
      if (mr_round_start) begin
        rounds_seen = rounds_seen + 1;
        if (!mr_ontime) late_rounds = late_rounds + 1;
        if (mr_ej > 0) long_rounds = long_rounds + 1;
        round_clean = used;
        round_quantum_na = mr_qn[1];
        round_quantum_be = mr_qb[1];
        round_class_words = 0;
        round_shared = 0;
        for (i = 0; i < MDL_NALLOC; i = i + 1) begin
          round_start_def[i] = mr_d1[i] - mr_credit[i];
          round_credit[i] = mr_credit[i];
          round_kind[i] = mr_kind[MDL_NALLOC+i];
          round_lm[i] = mr_lm[i] || mr_lz[i];
          round_paid[i] = 0;
          if (round_kind[i] == MR_CAP || round_kind[i] == MR_BIG) every_frame_entries = every_frame_entries + 1;
          if (mr_lm[i]) limited_entries = limited_entries + 1;
          if (round_kind[i] == MR_LAP && !mr_lm[i] && !mr_lz[i]) begin
            quantum = (ma_f_class(i) == 2) ? round_quantum_na : round_quantum_be;
            tb_check(mr_credit[i] == ma_f_weight(i) * quantum,
                     $sformatf("frame %0d: allocation %0d credited %0d, weight %0d x Q %0d", frame, i, mr_credit[i],
                               ma_f_weight(i), quantum));
          end
        end
        for (o = 0; o < MDL_NONU; o = o + 1) onu_paid[o] = -1;
        last_cut = -1;
      end
      check_lap_scan(frame);
      if (!used || mr_k != MR_K_ONE) round_clean = 1'b0;
      if (used) begin
        round_class_words = round_class_words + mr_class_words;
        for (i = 0; i < MDL_NALLOC; i = i + 1) begin
          round_paid[i] = round_paid[i] + mr_lap_grant[i];
          round_shared = round_shared + mr_lap_grant[i] + mr_every_grant[i];
          o = ma_f_onu(i);
          if (mr_lap_grant[i] > 0) begin
            tb_check(onu_paid[o] < 0 || onu_paid[o] == frame || o == last_cut,
                     $sformatf("frame %0d: ONU %0d paid again in one round", frame, o));
            onu_paid[o] = frame;
          end
        end
        last_cut = mr_cuto;
        tb_check(round_shared <= round_class_words, $sformatf("frame %0d: round shared %0d of %0d class words", frame,
                                                              round_shared, round_class_words));
      end
      if (mr_lap_end) laps_ended = laps_ended + 1;
      if (mr_lap_end && used && round_clean && rounds_seen > 1) begin
        laps_checked = laps_checked + 1;
        for (i = 0; i < MDL_NALLOC; i = i + 1) begin
          if (saturated[i] && round_kind[i] == MR_LAP && !round_lm[i] && round_credit[i] > 0) begin
            expected = round_start_def[i] + round_credit[i];
            share = expected >>> 8;
            if (share > 0 && share <= ma_limit[i]) begin
              allocations_checked = allocations_checked + 1;
              tb_check(round_paid[i] == share && ma_def[MDL_NALLOC+i] == (expected & 255),
                       $sformatf("frame %0d: saturated allocation %0d paid %0d words and keeps %0d, expected %0d and %0d",
                                 frame, i, round_paid[i], ma_def[MDL_NALLOC+i], share, expected & 255));
            end
          end
        end
      end
    end
  endtask

  // check the service phase against worked values
  task automatic check_phase;
    integer i;
    integer k;
    integer seen[0:127];
    integer index[0:5];
    integer phase[0:5];
    begin
      index[0] = 37;   phase[0] = 37;
      index[1] = 128;  phase[1] = 4;
      index[2] = 256;  phase[2] = 2;
      index[3] = 512;  phase[3] = 1;
      index[4] = 709;  phase[4] = 0;
      index[5] = 1023; phase[5] = 56;
      for (k = 0; k < 6; k = k + 1)
        if (index[k] < MDL_NALLOC)
          tb_check(ma_phase(index[k]) == phase[k],
                   $sformatf("phase of index %0d is %0d, expected %0d", index[k], ma_phase(index[k]), phase[k]));

      // every block of 128 indices covers each home phase twice
      for (i = 0; i + 128 <= MDL_NALLOC; i = i + 128) begin
        for (k = 0; k < 64; k = k + 1) seen[k] = 0;
        for (k = i; k < i + 128; k = k + 1) seen[ma_phase(k)] = seen[ma_phase(k)] + 1;
        for (k = 0; k < 64; k = k + 1)
          tb_check(seen[k] == 2, $sformatf("phase %0d taken %0d times in the block at %0d", k, seen[k], i));
      end
    end
  endtask

  // Check that a dropped PLOAM request got no grant and that every taken request of an invalid or
  // disabled allocation was dropped.
  task automatic check_drops;
    integer k;
    integer alloc;
    begin
      for (k = 0; k < mq_p_count[0]; k = k + 1) begin
        if (mq_p_state[k] == MQ_TAKEN) begin
          alloc = mq_p_alloc[k];
          if (mq_p_dropped[k])
            tb_check(!ma_plw[alloc], $sformatf("PLOAM request of allocation %0d dropped but granted", alloc));
          if (!ma_f_valid(alloc) || ma_off[alloc])
            tb_check(mq_p_dropped[k] && mq_p_reason[k] == (ma_f_valid(alloc) ? 1 : 0),
                     $sformatf("PLOAM request of allocation %0d not dropped with its reason", alloc));
        end
      end
    end
  endtask

  // Plan the window examples of the Planning document: one 14-word profile and one spread-8
  // record of 80 anchored words, so every cluster takes 24 words.
  task automatic check_windows;
    integer example;
    integer k;
    integer eighth;
    integer cluster;
    integer found;
    integer rreq_start;
    integer start[0:6];
    integer length[0:6];
    integer second_start[0:6];
    integer second_length[0:6];
    integer moved_eighth[0:6];
    integer moved_to[0:6];
    reg [LR_GR_W-1:0] record;
    begin
      start[0] = 0;     length[0] = 100; second_length[0] = 0;  second_start[0] = 0;
      moved_eighth[0] = 0; moved_to[0] = 100;
      start[1] = 10;    length[1] = 20;  second_start[1] = 40;   second_length[1] = 100;
      moved_eighth[1] = 0; moved_to[1] = 140;
      start[2] = 10;    length[2] = 20;  second_start[2] = 60;   second_length[2] = 100;
      moved_eighth[2] = 0; moved_to[2] = 30;
      start[3] = 9700;  length[3] = 40;  second_length[3] = 0;  second_start[3] = 0;
      moved_eighth[3] = 2; moved_to[3] = 9676;
      start[4] = 4800;  length[4] = 30;  second_start[4] = 4870; second_length[4] = 100;
      moved_eighth[4] = 1; moved_to[4] = 4846;
      start[5] = 4800;  length[5] = 50;  second_start[5] = 4870; second_length[5] = 100;
      moved_eighth[5] = 1; moved_to[5] = 4970;
      start[6] = 38800; length[6] = 80;  second_length[6] = 0;  second_start[6] = 0;
      moved_eighth[6] = 7; moved_to[6] = 7 * LR_EIGHTH_WORDS;
      mp_pcfg = {LR_PCFG_W{1'b0}};
      mp_pcfg[LR_PCFG_PROF_LSB+LR_PROF_GUARD_LSB+:8] = 4;
      mp_pcfg[LR_PCFG_PROF_LSB+LR_PROF_PRE_LSB+:8] = 8;
      mp_pcfg[LR_PCFG_PROF_LSB+LR_PROF_DELIM_LSB+:8] = 2;
      record = {LR_GR_W{1'b0}};
      record[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = 5;
      record[LR_GR_ONU_LSB+:LR_ONU_W] = 1;
      record[LR_GR_ANCHOR_LSB+:LR_WORD_W] = 80;
      record[LR_GR_SPREAD_LSB+:LR_SPREAD_W] = LR_SPREAD_8;
      record[LR_GR_RREQ] = 1'b1;
      record[LR_GR_PLOAM] = 1'b1;
      mp_rec[0] = record;
      mp_rec_count = 1;
      for (example = 0; example < 7; example = example + 1) begin
        mp_win = {LR_QW_MAX * LR_QWE_W{1'b0}};
        mp_win[LR_QWE_VALID] = 1'b1;
        mp_win[LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = 9;
        mp_win[LR_QWE_START_LSB+:LR_WORD_W] = start[example];
        mp_win[LR_QWE_LEN_LSB+:LR_WORD_W] = length[example];
        if (second_length[example] > 0) begin
          mp_win[LR_QWE_W+LR_QWE_VALID] = 1'b1;
          mp_win[LR_QWE_W+LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = 9;
          mp_win[LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W] = second_start[example];
          mp_win[LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W] = second_length[example];
        end
        mp_plan;

        // the moved cluster, every other cluster at its eighth, one descriptor per window
        found = 0;
        rreq_start = -1;
        for (k = 0; k < mp_len; k = k + 1) begin
          if (mp_entry[k][LR_ME_WINDOW]) begin
            found = found + 1;
            tb_check(mp_entry[k][LR_ME_PLOAM] && !mp_entry[k][LR_ME_RREQ] &&
                     mp_entry[k][LR_ME_ALLOC_LSB+:LR_ALLOC_W] == 9 &&
                     mp_entry[k][LR_ME_ONU_LSB+:LR_ONU_W] == 0 &&
                     mp_entry[k][LR_ME_PROF_LSB+:LR_PROF_W] == 0,
                     $sformatf("window example %0d: window descriptor fields", example));
          end else begin
            cluster = mp_entry[k][LR_ME_START_LSB+:LR_WORD_W] - 14;
            eighth = k - found;
            if (eighth == moved_eighth[example])
              tb_check(cluster == moved_to[example], $sformatf("window example %0d: cluster at %0d, expected %0d",
                                                               example, cluster, moved_to[example]));
            else
              tb_check(cluster == eighth * LR_EIGHTH_WORDS,
                       $sformatf("window example %0d: cluster %0d at %0d moved", example, eighth, cluster));
            tb_check(mp_entry[k][LR_ME_PLOAM] == (eighth == 0),
                     $sformatf("window example %0d: PLOAM flag on the grant of eighth %0d", example, eighth));
            if (mp_entry[k][LR_ME_RREQ]) rreq_start = mp_entry[k][LR_ME_START_LSB+:LR_WORD_W];
          end
        end
        tb_check(found == 1 + (second_length[example] > 0), $sformatf("window example %0d: %0d window descriptors",
                                                                       example, found));
        tb_check(rreq_start == 7 * LR_EIGHTH_WORDS + 14, $sformatf("window example %0d: RREQ at word %0d",
                                                                   example, rreq_start));
      end
      mp_win = {LR_QW_MAX * LR_QWE_W{1'b0}};
    end
  endtask

  // load the checker context and check one plan
  task automatic check_plan(input bit fallback, input integer frame, input integer cycle_id);
    integer i;
    integer k;
    reg [LR_GD_W-1:0] descriptor;
    begin
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        u_check.ctx_valid[i] = ma_cfg[i][LR_CFG_VALID];
        u_check.ctx_onu[i] = ma_cfg[i][LR_CFG_ONU_LSB+:LR_ONU_W];
        u_check.ctx_prof[i] = ma_cfg[i][LR_CFG_PROF_LSB+:LR_PROF_W];
        u_check.ctx_fixed[i] = ma_cfg[i][LR_CFG_FIXED_LSB+:LR_WORD_W];
        u_check.ctx_max[i] = ma_cfg[i][LR_CFG_MAX_LSB+:LR_WORD_W];
      end
      for (k = 0; k < MDL_NONU; k = k + 1) u_check.ctx_onu_on[k] = 1'b1;
      for (k = 0; k < 4; k = k + 1) u_check.ctx_overhead[k] = ma_oh[k];
      u_check.ctx_capacity = ma_pcfg[LR_PCFG_CAP_LSB+:16];
      u_check.ctx_dba_len = ma_pcfg[LR_PCFG_DBA_LSB+:4];
      u_check.ctx_cycle_id = cycle_id;
      u_check.ctx_qw_count = 0;
      for (k = 0; k < LR_QW_MAX; k = k + 1)
      if (!fallback && mp_win[k*LR_QWE_W+LR_QWE_VALID]) begin
        u_check.ctx_qw_start[u_check.ctx_qw_count] = mp_win[k*LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W];
        u_check.ctx_qw_length[u_check.ctx_qw_count] = mp_win[k*LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W];
        u_check.ctx_qw_count = u_check.ctx_qw_count + 1;
      end
      u_check.used_frame[0] = frame;
      u_check.used_fallback[0] = fallback;
      if (mp_len == 0) begin
        u_check.used_desc[0] = 47'd1 << LR_GD_EOM;
        u_check.used_count[0] = 1;
      end else begin
        for (k = 0; k < mp_len && k < MAXD; k = k + 1) begin
          descriptor = mp_entry[k][LR_GD_W-2:0];
          descriptor[LR_GD_EOM] = (k == mp_len - 1);
          u_check.used_desc[k] = descriptor;
        end
        u_check.used_count[0] = mp_len;
      end
      k = u_check.check_errors;
      u_check.check_map(0);
      tb_check(u_check.check_errors == k, $sformatf("plan invariants, trial %0d frame %0d", trials, frame));
    end
  endtask

  initial begin
    integer seed;
    integer ntrials;
    integer i;
    integer e;
    integer frame;
    integer cycle_id;
    integer dba_index;
    integer dba_len;
    integer used;
    integer total_limit;
    integer k;
    integer space;
    integer start;
    integer length;
    clk = 1'b0;
    #1;
    seed = 1;
    ntrials = 40;
    frames = 12;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    if ($value$plusargs("trials=%d", ntrials)) $display("trials %0d", ntrials);
    rng = 32'h2545_F491 ^ seed;
    admitted = 0;
    rejected = 0;
    maps = 0;
    cut_maps = 0;
    busy_maps = 0;
    discarded = 0;
    window_maps = 0;
    ploam_grants = 0;
    ploam_drops = 0;
    window_rejects = 0;
    use_windows = 0;
    use_ploam = 0;
    if ($value$plusargs("windows=%d", use_windows)) $display("random quiet windows %0d", use_windows);
    if ($value$plusargs("ploam=%d", use_ploam)) $display("random PLOAM requests %0d", use_ploam);
    spare_draws = 0;
    if ($value$plusargs("spare_draws=%d", spare_draws)) $display("spare draws after each window request %0d", spare_draws);
    use_rounds = 0;
    if ($value$plusargs("rounds=%d", use_rounds)) $display("sharing in rounds %0d", use_rounds);
    ma_rounds = use_rounds;
    rounds_seen = 0;
    laps_ended = 0;
    laps_checked = 0;
    allocations_checked = 0;
    short_frames = 0;
    cut_frames = 0;
    late_rounds = 0;
    long_rounds = 0;
    every_frame_entries = 0;
    limited_entries = 0;
    if (use_rounds != 0) frames = 96;
    expect_reserve = 0;
    if ($value$plusargs("expect_reserve=%d", expect_reserve))
      $display("maps that use the window reserve outside CAPACITY expected %0d", expect_reserve);
    check_phase;
    check_windows;
    if (use_rounds != 0) begin
      check_divider;
      check_lap_order;
      check_rounds_by_hand;
      check_rounds_examples;
    end

    for (trials = 0; trials < ntrials; trials = trials + 1) begin

      // draw configurations until one is admitted
      random_port;
      if (use_rounds != 0) random_share_table;
      else random_table;
      mc_check;
      while (mc_rule != 0) begin
        rejected = rejected + 1;
        random_port;
        if (use_rounds != 0) random_share_table;
        else random_table;
        mc_check;
      end
      admitted = admitted + 1;
      for (i = 0; i < MDL_NALLOC; i = i + 1) ma_cfg[i] = mc_cfg[i];
      ma_pcfg = mc_pcfg;
      for (e = 0; e < 8; e = e + 1) ma_pcfg[LR_PCFG_CLUSTER_LSB+e*16+:16] = mc_cluster[e];
      ma_port_terms;

      // fallback map of the configuration
      ma_fallback_job;
      for (i = 0; i < ma_gr_count; i = i + 1) mp_rec[i] = ma_gr[i];
      mp_rec_count = ma_gr_count;
      mp_pcfg = ma_pcfg;
      mp_plan;
      check_plan(1'b1, 0, -1);

      // map jobs under random demand and random window and PLOAM requests, some maps discarded
      ma_reset_state;
      mq_reset;
      mq_room_grants[0] = mc_room_grants;
      mq_room_bursts[0] = mc_room_bursts;
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        u_check.rate_cycle[i] = -1;
        u_check.rate_words[i] = 0;
      end
      dba_len = ma_pcfg[LR_PCFG_DBA_LSB+:4];
      dba_index = 0;
      cycle_id = 1;
      for (frame = 1; frame <= frames; frame = frame + 1) begin
        if (frame > 1) begin
          dba_index = (dba_index + 1 >= dba_len) ? 0 : dba_index + 1;
          if (dba_index == 0) cycle_id = cycle_id + 1;
        end
        for (i = 0; i < MDL_NALLOC; i = i + 1)
          ma_demand[i] = (draw(4) == 0) ? 0 : ((draw(3) == 0) ? draw(16777216) : draw(800));
        if (use_rounds != 0)
          for (i = 0; i < MDL_NALLOC; i = i + 1) if (saturated[i]) ma_demand[i] = 16777216;
        space = LR_FRAME_WORDS - ma_pcfg[LR_PCFG_CAP_LSB+:16];
        for (k = use_windows ? draw(4) : 0; k > 0 && space > LR_PLOAM_WORDS; k = k - 1) begin
          length = LR_PLOAM_WORDS + draw(space - LR_PLOAM_WORDS + 1);
          start = draw(LR_FRAME_WORDS - length + 1);
          void'(mq_push_window(0, start, length, draw(MDL_NALLOC), frame));

          // shift the random sequence without changing what a request is drawn from
          for (e = 0; e < spare_draws; e = e + 1) void'(draw(2));
        end
        for (k = use_ploam ? draw(5) : 0; k > 0; k = k - 1) begin
          i = draw(MDL_NALLOC);
          if (ma_cfg[i][LR_CFG_VALID] || (use_ploam > 1 && draw(4) == 0)) void'(mq_push_ploam(0, i, frame));
        end
        mq_frame_start(0, frame + 1);
        mq_job(0, ma_pcfg, frame);
        ma_nw = mq_win_count[0];
        for (i = 0; i < MDL_NALLOC; i = i + 1) ma_pf[i] = mq_ploam[i];
        ma_frame = frame;
        ma_tag = cycle_id % 16;

        // a flip halfway through puts the same table in the other bank, which starts a late round
        if (use_rounds != 0 && frame == frames / 2) ma_bank = 1 - ma_bank;
        starts_round = mr_job_starts_round();
        ma_map_job;
        if (use_rounds != 0)
          tb_check(starts_round == mr_round_start, $sformatf("frame %0d: round start %0d, foreseen %0d", frame,
                                                             mr_round_start, starts_round));
        if (use_rounds != 0 && frame == frames / 2)
          tb_check(mr_round_start && !mr_ontime, $sformatf("frame %0d: the first job on a new bank starts no late round", frame));
        mp_rec_count = ma_gr_count;
        for (i = 0; i < ma_gr_count; i = i + 1) begin
          mp_rec[i] = ma_gr[i];
          mq_record(0, ma_gr[i]);
          if (ma_gr[i][LR_GR_PLOAM]) ploam_grants = ploam_grants + 1;
        end
        mq_ploam_drops(0);
        check_drops;
        mp_pcfg = ma_pcfg;
        mp_win = mq_win[0];
        mp_plan;
        maps = maps + 1;
        if (ma_nw > 0) window_maps = window_maps + 1;
        if (ma_gl <= 0 || ma_bl <= 0) busy_maps = busy_maps + 1;
        used = (use_rounds != 0) ? (draw(16) != 0) : (draw(6) != 0);
        if (use_rounds != 0) follow_round(frame, used);
        if (used) check_plan(1'b0, frame, cycle_id);
        else discarded = discarded + 1;
        mq_cut_off(0, used, frame + 1);
        mp_win = {LR_QW_MAX * LR_QWE_W{1'b0}};
        ma_apply = used;
      end
      window_rejects = window_rejects + mq_rejects[0];
      ploam_drops = ploam_drops + mq_drops[0];
    end
    $display("model self-check: %0d configurations admitted, %0d rejected, %0d maps, %0d at a count limit, %0d discarded",
             admitted, rejected, maps, busy_maps, discarded);
    $display("model self-check: %0d maps with quiet windows, %0d PLOAM grants, %0d PLOAM requests dropped, %0d windows rejected",
             window_maps, ploam_grants, ploam_drops, window_rejects);
    $display("model self-check: %0d used maps over CAPACITY within the window reserve, by at most %0d words",
             u_check.window_reserve_maps, u_check.window_reserve_worst);
    if (use_rounds != 0) begin
      $display("model self-check: %0d rounds, %0d late, %0d longer than a frame, %0d laps ended, %0d laps checked with %0d saturated allocations",
               rounds_seen, late_rounds, long_rounds, laps_ended, laps_checked, allocations_checked);
      $display("model self-check: %0d frames short of lap words, %0d with a cut ONU, %0d every-frame and %0d limited credits",
               short_frames, cut_frames, every_frame_entries, limited_entries);
      tb_check(laps_checked > 0 && allocations_checked > 0, "no lap of a clean round ended with a saturated allocation");
    end
    if (use_windows != 0) tb_check(window_maps > 0 && window_rejects > 0, "no random map held a window or rejected one");
    if (expect_reserve != 0) tb_check(u_check.window_reserve_maps > 0, "no used map split a burst into the window reserve");
    if (use_ploam != 0) tb_check(ploam_grants > 0, "no random map held a PLOAM grant");
    if (use_ploam > 1) tb_check(ploam_drops > 0, "no random map dropped a PLOAM request");
    tb_finish;
  end

endmodule
