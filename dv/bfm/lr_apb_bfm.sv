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

  localparam integer IDLE = 0;
  localparam integer SETUP = 1;
  localparam integer ACCESS = 2;

  // one request at a time, served by the bus process
  reg busy;
  reg request;
  reg request_write;
  reg [ADDR_W-1:0] request_address;
  reg [31:0] request_data;
  reg done;
  reg completed;
  reg [31:0] response_data;
  reg response_error;
  integer state;
  integer waited;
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
    request = 1'b0;
    done = 1'b0;
    completed = 1'b0;
    state = IDLE;
    waited = 0;
    transfers = 0;
    wait_cycles = 0;
    timeouts = 0;
  end

  // drive the bus between edges, so a request made at an edge has its setup phase in the next cycle
  always @(negedge clk) begin
    case (state)
      IDLE: begin
        if (request) begin
          psel = 1'b1;
          penable = 1'b0;
          pwrite = request_write;
          paddr = request_address;
          pwdata = request_write ? request_data : 32'd0;
          pstrb = request_write ? 4'hF : 4'h0;
          state = SETUP;
        end
      end
      SETUP: begin
        penable = 1'b1;
        waited = 0;
        state = ACCESS;
      end
      default: begin
        if (completed || waited >= WAIT_LIMIT) begin
          if (!completed) begin
            timeouts = timeouts + 1;
            response_data = 32'd0;
            response_error = 1'b1;
            done = 1'b1;
            request = 1'b0;
          end
          completed = 1'b0;
          psel = 1'b0;
          penable = 1'b0;
          pwrite = 1'b0;
          pstrb = 4'h0;
          state = IDLE;
        end else begin
          waited = waited + 1;
        end
      end
    endcase
  end

  // sample the end of the access phase at the edge
  always @(posedge clk) begin
    if (state == ACCESS && psel && penable && pready && !completed) begin
      response_data = prdata;
      response_error = pslverr;
      completed = 1'b1;
      done = 1'b1;
      request = 1'b0;
      transfers = transfers + 1;
      wait_cycles = wait_cycles + waited;
    end
  end

  // one transfer, returns after its completing edge
  task automatic apb_transfer(input bit write, input [ADDR_W-1:0] address, input [31:0] data,
                              output [31:0] read_data, output bit error);
    begin
      while (busy) @(posedge clk);
      busy = 1'b1;
      request_write = write;
      request_address = address;
      request_data = data;
      done = 1'b0;
      request = 1'b1;
      while (!done) @(posedge clk);
      read_data = response_data;
      error = response_error;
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
