// Frame-start and cut-off strobes
module lr_strobe_bfm #(
    parameter integer NPORT = 4,
    parameter integer FRAME_CYCLES = 50000
) (
    input wire clk,
    output reg [NPORT-1:0] frame_start,
    output reg [NPORT-1:0] cutoff
);

  // per-port timing, in cycles
  reg running[0:NPORT-1];
  integer cycle;
  integer next_fs[0:NPORT-1];
  integer last_fs[0:NPORT-1];
  integer next_co[0:NPORT-1];
  integer co_offset[0:NPORT-1];
  integer early_offset[0:NPORT-1];
  integer drift[0:NPORT-1];
  integer jitter[0:NPORT-1];
  integer fs_count[0:NPORT-1];
  integer co_count[0:NPORT-1];
  integer seed;
  integer frame_length;
  integer port_index;

  initial begin
    frame_start = {NPORT{1'b0}};
    cutoff = {NPORT{1'b0}};
    cycle = 0;
    seed = 1;
    frame_length = FRAME_CYCLES;
    for (port_index = 0; port_index < NPORT; port_index = port_index + 1) begin
      running[port_index] = 1'b0;
      next_fs[port_index] = -1;
      last_fs[port_index] = -1;
      next_co[port_index] = -1;
      co_offset[port_index] = 46000;
      early_offset[port_index] = -1;
      drift[port_index] = 0;
      jitter[port_index] = 0;
      fs_count[port_index] = 0;
      co_count[port_index] = 0;
    end
  end

  // start a port with its first frame start after a delay
  task automatic start_port(input integer port, input integer first_delay, input integer cutoff_offset,
                            input integer period_drift, input integer period_jitter);
    begin
      running[port] = 1'b1;
      next_fs[port] = cycle + first_delay;
      co_offset[port] = cutoff_offset;
      drift[port] = period_drift;
      jitter[port] = period_jitter;
    end
  endtask

  task automatic stop_port(input integer port);
    begin
      running[port] = 1'b0;
      next_fs[port] = -1;
      next_co[port] = -1;
    end
  endtask

  // move the cut-off of the current or next frame to an offset from its frame start
  task automatic early_cutoff(input integer port, input integer offset);
    begin
      if (next_co[port] < 0) early_offset[port] = offset;
      else if (last_fs[port] + offset > cycle + 1) next_co[port] = last_fs[port] + offset;
      else next_co[port] = cycle + 2;
    end
  endtask

  // draw one frame period
  function automatic integer frame_period(input integer port);
    integer spread;
    begin
      spread = 2 * jitter[port] + 1;
      frame_period = frame_length + drift[port];
      if (jitter[port] > 0) frame_period = frame_period + ($urandom % spread) - jitter[port];
    end
  endfunction

  // drive the strobes
  always @(posedge clk) begin
    cycle = cycle + 1;
    for (port_index = 0; port_index < NPORT; port_index = port_index + 1) begin
      frame_start[port_index] <= 1'b0;
      cutoff[port_index] <= 1'b0;
      if (running[port_index] && next_fs[port_index] == cycle + 1) begin
        frame_start[port_index] <= 1'b1;
        fs_count[port_index] <= fs_count[port_index] + 1;
        last_fs[port_index] = cycle + 1;
        if (early_offset[port_index] >= 0) begin
          next_co[port_index] = cycle + 1 + early_offset[port_index];
          early_offset[port_index] = -1;
        end else begin
          next_co[port_index] = cycle + 1 + co_offset[port_index];
        end
        next_fs[port_index] = cycle + 1 + frame_period(port_index);
      end
      if (running[port_index] && next_co[port_index] == cycle + 1) begin
        cutoff[port_index] <= 1'b1;
        co_count[port_index] <= co_count[port_index] + 1;
        next_co[port_index] = -1;
      end
    end
  end

endmodule
