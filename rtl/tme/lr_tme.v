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
    csr_tme_probe,
    csr_rp_cfg,
    csr_bank,
    csr_frame_num,
    tme_busy
);

  `include "lr_defs.vh"
  `include "lr_tme_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam integer SUM_W = LR_TME_AVG_W + 1;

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
  input wire [NPORT*LR_TMP_W-1:0] csr_tme_probe;
  input wire [NPORT*2*LR_RPC_W-1:0] csr_rp_cfg;
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;

  // updates of a port buffered or in flight
  output reg [NPORT-1:0] tme_busy;

  reg init_active_q;
  reg init_done_q;
  reg [ADDR_W-1:0] init_addr_q;
  wire init_last = init_active_q && (init_addr_q == NALLOC[ADDR_W-1:0] - 1'b1);
  wire init_run = !init_active_q;

  // per-port buffers and slices
  wire [NPORT*LR_TME_E_W-1:0] table_rdata;
  wire [NPORT-1:0] op_valid;
  wire [NPORT-1:0] op_grant;
  wire [NPORT*ADDR_W-1:0] op_addr;
  wire [NPORT*LR_WORD_W-1:0] op_words;
  wire [NPORT*LR_TME_SEQ_W-1:0] op_seq;
  wire [NPORT*LR_TME_HIGH_W-1:0] op_high;
  reg [NPORT-1:0] port_p1_now;
  reg [NPORT-1:0] port_p1_next;
  reg [NPORT-1:0] port_forward;
  reg [NPORT-1:0] port_ready;
  reg [NPORT-1:0] issue;
  reg [NPORT-1:0] issue_read;
  reg [NPORT-1:0] wr_en;
  wire [ADDR_W-1:0] wr_addr;
  wire [LR_TME_E_W-1:0] wr_data;

  // round robin among the ports with an update ready
  reg [NPORT-1:0] rr_mask_q;
  wire [NPORT-1:0] rr_masked;
  wire [NPORT-1:0] rr_gnt;

  // pass 1 read: request, slice read, estimate with probe
  reg p1_rd_q;
  reg [LR_PORT_W-1:0] p1_port_q;
  reg [ADDR_W-1:0] p1_index_q;
  reg [LR_WORD_W-1:0] p1_probe_q;
  reg p1_valid_s2;
  reg [LR_PORT_W-1:0] p1_port_s2;
  reg [LR_WORD_W-1:0] p1_probe_s2;
  reg [LR_OCC_W-1:0] p1_demand_s3;

  reg [LR_FNUM_W-1:0] probe_frame;
  reg [LR_WORD_W-1:0] probe_size;
  reg [LR_TME_PER_W-1:0] probe_period;
  reg [LR_FNUM_W-1:0] probe_phase;
  reg [LR_FNUM_W-1:0] probe_mask;
  reg [LR_WORD_W-1:0] p1_est_sel;

  // read stage: entry read or forwarded
  reg rd_q;
  reg [LR_PORT_W-1:0] rd_port_q;
  reg [NPORT-1:0] rd_busy_q;
  reg [NPORT-1:0] s1_busy_q;
  reg rd_grant_q;
  reg rd_forward_q;
  reg [ADDR_W-1:0] rd_addr_q;
  reg [LR_WORD_W-1:0] rd_words_q;
  reg [LR_TME_SEQ_W-1:0] rd_seq_q;
  reg [LR_TME_HIGH_W-1:0] rd_high_q;

  // fold stage: entry after the add or the fold, estimate and write
  reg s1_q;
  reg [LR_PORT_W-1:0] s1_port_q;
  reg s1_fold_q;
  reg s1_est_prev_q;
  reg [ADDR_W-1:0] s1_addr_q;
  reg [LR_TME_E_W-1:0] s1_entry_q;
  reg [LR_TME_HIGH_W-1:0] s1_high_q;
  reg [LR_WORD_W-1:0] last_est_q;

  // entry whose write waits for the end of a pass 1
  reg park_q;
  reg [LR_PORT_W-1:0] park_port_q;
  reg [ADDR_W-1:0] park_addr_q;
  reg [LR_TME_E_W-1:0] park_entry_q;

  reg [LR_PORT_W-1:0] issue_port;
  reg issue_any;
  reg issue_forward;
  reg [LR_TME_E_W-1:0] rd_entry;
  reg [LR_TME_E_W-1:0] base_entry;
  reg [LR_TME_E_W-1:0] s1_entry;
  reg s1_fold;
  reg [SUM_W-1:0] used_sum;
  reg [SUM_W-1:0] grant_sum;
  reg [LR_WORD_W-1:0] add_base;
  reg [LR_WORD_W:0] add_sum;
  reg [LR_WORD_W-1:0] add_sat;
  reg [LR_TME_E_W-1:0] s2_entry;
  reg [LR_TME_AVG_W+LR_TME_HIGH_W-1:0] used_scaled;
  reg [LR_TME_AVG_W+LR_TME_HIGH_W-1:0] grant_scaled;
  reg [LR_TME_AVG_W+1:0] times_three;
  reg [LR_TME_AVG_W-3:0] high_est;
  reg [LR_TME_AVG_W-3:0] quarter_est;
  reg [LR_TME_AVG_W+2:0] times_five;
  wire [LR_TME_AVG_W-1:0] s1_avg_used;
  wire [LR_TME_AVG_W-1:0] s1_avg_grant;
  wire park_pop;
  wire s1_direct;
  wire s1_park;

  genvar p;
  integer q;

  // Only the probe and high fields of the configuration are used.
  wire unused_cfg = ^{csr_bank, csr_rp_cfg};

  // clear the TM table after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_addr_q   <= {ADDR_W{1'b0}};
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_last) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // The done flag drives only the output, while the units of lr_tme take the
  // inverse of init_active_q. One shared flop would be too slow for the port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_q || init_last;
    end
  end

  assign tme_init_done = init_done_q;

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      wire [LR_TME_HIGH_W-1:0] high = map_rp_data[p*LR_RP_W+LR_RP_BANK] ?
          csr_rp_cfg[(p*2+1)*LR_RPC_W+LR_RPC_TMHIGH_LSB+:LR_TME_HIGH_W] :
          csr_rp_cfg[p*2*LR_RPC_W+LR_RPC_TMHIGH_LSB+:LR_TME_HIGH_W];

      lr_tme_port #(
          .NALLOC(NALLOC)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .run_en(init_run),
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
          .op_valid(op_valid[p]),
          .op_grant(op_grant[p]),
          .op_addr(op_addr[p*ADDR_W+:ADDR_W]),
          .op_words(op_words[p*LR_WORD_W+:LR_WORD_W]),
          .op_seq(op_seq[p*LR_TME_SEQ_W+:LR_TME_SEQ_W]),
          .op_high(op_high[p*LR_TME_HIGH_W+:LR_TME_HIGH_W]),
          .issue(issue[p]),
          .issue_read(issue_read[p]),
          .p1_rd(port_p1_now[p]),
          .p1_index(p1_index_q),
          .wr_en(wr_en[p]),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .table_rdata(table_rdata[p*LR_TME_E_W+:LR_TME_E_W])
      );
    end
  endgenerate

  // pass 1 request: decide the probe from the frame and the index
  always @(*) begin
    probe_frame  = csr_frame_num[LR_FNUM_W-1:0];
    probe_size   = csr_tme_probe[LR_TMP_SIZE_LSB+:LR_WORD_W];
    probe_period = csr_tme_probe[LR_TMP_PER_LSB+:LR_TME_PER_W];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (asg_p1_port == q[LR_PORT_W-1:0]) begin
        probe_frame = csr_frame_num[q*LR_FNUM_W+:LR_FNUM_W];
        probe_size   = csr_tme_probe[q*LR_TMP_W+LR_TMP_SIZE_LSB+:LR_WORD_W];
        probe_period = csr_tme_probe[q*LR_TMP_W+LR_TMP_PER_LSB+:LR_TME_PER_W];
      end
    end
    probe_phase = probe_frame + {{(LR_FNUM_W - LR_ALLOC_W) {1'b0}}, asg_p1_index};
    probe_mask  = ~({LR_FNUM_W{1'b1}} << probe_period);
  end

  // The slice is read one cycle after the request. The spare cycle of
  // LR_P1_LAT tells the update pipeline which slice pass 1 takes next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_rd_q <= 1'b0;
      p1_valid_s2 <= 1'b0;
    end else begin
      p1_rd_q <= asg_p1_rd;
      p1_valid_s2 <= p1_rd_q;
    end
  end

  always @(posedge clk) begin
    p1_port_q   <= asg_p1_port;
    p1_index_q  <= asg_p1_index[ADDR_W-1:0];
    p1_probe_q  <= ((probe_phase & probe_mask) == {LR_FNUM_W{1'b0}}) ? probe_size : {LR_WORD_W{1'b0}};
    p1_port_s2  <= p1_port_q;
    p1_probe_s2 <= p1_probe_q;
  end

  // take the estimate of the read port and add the probe
  always @(*) begin
    p1_est_sel = table_rdata[LR_TME_E_EST_LSB+:LR_WORD_W];
    for (q = 1; q < NPORT; q = q + 1) begin
      if (p1_port_s2 == q[LR_PORT_W-1:0]) begin
        p1_est_sel = table_rdata[q*LR_TME_E_W+LR_TME_E_EST_LSB+:LR_WORD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_demand_s3 <= {LR_OCC_W{1'b0}};
    end else if (p1_valid_s2) begin
      p1_demand_s3 <= {{(LR_OCC_W - LR_WORD_W) {1'b0}}, p1_est_sel} +
          {{(LR_OCC_W - LR_WORD_W) {1'b0}}, p1_probe_s2};
    end
  end

  assign tme_p1_demand = p1_demand_s3;

  // A port is held while pass 1 reads its slice in this or the next cycle,
  // or while its parked entry waits. Its update then finds the slice free at
  // the write, and at most one entry of a port is ever parked. An update of
  // the entry in the read stage takes that result instead of the slice.
  // Every port is held while a parked entry could be written, so that the
  // pipeline empties and leaves it the write path.
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      port_p1_now[q] = p1_rd_q && (p1_port_q == q[LR_PORT_W-1:0]);
      port_p1_next[q] = asg_p1_rd && (asg_p1_port == q[LR_PORT_W-1:0]);
      port_forward[q] = rd_busy_q[q] && (rd_addr_q == op_addr[q*ADDR_W+:ADDR_W]);
      port_ready[q] = init_run && op_valid[q] && !port_p1_now[q] && !port_p1_next[q] &&
          !(park_q && !(p1_rd_q && (p1_port_q == park_port_q))) &&
          !(park_q && (park_port_q == q[LR_PORT_W-1:0])) &&
          (port_forward[q] || !s1_busy_q[q]);
    end
  end

  assign rr_masked = port_ready & rr_mask_q;
  assign rr_gnt = (|rr_masked) ? (rr_masked & (~rr_masked + 1'b1)) :
      (port_ready & (~port_ready + 1'b1));

  // move the mask past the winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {NPORT{1'b1}};
    end else if (|rr_gnt) begin
      rr_mask_q <= ~({rr_gnt[NPORT-2:0], 1'b0} - 1'b1);
    end
  end

  always @(*) begin
    issue = rr_gnt;
    issue_any = |rr_gnt;
    issue_port = {LR_PORT_W{1'b0}};
    issue_forward = 1'b0;
    for (q = 0; q < NPORT; q = q + 1) begin
      issue_read[q] = rr_gnt[q] && !port_forward[q];
      if (rr_gnt[q]) begin
        issue_port = q[LR_PORT_W-1:0];
        issue_forward = port_forward[q];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
      s1_q <= 1'b0;
      rd_busy_q <= {NPORT{1'b0}};
      s1_busy_q <= {NPORT{1'b0}};
      park_q <= 1'b0;
    end else begin
      rd_q <= issue_any;
      s1_q <= rd_q;
      rd_busy_q <= issue;
      s1_busy_q <= rd_busy_q;
      if (s1_park) begin
        park_q <= 1'b1;
      end else if (park_pop) begin
        park_q <= 1'b0;
      end
    end
  end

  // capture the update of the granted port
  always @(posedge clk) begin
    if (issue_any) begin
      rd_port_q    <= issue_port;
      rd_forward_q <= issue_forward;
      rd_grant_q   <= |(op_grant & rr_gnt);
      rd_addr_q    <= op_addr[issue_port*ADDR_W+:ADDR_W];
      rd_words_q   <= op_words[issue_port*LR_WORD_W+:LR_WORD_W];
      rd_seq_q     <= op_seq[issue_port*LR_TME_SEQ_W+:LR_TME_SEQ_W];
      rd_high_q    <= op_high[issue_port*LR_TME_HIGH_W+:LR_TME_HIGH_W];
    end
  end

  // entry of the read port, or the result of the update ahead
  always @(*) begin
    rd_entry = table_rdata[LR_TME_E_W-1:0];
    for (q = 1; q < NPORT; q = q + 1) begin
      if (rd_port_q == q[LR_PORT_W-1:0]) begin
        rd_entry = table_rdata[q*LR_TME_E_W+:LR_TME_E_W];
      end
    end
    base_entry = rd_forward_q ? s1_entry_q : rd_entry;
  end

  // add used or granted words, or fold the averages
  always @(*) begin
    s1_entry = base_entry;
    s1_fold = 1'b0;
    used_sum = {1'b0, base_entry[LR_TME_E_AVGU_LSB+:LR_TME_AVG_W]} +
        {1'b0, base_entry[LR_TME_E_USED_LSB+:LR_WORD_W], 4'd0};
    grant_sum = {1'b0, base_entry[LR_TME_E_AVGG_LSB+:LR_TME_AVG_W]} +
        {1'b0, base_entry[LR_TME_E_GNT_LSB+:LR_WORD_W], 4'd0};
    add_base = rd_grant_q ? base_entry[LR_TME_E_GNT_LSB+:LR_WORD_W] :
        base_entry[LR_TME_E_USED_LSB+:LR_WORD_W];
    add_sum = {1'b0, add_base} + {1'b0, rd_words_q};
    add_sat = add_sum[LR_WORD_W] ? {LR_WORD_W{1'b1}} : add_sum[LR_WORD_W-1:0];
    if (!rd_grant_q) begin
      s1_entry[LR_TME_E_USED_LSB+:LR_WORD_W] = add_sat;
    end else if (base_entry[LR_TME_E_SEQ_LSB+:LR_TME_SEQ_W] == rd_seq_q) begin
      s1_entry[LR_TME_E_GNT_LSB+:LR_WORD_W] = add_sat;
    end else begin
      s1_fold = 1'b1;
      s1_entry[LR_TME_E_AVGU_LSB+:LR_TME_AVG_W] = used_sum[SUM_W-1:1];
      s1_entry[LR_TME_E_AVGG_LSB+:LR_TME_AVG_W] = grant_sum[SUM_W-1:1];
      s1_entry[LR_TME_E_USED_LSB+:LR_WORD_W] = {LR_WORD_W{1'b0}};
      s1_entry[LR_TME_E_GNT_LSB+:LR_WORD_W] = rd_words_q;
      s1_entry[LR_TME_E_SEQ_LSB+:LR_TME_SEQ_W] = rd_seq_q;
    end
  end

  // The fold halves each sum, so its low bit is dropped.
  wire unused_bits = ^{used_sum[0], grant_sum[0]};

  // A forwarded entry still holds the old estimate of a fold ahead of it, so
  // an update without a fold of its own takes the estimate written last.
  always @(posedge clk) begin
    if (rd_q) begin
      s1_port_q     <= rd_port_q;
      s1_fold_q     <= s1_fold;
      s1_est_prev_q <= rd_forward_q;
      s1_addr_q     <= rd_addr_q;
      s1_entry_q    <= s1_entry;
      s1_high_q     <= rd_high_q;
    end
    if (s1_q) begin
      last_est_q <= s2_entry[LR_TME_E_EST_LSB+:LR_WORD_W];
    end
  end

  // the estimate of a fold
  assign s1_avg_used  = s1_entry_q[LR_TME_E_AVGU_LSB+:LR_TME_AVG_W];
  assign s1_avg_grant = s1_entry_q[LR_TME_E_AVGG_LSB+:LR_TME_AVG_W];

  always @(*) begin
    s2_entry = s1_entry_q;
    used_scaled = {s1_avg_used, {LR_TME_HIGH_W{1'b0}}};
    grant_scaled = s1_avg_grant * s1_high_q;
    times_three = {1'b0, s1_avg_used, 1'b0} + {2'b00, s1_avg_used};
    high_est = times_three[LR_TME_AVG_W+1:4] + {{(LR_TME_AVG_W - 3) {1'b0}}, |times_three[3:0]};
    times_five = {1'b0, s1_avg_used, 2'b00} + {3'b000, s1_avg_used};
    quarter_est = times_five[LR_TME_AVG_W+2:6] + {{(LR_TME_AVG_W - 4) {1'b0}}, |times_five[5:0]};
    if (s1_fold_q) begin
      if ((s1_high_q != {LR_TME_HIGH_W{1'b0}}) && (used_scaled >= grant_scaled)) begin
        s2_entry[LR_TME_E_EST_LSB+:LR_WORD_W] = (|high_est[LR_TME_AVG_W-3:LR_WORD_W]) ?
            {LR_WORD_W{1'b1}} : high_est[LR_WORD_W-1:0];
      end else begin
        s2_entry[LR_TME_E_EST_LSB+:LR_WORD_W] = (|quarter_est[LR_TME_AVG_W-3:LR_WORD_W]) ?
            {LR_WORD_W{1'b1}} : quarter_est[LR_WORD_W-1:0];
      end
    end else if (s1_est_prev_q) begin
      s2_entry[LR_TME_E_EST_LSB+:LR_WORD_W] = last_est_q;
    end
  end

  // write the result, or park it while pass 1 holds its slice
  assign s1_direct = s1_q && !(p1_rd_q && (p1_port_q == s1_port_q)) && !(park_q && (park_port_q == s1_port_q));
  assign s1_park = s1_q && !s1_direct;
  assign park_pop = park_q && !(p1_rd_q && (p1_port_q == park_port_q)) && !s1_direct;

  always @(posedge clk) begin
    if (s1_park) begin
      park_port_q  <= s1_port_q;
      park_addr_q  <= s1_addr_q;
      park_entry_q <= s2_entry;
    end
  end

  // drive the slice writes, zero during initialization
  assign wr_addr = park_pop ? park_addr_q : s1_addr_q;
  assign wr_data = init_active_q ? {LR_TME_E_W{1'b0}} : park_pop ? park_entry_q : s2_entry;

  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      wr_en[q] = (park_pop && (park_port_q == q[LR_PORT_W-1:0])) ||
          (s1_direct && (s1_port_q == q[LR_PORT_W-1:0]));
    end
  end

  // A port is busy while any update of it is buffered, in flight or parked.
  // The stages keep a flag per port for it, because the port fields of the
  // stages drive every entry multiplexer and come late.
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      tme_busy[q] = op_valid[q] || rd_busy_q[q] || s1_busy_q[q] ||
          (park_q && (park_port_q == q[LR_PORT_W-1:0]));
    end
  end

endmodule
