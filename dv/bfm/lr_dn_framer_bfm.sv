// Downstream framer
module lr_dn_framer_bfm #(
    parameter integer PORT = 0,
    parameter integer NALLOC = 1024,
    parameter integer NONU = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256,
    parameter integer RING = 8
) (
    input wire clk,
    input wire rst_n,
    input wire frame_start,
    input wire cutoff,
    input wire grant_valid,
    output reg grant_ready,
    input wire [46:0] grant_data
);

`include "lr_defs.vh"

  localparam integer MAXD = 520;

  // backpressure
  integer ready_percent;
  reg [31:0] seed;
  reg force_ready;

  // Hold the next fallback maps after a set number of descriptors, until a cycle. Without a hold
  // grant_ready stays high while a fallback map is due.
  integer hold_fallbacks;
  integer hold_after;
  integer hold_until;
  reg holding;
  reg fallback_held;
  integer held_fallbacks;
  integer discarded_fallbacks;
  integer late_fallbacks;

  // map under reception
  reg [LR_GD_W-1:0] rx_desc[0:MAXD-1];
  integer rx_count;
  integer rx_offer_cycle;
  reg rx_complete;
  reg rx_is_fallback;
  integer rx_done_cycle;
  reg await_fallback;
  integer fallback_frame;

  // used maps, oldest first
  reg [LR_GD_W-1:0] used_desc[0:RING*MAXD-1];
  integer used_count[0:RING-1];
  integer used_frame[0:RING-1];
  reg used_fallback[0:RING-1];
  integer used_offer_cycle[0:RING-1];
  integer used_done_cycle[0:RING-1];
  integer used_total;
  integer frame_number;
  integer cycle;
  integer protocol_errors;
  integer discarded_maps;
  integer fallback_maps;
  integer last_fs_cycle;
  integer last_eom_latency;
  reg valid_seen;
  reg unit_edge_rule;
  reg eom_at_edge;

  // context of the map under check, loaded by the testbench
  reg ctx_valid[0:NALLOC-1];
  reg [LR_ONU_W-1:0] ctx_onu[0:NALLOC-1];
  reg [LR_PROF_W-1:0] ctx_prof[0:NALLOC-1];
  reg [LR_WORD_W-1:0] ctx_fixed[0:NALLOC-1];
  reg [LR_WORD_W-1:0] ctx_max[0:NALLOC-1];
  reg [LR_SPREAD_W-1:0] ctx_spread[0:NALLOC-1];
  reg ctx_onu_on[0:NONU-1];
  reg ctx_onu_job[0:NONU-1];
  integer ctx_overhead[0:LR_NPROF-1];
  integer ctx_capacity;
  integer ctx_dba_len;
  integer ctx_cycle_id;
  integer ctx_qw_count;
  integer ctx_qw_start[0:7];
  integer ctx_qw_length[0:7];

  // rate accounting over the DBA cycle
  integer rate_cycle[0:NALLOC-1];
  integer rate_words[0:NALLOC-1];
  integer map_words[0:NALLOC-1];
  integer check_errors;
  integer checks_made;
  integer windows_seen;
  integer window_faults;
  integer window_grants_checked;
  integer window_reserve_maps;
  integer window_reserve_worst;

  integer index;

  initial begin
    grant_ready = 1'b0;
    ready_percent = 100;
    seed = 32'h9E37_79B9 ^ (PORT * 32'h0101_0101);
    force_ready = 1'b0;
    hold_fallbacks = 0;
    hold_after = 0;
    hold_until = 0;
    holding = 1'b0;
    fallback_held = 1'b0;
    held_fallbacks = 0;
    discarded_fallbacks = 0;
    late_fallbacks = 0;
    rx_count = 0;
    rx_complete = 1'b0;
    rx_is_fallback = 1'b0;
    await_fallback = 1'b0;
    fallback_frame = 0;
    used_total = 0;
    frame_number = 0;
    cycle = 0;
    protocol_errors = 0;
    discarded_maps = 0;
    fallback_maps = 0;
    last_fs_cycle = 0;
    last_eom_latency = 0;
    valid_seen = 1'b0;
    unit_edge_rule = 1'b1;
    eom_at_edge = 1'b0;
    rx_offer_cycle = 0;
    rx_done_cycle = 0;
    check_errors = 0;
    checks_made = 0;
    windows_seen = 0;
    window_faults = 0;
    window_grants_checked = 0;
    window_reserve_maps = 0;
    window_reserve_worst = 0;
    ctx_capacity = LR_FRAME_WORDS;
    ctx_dba_len = 1;
    ctx_cycle_id = 0;
    ctx_qw_count = 0;
    for (index = 0; index < NALLOC; index = index + 1) begin
      rate_cycle[index] = -1;
      rate_words[index] = 0;
      ctx_valid[index] = 1'b0;
    end
    for (index = 0; index < LR_NPROF; index = index + 1) ctx_overhead[index] = 0;
    for (index = 0; index < NONU; index = index + 1) begin
      ctx_onu_on[index] = 1'b1;
      ctx_onu_job[index] = 1'b1;
    end
  end

  // report a framing fault
  task automatic protocol_error(input string message);
    begin
      protocol_errors = protocol_errors + 1;
      $display("ERROR cycle %0d: framer port %0d: %s", cycle, PORT, message);
    end
  endtask

  // store a finished map as used for a frame
  task automatic keep_used(input integer frame, input bit fallback);
    integer slot;
    integer item;
    begin
      slot = used_total % RING;
      for (item = 0; item < rx_count; item = item + 1) used_desc[slot*MAXD+item] = rx_desc[item];
      used_count[slot] = rx_count;
      used_frame[slot] = frame;
      used_fallback[slot] = fallback;
      used_offer_cycle[slot] = rx_offer_cycle;
      used_done_cycle[slot] = rx_done_cycle;
      used_total = used_total + 1;
      if (fallback) fallback_maps = fallback_maps + 1;
    end
  endtask

  // clear all state after a block reset, the DBA cycle count included
  task automatic flush;
    integer alloc;
    begin
      for (alloc = 0; alloc < NALLOC; alloc = alloc + 1) rate_cycle[alloc] = -1;
      rx_count = 0;
      rx_complete = 1'b0;
      await_fallback = 1'b0;
      holding = 1'b0;
      fallback_held = 1'b0;
      frame_number = 0;
      valid_seen = 1'b0;
    end
  endtask

  // end the hold of the fallback map under reception
  task automatic end_hold;
    begin
      if (fallback_held) hold_fallbacks = hold_fallbacks - 1;
      holding = 1'b0;
      fallback_held = 1'b0;
    end
  endtask

  // take descriptors and apply the cut-off rule at each edge
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      flush;
    end else begin
      if (grant_valid && !valid_seen && rx_count == 0) begin
        valid_seen = 1'b1;
        rx_offer_cycle = cycle;
      end

      // a transfer at this edge belongs to the map before any cut-off here
      eom_at_edge = 1'b0;
      if (grant_valid && grant_ready) begin
        if (rx_complete) protocol_error("descriptor after a complete map before its cut-off");
        else if (rx_count >= MAXD) protocol_error("map longer than the descriptor buffer");
        else begin
          rx_desc[rx_count] = grant_data;
          rx_count = rx_count + 1;
          if (grant_data[LR_GD_EOM]) begin
            rx_done_cycle = cycle;
            if (await_fallback) begin
              if (frame_number >= fallback_frame) late_fallbacks = late_fallbacks + 1;
              keep_used(fallback_frame, 1'b1);
              await_fallback = 1'b0;
              end_hold;
              rx_count = 0;
              valid_seen = 1'b0;
            end else begin
              rx_complete = 1'b1;
              eom_at_edge = 1'b1;
              last_eom_latency = cycle - last_fs_cycle;
            end
          end
        end
      end

      // frame start
      if (frame_start) begin
        frame_number = frame_number + 1;
        last_fs_cycle = cycle;
        if (await_fallback && !fallback_held) protocol_error("fallback map not complete at the next frame start");
      end

      // cut-off: use a complete map, else expect the fallback map
      if (cutoff) begin
        // discard a fallback map still incomplete, as any map without its end-of-map
        if (await_fallback) begin
          if (!fallback_held) protocol_error("cut-off while the previous fallback map is incomplete");
          discarded_fallbacks = discarded_fallbacks + 1;
          end_hold;
          rx_count = 0;
        end
        if (rx_complete && !(unit_edge_rule && eom_at_edge)) begin
          keep_used(frame_number + 1, 1'b0);
        end else begin
          if (rx_count != 0) discarded_maps = discarded_maps + 1;
          await_fallback = 1'b1;
          fallback_frame = frame_number + 1;
        end
        rx_count = 0;
        rx_complete = 1'b0;
        valid_seen = 1'b0;
      end

      // take up a requested hold once a fallback map is due
      if (await_fallback && !fallback_held && hold_fallbacks > 0) begin
        fallback_held = 1'b1;
        held_fallbacks = held_fallbacks + 1;
      end
      holding = fallback_held && rx_count >= hold_after && cycle < hold_until;
    end

    // drive ready with seeded backpressure, high while a fallback map is due unless it is held
    if (holding) grant_ready <= 1'b0;
    else if (force_ready || await_fallback || ready_percent >= 100) grant_ready <= 1'b1;
    else grant_ready <= ((seed % 100) < ready_percent);
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
  end


  // check one used map against the invariants with the loaded context
  task automatic check_map(input integer slot);
    integer item;
    integer count;
    integer start;
    integer size;
    integer last_end;
    integer burst_count;
    integer burst_end;
    integer window_start;
    integer onu;
    integer previous_onu;
    integer profile;
    integer alloc;
    integer total_words;
    integer overhead_words;
    integer window;
    integer allowance;
    integer cycle_fixed;
    reg [LR_GD_W-1:0] descriptor;
    reg fault;
    reg is_window;
    integer map_windows;
    integer largest_overhead;
    begin
      fault = 1'b0;
      count = used_count[slot];
      checks_made = checks_made + 1;
      for (item = 0; item < NALLOC; item = item + 1) map_words[item] = 0;

      // limits and end-of-map marking
      if (count < 1 || count > NGRANT) begin
        $display("ERROR cycle %0d: port %0d frame %0d: map of %0d descriptors", cycle, PORT,
                 used_frame[slot], count);
        fault = 1'b1;
      end
      for (item = 0; item < count; item = item + 1) begin
        descriptor = used_desc[slot*MAXD+item];
        if (descriptor[LR_GD_EOM] != (item == count - 1)) begin
          $display("ERROR cycle %0d: port %0d frame %0d: end-of-map flag wrong on descriptor %0d", cycle,
                   PORT, used_frame[slot], item);
          fault = 1'b1;
        end
      end

      // empty map
      descriptor = used_desc[slot*MAXD];
      if (count == 1 && descriptor[LR_GD_SIZE_LSB+:LR_WORD_W] == 0) begin
        if (descriptor != (47'd1 << LR_GD_EOM)) begin
          $display("ERROR cycle %0d: port %0d frame %0d: empty map descriptor %h not all zero", cycle,
                   PORT, used_frame[slot], descriptor);
          fault = 1'b1;
        end
        count = 0;
      end

      // order, windows and limits
      last_end = 0;
      burst_end = 0;
      burst_count = 0;
      previous_onu = -1;
      total_words = 0;
      overhead_words = 0;
      map_windows = 0;
      for (item = 0; item < count; item = item + 1) begin
        descriptor = used_desc[slot*MAXD+item];
        alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
        start = descriptor[LR_GD_START_LSB+:LR_WORD_W];
        size = descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
        profile = descriptor[LR_GD_PROF_LSB+:LR_PROF_W];
        onu = ctx_onu[alloc];

        // a quiet window holds one PLOAM grant of its own, without an overhead
        is_window = 1'b0;
        for (window = 0; window < ctx_qw_count; window = window + 1)
          if (descriptor[LR_GD_PLOAM] && start == ctx_qw_start[window] && size == ctx_qw_length[window])
            is_window = 1'b1;
        if (is_window) begin
          if (item > 0 && start < burst_end) begin
            $display("ERROR cycle %0d: port %0d frame %0d: quiet window at %0d overlaps word %0d", cycle, PORT,
                     used_frame[slot], start, burst_end);
            fault = 1'b1;
            window_faults = window_faults + 1;
          end
          windows_seen = windows_seen + 1;
          map_windows = map_windows + 1;
          last_end = start + size;
          burst_end = last_end;
          previous_onu = -1;
          burst_count = burst_count + 1;
          continue;
        end
        if (alloc >= NALLOC || !ctx_valid[alloc]) begin
          $display("ERROR cycle %0d: port %0d frame %0d: grant to invalid allocation %0d", cycle, PORT,
                   used_frame[slot], alloc);
          fault = 1'b1;
        end else if (!ctx_onu_on[onu]) begin
          $display("ERROR cycle %0d: port %0d frame %0d: grant to allocation %0d of disabled ONU %0d",
                   cycle, PORT, used_frame[slot], alloc, onu);
          fault = 1'b1;
        end
        if (size == 0) begin
          $display("ERROR cycle %0d: port %0d frame %0d: zero-size grant at descriptor %0d", cycle, PORT,
                   used_frame[slot], item);
          fault = 1'b1;
        end
        if (profile != ctx_prof[alloc]) begin
          $display("ERROR cycle %0d: port %0d frame %0d: allocation %0d sent with profile %0d", cycle,
                   PORT, used_frame[slot], alloc, profile);
          fault = 1'b1;
        end
        if (item > 0 && start < last_end) begin
          $display("ERROR cycle %0d: port %0d frame %0d: descriptor %0d starts at %0d before %0d", cycle,
                   PORT, used_frame[slot], item, start, last_end);
          fault = 1'b1;
        end

        // a new burst opens on another ONU or a gap
        if (item == 0 || onu != previous_onu || start != last_end) begin
          burst_count = burst_count + 1;
          window_start = start - ctx_overhead[profile];
          overhead_words = overhead_words + ctx_overhead[profile];
          if (window_start < 0 || (item > 0 && window_start < burst_end)) begin
            $display("ERROR cycle %0d: port %0d frame %0d: burst window at %0d overlaps word %0d", cycle,
                     PORT, used_frame[slot], window_start, burst_end);
            fault = 1'b1;
          end
          for (window = 0; window < ctx_qw_count; window = window + 1)
          if (window_start < ctx_qw_start[window] + ctx_qw_length[window] &&
              start + size > ctx_qw_start[window] &&
              !(descriptor[LR_GD_PLOAM] && start == ctx_qw_start[window])) begin
            $display("ERROR cycle %0d: port %0d frame %0d: burst at %0d enters quiet window %0d", cycle,
                     PORT, used_frame[slot], window_start, window);
            fault = 1'b1;
            window_faults = window_faults + 1;
          end
        end
        // a grant that continues a burst must stay out of the windows too
        if (ctx_qw_count > 0) window_grants_checked = window_grants_checked + 1;
        for (window = 0; window < ctx_qw_count; window = window + 1)
        if (start < ctx_qw_start[window] + ctx_qw_length[window] && start + size > ctx_qw_start[window]) begin
          $display("ERROR cycle %0d: port %0d frame %0d: grant of allocation %0d at %0d enters quiet window %0d",
                   cycle, PORT, used_frame[slot], alloc, start, window);
          fault = 1'b1;
          window_faults = window_faults + 1;
        end
        last_end = start + size;
        burst_end = last_end;
        previous_onu = onu;
        total_words = total_words + size;
        if (alloc < NALLOC) map_words[alloc] = map_words[alloc] + size;
        if (last_end > LR_FRAME_WORDS) begin
          $display("ERROR cycle %0d: port %0d frame %0d: grant ends at word %0d past the frame", cycle,
                   PORT, used_frame[slot], last_end);
          fault = 1'b1;
        end
      end
      if (map_windows != ctx_qw_count) begin
        $display("ERROR cycle %0d: port %0d frame %0d: %0d of %0d quiet windows sent", cycle, PORT, used_frame[slot],
                 map_windows, ctx_qw_count);
        fault = 1'b1;
      end
      if (burst_count > NBURST) begin
        $display("ERROR cycle %0d: port %0d frame %0d: %0d bursts", cycle, PORT, used_frame[slot],
                 burst_count);
        fault = 1'b1;
      end

      // Check capacity with the reserve of each quiet window outside CAPACITY. A regular burst split
      // at a window pays its second overhead, at most the largest one, from that reserve.
      largest_overhead = 0;
      for (profile = 0; profile < LR_NPROF; profile = profile + 1)
        if (ctx_overhead[profile] > largest_overhead) largest_overhead = ctx_overhead[profile];
      if (total_words > ctx_capacity ||
          total_words + overhead_words > ctx_capacity + ctx_qw_count * largest_overhead) begin
        $display("ERROR cycle %0d: port %0d frame %0d: %0d words and %0d overhead words over capacity %0d and %0d windows",
                 cycle, PORT, used_frame[slot], total_words, overhead_words, ctx_capacity, ctx_qw_count);
        fault = 1'b1;
      end else if (total_words + overhead_words > ctx_capacity) begin
        window_reserve_maps = window_reserve_maps + 1;
        if (total_words + overhead_words - ctx_capacity > window_reserve_worst)
          window_reserve_worst = total_words + overhead_words - ctx_capacity;
      end

      // fixed words every frame, maximum rate over the DBA cycle
      for (alloc = 0; alloc < NALLOC; alloc = alloc + 1) begin
        if (ctx_valid[alloc] && ctx_onu_on[ctx_onu[alloc]] && (used_fallback[slot] || ctx_onu_job[ctx_onu[alloc]]) &&
            map_words[alloc] < ctx_fixed[alloc]) begin
          $display("ERROR cycle %0d: port %0d frame %0d: allocation %0d got %0d of %0d fixed words", cycle,
                   PORT, used_frame[slot], alloc, map_words[alloc], ctx_fixed[alloc]);
          fault = 1'b1;
        end
        if (used_fallback[slot] && ctx_valid[alloc] && ctx_onu_on[ctx_onu[alloc]] &&
            map_words[alloc] != ctx_fixed[alloc]) begin
          $display("ERROR cycle %0d: port %0d frame %0d: fallback map gives allocation %0d %0d words, fixed %0d",
                   cycle, PORT, used_frame[slot], alloc, map_words[alloc], ctx_fixed[alloc]);
          fault = 1'b1;
        end
        if (!used_fallback[slot] && rate_cycle[alloc] != ctx_cycle_id) begin
          rate_cycle[alloc] = ctx_cycle_id;
          rate_words[alloc] = 0;
        end
        cycle_fixed = ctx_fixed[alloc];
        if (!used_fallback[slot] && map_words[alloc] > cycle_fixed)
          rate_words[alloc] = rate_words[alloc] + map_words[alloc] - cycle_fixed;
        allowance = (ctx_max[alloc] > ctx_fixed[alloc]) ? (ctx_max[alloc] - ctx_fixed[alloc]) * ctx_dba_len : 0;
        if (!used_fallback[slot] && ctx_valid[alloc] && rate_words[alloc] > allowance) begin
          $display("ERROR cycle %0d: port %0d frame %0d: allocation %0d took %0d non-fixed words in its DBA cycle, limit %0d",
                   cycle, PORT, used_frame[slot], alloc, rate_words[alloc], allowance);
          fault = 1'b1;
          rate_words[alloc] = allowance;
        end
      end
      if (fault) check_errors = check_errors + 1;
    end
  endtask

endmodule
