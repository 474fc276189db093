// lr_arb_rr round-robin testbench
`timescale 1ns / 1ps

module lr_arb_rr_tb;

  localparam integer CYCLES = 4000;

  `include "lr_tb_check.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // stimulus, driven at the falling edge
  logic block = 1'b0;
  logic [0:0] req_one = '0;
  logic [1:0] req_two = '0;
  logic [2:0] req_three = '0;
  wire [0:0] gnt_one;
  wire [1:0] gnt_two;
  wire [2:0] gnt_three;

  lr_arb_rr #(
      .NREQ(1)
  ) dut_one (
      .clk(clk),
      .rst_n(rst_n),
      .rr_block(block),
      .rr_req(req_one),
      .rr_gnt(gnt_one)
  );

  lr_arb_rr #(
      .NREQ(2)
  ) dut_two (
      .clk(clk),
      .rst_n(rst_n),
      .rr_block(block),
      .rr_req(req_two),
      .rr_gnt(gnt_two)
  );

  lr_arb_rr #(
      .NREQ(3)
  ) dut_three (
      .clk(clk),
      .rst_n(rst_n),
      .rr_block(block),
      .rr_req(req_three),
      .rr_gnt(gnt_three)
  );

  // Reference arbiter: search from the requester after the last winner,
  // starting at requester 0 after reset.
  integer last_two;
  integer last_three;

  function automatic integer expect_winner(input integer nreq, input integer last, input logic [2:0] req);
    integer step;
    integer index;
    begin
      expect_winner = -1;
      for (step = 1; step <= nreq; step = step + 1) begin
        index = (last + step) % nreq;
        if (expect_winner < 0 && req[index]) expect_winner = index;
      end
    end
  endfunction

  function automatic logic [2:0] one_hot(input integer index);
    begin
      one_hot = index < 0 ? 3'b000 : 3'b001 << index;
    end
  endfunction

  // compare every grant with the reference before the edge that takes it
  task automatic check_grants;
    integer winner;
    logic [2:0] expected;
    begin
      tb_check(gnt_one === (block ? 1'b0 : req_one),
               $sformatf("NREQ 1: grant %b for request %b, block %b", gnt_one, req_one, block));

      winner = block ? -1 : expect_winner(2, last_two, {1'b0, req_two});
      expected = one_hot(winner);
      tb_check(gnt_two === expected[1:0],
               $sformatf("NREQ 2: grant %b for request %b, expected winner %0d", gnt_two, req_two, winner));
      if (winner >= 0) last_two = winner;

      winner = block ? -1 : expect_winner(3, last_three, req_three);
      tb_check(gnt_three === one_hot(winner),
               $sformatf("NREQ 3: grant %b for request %b, expected winner %0d", gnt_three, req_three, winner));
      if (winner >= 0) last_three = winner;
    end
  endtask

  integer seed;
  integer cycle;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("arb_rr: seed %0d, %0d cycles at 1, 2 and 3 requesters", seed, CYCLES);
    last_two = 1;
    last_three = 2;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // random requests and blocks, checked at every cycle
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      req_one = $random(seed);
      req_two = $random(seed);
      req_three = $random(seed);
      block = ($random(seed) & 7) == 0;
      #0.1;
      check_grants;
      @(negedge clk);
      if (cycle % 1000 == 999) $display("arb_rr: %0d cycles, %0d checks", cycle + 1, tb_checks);
    end
    tb_finish;
  end

endmodule
