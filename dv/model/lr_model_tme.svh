// Traffic-monitor prediction

// TM table of every port
integer tme_used[0:NPORT*NALLOC-1];
integer tme_granted[0:NPORT*NALLOC-1];
integer tme_seq[0:NPORT*NALLOC-1];
integer tme_avg_used[0:NPORT*NALLOC-1];
integer tme_avg_granted[0:NPORT*NALLOC-1];
integer tme_estimate[0:NPORT*NALLOC-1];
integer tme_replay[0:NPORT-1];
integer tme_folds[0:NPORT-1];

task automatic tme_reset;
  integer p;
  integer i;
  begin
    for (p = 0; p < NPORT; p = p + 1) begin
      tme_replay[p] = 0;
      tme_folds[p] = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        tme_used[p*NALLOC+i] = 0;
        tme_granted[p*NALLOC+i] = 0;
        tme_seq[p*NALLOC+i] = 0;
        tme_avg_used[p*NALLOC+i] = 0;
        tme_avg_granted[p*NALLOC+i] = 0;
        tme_estimate[p*NALLOC+i] = 0;
      end
    end
  end
endtask

function automatic integer tme_saturate(input integer value);
  tme_saturate = (value > 65535) ? 65535 : value;
endfunction

// close the frame of SEQ: halve the averages towards the frame's words and derive the estimate
task automatic tme_fold(input integer p, input integer i);
  integer e;
  integer high;
  integer threshold;
  begin
    e = p * NALLOC + i;
    threshold = reg_active[p*NREG+11][7:0];
    tme_avg_used[e] = (tme_avg_used[e] + 16 * tme_used[e]) / 2;
    tme_avg_granted[e] = (tme_avg_granted[e] + 16 * tme_granted[e]) / 2;
    high = threshold != 0 && 256 * tme_avg_used[e] >= threshold * tme_avg_granted[e];
    if (high) tme_estimate[e] = tme_saturate((3 * tme_avg_used[e] + 15) / 16);
    else tme_estimate[e] = tme_saturate((5 * tme_avg_used[e] + 63) / 64);
    tme_folds[p] = tme_folds[p] + 1;
  end
endtask

// used words of an allocation record
task automatic tme_used_words(input integer p, input integer i, input integer words);
  begin
    if (i < NALLOC) tme_used[p*NALLOC+i] = tme_saturate(tme_used[p*NALLOC+i] + words);
  end
endtask

// the replay of a used map, from the filtered entries in mp_entry
task automatic tme_map_used(input integer p, input integer count);
  integer k;
  integer i;
  integer e;
  integer size;
  begin
    for (k = 0; k < count; k = k + 1) begin
      i = mp_entry[k][LR_ME_ALLOC_LSB+:LR_ALLOC_W];
      size = mp_entry[k][LR_ME_SIZE_LSB+:LR_WORD_W];
      e = p * NALLOC + i;
      if (size > 0) begin
        if (tme_seq[e] == tme_replay[p]) begin
          tme_granted[e] = tme_saturate(tme_granted[e] + size);
        end else begin
          tme_fold(p, i);
          tme_used[e] = 0;
          tme_granted[e] = size;
          tme_seq[e] = tme_replay[p];
        end
      end
    end
    tme_replay[p] = (tme_replay[p] + 1) % 65536;
  end
endtask

// pass 1 demand of a traffic-monitored allocation, with its probe when due
function automatic integer tme_demand(input integer p, input integer i);
  integer size;
  integer period;
  begin
    size = reg_active[p*NREG+10][15:0];
    period = reg_active[p*NREG+10][19:16];
    tme_demand = tme_estimate[p*NALLOC+i];
    if (size != 0 && ((frame_num[p] + i) % (1 << period)) == 0) tme_demand = tme_demand + size;
  end
endfunction
