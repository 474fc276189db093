// Assignment engine model
//
// Included inside a module body after lr_defs.vh. The including module
// defines MDL_NALLOC, MDL_NONU, MDL_NGRANT and MDL_NBURST.

// job inputs
reg [LR_CFG_W-1:0] ma_cfg[0:MDL_NALLOC-1];
reg [LR_PCFG_W-1:0] ma_pcfg;
integer ma_demand[0:MDL_NALLOC-1];
integer ma_frame;
integer ma_tag;
reg ma_apply;
reg ma_onu_en[0:MDL_NONU-1];

// quiet windows accepted for the job and PLOAM flags of its taken requests
integer ma_nw;
reg ma_pf[0:MDL_NALLOC-1];

// entry state, copy 0 base and copy 1 pending
integer ma_def[0:2*MDL_NALLOC-1];
integer ma_acc[0:2*MDL_NALLOC-1];
integer ma_acc_tag[0:2*MDL_NALLOC-1];
integer ma_age[0:2*MDL_NALLOC-1];
reg ma_owed[0:2*MDL_NALLOC-1];
integer ma_po[0:2*MDL_NALLOC-1];

// port state, copy 0 base and copy 1 pending
integer ma_r2[0:1];
integer ma_r3[0:1];
integer ma_r4[0:1];
integer ma_e[0:1];
longint ma_qn[0:1];
longint ma_qb[0:1];
longint ma_mn[0:1];
longint ma_mb[0:1];
integer ma_me[0:1];
integer ma_sn[0:1];
integer ma_dn[0:1];
integer ma_an[0:1];
integer ma_sb[0:1];
integer ma_db[0:1];
integer ma_ab[0:1];

// capped load of every phase group as last measured when due, one copy, class 3 at 64
integer ma_cg_v[0:127];
integer ma_cg_e[0:127];

// job outputs
reg [LR_GR_W-1:0] ma_gr[0:MDL_NALLOC-1];
integer ma_gr_count;
integer ma_reg[0:MDL_NALLOC-1];
integer ma_anc[0:MDL_NALLOC-1];
reg ma_plw[0:MDL_NALLOC-1];

// working values of one job
integer ma_cl;
integer ma_gl;
integer ma_bl;
reg ma_open[0:MDL_NONU-1];
reg ma_rsv[0:MDL_NONU-1];
reg ma_rsv2[0:MDL_NONU-1];
reg ma_evf[0:MDL_NONU-1];
reg ma_hold[0:MDL_NONU-1];
integer ma_ho;
integer ma_hb;
integer ma_dl[0:MDL_NALLOC-1];
integer ma_aw[0:MDL_NALLOC-1];
integer ma_xr[0:MDL_NALLOC-1];
integer ma_acc0[0:MDL_NALLOC-1];
integer ma_exg[0:MDL_NALLOC-1];
integer ma_pg[0:MDL_NALLOC-1];
integer ma_limit[0:MDL_NALLOC-1];
reg ma_el[0:MDL_NALLOC-1];
reg ma_cr[0:MDL_NALLOC-1];
reg ma_capd[0:MDL_NALLOC-1];
integer ma_d2[0:MDL_NALLOC-1];
reg ma_owed2[0:MDL_NALLOC-1];
integer ma_po2[0:MDL_NALLOC-1];
reg ma_off[0:MDL_NALLOC-1];
integer ma_oh[0:LR_NPROF-1];
integer ma_h;
integer ma_nobs;
integer ma_rs;
integer ma_rs2;
integer ma_re;
longint ma_group[0:127];
integer ma_carry;
integer ma_sl;
reg ma_tr;
integer ma_al;
integer ma_ad;
integer ma_debug_index = -1;

// sharing mode, 0 phase groups and 1 rounds, chosen by the including module
integer ma_rounds = 0;

// configuration fields
function automatic integer ma_f_valid(input integer i);
  ma_f_valid = ma_cfg[i][LR_CFG_VALID];
endfunction

function automatic integer ma_f_class(input integer i);
  ma_f_class = ma_cfg[i][LR_CFG_CLASS_LSB+:LR_CLASS_W];
endfunction

function automatic integer ma_f_tm(input integer i);
  ma_f_tm = ma_cfg[i][LR_CFG_TM];
endfunction

function automatic integer ma_f_onu(input integer i);
  ma_f_onu = ma_cfg[i][LR_CFG_ONU_LSB+:LR_ONU_W];
endfunction

function automatic integer ma_f_prof(input integer i);
  ma_f_prof = ma_cfg[i][LR_CFG_PROF_LSB+:LR_PROF_W];
endfunction

function automatic integer ma_f_spread(input integer i);
  ma_f_spread = ma_cfg[i][LR_CFG_SPREAD_LSB+:LR_SPREAD_W];
endfunction

function automatic integer ma_f_weight(input integer i);
  ma_f_weight = ma_cfg[i][LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W];
endfunction

function automatic integer ma_f_poll(input integer i);
  ma_f_poll = ma_cfg[i][LR_CFG_POLL_LSB+:LR_POLL_W];
endfunction

function automatic integer ma_f_fixed(input integer i);
  ma_f_fixed = ma_cfg[i][LR_CFG_FIXED_LSB+:LR_WORD_W];
endfunction

function automatic integer ma_f_assured(input integer i);
  ma_f_assured = ma_cfg[i][LR_CFG_ASSURED_LSB+:LR_WORD_W];
endfunction

function automatic integer ma_f_max(input integer i);
  ma_f_max = ma_cfg[i][LR_CFG_MAX_LSB+:LR_WORD_W];
endfunction

function automatic integer ma_min(input integer a, input integer b);
  ma_min = (a < b) ? a : b;
endfunction

function automatic integer ma_max(input integer a, input integer b);
  ma_max = (a > b) ? a : b;
endfunction

// home phase of an index
function automatic integer ma_phase(input integer i);
  reg [9:0] index;
  reg [6:0] folded;
  begin
    index = i;
    folded = {index[6:3], index[2:0] ^ {index[7], index[8], index[9]}};
    ma_phase = folded[5:0];
  end
endfunction

// clear every state copy, as after reset
task automatic ma_reset_state;
  integer i;
  begin
    for (i = 0; i < 2 * MDL_NALLOC; i = i + 1) begin
      ma_def[i] = 0;
      ma_acc[i] = 0;
      ma_acc_tag[i] = 0;
      ma_age[i] = 0;
      ma_owed[i] = 1'b0;
      ma_po[i] = 0;
    end
    for (i = 0; i < MDL_NONU; i = i + 1) ma_onu_en[i] = 1'b1;
    ma_nw = 0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) ma_pf[i] = 1'b0;
    for (i = 0; i < 128; i = i + 1) begin
      ma_cg_v[i] = 0;
      ma_cg_e[i] = 0;
    end
    for (i = 0; i < 2; i = i + 1) begin
      ma_r2[i] = 0;
      ma_r3[i] = 0;
      ma_r4[i] = 0;
      ma_e[i] = 0;
      ma_qn[i] = 0;
      ma_qb[i] = 0;
      ma_mn[i] = 0;
      ma_mb[i] = 0;
      ma_me[i] = 0;
      ma_sn[i] = 0;
      ma_dn[i] = 0;
      ma_an[i] = 0;
      ma_sb[i] = 0;
      ma_db[i] = 0;
      ma_ab[i] = 0;
    end
    ma_apply = 1'b0;
    mr_reset_state;
  end
endtask

// decode the port configuration
task automatic ma_port_terms;
  integer k;
  begin
    ma_h = 0;
    for (k = 0; k < LR_NPROF; k = k + 1) begin
      ma_oh[k] = ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] +
          ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] +
          ma_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8];
      if (ma_oh[k] > ma_h) ma_h = ma_oh[k];
    end
    ma_nobs = 0;
    for (k = 0; k < 8; k = k + 1)
    if (ma_pcfg[LR_PCFG_CLUSTER_LSB+k*16+:16] != 0) ma_nobs = ma_nobs + 1;
  end
endtask

// grant through the capacity and count guard
task automatic ma_guard(input integer i, input integer want, output integer granted,
                        output bit cut);
  integer onu;
  integer nd;
  integer nb;
  integer ohc;
  integer room;
  begin
    granted = 0;
    if (want > 0) begin
      onu = ma_f_onu(i);
      nd = (ma_reg[i] == 0) ? 1 : 0;
      nb = ma_open[onu] ? 0 : 1;
      ohc = nb ? ma_oh[ma_f_prof(i)] : 0;
      room = (ma_gl < nd || ma_bl < nb) ? 0 : ma_max(ma_cl - ohc, 0);
      granted = ma_min(want, room);
      if (granted > 0) begin
        ma_cl = ma_cl - granted - ohc;
        ma_gl = ma_gl - nd;
        ma_bl = ma_bl - nb;
        if (nb && ma_rsv[onu]) ma_rs = ma_rs - ma_oh[ma_f_prof(i)];
        if (nb && ma_rsv2[onu]) ma_rs2 = ma_rs2 - ma_oh[ma_f_prof(i)];
        if (nb && ma_evf[onu]) ma_re = ma_re - ma_oh[ma_f_prof(i)];
        if (nb && ma_hold[onu]) begin
          ma_ho = ma_ho - ma_oh[ma_f_prof(i)];
          ma_hb = ma_hb - 1;
        end
        ma_open[onu] = 1'b1;
        ma_reg[i] = ma_reg[i] + granted;
      end
    end
    cut = (granted < want);
  end
endtask

// share one class quantum in pass 3 or 4, with the pass's rounding carry and share words left
task automatic ma_share(input integer i, input integer src, input longint quantum, output bit cut);
  longint credit;
  longint d1;
  longint total;
  longint rounded;
  integer want;
  integer granted;
  begin
    // pay the poll word of pass 2 from the deficit
    credit = ma_cr[i] ? ((ma_f_weight(i) * quantum) >>> 8) : 0;
    d1 = ma_def[src*MDL_NALLOC+i] - 256 * ma_pg[i] + credit;
    if (d1 < -(64'sd1 <<< 24)) d1 = -(64'sd1 <<< 24);
    if (d1 > (64'sd1 <<< 24) - 1) d1 = (64'sd1 <<< 24) - 1;
    total = ma_carry + d1;
    rounded = (total + 128) >>> 8;
    if (!ma_el[i]) want = 0;
    else if (ma_capd[i]) want = ma_limit[i];
    else want = ma_min(ma_min(ma_max(rounded, 0), ma_limit[i]), ma_sl);
    ma_guard(i, want, granted, cut);
    ma_tr = ma_el[i] && !ma_capd[i] && ma_sl < ma_min(ma_max(rounded, 0), ma_limit[i]);
    if (ma_el[i] && !ma_capd[i]) begin
      ma_sl = ma_sl - granted;
      ma_carry = total - 256 * rounded;
    end
    if (granted == ma_limit[i] && (!ma_el[i] || ma_capd[i] || ma_limit[i] < rounded)) begin
      ma_d2[i] = 0;
    end else begin
      d1 = d1 - 256 * granted;
      if (d1 < -(64'sd1 <<< 24)) d1 = -(64'sd1 <<< 24);
      if (d1 > (64'sd1 <<< 24) - 1) d1 = (64'sd1 <<< 24) - 1;
      ma_d2[i] = d1;
    end
    ma_owed2[i] = ma_el[i] && cut;
    ma_exg[i] = ma_exg[i] + granted;
  end
endtask

// quantum of a class, 16.16, with the carried remainder
task automatic ma_quantum(input integer share, input longint banked, input longint remainder,
                          input integer weight, output longint quantum, output longint carried);
  longint numerator;
  begin
    if (weight == 0) begin
      quantum = 0;
      carried = 0;
    end else begin
      numerator = share * 64'sd65536 - banked * 256 + remainder;
      if (numerator < 0) numerator = 0;
      if (numerator > 64'sd4294967295) numerator = 64'sd4294967295;
      quantum = numerator / weight;
      carried = numerator - quantum * weight;
    end
  end
endtask

// Find the heaviest and lightest phase group of one class by load: the claims plus the capped
// load of the due group from this job, or of another group as measured when it was last due.
task automatic ma_balance(input integer base, input integer count, input integer due_group,
                          input integer capped, input integer period_exponent, output integer source,
                          output integer target, output integer amount);
  integer j;
  longint load[0:63];
  longint difference;
  longint threshold;
  longint moved;
  begin
    for (j = 0; j < count; j = j + 1) begin
      load[j] = ma_group[base+j];
      if (j == due_group) load[j] = load[j] + 256 * capped;
      else if (ma_cg_e[base+j] == period_exponent) load[j] = load[j] + 256 * ma_cg_v[base+j];
    end
    source = 0;
    target = 0;
    for (j = 1; j < count; j = j + 1) begin
      if (load[j] > load[source]) source = j;
      if (load[j] < load[target]) target = j;
    end
    difference = load[source] - load[target];
    threshold = load[source] >>> 12;
    moved = (difference > threshold) ? ((difference - threshold) >>> 1) : 0;
    if (moved > (64'sd1 <<< 29) - 1) moved = (64'sd1 <<< 29) - 1;
    amount = moved;
  end
endtask

// one map job: four passes, new state and grant records
// job budget and pass 1, guaranteed
task automatic ma_pass1(input integer src);
  integer i;
  integer onu;
  integer fixed;
  integer assured;
  integer maximum;
  integer spread_count;
  integer demand;
  integer ncycle;
  begin
    ncycle = ma_pcfg[LR_PCFG_DBA_LSB+:4];

    // budget, two descriptors and two bursts per window and no word, since windows lie outside CAPACITY
    ma_cl = ma_pcfg[LR_PCFG_CAP_LSB+:16] - ma_nobs * (ma_h + 1);
    ma_gl = MDL_NGRANT - ma_nobs - 2 * ma_nw;
    ma_bl = MDL_NBURST - ma_nobs - 2 * ma_nw;
    ma_rs = 0;
    ma_rs2 = 0;
    ma_re = 0;
    ma_ho = 0;
    ma_hb = 0;
    ma_al = 0;
    ma_ad = 0;
    for (i = 0; i < MDL_NONU; i = i + 1) begin
      ma_open[i] = 1'b0;
      ma_rsv[i] = 1'b0;
      ma_rsv2[i] = 1'b0;
      ma_evf[i] = 1'b0;
      ma_hold[i] = 1'b0;
    end

    // pass 1, guaranteed
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      ma_reg[i] = 0;
      ma_anc[i] = 0;
      ma_plw[i] = 1'b0;
      ma_exg[i] = 0;
      ma_pg[i] = 0;
      ma_limit[i] = 0;
      ma_el[i] = 1'b0;
      ma_cr[i] = 1'b0;
      ma_capd[i] = 1'b0;
      ma_d2[i] = 0;
      ma_owed2[i] = 1'b0;
      ma_po2[i] = ma_po[src*MDL_NALLOC+i];
      ma_dl[i] = 0;
      ma_aw[i] = 0;
      ma_xr[i] = 0;
      ma_acc0[i] = 0;
      ma_off[i] = 1'b0;
      if (ma_f_valid(i)) begin
        onu = ma_f_onu(i);
        ma_off[i] = !ma_onu_en[onu];
        fixed = ma_off[i] ? 0 : ma_f_fixed(i);
        assured = ma_f_assured(i);
        maximum = ma_f_max(i);
        demand = ma_off[i] ? 0 : ma_min(ma_demand[i], 65535);
        if (fixed > 0 && ma_f_spread(i) != 0) begin
          spread_count = 1 << ma_f_spread(i);
          ma_anc[i] = fixed;
          ma_cl = ma_cl - fixed - spread_count * ma_oh[ma_f_prof(i)];
          ma_gl = ma_gl - spread_count;
          ma_bl = ma_bl - spread_count;
        end else if (fixed > 0) begin
          ma_reg[i] = fixed;
          ma_gl = ma_gl - 1;
          if (!ma_open[onu]) begin
            ma_open[onu] = 1'b1;
            ma_bl = ma_bl - 1;
            ma_cl = ma_cl - ma_oh[ma_f_prof(i)];
            if (ma_hold[onu]) begin
              ma_ho = ma_ho - ma_oh[ma_f_prof(i)];
              ma_hb = ma_hb - 1;
            end
          end
          ma_cl = ma_cl - fixed;
        end
        ma_dl[i] = ma_max(demand - fixed, 0);
        ma_aw[i] = ma_min(ma_min(ma_dl[i], assured), ma_max(maximum - fixed, 0));
        ma_acc0[i] = (ma_acc_tag[src*MDL_NALLOC+i] == ma_tag) ? ma_acc[src*MDL_NALLOC+i] : 0;
        ma_xr[i] = ma_min(ma_max(ma_max(maximum - fixed - assured, 0) * ncycle - ma_acc0[i], 0),
                          65535);
        ma_al = ma_al + ma_aw[i];
        if (ma_aw[i] > 0 && ma_reg[i] == 0) ma_ad = ma_ad + 1;

        // hold the overhead and burst of an ONU whose assured grant is pending
        if (ma_aw[i] > 0 && !ma_open[onu] && !ma_hold[onu]) begin
          ma_hold[onu] = 1'b1;
          ma_ho = ma_ho + ma_oh[ma_f_prof(i)];
          ma_hb = ma_hb + 1;
        end
      end
    end
  end
endtask

// pass 2 grants of one valid entry: assured want, PLOAM or poll grant, and the sharing limit
task automatic ma_pass2_grant(input integer i, input integer src, output bit cut);
  integer onu;
  integer class_code;
  integer granted;
  integer poll_want;
  integer ploam_want;
  integer poll_excess;
  integer extra_burst;
  integer extra_desc;
  integer free_words;
  integer nb;
  reg poll_room;
  reg poll_due;
  reg regular_before;
  reg ploam_flag;
  begin
    onu = ma_f_onu(i);
    class_code = ma_f_class(i);
    poll_due = !ma_f_tm(i) && !ma_off[i] && ma_f_poll(i) != 0 &&
        (ma_age[src*MDL_NALLOC+i] + 1 >= ma_f_poll(i));
    poll_room = ma_xr[i] >= 1 || (ma_f_assured(i) > 0 && ma_f_max(i) > (ma_off[i] ? 0 : ma_f_fixed(i)));
    ploam_flag = ma_pf[i] && !ma_off[i];
    nb = ma_open[onu] ? 0 : 1;

    // what a PLOAM or poll grant may take beyond the pending assured wants
    extra_burst = (nb && !ma_hold[onu]) ? 1 : 0;
    extra_desc = (ma_reg[i] == 0 && ma_aw[i] == 0) ? 1 : 0;
    free_words = ma_cl - ma_oh[ma_f_prof(i)] * extra_burst - ma_al - ma_ho;
    ploam_want = (ploam_flag && ma_xr[i] >= LR_PLOAM_WORDS && free_words >= LR_PLOAM_WORDS &&
                  ma_gl - ma_ad >= extra_desc && ma_bl - ma_hb >= extra_burst) ? LR_PLOAM_WORDS : 0;
    poll_want = (poll_due && ploam_want == 0 && ma_reg[i] == 0 && ma_anc[i] == 0 && ma_aw[i] == 0 &&
                 poll_room) ? 1 : 0;
    if (ma_aw[i] > 0 || ploam_want > 0) begin
      regular_before = (ma_reg[i] != 0);
      ma_guard(i, ma_aw[i] + ploam_want, granted, cut);
      ma_al = ma_al - ma_aw[i];
      if (ma_aw[i] > 0 && !regular_before) ma_ad = ma_ad - 1;
    end else if (poll_want && free_words >= 1 && ma_gl - ma_ad >= extra_desc &&
                 ma_bl - ma_hb >= extra_burst) begin
      ma_guard(i, 1, granted, cut);
    end else begin
      granted = 0;
      cut = 1'b0;
    end
    ma_plw[i] = (ploam_want > 0 && granted >= ploam_want);

    // poll and PLOAM words that count as excess, paid from the deficit of a sharing allocation
    poll_excess = (poll_want && ma_xr[i] >= 1) ? granted : 0;
    ma_pg[i] = poll_excess + ploam_want;
    ma_dl[i] = ma_max(ma_dl[i] - (granted - ploam_want), 0);
    ma_xr[i] = ma_xr[i] - ma_pg[i];
    ma_exg[i] = ma_pg[i];
    ma_limit[i] = ((class_code == 2 || class_code == 3) && ma_f_weight(i) != 0) ?
        ma_min(ma_dl[i], ma_xr[i]) : 0;
  end
endtask

// pending entry state and grant record of one entry in pass 4
task automatic ma_pass4_entry(input integer i, input integer src);
  integer class_code;
  reg [LR_GR_W-1:0] record;
  begin
    // base keeps the state read, pending takes the new state
    ma_def[i] = ma_def[src*MDL_NALLOC+i];
    ma_acc[i] = ma_acc[src*MDL_NALLOC+i];
    ma_acc_tag[i] = ma_acc_tag[src*MDL_NALLOC+i];
    ma_age[i] = ma_age[src*MDL_NALLOC+i];
    ma_owed[i] = ma_owed[src*MDL_NALLOC+i];
    ma_po[i] = ma_po[src*MDL_NALLOC+i];
    ma_po[MDL_NALLOC+i] = ma_po2[i];
    if (!ma_f_valid(i)) begin
      ma_def[MDL_NALLOC+i] = 0;
      ma_acc[MDL_NALLOC+i] = 0;
      ma_age[MDL_NALLOC+i] = 0;
      ma_owed[MDL_NALLOC+i] = 1'b0;
    end else begin
      class_code = ma_f_class(i);
      if (class_code >= 2 && ma_f_weight(i) != 0) begin
        ma_def[MDL_NALLOC+i] = ma_d2[i];
        ma_owed[MDL_NALLOC+i] = ma_owed2[i];
      end else begin
        ma_def[MDL_NALLOC+i] = 0;
        ma_owed[MDL_NALLOC+i] = 1'b0;
      end
      ma_acc[MDL_NALLOC+i] = ma_acc0[i] + ma_exg[i];
      if (ma_f_tm(i) || ma_reg[i] > 0 || ma_anc[i] > 0) ma_age[MDL_NALLOC+i] = 0;
      else ma_age[MDL_NALLOC+i] = ma_min(ma_age[i] + 1, 255);
    end
    ma_acc_tag[MDL_NALLOC+i] = ma_tag % 16;

    // grant record
    if (ma_f_valid(i) && (ma_reg[i] > 0 || ma_anc[i] > 0)) begin
      record = {LR_GR_W{1'b0}};
      record[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = i;
      record[LR_GR_ONU_LSB+:LR_ONU_W] = ma_f_onu(i);
      record[LR_GR_PROF_LSB+:LR_PROF_W] = ma_f_prof(i);
      record[LR_GR_SIZE_LSB+:LR_WORD_W] = ma_reg[i];
      record[LR_GR_ANCHOR_LSB+:LR_WORD_W] = ma_anc[i];
      record[LR_GR_SPREAD_LSB+:LR_SPREAD_W] = (ma_anc[i] > 0) ? ma_f_spread(i) : 0;
      record[LR_GR_RREQ] = !ma_f_tm(i);
      record[LR_GR_PLOAM] = ma_plw[i];
      ma_gr[ma_gr_count] = record;
      ma_gr_count = ma_gr_count + 1;
    end
  end
endtask

// sharing by phase groups, passes 2 to 4 and the new port state
task automatic ma_phase_job(input integer src);
  integer i;
  integer j;
  integer k;
  integer onu;
  integer class_code;
  integer mask;
  integer phase;
  integer nsh;
  integer w_na;
  integer w_be;
  integer lc_na;
  integer lc_be;
  longint bk_na;
  longint bk_be;
  longint banked;
  longint quantum;
  longint product;
  longint claim;
  longint budget_na;
  longint budget_be;
  integer new_r2;
  integer new_r3;
  integer new_r4;
  integer new_e;
  longint new_qn;
  longint new_qb;
  longint new_mn;
  longint new_mb;
  integer new_sn;
  integer new_dn;
  integer new_an;
  integer new_sb;
  integer new_db;
  integer new_ab;
  integer sc;
  integer e;
  integer e_fall;
  integer group_count;
  reg due;
  bit cut;
  begin
    mask = (1 << ma_e[src]) - 1;
    group_count = 1 << ma_e[src];
    for (k = 0; k < 128; k = k + 1) ma_group[k] = 0;

    // pass 2, assured and poll grants, sharing prediction and phase balancing
    nsh = 0;
    w_na = 0;
    w_be = 0;
    lc_na = 0;
    lc_be = 0;
    bk_na = 0;
    bk_be = 0;
    budget_na = ma_an[src];
    budget_be = ma_ab[src];
    new_r2 = -1;
    for (j = 0; j < MDL_NALLOC; j = j + 1) begin
      i = (ma_r2[src] + j) % MDL_NALLOC;
      if (ma_f_valid(i)) begin
        onu = ma_f_onu(i);
        class_code = ma_f_class(i);
        ma_pass2_grant(i, src, cut);
        if (cut && new_r2 < 0) new_r2 = i;

        // predict the sharing of the allocation's class
        quantum = (class_code == 2) ? ma_qn[src] : ma_qb[src];
        phase = ma_phase(i) ^ ma_po[src*MDL_NALLOC+i];
        due = ((phase & mask) == (ma_frame & mask));
        ma_el[i] = (due || ma_owed[src*MDL_NALLOC+i]) && ma_limit[i] > 0;
        ma_cr[i] = due && ma_limit[i] > 0;
        product = (ma_f_weight(i) * quantum) >>> 8;
        ma_capd[i] = (ma_limit[i] * 256 < product);
        claim = ma_capd[i] ? 0 : product;
        if (ma_limit[i] > 0) begin
          nsh = nsh + 1;
          if (ma_cr[i] && !ma_capd[i]) begin
            if (class_code == 2) w_na = w_na + ma_f_weight(i);
            else w_be = w_be + ma_f_weight(i);
          end

          // move from the heaviest group while the budget lasts
          if (ma_e[src] == ma_me[src]) begin
            if (class_code == 2 && (phase & mask) == ma_sn[src] && claim > 0 && claim <= budget_na) begin
              budget_na = budget_na - claim;
              ma_po2[i] = ma_po[src*MDL_NALLOC+i] ^ ((phase ^ ma_dn[src]) & mask);
            end
            if (class_code == 3 && (phase & mask) == ma_sb[src] && claim > 0 && claim <= budget_be) begin
              budget_be = budget_be - claim;
              ma_po2[i] = ma_po[src*MDL_NALLOC+i] ^ ((phase ^ ma_db[src]) & mask);
            end
          end
          k = (class_code == 2 ? 0 : 64) + ((ma_phase(i) ^ ma_po2[i]) & mask);
          ma_group[k] = ma_group[k] + claim;
          if (ma_group[k] > (64'sd1 <<< 30) - 1) ma_group[k] = (64'sd1 <<< 30) - 1;
          if (!ma_open[onu] && !ma_rsv[onu]) begin
            ma_rsv[onu] = 1'b1;
            ma_rs = ma_rs + ma_oh[ma_f_prof(i)];
          end
        end
        if (ma_el[i] && ma_capd[i]) begin
          if (class_code == 2) lc_na = lc_na + ma_limit[i];
          else lc_be = lc_be + ma_limit[i];
        end
        if (ma_el[i] && !ma_capd[i]) begin
          banked = ma_def[src*MDL_NALLOC+i] - 256 * ma_pg[i];
          if (banked > ma_limit[i] * 256) banked = ma_limit[i] * 256;
          if (class_code == 2) bk_na = bk_na + banked;
          else bk_be = bk_be + banked;
        end
      end
    end
    if (new_r2 < 0) new_r2 = (ma_r2[src] + 1) % MDL_NALLOC;

    // service period grows at once and falls only with half of the descriptors spare
    new_e = 6;
    e_fall = 6;
    for (e = 6; e >= 0; e = e - 1) begin
      if (2 * nsh <= ma_max(ma_gl, 0) * (1 << e)) new_e = e;
      if (4 * nsh <= ma_max(ma_gl, 0) * (1 << e)) e_fall = e;
    end
    if (new_e < ma_e[src]) new_e = ma_min(ma_e[src], e_fall);

    // heaviest and lightest phase groups of each class
    ma_balance(0, group_count, ma_frame & mask, lc_na, ma_e[src], new_sn, new_dn, new_an);
    ma_balance(64, group_count, ma_frame & mask, lc_be, ma_e[src], new_sb, new_db, new_ab);

    // the capped loads of the due groups, written by every job that finishes
    ma_cg_v[ma_frame & mask] = lc_na;
    ma_cg_e[ma_frame & mask] = ma_e[src];
    ma_cg_v[64+(ma_frame&mask)] = lc_be;
    ma_cg_e[64+(ma_frame&mask)] = ma_e[src];

    // non-assured quantum
    sc = ma_max(ma_cl - ma_rs - lc_na, 0);
    ma_quantum(sc, bk_na, ma_mn[src], w_na, new_qn, new_mn);

    // pass 3, non-assured sharing
    new_r3 = -1;
    ma_carry = 0;
    ma_sl = sc;
    for (j = 0; j < MDL_NALLOC; j = j + 1) begin
      i = (ma_r3[src] + j) % MDL_NALLOC;
      if (ma_f_valid(i) && ma_f_weight(i) != 0 && ma_f_class(i) == 2) begin
        ma_share(i, src, new_qn, cut);
        if (ma_el[i] && (cut || ma_tr) && new_r3 < 0) new_r3 = i;
      end
    end
    if (new_r3 < 0) new_r3 = (ma_r3[src] + 1) % MDL_NALLOC;

    // best-effort quantum
    sc = ma_max(ma_cl - ma_rs - lc_be, 0);
    ma_quantum(sc, bk_be, ma_mb[src], w_be, new_qb, new_mb);

    // pass 4, best-effort sharing, state and records
    new_r4 = -1;
    ma_carry = 0;
    ma_sl = sc;
    ma_gr_count = 0;
    for (j = 0; j < MDL_NALLOC; j = j + 1) begin
      i = (ma_r4[src] + j) % MDL_NALLOC;
      if (ma_f_valid(i) && ma_f_weight(i) != 0 && ma_f_class(i) == 3) begin
        ma_share(i, src, new_qb, cut);
        if (ma_el[i] && (cut || ma_tr) && new_r4 < 0) new_r4 = i;
      end
      ma_pass4_entry(i, src);
    end
    if (new_r4 < 0) new_r4 = (ma_r4[src] + 1) % MDL_NALLOC;

    // Trace one allocation when asked. The base copy holds the state that the job read, because
    // pass 4 has already overwritten the pending copy when the job started from it.
    if (ma_debug_index >= 0) begin
      i = ma_debug_index;
      $display("model job frame %0d tag %0d apply %0d: alloc %0d demand %0d reg %0d anc %0d limit %0d el %0d capd %0d exg %0d acc0 %0d xr %0d def %0d->%0d owed %0d->%0d age %0d po %0d->%0d",
               ma_frame, ma_tag, ma_apply, i, ma_demand[i], ma_reg[i], ma_anc[i], ma_limit[i], ma_el[i] + 2 * ma_cr[i],
               ma_capd[i], ma_exg[i], ma_acc0[i], ma_xr[i], ma_def[i], ma_def[MDL_NALLOC+i],
               ma_owed[i], ma_owed[MDL_NALLOC+i], ma_age[i], ma_po[i], ma_po2[i]);
      $display("model job frame %0d: R2 %0d R3 %0d R4 %0d E %0d -> %0d, QN %0d -> %0d, QB %0d -> %0d, MN %0d MB %0d, CL %0d GL %0d BL %0d RS %0d, W %0d %0d LC %0d %0d NSH %0d, move NA %0d->%0d %0d BE %0d->%0d %0d",
               ma_frame, ma_r2[src], ma_r3[src], ma_r4[src], ma_e[src], new_e, ma_qn[src], new_qn, ma_qb[src],
               new_qb, new_mn, new_mb, ma_cl, ma_gl, ma_bl, ma_rs, w_na, w_be, lc_na, lc_be, nsh, new_sn, new_dn,
               new_an, new_sb, new_db, new_ab);
    end

    // port state
    ma_r2[0] = ma_r2[src];
    ma_r3[0] = ma_r3[src];
    ma_r4[0] = ma_r4[src];
    ma_e[0] = ma_e[src];
    ma_qn[0] = ma_qn[src];
    ma_qb[0] = ma_qb[src];
    ma_mn[0] = ma_mn[src];
    ma_mb[0] = ma_mb[src];
    ma_me[0] = ma_me[src];
    ma_sn[0] = ma_sn[src];
    ma_dn[0] = ma_dn[src];
    ma_an[0] = ma_an[src];
    ma_sb[0] = ma_sb[src];
    ma_db[0] = ma_db[src];
    ma_ab[0] = ma_ab[src];
    ma_r2[1] = new_r2;
    ma_r3[1] = new_r3;
    ma_r4[1] = new_r4;
    ma_e[1] = new_e;
    ma_qn[1] = new_qn;
    ma_qb[1] = new_qb;
    ma_mn[1] = new_mn;
    ma_mb[1] = new_mb;
    ma_me[1] = ma_e[0];
    ma_sn[1] = new_sn;
    ma_dn[1] = new_dn;
    ma_an[1] = new_an;
    ma_sb[1] = new_sb;
    ma_db[1] = new_db;
    ma_ab[1] = new_ab;
  end
endtask

`include "lr_model_rounds.svh"

// one map job: four passes, new state and grant records
task automatic ma_map_job;
  integer src;
  begin
    src = ma_apply ? 1 : 0;
    ma_port_terms;
    ma_pass1(src);
    if (ma_rounds) mr_rounds_job(src);
    else ma_phase_job(src);
  end
endtask

// fallback-build job: fixed grants only, no state
task automatic ma_fallback_job;
  integer i;
  reg [LR_GR_W-1:0] record;
  begin
    ma_gr_count = 0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      if (ma_f_valid(i) && ma_f_fixed(i) > 0) begin
        record = {LR_GR_W{1'b0}};
        record[LR_GR_ALLOC_LSB+:LR_ALLOC_W] = i;
        record[LR_GR_ONU_LSB+:LR_ONU_W] = ma_f_onu(i);
        record[LR_GR_PROF_LSB+:LR_PROF_W] = ma_f_prof(i);
        if (ma_f_spread(i) != 0) begin
          record[LR_GR_ANCHOR_LSB+:LR_WORD_W] = ma_f_fixed(i);
          record[LR_GR_SPREAD_LSB+:LR_SPREAD_W] = ma_f_spread(i);
        end else begin
          record[LR_GR_SIZE_LSB+:LR_WORD_W] = ma_f_fixed(i);
        end
        record[LR_GR_RREQ] = !ma_f_tm(i);
        ma_gr[ma_gr_count] = record;
        ma_gr_count = ma_gr_count + 1;
      end
    end
  end
endtask
