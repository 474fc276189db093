// ASAP7 fakeram7_2048x39 simulation model
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem[0:2047];

  // registered read, output undefined after a write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {39{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
