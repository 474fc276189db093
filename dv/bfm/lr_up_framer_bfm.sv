// Upstream framer with ONU queue models
module lr_up_framer_bfm #(
    parameter integer PORT = 0,
    parameter integer NALLOC = 1024,
    parameter integer FRAME_CYCLES = 50000,
    parameter integer DEPTH = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire frame_start,
    output reg status_valid,
    input wire status_ready,
    output reg [56:0] status_data
);

`include "lr_defs.vh"

  localparam integer MAXD = 520;
  localparam integer OCC_MAX = (1 << LR_OCC_W) - 1;

  // traffic of each allocation
  integer traffic_mode[0:NALLOC-1];
  integer traffic_rate[0:NALLOC-1];
  reg traffic_on[0:NALLOC-1];
  integer queue_words[0:NALLOC-1];
  integer on_permille;
  integer off_permille;
  integer corrupt_permille;
  integer missing_permille;
  integer missing_report_permille;
  integer report_delay;
  integer frame_cycles;
  reg send_burst_records;
  reg [31:0] rng;

  // runs of lost bursts per ONU, frames first to last
  localparam integer NLOSS = 64;
  integer loss_onu[0:NLOSS-1];
  integer loss_first[0:NLOSS-1];
  integer loss_last[0:NLOSS-1];
  integer loss_count;
  integer bursts_lost;
  integer bursts_reported_missing;

  // maps of the next two frames, by frame parity
  reg [LR_GD_W-1:0] map_desc[0:2*MAXD-1];
  integer map_onu[0:2*MAXD-1];
  reg map_window[0:2*MAXD-1];
  integer map_count[0:1];
  integer map_frame[0:1];

  // records waiting for their time, in order, with the frame of a burst record of a played map
  reg [LR_ST_W-1:0] pend_data[0:DEPTH-1];
  integer pend_due[0:DEPTH-1];
  integer pend_frame[0:DEPTH-1];
  integer pend_head;
  integer pend_tail;
  integer frame_number;
  integer cycle;
  integer records_sent;

  // Reports of random allocations offered whenever no queued record is due, so that a test can
  // hold status_valid high. Allocation records may come anywhere between burst records. With
  // flood_used set the flood carries used words without a report instead.
  reg flood_on;
  reg flood_used;
  reg flood_offer;
  integer flood_sent;
  integer records_dropped;
  integer overflow;
  integer index;

  // reception order of the burst records sent for played maps, and records queued by a test
  integer order_frame;
  integer order_start;
  integer order_checked;
  integer order_errors;
  integer records_injected;
  integer records_late;

  // frame whose first burst record is sent after the second one, on purpose
  integer swap_frame;
  integer records_swapped;

  localparam integer MODE_IDLE = 0;
  localparam integer MODE_SATURATED = 1;
  localparam integer MODE_ON_OFF = 2;

  initial begin
    status_valid = 1'b0;
    status_data = {LR_ST_W{1'b0}};
    on_permille = 200;
    off_permille = 200;
    corrupt_permille = 0;
    missing_permille = 0;
    missing_report_permille = 0;
    loss_count = 0;
    bursts_lost = 0;
    bursts_reported_missing = 0;
    report_delay = 2000;
    frame_cycles = FRAME_CYCLES;
    send_burst_records = 1'b1;
    rng = 32'h1234_5678 ^ (PORT * 32'h0badcafe);
    pend_head = 0;
    pend_tail = 0;
    frame_number = 0;
    cycle = 0;
    records_sent = 0;
    flood_on = 1'b0;
    flood_used = 1'b0;
    flood_offer = 1'b0;
    flood_sent = 0;
    records_dropped = 0;
    overflow = 0;
    order_frame = -1;
    order_start = -1;
    order_checked = 0;
    order_errors = 0;
    records_injected = 0;
    records_late = 0;
    swap_frame = -1;
    records_swapped = 0;
    map_count[0] = -1;
    map_count[1] = -1;
    map_frame[0] = -1;
    map_frame[1] = -1;
    for (index = 0; index < NALLOC; index = index + 1) begin
      traffic_mode[index] = MODE_IDLE;
      traffic_rate[index] = 0;
      traffic_on[index] = 1'b0;
      queue_words[index] = 0;
    end
  end

  // draw a number below a bound
  function automatic integer draw(input integer bound);
    begin
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 17);
      rng = rng ^ (rng << 5);
      draw = (bound <= 1) ? 0 : (rng % bound);
    end
  endfunction

  task automatic set_seed(input integer seed);
    begin
      rng = 32'h1234_5678 ^ seed ^ (PORT * 32'h0badcafe);
      if (rng == 0) rng = 1;
    end
  endtask

  task automatic set_traffic(input integer alloc, input integer mode, input integer rate);
    begin
      traffic_mode[alloc] = mode;
      traffic_rate[alloc] = rate;
      traffic_on[alloc] = (mode == MODE_SATURATED);
    end
  endtask

  // load the map used for a frame, one descriptor at a time
  task automatic begin_map(input integer frame);
    begin
      map_frame[frame % 2] = frame;
      map_count[frame % 2] = 0;
    end
  endtask

  task automatic add_grant(input integer frame, input [LR_GD_W-1:0] descriptor, input integer onu);
    integer slot;
    begin
      slot = frame % 2;
      if (map_count[slot] < MAXD) begin
        map_desc[slot*MAXD+map_count[slot]] = descriptor;
        map_onu[slot*MAXD+map_count[slot]] = onu;
        map_window[slot*MAXD+map_count[slot]] = 1'b0;
        map_count[slot] = map_count[slot] + 1;
      end
    end
  endtask

  // the grant added last fills a quiet window, which gets no burst record
  task automatic mark_window(input integer frame);
    integer slot;
    begin
      slot = frame % 2;
      if (map_count[slot] > 0) map_window[slot*MAXD+map_count[slot]-1] = 1'b1;
    end
  endtask

  // queue one record for a cycle, with the frame of a played burst or -1
  task automatic push_record(input [LR_ST_W-1:0] record, input integer due, input integer frame);
    begin
      if (pend_tail - pend_head >= DEPTH) overflow = overflow + 1;
      else begin
        pend_data[pend_tail%DEPTH] = record;
        pend_due[pend_tail%DEPTH] = due;
        pend_frame[pend_tail%DEPTH] = frame;
        pend_tail = pend_tail + 1;
      end
    end
  endtask

  // Burst records of verdict 0 or 1 must leave in reception order: frame by frame, and in
  // ascending start word within a frame. Records that a test queues by hand are only counted,
  // and so are records sent at or after the frame start that closes their frame.
  task automatic check_order(input [LR_ST_W-1:0] record, input integer frame, input integer now_frame);
    integer start;
    begin
      start = record[LR_ST_BSTART_LSB+:LR_WORD_W];
      if (record[LR_ST_KIND] == LR_ST_KIND_BURST && record[LR_ST_VERDICT_LSB+:2] != LR_VERDICT_ROGUE) begin
        if (frame < 0) begin
          records_injected = records_injected + 1;
        end else begin
          if (frame < order_frame || (frame == order_frame && start <= order_start)) begin
            order_errors = order_errors + 1;
            $display("ERROR: port %0d upstream framer: burst record of frame %0d word %0d sent after frame %0d word %0d",
                     PORT, frame, start, order_frame, order_start);
          end
          if (now_frame >= frame + 2) records_late = records_late + 1;
          order_frame = frame;
          order_start = start;
          order_checked = order_checked + 1;
        end
      end
    end
  endtask

  // send a report now, outside any burst
  task automatic inject_report(input integer alloc, input integer occupancy, input integer tag);
    reg [LR_ST_W-1:0] record;
    begin
      record = {LR_ST_W{1'b0}};
      record[LR_ST_KIND] = LR_ST_KIND_ALLOC;
      record[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = alloc;
      record[LR_ST_RPRES] = 1'b1;
      record[LR_ST_OCC_LSB+:LR_OCC_W] = occupancy;
      record[LR_ST_FTAG_LSB+:LR_FTAG_W] = tag;
      push_record(record, cycle, -1);
    end
  endtask

  // lose every burst of an ONU in a run of frames
  task automatic lose_onu(input integer onu, input integer first, input integer frames);
    begin
      if (loss_count < NLOSS) begin
        loss_onu[loss_count] = onu;
        loss_first[loss_count] = first;
        loss_last[loss_count] = first + frames - 1;
        loss_count = loss_count + 1;
      end
    end
  endtask

  function automatic bit lost(input integer onu, input integer frame);
    integer k;
    begin
      lost = 1'b0;
      for (k = 0; k < loss_count; k = k + 1)
        if (loss_onu[k] == onu && frame >= loss_first[k] && frame <= loss_last[k]) lost = 1'b1;
    end
  endfunction

  // queue a burst record of any verdict, after a delay
  task automatic push_burst_record(input integer onu, input integer start, input integer verdict,
                                   input integer tag, input integer delay);
    reg [LR_ST_W-1:0] record;
    begin
      record = {LR_ST_W{1'b0}};
      record[LR_ST_KIND] = LR_ST_KIND_BURST;
      record[LR_ST_ONU_LSB+:LR_ONU_W] = onu;
      record[LR_ST_BSTART_LSB+:LR_WORD_W] = start;
      record[LR_ST_VERDICT_LSB+:2] = verdict;
      record[LR_ST_FTAG_LSB+:LR_FTAG_W] = tag;
      push_record(record, cycle + delay, -1);
    end
  endtask

  // queue an allocation record without a report, after a delay
  task automatic push_used_record(input integer alloc, input integer used, input integer tag, input integer delay);
    reg [LR_ST_W-1:0] record;
    begin
      record = {LR_ST_W{1'b0}};
      record[LR_ST_KIND] = LR_ST_KIND_ALLOC;
      record[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = alloc;
      record[LR_ST_USED_LSB+:LR_WORD_W] = used;
      record[LR_ST_FTAG_LSB+:LR_FTAG_W] = tag;
      push_record(record, cycle + delay, -1);
    end
  endtask

  // fill the queues for one frame
  task automatic arrivals;
    integer alloc;
    begin
      for (alloc = 0; alloc < NALLOC; alloc = alloc + 1) begin
        if (traffic_mode[alloc] == MODE_ON_OFF) begin
          if (traffic_on[alloc] && draw(1000) < off_permille) traffic_on[alloc] = 1'b0;
          else if (!traffic_on[alloc] && draw(1000) < on_permille) traffic_on[alloc] = 1'b1;
        end
        if (traffic_mode[alloc] != MODE_IDLE && traffic_on[alloc])
          queue_words[alloc] = (queue_words[alloc] + traffic_rate[alloc] > OCC_MAX) ? OCC_MAX :
              queue_words[alloc] + traffic_rate[alloc];
      end
    end
  endtask

  // drain the queues by the map of a frame and schedule its records
  task automatic play_map(input integer frame, input integer fs_cycle);
    integer slot;
    integer item;
    integer alloc;
    integer start;
    integer size;
    integer used;
    integer due;
    integer previous_end;
    integer previous_onu;
    reg [LR_GD_W-1:0] descriptor;
    reg [LR_ST_W-1:0] record;
    reg [LR_ST_W-1:0] held;
    reg holding;
    reg swapped;
    reg missing;
    begin
      slot = frame % 2;
      holding = 1'b0;
      swapped = 1'b0;
      held = {LR_ST_W{1'b0}};
      if (map_frame[slot] == frame && map_count[slot] > 0) begin
        previous_end = -1;
        previous_onu = -1;
        missing = 1'b0;
        for (item = 0; item < map_count[slot]; item = item + 1) begin
          descriptor = map_desc[slot*MAXD+item];
          alloc = descriptor[LR_GD_ALLOC_LSB+:LR_ALLOC_W];
          start = descriptor[LR_GD_START_LSB+:LR_WORD_W];
          size = descriptor[LR_GD_SIZE_LSB+:LR_WORD_W];
          if (size != 0) begin
            due = fs_cycle + ((start + size) * frame_cycles) / LR_FRAME_WORDS + report_delay;

            // burst record on the first grant of a burst, none or a missing one for a lost burst
            if (map_window[slot*MAXD+item]) begin
              missing = 1'b0;
            end else if (map_onu[slot*MAXD+item] != previous_onu || start != previous_end) begin
              missing = ((missing_permille > 0) && (draw(1000) < missing_permille)) ||
                  lost(map_onu[slot*MAXD+item], frame);
              if (missing) bursts_lost = bursts_lost + 1;
              if (send_burst_records && (!missing || (missing_report_permille > 0 &&
                                                      draw(1000) < missing_report_permille))) begin
                record = {LR_ST_W{1'b0}};
                record[LR_ST_KIND] = LR_ST_KIND_BURST;
                record[LR_ST_ONU_LSB+:LR_ONU_W] = map_onu[slot*MAXD+item];
                record[LR_ST_BSTART_LSB+:LR_WORD_W] = start;
                record[LR_ST_VERDICT_LSB+:2] = missing ? LR_VERDICT_MISSING : LR_VERDICT_RECEIVED;
                record[LR_ST_FTAG_LSB+:LR_FTAG_W] = frame % 16;

                // hold the first record of a swapped frame until the second has been queued
                if (frame == swap_frame && !holding && !swapped) begin
                  held = record;
                  holding = 1'b1;
                end else begin
                  push_record(record, due, frame);
                  if (holding) begin
                    push_record(held, due, -1);
                    holding = 1'b0;
                    swapped = 1'b1;
                    records_swapped = records_swapped + 1;
                  end
                end
                if (missing) bursts_reported_missing = bursts_reported_missing + 1;
              end
            end
            previous_end = map_window[slot*MAXD+item] ? -1 : start + size;
            previous_onu = map_window[slot*MAXD+item] ? -1 : map_onu[slot*MAXD+item];

            // allocation record, its report after the burst
            used = (queue_words[alloc] < size) ? queue_words[alloc] : size;
            if (missing) used = 0;
            queue_words[alloc] = queue_words[alloc] - used;
            if (!missing) begin
              record = {LR_ST_W{1'b0}};
              record[LR_ST_KIND] = LR_ST_KIND_ALLOC;
              record[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = alloc;
              record[LR_ST_USED_LSB+:LR_WORD_W] = used;
              record[LR_ST_FTAG_LSB+:LR_FTAG_W] = frame % 16;
              if (descriptor[LR_GD_RREQ]) begin
                record[LR_ST_RPRES] = 1'b1;
                record[LR_ST_OCC_LSB+:LR_OCC_W] = queue_words[alloc];
                if (corrupt_permille > 0 && draw(1000) < corrupt_permille) begin
                  record[LR_ST_CORRUPT] = 1'b1;
                  record[LR_ST_OCC_LSB+:LR_OCC_W] = draw(OCC_MAX);
                end
              end
              push_record(record, due, -1);
            end
          end
        end
        if (holding) begin
          push_record(held, due, -1);
          records_swapped = records_swapped + 1;
        end
      end
    end
  endtask

  // drop everything in flight after a block reset
  task automatic flush;
    begin
      pend_head = pend_tail;
      flood_offer = 1'b0;
      frame_number = 0;
      order_frame = -1;
      order_start = -1;
      map_frame[0] = -1;
      map_frame[1] = -1;
    end
  endtask

  function automatic [LR_ST_W-1:0] flood_record(input integer frame);
    reg [LR_ST_W-1:0] record;
    begin
      record = {LR_ST_W{1'b0}};
      record[LR_ST_KIND] = LR_ST_KIND_ALLOC;
      record[LR_ST_ALLOC_LSB+:LR_ALLOC_W] = draw(NALLOC);
      if (flood_used) begin
        record[LR_ST_USED_LSB+:LR_WORD_W] = 1 + draw(8);
      end else begin
        record[LR_ST_RPRES] = 1'b1;
        record[LR_ST_OCC_LSB+:LR_OCC_W] = 1 + draw(4000);
      end
      record[LR_ST_FTAG_LSB+:LR_FTAG_W] = frame % 16;
      flood_record = record;
    end
  endfunction

  // frames, records and the stream
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      flush;
      status_valid <= 1'b0;
    end else begin
      if (status_valid && status_ready && flood_offer) begin
        flood_sent = flood_sent + 1;
      end else if (status_valid && status_ready) begin
        check_order(pend_data[pend_head%DEPTH], pend_frame[pend_head%DEPTH], frame_number + (frame_start ? 1 : 0));
        pend_head = pend_head + 1;
        records_sent = records_sent + 1;
      end
      if (frame_start) begin
        frame_number = frame_number + 1;
        arrivals;
        play_map(frame_number, cycle);
      end
      if (flood_offer && status_valid && !status_ready) begin
        // hold the offered report until it is taken
      end else if (pend_head != pend_tail && pend_due[pend_head%DEPTH] <= cycle) begin
        flood_offer = 1'b0;
        status_valid <= 1'b1;
        status_data <= pend_data[pend_head%DEPTH];
      end else if (flood_on) begin
        flood_offer = 1'b1;
        status_valid <= 1'b1;
        status_data <= flood_record(frame_number);
      end else begin
        flood_offer = 1'b0;
        status_valid <= 1'b0;
        status_data <= {LR_ST_W{1'b0}};
      end
    end
  end

endmodule
