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

  localparam integer PORT_W = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer LAST_SLOT = NPORT - 1;
  localparam integer FIFO_DEPTH = 2 * NBURST;
  localparam integer PTR_W = $clog2(FIFO_DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer RAM_DEPTH = NPORT * FIFO_DEPTH;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer OVH_W = 10;

  // timeline entry, both stamps of one burst
  localparam integer TE_W = 2 * LR_WORD_W + LR_ONU_W + LR_PROF_W + LR_FTAG_W;
  localparam integer TE_RESET_LSB = 0;
  localparam integer TE_ENABLE_LSB = LR_WORD_W;
  localparam integer TE_ONU_LSB = 2 * LR_WORD_W;
  localparam integer TE_PROF_LSB = TE_ONU_LSB + LR_ONU_W;
  localparam integer TE_FTAG_LSB = TE_PROF_LSB + LR_PROF_W;

  // replay record fields kept in the input register
  localparam integer IN_W = 2 * LR_WORD_W + LR_ONU_W + LR_PROF_W + LR_FTAG_W + 3;
  localparam integer IN_START_LSB = 0;
  localparam integer IN_SIZE_LSB = LR_WORD_W;
  localparam integer IN_ONU_LSB = 2 * LR_WORD_W;
  localparam integer IN_PROF_LSB = IN_ONU_LSB + LR_ONU_W;
  localparam integer IN_FTAG_LSB = IN_PROF_LSB + LR_PROF_W;
  localparam integer IN_WINDOW = IN_FTAG_LSB + LR_FTAG_W;
  localparam integer IN_LAST = IN_WINDOW + 1;
  localparam integer IN_BANK = IN_WINDOW + 2;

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

  integer p;

  // input register of each port
  reg [NPORT-1:0] tln_in_valid_q;
  reg [IN_W-1:0] tln_in_q[0:NPORT-1];

  // burst cut state of each port
  reg [NPORT-1:0] tln_prev_valid_q;
  reg [NPORT-1:0] tln_prev_window_q;
  reg [LR_ONU_W-1:0] tln_prev_onu_q[0:NPORT-1];
  reg [LR_WORD_W-1:0] tln_prev_end_q[0:NPORT-1];

  // FIFO pointers of each port
  reg [PTR_W-1:0] tln_wr_ptr_q[0:NPORT-1];
  reg [PTR_W-1:0] tln_rd_ptr_q[0:NPORT-1];
  reg [CNT_W-1:0] tln_count_q[0:NPORT-1];

  // output register of each port
  reg [NPORT-1:0] tln_out_valid_q;
  reg [NPORT-1:0] tln_phase_q;
  reg [TE_W-1:0] tln_out_q[0:NPORT-1];

  // builder and reader turns
  reg [PORT_W-1:0] tln_build_slot_q;
  reg [PORT_W-1:0] tln_read_slot_q;
  reg tln_s1_valid_q;
  reg [PORT_W-1:0] tln_s1_port_q;
  reg [IN_W-1:0] tln_s1_q;
  reg tln_load_q;
  reg [PORT_W-1:0] tln_load_port_q;

  wire [PORT_W-1:0] build = tln_build_slot_q;
  wire [PORT_W-1:0] read = tln_read_slot_q;

  // port regions of the FIFO RAM
  wire [PORT_W+PTR_W-1:0] read_addr = {read, tln_rd_ptr_q[read]};
  wire [PORT_W+PTR_W-1:0] write_addr = {tln_s1_port_q, tln_wr_ptr_q[tln_s1_port_q]};

  // the ports' record fields in the builder's turn
  wire [IN_W-1:0] take_in = tln_in_q[build];
  wire [LR_WORD_W-1:0] take_start = take_in[IN_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] take_size = take_in[IN_SIZE_LSB+:LR_WORD_W];
  wire [LR_ONU_W-1:0] take_onu = take_in[IN_ONU_LSB+:LR_ONU_W];
  wire take_window = take_in[IN_WINDOW];
  wire take_last = take_in[IN_LAST];
  wire take_nonzero = take_size != {LR_WORD_W{1'b0}};
  wire take_new_burst = !tln_prev_valid_q[build] || take_window || tln_prev_window_q[build] ||
      (take_onu != tln_prev_onu_q[build]) || (take_start != tln_prev_end_q[build]);

  // Take a record in the port's turn when its FIFO has room for it and the
  // entry still in the builder.
  wire [CNT_W-1:0] build_count = tln_count_q[build] +
      {{(CNT_W - 1) {1'b0}}, tln_s1_valid_q && tln_s1_port_q == build};
  wire take = tln_in_valid_q[build] && (build_count < FIFO_DEPTH[CNT_W-1:0]);
  wire take_push = take && take_nonzero && take_new_burst;

  // the input register frees in the cycle it is taken
  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_ready
      localparam [PORT_W-1:0] PORT = gport;
      assign tln_rp_ready[gport] = !tln_in_valid_q[gport] || (take && build == PORT);
    end
  endgenerate

  // Look up the profile of the bank that built the map: the profiles of the
  // port and bank first, then the record's profile.
  localparam integer PROFS_W = LR_NPROF * LR_PCFG_PROF_W;
  wire [LR_PROF_W-1:0] s1_prof = tln_s1_q[IN_PROF_LSB+:LR_PROF_W];
  wire s1_bank = tln_s1_q[IN_BANK];
  reg [PROFS_W-1:0] s1_profiles;
  integer cfg;
  always @(*) begin
    s1_profiles = {PROFS_W{1'b0}};
    for (cfg = 0; cfg < 2 * NPORT; cfg = cfg + 1) begin
      if ({tln_s1_port_q, s1_bank} == cfg[PORT_W:0]) begin
        s1_profiles = csr_pcfg[cfg*LR_PCFG_W+LR_PCFG_PROF_LSB+:PROFS_W];
      end
    end
  end
  wire [LR_PCFG_PROF_W-1:0] profile = s1_profiles[s1_prof*LR_PCFG_PROF_W+:LR_PCFG_PROF_W];
  wire [OVH_W-1:0] lead = {2'b00, profile[LR_PROF_PRE_LSB+:8]} + {2'b00, profile[LR_PROF_DELIM_LSB+:8]};
  wire [OVH_W-1:0] overhead = lead + {2'b00, profile[LR_PROF_GUARD_LSB+:8]};

  // stamp both events of the burst, a window has no overhead
  wire s1_window = tln_s1_q[IN_WINDOW];
  wire [LR_WORD_W-1:0] s1_start = tln_s1_q[IN_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] s1_lead = s1_window ? {LR_WORD_W{1'b0}} : {{(LR_WORD_W - OVH_W) {1'b0}}, lead};
  wire [LR_WORD_W-1:0] s1_overhead = s1_window ? {LR_WORD_W{1'b0}} :
      {{(LR_WORD_W - OVH_W) {1'b0}}, overhead};
  wire [TE_W-1:0] s1_entry = {
    tln_s1_q[IN_FTAG_LSB+:LR_FTAG_W],
    s1_prof,
    tln_s1_q[IN_ONU_LSB+:LR_ONU_W],
    s1_start - s1_lead,
    s1_start - s1_overhead
  };

  // Read the head of the port in the reader's turn when its output register
  // is free or sends its second event in this cycle. A load still on its way
  // holds the read, which only happens with a single port.
  wire read_pop = tln_out_valid_q[read] && tln_phase_q[read] && tl_ready[read];
  wire read_issue = (tln_count_q[read] != {CNT_W{1'b0}}) && (!tln_out_valid_q[read] || read_pop) &&
      !(tln_load_q && tln_load_port_q == read);
  wire [TE_W-1:0] ram_rdata;

  lr_tpram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(TE_W)
  ) u_fifo (
      .clk(clk),
      .ram_re(read_issue),
      .ram_raddr(read_addr[RAM_ADDR_W-1:0]),
      .ram_rdata(ram_rdata),
      .ram_we(tln_s1_valid_q),
      .ram_waddr(write_addr[RAM_ADDR_W-1:0]),
      .ram_wdata(s1_entry)
  );

  // turns and builder stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tln_build_slot_q <= {PORT_W{1'b0}};
      tln_read_slot_q <= {PORT_W{1'b0}};
      tln_s1_valid_q <= 1'b0;
      tln_s1_port_q <= {PORT_W{1'b0}};
      tln_load_q <= 1'b0;
      tln_load_port_q <= {PORT_W{1'b0}};
    end else begin
      tln_build_slot_q <= (build == LAST_SLOT[PORT_W-1:0]) ? {PORT_W{1'b0}} : build + 1'b1;
      tln_read_slot_q  <= (read == LAST_SLOT[PORT_W-1:0]) ? {PORT_W{1'b0}} : read + 1'b1;
      tln_s1_valid_q   <= take_push;
      if (take_push) begin
        tln_s1_port_q <= build;
      end
      tln_load_q <= read_issue;
      if (read_issue) begin
        tln_load_port_q <= read;
      end
    end
  end

  always @(posedge clk) begin
    if (take_push) begin
      tln_s1_q <= take_in;
    end
  end

  // port state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tln_in_valid_q <= {NPORT{1'b0}};
      tln_prev_valid_q <= {NPORT{1'b0}};
      tln_prev_window_q <= {NPORT{1'b0}};
      tln_out_valid_q <= {NPORT{1'b0}};
      tln_phase_q <= {NPORT{1'b0}};
      for (p = 0; p < NPORT; p = p + 1) begin
        tln_wr_ptr_q[p] <= {PTR_W{1'b0}};
        tln_rd_ptr_q[p] <= {PTR_W{1'b0}};
        tln_count_q[p]  <= {CNT_W{1'b0}};
      end
    end else begin
      for (p = 0; p < NPORT; p = p + 1) begin
        // input register
        if (tln_rp_valid[p] && tln_rp_ready[p]) begin
          tln_in_valid_q[p] <= 1'b1;
        end else if (take && build == p[PORT_W-1:0]) begin
          tln_in_valid_q[p] <= 1'b0;
        end

        // cut the replay into bursts
        if (take && build == p[PORT_W-1:0]) begin
          if (take_nonzero) begin
            tln_prev_valid_q[p]  <= !take_last;
            tln_prev_window_q[p] <= take_window;
          end else if (take_last) begin
            tln_prev_valid_q[p] <= 1'b0;
          end
        end

        // FIFO pointers
        if (tln_s1_valid_q && tln_s1_port_q == p[PORT_W-1:0]) begin
          tln_wr_ptr_q[p] <= tln_wr_ptr_q[p] + 1'b1;
        end
        if (read_issue && read == p[PORT_W-1:0]) begin
          tln_rd_ptr_q[p] <= tln_rd_ptr_q[p] + 1'b1;
        end
        tln_count_q[p] <= tln_count_q[p] +
            {{(CNT_W - 1) {1'b0}}, tln_s1_valid_q && tln_s1_port_q == p[PORT_W-1:0]} -
            {{(CNT_W - 1) {1'b0}}, read_issue && read == p[PORT_W-1:0]};

        // send the reset event, then the enable event
        if (tln_load_q && tln_load_port_q == p[PORT_W-1:0]) begin
          tln_out_valid_q[p] <= 1'b1;
          tln_phase_q[p] <= 1'b0;
        end else if (tln_out_valid_q[p] && tl_ready[p]) begin
          tln_phase_q[p] <= !tln_phase_q[p];
          if (tln_phase_q[p]) begin
            tln_out_valid_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  // record, burst and entry storage
  always @(posedge clk) begin
    for (p = 0; p < NPORT; p = p + 1) begin
      if (tln_rp_valid[p] && tln_rp_ready[p]) begin
        tln_in_q[p] <= {
          map_rp_data[p*LR_RP_W+LR_RP_BANK],
          map_rp_data[p*LR_RP_W+LR_RP_LAST],
          map_rp_data[p*LR_RP_W+LR_ME_WINDOW],
          map_rp_data[p*LR_RP_W+LR_RP_FTAG_LSB+:LR_FTAG_W],
          map_rp_data[p*LR_RP_W+LR_ME_PROF_LSB+:LR_PROF_W],
          map_rp_data[p*LR_RP_W+LR_ME_ONU_LSB+:LR_ONU_W],
          map_rp_data[p*LR_RP_W+LR_ME_SIZE_LSB+:LR_WORD_W],
          map_rp_data[p*LR_RP_W+LR_ME_START_LSB+:LR_WORD_W]
        };
      end
      if (take && build == p[PORT_W-1:0] && take_nonzero) begin
        tln_prev_onu_q[p] <= take_onu;
        tln_prev_end_q[p] <= take_start + take_size;
      end
      if (tln_load_q && tln_load_port_q == p[PORT_W-1:0]) begin
        tln_out_q[p] <= ram_rdata;
      end
    end
  end

  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_out
      assign tl_valid[gport] = tln_out_valid_q[gport];
      assign tl_data[gport*LR_TL_W+:LR_TL_W] = !tln_out_valid_q[gport] ? {LR_TL_W{1'b0}} : {
        tln_out_q[gport][TE_FTAG_LSB+:LR_FTAG_W],
        tln_out_q[gport][TE_PROF_LSB+:LR_PROF_W],
        tln_out_q[gport][TE_ONU_LSB+:LR_ONU_W],
        tln_phase_q[gport] ? tln_out_q[gport][TE_ENABLE_LSB+:LR_WORD_W] :
            tln_out_q[gport][TE_RESET_LSB+:LR_WORD_W],
        tln_phase_q[gport]
      };
    end
  endgenerate

  // The profiles are chosen by the bank in each replay record, so the live
  // bank, the cut-off and the other fields of the records are not needed.
  wire tln_unused = ^{co, csr_bank, map_rp_data, csr_pcfg};

endmodule
