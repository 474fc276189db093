// Quiet-window and PLOAM request model
//
// Included inside a module body after lr_defs.vh and the assignment model. The including module
// defines MDL_NPORT, MDL_NALLOC, MDL_NGRANT and MDL_NBURST.

localparam integer MQ_DEPTH = 4;
localparam integer MQ_WAIT = 0;
localparam integer MQ_READY = 1;
localparam integer MQ_TAKEN = 2;
localparam integer MQ_EVENTS = 64;
localparam [3:0] MQ_EV_PLOAM_DROPPED = 4'd11;

// request queues of every port in push order
integer mq_w_start[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_w_len[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_w_alloc[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_w_state[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_w_cycle[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_w_count[0:MDL_NPORT-1];
integer mq_p_alloc[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_p_state[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_p_cycle[0:MDL_NPORT*MQ_DEPTH-1];
reg mq_p_planned[0:MDL_NPORT*MQ_DEPTH-1];
reg mq_p_dropped[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_p_reason[0:MDL_NPORT*MQ_DEPTH-1];
integer mq_p_count[0:MDL_NPORT-1];

// windows accepted by the last job of each port, ascending start, in qwn_win format
reg [LR_QW_MAX*LR_QWE_W-1:0] mq_win[0:MDL_NPORT-1];
integer mq_win_words[0:MDL_NPORT-1];
integer mq_win_count[0:MDL_NPORT-1];

// descriptors and bursts that the active bank's committed table leaves, set at every flip
integer mq_room_grants[0:MDL_NPORT-1];
integer mq_room_bursts[0:MDL_NPORT-1];

// PLOAM flags of the last job of each port, one per allocation
reg mq_ploam[0:MDL_NPORT*MDL_NALLOC-1];

// expected events in order of decision: code, allocation and frame tag
integer mq_ev_code[0:MDL_NPORT*MQ_EVENTS-1];
integer mq_ev_alloc[0:MDL_NPORT*MQ_EVENTS-1];
integer mq_ev_tag[0:MDL_NPORT*MQ_EVENTS-1];
integer mq_ev_aux[0:MDL_NPORT*MQ_EVENTS-1];
integer mq_ev_count[0:MDL_NPORT-1];
integer mq_rejects[0:MDL_NPORT-1];
integer mq_drops[0:MDL_NPORT-1];

// Set by a test that reads the event queue, so that these events are also offered to its model.
// Tests that offer window events themselves leave it clear.
reg mq_offer_events = 1'b0;

// window requests taken only by a job that starts a round
reg mq_windows_open = 1'b1;

// window check scratch, sorted by start
integer mq_t_start[0:LR_QW_MAX];
integer mq_t_end[0:LR_QW_MAX];
integer mq_t_alloc[0:LR_QW_MAX];
integer mq_t_count;

// clear every queue, as after reset
task automatic mq_reset;
  integer p;
  integer i;
  begin
    for (p = 0; p < MDL_NPORT; p = p + 1) begin
      mq_w_count[p] = 0;
      mq_p_count[p] = 0;
      mq_win[p] = {LR_QW_MAX * LR_QWE_W{1'b0}};
      mq_win_words[p] = 0;
      mq_win_count[p] = 0;
      mq_ev_count[p] = 0;
      mq_rejects[p] = 0;
      mq_drops[p] = 0;
      mq_room_grants[p] = MDL_NGRANT;
      mq_room_bursts[p] = MDL_NBURST;
      for (i = 0; i < MDL_NALLOC; i = i + 1) mq_ploam[p*MDL_NALLOC+i] = 1'b0;
    end
  end
endtask

// record an expected event
task automatic mq_event_aux(input integer p, input integer code, input integer alloc, input integer tag,
                            input integer aux);
  integer k;
  begin
    if (mq_ev_count[p] == MQ_EVENTS) begin
      for (k = 1; k < MQ_EVENTS; k = k + 1) begin
        mq_ev_code[p*MQ_EVENTS+k-1] = mq_ev_code[p*MQ_EVENTS+k];
        mq_ev_alloc[p*MQ_EVENTS+k-1] = mq_ev_alloc[p*MQ_EVENTS+k];
        mq_ev_tag[p*MQ_EVENTS+k-1] = mq_ev_tag[p*MQ_EVENTS+k];
        mq_ev_aux[p*MQ_EVENTS+k-1] = mq_ev_aux[p*MQ_EVENTS+k];
      end
      mq_ev_count[p] = MQ_EVENTS - 1;
    end
    mq_ev_code[p*MQ_EVENTS+mq_ev_count[p]] = code;
    mq_ev_alloc[p*MQ_EVENTS+mq_ev_count[p]] = alloc;
    mq_ev_tag[p*MQ_EVENTS+mq_ev_count[p]] = tag % 16;
    mq_ev_aux[p*MQ_EVENTS+mq_ev_count[p]] = aux;
    mq_ev_count[p] = mq_ev_count[p] + 1;
    if (mq_offer_events) evq_offer(p, code, tag, alloc, aux, 0);
  end
endtask

task automatic mq_event(input integer p, input integer code, input integer alloc, input integer tag);
  mq_event_aux(p, code, alloc, tag, 0);
endtask

// A push returns 1 when the register rules make it end with PSLVERR.
function automatic bit mq_push_window(input integer p, input integer start, input integer length,
                                      input integer alloc, input integer cycle_now);
  integer k;
  begin
    if (mq_w_count[p] >= MQ_DEPTH || length < LR_PLOAM_WORDS || start + length > LR_FRAME_WORDS ||
        alloc >= MDL_NALLOC) begin
      mq_push_window = 1'b1;
    end else begin
      k = p * MQ_DEPTH + mq_w_count[p];
      mq_w_start[k] = start;
      mq_w_len[k] = length;
      mq_w_alloc[k] = alloc;
      mq_w_state[k] = MQ_WAIT;
      mq_w_cycle[k] = cycle_now;
      mq_w_count[p] = mq_w_count[p] + 1;
      mq_push_window = 1'b0;
    end
  end
endfunction

function automatic bit mq_push_ploam(input integer p, input integer alloc, input integer cycle_now);
  integer k;
  begin
    if (mq_p_count[p] >= MQ_DEPTH || alloc >= MDL_NALLOC) begin
      mq_push_ploam = 1'b1;
    end else begin
      k = p * MQ_DEPTH + mq_p_count[p];
      mq_p_alloc[k] = alloc;
      mq_p_state[k] = MQ_WAIT;
      mq_p_cycle[k] = cycle_now;
      mq_p_count[p] = mq_p_count[p] + 1;
      mq_push_ploam = 1'b0;
    end
  end
endfunction

// REQ_STATUS of a port
function automatic [31:0] mq_status(input integer p);
  integer k;
  integer taken_windows;
  integer taken_ploam;
  reg [31:0] value;
  begin
    taken_windows = 0;
    taken_ploam = 0;
    for (k = 0; k < mq_w_count[p]; k = k + 1) if (mq_w_state[p*MQ_DEPTH+k] == MQ_TAKEN) taken_windows = taken_windows + 1;
    for (k = 0; k < mq_p_count[p]; k = k + 1) if (mq_p_state[p*MQ_DEPTH+k] == MQ_TAKEN) taken_ploam = taken_ploam + 1;
    value = 32'd0;
    value[2:0] = mq_w_count[p];
    value[6:4] = taken_windows;
    value[10:8] = mq_p_count[p];
    value[14:12] = taken_ploam;
    mq_status = value;
  end
endfunction

// A frame start makes every push of an earlier edge visible to the job.
task automatic mq_frame_start(input integer p, input integer cycle_now);
  integer k;
  begin
    for (k = 0; k < mq_w_count[p]; k = k + 1)
    if (mq_w_state[p*MQ_DEPTH+k] == MQ_WAIT && mq_w_cycle[p*MQ_DEPTH+k] < cycle_now)
      mq_w_state[p*MQ_DEPTH+k] = MQ_READY;
    for (k = 0; k < mq_p_count[p]; k = k + 1)
    if (mq_p_state[p*MQ_DEPTH+k] == MQ_WAIT && mq_p_cycle[p*MQ_DEPTH+k] < cycle_now)
      mq_p_state[p*MQ_DEPTH+k] = MQ_READY;
  end
endtask

// Place the clusters of a port configuration around the trial windows and ask that every
// moved cluster still ends before the point of the next cluster and the frame end.
function automatic bit mq_clusters_fit(input [LR_PCFG_W-1:0] pcfg);
  integer e;
  integer f;
  integer w;
  integer v;
  integer length;
  integer s;
  integer previous;
  integer nearest;
  integer limit;
  reg stop;
  begin
    mq_clusters_fit = 1'b1;
    previous = 0;
    for (e = 0; e < 8; e = e + 1) begin
      length = pcfg[LR_PCFG_CLUSTER_LSB+e*16+:16];
      if (length > 0) begin
        s = (e * LR_EIGHTH_WORDS > previous) ? e * LR_EIGHTH_WORDS : previous;
        stop = 1'b0;
        for (w = 0; w < mq_t_count; w = w + 1) begin
          if (!stop && s < mq_t_end[w] && s + length > mq_t_start[w]) begin
            nearest = previous;
            for (v = 0; v < mq_t_count; v = v + 1)
            if (mq_t_end[v] <= mq_t_start[w] && mq_t_end[v] > nearest) nearest = mq_t_end[v];
            if (nearest + length <= mq_t_start[w]) begin
              s = mq_t_start[w] - length;
              stop = 1'b1;
            end else begin
              s = mq_t_end[w];
            end
          end
        end
        limit = LR_FRAME_WORDS;
        for (f = 7; f > e; f = f - 1) if (pcfg[LR_PCFG_CLUSTER_LSB+f*16+:16] != 0) limit = f * LR_EIGHTH_WORDS;
        if (s + length > limit) mq_clusters_fit = 1'b0;
        previous = s + length;
      end
    end
  end
endfunction

// The job of FS(n) takes its PLOAM requests and checks its window requests against the bank it
// uses. frame is n, so a rejection is tagged with the frame of the map the job builds.
task automatic mq_job(input integer p, input [LR_PCFG_W-1:0] pcfg, input integer frame);
  integer k;
  integer m;
  integer q;
  integer w;
  integer h;
  integer overhead;
  integer space;
  integer accepted;
  integer a_start[0:LR_QW_MAX-1];
  integer a_end[0:LR_QW_MAX-1];
  integer a_alloc[0:LR_QW_MAX-1];
  reg fits;
  reg duplicate;
  begin
    h = 0;
    for (k = 0; k < LR_NPROF; k = k + 1) begin
      overhead = pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] +
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] +
          pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8];
      if (overhead > h) h = overhead;
    end

    // PLOAM requests, one per allocation and job
    for (k = 0; k < MDL_NALLOC; k = k + 1) mq_ploam[p*MDL_NALLOC+k] = 1'b0;
    for (k = 0; k < mq_p_count[p]; k = k + 1) begin
      if (mq_p_state[p*MQ_DEPTH+k] == MQ_READY) begin
        duplicate = 1'b0;
        for (m = 0; m < k; m = m + 1)
        if (mq_p_state[p*MQ_DEPTH+m] == MQ_TAKEN && mq_p_alloc[p*MQ_DEPTH+m] == mq_p_alloc[p*MQ_DEPTH+k])
          duplicate = 1'b1;
        if (!duplicate) begin
          mq_p_state[p*MQ_DEPTH+k] = MQ_TAKEN;
          mq_p_planned[p*MQ_DEPTH+k] = 1'b0;
          mq_p_dropped[p*MQ_DEPTH+k] = 1'b0;
          mq_ploam[p*MDL_NALLOC+mq_p_alloc[p*MQ_DEPTH+k]] = 1'b1;
        end
      end
    end

    // window requests, oldest first
    accepted = 0;
    k = 0;
    while (k < mq_w_count[p]) begin
      q = p * MQ_DEPTH + k;
      if (mq_w_state[q] == MQ_READY && accepted < LR_QW_MAX && mq_windows_open) begin

        // trial list sorted by start
        mq_t_count = 0;
        for (w = 0; w < accepted; w = w + 1) begin
          mq_t_start[mq_t_count] = a_start[w];
          mq_t_end[mq_t_count] = a_end[w];
          mq_t_alloc[mq_t_count] = a_alloc[w];
          mq_t_count = mq_t_count + 1;
        end
        w = mq_t_count;
        while (w > 0 && mq_t_start[w-1] > mq_w_start[q]) begin
          mq_t_start[w] = mq_t_start[w-1];
          mq_t_end[w] = mq_t_end[w-1];
          mq_t_alloc[w] = mq_t_alloc[w-1];
          w = w - 1;
        end
        mq_t_start[w] = mq_w_start[q];
        mq_t_end[w] = mq_w_start[q] + mq_w_len[q];
        mq_t_alloc[w] = mq_w_alloc[q];
        mq_t_count = mq_t_count + 1;

        // room, space, overlap and cluster positions
        space = 0;
        fits = (2 * mq_t_count <= mq_room_grants[p]) && (2 * mq_t_count <= mq_room_bursts[p]);
        for (w = 0; w < mq_t_count; w = w + 1) begin
          space = space + (mq_t_end[w] - mq_t_start[w]) + h + 1;
          if (w > 0 && mq_t_start[w] < mq_t_end[w-1]) fits = 1'b0;
        end
        if (space > LR_FRAME_WORDS - pcfg[LR_PCFG_CAP_LSB+:16]) fits = 1'b0;
        if (fits) fits = mq_clusters_fit(pcfg);
        if (fits) begin
          for (w = 0; w < mq_t_count; w = w + 1) begin
            a_start[w] = mq_t_start[w];
            a_end[w] = mq_t_end[w];
            a_alloc[w] = mq_t_alloc[w];
          end
          accepted = mq_t_count;
          mq_w_state[q] = MQ_TAKEN;
          k = k + 1;
        end else begin
          mq_event(p, LR_EV_QW_REJECT, mq_w_alloc[q], frame + 1);
          mq_rejects[p] = mq_rejects[p] + 1;
          for (m = k; m + 1 < mq_w_count[p]; m = m + 1) begin
            mq_w_start[p*MQ_DEPTH+m] = mq_w_start[p*MQ_DEPTH+m+1];
            mq_w_len[p*MQ_DEPTH+m] = mq_w_len[p*MQ_DEPTH+m+1];
            mq_w_alloc[p*MQ_DEPTH+m] = mq_w_alloc[p*MQ_DEPTH+m+1];
            mq_w_state[p*MQ_DEPTH+m] = mq_w_state[p*MQ_DEPTH+m+1];
            mq_w_cycle[p*MQ_DEPTH+m] = mq_w_cycle[p*MQ_DEPTH+m+1];
          end
          mq_w_count[p] = mq_w_count[p] - 1;
        end
      end else begin
        k = k + 1;
      end
    end

    // accepted windows for the plan and the budget
    mq_win[p] = {LR_QW_MAX * LR_QWE_W{1'b0}};
    mq_win_words[p] = 0;
    mq_win_count[p] = accepted;
    for (w = 0; w < accepted; w = w + 1) begin
      mq_win[p][w*LR_QWE_W+LR_QWE_VALID] = 1'b1;
      mq_win[p][w*LR_QWE_W+LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = a_alloc[w];
      mq_win[p][w*LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W] = a_start[w];
      mq_win[p][w*LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W] = a_end[w] - a_start[w];
      mq_win_words[p] = mq_win_words[p] + a_end[w] - a_start[w];
    end
  end
endtask

// A grant record with the PLOAM flag marks the taken request of its allocation as planned.
task automatic mq_record(input integer p, input [LR_GR_W-1:0] record);
  integer k;
  begin
    if (record[LR_GR_PLOAM])
      for (k = 0; k < mq_p_count[p]; k = k + 1)
      if (mq_p_state[p*MQ_DEPTH+k] == MQ_TAKEN && mq_p_alloc[p*MQ_DEPTH+k] == record[LR_GR_ALLOC_LSB+:LR_ALLOC_W])
        mq_p_planned[p*MQ_DEPTH+k] = 1'b1;
  end
endtask

// Pass 2 drops the PLOAM request of a flagged allocation that is invalid, whose ONU is off for
// the job, or whose excess room is below a PLOAM grant. Run after the assignment model's job, whose
// pass 1 values it reads.
task automatic mq_ploam_drops(input integer p);
  integer i;
  integer k;
  integer reason;
  integer cycles;
  integer room;
  begin
    cycles = ma_pcfg[LR_PCFG_DBA_LSB+:4];
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      if (mq_ploam[p*MDL_NALLOC+i]) begin
        reason = -1;
        if (!ma_f_valid(i)) begin
          reason = 0;
        end else if (ma_off[i]) begin
          reason = 1;
        end else begin
          room = ma_f_max(i) - ma_f_fixed(i) - ma_f_assured(i);
          if (room < 0) room = 0;
          room = room * cycles - ma_acc0[i];
          if (room < 0) room = 0;
          if (room > 65535) room = 65535;
          if (room < LR_PLOAM_WORDS) reason = 2;
        end
        if (reason >= 0)
          for (k = 0; k < mq_p_count[p]; k = k + 1)
          if (mq_p_state[p*MQ_DEPTH+k] == MQ_TAKEN && mq_p_alloc[p*MQ_DEPTH+k] == i) begin
            mq_p_dropped[p*MQ_DEPTH+k] = 1'b1;
            mq_p_reason[p*MQ_DEPTH+k] = reason;
          end
      end
    end
  end
endtask

// The cut-off decides: a used map removes every taken window and every planned or dropped PLOAM
// request with its event, and returns the rest for the next job. frame is the frame that the map
// is used for.
task automatic mq_cut_off(input integer p, input bit used, input integer frame);
  integer k;
  integer m;
  begin
    if (used) begin
      for (k = 0; k < mq_w_count[p]; k = k + 1)
      if (mq_w_state[p*MQ_DEPTH+k] == MQ_TAKEN) mq_event(p, LR_EV_QW_DONE, mq_w_alloc[p*MQ_DEPTH+k], frame);
      for (k = 0; k < mq_p_count[p]; k = k + 1)
      if (mq_p_state[p*MQ_DEPTH+k] == MQ_TAKEN && mq_p_planned[p*MQ_DEPTH+k])
        mq_event(p, LR_EV_PLOAM_DONE, mq_p_alloc[p*MQ_DEPTH+k], frame);
      for (k = 0; k < mq_p_count[p]; k = k + 1)
      if (mq_p_state[p*MQ_DEPTH+k] == MQ_TAKEN && mq_p_dropped[p*MQ_DEPTH+k]) begin
        mq_event_aux(p, MQ_EV_PLOAM_DROPPED, mq_p_alloc[p*MQ_DEPTH+k], frame, mq_p_reason[p*MQ_DEPTH+k]);
        mq_drops[p] = mq_drops[p] + 1;
      end
    end

    // close up the queues, or return the taken requests
    m = 0;
    for (k = 0; k < mq_w_count[p]; k = k + 1) begin
      if (mq_w_state[p*MQ_DEPTH+k] != MQ_TAKEN || !used) begin
        mq_w_start[p*MQ_DEPTH+m] = mq_w_start[p*MQ_DEPTH+k];
        mq_w_len[p*MQ_DEPTH+m] = mq_w_len[p*MQ_DEPTH+k];
        mq_w_alloc[p*MQ_DEPTH+m] = mq_w_alloc[p*MQ_DEPTH+k];
        mq_w_cycle[p*MQ_DEPTH+m] = mq_w_cycle[p*MQ_DEPTH+k];
        mq_w_state[p*MQ_DEPTH+m] = (mq_w_state[p*MQ_DEPTH+k] == MQ_TAKEN) ? MQ_READY : mq_w_state[p*MQ_DEPTH+k];
        m = m + 1;
      end
    end
    mq_w_count[p] = m;
    m = 0;
    for (k = 0; k < mq_p_count[p]; k = k + 1) begin
      if (mq_p_state[p*MQ_DEPTH+k] != MQ_TAKEN || !used ||
          !(mq_p_planned[p*MQ_DEPTH+k] || mq_p_dropped[p*MQ_DEPTH+k])) begin
        mq_p_alloc[p*MQ_DEPTH+m] = mq_p_alloc[p*MQ_DEPTH+k];
        mq_p_cycle[p*MQ_DEPTH+m] = mq_p_cycle[p*MQ_DEPTH+k];
        mq_p_state[p*MQ_DEPTH+m] = (mq_p_state[p*MQ_DEPTH+k] == MQ_TAKEN) ? MQ_READY : mq_p_state[p*MQ_DEPTH+k];
        mq_p_planned[p*MQ_DEPTH+m] = 1'b0;
        mq_p_dropped[p*MQ_DEPTH+m] = 1'b0;
        m = m + 1;
      end
    end
    mq_p_count[p] = m;
  end
endtask
