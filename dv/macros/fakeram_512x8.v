// ASAP7 fakeram_512x8 simulation model
module fakeram_512x8 (
    input  wire       clk,
    input  wire       ce_in,
    input  wire       we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output reg  [7:0] rd_out
);

  reg [7:0] mem[0:511];

  // registered read, output undefined after a write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {8{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
