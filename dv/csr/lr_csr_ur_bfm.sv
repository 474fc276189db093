// Unit register responder for unit tests
module lr_csr_ur_bfm #(
    parameter integer NTGT = 3,
    parameter integer MON  = 2,
    parameter integer STREAM = 0
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire [NTGT-1:0] req,
    input wire write,
    input wire [1:0] port,
    input wire [15:0] addr,
    input wire [31:0] wdata,
    input wire [3:0] strb,
    output reg [NTGT-1:0] done,
    output reg [NTGT*32-1:0] rdata,
    output reg [NTGT-1:0] err
);

  `include "lr_csr_stream.svh"

  // answer latency 1 to lat_max cycles, error in err_percent of the answers
  integer lat_max = 6;
  integer err_percent = 30;

  integer requests = 0;
  integer errors = 0;

  // request being served and its answer
  bit busy = 0;
  integer left = 0;
  integer target = 0;
  bit seen_write;
  reg [1:0] seen_port;
  reg [15:0] seen_addr;
  reg [31:0] seen_wdata;
  reg [3:0] seen_strb;
  bit answer_err;
  reg [31:0] answer_rdata;

  `include "lr_csr_stream_draw.svh"

  initial begin
    done  = '0;
    rdata = '0;
    err   = '0;
  end

  task automatic fail(input string message);
    errors = errors + 1;
    $display("ERROR %0t: unit bus: %s", $time, message);
  endtask

  // take a request and check that the bus holds it
  always @(posedge clk) begin
    if (!rst_n) begin
      busy = 0;
    end else begin
      if (req != '0) begin
        if (!$onehot(req)) fail($sformatf("request %b is not one-hot", req));
        if (busy) fail("request while another one is served");
        if (req[MON] && !init_done) fail("counter request before initialization");
        requests = requests + 1;
        busy = 1;
        left = 1 + (draw() % lat_max);
        for (int t = 0; t < NTGT; t++) if (req[t]) target = t;
        seen_write = write;
        seen_port = port;
        seen_addr = addr;
        seen_wdata = wdata;
        seen_strb = strb;
        answer_err = (draw() % 100) < err_percent;
        answer_rdata = draw();
      end else if (busy) begin
        if (write !== seen_write || port !== seen_port || addr !== seen_addr ||
            (seen_write && (wdata !== seen_wdata || strb !== seen_strb))) begin
          fail("request fields changed before done");
        end
      end
    end
  end

  // drive done, read data and error in the cycle that the latency ends
  always @(negedge clk) begin
    done  = '0;
    rdata = '0;
    err   = '0;
    if (rst_n && busy) begin
      left = left - 1;
      if (left == 0) begin
        busy = 0;
        done[target] = 1'b1;
        err[target] = answer_err;
        rdata[target*32+:32] = answer_rdata;
      end
    end
  end

endmodule
