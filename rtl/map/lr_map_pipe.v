// Shared map region reader
module lr_map_pipe #(
    parameter integer NPORT   = 4,
    parameter integer NONU    = 256,
    parameter integer NGRANT  = 512,
    parameter integer ENTRY_W = 55
) (
    clk,
    rst_n,
    start,
    start_region,
    start_len,
    stop,
    wait_filter,
    busy,
    region,
    ram_block,
    rd_req,
    rd_gnt,
    rd_port,
    rd_region,
    rd_addr,
    s1_port,
    ram_rdata,
    filter,
    out_valid,
    out_ready,
    out_entry,
    out_last
);

  `include "lr_defs.vh"

  localparam integer ADDR_W = $clog2(NGRANT);
  localparam integer PORT_W = (NPORT > 1) ? $clog2(NPORT) : 1;

  input wire clk;
  input wire rst_n;

  // start and stop of each port
  input wire [NPORT-1:0] start;
  input wire [2*NPORT-1:0] start_region;
  input wire [NPORT*LR_GCNT_W-1:0] start_len;
  input wire [NPORT-1:0] stop;
  input wire [NPORT-1:0] wait_filter;
  output wire [NPORT-1:0] busy;
  output wire [2*NPORT-1:0] region;

  // region RAM reads
  input wire [NPORT-1:0] ram_block;
  output wire rd_req;
  output wire [NPORT-1:0] rd_gnt;
  output reg [PORT_W-1:0] rd_port;
  output wire [1:0] rd_region;
  output wire [ADDR_W-1:0] rd_addr;
  output wire [PORT_W-1:0] s1_port;
  input wire [LR_ME_W-1:0] ram_rdata;
  input wire [NONU-1:0] filter;

  // kept entries of each port
  output wire [NPORT-1:0] out_valid;
  input wire [NPORT-1:0] out_ready;
  output wire [NPORT*ENTRY_W-1:0] out_entry;
  output wire [NPORT-1:0] out_last;

  integer p;
  integer q;
  integer r;
  integer w;
  integer e;

  // port state
  reg [NPORT-1:0] pipe_busy_q;
  reg [1:0] pipe_region_q[0:NPORT-1];
  reg [LR_GCNT_W-1:0] pipe_len_q[0:NPORT-1];
  reg [LR_GCNT_W-1:0] pipe_next_q[0:NPORT-1];
  reg [NPORT-1:0] pipe_end_q;
  reg [NPORT-1:0] pipe_kept_q;

  // look-ahead and output registers of each port
  reg [NPORT-1:0] pipe_hold_valid_q;
  reg [ENTRY_W-1:0] pipe_hold_q[0:NPORT-1];
  reg [NPORT-1:0] pipe_out_valid_q;
  reg [ENTRY_W-1:0] pipe_out_q[0:NPORT-1];
  reg [NPORT-1:0] pipe_out_last_q;

  // read stage, one read in flight
  reg pipe_s1_valid_q;
  reg [PORT_W-1:0] pipe_s1_port_q;
  reg [LR_GCNT_W-1:0] pipe_s1_addr_q;
  reg pipe_s1_last_q;

  wire [NPORT-1:0] s1_mine = {{(NPORT - 1) {1'b0}}, pipe_s1_valid_q} << pipe_s1_port_q;
  wire [NPORT-1:0] accept = pipe_out_valid_q & out_ready;
  wire [NPORT-1:0] refused = pipe_out_valid_q & ~out_ready;

  // A port asks for a read while its registers will have room for it. Two
  // entries already held or in flight still allow a read unless the consumer
  // refuses the output now, because at full rate the read lands as the
  // output is taken. A read that finds no room is dropped in the read stage
  // and made again.
  reg [1:0] occupancy;
  reg [NPORT-1:0] request;
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      occupancy = {1'b0, pipe_out_valid_q[q]} + {1'b0, pipe_hold_valid_q[q]} + {1'b0, s1_mine[q]} - {1'b0, accept[q]};
      request[q] = pipe_busy_q[q] && !stop[q] && !start[q] && !wait_filter[q] && !ram_block[q] &&
          (pipe_next_q[q] < pipe_len_q[q]) && (occupancy < 2'd2 || (occupancy == 2'd2 && !refused[q]));
    end
  end

  // round robin among the ports that ask
  lr_arb_rr #(
      .NREQ(NPORT)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .rr_block(1'b0),
      .rr_req(request),
      .rr_gnt(rd_gnt)
  );

  always @(*) begin
    rd_port = {PORT_W{1'b0}};
    for (r = 0; r < NPORT; r = r + 1) begin
      if (rd_gnt[r]) rd_port = r[PORT_W-1:0];
    end
  end

  wire [LR_GCNT_W-1:0] rd_next = pipe_next_q[rd_port];

  assign rd_req = |rd_gnt;
  assign rd_region = pipe_region_q[rd_port];
  assign rd_addr = rd_next[ADDR_W-1:0];
  assign s1_port = pipe_s1_port_q;

  // filter the returning entry, keeping quiet windows, which name no ONU
  wire [LR_ONU_W-1:0] s1_onu = ram_rdata[LR_ME_ONU_LSB+:LR_ONU_W];
  wire s1_take = pipe_s1_valid_q && !stop[pipe_s1_port_q];
  wire s1_keep = s1_take && (filter[s1_onu] || ram_rdata[LR_ME_WINDOW]);
  wire s1_room = !pipe_hold_valid_q[pipe_s1_port_q] || !pipe_out_valid_q[pipe_s1_port_q] || out_ready[pipe_s1_port_q];
  wire s1_push = s1_keep && s1_room;
  wire s1_drop = s1_keep && !s1_room;

  // Close a port once its last read is back: the held entry goes out with
  // the last flag, or an empty descriptor when nothing was kept.
  reg [NPORT-1:0] close;
  always @(*) begin
    for (w = 0; w < NPORT; w = w + 1) begin
      close[w] = pipe_busy_q[w] && pipe_end_q[w] && !s1_mine[w] && (!pipe_out_valid_q[w] || out_ready[w]) &&
          (pipe_hold_valid_q[w] || !pipe_kept_q[w]);
    end
  end

  // read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_s1_valid_q <= 1'b0;
      pipe_s1_port_q  <= {PORT_W{1'b0}};
      pipe_s1_addr_q  <= {LR_GCNT_W{1'b0}};
      pipe_s1_last_q  <= 1'b0;
    end else begin
      pipe_s1_valid_q <= rd_req;
      if (rd_req) begin
        pipe_s1_port_q <= rd_port;
        pipe_s1_addr_q <= rd_next;
        pipe_s1_last_q <= (rd_next + 1'b1) == pipe_len_q[rd_port];
      end
    end
  end

  // port control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_busy_q <= {NPORT{1'b0}};
      pipe_end_q <= {NPORT{1'b0}};
      pipe_kept_q <= {NPORT{1'b0}};
      pipe_hold_valid_q <= {NPORT{1'b0}};
      pipe_out_valid_q <= {NPORT{1'b0}};
      pipe_out_last_q <= {NPORT{1'b0}};
      for (p = 0; p < NPORT; p = p + 1) begin
        pipe_region_q[p] <= 2'd0;
        pipe_len_q[p] <= {LR_GCNT_W{1'b0}};
        pipe_next_q[p] <= {LR_GCNT_W{1'b0}};
      end
    end else begin
      for (p = 0; p < NPORT; p = p + 1) begin
        if (stop[p]) begin
          pipe_busy_q[p] <= 1'b0;
          pipe_end_q[p] <= 1'b0;
          pipe_hold_valid_q[p] <= 1'b0;
          pipe_out_valid_q[p] <= 1'b0;
        end else if (start[p]) begin
          pipe_busy_q[p] <= 1'b1;
          pipe_region_q[p] <= start_region[2*p+:2];
          pipe_len_q[p] <= start_len[p*LR_GCNT_W+:LR_GCNT_W];
          pipe_next_q[p] <= {LR_GCNT_W{1'b0}};
          pipe_end_q[p] <= (start_len[p*LR_GCNT_W+:LR_GCNT_W] == {LR_GCNT_W{1'b0}});
          pipe_kept_q[p] <= 1'b0;
          pipe_hold_valid_q[p] <= 1'b0;
          pipe_out_valid_q[p] <= 1'b0;
        end else begin
          // advance the read pointer, or step back to a dropped read
          if (rd_gnt[p]) begin
            pipe_next_q[p] <= pipe_next_q[p] + 1'b1;
          end else if (s1_mine[p] && s1_drop) begin
            pipe_next_q[p] <= pipe_s1_addr_q;
          end
          if (s1_mine[p] && s1_take && !s1_drop && pipe_s1_last_q) begin
            pipe_end_q[p] <= 1'b1;
          end

          // take the returning entry, hand over the last one, or drop the accepted one
          if (s1_mine[p] && s1_push) begin
            pipe_kept_q[p] <= 1'b1;
            pipe_hold_valid_q[p] <= 1'b1;
            if (pipe_hold_valid_q[p]) begin
              pipe_out_valid_q[p] <= 1'b1;
              pipe_out_last_q[p]  <= 1'b0;
            end else if (accept[p]) begin
              pipe_out_valid_q[p] <= 1'b0;
            end
          end else if (close[p]) begin
            pipe_kept_q[p] <= 1'b1;
            pipe_hold_valid_q[p] <= 1'b0;
            pipe_out_valid_q[p] <= 1'b1;
            pipe_out_last_q[p] <= 1'b1;
          end else if (accept[p]) begin
            pipe_out_valid_q[p] <= 1'b0;
            if (pipe_out_last_q[p]) begin
              pipe_busy_q[p] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // entry storage
  always @(posedge clk) begin
    for (e = 0; e < NPORT; e = e + 1) begin
      if (s1_mine[e] && s1_push && !start[e]) begin
        pipe_hold_q[e] <= ram_rdata[ENTRY_W-1:0];
        if (pipe_hold_valid_q[e]) begin
          pipe_out_q[e] <= pipe_hold_q[e];
        end
      end else if (close[e] && !stop[e] && !start[e]) begin
        pipe_out_q[e] <= pipe_hold_valid_q[e] ? pipe_hold_q[e] : {ENTRY_W{1'b0}};
      end
    end
  end

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_out
      assign busy[gport] = pipe_busy_q[gport];
      assign region[2*gport+:2] = pipe_region_q[gport];
      assign out_valid[gport] = pipe_out_valid_q[gport];
      assign out_entry[gport*ENTRY_W+:ENTRY_W] = pipe_out_q[gport];
      assign out_last[gport] = pipe_out_last_q[gport];
    end
  endgenerate

endmodule
