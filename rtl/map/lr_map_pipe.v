// Shared map region reader
module lr_map_pipe #(
    parameter integer NPORT  = 4,
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer OFFSET = 0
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
  localparam integer NRAM = 4 * NPORT;
  localparam integer LAST_SLOT = NPORT - 1;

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
  input wire [NRAM-1:0] ram_block;
  output wire rd_req;
  output wire [PORT_W-1:0] rd_port;
  output wire [1:0] rd_region;
  output wire [ADDR_W-1:0] rd_addr;
  output wire [PORT_W-1:0] s1_port;
  input wire [LR_ME_W-1:0] ram_rdata;
  input wire [NONU-1:0] filter;

  // kept entries of each port
  output wire [NPORT-1:0] out_valid;
  input wire [NPORT-1:0] out_ready;
  output wire [NPORT*LR_ME_W-1:0] out_entry;
  output wire [NPORT-1:0] out_last;

  integer p;

  // port state
  reg [NPORT-1:0] pipe_busy_q;
  reg [1:0] pipe_region_q[0:NPORT-1];
  reg [LR_GCNT_W-1:0] pipe_len_q[0:NPORT-1];
  reg [LR_GCNT_W-1:0] pipe_next_q[0:NPORT-1];
  reg [NPORT-1:0] pipe_end_q;
  reg [NPORT-1:0] pipe_kept_q;

  // look-ahead and output registers of each port
  reg [NPORT-1:0] pipe_hold_valid_q;
  reg [LR_ME_W-1:0] pipe_hold_q[0:NPORT-1];
  reg [NPORT-1:0] pipe_out_valid_q;
  reg [LR_ME_W-1:0] pipe_out_q[0:NPORT-1];
  reg [NPORT-1:0] pipe_out_last_q;

  // slot and read stage
  reg [PORT_W-1:0] pipe_slot_q;
  reg pipe_s1_valid_q;
  reg pipe_s1_last_q;
  reg [PORT_W-1:0] pipe_s1_port_q;

  wire [PORT_W-1:0] slot = pipe_slot_q;
  wire [LR_GCNT_W-1:0] slot_next = pipe_next_q[slot];
  wire [1:0] slot_region = pipe_region_q[slot];

  // Issue a read for the port of this slot while its look-ahead or output
  // register is free, counting an output record accepted in this cycle as
  // gone. A read still in flight for the port holds the issue, which only
  // happens with a single port.
  wire issue = pipe_busy_q[slot] && !stop[slot] && !start[slot] && !wait_filter[slot] &&
      (slot_next < pipe_len_q[slot]) &&
      !(pipe_hold_valid_q[slot] && pipe_out_valid_q[slot] && !out_ready[slot]) &&
      !ram_block[{slot, slot_region}] && !(pipe_s1_valid_q && pipe_s1_port_q == slot);

  assign rd_req = issue;
  assign rd_port = slot;
  assign rd_region = slot_region;
  assign rd_addr = slot_next[ADDR_W-1:0];
  assign s1_port = pipe_s1_port_q;

  // filter the returning entry, keeping quiet windows, which name no ONU
  wire [LR_ONU_W-1:0] s1_onu = ram_rdata[LR_ME_ONU_LSB+:LR_ONU_W];
  wire s1_take = pipe_s1_valid_q && !stop[pipe_s1_port_q];
  wire s1_keep = s1_take && (filter[s1_onu] || ram_rdata[LR_ME_WINDOW]);

  // Close a port once its last read is back: the held entry goes out with
  // the last flag, or an empty descriptor when nothing was kept.
  reg [NPORT-1:0] close;
  always @(*) begin
    for (p = 0; p < NPORT; p = p + 1) begin
      close[p] = pipe_busy_q[p] && pipe_end_q[p] && !pipe_out_valid_q[p] &&
          (pipe_hold_valid_q[p] || !pipe_kept_q[p]) &&
          !(pipe_s1_valid_q && pipe_s1_port_q == p[PORT_W-1:0]);
    end
  end

  // Step the slot every cycle. The read stage port follows it one cycle
  // later whether or not a read was made, which gives every port a turn for
  // the filter copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_slot_q <= OFFSET[PORT_W-1:0];
      pipe_s1_valid_q <= 1'b0;
      pipe_s1_last_q <= 1'b0;
      pipe_s1_port_q <= {PORT_W{1'b0}};
    end else begin
      pipe_slot_q <= (slot == LAST_SLOT[PORT_W-1:0]) ? {PORT_W{1'b0}} : slot + 1'b1;
      pipe_s1_valid_q <= issue;
      pipe_s1_port_q <= slot;
      if (issue) begin
        pipe_s1_last_q <= (slot_next + 1'b1) == pipe_len_q[slot];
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
          // advance the read pointer
          if (issue && slot == p[PORT_W-1:0]) begin
            pipe_next_q[p] <= slot_next + 1'b1;
          end

          // take the returning entry
          if (pipe_s1_valid_q && pipe_s1_port_q == p[PORT_W-1:0]) begin
            if (s1_keep) begin
              pipe_kept_q[p] <= 1'b1;
              pipe_hold_valid_q[p] <= 1'b1;
              if (pipe_hold_valid_q[p]) begin
                pipe_out_valid_q[p] <= 1'b1;
                pipe_out_last_q[p]  <= 1'b0;
              end
            end
            if (pipe_s1_last_q) begin
              pipe_end_q[p] <= 1'b1;
            end
          end

          // hand over the last descriptor, or drop the accepted one
          if (close[p]) begin
            pipe_kept_q[p] <= 1'b1;
            pipe_hold_valid_q[p] <= 1'b0;
            pipe_out_valid_q[p] <= 1'b1;
            pipe_out_last_q[p] <= 1'b1;
          end else if (pipe_out_valid_q[p] && out_ready[p]) begin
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
    for (p = 0; p < NPORT; p = p + 1) begin
      if (s1_keep && pipe_s1_port_q == p[PORT_W-1:0] && !start[p]) begin
        pipe_hold_q[p] <= ram_rdata;
        if (pipe_hold_valid_q[p]) begin
          pipe_out_q[p] <= pipe_hold_q[p];
        end
      end else if (close[p] && !stop[p] && !start[p]) begin
        pipe_out_q[p] <= pipe_hold_valid_q[p] ? pipe_hold_q[p] : {LR_ME_W{1'b0}};
      end
    end
  end

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_out
      assign busy[gport] = pipe_busy_q[gport];
      assign region[2*gport+:2] = pipe_region_q[gport];
      assign out_valid[gport] = pipe_out_valid_q[gport];
      assign out_entry[gport*LR_ME_W+:LR_ME_W] = pipe_out_q[gport];
      assign out_last[gport] = pipe_out_last_q[gport];
    end
  endgenerate

endmodule
