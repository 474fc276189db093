// APB4 master for unit tests
module lr_csr_apb_bfm #(
    parameter integer MAX_WAIT = 20000,
    parameter integer STREAM = 0
) (
    input wire clk,
    output reg psel,
    output reg penable,
    output reg pwrite,
    output reg [17:0] paddr,
    output reg [31:0] pwdata,
    output reg [3:0] pstrb,
    output reg [2:0] pprot,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr
);

  `include "lr_csr_stream.svh"

  integer last_waits = 0;
  integer timeouts = 0;
  reg early_start = 1'b0;
  `include "lr_csr_stream_draw.svh"

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 18'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
  end

  // drive the setup phase now, for an access in the first cycle after reset
  task automatic setup_now(input bit write, input [17:0] addr, input [31:0] data, input [3:0] strb);
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = data;
      pstrb = strb;
      pprot = 3'(draw());
      early_start = 1'b1;
    end
  endtask

  // run one transfer, setup on the next clock edge
  task automatic xfer(input bit write, input [17:0] addr, input [31:0] data, input [3:0] strb,
                      output [31:0] rdata, output bit err);
    integer waits;
    begin
      if (!early_start) begin
        @(posedge clk);
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= write;
        paddr <= addr;
        pwdata <= data;
        pstrb <= strb;
        pprot <= 3'(draw());
      end
      early_start = 1'b0;
      @(posedge clk);
      penable <= 1'b1;
      waits = 0;
      @(negedge clk);
      while (!pready && (waits < MAX_WAIT)) begin
        waits = waits + 1;
        @(negedge clk);
      end
      if (!pready) begin
        timeouts = timeouts + 1;
        $display("ERROR %0t: APB transfer to %h timed out", $time, addr);
      end
      last_waits = waits;
      rdata = prdata;
      err = pslverr;
      @(posedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

endmodule
