// Report table slices and the RMW pipeline shared by the ports
module lr_rpt_rmw #(
    parameter integer NPORT  = 4,
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    rmw_en,
    init_wr,
    init_addr,
    cur_frame,
    used_tag,
    used_tag_valid,
    op_want,
    op_kind,
    op_addr,
    op_payload,
    op_go,
    op_issue,
    op_busy,
    rmw_req,
    rmw_gnt,
    p1_rd,
    p1_port,
    p1_index,
    p1_entry,
    table_rdata
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer TIMER_W = $clog2(LR_RPT_SWEEP_GAP);
  localparam integer LAG_W = $clog2(LR_RPT_SWEEP_LAG) + 1;
  localparam integer PARK_W = $clog2(LR_RPT_PARK_DEPTH);
  localparam integer OP_W = 2 + 2 + ADDR_W + LR_RPT_PL_W;

  input wire clk;
  input wire rst_n;
  input wire rmw_en;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;
  input wire [NPORT*LR_FNUM_W-1:0] cur_frame;
  input wire [NPORT*LR_FTAG_W-1:0] used_tag;
  input wire [NPORT-1:0] used_tag_valid;

  input wire [NPORT-1:0] op_want;
  input wire [NPORT*2-1:0] op_kind;
  input wire [NPORT*ADDR_W-1:0] op_addr;
  input wire [NPORT*LR_RPT_PL_W-1:0] op_payload;
  input wire [NPORT-1:0] op_go;
  output reg [NPORT-1:0] op_issue;
  output wire [NPORT-1:0] op_busy;

  output reg [NPORT*LR_RPT_NREQ-1:0] rmw_req;
  input wire [NPORT*LR_RPT_NREQ-1:0] rmw_gnt;

  input wire p1_rd;
  input wire [LR_PORT_W-1:0] p1_port;
  input wire [ADDR_W-1:0] p1_index;
  input wire [LR_RPT_E_W-1:0] p1_entry;
  output wire [NPORT*LR_RPT_E_W-1:0] table_rdata;

  // issue: one update per cycle, read from its port's slice
  reg [NPORT-1:0] sweep_pick;
  reg [NPORT-1:0] sweep_urgent;
  reg [NPORT-1:0] sweep_hold;
  reg [NPORT*LR_RPT_NREQ-1:0] ask_line_q;
  reg [NPORT-1:0] op_ask;
  reg [NPORT-1:0] line_held;
  reg [NPORT*LR_RPT_NREQ-1:0] next_line;
  reg [NPORT-1:0] write_next;
  reg [NPORT-1:0] issued_last;
  reg [NPORT-1:0] slice_ok;
  reg [NPORT-1:0] new_first;
  reg [NPORT*2-1:0] new_kind;
  reg [NPORT*ADDR_W-1:0] new_addr;
  reg [NPORT-1:0] read_ok;
  reg [NPORT-1:0] stage_has;
  reg [NPORT-1:0] park_has;
  reg [NPORT-1:0] busy_next;
  reg [NPORT-1:0] busy_q;
  reg [NPORT-1:0] port_gnt;
  wire [NPORT-1:0] new_pick;
  wire [NPORT-1:0] new_fire;
  reg [NPORT-1:0] issue_sweep;
  reg [NPORT-1:0] issue_update;
  reg new_room;
  reg park_issue;
  reg s0_issue;
  reg [1:0] s0_port;
  reg [1:0] s0_kind;
  reg [ADDR_W-1:0] s0_addr;
  reg [LR_RPT_PL_W-1:0] s0_payload;

  // entry read
  reg s1_valid;
  reg s1_parked;
  reg [1:0] s1_port;
  reg [1:0] s1_kind;
  reg [ADDR_W-1:0] s1_addr;
  reg [LR_RPT_PL_W-1:0] s1_payload;
  reg [LR_RPT_E_W-1:0] s1_entry;

  // entry captured, result computed
  reg s2_valid;
  reg s2_parked;
  reg [1:0] s2_port;
  reg [1:0] s2_kind;
  reg [ADDR_W-1:0] s2_addr;
  reg [LR_RPT_PL_W-1:0] s2_payload;
  reg [LR_RPT_E_W-1:0] s2_entry;
  reg [LR_FNUM_W-1:0] s2_frame;
  reg [LR_FTAG_W-1:0] s2_used_tag;
  reg s2_used_tag_valid;
  wire [LR_RPT_E_W-1:0] s2_result;
  wire s2_changes;

  // result written back
  reg s3_valid;
  reg s3_parked;
  reg [1:0] s3_port;
  reg [1:0] s3_kind;
  reg [ADDR_W-1:0] s3_addr;
  reg [LR_RPT_PL_W-1:0] s3_payload;
  reg [LR_RPT_E_W-1:0] s3_result;
  reg s3_changes;
  reg s3_sweep;
  reg s3_yield;
  reg s3_write;
  reg s3_port_gnt;
  wire s3_gnt;
  wire s3_park;
  wire s3_unpark;

  // updates refused at their write, issued again in order
  reg [OP_W-1:0] park_q[0:LR_RPT_PARK_DEPTH-1];
  reg [PARK_W-1:0] park_rd_q;
  reg [PARK_W-1:0] park_wr_q;
  reg [PARK_W:0] park_count_q;
  wire park_any;
  wire [OP_W-1:0] park_head;
  wire [1:0] park_port;
  wire [1:0] park_kind;
  reg [LR_RPT_NREQ-1:0] park_line;
  reg [2:0] new_flight;

  // aging sweep
  reg [TIMER_W-1:0] sweep_timer_q;
  reg [NPORT-1:0] sweep_busy_q;
  reg [NPORT*LAG_W-1:0] sweep_lag_q;
  reg [NPORT*ADDR_W-1:0] sweep_addr_q;
  reg [NPORT-1:0] sweep_issue;
  reg [NPORT-1:0] sweep_done;
  reg [NPORT-1:0] sweep_end;

  // pass 1 reads that stand for sweep visits
  reg ride_valid_s1;
  reg [1:0] ride_port_s1;
  reg [ADDR_W-1:0] ride_addr_s1;
  reg ride_valid_s2;
  reg [1:0] ride_port_s2;
  reg [ADDR_W-1:0] ride_addr_s2;
  reg [LR_FNUM_W-1:0] ride_frame;
  reg [LR_FTAG_W-1:0] ride_used_tag;
  reg ride_used_tag_valid;
  wire [LR_RPT_E_W-1:0] ride_result;
  wire ride_changes;
  reg [NPORT-1:0] ride;

  integer q;
  integer k;
  genvar p;

  // request line of an update kind
  function automatic [LR_RPT_NREQ-1:0] kind_line;
    input [1:0] kind;
    begin
      kind_line = {LR_RPT_NREQ{1'b0}};
      case (kind)
        LR_RPT_OP_GRANT: kind_line[LR_RPT_REQ_GRANT] = 1'b1;
        LR_RPT_OP_SWEEP: kind_line[LR_RPT_REQ_SWEEP] = 1'b1;
        default: kind_line[LR_RPT_REQ_INGEST] = 1'b1;
      endcase
    end
  endfunction

  assign park_any  = park_count_q != {(PARK_W + 1) {1'b0}};
  assign park_head = park_q[park_rd_q];
  assign park_port = park_head[OP_W-1-:2];
  assign park_kind = park_head[OP_W-3-:2];

  // ports with an update in the stages or in the park
  always @(*) begin
    new_flight = 3'd0;
    if (s1_valid && !s1_parked && (s1_kind != LR_RPT_OP_SWEEP)) new_flight = new_flight + 3'd1;
    if (s2_valid && !s2_parked && (s2_kind != LR_RPT_OP_SWEEP)) new_flight = new_flight + 3'd1;
    if (s3_valid && !s3_parked && (s3_kind != LR_RPT_OP_SWEEP)) new_flight = new_flight + 3'd1;
    for (q = 0; q < NPORT; q = q + 1) begin
      stage_has[q] = (s1_valid && (s1_port == q[1:0])) || (s2_valid && (s2_port == q[1:0])) ||
          (s3_valid && (s3_port == q[1:0]));
      park_has[q] = 1'b0;
    end
    for (k = 0; k < LR_RPT_PARK_DEPTH; k = k + 1) begin
      for (q = 0; q < NPORT; q = q + 1) begin
        if ((k[PARK_W:0] < park_count_q) && (park_q[park_rd_q+k[PARK_W-1:0]][OP_W-1-:2] == q[1:0])) begin
          park_has[q] = 1'b1;
        end
      end
    end
  end

  // A port is busy while a report or grant update of it is in the stages or
  // in the park. The flag is registered, so that rpt_fs_ready leaves the unit
  // early in the cycle. An update leaving the park or written at s3 keeps it
  // set one cycle longer than needed.
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      busy_next[q] = (s0_issue && (s0_port == q[1:0]) && (s0_kind != LR_RPT_OP_SWEEP)) ||
          (s1_valid && (s1_port == q[1:0]) && (s1_kind != LR_RPT_OP_SWEEP)) ||
          (s2_valid && (s2_port == q[1:0]) && (s2_kind != LR_RPT_OP_SWEEP)) ||
          (s3_valid && (s3_port == q[1:0]) && (s3_kind != LR_RPT_OP_SWEEP)) || park_has[q];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NPORT{1'b0}};
    end else begin
      busy_q <= busy_next;
    end
  end

  assign op_busy = busy_q;

  // pick the bit of one port
  function automatic port_bit;
    input [NPORT-1:0] vector;
    input [1:0] port;
    integer i;
    begin
      port_bit = 1'b0;
      for (i = 0; i < NPORT; i = i + 1) begin
        if (port == i[1:0]) port_bit = vector[i];
      end
    end
  endfunction

  // The park holds at most LR_RPT_PARK_DEPTH updates. While it holds any, a
  // new update is issued only when every report and grant update in flight
  // could still join it.
  always @(*) begin
    new_room = !park_any || (({1'b0, park_count_q} + {1'b0, new_flight}) < LR_RPT_PARK_DEPTH[3:0]);
  end

  // Sweep visits take the cycles in which the port has no update to issue.
  // Once a port falls LR_RPT_SWEEP_LAG visits behind one visit per
  // LR_RPT_SWEEP_GAP cycles, its visits go first, which bounds a round. An
  // update never follows a sweep visit of its entry closely, because a
  // refused visit is dropped and its result must not have been forwarded.
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      sweep_urgent[q] = sweep_lag_q[q*LAG_W+:LAG_W] >= LR_RPT_SWEEP_LAG[LAG_W-1:0];
      sweep_pick[q] = !sweep_busy_q[q] &&
          (!op_want[q] || (sweep_urgent[q] && !op_ask[q]));
      sweep_hold[q] = sweep_busy_q[q] &&
          (op_addr[q*ADDR_W+:ADDR_W] == sweep_addr_q[q*ADDR_W+:ADDR_W]);
      new_first[q] = !sweep_pick[q] || sweep_urgent[q];
      new_kind[q*2+:2] = sweep_pick[q] ? LR_RPT_OP_SWEEP : op_kind[q*2+:2];
      new_addr[q*ADDR_W+:ADDR_W] = sweep_pick[q] ? sweep_addr_q[q*ADDR_W+:ADDR_W] :
          op_addr[q*ADDR_W+:ADDR_W];
    end
  end

  // The park head goes again once no update of its port is in the stages.
  // A port reads its slice only when it has no write in this cycle and
  // nothing in the park.
  assign s3_park = s3_valid && !s3_sweep && !s3_parked && (port_bit(park_has, s3_port) || !s3_gnt);
  assign s3_unpark = s3_valid && s3_parked && s3_gnt;

  always @(*) begin
    park_issue = rmw_en && park_any && !port_bit(stage_has, park_port);
    park_line = kind_line(park_kind);
    for (q = 0; q < NPORT; q = q + 1) begin
      read_ok[q] = rmw_en && !init_wr && new_room && !park_has[q] &&
          !(s3_write && (s3_port == q[1:0]));
    end
  end

  // The request on rpt_req comes from ask_line_q alone, so that no input of
  // the cycle reaches lr_arb through it. A request that was not granted is
  // raised again on its line until it is, because the slice arbiter expects
  // every request to be held. A grant on any line of the port serves the
  // access that the port picks in that cycle, because the port raises one
  // line at a time and the line only names the access it expected.
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      line_held[q] = |ask_line_q[q*LR_RPT_NREQ+:LR_RPT_NREQ];
      op_ask[q] = ask_line_q[q*LR_RPT_NREQ+LR_RPT_REQ_INGEST] ||
          ask_line_q[q*LR_RPT_NREQ+LR_RPT_REQ_GRANT];
    end
  end

  always @(*) begin
    rmw_req = ask_line_q;
  end

  // Ask for the access that the port is expected to pick in the next cycle:
  // the write back of the update now in s2, else the park head of the port,
  // else a late sweep visit, else a report or grant update pending at the
  // head, else the sweep visit wanted now. The head is empty for a cycle
  // after an update leaves it, so the line of that update is asked for then.
  // An idle port asks on the ingest line, so that a record reaching the head
  // finds the slice granted.
  always @(*) begin
    next_line = {(NPORT * LR_RPT_NREQ) {1'b0}};
    for (q = 0; q < NPORT; q = q + 1) begin
      issued_last[q] = s1_valid && (s1_port == q[1:0]) && (s1_kind != LR_RPT_OP_SWEEP);
      write_next[q] = s2_valid && (s2_port == q[1:0]) && ((s2_kind != LR_RPT_OP_SWEEP) || s2_changes);
      if (write_next[q]) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = kind_line(s2_kind);
      end else if (park_any && (park_port == q[1:0])) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = park_line;
      end else if (rmw_en && !init_wr && sweep_urgent[q] && !sweep_busy_q[q] && !sweep_issue[q]) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = kind_line(LR_RPT_OP_SWEEP);
      end else if (rmw_en && !init_wr && op_want[q]) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = kind_line(op_kind[q*2+:2]);
      end else if (rmw_en && !init_wr && issued_last[q]) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = kind_line(s1_kind);
      end else if (rmw_en && !init_wr && sweep_pick[q] && !sweep_issue[q]) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = kind_line(LR_RPT_OP_SWEEP);
      end else if (rmw_en && !init_wr) begin
        next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ] = kind_line(LR_RPT_OP_REPORT);
      end
    end
  end

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_gnt
      always @(*) begin
        port_gnt[p] = |(rmw_gnt[p*LR_RPT_NREQ+:LR_RPT_NREQ] & rmw_req[p*LR_RPT_NREQ+:LR_RPT_NREQ]);
        slice_ok[p] = port_gnt[p];
      end
    end
  endgenerate

  // Take turns among the ports whose new read was granted. Reports and grant
  // updates go ahead of sweep visits that are not yet late.
  always @(*) begin
    for (q = 0; q < NPORT; q = q + 1) begin
      issue_sweep[q]  = read_ok[q] && sweep_pick[q];
      issue_update[q] = read_ok[q] && op_want[q] && !sweep_hold[q] && !sweep_pick[q];
    end
  end

  lr_rpt_issue #(
      .NPORT(NPORT)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .issue_slice_ok(slice_ok),
      .issue_go(op_go),
      .issue_sweep(issue_sweep),
      .issue_update(issue_update),
      .issue_first(new_first),
      .issue_park(park_issue),
      .issue_park_port(park_port),
      .issue_pick(new_pick),
      .issue_fire(new_fire)
  );

  always @(*) begin
    s0_issue = 1'b0;
    s0_port = park_port;
    s0_kind = park_kind;
    s0_addr = park_head[LR_RPT_PL_W+:ADDR_W];
    s0_payload = park_head[LR_RPT_PL_W-1:0];
    op_issue = {NPORT{1'b0}};
    sweep_issue = {NPORT{1'b0}};
    if (park_issue && port_bit(slice_ok, park_port)) begin
      s0_issue = 1'b1;
    end
    if (|new_fire) begin
      s0_issue = 1'b1;
    end
    for (q = 0; q < NPORT; q = q + 1) begin
      if (new_pick[q]) begin
        s0_port = q[1:0];
        s0_kind = new_kind[q*2+:2];
        s0_addr = new_addr[q*ADDR_W+:ADDR_W];
        s0_payload = op_payload[q*LR_RPT_PL_W+:LR_RPT_PL_W];
        sweep_issue[q] = sweep_pick[q];
      end
      op_issue[q] = new_fire[q] && !sweep_pick[q];
    end
  end

  // hold a request until granted, else ask for the next access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_line_q <= {(NPORT * LR_RPT_NREQ) {1'b0}};
    end else begin
      for (q = 0; q < NPORT; q = q + 1) begin
        ask_line_q[q*LR_RPT_NREQ+:LR_RPT_NREQ] <= (line_held[q] && !port_gnt[q]) ?
            ask_line_q[q*LR_RPT_NREQ+:LR_RPT_NREQ] : next_line[q*LR_RPT_NREQ+:LR_RPT_NREQ];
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

  // The stage fields load in every cycle, because every use of them is
  // qualified by the valid flag of their stage.
  always @(posedge clk) begin
    s1_parked  <= !(|new_pick);
    s1_port    <= s0_port;
    s1_kind    <= s0_kind;
    s1_addr    <= s0_addr;
    s1_payload <= s0_payload;

    s2_parked  <= s1_parked;
    s2_port    <= s1_port;
    s2_kind    <= s1_kind;
    s2_addr    <= s1_addr;
    s2_payload <= s1_payload;
    s2_entry   <= s1_entry;

    s3_parked  <= s2_parked;
    s3_port    <= s2_port;
    s3_kind    <= s2_kind;
    s3_addr    <= s2_addr;
    s3_payload <= s2_payload;
    s3_result  <= s2_result;
    s3_changes <= s2_changes;
  end

  // Two older updates of the port may still have to write the entry that an
  // update reads: the one a cycle ahead is being computed, and the one two
  // cycles ahead is about to write. Take the newest of their results.
  always @(*) begin
    s1_entry = table_rdata[LR_RPT_E_W-1:0];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (s1_port == q[1:0]) begin
        s1_entry = table_rdata[q*LR_RPT_E_W+:LR_RPT_E_W];
      end
    end
    if (s3_valid && (s3_port == s1_port) && (s3_addr == s1_addr)) begin
      s1_entry = s3_result;
    end
    if (s2_valid && (s2_port == s1_port) && (s2_addr == s1_addr)) begin
      s1_entry = s2_result;
    end
  end

  // take the frame state of the port when the result is computed
  always @(*) begin
    s2_frame = cur_frame[LR_FNUM_W-1:0];
    s2_used_tag = used_tag[LR_FTAG_W-1:0];
    s2_used_tag_valid = used_tag_valid[0];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (s2_port == q[1:0]) begin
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

  // A report or grant update whose port has an update in the park joins the
  // park behind it. A sweep visit in that case, or one refused, is dropped
  // and made again, because a later visit does the same. A sweep visit that
  // is not late also gives its write up to a new update of its port.
  always @(*) begin
    s3_sweep = s3_kind == LR_RPT_OP_SWEEP;
    s3_port_gnt = 1'b0;
    s3_yield = 1'b0;
    for (q = 0; q < NPORT; q = q + 1) begin
      if (s3_port == q[1:0]) begin
        s3_port_gnt = slice_ok[q];
        s3_yield = op_want[q] && !sweep_urgent[q];
      end
    end
    s3_write = s3_valid && (s3_parked || !port_bit(park_has, s3_port)) &&
        (!s3_sweep || (s3_changes && !s3_yield));
  end

  assign s3_gnt = s3_write && s3_port_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_rd_q <= {PARK_W{1'b0}};
      park_wr_q <= {PARK_W{1'b0}};
      park_count_q <= {(PARK_W + 1) {1'b0}};
    end else begin
      if (s3_park) begin
        park_wr_q <= park_wr_q + 1'b1;
      end
      if (s3_unpark) begin
        park_rd_q <= park_rd_q + 1'b1;
      end
      park_count_q <= park_count_q + {{PARK_W{1'b0}}, s3_park} - {{PARK_W{1'b0}}, s3_unpark};
    end
  end

  always @(posedge clk) begin
    if (s3_park) begin
      park_q[park_wr_q] <= {s3_port, s3_kind, s3_addr, s3_payload};
    end
  end

  // Every pass 1 read of a port's slice finds the entry as it stands, because
  // no report or grant update of the port can write it during the pass until
  // the parked ones that would leave it unchanged for the sweep. A read of the
  // entry that the sweep visits next therefore counts as its visit when the
  // sweep has nothing to change there, so that a flood of reports costs the
  // sweep no slice cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ride_valid_s1 <= 1'b0;
      ride_valid_s2 <= 1'b0;
    end else begin
      ride_valid_s1 <= p1_rd;
      ride_valid_s2 <= ride_valid_s1;
    end
  end

  // the entry of a pass 1 read comes back registered, two cycles after it
  always @(posedge clk) begin
    ride_port_s1 <= p1_port[1:0];
    ride_addr_s1 <= p1_index;
    ride_port_s2 <= ride_port_s1;
    ride_addr_s2 <= ride_addr_s1;
  end

  always @(*) begin
    ride_frame = cur_frame[LR_FNUM_W-1:0];
    ride_used_tag = used_tag[LR_FTAG_W-1:0];
    ride_used_tag_valid = used_tag_valid[0];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (ride_port_s2 == q[1:0]) begin
        ride_frame = cur_frame[q*LR_FNUM_W+:LR_FNUM_W];
        ride_used_tag = used_tag[q*LR_FTAG_W+:LR_FTAG_W];
        ride_used_tag_valid = used_tag_valid[q];
      end
    end
  end

  lr_rpt_update #(
      .SWEEP_ONLY(1)
  ) u_ride_check (
      .upd_entry(p1_entry),
      .upd_kind(LR_RPT_OP_SWEEP),
      .upd_payload({LR_RPT_PL_W{1'b0}}),
      .upd_frame(ride_frame),
      .upd_used_tag(ride_used_tag),
      .upd_used_tag_valid(ride_used_tag_valid),
      .upd_result(ride_result),
      .upd_changes(ride_changes)
  );

  // only the change flag of the check is used
  wire unused_ride_result = ^ride_result;

  // A visit is done when its write lands, it has nothing to change, or a
  // pass 1 read stood for it
  always @(*) begin
    sweep_end  = {NPORT{1'b0}};
    sweep_done = {NPORT{1'b0}};
    for (q = 0; q < NPORT; q = q + 1) begin
      ride[q] = ride_valid_s2 && (ride_port_s2 == q[1:0]) && !ride_changes &&
          (ride_addr_s2 == sweep_addr_q[q*ADDR_W+:ADDR_W]) && !sweep_busy_q[q] && !sweep_issue[q];
      if (s3_valid && s3_sweep && (s3_port == q[1:0])) begin
        sweep_end[q]  = 1'b1;
        sweep_done[q] = s3_gnt || (!s3_changes && !park_has[q]);
      end
      if (ride[q]) begin
        sweep_done[q] = 1'b1;
      end
    end
  end

  // count the visits owed, one per LR_RPT_SWEEP_GAP cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer_q <= {TIMER_W{1'b0}};
      sweep_busy_q  <= {NPORT{1'b0}};
      sweep_lag_q   <= {(NPORT * LAG_W) {1'b0}};
      sweep_addr_q  <= {(NPORT * ADDR_W) {1'b0}};
    end else if (rmw_en) begin
      sweep_timer_q <= sweep_timer_q + 1'b1;
      for (q = 0; q < NPORT; q = q + 1) begin
        if (sweep_issue[q]) begin
          sweep_busy_q[q] <= 1'b1;
        end else if (sweep_end[q]) begin
          sweep_busy_q[q] <= 1'b0;
        end
        if (sweep_done[q]) begin
          sweep_addr_q[q*ADDR_W+:ADDR_W] <=
              (sweep_addr_q[q*ADDR_W+:ADDR_W] == NALLOC[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} :
              sweep_addr_q[q*ADDR_W+:ADDR_W] + 1'b1;
        end
        if ((sweep_timer_q == {TIMER_W{1'b1}}) && !sweep_done[q] &&
            !(&sweep_lag_q[q*LAG_W+:LAG_W])) begin
          sweep_lag_q[q*LAG_W+:LAG_W] <= sweep_lag_q[q*LAG_W+:LAG_W] + 1'b1;
        end else if ((sweep_timer_q != {TIMER_W{1'b1}}) && sweep_done[q] &&
                     (sweep_lag_q[q*LAG_W+:LAG_W] != {LAG_W{1'b0}})) begin
          sweep_lag_q[q*LAG_W+:LAG_W] <= sweep_lag_q[q*LAG_W+:LAG_W] - 1'b1;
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
      wire read_here;
      wire ram_ce;
      wire ram_we;
      wire [ADDR_W-1:0] ram_addr;

      assign p1_here = p1_rd && (p1_port == PORT_ID);
      assign write_here = s3_gnt && (s3_port == PORT_ID);
      assign read_here = s0_issue && (s0_port == PORT_ID);
      assign ram_ce = init_wr || p1_here || write_here || read_here;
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
