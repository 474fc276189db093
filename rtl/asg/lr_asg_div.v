// Restoring divider
module lr_asg_div #(
    parameter integer NUM_W = 24,
    parameter integer DEN_W = 18
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             div_start,
    input  wire [NUM_W-1:0] div_num,
    input  wire [DEN_W-1:0] div_den,
    output wire             div_busy,
    output reg              div_done,
    output wire [NUM_W-1:0] div_quot,
    output wire [DEN_W-1:0] div_rem
);

  localparam integer STEP_W = $clog2(NUM_W + 1);

  reg               div_busy_q;
  reg  [STEP_W-1:0] div_step_q;
  reg  [ NUM_W-1:0] div_quot_q;
  reg  [ DEN_W-1:0] div_rem_q;
  reg  [ DEN_W-1:0] div_den_q;

  wire [   DEN_W:0] div_trial = {div_rem_q, div_quot_q[NUM_W-1]};
  wire              div_fits = div_trial >= {1'b0, div_den_q};
  wire [ DEN_W-1:0] div_less = div_trial[DEN_W-1:0] - div_den_q;

  // shift one quotient bit per cycle, most significant first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
      div_step_q <= {STEP_W{1'b0}};
      div_done   <= 1'b0;
    end else begin
      div_done <= 1'b0;
      if (div_start) begin
        div_busy_q <= 1'b1;
        div_step_q <= NUM_W[STEP_W-1:0];
      end else if (div_busy_q) begin
        div_step_q <= div_step_q - 1'b1;
        if (div_step_q == 1) begin
          div_busy_q <= 1'b0;
          div_done   <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (div_start) begin
      div_quot_q <= div_num;
      div_rem_q  <= {DEN_W{1'b0}};
      div_den_q  <= div_den;
    end else if (div_busy_q) begin
      div_quot_q <= {div_quot_q[NUM_W-2:0], div_fits};
      div_rem_q  <= div_fits ? div_less : div_trial[DEN_W-1:0];
    end
  end

  assign div_busy = div_busy_q;
  assign div_quot = div_quot_q;
  assign div_rem  = div_rem_q;

endmodule
