// Single-port RAM wrapper
module lr_spram #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ram_ce,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output reg  [        WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  // write or read one word
  always @(posedge clk) begin
    if (ram_ce) begin
      if (ram_we) begin
        ram_array[ram_addr] <= ram_wdata;
        ram_rdata <= {WIDTH{1'bx}};
      end else begin
        ram_rdata <= ram_array[ram_addr];
      end
    end
  end

endmodule
