// Traffic monitoring and demand estimates
module lr_tme #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    init_done,
    tme_init_done,
    map_rp_valid,
    tme_rp_ready,
    map_rp_data,
    rpt_used_valid,
    tme_used_ready,
    rpt_used_data,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_index,
    tme_p1_demand,
    csr_pcfg,
    csr_bank,
    csr_frame_num,
    tme_busy
);

  `include "lr_defs.vh"
  `include "lr_tme_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire tme_init_done;

  // replayed grants
  input wire [NPORT-1:0] map_rp_valid;
  output wire [NPORT-1:0] tme_rp_ready;
  input wire [NPORT*LR_RP_W-1:0] map_rp_data;

  // used words from the ingest
  input wire [NPORT-1:0] rpt_used_valid;
  output wire [NPORT-1:0] tme_used_ready;
  input wire [NPORT*USED_W-1:0] rpt_used_data;

  // pass 1 demand, LR_P1_LAT cycles after the request
  input wire asg_p1_rd;
  input wire [LR_PORT_W-1:0] asg_p1_port;
  input wire [LR_ALLOC_W-1:0] asg_p1_index;
  output wire [LR_OCC_W-1:0] tme_p1_demand;

  // port configuration and frame state
  input wire [NPORT*2*LR_PCFG_W-1:0] csr_pcfg;
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;

  // updates of a port buffered or in flight
  output wire [NPORT-1:0] tme_busy;

  reg init_active_q;
  reg init_done_q;
  reg [ADDR_W-1:0] init_addr_q;

  wire [NPORT*LR_TME_E_W-1:0] table_rdata;

  reg p1_valid_s1;
  reg [LR_PORT_W-1:0] p1_port_s1;
  reg [LR_WORD_W-1:0] p1_probe_s1;
  reg p1_valid_s2;
  reg [LR_WORD_W-1:0] p1_est_s2;
  reg [LR_WORD_W-1:0] p1_probe_s2;
  reg [LR_OCC_W-1:0] p1_demand_s3;

  reg [LR_FNUM_W-1:0] probe_frame;
  reg [LR_WORD_W-1:0] probe_size;
  reg [LR_TME_PER_W-1:0] probe_period;
  reg [LR_FNUM_W-1:0] probe_phase;
  reg [LR_FNUM_W-1:0] probe_mask;
  reg [LR_WORD_W-1:0] p1_est_sel;

  genvar p;
  integer q;

  // Only the probe and high fields of the configuration are used.
  wire unused_pcfg = ^csr_pcfg;

  // clear the TM table after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_addr_q   <= {ADDR_W{1'b0}};
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == NALLOC[ADDR_W-1:0] - 1'b1) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign tme_init_done = init_done_q;

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      wire [LR_TME_HIGH_W-1:0] high = map_rp_data[p*LR_RP_W+LR_RP_BANK] ?
          csr_pcfg[(p*2+1)*LR_PCFG_W+LR_PCFG_TMHIGH_LSB+:LR_TME_HIGH_W] :
          csr_pcfg[p*2*LR_PCFG_W+LR_PCFG_TMHIGH_LSB+:LR_TME_HIGH_W];

      lr_tme_port #(
          .NALLOC(NALLOC)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .run_en(init_done_q),
          .used_en(init_done),
          .init_wr(init_active_q),
          .init_addr(init_addr_q),
          .rp_valid(map_rp_valid[p]),
          .rp_ready(tme_rp_ready[p]),
          .rp_data(map_rp_data[p*LR_RP_W+:LR_RP_W]),
          .rp_high(high),
          .used_valid(rpt_used_valid[p]),
          .used_ready(tme_used_ready[p]),
          .used_data(rpt_used_data[p*USED_W+:USED_W]),
          .p1_rd(asg_p1_rd && (asg_p1_port == p)),
          .p1_index(asg_p1_index[ADDR_W-1:0]),
          .table_rdata(table_rdata[p*LR_TME_E_W+:LR_TME_E_W]),
          .busy(tme_busy[p])
      );
    end
  endgenerate

  // pass 1 read: decide the probe from the frame and the index
  always @(*) begin
    probe_frame  = csr_frame_num[LR_FNUM_W-1:0];
    probe_size   = csr_pcfg[LR_PCFG_TMSIZE_LSB+:LR_WORD_W];
    probe_period = csr_pcfg[LR_PCFG_TMPER_LSB+:LR_TME_PER_W];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (asg_p1_port == q[LR_PORT_W-1:0]) begin
        probe_frame = csr_frame_num[q*LR_FNUM_W+:LR_FNUM_W];
        if (csr_bank[q]) begin
          probe_size   = csr_pcfg[(q*2+1)*LR_PCFG_W+LR_PCFG_TMSIZE_LSB+:LR_WORD_W];
          probe_period = csr_pcfg[(q*2+1)*LR_PCFG_W+LR_PCFG_TMPER_LSB+:LR_TME_PER_W];
        end else begin
          probe_size   = csr_pcfg[q*2*LR_PCFG_W+LR_PCFG_TMSIZE_LSB+:LR_WORD_W];
          probe_period = csr_pcfg[q*2*LR_PCFG_W+LR_PCFG_TMPER_LSB+:LR_TME_PER_W];
        end
      end
    end
    probe_phase = probe_frame + {{(LR_FNUM_W - LR_ALLOC_W) {1'b0}}, asg_p1_index};
    probe_mask  = ~({LR_FNUM_W{1'b1}} << probe_period);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_s1 <= 1'b0;
      p1_valid_s2 <= 1'b0;
    end else begin
      p1_valid_s1 <= asg_p1_rd;
      p1_valid_s2 <= p1_valid_s1;
    end
  end

  always @(posedge clk) begin
    p1_port_s1 <= asg_p1_port;
    p1_probe_s1 <= ((probe_phase & probe_mask) == {LR_FNUM_W{1'b0}}) ? probe_size :
        {LR_WORD_W{1'b0}};
  end

  // take the estimate of the read port
  always @(*) begin
    p1_est_sel = table_rdata[LR_TME_E_EST_LSB+:LR_WORD_W];
    for (q = 1; q < NPORT; q = q + 1) begin
      if (p1_port_s1 == q[LR_PORT_W-1:0]) begin
        p1_est_sel = table_rdata[q*LR_TME_E_W+LR_TME_E_EST_LSB+:LR_WORD_W];
      end
    end
  end

  always @(posedge clk) begin
    p1_est_s2   <= p1_est_sel;
    p1_probe_s2 <= p1_probe_s1;
  end

  // add the probe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_demand_s3 <= {LR_OCC_W{1'b0}};
    end else if (p1_valid_s2) begin
      p1_demand_s3 <= {{(LR_OCC_W - LR_WORD_W) {1'b0}}, p1_est_s2} +
          {{(LR_OCC_W - LR_WORD_W) {1'b0}}, p1_probe_s2};
    end
  end

  assign tme_p1_demand = p1_demand_s3;

endmodule
