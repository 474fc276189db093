// Round-robin slice arbiter
module lr_arb_rr #(
    parameter integer NREQ = 3
) (
    clk,
    rst_n,
    rr_block,
    rr_req,
    rr_gnt
);

  input wire clk;
  input wire rst_n;
  input wire rr_block;
  input wire [NREQ-1:0] rr_req;
  output wire [NREQ-1:0] rr_gnt;

  // requesters above the last winner go first
  reg  [NREQ-1:0] rr_mask_q;
  wire [NREQ-1:0] rr_masked;
  wire [NREQ-1:0] rr_first_masked;
  wire [NREQ-1:0] rr_first_any;
  wire [NREQ-1:0] rr_below;

  assign rr_masked = rr_req & rr_mask_q;
  assign rr_first_masked = rr_masked & (~rr_masked + 1'b1);
  assign rr_first_any = rr_req & (~rr_req + 1'b1);
  assign rr_gnt = rr_block ? {NREQ{1'b0}} : (|rr_masked) ? rr_first_masked : rr_first_any;

  // move the mask past the winner
  generate
    if (NREQ > 1) begin : g_mask
      assign rr_below = {rr_gnt[NREQ-2:0], 1'b0} - 1'b1;
    end else begin : g_single
      assign rr_below = 1'b1;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {NREQ{1'b1}};
    end else if (|rr_gnt) begin
      rr_mask_q <= ~rr_below;
    end
  end

endmodule
