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

  // sequence of accesses run by the bus process, so that PSEL can stay high between them
  localparam integer SEQ_MAX = 64;
  reg seq_write[0:SEQ_MAX-1];
  reg [ADDR_W-1:0] seq_address[0:SEQ_MAX-1];
  reg [31:0] seq_data[0:SEQ_MAX-1];
  integer seq_gap[0:SEQ_MAX-1];
  reg [31:0] seq_read_data[0:SEQ_MAX-1];
  reg seq_error[0:SEQ_MAX-1];
  integer seq_waits[0:SEQ_MAX-1];
  integer seq_wait_total;
  integer seq_count;
  integer seq_index;
  integer seq_idle;
  integer seq_limit;
  reg seq_request;
  reg seq_running;
  reg seq_timeout;

  // one access of the sequence repeated until its read data match
  integer seq_poll_index;
  reg [31:0] seq_poll_mask;
  reg [31:0] seq_poll_value;
  integer seq_polls;
  integer seq_poll_limit;
  reg seq_poll_missed;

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
    seq_count = 0;
    seq_wait_total = 0;
    seq_index = 0;
    seq_idle = 0;
    seq_limit = WAIT_LIMIT;
    seq_request = 1'b0;
    seq_running = 1'b0;
    seq_timeout = 1'b0;
    seq_poll_index = -1;
    seq_poll_mask = 32'd0;
    seq_poll_value = 32'd0;
    seq_polls = 0;
    seq_poll_limit = 0;
    seq_poll_missed = 1'b0;
  end

  // setup phase of one access of the sequence
  task automatic seq_setup(input integer index);
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = seq_write[index];
      paddr = seq_address[index];
      pwdata = seq_write[index] ? seq_data[index] : 32'd0;
      pstrb = seq_write[index] ? 4'hF : 4'h0;
      state = SETUP;
    end
  endtask

  // pick the access after the one that just ended
  task automatic seq_advance;
    begin
      if (seq_timeout) begin
        seq_index = seq_count;
      end else if (seq_index == seq_poll_index &&
                   (seq_read_data[seq_index] & seq_poll_mask) != seq_poll_value) begin
        if (seq_polls >= seq_poll_limit) begin
          seq_poll_missed = 1'b1;
          seq_index = seq_count;
        end
      end else begin
        seq_index = seq_index + 1;
      end
    end
  endtask

  // drive the bus between edges, so a request made at an edge has its setup phase in the next cycle
  always @(negedge clk) begin
    case (state)
      IDLE: begin
        if (seq_request) begin
          if (seq_idle >= seq_gap[seq_index]) begin
            seq_running = 1'b1;
            seq_setup(seq_index);
          end else begin
            seq_idle = seq_idle + 1;
          end
        end else if (request) begin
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
        if (seq_running && (completed || waited >= seq_limit)) begin

          // An access past its limit is dropped so that the test can fail instead of hanging.
          if (!completed) begin
            timeouts = timeouts + 1;
            seq_timeout = 1'b1;
            seq_error[seq_index] = 1'b1;
            seq_waits[seq_index] = waited;
            seq_wait_total = seq_wait_total + waited;
          end
          completed = 1'b0;
          seq_advance;
          if (seq_index < seq_count && seq_gap[seq_index] == 0) begin
            seq_setup(seq_index);
          end else begin
            psel = 1'b0;
            penable = 1'b0;
            pwrite = 1'b0;
            pstrb = 4'h0;
            state = IDLE;
            seq_idle = 1;
            if (seq_index >= seq_count) begin
              seq_running = 1'b0;
              seq_request = 1'b0;
              done = 1'b1;
            end
          end
        end else if (!seq_running && (completed || waited >= WAIT_LIMIT)) begin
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
      completed = 1'b1;
      transfers = transfers + 1;
      wait_cycles = wait_cycles + waited;
      if (seq_running) begin
        seq_read_data[seq_index] = prdata;
        seq_error[seq_index] = pslverr;
        seq_waits[seq_index] = waited;
        seq_wait_total = seq_wait_total + waited;
        if (seq_index == seq_poll_index) seq_polls = seq_polls + 1;
      end else begin
        response_data = prdata;
        response_error = pslverr;
        done = 1'b1;
        request = 1'b0;
      end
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

  // Run seq_count accesses of the seq_ arrays, each after seq_gap idle cycles (0 keeps PSEL
  // high from the access before), and give up on an access after wait_limit wait states.
  task automatic apb_sequence(input integer count, input integer wait_limit);
    begin
      while (busy) @(posedge clk);
      busy = 1'b1;
      seq_count = count;
      seq_index = 0;
      seq_idle = 0;
      seq_limit = wait_limit;
      seq_timeout = 1'b0;
      seq_polls = 0;
      seq_poll_missed = 1'b0;
      seq_wait_total = 0;
      done = 1'b0;
      seq_request = (count > 0);
      while (seq_request) @(posedge clk);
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
