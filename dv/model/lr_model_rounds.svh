// Sharing in rounds
//
// Included by lr_model_asg.svh after its own declarations.

localparam integer MR_NONE = 0;
localparam integer MR_LAP = 1;
localparam integer MR_CAP = 2;
localparam integer MR_BIG = 3;
localparam longint MR_DEF_MAX = (64'sd1 <<< 24) - 1;
localparam longint MR_DEF_MIN = -(64'sd1 <<< 24);
localparam longint MR_RA_MAX = (64'sd1 <<< 22) - 1;
localparam integer MR_Q_W = 30;
localparam integer MR_K_ONE = 65536;

// Split words in the round words, as lr_asg takes them; +split_words=0 selects H in every frame.
localparam integer MR_SPLIT_DEFAULT = 1;
reg mr_options_read = 1'b0;
integer mr_split;

// job input, configuration bank of the job
integer ma_bank = 0;

// Reserve of the ONUs that the round can pay, as lr_asg keeps it; +share_reserve=0 selects one
// reserve for every sharing ONU.
localparam integer MR_RESERVE_DEFAULT = 1;
reg mr_reserve_read = 1'b0;
integer mr_reserve;

// port state, copy 0 base and copy 1 pending
integer mr_e[0:1];
integer mr_xf[0:1];
integer mr_xh[0:1];
reg mr_rv[0:1];
integer mr_rb[0:1];
integer mr_rf[0:1];
longint mr_ra[0:1];
integer mr_ls[0:1];
integer mr_ld[0:1];
reg mr_cut[0:1];
longint mr_qn[0:1];
longint mr_qb[0:1];

// lap of the copy still running, that is LD below NONU, kept beside the copies for callers
reg mr_lap[0:1];

// entry state, copy 0 base and copy 1 pending
integer mr_kind[0:2*MDL_NALLOC-1];
reg mr_lim[0:2*MDL_NALLOC-1];

// job results beyond the grant records
reg mr_round_start;
reg mr_ontime;
integer mr_ej;
integer mr_fl;
longint mr_r;
longint mr_rs_pool;
longint mr_rx;
longint mr_pool;
longint mr_w_na;
longint mr_w_be;
longint mr_ds;
longint mr_ct;
longint mr_lt;
longint mr_lt_na;
longint mr_lt_be;
longint mr_wm_na;
longint mr_wm_be;
reg mr_fail_na;
reg mr_fail_be;
longint mr_a3;
longint mr_ov3l;
integer mr_class_words;
integer mr_ndl;
integer mr_nbl;
integer mr_ndw;
integer mr_nbw;
reg mr_full;
integer mr_pm;
integer mr_xf_new;
integer mr_xh_new;
reg mr_cc;
longint mr_uw;
longint mr_ul;
longint mr_er;
longint mr_uo;
longint mr_sup;
longint mr_k;
integer mr_scan_from;
integer mr_nt;
integer mr_cuto;
longint mr_wc;
longint mr_sw;
longint mr_sp;
reg mr_lap_end;
integer mr_overflow;
integer mr_faults;
reg mr_lm[0:MDL_NALLOC-1];
reg mr_lz[0:MDL_NALLOC-1];
longint mr_lr[0:MDL_NALLOC-1];
longint mr_credit[0:MDL_NALLOC-1];
longint mr_d1[0:MDL_NALLOC-1];
longint mr_wn[0:MDL_NALLOC-1];
integer mr_every_grant[0:MDL_NALLOC-1];
integer mr_lap_grant[0:MDL_NALLOC-1];

// per-ONU want RAM of the job
longint mr_ws_na[0:MDL_NONU-1];
longint mr_ws_be[0:MDL_NONU-1];
longint mr_wl_na[0:MDL_NONU-1];
longint mr_wl_be[0:MDL_NONU-1];
integer mr_nd_na[0:MDL_NONU-1];
integer mr_nd_be[0:MDL_NONU-1];
integer mr_prf[0:MDL_NONU-1];
reg mr_mem[0:MDL_NONU-1];

// working values of one job
integer mr_job_kind[0:MDL_NALLOC-1];
reg mr_job_lim[0:MDL_NALLOC-1];
reg mr_count_cut;
longint mr_ov;
longint mr_ov3;

// Port and entry state packed into one vector each, so that a caller that keeps the state of
// several ports between jobs copies it without naming every field.
localparam integer MR_PORT_W = 3 + 3 + 3 + 1 + 1 + 16 + 22 + 8 + 9 + 1 + 30 + 30;
localparam integer MR_ENTRY_W = 3;

function automatic [MR_PORT_W-1:0] mr_port_pack(input integer k);
  reg [2:0] e;
  reg [2:0] xf;
  reg [2:0] xh;
  reg [15:0] rf;
  reg [21:0] ra;
  reg [7:0] ls;
  reg [8:0] ld;
  reg [29:0] qn;
  reg [29:0] qb;
  begin
    e = mr_e[k];
    xf = mr_xf[k];
    xh = mr_xh[k];
    rf = mr_rf[k];
    ra = mr_ra[k];
    ls = mr_ls[k];
    ld = mr_ld[k];
    qn = mr_qn[k];
    qb = mr_qb[k];
    mr_port_pack = {e, xf, xh, mr_rv[k], mr_rb[k][0], rf, ra, ls, ld, mr_cut[k], qn, qb};
  end
endfunction

task automatic mr_port_unpack(input integer k, input [MR_PORT_W-1:0] value);
  begin
    mr_e[k] = value[126:124];
    mr_xf[k] = value[123:121];
    mr_xh[k] = value[120:118];
    mr_rv[k] = value[117];
    mr_rb[k] = value[116];
    mr_rf[k] = value[115:100];
    mr_ra[k] = value[99:78];
    mr_ls[k] = value[77:70];
    mr_ld[k] = value[69:61];
    mr_cut[k] = value[60];
    mr_qn[k] = value[59:30];
    mr_qb[k] = value[29:0];
    mr_lap[k] = mr_ld[k] < MDL_NONU;
  end
endtask

function automatic [MR_ENTRY_W-1:0] mr_entry_pack(input integer k, input integer i);
  mr_entry_pack = {mr_lim[k*MDL_NALLOC+i], mr_kind[k*MDL_NALLOC+i][1:0]};
endfunction

task automatic mr_entry_unpack(input integer k, input integer i, input [MR_ENTRY_W-1:0] value);
  begin
    mr_kind[k*MDL_NALLOC+i] = value[1:0];
    mr_lim[k*MDL_NALLOC+i] = value[2];
  end
endtask

// clear every rounds state copy, as after reset
task automatic mr_reset_state;
  integer i;
  begin
    for (i = 0; i < 2; i = i + 1) begin
      mr_e[i] = 0;
      mr_xf[i] = 0;
      mr_xh[i] = 0;
      mr_rv[i] = 1'b0;
      mr_rb[i] = 0;
      mr_rf[i] = 0;
      mr_ra[i] = 0;
      mr_ls[i] = 0;
      mr_ld[i] = 0;
      mr_cut[i] = 1'b0;
      mr_qn[i] = 0;
      mr_qb[i] = 0;
      mr_lap[i] = 1'b1;
    end
    for (i = 0; i < 2 * MDL_NALLOC; i = i + 1) begin
      mr_kind[i] = MR_NONE;
      mr_lim[i] = 1'b0;
    end
  end
endtask

// restoring divider, one quotient bit per step
task automatic mr_divide(input longint numerator, input longint divisor, input integer bits,
                         output longint quotient);
  integer k;
  longint partial;
  begin
    quotient = 0;
    partial = 0;
    for (k = 62; k >= 0; k = k - 1) begin
      partial = (partial << 1) | ((numerator >>> k) & 1);
      quotient = quotient << 1;
      if (partial >= divisor) begin
        partial = partial - divisor;
        quotient = quotient | 1;
      end
    end
    if (quotient > (64'sd1 <<< bits) - 1) begin
      mr_faults = mr_faults + 1;
      quotient = (64'sd1 <<< bits) - 1;
    end
  end
endtask

// lap position of an ONU, its index with the address bits reversed, and the ONU at a position
function automatic integer mr_lp(input integer value);
  integer k;
  integer bits;
  begin
    bits = 0;
    while ((1 << bits) < MDL_NONU) bits = bits + 1;
    mr_lp = 0;
    for (k = 0; k < bits; k = k + 1) if ((value >> k) & 1) mr_lp = mr_lp | (1 << (bits - 1 - k));
  end
endfunction

// whole words and fraction of a value in 1/256 word
function automatic longint mr_wh(input longint value);
  mr_wh = (value < 0) ? 0 : (value >>> 8);
endfunction

function automatic longint mr_frac(input longint value);
  mr_frac = value & 255;
endfunction

function automatic longint mr_lmin(input longint a, input longint b);
  mr_lmin = (a < b) ? a : b;
endfunction

function automatic longint mr_lmax(input longint a, input longint b);
  mr_lmax = (a > b) ? a : b;
endfunction

// read the rule option once
task automatic mr_read_options;
  if (!mr_options_read) begin
    mr_split = MR_SPLIT_DEFAULT;
    void'($value$plusargs("split_words=%d", mr_split));
    mr_options_read = 1'b1;
  end
endtask

// Count a value outside its width as a fault. The rules keep every value inside its width, so a
// count above zero is a fault of the rules or of the model.
task automatic mr_width(input longint value, input longint low, input longint high);
  if (value < low || value > high) mr_faults = mr_faults + 1;
endtask

// excess words per frame of an entry
function automatic longint mr_mx(input integer i);
  mr_mx = ma_max(ma_f_max(i) - ma_f_fixed(i) - ma_f_assured(i), 0);
endfunction

function automatic bit mr_sharing(input integer i);
  mr_sharing = ma_f_valid(i) && (ma_f_class(i) == 2 || ma_f_class(i) == 3) && ma_f_weight(i) != 0;
endfunction

// whether the next map job starts a round, for the window check of that job
function automatic bit mr_job_starts_round;
  integer src;
  integer distance;
  begin
    src = ma_apply ? 1 : 0;
    distance = (ma_frame - mr_rf[src]) & 65535;
    mr_job_starts_round = !(mr_rv[src] && mr_rb[src] == ma_bank && distance < (1 << mr_e[src]));
  end
endfunction

// grant through the guard and count the overheads that it charges
task automatic mr_grant(input integer i, input longint want, output integer granted);
  integer words_before;
  bit cut;
  begin
    words_before = ma_cl;
    mr_count_cut = want > 0 && (ma_gl < ((ma_reg[i] == 0) ? 1 : 0) || ma_bl < (ma_open[ma_f_onu(i)] ? 0 : 1));
    ma_guard(i, want, granted, cut);
    if (words_before - ma_cl - granted > 0) begin
      mr_ov = mr_ov + (words_before - ma_cl - granted);
    end
  end
endtask

// want scaled by the shortfall fraction
function automatic longint mr_scale(input longint want);
  mr_scale = (want * mr_k) >>> 16;
endfunction

// want of one class of an ONU in the frame, its limited part unscaled
function automatic longint mr_onu_want(input longint want, input longint limited);
  mr_onu_want = limited + mr_scale(want - limited);
endfunction

// Quanta of a round's first job, non-assured first. A class whose limits do not fit its
// pool shares by weight over all its lap entries, limited ones included, and a failed non-assured
// class leaves best effort nothing.
task automatic mr_rounds_quanta(input integer src, output longint new_qn, output longint new_qb);
  longint a2;
  longint a3;
  longint n3;
  begin
    new_qn = mr_qn[src];
    new_qb = mr_qb[src];

    // non-assured share of the pool
    a2 = mr_pool + 256 * mr_lt_be;
    mr_fail_na = a2 < 0;
    n3 = 0;
    if (!mr_fail_na) begin
      mr_width(a2, 0, (64'sd1 <<< 30) - 1);
      n3 = a2;
      if (mr_w_na > 0) begin
        mr_divide(a2, mr_w_na, MR_Q_W, new_qn);
        n3 = a2 - mr_w_na * new_qn;
      end
    end else begin
      new_qn = 0;
      if (mr_w_na + mr_wm_na > 0)
        mr_divide(mr_lmax(a2 + 256 * mr_lt_na, 0), mr_w_na + mr_wm_na, MR_Q_W, new_qn);
    end

    // best-effort share of what non-assured leaves, less the overheads of the ONUs that only it opens
    a3 = n3 - 256 * mr_rx - 256 * mr_lt_be;
    mr_a3 = a3;
    mr_fail_be = a3 < 0;
    if (!mr_fail_be && mr_w_be > 0) begin
      mr_divide(a3, mr_w_be, MR_Q_W, new_qb);
    end else if (!mr_fail_be) begin
      if (mr_w_na > 0) new_qb = 0;
    end else begin
      new_qb = 0;
      if (mr_w_be + mr_wm_be > 0)
        mr_divide(mr_lmax(a3 + 256 * mr_lt_be, 0), mr_w_be + mr_wm_be, MR_Q_W, new_qb);
    end
  end
endtask

// one map job in rounds: passes 2 to 4 and the new port state
task automatic mr_rounds_job(input integer src);
  integer i;
  integer j;
  integer o;
  integer e;
  integer class_code;
  integer distance;
  integer period;
  integer new_r2;
  integer rf;
  integer ls;
  integer ld;
  integer kind;
  integer granted;
  integer position;
  integer nb;
  integer nd;
  integer ec;
  integer k;
  integer ndx;
  integer nbx;
  integer ef;
  integer eh;
  integer gr;
  integer br;
  integer gw;
  integer bw;
  integer cd_na;
  integer cd_be;
  integer dc;
  integer ncycle;
  longint cw_na;
  longint cw_be;
  longint lw;
  longint mw;
  longint ohc;
  longint want;
  longint crp;
  longint lr;
  longint mx;
  longint quantum;
  longint d0;
  longint dz[0:MDL_NALLOC-1];
  longint new_qn;
  longint new_qb;
  longint new_ra;
  longint lc;
  longint s_na;
  longint s_be;
  longint ov_before;
  bit every;
  bit lim;
  bit cut;
  begin
    mr_read_options;
    mr_faults = 0;
    mr_overflow = 0;
    mr_ov = 0;
    if (!mr_reserve_read) begin
      mr_reserve = MR_RESERVE_DEFAULT;
      void'($value$plusargs("share_reserve=%d", mr_reserve));
      mr_reserve_read = 1'b1;
    end
    ncycle = ma_pcfg[LR_PCFG_DBA_LSB+:4];

    // a window belongs only to a round's first map
    if (ma_nw > 0 && !mr_job_starts_round()) mr_faults = mr_faults + 1;

    // round start and the job's exponent
    distance = (ma_frame - mr_rf[src]) & 65535;
    mr_round_start = !(mr_rv[src] && mr_rb[src] == ma_bank && distance < (1 << mr_e[src]));
    mr_ej = mr_e[src];
    rf = mr_rf[src];
    if (mr_round_start) begin
      if (mr_xf[src] > mr_e[src] && ma_frame % (1 << (mr_e[src] + 1)) == 0) mr_ej = mr_e[src] + 1;
      if (mr_xf[src] < mr_e[src] && mr_xh[src] < mr_e[src] && ma_frame % (1 << mr_e[src]) == 0) mr_ej = mr_xh[src];
      rf = ma_frame - (ma_frame % (1 << mr_ej));
    end
    mr_ontime = mr_round_start && mr_rv[src] && mr_rb[src] == ma_bank && distance == (1 << mr_e[src]) &&
        ma_frame % (1 << mr_ej) == 0;
    period = 1 << mr_ej;
    mr_fl = period - ((ma_frame - rf) & 65535);

    // lap position of the job
    if (mr_round_start) begin
      ls = (mr_ls[src] + mr_ld[src]) % MDL_NONU;
      ld = 0;
    end else begin
      ls = mr_ls[src];
      ld = mr_ld[src];
    end
    mr_scan_from = (ls + ld) % MDL_NONU;

    for (o = 0; o < MDL_NONU; o = o + 1) begin
      mr_ws_na[o] = 0;
      mr_ws_be[o] = 0;
      mr_wl_na[o] = 0;
      mr_wl_be[o] = 0;
      mr_nd_na[o] = 0;
      mr_nd_be[o] = 0;
      mr_prf[o] = 0;
      mr_mem[o] = 1'b0;
    end

    // pass 2, grants, sharing terms and, in a round's first job, the kinds and pool terms
    new_r2 = -1;
    mr_w_na = 0;
    mr_w_be = 0;
    mr_ds = 0;
    mr_ct = 0;
    mr_lt = 0;
    mr_lt_na = 0;
    mr_lt_be = 0;
    mr_wm_na = 0;
    mr_wm_be = 0;
    mr_fail_na = 1'b0;
    mr_fail_be = 1'b0;
    mr_a3 = 0;
    mr_pm = 0;
    for (j = 0; j < MDL_NALLOC; j = j + 1) begin
      i = (ma_r2[src] + j) % MDL_NALLOC;
      mr_lm[i] = 1'b0;
      mr_lz[i] = 1'b0;
      mr_lr[i] = 0;
      mr_credit[i] = 0;
      mr_d1[i] = 0;
      mr_wn[i] = 0;
      mr_every_grant[i] = 0;
      mr_lap_grant[i] = 0;
      dz[i] = 0;
      kind = MR_NONE;
      if (ma_f_valid(i)) begin
        ma_pass2_grant(i, src, cut);
        if (cut && new_r2 < 0) new_r2 = i;
      end
      if (mr_sharing(i)) begin
        class_code = ma_f_class(i);
        o = ma_f_onu(i);
        d0 = ma_def[src*MDL_NALLOC+i] - 256 * ma_pg[i];
        if (d0 < MR_DEF_MIN) d0 = MR_DEF_MIN;
        if (d0 > MR_DEF_MAX) d0 = MR_DEF_MAX;
        mx = mr_mx(i);
        lr = mr_lmin(ma_dl[i], mx * ncycle);
        mr_width(lr, 0, 65535);
        mr_lr[i] = lr;
        dz[i] = (mr_round_start && lr == 0) ? mr_frac(d0) : d0;
        if (ma_limit[i] > 0 && !ma_f_tm(i) && ma_f_poll(i) != 0 && (mr_pm == 0 || ma_f_poll(i) < mr_pm))
          mr_pm = ma_f_poll(i);
        if (mr_round_start) begin
          quantum = (class_code == 2) ? mr_qn[src] : mr_qb[src];
          crp = ma_f_weight(i) * quantum;
          mr_width(crp, 0, (64'sd1 <<< 38) - 1);
          if (lr == 0) begin
            kind = MR_NONE;
          end else if (dz[i] >= (64'sd1 <<< 23)) begin
            kind = MR_LAP;
            mr_lz[i] = 1'b1;
          end else if (256 * ma_dl[i] < crp && ma_dl[i] <= mx * ncycle) begin
            kind = MR_LAP;
            mr_lm[i] = 1'b1;
          end else if (256 * mx * period < crp && period > 1 && ma_dl[i] < mx * period && ma_dl[i] < 65535) begin
            kind = MR_CAP;
            mr_lm[i] = 1'b1;
            mr_ct = mr_ct + ma_dl[i];
          end else if (256 * mx * period < crp && period > 1) begin
            kind = MR_CAP;
            mr_ct = mr_ct + period * mr_lmin(mx, lr);
          end else if (256 * mx * period < crp) begin
            kind = MR_LAP;
            mr_lm[i] = 1'b1;
          end else if (crp > 256 * mx * ncycle || crp >= (64'sd1 <<< 23)) begin
            kind = MR_BIG;
            if (class_code == 2) mr_w_na = mr_w_na + ma_f_weight(i);
            else mr_w_be = mr_w_be + ma_f_weight(i);
          end else begin
            kind = MR_LAP;
            if (class_code == 2) mr_w_na = mr_w_na + ma_f_weight(i);
            else mr_w_be = mr_w_be + ma_f_weight(i);
          end

          // limits and limited weight of each class
          if (kind == MR_LAP && mr_lm[i]) begin
            lc = mr_lmin(mr_lmin(lr, period * mx), 32767);
            mr_lt = mr_lt + lc;
            if (class_code == 2) begin
              mr_lt_na = mr_lt_na + lc;
              mr_wm_na = mr_wm_na + ma_f_weight(i);
            end else begin
              mr_lt_be = mr_lt_be + lc;
              mr_wm_be = mr_wm_be + ma_f_weight(i);
            end
          end
          // take whole words off the pool and lend the fractions that no lap pays yet
          mr_ds = mr_ds + dz[i] - mr_frac(dz[i]);
        end else begin
          kind = mr_kind[src*MDL_NALLOC+i];
        end

        // reserve the overhead of the ONU once, in the every-frame reserve where an every-frame entry opens it
        lim = mr_round_start ? mr_lm[i] : mr_lim[src*MDL_NALLOC+i];
        every = ma_limit[i] > 0 && ((kind == MR_CAP && !lim) || kind == MR_BIG);
        if (every && !ma_open[o] && !ma_evf[o]) begin
          ma_evf[o] = 1'b1;
          ma_re = ma_re + ma_oh[ma_f_prof(i)];
          if (ma_rsv[o]) begin
            ma_rsv[o] = 1'b0;
            ma_rs = ma_rs - ma_oh[ma_f_prof(i)];
          end
          if (ma_rsv2[o]) begin
            ma_rsv2[o] = 1'b0;
            ma_rs2 = ma_rs2 - ma_oh[ma_f_prof(i)];
          end
        end
        if (ma_limit[i] > 0 && !every && !ma_open[o] && !ma_evf[o] && !ma_rsv[o]) begin
          ma_rsv[o] = 1'b1;
          ma_rs = ma_rs + ma_oh[ma_f_prof(i)];
        end
        if (ma_limit[i] > 0 && !every && class_code == 2 && !ma_open[o] && !ma_evf[o] && !ma_rsv2[o]) begin
          ma_rsv2[o] = 1'b1;
          ma_rs2 = ma_rs2 + ma_oh[ma_f_prof(i)];
        end
      end
      mr_job_kind[i] = kind;
      mr_job_lim[i] = (kind == MR_LAP || kind == MR_CAP) && (mr_round_start ? mr_lm[i] : mr_lim[src*MDL_NALLOC+i]);
    end
    if (new_r2 < 0) new_r2 = (ma_r2[src] + 1) % MDL_NALLOC;
    mr_class_words = ma_cl;

    // pool and quanta of a round's first job
    new_qn = mr_qn[src];
    new_qb = mr_qb[src];
    mr_r = 0;
    mr_rs_pool = ma_rs;
    mr_rx = 0;
    mr_pool = 0;
    if (mr_round_start) begin
      // reserve the non-assured ONUs in R and the others in the best-effort share
      if (mr_reserve != 0) begin
        mr_rs_pool = ma_rs2;
        mr_rx = ma_rs - ma_rs2;
      end
      if (mr_ontime && mr_ej >= mr_e[src]) mr_r = mr_ra[src] << (mr_ej - mr_e[src]);
      else if (mr_ontime) mr_r = mr_ra[src] >>> (mr_e[src] - mr_ej);
      else mr_r = mr_lmax(mr_fl * mr_lmax(ma_cl - ma_h, 0) - mr_rs_pool - mr_fl * ma_re, 0);
      if (mr_ontime) mr_r = mr_lmax(mr_r - mr_rs_pool - period * ma_re, 0);
      mr_width(mr_r, 0, MR_RA_MAX);
      mr_pool = 256 * mr_r - mr_ds - 256 * mr_ct - 256 * mr_lt;
      mr_rounds_quanta(src, new_qn, new_qb);
    end

    // pass 3, credits, every-frame grants, lap wants and the lap's counts
    mr_ndl = 0;
    mr_nbl = 0;
    mr_cc = 1'b0;
    mr_uw = 0;
    mr_ul = 0;
    mr_er = 0;
    mr_uo = 0;
    mr_ov3l = 0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      if (mr_sharing(i)) begin
        class_code = ma_f_class(i);
        o = ma_f_onu(i);
        kind = mr_job_kind[i];
        quantum = (class_code == 2) ? new_qn : new_qb;
        mx = mr_mx(i);
        mr_d1[i] = dz[i];

        // the new quantum can take a round credit past half the bound
        if (mr_round_start && kind == MR_LAP && !mr_lm[i] && !mr_lz[i] &&
            ma_f_weight(i) * quantum >= (64'sd1 <<< 23)) begin
          kind = MR_BIG;
          mr_job_kind[i] = MR_BIG;
        end
        if (mr_round_start && kind == MR_LAP && !mr_lz[i])
          mr_credit[i] = mr_lm[i] ? 256 * mr_lmin(mr_lmin(mr_lr[i], period * mx), 32767) : ma_f_weight(i) * quantum;

        // a limited entry of a class whose limits failed is credited by weight up to its limit
        if (mr_round_start && kind == MR_LAP && !mr_lz[i] && mr_lm[i] &&
            ((class_code == 2) ? mr_fail_na : mr_fail_be))
          mr_credit[i] = mr_lmin(mr_credit[i], ma_f_weight(i) * quantum);
        if (kind == MR_BIG) mr_credit[i] = (ma_f_weight(i) * quantum) >>> mr_ej;

        // a limited capped entry is credited its demand once, over whole words it still held
        if (mr_round_start && kind == MR_CAP && mr_job_lim[i]) begin
          mr_d1[i] = mr_lmin(mr_d1[i], mr_frac(mr_d1[i]));
          mr_credit[i] = 256 * ma_dl[i];
        end
        mr_d1[i] = mr_d1[i] + mr_credit[i];
        if (mr_d1[i] >= MR_DEF_MAX) begin
          mr_overflow = mr_overflow + 1;
          mr_faults = mr_faults + 1;
          mr_d1[i] = MR_DEF_MAX;
        end
        ma_d2[i] = mr_d1[i];
        if (kind == MR_CAP && mr_job_lim[i]) begin
          ov_before = mr_ov;
          mr_grant(i, mr_lmin(mr_lmin(mx, ma_limit[i]), mr_wh(mr_d1[i])), granted);
          mr_ov3l = mr_ov3l + mr_ov - ov_before;
          ma_d2[i] = (granted >= ma_dl[i]) ? mr_frac(mr_d1[i]) : mr_d1[i] - 256 * granted;
          mr_every_grant[i] = granted;

          // words that the later frames of the round gain as the credit drains
          mr_er = mr_er + mr_fl * granted - mr_lmin(mr_wh(mr_d1[i]), mr_fl * mx);
          if (mr_count_cut) mr_cc = 1'b1;
        end else if (kind == MR_CAP) begin
          mr_grant(i, mr_lmin(mx, ma_limit[i]), granted);
          ma_d2[i] = mr_frac(mr_d1[i]);
          mr_every_grant[i] = granted;
          if (mr_count_cut) mr_cc = 1'b1;
        end else if (kind == MR_BIG) begin
          mr_grant(i, mr_lmin(mr_lmin(mr_wh(mr_d1[i]), ma_limit[i]), mx), granted);
          ma_d2[i] = mr_frac(mr_d1[i]);
          mr_every_grant[i] = granted;
          if (mr_count_cut) mr_cc = 1'b1;
        end
        ma_exg[i] = ma_exg[i] + mr_every_grant[i];

        // lap want of an entry whose ONU the lap has not passed
        if (kind == MR_LAP && ((mr_lp(o) - ls + MDL_NONU) % MDL_NONU) >= ld)
          mr_wn[i] = mr_lmin(mr_wh(mr_d1[i]), ma_limit[i]);
        if (mr_wn[i] > 0) begin
          if (mr_ws_na[o] == 0 && mr_ws_be[o] == 0) mr_uo = mr_uo + (ma_open[o] ? 0 : ma_oh[ma_f_prof(i)]);
          if (class_code == 2) mr_ws_na[o] = mr_ws_na[o] + mr_wn[i];
          else mr_ws_be[o] = mr_ws_be[o] + mr_wn[i];
          mr_uw = mr_uw + mr_wn[i];

          // the want of a limited entry is paid unscaled
          if (mr_job_lim[i]) begin
            if (class_code == 2) mr_wl_na[o] = mr_wl_na[o] + mr_wn[i];
            else mr_wl_be[o] = mr_wl_be[o] + mr_wn[i];
            mr_ul = mr_ul + mr_wn[i];
          end
          if (ma_reg[i] == 0 && class_code == 2) mr_nd_na[o] = mr_nd_na[o] + 1;
          if (ma_reg[i] == 0 && class_code == 3) mr_nd_be[o] = mr_nd_be[o] + 1;
          mr_prf[o] = ma_f_prof(i);
        end

        // descriptors and bursts of one lap
        if (ma_limit[i] > 0 && kind != MR_CAP && kind != MR_BIG) begin
          if (ma_reg[i] == 0) mr_ndl = mr_ndl + 1;
          if (!mr_mem[o]) begin
            mr_mem[o] = 1'b1;
            if (!ma_open[o]) mr_nbl = mr_nbl + 1;
          end
        end
      end
    end

    mr_width(mr_uw, 0, (64'sd1 <<< 26) - 1);
    mr_width(mr_uo, 0, (64'sd1 <<< 17) - 1);
    mr_width(mr_ul, 0, (64'sd1 <<< 26) - 1);
    mr_width(mr_er, -(64'sd1 <<< 26), (64'sd1 <<< 26) - 1);

    mr_ov3 = mr_ov;

    // shortfall fraction
    mr_sup = mr_fl * ma_cl + mr_er - mr_uo;
    if (mr_round_start || mr_uw == 0 || mr_sup >= mr_uw) mr_k = MR_K_ONE;
    else if (mr_sup <= mr_ul) mr_k = 0;
    else mr_divide((mr_sup - mr_ul) * MR_K_ONE, mr_uw - mr_ul, 17, mr_k);

    // lap scan from the cursor over whole ONUs
    lw = ma_cl;
    gw = ma_gl;
    bw = ma_bl;
    mr_nt = 0;
    mr_cuto = -1;
    mr_wc = 0;
    mr_sp = 0;
    cw_na = 0;
    cw_be = 0;
    cd_na = 0;
    cd_be = 0;
    while (ld + mr_nt < MDL_NONU && mr_cuto < 0) begin
      o = mr_lp((ls + ld + mr_nt) % MDL_NONU);
      s_na = mr_onu_want(mr_ws_na[o], mr_wl_na[o]);
      s_be = mr_onu_want(mr_ws_be[o], mr_wl_be[o]);
      nb = ma_open[o] ? 0 : 1;
      ohc = ma_oh[mr_prf[o]] * nb;
      nd = mr_nd_na[o] + mr_nd_be[o];
      if (s_na + s_be == 0) begin
        mr_nt = mr_nt + 1;
      end else if (s_na + s_be + ohc <= lw && nd <= gw && nb <= bw) begin
        lw = lw - s_na - s_be - ohc;
        gw = gw - nd;
        bw = bw - nb;
        mr_nt = mr_nt + 1;
      end else begin
        mr_cuto = o;
        if (nb <= bw && lw > ohc) begin
          mr_wc = lw - ohc;
          mr_sp = ohc;
          dc = gw;
        end else begin
          mr_wc = 0;
          mr_sp = lw;
          dc = 0;
        end
        if (s_na <= mr_wc && mr_nd_na[o] <= dc) begin
          cw_na = s_na;
          cd_na = mr_nd_na[o];
          cw_be = mr_wc - s_na;
          cd_be = dc - mr_nd_na[o];
        end else begin
          cw_na = mr_wc;
          cd_na = dc;
          cw_be = 0;
          cd_be = 0;
        end
      end
    end
    mr_lap_end = (ld < MDL_NONU) && (ld + mr_nt == MDL_NONU);

    // walk on with the words alone for what a whole frame of lap words would need
    mw = ma_cl;
    mr_ndw = 0;
    mr_nbw = 0;
    mr_full = 1'b0;
    for (k = 0; ld + k < MDL_NONU && !mr_full; k = k + 1) begin
      o = mr_lp((ls + ld + k) % MDL_NONU);
      s_na = mr_onu_want(mr_ws_na[o], mr_wl_na[o]);
      s_be = mr_onu_want(mr_ws_be[o], mr_wl_be[o]);
      nb = ma_open[o] ? 0 : 1;
      ohc = ma_oh[mr_prf[o]] * nb;
      if (s_na + s_be > 0 && s_na + s_be + ohc > mw) begin
        mr_full = 1'b1;
      end else if (s_na + s_be > 0) begin
        mw = mw - s_na - s_be - ohc;
        mr_ndw = mr_ndw + mr_nd_na[o] + mr_nd_be[o];
        mr_nbw = mr_nbw + nb;
      end
    end

    // period that this map asks for
    gr = ma_max(ma_gl + 2 * ma_nw - 1, 0);
    br = ma_max(ma_bl + 2 * ma_nw - 1, 0);
    ndx = mr_full ? ma_max(mr_ndl, period * mr_ndw) : mr_ndl;
    nbx = mr_full ? ma_max(mr_nbl, period * mr_nbw) : mr_nbl;
    ef = 6;
    eh = 6;
    for (e = 6; e >= 0; e = e - 1) begin
      if (ndx <= (1 << e) * gr && nbx <= (1 << e) * br) ef = e;
      if (2 * ndx <= (1 << e) * gr && 2 * nbx <= (1 << e) * br) eh = e;
    end
    ec = 6;
    if (mr_pm != 0) begin
      ec = 0;
      while (ec < 6 && (2 << ec) <= mr_pm) ec = ec + 1;
    end
    if (mr_round_start) begin
      mr_xf_new = ma_max((mr_xf[src] > mr_ej) ? mr_xf[src] : 0, ef);
      mr_xh_new = eh;
    end else begin
      mr_xf_new = ma_max(mr_xf[src], ef);
      mr_xh_new = ma_max(mr_xh[src], eh);
    end

    // A class with weight whose pool, the carried whole words apart, is below its weight asks for a
    // longer round. Best effort beside non-assured with weight is left out, because its quantum is
    // zero whenever non-assured takes the pool.
    if (mr_round_start &&
        ((mr_w_na > 0 && mr_pool + 256 * mr_lt_be + mr_ds < mr_w_na) ||
         (mr_w_na == 0 && mr_w_be > 0 && mr_a3 + mr_ds < mr_w_be))) begin
      mr_xf_new = ma_max(mr_xf_new, mr_ej + 1);
      mr_xh_new = ma_max(mr_xh_new, mr_ej + 1);
    end

    // keep the period where half of it would leave a class with weight a zero quantum
    if (mr_round_start &&
        ((mr_w_na > 0 && !mr_fail_na && new_qn < 2) ||
         (mr_w_na == 0 && mr_w_be > 0 && mr_a3 < 256 * (mr_rx + mr_lt_be) + 2 * mr_w_be)))
      mr_xh_new = ma_max(mr_xh_new, mr_ej);
    mr_xf_new = ma_min(mr_xf_new, ec);
    mr_xh_new = ma_min(mr_xh_new, ec);

    // pass 4, lap grants in index order, then the entry state and the records
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      if (mr_sharing(i) && mr_job_kind[i] == MR_LAP) begin
        class_code = ma_f_class(i);
        o = ma_f_onu(i);
        position = (mr_lp(o) - ls - ld + 2 * MDL_NONU) % MDL_NONU;
        want = mr_job_lim[i] ? mr_wn[i] : mr_scale(mr_wn[i]);
        nd = (ma_reg[i] == 0) ? 1 : 0;
        if (position >= mr_nt && o != mr_cuto) want = 0;
        else if (position >= mr_nt && class_code == 2) want = (cd_na >= nd) ? mr_lmin(want, cw_na) : 0;
        else if (position >= mr_nt) want = (cd_be >= nd) ? mr_lmin(want, cw_be) : 0;
        mr_grant(i, want, granted);
        if (o == mr_cuto && granted > 0 && class_code == 2) begin
          cw_na = cw_na - granted;
          cd_na = cd_na - nd;
        end
        if (o == mr_cuto && granted > 0 && class_code == 3) begin
          cw_be = cw_be - granted;
          cd_be = cd_be - nd;
        end
        if (position < mr_nt || o == mr_cuto)
          ma_d2[i] = (granted == ma_limit[i]) ? mr_frac(mr_d1[i]) : mr_d1[i] - 256 * granted;
        mr_lap_grant[i] = granted;
        ma_exg[i] = ma_exg[i] + granted;
      end
    end
    ma_gr_count = 0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      ma_owed2[i] = 1'b0;
      if (!mr_sharing(i)) ma_d2[i] = 0;
      mr_width(ma_d2[i], MR_DEF_MIN, MR_DEF_MAX);
      mr_kind[i] = mr_kind[src*MDL_NALLOC+i];
      mr_kind[MDL_NALLOC+i] = mr_job_kind[i];
      mr_lim[i] = mr_lim[src*MDL_NALLOC+i];
      mr_lim[MDL_NALLOC+i] = mr_job_lim[i];
      ma_pass4_entry(i, src);
    end

    // words of the round so far
    // Take off what the split cost instead of H in a frame of a longer round where H is over 1% of
    // the words, because a later frame spreads a short lap and a small frame loses H in every frame.
    mr_width(mr_sp, 0, 65535);
    if (mr_split != 0 && mr_ej > 0 && 100 * ma_h > mr_class_words)
      mr_sw = mr_class_words - mr_ov3l - mr_sp - (mr_cc ? ma_cl : 0);
    else
      mr_sw = mr_class_words - mr_ov3l - ma_h - (mr_cc ? ma_cl : 0);
    new_ra = (mr_round_start ? 0 : mr_ra[src]) + mr_lmax(mr_sw, 0);
    if (new_ra > MR_RA_MAX) new_ra = MR_RA_MAX;

    // port state
    ma_r2[0] = ma_r2[src];
    ma_r2[1] = new_r2;
    ma_r3[0] = ma_r3[src];
    ma_r3[1] = ma_r3[src];
    ma_r4[0] = ma_r4[src];
    ma_r4[1] = ma_r4[src];
    mr_e[0] = mr_e[src];
    mr_xf[0] = mr_xf[src];
    mr_xh[0] = mr_xh[src];
    mr_rv[0] = mr_rv[src];
    mr_rb[0] = mr_rb[src];
    mr_rf[0] = mr_rf[src];
    mr_ra[0] = mr_ra[src];
    mr_ls[0] = mr_ls[src];
    mr_ld[0] = mr_ld[src];
    mr_cut[0] = mr_cut[src];
    mr_qn[0] = mr_qn[src];
    mr_qb[0] = mr_qb[src];
    mr_e[1] = mr_ej;
    mr_xf[1] = mr_xf_new;
    mr_xh[1] = mr_xh_new;
    mr_rv[1] = 1'b1;
    mr_rb[1] = ma_bank;
    mr_rf[1] = rf;
    mr_ra[1] = new_ra;
    mr_ls[1] = ls;
    mr_ld[1] = ld + mr_nt;
    mr_cut[1] = (mr_cuto >= 0) && (mr_wc > 0);
    mr_qn[1] = new_qn;
    mr_qb[1] = new_qb;
    mr_lap[0] = mr_ld[0] < MDL_NONU;
    mr_lap[1] = mr_ld[1] < MDL_NONU;
  end
endtask
