// Burst timeline generator
module lr_tln #(
    parameter integer NPORT  = 4,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    co,
    csr_bank,
    csr_pcfg,
    tln_rp_valid,
    tln_rp_ready,
    map_rp_data,
    tl_valid,
    tl_ready,
    tl_data
);

  `include "lr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NPORT-1:0] co;
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;

  // replay, valid gated by the other consumers in lr_top
  input wire [NPORT-1:0] tln_rp_valid;
  output wire [NPORT-1:0] tln_rp_ready;
  input wire [NPORT*LR_RP_W-1:0] map_rp_data;

  // timeline streams
  output wire [NPORT-1:0] tl_valid;
  input wire [NPORT-1:0] tl_ready;
  output wire [NPORT*LR_TL_W-1:0] tl_data;

  genvar p;

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      lr_tln_port #(
          .NBURST(NBURST)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .co(co[p]),
          .csr_bank(csr_bank[p]),
          .pcfg_bank0(csr_pcfg[(p*2)*LR_PCFG_W+:LR_PCFG_W]),
          .pcfg_bank1(csr_pcfg[(p*2+1)*LR_PCFG_W+:LR_PCFG_W]),
          .rp_valid(tln_rp_valid[p]),
          .rp_ready(tln_rp_ready[p]),
          .rp_data(map_rp_data[p*LR_RP_W+:LR_RP_W]),
          .tl_valid(tl_valid[p]),
          .tl_ready(tl_ready[p]),
          .tl_data(tl_data[p*LR_TL_W+:LR_TL_W])
      );
    end
  endgenerate

endmodule
