// Burst verdicts, miss alarms and word counters
module lr_mon #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024,
    parameter integer NONU   = 256,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    mon_rp_valid,
    mon_rp_ready,
    map_rp_data,
    rpt_used_valid,
    mon_used_ready,
    rpt_used_data,
    rpt_burst_valid,
    mon_burst_ready,
    rpt_burst_data,
    rpt_fs_mark,
    csr_mon_alarm,
    csr_bank,
    csr_ur_req,
    csr_ur_write,
    csr_ur_port,
    csr_ur_addr,
    mon_ur_done,
    mon_ur_rdata,
    mon_ur_err,
    mon_ev_valid,
    mon_ev_data,
    mon_alarm_ev_valid,
    mon_alarm_ev_data
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer MISS_DEPTH = NPORT * NONU;
  localparam integer MISS_ADDR_W = $clog2(MISS_DEPTH);
  localparam integer PORT_SEL_W = (NPORT > 1) ? $clog2(NPORT) : 1;
  localparam integer SWEEP = (NALLOC > MISS_DEPTH) ? NALLOC : MISS_DEPTH;
  localparam integer SWEEP_W = $clog2(SWEEP + 1);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam integer CNT_W = 48;
  localparam integer HALF_W = CNT_W - 32;

  input wire clk;
  input wire rst_n;

  // replay, valid gated by the other consumers in lr_top
  input wire [NPORT-1:0] mon_rp_valid;
  output wire [NPORT-1:0] mon_rp_ready;
  input wire [NPORT*LR_RP_W-1:0] map_rp_data;

  // used words and burst records from the ingest
  input wire [NPORT-1:0] rpt_used_valid;
  output wire [NPORT-1:0] mon_used_ready;
  input wire [NPORT*USED_W-1:0] rpt_used_data;
  input wire [NPORT-1:0] rpt_burst_valid;
  output wire [NPORT-1:0] mon_burst_ready;
  input wire [NPORT*LR_ST_W-1:0] rpt_burst_data;
  input wire [NPORT-1:0] rpt_fs_mark;

  // alarm thresholds
  input wire [NPORT*8-1:0] csr_mon_alarm;
  input wire [NPORT-1:0] csr_bank;

  // counter window on the unit register bus
  input wire [LR_UR_NTGT-1:0] csr_ur_req;
  input wire csr_ur_write;
  input wire [LR_PORT_W-1:0] csr_ur_port;
  input wire [LR_UR_ADDR_W-1:0] csr_ur_addr;
  output wire mon_ur_done;
  output wire [31:0] mon_ur_rdata;
  output wire mon_ur_err;

  // events
  output wire [NPORT-1:0] mon_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] mon_ev_data;
  output wire [NPORT-1:0] mon_alarm_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] mon_alarm_ev_data;

  localparam [1:0] UR_IDLE = 2'd0;
  localparam [1:0] UR_WAIT = 2'd1;
  localparam [1:0] UR_READ = 2'd2;
  localparam [1:0] UR_DONE = 2'd3;

  // sweep
  reg init_active_q;
  reg [SWEEP_W-1:0] init_addr_q;
  wire run_en;
  wire count_init_wr;
  wire miss_init_wr;

  // counters
  wire [NPORT-1:0] count_rp_ready;
  wire [NPORT-1:0] match_rp_ready;
  wire count_rd_ack;
  wire [CNT_W-1:0] count_rd_data;
  wire [NPORT*LR_ALLOC_W-1:0] rp_alloc;
  wire [NPORT-1:0] rp_nonzero;
  wire [NPORT*LR_WORD_W-1:0] rp_held_size;

  // shared matcher
  wire [LR_PORT_W-1:0] match_port;
  reg [7:0] miss_threshold_sel;
  wire ev_valid;
  wire [LR_PORT_W-1:0] ev_port;
  wire [LR_EV_W-1:0] ev_data;
  wire alarm_ev_valid;
  wire [LR_PORT_W-1:0] alarm_ev_port;
  wire [LR_EV_W-1:0] alarm_ev_data;

  // unit register target
  reg [1:0] ur_state_q;
  reg [LR_PORT_W-1:0] ur_port_q;
  reg [ADDR_W-1:0] ur_alloc_q;
  reg ur_used_q;
  reg ur_high_q;
  reg ur_err_q;
  reg [31:0] ur_rdata_q;
  reg snap_valid_q;
  reg [LR_PORT_W-1:0] snap_port_q;
  reg [ADDR_W-1:0] snap_alloc_q;
  reg snap_used_q;
  reg [HALF_W-1:0] snap_high_q;
  wire ur_req;
  wire [LR_ALLOC_W-1:0] ur_alloc_field;
  wire ur_range_err;
  wire ur_snap_hit;
  wire ur_slice_start;

  genvar p;
  integer miss_port;

  // The request data are read on the request pulse only, so most address
  // bits and the other targets' requests are unused here.
  wire unused_ur_bits = ^{csr_ur_req[LR_UR_MON-1:0], csr_ur_addr[LR_UR_ADDR_W-1:14],
      csr_ur_addr[1:0]};

  // Builds of two ports use the low bit of the port index only.
  wire unused_port_bits = ^{match_port, csr_bank};

  // clear the counters and the miss counts after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_addr_q   <= {SWEEP_W{1'b0}};
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == SWEEP[SWEEP_W-1:0] - 1'b1) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign run_en = !init_active_q;
  assign count_init_wr = init_active_q && (init_addr_q < NALLOC[SWEEP_W-1:0]);
  assign miss_init_wr = init_active_q && (init_addr_q < MISS_DEPTH[SWEEP_W-1:0]);

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      assign rp_alloc[p*LR_ALLOC_W+:LR_ALLOC_W] = map_rp_data[p*LR_RP_W+LR_ME_ALLOC_LSB+:LR_ALLOC_W];
      assign rp_nonzero[p] = map_rp_data[p*LR_RP_W+LR_ME_SIZE_LSB+:LR_WORD_W] != {LR_WORD_W{1'b0}};
      assign mon_rp_ready[p] = count_rp_ready[p] & match_rp_ready[p];

      // route the events to their port
      assign mon_ev_valid[p] = ev_valid && (ev_port == p);
      assign mon_ev_data[p*LR_EV_W+:LR_EV_W] = (ev_port == p) ? ev_data : {LR_EV_W{1'b0}};
      assign mon_alarm_ev_valid[p] = alarm_ev_valid && (alarm_ev_port == p);
      assign mon_alarm_ev_data[p*LR_EV_W+:LR_EV_W] = (alarm_ev_port == p) ? alarm_ev_data :
          {LR_EV_W{1'b0}};
    end
  endgenerate

  // The alarm threshold of the port granted or served is selected here once,
  // and the matcher registers it when it starts a mark.
  always @(*) begin
    miss_threshold_sel = 8'd0;
    for (miss_port = 0; miss_port < NPORT; miss_port = miss_port + 1) begin
      if (match_port[PORT_SEL_W-1:0] == miss_port[PORT_SEL_W-1:0]) begin
        miss_threshold_sel = csr_mon_alarm[miss_port*8+:8];
      end
    end
  end

  // expected bursts and verdicts of every port, one pipeline
  lr_mon_match #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NBURST(NBURST)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(run_en),
      .miss_init_wr(miss_init_wr),
      .miss_init_addr(init_addr_q[MISS_ADDR_W-1:0]),
      .rp_valid(mon_rp_valid & count_rp_ready),
      .rp_ready(match_rp_ready),
      .rp_data(map_rp_data),
      .burst_valid(rpt_burst_valid),
      .burst_ready(mon_burst_ready),
      .burst_data(rpt_burst_data),
      .fs_mark(rpt_fs_mark),
      .rp_held_size(rp_held_size),
      .match_port(match_port),
      .threshold_sel(miss_threshold_sel),
      .ev_valid(ev_valid),
      .ev_port(ev_port),
      .ev_data(ev_data),
      .alarm_ev_valid(alarm_ev_valid),
      .alarm_ev_port(alarm_ev_port),
      .alarm_ev_data(alarm_ev_data)
  );

  // counters of every port, one update pipeline per kind
  lr_mon_count #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .run_en(run_en),
      .init_wr(count_init_wr),
      .init_addr(init_addr_q[ADDR_W-1:0]),
      .rp_valid(mon_rp_valid & match_rp_ready & rp_nonzero),
      .rp_ready(count_rp_ready),
      .rp_alloc(rp_alloc),
      .rp_held_size(rp_held_size),
      .used_valid(rpt_used_valid),
      .used_ready(mon_used_ready),
      .used_data(rpt_used_data),
      .rd_start(ur_slice_start),
      .rd_port(ur_port_q),
      .rd_used(ur_used_q),
      .rd_alloc(ur_alloc_q),
      .rd_ack(count_rd_ack),
      .rd_data(count_rd_data)
  );

  // decode a counter access
  assign ur_req = csr_ur_req[LR_UR_MON];
  assign ur_alloc_field = csr_ur_addr[4+:LR_ALLOC_W];
  assign ur_range_err = {{(32 - LR_ALLOC_W) {1'b0}}, ur_alloc_field} >= NALLOC;
  assign ur_snap_hit = snap_valid_q && (snap_port_q == ur_port_q) &&
      (snap_alloc_q == ur_alloc_q) && (snap_used_q == ur_used_q);

  assign ur_slice_start = (ur_state_q == UR_WAIT) && run_en && !ur_err_q &&
      !(ur_high_q && ur_snap_hit);

  // serve one counter access at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ur_state_q   <= UR_IDLE;
      snap_valid_q <= 1'b0;
    end else begin
      case (ur_state_q)
        UR_IDLE: begin
          if (ur_req) begin
            ur_state_q <= UR_WAIT;
          end
        end
        UR_WAIT: begin
          // errors and snapshot hits need no slice
          if (run_en) begin
            if (ur_err_q || (ur_high_q && ur_snap_hit)) begin
              ur_state_q <= UR_DONE;
            end else begin
              ur_state_q <= UR_READ;
            end
          end
        end
        UR_READ: begin
          if (count_rd_ack) begin
            ur_state_q <= UR_DONE;
            if (!ur_high_q) begin
              snap_valid_q <= 1'b1;
            end
          end
        end
        default: begin
          ur_state_q <= UR_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ur_req && (ur_state_q == UR_IDLE)) begin
      ur_port_q  <= csr_ur_port;
      ur_alloc_q <= csr_ur_addr[4+:ADDR_W];
      ur_used_q  <= csr_ur_addr[3];
      ur_high_q  <= csr_ur_addr[2];
      ur_err_q   <= csr_ur_write || ur_range_err;
    end
    if ((ur_state_q == UR_WAIT) && run_en) begin
      ur_rdata_q <= (!ur_err_q && ur_high_q && ur_snap_hit) ? {{(32 - HALF_W) {1'b0}}, snap_high_q} :
          32'd0;
    end
    if ((ur_state_q == UR_READ) && (count_rd_ack)) begin
      if (ur_high_q) begin
        ur_rdata_q <= {{(32 - HALF_W) {1'b0}}, count_rd_data[CNT_W-1:32]};
      end else begin
        ur_rdata_q   <= count_rd_data[31:0];
        snap_port_q  <= ur_port_q;
        snap_alloc_q <= ur_alloc_q;
        snap_used_q  <= ur_used_q;
        snap_high_q  <= count_rd_data[CNT_W-1:32];
      end
    end
  end

  assign mon_ur_done  = ur_state_q == UR_DONE;
  assign mon_ur_rdata = (ur_state_q == UR_DONE) ? ur_rdata_q : 32'd0;
  assign mon_ur_err   = (ur_state_q == UR_DONE) && ur_err_q;

endmodule
