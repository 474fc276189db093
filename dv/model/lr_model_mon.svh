// Monitoring prediction

localparam integer MON_QUEUE = 4 * NBURST;
localparam integer MON_HIST = 8;

// expected-burst queue of every port, oldest first
integer mon_frame[0:NPORT*MON_QUEUE-1];
integer mon_onu[0:NPORT*MON_QUEUE-1];
integer mon_start[0:NPORT*MON_QUEUE-1];
integer mon_head[0:NPORT-1];
integer mon_tail[0:NPORT-1];
integer mon_threshold[0:NPORT-1];

// consecutive misses per ONU
integer mon_miss[0:NPORT*NONU-1];

// 48-bit counters with the values they held before their latest changes
reg [47:0] mon_granted[0:NPORT*NALLOC-1];
reg [47:0] mon_used[0:NPORT*NALLOC-1];
reg [47:0] mon_hist_value[0:2*NPORT*NALLOC*MON_HIST-1];
integer mon_hist_cycle[0:2*NPORT*NALLOC*MON_HIST-1];
integer mon_hist_count[0:2*NPORT*NALLOC-1];

// counter window reads: one snapshot of the high word for the block, marked with its counter
reg [15:0] mon_snapshot;
integer mon_snapshot_mark;
integer mon_window;

// figures for the tests
integer mon_expected[0:NPORT-1];
integer mon_received[0:NPORT-1];
integer mon_missing_record[0:NPORT-1];
integer mon_missing_close[0:NPORT-1];
integer mon_missing_skipped[0:NPORT-1];
integer mon_rogue[0:NPORT-1];
integer mon_protocol[0:NPORT-1];
integer mon_alarms[0:NPORT-1];
integer mon_counter_reads[0:NPORT-1];
integer mon_last_onu[0:NPORT-1];
integer mon_last_start[0:NPORT-1];
integer mon_last_frame[0:NPORT-1];

task automatic mon_reset;
  integer p;
  integer k;
  begin
    mon_snapshot_mark = -1;
    for (p = 0; p < NPORT; p = p + 1) begin
      mon_head[p] = 0;
      mon_tail[p] = 0;
      mon_threshold[p] = 0;
      for (k = 0; k < NONU; k = k + 1) mon_miss[p*NONU+k] = 0;
      for (k = 0; k < NALLOC; k = k + 1) begin
        mon_granted[p*NALLOC+k] = 48'd0;
        mon_used[p*NALLOC+k] = 48'd0;
        mon_hist_count[p*NALLOC+k] = 0;
        mon_hist_count[(NPORT+p)*NALLOC+k] = 0;
      end
    end
  end
endtask

task automatic mon_clear_statistics;
  integer p;
  begin
    for (p = 0; p < NPORT; p = p + 1) begin
      mon_expected[p] = 0;
      mon_received[p] = 0;
      mon_missing_record[p] = 0;
      mon_missing_close[p] = 0;
      mon_missing_skipped[p] = 0;
      mon_rogue[p] = 0;
      mon_protocol[p] = 0;
      mon_alarms[p] = 0;
      mon_counter_reads[p] = 0;
      mon_last_onu[p] = 0;
      mon_last_start[p] = 0;
      mon_last_frame[p] = 0;
    end
  end
endtask

initial begin
  mon_window = 60000;
  mon_reset;
  mon_clear_statistics;
end

// change a counter and keep its previous value for reads that meet the update
task automatic mon_count(input integer which, input integer p, input integer i, input integer words);
  integer c;
  reg [47:0] previous;
  begin
    c = (which * NPORT + p) * NALLOC + i;
    previous = which ? mon_used[p*NALLOC+i] : mon_granted[p*NALLOC+i];
    mon_hist_value[c*MON_HIST+mon_hist_count[c]%MON_HIST] = previous;
    mon_hist_cycle[c*MON_HIST+mon_hist_count[c]%MON_HIST] = cycle;
    mon_hist_count[c] = mon_hist_count[c] + 1;
    if (which) mon_used[p*NALLOC+i] = previous + words;
    else mon_granted[p*NALLOC+i] = previous + words;
  end
endtask

// A read may return the newest value or one it held within the update window before the read.
// The match is made on the low word, and the full value found is returned in value.
task automatic mon_counter_match(input integer which, input integer p, input integer i, input [31:0] low,
                                 output bit ok, output [47:0] value);
  integer c;
  integer k;
  integer slot;
  begin
    c = (which * NPORT + p) * NALLOC + i;
    value = which ? mon_used[p*NALLOC+i] : mon_granted[p*NALLOC+i];
    ok = (value[31:0] == low);
    for (k = 0; k < MON_HIST && k < mon_hist_count[c] && !ok; k = k + 1) begin
      slot = c * MON_HIST + (mon_hist_count[c] - 1 - k) % MON_HIST;
      if (cycle - mon_hist_cycle[slot] <= mon_window && mon_hist_value[slot][31:0] == low) begin
        ok = 1'b1;
        value = mon_hist_value[slot];
      end
    end
  end
endtask

// tag a is older than tag b when (b - a) mod 16 is 1 to 7
function automatic bit mon_older(input integer a, input integer b);
  integer distance;
  begin
    distance = (b - a + 32) % 16;
    mon_older = distance >= 1 && distance <= 7;
  end
endfunction

// miss count and alarm of one ONU after a missing verdict
task automatic mon_missed(input integer p, input integer onu, input integer start, input integer frame);
  integer threshold;
  begin
    threshold = mon_threshold[p];
    evq_offer(p, LR_EV_MISSING, frame, onu, start / 4, 0);
    if (threshold != 0 && mon_miss[p*NONU+onu] == threshold - 1) begin
      evq_offer(p, LR_EV_ALARM, frame, onu, threshold, 0);
      mon_alarms[p] = mon_alarms[p] + 1;
    end
    if (mon_miss[p*NONU+onu] < 255) mon_miss[p*NONU+onu] = mon_miss[p*NONU+onu] + 1;
  end
endtask

// the head of the expected-burst queue leaves it with the missing verdict
task automatic mon_miss_head(input integer p);
  integer q;
  begin
    q = p * MON_QUEUE + mon_head[p] % MON_QUEUE;
    mon_missed(p, mon_onu[q], mon_start[q], mon_frame[q]);
    mon_head[p] = mon_head[p] + 1;
  end
endtask

// expected bursts and granted words of a used map, from the filtered entries in mp_entry
task automatic mon_map_used(input integer p, input integer frame, input integer count);
  integer k;
  integer q;
  reg [LR_ME_W-1:0] entry;
  begin
    for (k = 0; k < count; k = k + 1) begin
      entry = mp_entry[k];
      if (entry[LR_ME_SIZE_LSB+:LR_WORD_W] != 0)
        mon_count(0, p, entry[LR_ME_ALLOC_LSB+:LR_ALLOC_W], entry[LR_ME_SIZE_LSB+:LR_WORD_W]);
      if (!entry[LR_ME_WINDOW] && tln_new_burst(entry, (k > 0) ? mp_entry[k-1] : {LR_ME_W{1'b0}}, k == 0)) begin
        if (mon_tail[p] - mon_head[p] >= MON_QUEUE) begin
          model_check(1'b0, $sformatf("port %0d: expected-burst queue over %0d entries", p, MON_QUEUE));
        end else begin
          q = p * MON_QUEUE + mon_tail[p] % MON_QUEUE;
          mon_frame[q] = frame;
          mon_onu[q] = entry[LR_ME_ONU_LSB+:LR_ONU_W];
          mon_start[q] = entry[LR_ME_START_LSB+:LR_WORD_W];
          mon_tail[p] = mon_tail[p] + 1;
          mon_expected[p] = mon_expected[p] + 1;
        end
      end
    end
  end
endtask

// a status record transferred on a port
task automatic mon_record(input integer p, input [LR_ST_W-1:0] record);
  integer tag;
  integer onu;
  integer start;
  integer verdict;
  integer q;
  reg done;
  begin
    tag = record[LR_ST_FTAG_LSB+:LR_FTAG_W];
    if (record[LR_ST_KIND] == LR_ST_KIND_ALLOC) begin
      if (record[LR_ST_ALLOC_LSB+:LR_ALLOC_W] < NALLOC && record[LR_ST_USED_LSB+:LR_WORD_W] != 0)
        mon_count(1, p, record[LR_ST_ALLOC_LSB+:LR_ALLOC_W], record[LR_ST_USED_LSB+:LR_WORD_W]);
    end else begin
      onu = record[LR_ST_ONU_LSB+:LR_ONU_W];
      start = record[LR_ST_BSTART_LSB+:LR_WORD_W];
      verdict = record[LR_ST_VERDICT_LSB+:2];
      if (verdict == LR_VERDICT_ROGUE) begin
        evq_offer(p, LR_EV_ROGUE, tag, onu, start / 4, 0);
        mon_rogue[p] = mon_rogue[p] + 1;
      end else begin

        // match against the head, giving skipped bursts the missing verdict
        done = 1'b0;
        while (!done) begin
          q = p * MON_QUEUE + mon_head[p] % MON_QUEUE;
          if (mon_head[p] == mon_tail[p]) begin
            evq_offer(p, LR_EV_PROTOCOL, tag, onu, start / 4, 0);
            mon_protocol[p] = mon_protocol[p] + 1;
            done = 1'b1;
          end else if (mon_frame[q] % 16 == tag && mon_onu[q] == onu && mon_start[q] == start) begin
            if (verdict == LR_VERDICT_RECEIVED) begin
              mon_miss[p*NONU+onu] = 0;
              mon_received[p] = mon_received[p] + 1;
              mon_last_onu[p] = onu;
              mon_last_start[p] = start;
              mon_last_frame[p] = mon_frame[q];
              mon_head[p] = mon_head[p] + 1;
            end else begin
              mon_missing_record[p] = mon_missing_record[p] + 1;
              mon_miss_head(p);
            end
            done = 1'b1;
          end else if (mon_older(mon_frame[q] % 16, tag) || (mon_frame[q] % 16 == tag && mon_start[q] < start)) begin
            mon_missing_skipped[p] = mon_missing_skipped[p] + 1;
            mon_miss_head(p);
          end else begin
            evq_offer(p, LR_EV_PROTOCOL, tag, onu, start / 4, 0);
            mon_protocol[p] = mon_protocol[p] + 1;
            done = 1'b1;
          end
        end
      end
    end
  end
endtask

// The mark of FS(k) closes every frame older than k-1 and reads the alarm threshold.
task automatic mon_frame_start(input integer p);
  integer q;
  begin
    mon_threshold[p] = reg_active[p*NREG+8][7:0];
    q = p * MON_QUEUE + mon_head[p] % MON_QUEUE;
    while (mon_head[p] != mon_tail[p] && mon_older(mon_frame[q] % 16, (frame_num[p] - 1) % 16)) begin
      mon_missing_close[p] = mon_missing_close[p] + 1;
      mon_miss_head(p);
      q = p * MON_QUEUE + mon_head[p] % MON_QUEUE;
    end
  end
endtask

// counter window access: port in bits 15:14, allocation in 13:4, word in 3:2
task automatic mon_apb(input bit write, input [17:0] address, input [31:0] read_data, input bit error,
                       output bit known, output [31:0] expected, output bit expect_error);
  integer p;
  integer i;
  integer word;
  integer which;
  reg [47:0] value;
  bit ok;
  begin
    p = address[15:14];
    i = address[13:4];
    word = address[3:2];
    which = word / 2;
    known = 1'b0;
    expected = 32'd0;
    expect_error = write || p >= NPORT || i >= NALLOC;
    if (!write && !expect_error && !error) begin
      known = 1'b1;
      if (word % 2 == 0) begin

        // the low word decides which value the pair reflects
        mon_counter_match(which, p, i, read_data, ok, value);
        expected = value[31:0];
        mon_snapshot = value[47:32];
        mon_snapshot_mark = (p * NALLOC + i) * 2 + which;
      end else if (mon_snapshot_mark == (p * NALLOC + i) * 2 + which) begin
        expected = {16'd0, mon_snapshot};
      end else begin
        value = which ? mon_used[p*NALLOC+i] : mon_granted[p*NALLOC+i];
        expected = {16'd0, value[47:32]};
      end
      mon_counter_reads[p] = mon_counter_reads[p] + 1;
    end
  end
endtask
