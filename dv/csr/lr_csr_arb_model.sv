// Slice grant model with random delays
module lr_csr_arb_model #(
    parameter integer NPORT = 4,
    parameter integer NREQ  = 3,
    parameter integer STREAM = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [NPORT-1:0] block,
    input wire [NPORT*NREQ-1:0] req,
    output reg [NPORT*NREQ-1:0] gnt
);

  `include "lr_csr_stream.svh"

  integer grant_percent = 50;
  reg [NPORT-1:0] slot_q;
  reg [7:0] pointer_q[0:NPORT-1];
  integer p;
  integer r;
  integer k;
  integer pick;
  `include "lr_csr_stream_draw.svh"

  // draw the cycles in which a slice has a free slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {NPORT{1'b0}};
      for (p = 0; p < NPORT; p = p + 1) begin
        pointer_q[p] <= 8'd0;
      end
    end else begin
      for (p = 0; p < NPORT; p = p + 1) begin
        slot_q[p] <= (draw() % 100) < grant_percent;
        for (r = 0; r < NREQ; r = r + 1) begin
          if (gnt[p*NREQ+r]) begin
            pointer_q[p] <= 8'((r + 1) % NREQ);
          end
        end
      end
    end
  end

  // grant one requester per slice, round robin
  always @(*) begin
    gnt = {NPORT * NREQ{1'b0}};
    for (p = 0; p < NPORT; p = p + 1) begin
      pick = -1;
      for (k = 0; k < NREQ; k = k + 1) begin
        r = (pointer_q[p] + k) % NREQ;
        if ((pick < 0) && req[p*NREQ+r]) begin
          pick = r;
        end
      end
      if ((pick >= 0) && slot_q[p] && !block[p]) begin
        gnt[p*NREQ+pick] = 1'b1;
      end
    end
  end

endmodule
