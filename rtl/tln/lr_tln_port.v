// Burst timeline of one port
module lr_tln_port #(
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    co,
    csr_bank,
    pcfg_bank0,
    pcfg_bank1,
    rp_valid,
    rp_ready,
    rp_data,
    tl_valid,
    tl_ready,
    tl_data
);

  `include "lr_defs.vh"

  localparam integer DEPTH = 2 * NBURST;
  localparam integer CNT_W = $clog2(DEPTH) + 1;
  localparam integer TE_W = 2 * LR_WORD_W + LR_ONU_W + LR_PROF_W + LR_FTAG_W;
  localparam integer TE_RESET_LSB = 0;
  localparam integer TE_ENABLE_LSB = LR_WORD_W;
  localparam integer TE_ONU_LSB = 2 * LR_WORD_W;
  localparam integer TE_PROF_LSB = TE_ONU_LSB + LR_ONU_W;
  localparam integer TE_FTAG_LSB = TE_PROF_LSB + LR_PROF_W;
  localparam integer OVH_W = 10;
  localparam integer PROFS_W = LR_NPROF * LR_PCFG_PROF_W;

  input wire clk;
  input wire rst_n;
  input wire co;
  input wire csr_bank;
  input wire [LR_PCFG_W-1:0] pcfg_bank0;
  input wire [LR_PCFG_W-1:0] pcfg_bank1;

  // replay, valid already gated by every other consumer
  input wire rp_valid;
  output wire rp_ready;
  input wire [LR_RP_W-1:0] rp_data;

  // timeline stream
  output wire tl_valid;
  input wire tl_ready;
  output wire [LR_TL_W-1:0] tl_data;

  reg [PROFS_W-1:0] profiles_q;

  reg prev_valid_q;
  reg prev_window_q;
  reg [LR_ONU_W-1:0] prev_onu_q;
  reg [LR_WORD_W-1:0] prev_end_q;

  reg valid_s1;
  reg window_s1;
  reg [LR_WORD_W-1:0] start_s1;
  reg [LR_ONU_W-1:0] onu_s1;
  reg [LR_PROF_W-1:0] prof_s1;
  reg [LR_FTAG_W-1:0] ftag_s1;

  reg valid_s2;
  reg [LR_WORD_W-1:0] start_s2;
  reg [LR_ONU_W-1:0] onu_s2;
  reg [LR_PROF_W-1:0] prof_s2;
  reg [LR_FTAG_W-1:0] ftag_s2;
  reg [OVH_W-1:0] lead_s2;
  reg [OVH_W-1:0] overhead_s2;

  reg phase_q;

  wire rp_xfer;
  wire [LR_WORD_W-1:0] rp_start;
  wire [LR_WORD_W-1:0] rp_size;
  wire [LR_ONU_W-1:0] rp_onu;
  wire rp_window;
  wire rp_last;
  wire rp_nonzero;
  wire rp_new_burst;

  wire [LR_PCFG_W-1:0] pcfg;
  wire [LR_PCFG_PROF_W-1:0] profile;
  wire [7:0] guard;
  wire [7:0] preamble;
  wire [7:0] delimiter;
  wire [OVH_W-1:0] lead;
  wire [OVH_W-1:0] overhead;

  wire [TE_W-1:0] push_data;
  wire fifo_pop;
  wire fifo_head_valid;
  wire [TE_W-1:0] fifo_head_data;
  wire [CNT_W-1:0] fifo_ram_count;
  wire fifo_empty;

  // Only the profiles of the port configuration are used here.
  wire unused_pcfg = ^{
    pcfg[LR_PCFG_PROF_LSB-1:0],
    pcfg[LR_PCFG_W-1:LR_PCFG_PROF_LSB+PROFS_W],
    rp_data[LR_ME_ALLOC_LSB+:LR_ALLOC_W],
    rp_data[LR_ME_RREQ],
    rp_data[LR_ME_PLOAM],
    fifo_empty
  };

  // Copy the profiles at the cut-off, because the bank that built the used
  // map may become the shadow bank and be rewritten before the replay ends.
  assign pcfg = csr_bank ? pcfg_bank1 : pcfg_bank0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profiles_q <= {PROFS_W{1'b0}};
    end else if (co) begin
      profiles_q <= pcfg[LR_PCFG_PROF_LSB+:PROFS_W];
    end
  end

  // replay fields
  assign rp_xfer = rp_valid && rp_ready;
  assign rp_start = rp_data[LR_ME_START_LSB+:LR_WORD_W];
  assign rp_size = rp_data[LR_ME_SIZE_LSB+:LR_WORD_W];
  assign rp_onu = rp_data[LR_ME_ONU_LSB+:LR_ONU_W];
  assign rp_window = rp_data[LR_ME_WINDOW];
  assign rp_last = rp_data[LR_RP_LAST];
  assign rp_nonzero = rp_size != {LR_WORD_W{1'b0}};
  assign rp_new_burst = !prev_valid_q || rp_window || prev_window_q || (rp_onu != prev_onu_q) ||
      (rp_start != prev_end_q);

  // room for the two entries in flight
  assign rp_ready = {{(CNT_W - 1) {1'b0}}, valid_s1} + {{(CNT_W - 1) {1'b0}}, valid_s2} +
      fifo_ram_count < DEPTH[CNT_W-1:0];

  // cut the replay into bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_window_q <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= rp_xfer && rp_nonzero && rp_new_burst;
      valid_s2 <= valid_s1;
      if (rp_xfer && rp_nonzero) begin
        prev_valid_q  <= !rp_last;
        prev_window_q <= rp_window;
      end else if (rp_xfer && rp_last) begin
        prev_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rp_xfer && rp_nonzero) begin
      prev_onu_q <= rp_onu;
      prev_end_q <= rp_start + rp_size;
    end
    if (rp_xfer) begin
      window_s1 <= rp_window;
      start_s1 <= rp_start;
      onu_s1 <= rp_onu;
      prof_s1 <= rp_data[LR_ME_PROF_LSB+:LR_PROF_W];
      ftag_s1 <= rp_data[LR_RP_FTAG_LSB+:LR_FTAG_W];
    end
  end

  // look up the profile overheads
  assign profile = profiles_q[prof_s1*LR_PCFG_PROF_W+:LR_PCFG_PROF_W];
  assign guard = profile[LR_PROF_GUARD_LSB+:8];
  assign preamble = profile[LR_PROF_PRE_LSB+:8];
  assign delimiter = profile[LR_PROF_DELIM_LSB+:8];
  assign lead = {2'b00, preamble} + {2'b00, delimiter};
  assign overhead = lead + {2'b00, guard};

  always @(posedge clk) begin
    if (valid_s1) begin
      start_s2 <= start_s1;
      onu_s2 <= onu_s1;
      prof_s2 <= prof_s1;
      ftag_s2 <= ftag_s1;
      lead_s2 <= window_s1 ? {OVH_W{1'b0}} : lead;
      overhead_s2 <= window_s1 ? {OVH_W{1'b0}} : overhead;
    end
  end

  // stamp both events of the burst
  assign push_data = {
    ftag_s2,
    prof_s2,
    onu_s2,
    start_s2 - {{(LR_WORD_W - OVH_W) {1'b0}}, lead_s2},
    start_s2 - {{(LR_WORD_W - OVH_W) {1'b0}}, overhead_s2}
  };

  lr_mon_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(TE_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(valid_s2),
      .fifo_push_data(push_data),
      .fifo_pop(fifo_pop),
      .fifo_head_valid(fifo_head_valid),
      .fifo_head_data(fifo_head_data),
      .fifo_ram_count(fifo_ram_count),
      .fifo_empty(fifo_empty)
  );

  // send the reset event, then the enable event
  assign fifo_pop = tl_valid && tl_ready && phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else if (tl_valid && tl_ready) begin
      phase_q <= ~phase_q;
    end
  end

  assign tl_valid = fifo_head_valid;
  assign tl_data = !fifo_head_valid ? {LR_TL_W{1'b0}} : {
    fifo_head_data[TE_FTAG_LSB+:LR_FTAG_W],
    fifo_head_data[TE_PROF_LSB+:LR_PROF_W],
    fifo_head_data[TE_ONU_LSB+:LR_ONU_W],
    phase_q ? fifo_head_data[TE_ENABLE_LSB+:LR_WORD_W] : fifo_head_data[TE_RESET_LSB+:LR_WORD_W],
    phase_q
  };

endmodule
