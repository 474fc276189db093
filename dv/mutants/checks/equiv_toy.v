// Proof-flow check register
module equiv_toy (
    clk,
    rst_n,
    toy_start,
    toy_stop,
    toy_data,
    toy_out
);

  input wire clk;
  input wire rst_n;
  input wire toy_start;
  input wire toy_stop;
  input wire [1:0] toy_data;
  output wire [1:0] toy_out;

  reg toy_run_q;
  reg toy_flag_q;
  reg [1:0] toy_acc_q;

  // accumulate while running
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toy_run_q <= 1'b0;
      toy_flag_q <= 1'b0;
      toy_acc_q <= 2'd0;
    end else if (toy_start) begin
      toy_run_q <= 1'b1;
      toy_flag_q <= 1'b0;
      toy_acc_q <= 2'd0;
    end else if (toy_run_q) begin
      toy_acc_q <= toy_acc_q ^ toy_data;
      if (toy_stop) begin
        toy_flag_q <= 1'b1;
      end
    end
  end

  assign toy_out = (toy_run_q && !toy_flag_q) ? toy_acc_q : 2'd0;

endmodule
