// Burst timeline generator
module lr_tln #(
    parameter integer NPORT  = 4,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    co,
    csr_bank,
    csr_rp_cfg,
    tln_rp_valid,
    tln_rp_ready,
    map_rp_data,
    tl_valid,
    tl_ready,
    tl_data
);

  `include "lr_defs.vh"

  localparam integer PORT_W = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer FIFO_DEPTH = 2 * NBURST;
  localparam integer PTR_W = $clog2(FIFO_DEPTH);
  localparam integer CNT_W = PTR_W + 1;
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

  // burst fields kept in the build stage
  localparam integer S1_W = LR_WORD_W + LR_ONU_W + LR_PROF_W + LR_FTAG_W + 1;
  localparam integer S1_START_LSB = 0;
  localparam integer S1_ONU_LSB = LR_WORD_W;
  localparam integer S1_PROF_LSB = S1_ONU_LSB + LR_ONU_W;
  localparam integer S1_FTAG_LSB = S1_PROF_LSB + LR_PROF_W;
  localparam integer S1_WINDOW = S1_FTAG_LSB + LR_FTAG_W;

  input wire clk;
  input wire rst_n;
  input wire [NPORT-1:0] co;
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*2*LR_RPC_W-1:0] csr_rp_cfg;

  // replay, valid gated by the other consumers in lr_top
  input wire [NPORT-1:0] tln_rp_valid;
  output wire [NPORT-1:0] tln_rp_ready;
  input wire [NPORT*LR_RP_W-1:0] map_rp_data;

  // timeline streams
  output wire [NPORT-1:0] tl_valid;
  input wire [NPORT-1:0] tl_ready;
  output wire [NPORT*LR_TL_W-1:0] tl_data;

  integer p;
  genvar gport;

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

  // event on offer, read from the port's FIFO
  reg [NPORT-1:0] tln_out_valid_q;
  reg [NPORT-1:0] tln_phase_q;
  wire [TE_W-1:0] tln_out[0:NPORT-1];

  // build stage, shared by the ports
  reg tln_s1_valid_q;
  reg [PORT_W-1:0] tln_s1_port_q;
  reg [S1_W-1:0] tln_s1_q;
  reg [LR_RPC_PROF_W-1:0] tln_s1_profile_q;

  wire [NPORT-1:0] build_req;
  wire [NPORT-1:0] build_gnt;
  wire [NPORT-1:0] read_req;
  wire [NPORT-1:0] read_gnt;
  wire [NPORT-1:0] port_write;
  wire [NPORT-1:0] port_free;

  reg [PORT_W-1:0] build;
  reg [IN_W-1:0] take_in;
  reg take_prev_valid;
  reg take_prev_window;
  reg [LR_ONU_W-1:0] take_prev_onu;
  reg [LR_WORD_W-1:0] take_prev_end;

  // request the builder with a record and room for its burst
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_req
      localparam [PORT_W-1:0] PORT = gport;
      wire pending = tln_s1_valid_q && (tln_s1_port_q == PORT);
      wire [CNT_W-1:0] used = tln_count_q[gport] + {{(CNT_W - 1) {1'b0}}, pending};

      assign build_req[gport] = tln_in_valid_q[gport] && (used < FIFO_DEPTH[CNT_W-1:0]);
      assign tln_rp_ready[gport] = !tln_in_valid_q[gport] || build_gnt[gport];
      assign port_write[gport] = tln_s1_valid_q && (tln_s1_port_q == PORT);

      // The FIFO output is the event register, so the head entry is read
      // only while nothing is on offer or the enable event leaves in this
      // cycle. A port not granted then shows no event for a cycle.
      assign port_free[gport] = !tln_out_valid_q[gport] || (tln_phase_q[gport] && tl_ready[gport]);
      assign read_req[gport] = (tln_count_q[gport] != {CNT_W{1'b0}}) && port_free[gport];
    end
  endgenerate

  // serve the requesting ports in turn
  generate
    if (NPORT > 1) begin : g_arb
      lr_arb_rr #(
          .NREQ(NPORT)
      ) u_build_arb (
          .clk(clk),
          .rst_n(rst_n),
          .rr_block(1'b0),
          .rr_req(build_req),
          .rr_gnt(build_gnt)
      );

      lr_arb_rr #(
          .NREQ(NPORT)
      ) u_read_arb (
          .clk(clk),
          .rst_n(rst_n),
          .rr_block(1'b0),
          .rr_req(read_req),
          .rr_gnt(read_gnt)
      );
    end else begin : g_single
      assign build_gnt = build_req;
      assign read_gnt  = read_req;
    end
  endgenerate

  wire take = |build_gnt;

  // select the granted port's record and cut state
  always @(*) begin
    build = {PORT_W{1'b0}};
    take_in = {IN_W{1'b0}};
    take_prev_valid = 1'b0;
    take_prev_window = 1'b0;
    take_prev_onu = {LR_ONU_W{1'b0}};
    take_prev_end = {LR_WORD_W{1'b0}};
    for (p = 0; p < NPORT; p = p + 1) begin
      if (build_gnt[p]) begin
        build = p[PORT_W-1:0];
        take_in = tln_in_q[p];
        take_prev_valid = tln_prev_valid_q[p];
        take_prev_window = tln_prev_window_q[p];
        take_prev_onu = tln_prev_onu_q[p];
        take_prev_end = tln_prev_end_q[p];
      end
    end
  end

  // record fields in the builder's turn
  wire [LR_WORD_W-1:0] take_start = take_in[IN_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] take_size = take_in[IN_SIZE_LSB+:LR_WORD_W];
  wire [LR_ONU_W-1:0] take_onu = take_in[IN_ONU_LSB+:LR_ONU_W];
  wire [LR_PROF_W-1:0] take_prof = take_in[IN_PROF_LSB+:LR_PROF_W];
  wire take_window = take_in[IN_WINDOW];
  wire take_last = take_in[IN_LAST];
  wire take_nonzero = take_size != {LR_WORD_W{1'b0}};
  wire take_new_burst = !take_prev_valid || take_window || take_prev_window ||
      (take_onu != take_prev_onu) || (take_start != take_prev_end);
  wire take_push = take && take_nonzero && take_new_burst;

  // select the profile of the port and of the bank that built the map
  wire [PORT_W:0] take_config = {build, take_in[IN_BANK]};
  wire [LR_RPC_W-1:0] take_fields = csr_rp_cfg[take_config*LR_RPC_W+:LR_RPC_W];
  wire [LR_RPC_PROF_W-1:0] take_profile = take_fields[take_prof*LR_RPC_PROF_W+:LR_RPC_PROF_W];

  // Stamp both events of the burst from the profile registered with it. A
  // window has no overhead.
  wire [LR_RPC_PROF_W-1:0] profile = tln_s1_profile_q;
  wire [OVH_W-1:0] lead = {{(OVH_W - 8) {1'b0}}, profile[LR_RPC_LEAD_LSB+:8]};
  wire [OVH_W-1:0] overhead = {{(OVH_W - 8) {1'b0}}, profile[LR_RPC_OH_LSB+:8]};
  wire s1_window = tln_s1_q[S1_WINDOW];
  wire [LR_WORD_W-1:0] s1_start = tln_s1_q[S1_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] s1_lead = s1_window ? {LR_WORD_W{1'b0}} : {{(LR_WORD_W - OVH_W) {1'b0}}, lead};
  wire [LR_WORD_W-1:0] s1_overhead = s1_window ? {LR_WORD_W{1'b0}} :
      {{(LR_WORD_W - OVH_W) {1'b0}}, overhead};
  wire [TE_W-1:0] s1_entry = {
    tln_s1_q[S1_FTAG_LSB+:LR_FTAG_W],
    tln_s1_q[S1_PROF_LSB+:LR_PROF_W],
    tln_s1_q[S1_ONU_LSB+:LR_ONU_W],
    s1_start - s1_lead,
    s1_start - s1_overhead
  };

  // timeline FIFO of each port
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_fifo
      lr_tpram #(
          .DEPTH(FIFO_DEPTH),
          .WIDTH(TE_W)
      ) u_fifo (
          .clk(clk),
          .ram_re(read_gnt[gport]),
          .ram_raddr(tln_rd_ptr_q[gport]),
          .ram_rdata(tln_out[gport]),
          .ram_we(port_write[gport]),
          .ram_waddr(tln_wr_ptr_q[gport]),
          .ram_wdata(s1_entry)
      );
    end
  endgenerate

  // build stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tln_s1_valid_q <= 1'b0;
      tln_s1_port_q  <= {PORT_W{1'b0}};
    end else begin
      tln_s1_valid_q <= take_push;
      if (take_push) begin
        tln_s1_port_q <= build;
      end
    end
  end

  always @(posedge clk) begin
    if (take_push) begin
      tln_s1_q <= {take_window, take_in[IN_FTAG_LSB+:LR_FTAG_W], take_prof, take_onu, take_start};
      tln_s1_profile_q <= take_profile;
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
        end else if (build_gnt[p]) begin
          tln_in_valid_q[p] <= 1'b0;
        end

        // cut the replay into bursts
        if (build_gnt[p]) begin
          if (take_nonzero) begin
            tln_prev_valid_q[p]  <= !take_last;
            tln_prev_window_q[p] <= take_window;
          end else if (take_last) begin
            tln_prev_valid_q[p] <= 1'b0;
          end
        end

        // FIFO pointers
        if (port_write[p]) begin
          tln_wr_ptr_q[p] <= tln_wr_ptr_q[p] + 1'b1;
        end
        if (read_gnt[p]) begin
          tln_rd_ptr_q[p] <= tln_rd_ptr_q[p] + 1'b1;
        end
        tln_count_q[p] <= tln_count_q[p] + {{(CNT_W - 1) {1'b0}}, port_write[p]} -
            {{(CNT_W - 1) {1'b0}}, read_gnt[p]};

        // send the reset event, then the enable event
        if (read_gnt[p]) begin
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

  // record and burst storage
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
      if (build_gnt[p] && take_nonzero) begin
        tln_prev_onu_q[p] <= take_onu;
        tln_prev_end_q[p] <= take_start + take_size;
      end
    end
  end

  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_out
      assign tl_valid[gport] = tln_out_valid_q[gport];
      assign tl_data[gport*LR_TL_W+:LR_TL_W] = !tln_out_valid_q[gport] ? {LR_TL_W{1'b0}} : {
        tln_out[gport][TE_FTAG_LSB+:LR_FTAG_W],
        tln_out[gport][TE_PROF_LSB+:LR_PROF_W],
        tln_out[gport][TE_ONU_LSB+:LR_ONU_W],
        tln_phase_q[gport] ? tln_out[gport][TE_ENABLE_LSB+:LR_WORD_W] :
            tln_out[gport][TE_RESET_LSB+:LR_WORD_W],
        tln_phase_q[gport]
      };
    end
  endgenerate

  // The profiles are chosen by the bank in each replay record, so the live
  // bank, the cut-off and the other fields of the records are not needed.
  wire tln_unused = ^{co, csr_bank, map_rp_data, csr_rp_cfg};

endmodule
