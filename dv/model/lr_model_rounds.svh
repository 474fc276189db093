// Sharing in rounds
//
// Included by lr_model_asg.svh after its own declarations.

// port state, copy 0 base and copy 1 pending
integer mr_e[0:1];
integer mr_e_target[0:1];
longint mr_qn[0:1];
longint mr_qb[0:1];
longint mr_r[0:1];
longint mr_sum[0:1];
integer mr_cursor[0:1];
integer mr_start[0:1];
reg mr_lap[0:1];

// entry state, copy 0 base and copy 1 pending
reg mr_paid[0:2*MDL_NALLOC-1];

// job outputs
reg mr_round_start;
reg mr_lap_end;
integer mr_frame_period;
integer mr_class_words;
integer mr_lap_words;
integer mr_shared;
integer mr_scan_from;
integer mr_scan_to;
integer mr_scan_taken;
integer mr_scan_walked;
longint mr_credit[0:MDL_NALLOC-1];
integer mr_lap_grant[0:MDL_NALLOC-1];
reg mr_active[0:MDL_NALLOC-1];
reg mr_every[0:MDL_NALLOC-1];
integer mr_overflow;

// working values of one job
integer mr_want_na[0:MDL_NONU-1];
integer mr_want_be[0:MDL_NONU-1];
reg mr_sharing_onu[0:MDL_NONU-1];
integer mr_onu_desc[0:MDL_NONU-1];
reg mr_taken[0:MDL_NONU-1];
integer mr_cut_onu;
integer mr_cut_words;

// widths of the rounds values
localparam integer MR_Q_W = 30;
localparam integer MR_DEF_MAX = (1 << 24) - 1;

// clear every rounds state copy, as after reset
task automatic mr_reset_state;
  integer i;
  begin
    for (i = 0; i < 2; i = i + 1) begin
      mr_e[i] = 0;
      mr_e_target[i] = 0;
      mr_qn[i] = 0;
      mr_qb[i] = 0;
      mr_r[i] = 0;
      mr_sum[i] = 0;
      mr_cursor[i] = 0;
      mr_start[i] = 0;
      mr_lap[i] = 1'b0;
    end
    for (i = 0; i < 2 * MDL_NALLOC; i = i + 1) mr_paid[i] = 1'b0;
  end
endtask

// Port and entry state packed into one vector each, so that a caller that keeps the state of
// several ports between jobs copies it without naming every field.
localparam integer MR_PORT_FIELDS = 9;
localparam integer MR_PORT_W = 64 * MR_PORT_FIELDS;
localparam integer MR_ENTRY_W = 1;

function automatic [MR_PORT_W-1:0] mr_port_pack(input integer k);
  begin
    mr_port_pack = {longint'(mr_e[k]), longint'(mr_e_target[k]), mr_qn[k], mr_qb[k], mr_r[k], mr_sum[k],
                    longint'(mr_cursor[k]), longint'(mr_start[k]), longint'(mr_lap[k])};
  end
endfunction

task automatic mr_port_unpack(input integer k, input [MR_PORT_W-1:0] value);
  begin
    mr_e[k] = value[8*64+:32];
    mr_e_target[k] = value[7*64+:32];
    mr_qn[k] = value[6*64+:64];
    mr_qb[k] = value[5*64+:64];
    mr_r[k] = value[4*64+:64];
    mr_sum[k] = value[3*64+:64];
    mr_cursor[k] = value[2*64+:32];
    mr_start[k] = value[1*64+:32];
    mr_lap[k] = value[0];
  end
endtask

function automatic [MR_ENTRY_W-1:0] mr_entry_pack(input integer k, input integer i);
  mr_entry_pack = mr_paid[k*MDL_NALLOC+i];
endfunction

task automatic mr_entry_unpack(input integer k, input integer i, input [MR_ENTRY_W-1:0] value);
  mr_paid[k*MDL_NALLOC+i] = value[0];
endtask

// restoring divider, one quotient bit per step, quotient of MR_Q_W bits
task automatic mr_divide(input longint numerator, input longint divisor, output longint quotient);
  integer k;
  longint partial;
  begin
    quotient = 0;
    partial = 0;
    for (k = 63; k >= 0; k = k - 1) begin
      partial = (partial << 1) | ((numerator >>> k) & 1);
      quotient = quotient << 1;
      if (partial >= divisor) begin
        partial = partial - divisor;
        quotient = quotient | 1;
      end
    end
    if (quotient > (64'sd1 <<< MR_Q_W) - 1) quotient = (64'sd1 <<< MR_Q_W) - 1;
  end
endtask

// Hold a deficit in its 16.8 bound and count every value that passes it, because the rules keep
// every deficit below the bound and a value past it is a fault of the rules or of the model.
function automatic longint mr_bound(input longint value);
  begin
    if (value < 0 || value > MR_DEF_MAX) mr_overflow = mr_overflow + 1;
    if (value < 0) mr_bound = 0;
    else if (value > MR_DEF_MAX) mr_bound = MR_DEF_MAX;
    else mr_bound = value;
  end
endfunction

// one map job in rounds: passes 2 to 4 and the new port state
task automatic mr_rounds_job(input integer src);
  integer i;
  integer j;
  integer o;
  integer class_code;
  integer period;
  integer new_period;
  integer lap_words;
  integer lap_desc;
  integer lap_bursts;
  integer onu_cost;
  integer want;
  integer granted;
  integer left;
  integer nsh;
  integer new_r2;
  integer new_cursor;
  integer new_start;
  integer new_e;
  integer new_target;
  integer need;
  integer e;
  integer w_na;
  integer w_be;
  longint pool;
  longint held;
  longint limited;
  longint new_qn;
  longint new_qb;
  longint new_r;
  longint new_sum;
  longint deficit;
  reg new_lap;
  reg start;
  bit cut;
  begin
    period = 1 << mr_e[src];
    start = ((ma_frame % period) == 0);
    new_e = mr_e[src];
    if (start && (ma_frame % (1 << mr_e_target[src])) == 0) new_e = mr_e_target[src];
    new_period = 1 << new_e;
    if (start) period = new_period;
    mr_round_start = start;
    mr_frame_period = period;
    mr_lap_end = 1'b0;
    mr_overflow = 0;
    for (o = 0; o < MDL_NONU; o = o + 1) begin
      mr_want_na[o] = 0;
      mr_want_be[o] = 0;
      mr_sharing_onu[o] = 1'b0;
      mr_onu_desc[o] = 0;
      mr_taken[o] = 1'b0;
    end

    // pass 2, assured and poll grants, weight sums of the round
    new_r2 = -1;
    nsh = 0;
    w_na = 0;
    w_be = 0;
    held = 0;
    limited = 0;
    for (j = 0; j < MDL_NALLOC; j = j + 1) begin
      i = (ma_r2[src] + j) % MDL_NALLOC;
      mr_active[i] = 1'b0;
      mr_credit[i] = 0;
      mr_lap_grant[i] = 0;
      mr_every[i] = 1'b0;
      if (ma_f_valid(i)) begin
        ma_pass2_grant(i, src, cut);
        if (cut && new_r2 < 0) new_r2 = i;
        class_code = ma_f_class(i);
        if (ma_limit[i] > 0) begin
          mr_active[i] = 1'b1;
          nsh = nsh + 1;
          mr_sharing_onu[ma_f_onu(i)] = 1'b1;
          held = held + ma_def[src*MDL_NALLOC+i];
          if (class_code == 2) w_na = w_na + ma_f_weight(i);
          else w_be = w_be + ma_f_weight(i);
        end
      end
    end
    if (new_r2 < 0) new_r2 = (ma_r2[src] + 1) % MDL_NALLOC;

    // class words of the frame and their sharing words
    mr_class_words = ma_max(ma_cl, 0);
    new_sum = start ? 0 : mr_sum[src];
    new_sum = new_sum + ma_max(ma_cl - ma_h, 0);

    // quanta of a round's first frame
    new_qn = mr_qn[src];
    new_qb = mr_qb[src];
    new_r = mr_r[src];
    if (start) begin
      new_r = mr_sum[src] * new_period / (1 << mr_e[src]);
      pool = new_r * 256 - held - limited;
      if (pool < 0) pool = 0;
      if (w_na != 0) mr_divide(pool, w_na, new_qn);
      pool = pool - w_na * new_qn;
      if (w_be != 0) mr_divide(pool, w_be, new_qb);
    end

    // pass 3, round credit and the wants of every ONU
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      ma_d2[i] = ma_def[src*MDL_NALLOC+i];
      if (mr_active[i]) begin
        class_code = ma_f_class(i);
        if (start) mr_credit[i] = ma_f_weight(i) * ((class_code == 2) ? new_qn : new_qb);
        ma_d2[i] = mr_bound(ma_d2[i] + mr_credit[i]);
        want = ma_min(ma_d2[i] >>> 8, ma_limit[i]);
        o = ma_f_onu(i);
        if (class_code == 2) mr_want_na[o] = mr_want_na[o] + want;
        else mr_want_be[o] = mr_want_be[o] + want;
        if (want > 0 && ma_reg[i] == 0) mr_onu_desc[o] = mr_onu_desc[o] + 1;
      end
    end

    // lap scan from the cursor over whole ONUs
    new_lap = start ? 1'b1 : mr_lap[src];
    new_start = start ? mr_cursor[src] : mr_start[src];
    new_cursor = mr_cursor[src];
    lap_words = ma_max(ma_cl - ma_rs, 0);
    lap_desc = ma_gl;
    lap_bursts = ma_bl;
    mr_lap_words = lap_words;
    mr_scan_from = new_cursor;
    mr_scan_taken = 0;
    mr_scan_walked = 0;
    mr_cut_onu = -1;
    mr_cut_words = 0;
    for (j = 0; j < MDL_NONU && new_lap && mr_cut_onu < 0; j = j + 1) begin
      o = (mr_cursor[src] + j) % MDL_NONU;
      if (j > 0 && o == new_start) begin
        new_lap = 1'b0;
        mr_lap_end = 1'b1;
      end else if (mr_want_na[o] + mr_want_be[o] > 0) begin
        onu_cost = ma_open[o] ? 0 : ma_h;
        need = mr_onu_desc[o];
        if (mr_want_na[o] + mr_want_be[o] + onu_cost <= lap_words && need <= lap_desc &&
            (ma_open[o] || lap_bursts > 0)) begin
          mr_taken[o] = 1'b1;
          lap_words = lap_words - mr_want_na[o] - mr_want_be[o] - onu_cost;
          lap_desc = lap_desc - need;
          if (!ma_open[o]) lap_bursts = lap_bursts - 1;
          mr_scan_taken = mr_scan_taken + 1;
          mr_scan_walked = mr_scan_walked + 1;
          new_cursor = (o + 1) % MDL_NONU;
        end else begin
          mr_cut_onu = o;
          mr_cut_words = ma_max(lap_words - onu_cost, 0);
          new_cursor = o;
        end
      end else begin
        mr_scan_walked = mr_scan_walked + 1;
        new_cursor = (o + 1) % MDL_NONU;
      end
    end
    if (new_lap && mr_cut_onu < 0 && new_cursor == new_start) begin
      new_lap = 1'b0;
      mr_lap_end = 1'b1;
    end
    mr_scan_to = new_cursor;

    // pass 4, lap grants in index order, non-assured first, then state and records
    left = mr_cut_words;
    for (class_code = 2; class_code <= 3; class_code = class_code + 1) begin
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        if (mr_active[i] && ma_f_class(i) == class_code) begin
          o = ma_f_onu(i);
          want = ma_min(ma_d2[i] >>> 8, ma_limit[i]);
          if (o == mr_cut_onu) want = ma_min(want, left);
          else if (!mr_taken[o]) want = 0;
          ma_guard(i, want, granted, cut);
          if (o == mr_cut_onu) left = left - granted;
          mr_lap_grant[i] = granted;
          ma_exg[i] = ma_exg[i] + granted;
          if (granted == ma_limit[i] && mr_taken[o]) ma_d2[i] = ma_d2[i] & 255;
          else ma_d2[i] = mr_bound(ma_d2[i] - 256 * granted);
        end
      end
    end
    mr_shared = 0;
    ma_gr_count = 0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      mr_shared = mr_shared + mr_lap_grant[i];
      mr_paid[i] = mr_paid[src*MDL_NALLOC+i];
      mr_paid[MDL_NALLOC+i] = start ? 1'b0 : mr_paid[src*MDL_NALLOC+i];
      if (mr_taken[ma_f_onu(i)] && mr_active[i]) mr_paid[MDL_NALLOC+i] = 1'b1;
      ma_pass4_entry(i, src);
      if (!mr_active[i] && ma_f_valid(i) && ma_f_class(i) >= 2 && ma_f_weight(i) != 0)
        ma_def[MDL_NALLOC+i] = ma_def[i] & 255;
    end

    // period for the next aligned start, from the descriptors and bursts that this frame left
    new_target = 6;
    for (e = 6; e >= 0; e = e - 1)
    if ((nsh + (1 << e)) <= ma_max(ma_gl, 0) * (1 << e)) new_target = e;
    if (new_target < new_e && 2 * (nsh + (1 << new_target)) > ma_max(ma_gl, 0) * (1 << new_target))
      new_target = new_e;

    // port state
    ma_r2[0] = ma_r2[src];
    ma_r2[1] = new_r2;
    ma_r3[0] = ma_r3[src];
    ma_r3[1] = ma_r3[src];
    ma_r4[0] = ma_r4[src];
    ma_r4[1] = ma_r4[src];
    mr_e[0] = mr_e[src];
    mr_e_target[0] = mr_e_target[src];
    mr_qn[0] = mr_qn[src];
    mr_qb[0] = mr_qb[src];
    mr_r[0] = mr_r[src];
    mr_sum[0] = mr_sum[src];
    mr_cursor[0] = mr_cursor[src];
    mr_start[0] = mr_start[src];
    mr_lap[0] = mr_lap[src];
    mr_e[1] = new_e;
    mr_e_target[1] = new_target;
    mr_qn[1] = new_qn;
    mr_qb[1] = new_qb;
    mr_r[1] = new_r;
    mr_sum[1] = new_sum;
    mr_cursor[1] = new_cursor;
    mr_start[1] = new_start;
    mr_lap[1] = new_lap;
  end
endtask
