// RMW issue pick
module lr_rpt_issue #(
    parameter integer NPORT = 4
) (
    clk,
    rst_n,
    issue_slice_ok,
    issue_go,
    issue_sweep,
    issue_update,
    issue_first,
    issue_park,
    issue_park_port,
    issue_pick,
    issue_fire
);

  input wire clk;
  input wire rst_n;
  input wire [NPORT-1:0] issue_slice_ok;
  input wire [NPORT-1:0] issue_go;
  input wire [NPORT-1:0] issue_sweep;
  input wire [NPORT-1:0] issue_update;
  input wire [NPORT-1:0] issue_first;
  input wire issue_park;
  input wire [1:0] issue_park_port;
  output reg [NPORT-1:0] issue_pick;
  output reg [NPORT-1:0] issue_fire;

  // Requesters above the last winner go first, then the others, each group
  // from the lowest index, and a port in issue_first goes ahead of every
  // other. issue_go comes from used_ready late in the cycle, so it takes no
  // part in the pick and only gates the update of the picked port. The turn
  // moves on also when that update is held back, so a port whose used output
  // is full cannot keep the pipeline from the others.
  reg [NPORT-1:0] mask_q;
  reg [NPORT-1:0] request;
  reg [NPORT-1:0] beaten;
  reg park_go;
  integer q;
  integer k;

  always @(*) begin
    request = issue_slice_ok & (issue_sweep | issue_update);
    park_go = 1'b0;
    for (q = 0; q < NPORT; q = q + 1) begin
      beaten[q] = 1'b0;
      for (k = 0; k < NPORT; k = k + 1) begin
        if ((k != q) && ((issue_first[k] && !issue_first[q]) ||
            ((issue_first[k] == issue_first[q]) && ((mask_q[k] && !mask_q[q]) ||
            ((mask_q[k] == mask_q[q]) && (k < q)))))) begin
          beaten[q] = beaten[q] | request[k];
        end
      end
      if (issue_park_port == q[1:0]) begin
        park_go = issue_park && issue_slice_ok[q];
      end
    end
    issue_pick = park_go ? {NPORT{1'b0}} : request & ~beaten;
    issue_fire = issue_pick & (issue_sweep | issue_go);
  end

  // move the turn past the picked port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {NPORT{1'b1}};
    end else if (|issue_pick) begin
      for (q = 0; q < NPORT; q = q + 1) begin
        mask_q[q] <= |(issue_pick & ((1 << q) - 1));
      end
    end
  end

endmodule
