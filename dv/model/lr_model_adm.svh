// Admission check model
//
// Included inside a module body after lr_defs.vh. The including module
// defines MDL_NALLOC, MDL_NONU, MDL_NGRANT and MDL_NBURST.

// check inputs
reg [LR_CFG_W-1:0] mc_cfg[0:MDL_NALLOC-1];
reg [LR_PCFG_W-1:0] mc_pcfg;

// check results
integer mc_rule;
integer mc_index;
integer mc_total;
integer mc_room_grants;
integer mc_room_bursts;
integer mc_cluster[0:7];
integer mc_onu_prof[0:255];
integer mc_onu_count[0:255];
reg mc_onu_served[0:255];

// run the entry and aggregate rules on one shadow slice
task automatic mc_check;
  integer i;
  integer k;
  integer e;
  integer overhead[0:LR_NPROF-1];
  integer h;
  integer valid;
  integer fixed;
  integer assured;
  integer maximum;
  integer spread;
  integer spread_count;
  integer onu;
  integer prof;
  integer rule;
  integer w_sum;
  integer o_sum;
  integer g_sum;
  integer b_sum;
  integer c_count;
  begin
    h = 0;
    for (k = 0; k < LR_NPROF; k = k + 1) begin
      overhead[k] = mc_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] +
          mc_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] +
          mc_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8];
      if (overhead[k] > h) h = overhead[k];
    end
    for (k = 0; k < 256; k = k + 1) begin
      mc_onu_prof[k] = -1;
      mc_onu_count[k] = 0;
      mc_onu_served[k] = 1'b0;
    end
    for (e = 0; e < 8; e = e + 1) mc_cluster[e] = 0;
    mc_rule = 0;
    mc_index = 0;
    w_sum = 0;
    o_sum = 0;
    g_sum = 0;
    b_sum = 0;

    // entry rules and sums
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      valid = mc_cfg[i][LR_CFG_VALID];
      if (valid) begin
        fixed = mc_cfg[i][LR_CFG_FIXED_LSB+:LR_WORD_W];
        assured = mc_cfg[i][LR_CFG_ASSURED_LSB+:LR_WORD_W];
        maximum = mc_cfg[i][LR_CFG_MAX_LSB+:LR_WORD_W];
        spread = mc_cfg[i][LR_CFG_SPREAD_LSB+:LR_SPREAD_W];
        spread_count = (spread != 0) ? (1 << spread) : 0;
        onu = mc_cfg[i][LR_CFG_ONU_LSB+:LR_ONU_W];
        prof = mc_cfg[i][LR_CFG_PROF_LSB+:LR_PROF_W];
        rule = 0;
        if (fixed > maximum || assured > maximum) rule = 1;
        else if (mc_cfg[i][LR_CFG_CLASS_LSB+:LR_CLASS_W] == 0 && assured != 0) rule = 2;
        else if (spread != 0 && fixed < spread_count) rule = 3;
        else if (mc_onu_prof[onu] >= 0 && mc_onu_prof[onu] != prof) rule = 4;
        else if (onu >= MDL_NONU) rule = 5;
        else if (overhead[prof] == 0) rule = 10;
        if (rule != 0 && mc_rule == 0) begin
          mc_rule = rule;
          mc_index = i;
        end
        w_sum = w_sum + fixed + assured;

        // one overhead for every served ONU, from its lowest valid entry
        if (onu < MDL_NONU && !mc_onu_served[onu]) begin
          mc_onu_served[onu] = 1'b1;
          o_sum = o_sum + overhead[prof];
        end
        if (mc_onu_prof[onu] < 0) mc_onu_prof[onu] = prof;
        if ((spread == 0 && fixed > 0) || assured > 0) mc_onu_count[onu] = mc_onu_count[onu] + 1;
        if (spread != 0) begin
          o_sum = o_sum + spread_count * overhead[prof];
          g_sum = g_sum + spread_count;
          b_sum = b_sum + spread_count;
          for (k = 0; k < spread_count; k = k + 1)
            mc_cluster[k*8/spread_count] = mc_cluster[k*8/spread_count] + fixed / spread_count +
                ((k < fixed % spread_count) ? 1 : 0) + overhead[prof];
        end
      end
    end

    // at least one descriptor for every served ONU, a burst for every ONU with fixed or assured words
    for (k = 0; k < 256; k = k + 1) begin
      if (mc_onu_served[k]) g_sum = g_sum + ((mc_onu_count[k] > 1) ? mc_onu_count[k] : 1);
      if (mc_onu_served[k] && mc_onu_count[k] > 0) b_sum = b_sum + 1;
    end

    // aggregate rules in order
    c_count = 0;
    for (e = 0; e < 8; e = e + 1) if (mc_cluster[e] > 0) c_count = c_count + 1;
    mc_total = w_sum + o_sum + c_count * (h + 1);
    mc_room_grants = MDL_NGRANT - g_sum - c_count;
    mc_room_bursts = MDL_NBURST - b_sum - c_count;
    if (mc_total > 65535) mc_total = 65535;
    if (mc_rule == 0) begin
      if (w_sum + o_sum + c_count * (h + 1) > mc_pcfg[LR_PCFG_CAP_LSB+:16]) mc_rule = 6;
      else begin
        for (e = 7; e >= 0; e = e - 1)
        if (mc_cluster[e] > LR_EIGHTH_WORDS) begin
          mc_rule = 7;
          mc_index = e;
        end
        if (mc_rule == 0 && g_sum + c_count > MDL_NGRANT) mc_rule = 8;
        else if (mc_rule == 0 && b_sum + c_count > MDL_NBURST) mc_rule = 9;
      end
    end
  end
endtask
