// APB4 master
module lr_apb_bfm #(
    parameter integer ADDR_W = 18,
    parameter integer WAIT_LIMIT = 200000
) (
    input wire clk,
    input wire rst_n,
    output reg psel,
    output reg penable,
    output reg pwrite,
    output reg [ADDR_W-1:0] paddr,
    output reg [31:0] pwdata,
    output reg [3:0] pstrb,
    output reg [2:0] pprot,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr
);

  reg busy;
  integer transfers;
  integer wait_cycles;
  integer timeouts;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {ADDR_W{1'b0}};
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    busy = 1'b0;
    transfers = 0;
    wait_cycles = 0;
    timeouts = 0;
  end

  // one transfer, setup phase in the next cycle
  task automatic apb_transfer(input bit write, input [ADDR_W-1:0] address, input [31:0] data,
                              output [31:0] read_data, output bit error);
    integer waited;
    begin
      while (busy) @(posedge clk);
      busy = 1'b1;

      // setup phase
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= write;
      paddr <= address;
      pwdata <= write ? data : 32'd0;
      pstrb <= write ? 4'hF : 4'h0;
      pprot <= 3'd0;
      @(posedge clk);

      // access phase, sampled at each edge until pready
      penable <= 1'b1;
      waited = 0;
      @(posedge clk);
      while (!pready && waited < WAIT_LIMIT) begin
        waited = waited + 1;
        @(posedge clk);
      end
      if (!pready) timeouts = timeouts + 1;
      read_data = prdata;
      error = pslverr || !pready;
      wait_cycles = wait_cycles + waited;
      transfers = transfers + 1;

      // idle
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      busy = 1'b0;
    end
  endtask

  task automatic apb_write(input [ADDR_W-1:0] address, input [31:0] data, output bit error);
    reg [31:0] unused;
    begin
      apb_transfer(1'b1, address, data, unused, error);
    end
  endtask

  task automatic apb_read(input [ADDR_W-1:0] address, output [31:0] data, output bit error);
    begin
      apb_transfer(1'b0, address, 32'd0, data, error);
    end
  endtask

endmodule
