// Timeline prediction

localparam integer TLN_RING = 2048;
localparam integer TLN_MAPS = 8;

// expected events per port, numbered from the last reset
reg [LR_TL_W-1:0] tln_event[0:NPORT*TLN_RING-1];
integer tln_tail[0:NPORT-1];

// end index and frame of the newest predicted maps
integer tln_map_frame[0:NPORT*TLN_MAPS-1];
integer tln_map_end[0:NPORT*TLN_MAPS-1];
integer tln_map_count[0:NPORT-1];
integer tln_bursts[0:NPORT-1];
integer tln_windows[0:NPORT-1];

task automatic tln_reset;
  integer p;
  begin
    for (p = 0; p < NPORT; p = p + 1) begin
      tln_tail[p] = 0;
      tln_map_count[p] = 0;
      tln_bursts[p] = 0;
      tln_windows[p] = 0;
    end
  end
endtask

function automatic [LR_TL_W-1:0] tln_make(input bit kind, input integer stamp, input integer onu,
                                          input integer prof, input integer frame);
  reg [LR_TL_W-1:0] event_word;
  begin
    event_word = {LR_TL_W{1'b0}};
    event_word[LR_TL_TYPE] = kind;
    event_word[LR_TL_STAMP_LSB+:LR_WORD_W] = stamp;
    event_word[LR_TL_ONU_LSB+:LR_ONU_W] = onu;
    event_word[LR_TL_PROF_LSB+:LR_PROF_W] = prof;
    event_word[LR_TL_FTAG_LSB+:LR_FTAG_W] = frame % 16;
    tln_make = event_word;
  end
endfunction

task automatic tln_push(input integer p, input [LR_TL_W-1:0] event_word);
  begin
    tln_event[p*TLN_RING+tln_tail[p]%TLN_RING] = event_word;
    tln_tail[p] = tln_tail[p] + 1;
  end
endtask

// Quiet-window entries carry LR_ME_WINDOW. A window is never merged with the burst before or after it.
function automatic bit tln_new_burst(input [LR_ME_W-1:0] entry, input [LR_ME_W-1:0] previous,
                                     input bit first);
  begin
    if (first || previous[LR_ME_WINDOW]) tln_new_burst = 1'b1;
    else if (entry[LR_ME_ONU_LSB+:LR_ONU_W] != previous[LR_ME_ONU_LSB+:LR_ONU_W]) tln_new_burst = 1'b1;
    else
      tln_new_burst = entry[LR_ME_START_LSB+:LR_WORD_W] !=
          previous[LR_ME_START_LSB+:LR_WORD_W] + previous[LR_ME_SIZE_LSB+:LR_WORD_W];
  end
endfunction

// events of a used map, from the filtered entries in mp_entry
task automatic tln_map_used(input integer p, input integer frame, input integer count);
  integer k;
  integer prof;
  integer guard;
  integer overhead;
  integer stamp;
  integer onu;
  reg [31:0] profile;
  reg [LR_ME_W-1:0] entry;
  begin
    for (k = 0; k < count; k = k + 1) begin
      entry = mp_entry[k];
      onu = entry[LR_ME_ONU_LSB+:LR_ONU_W];
      prof = entry[LR_ME_PROF_LSB+:LR_PROF_W];
      if (entry[LR_ME_WINDOW]) begin
        stamp = entry[LR_ME_START_LSB+:LR_WORD_W];
        tln_push(p, tln_make(LR_TL_RESET, stamp, onu, prof, frame));
        tln_push(p, tln_make(LR_TL_ENABLE, stamp, onu, prof, frame));
        tln_windows[p] = tln_windows[p] + 1;
      end else if (tln_new_burst(entry, (k > 0) ? mp_entry[k-1] : {LR_ME_W{1'b0}}, k == 0)) begin
        profile = reg_active[p*NREG+2+prof];
        guard = profile[7:0];
        overhead = profile[7:0] + profile[15:8] + profile[23:16];
        stamp = entry[LR_ME_START_LSB+:LR_WORD_W] - overhead;
        tln_push(p, tln_make(LR_TL_RESET, stamp, onu, prof, frame));
        tln_push(p, tln_make(LR_TL_ENABLE, stamp + guard, onu, prof, frame));
        tln_bursts[p] = tln_bursts[p] + 1;
      end
    end

    // remember where the map ends, for the deadline at the next cut-off
    tln_map_frame[p*TLN_MAPS+tln_map_count[p]%TLN_MAPS] = frame;
    tln_map_end[p*TLN_MAPS+tln_map_count[p]%TLN_MAPS] = tln_tail[p];
    tln_map_count[p] = tln_map_count[p] + 1;
  end
endtask

// events that must have been accepted once the maps up to a frame are due
function automatic integer tln_due(input integer p, input integer frame);
  integer k;
  integer due;
  begin
    due = 0;
    for (k = 0; k < TLN_MAPS && k < tln_map_count[p]; k = k + 1)
      if (tln_map_frame[p*TLN_MAPS+(tln_map_count[p]-1-k)%TLN_MAPS] <= frame &&
          tln_map_end[p*TLN_MAPS+(tln_map_count[p]-1-k)%TLN_MAPS] > due)
        due = tln_map_end[p*TLN_MAPS+(tln_map_count[p]-1-k)%TLN_MAPS];
    tln_due = due;
  end
endfunction
