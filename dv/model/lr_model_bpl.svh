// Burst planner model
//
// Included inside a module body after lr_defs.vh. The including module
// defines MDL_NALLOC, MDL_NONU, MDL_NGRANT and MDL_NBURST.

localparam integer MP_MAXD = 4 * MDL_NALLOC + 64;
localparam integer MP_MAXOBS = 8 + LR_QW_MAX;

// plan inputs, with the quiet windows of a map-kind plan in qwn_win format
reg [LR_GR_W-1:0] mp_rec[0:MDL_NALLOC-1];
integer mp_rec_count;
reg [LR_PCFG_W-1:0] mp_pcfg;
reg [LR_QW_MAX*LR_QWE_W-1:0] mp_win = {LR_QW_MAX * LR_QWE_W{1'b0}};

// plan outputs, in start-word order
reg [LR_ME_W-1:0] mp_entry[0:MP_MAXD-1];
integer mp_len;
integer mp_bursts;

// working lists
reg [LR_ME_W-1:0] mp_reg_entry[0:MP_MAXD-1];
integer mp_reg_rec[0:MP_MAXD-1];
reg mp_reg_ploam[0:MP_MAXD-1];
integer mp_reg_count;
reg [LR_ME_W-1:0] mp_anc_entry[0:MP_MAXD-1];
integer mp_anc_rec[0:MP_MAXD-1];
reg mp_anc_ploam[0:MP_MAXD-1];
integer mp_anc_count;
integer mp_entry_rec[0:MP_MAXD-1];
reg mp_entry_ploam[0:MP_MAXD-1];
integer mp_rec_last[0:MDL_NALLOC-1];
integer mp_obs_start[0:MP_MAXOBS-1];
integer mp_obs_end[0:MP_MAXOBS-1];
integer mp_obs_count;
integer mp_win_count;
integer mp_win_alloc[0:LR_QW_MAX-1];
integer mp_win_start[0:LR_QW_MAX-1];
integer mp_win_end[0:LR_QW_MAX-1];
integer mp_onu_first[0:MDL_NONU-1];
integer mp_rec_next[0:MDL_NALLOC-1];
integer mp_onu_last[0:MDL_NONU-1];
integer mp_onu_order[0:MDL_NONU-1];
integer mp_onu_count;
integer mp_oh[0:LR_NPROF-1];

function automatic [LR_ME_W-1:0] mp_make_entry(input integer alloc, input integer start,
                                                input integer size, input integer prof,
                                                input integer rreq, input integer ploam,
                                                input integer onu);
  reg [LR_ME_W-1:0] entry;
  begin
    entry = {LR_ME_W{1'b0}};
    entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W] = alloc;
    entry[LR_ME_START_LSB+:LR_WORD_W] = start;
    entry[LR_ME_SIZE_LSB+:LR_WORD_W] = size;
    entry[LR_ME_PROF_LSB+:LR_PROF_W] = prof;
    entry[LR_ME_RREQ] = rreq[0];
    entry[LR_ME_PLOAM] = ploam[0];
    entry[LR_ME_ONU_LSB+:LR_ONU_W] = onu;
    mp_make_entry = entry;
  end
endfunction

// move past obstacles until a burst overhead fits, then place it
task automatic mp_open(inout integer position, input integer overhead, inout integer next_obs);
  reg placed;
  begin
    placed = 1'b0;
    while (!placed) begin
      while (next_obs < mp_obs_count && mp_obs_start[next_obs] < position) next_obs = next_obs + 1;
      if (next_obs >= mp_obs_count) begin
        position = position + overhead;
        placed = 1'b1;
      end else if (mp_obs_start[next_obs] - position <= overhead) begin
        position = mp_obs_end[next_obs];
        next_obs = next_obs + 1;
      end else begin
        position = position + overhead;
        placed = 1'b1;
      end
    end
    mp_bursts = mp_bursts + 1;
  end
endtask

// add an obstacle to the list, kept sorted by start word
task automatic mp_add_obstacle(input integer start, input integer finish);
  integer k;
  begin
    k = mp_obs_count;
    while (k > 0 && mp_obs_start[k-1] > start) begin
      mp_obs_start[k] = mp_obs_start[k-1];
      mp_obs_end[k] = mp_obs_end[k-1];
      k = k - 1;
    end
    mp_obs_start[k] = start;
    mp_obs_end[k] = finish;
    mp_obs_count = mp_obs_count + 1;
  end
endtask

// start of a cluster of a given length, moved around the quiet windows
function automatic integer mp_cluster_start(input integer eighth, input integer length,
                                            input integer previous_end);
  integer s;
  integer w;
  integer v;
  integer nearest;
  reg placed;
  begin
    s = (previous_end > eighth * LR_EIGHTH_WORDS) ? previous_end : eighth * LR_EIGHTH_WORDS;
    placed = 1'b0;
    for (w = 0; w < mp_win_count; w = w + 1) begin
      if (!placed && mp_win_start[w] < s + length && mp_win_end[w] > s) begin
        nearest = previous_end;
        for (v = 0; v < mp_win_count; v = v + 1)
        if (mp_win_end[v] <= mp_win_start[w] && mp_win_end[v] > nearest) nearest = mp_win_end[v];
        if (mp_win_start[w] - nearest >= length) begin
          s = mp_win_start[w] - length;
          placed = 1'b1;
        end else begin
          s = mp_win_end[w];
        end
      end
    end
    mp_cluster_start = s;
  end
endfunction

// plan one job's records into descriptors
task automatic mp_plan;
  integer k;
  integer r;
  integer e;
  integer eighth;
  integer spread_count;
  integer anchor;
  integer size;
  integer onu;
  integer prof;
  integer alloc;
  integer flags_done;
  integer position;
  integer next_obs;
  integer remaining;
  integer room;
  integer first_piece;
  integer cluster_start;
  integer previous_end;
  integer length;
  integer a_index;
  integer r_index;
  reg [LR_GR_W-1:0] record;
  reg done;
  begin
    for (k = 0; k < LR_NPROF; k = k + 1)
      mp_oh[k] = mp_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] +
          mp_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] +
          mp_pcfg[LR_PCFG_PROF_LSB+k*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8];
    mp_reg_count = 0;
    mp_anc_count = 0;
    mp_obs_count = 0;
    mp_bursts = 0;

    // valid windows in entry order
    mp_win_count = 0;
    for (k = 0; k < LR_QW_MAX; k = k + 1) begin
      if (mp_win[k*LR_QWE_W+LR_QWE_VALID]) begin
        mp_win_alloc[mp_win_count] = mp_win[k*LR_QWE_W+LR_QWE_ALLOC_LSB+:LR_ALLOC_W];
        mp_win_start[mp_win_count] = mp_win[k*LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W];
        mp_win_end[mp_win_count] = mp_win_start[mp_win_count] + mp_win[k*LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W];
        mp_win_count = mp_win_count + 1;
      end
    end

    // anchor clusters in eighth order, grants in record order
    previous_end = 0;
    for (eighth = 0; eighth < 8; eighth = eighth + 1) begin
      length = 0;
      for (r = 0; r < mp_rec_count; r = r + 1) begin
        record = mp_rec[r];
        anchor = record[LR_GR_ANCHOR_LSB+:LR_WORD_W];
        if (record[LR_GR_SPREAD_LSB+:LR_SPREAD_W] != 0 && anchor > 0) begin
          spread_count = 1 << record[LR_GR_SPREAD_LSB+:LR_SPREAD_W];
          for (k = 0; k < spread_count; k = k + 1) begin
            size = anchor / spread_count + ((k < anchor % spread_count) ? 1 : 0);
            if (k * 8 / spread_count == eighth && size > 0)
              length = length + size + mp_oh[record[LR_GR_PROF_LSB+:LR_PROF_W]];
          end
        end
      end
      if (length > 0) begin
        cluster_start = mp_cluster_start(eighth, length, previous_end);
        position = cluster_start;
        for (r = 0; r < mp_rec_count; r = r + 1) begin
          record = mp_rec[r];
          anchor = record[LR_GR_ANCHOR_LSB+:LR_WORD_W];
          if (record[LR_GR_SPREAD_LSB+:LR_SPREAD_W] != 0 && anchor > 0) begin
            spread_count = 1 << record[LR_GR_SPREAD_LSB+:LR_SPREAD_W];
            for (k = 0; k < spread_count; k = k + 1) begin
              size = anchor / spread_count + ((k < anchor % spread_count) ? 1 : 0);
              if (k * 8 / spread_count == eighth && size > 0) begin
                prof = record[LR_GR_PROF_LSB+:LR_PROF_W];
                position = position + mp_oh[prof];
                flags_done = (k == 0 && record[LR_GR_SIZE_LSB+:LR_WORD_W] == 0);
                mp_anc_entry[mp_anc_count] = mp_make_entry(record[LR_GR_ALLOC_LSB+:LR_ALLOC_W], position,
                                                           size, prof, 0, 0,
                                                           record[LR_GR_ONU_LSB+:LR_ONU_W]);
                mp_anc_rec[mp_anc_count] = r;
                mp_anc_ploam[mp_anc_count] = flags_done;
                mp_anc_count = mp_anc_count + 1;
                mp_bursts = mp_bursts + 1;
                position = position + size;
              end
            end
          end
        end
        mp_add_obstacle(cluster_start, position);
        previous_end = position;
      end
    end

    // windows are obstacles with one descriptor each
    for (k = 0; k < mp_win_count; k = k + 1) begin
      mp_add_obstacle(mp_win_start[k], mp_win_end[k]);
      a_index = mp_anc_count;
      while (a_index > 0 && mp_anc_entry[a_index-1][LR_ME_START_LSB+:LR_WORD_W] > mp_win_start[k]) begin
        mp_anc_entry[a_index] = mp_anc_entry[a_index-1];
        mp_anc_rec[a_index] = mp_anc_rec[a_index-1];
        mp_anc_ploam[a_index] = mp_anc_ploam[a_index-1];
        a_index = a_index - 1;
      end
      mp_anc_entry[a_index] = mp_make_entry(mp_win_alloc[k], mp_win_start[k], mp_win_end[k] - mp_win_start[k],
                                            0, 0, 1, 0);
      mp_anc_entry[a_index][LR_ME_WINDOW] = 1'b1;
      mp_anc_rec[a_index] = -1;
      mp_anc_ploam[a_index] = 1'b0;
      mp_anc_count = mp_anc_count + 1;
      mp_bursts = mp_bursts + 1;
    end

    // regular lists per ONU in order of first appearance
    mp_onu_count = 0;
    for (k = 0; k < MDL_NONU; k = k + 1) begin
      mp_onu_first[k] = -1;
      mp_onu_last[k] = -1;
    end
    for (r = 0; r < mp_rec_count; r = r + 1) begin
      record = mp_rec[r];
      mp_rec_next[r] = -1;
      if (record[LR_GR_SIZE_LSB+:LR_WORD_W] > 0) begin
        onu = record[LR_GR_ONU_LSB+:LR_ONU_W];
        if (mp_onu_first[onu] < 0) begin
          mp_onu_first[onu] = r;
          mp_onu_order[mp_onu_count] = onu;
          mp_onu_count = mp_onu_count + 1;
        end else begin
          mp_rec_next[mp_onu_last[onu]] = r;
        end
        mp_onu_last[onu] = r;
      end
    end

    // pack the regular bursts around the obstacles
    position = 0;
    next_obs = 0;
    for (k = 0; k < mp_onu_count; k = k + 1) begin
      onu = mp_onu_order[k];
      r = mp_onu_first[onu];
      prof = mp_rec[r][LR_GR_PROF_LSB+:LR_PROF_W];
      mp_open(position, mp_oh[prof], next_obs);
      while (r >= 0) begin
        record = mp_rec[r];
        alloc = record[LR_GR_ALLOC_LSB+:LR_ALLOC_W];
        remaining = record[LR_GR_SIZE_LSB+:LR_WORD_W];
        first_piece = 1;
        done = 1'b0;
        while (!done) begin
          while (next_obs < mp_obs_count && mp_obs_start[next_obs] < position) next_obs = next_obs + 1;
          room = (next_obs < mp_obs_count) ? mp_obs_start[next_obs] - position : 32'h7fff_ffff;
          if (remaining <= room) begin
            mp_reg_entry[mp_reg_count] = mp_make_entry(alloc, position, remaining,
                                                       record[LR_GR_PROF_LSB+:LR_PROF_W], 0, 0, onu);
            mp_reg_rec[mp_reg_count] = r;
            mp_reg_ploam[mp_reg_count] = first_piece;
            mp_reg_count = mp_reg_count + 1;
            position = position + remaining;
            done = 1'b1;
          end else begin
            if (room > 0) begin
              mp_reg_entry[mp_reg_count] = mp_make_entry(alloc, position, room,
                                                         record[LR_GR_PROF_LSB+:LR_PROF_W], 0, 0, onu);
              mp_reg_rec[mp_reg_count] = r;
              mp_reg_ploam[mp_reg_count] = first_piece;
              mp_reg_count = mp_reg_count + 1;
              remaining = remaining - room;
              first_piece = 0;
            end
            position = mp_obs_end[next_obs];
            next_obs = next_obs + 1;
            mp_open(position, mp_oh[prof], next_obs);
          end
        end
        r = mp_rec_next[r];
      end
    end

    // merge both lists by start word
    a_index = 0;
    r_index = 0;
    mp_len = 0;
    while (a_index < mp_anc_count || r_index < mp_reg_count) begin
      if (r_index >= mp_reg_count ||
          (a_index < mp_anc_count &&
           mp_anc_entry[a_index][LR_ME_START_LSB+:LR_WORD_W] < mp_reg_entry[r_index][LR_ME_START_LSB+:LR_WORD_W])) begin
        mp_entry[mp_len] = mp_anc_entry[a_index];
        mp_entry_rec[mp_len] = mp_anc_rec[a_index];
        mp_entry_ploam[mp_len] = mp_anc_ploam[a_index];
        a_index = a_index + 1;
      end else begin
        mp_entry[mp_len] = mp_reg_entry[r_index];
        mp_entry_rec[mp_len] = mp_reg_rec[r_index];
        mp_entry_ploam[mp_len] = mp_reg_ploam[r_index];
        r_index = r_index + 1;
      end
      mp_len = mp_len + 1;
    end

    // report request on the last descriptor of a record, PLOAM on its PLOAM descriptor
    for (r = 0; r < mp_rec_count; r = r + 1) mp_rec_last[r] = -1;
    for (k = 0; k < mp_len; k = k + 1) begin
      r = mp_entry_rec[k];
      if (r >= 0) begin
        mp_rec_last[r] = k;
        if (mp_entry_ploam[k]) mp_entry[k][LR_ME_PLOAM] = mp_rec[r][LR_GR_PLOAM];
      end
    end
    for (r = 0; r < mp_rec_count; r = r + 1)
    if (mp_rec_last[r] >= 0) mp_entry[mp_rec_last[r]][LR_ME_RREQ] = mp_rec[r][LR_GR_RREQ];
  end
endtask
