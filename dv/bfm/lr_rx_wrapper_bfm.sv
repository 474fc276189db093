// Burst-mode receiver wrapper
module lr_rx_wrapper_bfm #(
    parameter integer PORT = 0,
    parameter integer RING = 2048
) (
    input wire clk,
    input wire rst_n,
    input wire cutoff,
    input wire timeline_valid,
    output reg timeline_ready,
    input wire [30:0] timeline_data
);

`include "lr_defs.vh"

  localparam integer MAXB = 600;

  // backpressure: ready percentage, a hold until a cycle, and a guard before each cut-off
  integer ready_percent;
  integer hold_until;
  integer guard_cycles;
  reg [31:0] rng;

  // events accepted since reset, numbered like the model's prediction and compared by the testbench
  reg [LR_TL_W-1:0] rx_event[0:RING-1];
  integer rx_cycle[0:RING-1];
  integer rx_count;
  integer compared;
  integer cycle;
  integer last_co_cycle;
  integer stalled_cycles;

  // rogue energy seen in the frames of the received timeline
  integer rogue_permille;
  integer rogue_per_burst;
  integer rogue_frame[0:MAXB-1];
  integer rogue_word[0:MAXB-1];
  integer rogue_onu[0:MAXB-1];
  integer rogue_head;
  integer rogue_tail;
  integer co_period;

  initial begin
    timeline_ready = 1'b0;
    ready_percent = 100;
    hold_until = 0;
    guard_cycles = 4000;
    rng = 32'h2545_F491 ^ (PORT * 32'h9E37_79B9);
    rx_count = 0;
    compared = 0;
    cycle = 0;
    last_co_cycle = -1;
    stalled_cycles = 0;
    rogue_permille = 0;
    rogue_per_burst = 1;
    rogue_head = 0;
    rogue_tail = 0;
    co_period = 50000;
    void'($value$plusargs("frame_cycles=%d", co_period));
  end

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
      rng = 32'h2545_F491 ^ seed ^ (PORT * 32'h9E37_79B9);
      if (rng == 0) rng = 1;
    end
  endtask

  function automatic string text(input [LR_TL_W-1:0] event_word);
    text = $sformatf("%s stamp %0d onu %0d prof %0d ftag %0d", event_word[LR_TL_TYPE] ? "enable" : "reset",
                     event_word[LR_TL_STAMP_LSB+:LR_WORD_W], event_word[LR_TL_ONU_LSB+:LR_ONU_W],
                     event_word[LR_TL_PROF_LSB+:LR_PROF_W], event_word[LR_TL_FTAG_LSB+:LR_FTAG_W]);
  endfunction

  // Energy is seen with probability rogue_permille at each burst reset event. The block does
  // not match rogue records, so the word is drawn anywhere in the frame.
  task automatic note_rogue(input [LR_TL_W-1:0] event_word);
    integer k;
    begin
      if (event_word[LR_TL_TYPE] == LR_TL_RESET && rogue_permille > 0 && draw(1000) < rogue_permille) begin
        for (k = 0; k < rogue_per_burst && rogue_tail - rogue_head < MAXB; k = k + 1) begin
          rogue_frame[rogue_tail%MAXB] = event_word[LR_TL_FTAG_LSB+:LR_FTAG_W];
          rogue_word[rogue_tail%MAXB] = draw(LR_FRAME_WORDS);
          rogue_onu[rogue_tail%MAXB] = event_word[LR_TL_ONU_LSB+:LR_ONU_W];
          rogue_tail = rogue_tail + 1;
        end
      end
    end
  endtask

  // the next rogue record to send, if any
  task automatic take_rogue(output bit valid, output integer frame_tag, output integer word, output integer onu);
    begin
      valid = (rogue_head != rogue_tail);
      frame_tag = 0;
      word = 0;
      onu = 0;
      if (valid) begin
        frame_tag = rogue_frame[rogue_head%MAXB];
        word = rogue_word[rogue_head%MAXB];
        onu = rogue_onu[rogue_head%MAXB];
        rogue_head = rogue_head + 1;
      end
    end
  endtask

  // The events of the map used for frame n+1 must be accepted before CO(n+1), so ready is
  // held high for the guard time before the next cut-off is due, whatever the test asks.
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      rx_count = 0;
      compared = 0;
      rogue_head = rogue_tail;
      last_co_cycle = -1;
      timeline_ready <= 1'b0;
    end else begin
      if (timeline_valid && timeline_ready) begin
        rx_event[rx_count%RING] = timeline_data;
        rx_cycle[rx_count%RING] = cycle;
        rx_count = rx_count + 1;
        note_rogue(timeline_data);
      end
      if (timeline_valid && !timeline_ready) stalled_cycles = stalled_cycles + 1;
      if (cutoff) begin
        if (last_co_cycle >= 0) co_period = cycle - last_co_cycle;
        last_co_cycle = cycle;
      end
      if (last_co_cycle >= 0 && cycle >= last_co_cycle + co_period - guard_cycles) timeline_ready <= 1'b1;
      else if (cycle < hold_until) timeline_ready <= 1'b0;
      else timeline_ready <= (draw(100) < ready_percent);
    end
  end

endmodule
