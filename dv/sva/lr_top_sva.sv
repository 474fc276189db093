// Top-level reset cover points
module lr_top_sva #(
    parameter integer NPORT = 4
) (
    input logic clk,
    input logic rst_sync_n,
    input logic psel,
    input logic [NPORT-1:0] status_valid,
    input logic [NPORT-1:0] grant_valid
);

  // a reset that meets a descriptor on offer and an offered status record
  cp_reset_traffic :
  cover property (@(posedge clk) rst_sync_n && |grant_valid && |status_valid ##1 !rst_sync_n);

  // an APB access and a status record in the first cycle out of reset
  cp_reset_first_access :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && psel && |status_valid);

endmodule

bind lr_top lr_top_sva #(
    .NPORT(NPORT)
) u_lr_top_sva (
    .clk(clk),
    .rst_sync_n(rst_sync_n),
    .psel(psel),
    .status_valid(status_valid),
    .grant_valid(grant_valid)
);
