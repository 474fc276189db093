// Report table slices and the RMW pipeline shared by the ports
module lr_rpt_rmw #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    rmw_en,
    rmw_turn,
    init_wr,
    init_addr,
    cur_frame,
    used_tag,
    used_tag_valid,
    op_want,
    op_kind,
    op_addr,
    op_payload,
    op_commit,
    rmw_req,
    rmw_gnt,
    p1_rd,
    p1_port,
    p1_index,
    table_rdata
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer TIMER_W = $clog2(LR_RPT_SWEEP_GAP);

  input wire clk;
  input wire rst_n;
  input wire rmw_en;
  input wire [1:0] rmw_turn;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;
  input wire [NPORT*LR_FNUM_W-1:0] cur_frame;
  input wire [NPORT*LR_FTAG_W-1:0] used_tag;
  input wire [NPORT-1:0] used_tag_valid;

  input wire [NPORT-1:0] op_want;
  input wire [NPORT*2-1:0] op_kind;
  input wire [NPORT*ADDR_W-1:0] op_addr;
  input wire [NPORT*LR_RPT_PL_W-1:0] op_payload;
  output reg [NPORT-1:0] op_commit;

  output reg [NPORT*LR_RPT_NREQ-1:0] rmw_req;
  input wire [NPORT*LR_RPT_NREQ-1:0] rmw_gnt;

  input wire p1_rd;
  input wire [LR_PORT_W-1:0] p1_port;
  input wire [ADDR_W-1:0] p1_index;
  output wire [NPORT*LR_RPT_E_W-1:0] table_rdata;

  // update issued in the slot, entry read
  reg s0_valid;
  reg [1:0] s0_kind;
  reg [ADDR_W-1:0] s0_addr;
  reg [LR_RPT_NREQ-1:0] s0_line;
  reg s0_port_gnt;
  wire s0_gnt;
  wire s0_issue;

  reg s1_valid;
  reg [1:0] s1_port;
  reg [1:0] s1_kind;
  reg [ADDR_W-1:0] s1_addr;

  // entry captured
  reg s2_valid;
  reg [1:0] s2_port;
  reg [1:0] s2_kind;
  reg [ADDR_W-1:0] s2_addr;
  reg [LR_RPT_E_W-1:0] s2_entry;
  reg [LR_RPT_E_W-1:0] s2_capture;
  reg [LR_RPT_PL_W-1:0] s2_payload;
  reg [LR_RPT_NREQ-1:0] s2_line;
  reg [LR_FNUM_W-1:0] s2_frame;
  reg [LR_FTAG_W-1:0] s2_used_tag;
  reg s2_used_tag_valid;
  wire [LR_RPT_E_W-1:0] s2_result;
  wire s2_changes;

  // result computed, written back
  reg s3_valid;
  reg [1:0] s3_port;
  reg [1:0] s3_kind;
  reg [ADDR_W-1:0] s3_addr;
  reg [LR_RPT_E_W-1:0] s3_result;
  reg s3_write;
  reg [LR_RPT_NREQ-1:0] s3_line;
  reg s3_port_gnt;
  wire s3_gnt;
  wire s3_commit;
  wire s3_abort;

  // ports whose request was refused, holding it until granted
  reg [NPORT-1:0] denied_q;
  reg [NPORT*LR_RPT_NREQ-1:0] denied_line_q;
  wire [NPORT-1:0] port_gnt;

  reg [TIMER_W-1:0] sweep_timer_q;
  reg [NPORT-1:0] sweep_due_q;
  reg [NPORT*ADDR_W-1:0] sweep_addr_q;
  reg [NPORT-1:0] sweep_done;

  integer q;


  // issue the update of the port in turn, or its sweep visit
  always @(*) begin
    s0_valid = 1'b0;
    s0_kind  = LR_RPT_OP_SWEEP;
    s0_addr  = sweep_addr_q[ADDR_W-1:0];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (rmw_turn == q[1:0]) begin
        s0_valid = rmw_en && !denied_q[q] && (op_want[q] || sweep_due_q[q]);
        s0_addr  = sweep_addr_q[q*ADDR_W+:ADDR_W];
        if (op_want[q]) begin
          s0_kind = op_kind[q*2+:2];
          s0_addr = op_addr[q*ADDR_W+:ADDR_W];
        end
      end
    end
  end

  // request line of each update kind
  always @(*) begin
    s0_line = {LR_RPT_NREQ{1'b0}};
    s2_line = {LR_RPT_NREQ{1'b0}};
    if (s0_valid) begin
      case (s0_kind)
        LR_RPT_OP_GRANT: s0_line[LR_RPT_REQ_GRANT] = 1'b1;
        LR_RPT_OP_SWEEP: s0_line[LR_RPT_REQ_SWEEP] = 1'b1;
        default: s0_line[LR_RPT_REQ_INGEST] = 1'b1;
      endcase
    end
    case (s2_kind)
      LR_RPT_OP_GRANT: s2_line[LR_RPT_REQ_GRANT] = 1'b1;
      LR_RPT_OP_SWEEP: s2_line[LR_RPT_REQ_SWEEP] = 1'b1;
      default: s2_line[LR_RPT_REQ_INGEST] = 1'b1;
    endcase
  end

  // one request line per port at a time: the slot read, the write back or a
  // refused request held until granted
  always @(*) begin
    rmw_req = {(NPORT * LR_RPT_NREQ) {1'b0}};
    for (q = 0; q < NPORT; q = q + 1) begin
      if (rmw_turn == q[1:0]) begin
        rmw_req[q*LR_RPT_NREQ+:LR_RPT_NREQ] = s0_line;
      end
      if (s3_valid && s3_write && (s3_port == q[1:0])) begin
        rmw_req[q*LR_RPT_NREQ+:LR_RPT_NREQ] = s3_line;
      end
      if (denied_q[q]) begin
        rmw_req[q*LR_RPT_NREQ+:LR_RPT_NREQ] = denied_line_q[q*LR_RPT_NREQ+:LR_RPT_NREQ];
      end
    end
  end

  genvar p;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_gnt
      assign port_gnt[p] = |(rmw_gnt[p*LR_RPT_NREQ+:LR_RPT_NREQ] & rmw_req[p*LR_RPT_NREQ+:LR_RPT_NREQ]);
    end
  endgenerate

  always @(*) begin
    s0_port_gnt = 1'b0;
    s3_port_gnt = 1'b0;
    for (q = 0; q < NPORT; q = q + 1) begin
      if (rmw_turn == q[1:0]) begin
        s0_port_gnt = port_gnt[q];
      end
      if (s3_port == q[1:0]) begin
        s3_port_gnt = port_gnt[q];
      end
    end
  end

  assign s0_gnt = s0_valid && s0_port_gnt;
  assign s0_issue = s0_gnt;
  assign s3_gnt = s3_valid && s3_write && s3_port_gnt;
  assign s3_commit = s3_valid && (!s3_write || s3_gnt);
  assign s3_abort = s3_valid && s3_write && !s3_gnt;

  // A refused read or write leaves the head, the replay skid and the sweep
  // visit in place, so the port issues the update again after its dummy
  // grant. Only the port's own pass 1 refuses the report slice.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denied_q <= {NPORT{1'b0}};
      denied_line_q <= {(NPORT * LR_RPT_NREQ) {1'b0}};
    end else begin
      for (q = 0; q < NPORT; q = q + 1) begin
        if (denied_q[q] && port_gnt[q]) begin
          denied_q[q] <= 1'b0;
        end
        if (s0_valid && !s0_gnt && (rmw_turn == q[1:0])) begin
          denied_q[q] <= 1'b1;
          denied_line_q[q*LR_RPT_NREQ+:LR_RPT_NREQ] <= s0_line;
        end
        if (s3_abort && (s3_port == q[1:0])) begin
          denied_q[q] <= 1'b1;
          denied_line_q[q*LR_RPT_NREQ+:LR_RPT_NREQ] <= s3_line;
        end
      end
    end
  end

  // advance the stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= s0_issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (s0_issue) begin
      s1_port <= rmw_turn;
      s1_kind <= s0_kind;
      s1_addr <= s0_addr;
    end
    if (s1_valid) begin
      s2_port  <= s1_port;
      s2_kind  <= s1_kind;
      s2_addr  <= s1_addr;
      s2_entry <= s2_capture;
    end
    if (s2_valid) begin
      s3_port   <= s2_port;
      s3_kind   <= s2_kind;
      s3_addr   <= s2_addr;
      s3_result <= s2_result;
      s3_write  <= (s2_kind != LR_RPT_OP_SWEEP) || s2_changes;
      s3_line   <= s2_line;
    end
  end

  // Each port has at most one update in flight, and its write lands the
  // cycle before the port's next slot, so no update reads an entry that an
  // older one still has to write.
  always @(*) begin
    s2_capture = table_rdata[LR_RPT_E_W-1:0];
    s2_payload = op_payload[LR_RPT_PL_W-1:0];
    s2_frame = cur_frame[LR_FNUM_W-1:0];
    s2_used_tag = used_tag[LR_FTAG_W-1:0];
    s2_used_tag_valid = used_tag_valid[0];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (s1_port == q[1:0]) begin
        s2_capture = table_rdata[q*LR_RPT_E_W+:LR_RPT_E_W];
      end
      if (s2_port == q[1:0]) begin
        s2_payload = op_payload[q*LR_RPT_PL_W+:LR_RPT_PL_W];
        s2_frame = cur_frame[q*LR_FNUM_W+:LR_FNUM_W];
        s2_used_tag = used_tag[q*LR_FTAG_W+:LR_FTAG_W];
        s2_used_tag_valid = used_tag_valid[q];
      end
    end
  end

  lr_rpt_update u_update (
      .upd_entry(s2_entry),
      .upd_kind(s2_kind),
      .upd_payload(s2_payload),
      .upd_frame(s2_frame),
      .upd_used_tag(s2_used_tag),
      .upd_used_tag_valid(s2_used_tag_valid),
      .upd_result(s2_result),
      .upd_changes(s2_changes)
  );

  // complete the head update of a port at its write
  always @(*) begin
    op_commit = {NPORT{1'b0}};
    for (q = 0; q < NPORT; q = q + 1) begin
      if (s3_commit && (s3_kind != LR_RPT_OP_SWEEP) && (s3_port == q[1:0])) begin
        op_commit[q] = 1'b1;
      end
    end
  end

  // Visit one entry of every port each LR_RPT_SWEEP_GAP cycles. A port that
  // is held keeps its visit due and its own place in the round.
  always @(*) begin
    sweep_done = {NPORT{1'b0}};
    for (q = 0; q < NPORT; q = q + 1) begin
      if (s3_commit && (s3_kind == LR_RPT_OP_SWEEP) && (s3_port == q[1:0])) begin
        sweep_done[q] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer_q <= {TIMER_W{1'b0}};
      sweep_due_q   <= {NPORT{1'b0}};
      sweep_addr_q  <= {(NPORT * ADDR_W) {1'b0}};
    end else if (rmw_en) begin
      sweep_timer_q <= sweep_timer_q + 1'b1;
      for (q = 0; q < NPORT; q = q + 1) begin
        if (sweep_timer_q == {TIMER_W{1'b1}}) begin
          sweep_due_q[q] <= 1'b1;
        end else if (sweep_done[q]) begin
          sweep_due_q[q] <= 1'b0;
        end
        if (sweep_done[q]) begin
          sweep_addr_q[q*ADDR_W+:ADDR_W] <=
              (sweep_addr_q[q*ADDR_W+:ADDR_W] == NALLOC[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} :
              sweep_addr_q[q*ADDR_W+:ADDR_W] + 1'b1;
        end
      end
    end
  end

  // report table slices
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_slice
      localparam [1:0] PORT_ID = p;

      wire p1_here;
      wire write_here;
      wire ram_ce;
      wire ram_we;
      wire [ADDR_W-1:0] ram_addr;

      assign p1_here = p1_rd && (p1_port == PORT_ID);
      assign write_here = s3_gnt && (s3_port == PORT_ID);
      assign ram_ce = init_wr || p1_here || port_gnt[p];
      assign ram_we = init_wr || write_here;
      assign ram_addr = init_wr ? init_addr : p1_here ? p1_index : write_here ? s3_addr : s0_addr;

      lr_spram #(
          .DEPTH(NALLOC),
          .WIDTH(LR_RPT_E_W)
      ) u_table (
          .clk(clk),
          .ram_ce(ram_ce),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(init_wr ? {LR_RPT_E_W{1'b0}} : s3_result),
          .ram_rdata(table_rdata[p*LR_RPT_E_W+:LR_RPT_E_W])
      );
    end
  endgenerate

endmodule
