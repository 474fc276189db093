// Cycle watchdog
module lr_watchdog #(
    parameter integer LIMIT = 200000
) (
    input wire clk,
    input wire enable,
    input wire progress,
    output reg expired
);

  integer idle_cycles;
  integer limit;

  initial begin
    expired = 1'b0;
    idle_cycles = 0;
    limit = LIMIT;
    if ($value$plusargs("watchdog=%d", limit)) $display("watchdog limit %0d cycles", limit);
  end

  // count cycles without progress
  always @(posedge clk) begin
    if (!enable || progress) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles + 1 >= limit) expired <= 1'b1;
    end
  end

endmodule
