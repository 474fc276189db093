// Expected bursts and verdicts of every port
module lr_mon_match #(
    parameter integer NPORT  = 4,
    parameter integer NONU   = 256,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    run_en,
    miss_init_wr,
    miss_init_addr,
    rp_valid,
    rp_ready,
    rp_data,
    burst_valid,
    burst_ready,
    burst_data,
    fs_mark,
    rp_held_size,
    match_port,
    threshold_sel,
    ev_valid,
    ev_port,
    ev_data,
    alarm_ev_valid,
    alarm_ev_port,
    alarm_ev_data
);

  `include "lr_defs.vh"

  localparam integer DEPTH = 4 * NBURST;
  localparam integer CNT_W = $clog2(DEPTH) + 1;
  localparam integer XB_W = LR_FTAG_W + LR_ONU_W + LR_WORD_W;
  localparam integer XB_START_LSB = 0;
  localparam integer XB_ONU_LSB = LR_WORD_W;
  localparam integer XB_FTAG_LSB = LR_WORD_W + LR_ONU_W;
  localparam integer REC_W = XB_W + 2;
  localparam integer REC_MISSING = XB_W;
  localparam integer REC_ROGUE = XB_W + 1;
  localparam integer MARK_W = 3;
  localparam integer AUX_W = LR_EV_W - LR_EV_AUX_LSB;
  localparam integer INDEX_W = LR_EV_AUX_LSB - LR_EV_INDEX_LSB;
  localparam integer MISS_DEPTH = NPORT * NONU;
  localparam integer MISS_ADDR_W = $clog2(MISS_DEPTH);
  localparam integer ONU_ADDR_W = $clog2(NONU);
  localparam integer MISS_SEL_W = MISS_ADDR_W - ONU_ADDR_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_CMP = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire run_en;

  // clearing sweep of the miss counts
  input wire miss_init_wr;
  input wire [MISS_ADDR_W-1:0] miss_init_addr;

  // replay, valid already gated by every other consumer
  input wire [NPORT-1:0] rp_valid;
  output wire [NPORT-1:0] rp_ready;
  input wire [NPORT*LR_RP_W-1:0] rp_data;

  // burst records and frame-start marks in ingest order
  input wire [NPORT-1:0] burst_valid;
  output wire [NPORT-1:0] burst_ready;
  input wire [NPORT*LR_ST_W-1:0] burst_data;
  input wire [NPORT-1:0] fs_mark;

  // size of the last replay record of size one or more, for the counters
  output wire [NPORT*LR_WORD_W-1:0] rp_held_size;

  // alarm threshold of the port granted now
  output wire [LR_PORT_W-1:0] match_port;
  input wire [7:0] threshold_sel;

  // events with their port
  output wire ev_valid;
  output wire [LR_PORT_W-1:0] ev_port;
  output wire [LR_EV_W-1:0] ev_data;
  output wire alarm_ev_valid;
  output wire [LR_PORT_W-1:0] alarm_ev_port;
  output wire [LR_EV_W-1:0] alarm_ev_data;

  // burst cut and push of each port
  reg [NPORT-1:0] prev_valid_q;
  reg [NPORT-1:0] prev_window_q;
  reg [LR_WORD_W-1:0] prev_size_q[0:NPORT-1];
  reg [NPORT-1:0] push_valid_q;
  reg [XB_W-1:0] push_data_q[0:NPORT-1];
  wire [NPORT-1:0] push_gnt;
  reg [LR_PORT_W-1:0] push_port;
  reg [XB_W-1:0] push_data;

  // record, marks and threshold of each port
  reg [NPORT-1:0] rec_valid_q;
  reg [REC_W-1:0] rec_data_q[0:NPORT-1];
  reg [NPORT*MARK_W-1:0] marks_pending_q;
  reg [LR_FTAG_W-1:0] mark_q[0:NPORT-1];
  reg [7:0] threshold_q[0:NPORT-1];
  wire [NPORT-1:0] port_req;
  wire [NPORT-1:0] match_gnt;
  wire [NPORT*CNT_W-1:0] fifo_count;

  // operation in the pipeline
  reg [1:0] state_q;
  reg op_rec_q;
  reg op_last_q;
  reg [LR_PORT_W-1:0] op_port_q;
  reg miss_inc_q;
  reg [LR_ONU_W-1:0] miss_onu_q;
  reg [LR_FTAG_W-1:0] miss_ftag_q;
  reg [1:0] state_next;
  reg [NPORT-1:0] sel;
  reg [LR_PORT_W-1:0] sel_port;
  reg [REC_W-1:0] sel_rec;
  reg sel_rec_valid;
  reg [LR_FTAG_W-1:0] sel_mark;
  reg [7:0] sel_threshold;
  reg [CNT_W-1:0] op_count;

  // events
  reg ev_valid_q;
  reg [LR_PORT_W-1:0] ev_port_q;
  reg [LR_EV_W-1:0] ev_data_q;
  reg alarm_ev_valid_q;
  reg [LR_PORT_W-1:0] alarm_ev_port_q;
  reg [LR_EV_W-1:0] alarm_ev_data_q;

  wire start;
  wire op_end;
  wire start_rogue;
  wire start_rec;
  wire start_mark;
  wire step;
  wire read_issue;
  wire read_done;
  wire [XB_W-1:0] head_data;
  wire [LR_WORD_W-1:0] head_start;
  wire [LR_ONU_W-1:0] head_onu;
  wire [LR_FTAG_W-1:0] head_ftag;
  wire [LR_WORD_W-1:0] rec_start;
  wire [LR_ONU_W-1:0] rec_onu;
  wire [LR_FTAG_W-1:0] rec_ftag;
  wire [LR_FTAG_W-1:0] rec_diff;
  wire [LR_FTAG_W-1:0] close_diff;
  wire head_match;
  wire head_before;
  wire head_closed;
  wire pop;
  wire miss_head;
  wire protocol_empty;
  wire protocol_head;
  wire [MISS_ADDR_W-1:0] miss_addr;
  wire [7:0] miss_rdata;
  wire [7:0] miss_next;
  wire miss_alarm;

  genvar gp;
  integer p;

  // cut the replay of each port into bursts
  generate
    for (gp = 0; gp < NPORT; gp = gp + 1) begin : g_port
      wire [LR_RP_W-1:0] rp = rp_data[gp*LR_RP_W+:LR_RP_W];
      wire [LR_ST_W-1:0] rec = burst_data[gp*LR_ST_W+:LR_ST_W];
      wire [LR_WORD_W-1:0] rp_start = rp[LR_ME_START_LSB+:LR_WORD_W];
      wire [LR_WORD_W-1:0] rp_size = rp[LR_ME_SIZE_LSB+:LR_WORD_W];
      wire [LR_ONU_W-1:0] rp_onu = rp[LR_ME_ONU_LSB+:LR_ONU_W];
      wire rp_window = rp[LR_ME_WINDOW];
      wire rp_last = rp[LR_RP_LAST];
      wire rp_xfer = rp_valid[gp] && rp_ready[gp];
      wire rp_nonzero = rp_size != {LR_WORD_W{1'b0}};
      wire [LR_WORD_W-1:0] prev_start = push_data_q[gp][XB_START_LSB+:LR_WORD_W];
      wire [LR_ONU_W-1:0] prev_onu = push_data_q[gp][XB_ONU_LSB+:LR_ONU_W];

      assign rp_held_size[gp*LR_WORD_W+:LR_WORD_W] = prev_size_q[gp];
      wire [LR_WORD_W-1:0] prev_end = prev_start + prev_size_q[gp];
      wire rp_new_burst = !prev_valid_q[gp] || rp_window || prev_window_q[gp] ||
          (rp_onu != prev_onu) || (rp_start != prev_end);
      wire [CNT_W-1:0] count = fifo_count[gp*CNT_W+:CNT_W];
      wire rec_done = (match_gnt[gp] && rec_data_q[gp][REC_ROGUE]) ||
          (op_end && op_rec_q && (op_port_q == gp));
      wire burst_xfer = burst_valid[gp] && burst_ready[gp];

      // Hold the replay while a record waits or walks the queue, so that a
      // record with a tag from the future cannot take the bursts of a later
      // replay.
      assign rp_ready[gp] = run_en && !rec_valid_q[gp] &&
          (!push_valid_q[gp] || push_gnt[gp]) &&
          ({{(CNT_W - 1) {1'b0}}, push_valid_q[gp]} + count < DEPTH[CNT_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prev_valid_q[gp] <= 1'b0;
          prev_window_q[gp] <= 1'b0;
          push_valid_q[gp] <= 1'b0;
        end else begin
          if (rp_xfer && rp_nonzero && rp_new_burst && !rp_window) begin
            push_valid_q[gp] <= 1'b1;
          end else if (push_gnt[gp]) begin
            push_valid_q[gp] <= 1'b0;
          end
          if (rp_xfer && rp_nonzero) begin
            prev_valid_q[gp]  <= !rp_last;
            prev_window_q[gp] <= rp_window;
          end else if (rp_xfer && rp_last) begin
            prev_valid_q[gp] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (rp_xfer && rp_nonzero) begin
          prev_size_q[gp] <= rp_size;
          push_data_q[gp] <= {rp[LR_RP_FTAG_LSB+:LR_FTAG_W], rp_onu, rp_start};
        end
      end

      // take one record while no mark waits
      assign burst_ready[gp] = run_en && !rec_valid_q[gp] &&
          (marks_pending_q[gp*MARK_W+:MARK_W] == {MARK_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_valid_q[gp] <= 1'b0;
          marks_pending_q[gp*MARK_W+:MARK_W] <= {MARK_W{1'b0}};
          mark_q[gp] <= {LR_FTAG_W{1'b0}};
          threshold_q[gp] <= 8'd0;
        end else begin
          if (burst_xfer) begin
            rec_valid_q[gp] <= 1'b1;
          end else if (rec_done) begin
            rec_valid_q[gp] <= 1'b0;
          end
          marks_pending_q[gp*MARK_W+:MARK_W] <= marks_pending_q[gp*MARK_W+:MARK_W] + {{(MARK_W - 1) {1'b0}}, fs_mark[gp]} -
              {{(MARK_W - 1) {1'b0}}, (match_gnt[gp] && !rec_valid_q[gp])};
          if (match_gnt[gp] && !rec_valid_q[gp]) begin
            mark_q[gp] <= mark_q[gp] + 1'b1;
            threshold_q[gp] <= threshold_sel;
          end
        end
      end

      always @(posedge clk) begin
        if (burst_xfer) begin
          rec_data_q[gp] <= {
            rec[LR_ST_VERDICT_LSB+:2] == LR_VERDICT_ROGUE,
            rec[LR_ST_VERDICT_LSB+:2] != LR_VERDICT_RECEIVED,
            rec[LR_ST_FTAG_LSB+:LR_FTAG_W],
            rec[LR_ST_ONU_LSB+:LR_ONU_W],
            rec[LR_ST_BSTART_LSB+:LR_WORD_W]
          };
        end
      end

      // A port waits for its own push, so its operation sees every burst of
      // the replay records taken before it.
      assign port_req[gp] = (rec_valid_q[gp] || (marks_pending_q[gp*MARK_W+:MARK_W] != {MARK_W{1'b0}})) &&
          !push_valid_q[gp];

      // Record bits between the verdict and the tag are zero by format.
      wire unused_port_bits = ^{rp[LR_ME_ALLOC_LSB+:LR_ALLOC_W], rp[LR_ME_PROF_LSB+:LR_PROF_W],
          rp[LR_ME_RREQ], rp[LR_ME_PLOAM], rp[LR_RP_BANK], rec[LR_ST_KIND],
          rec[LR_ST_FTAG_LSB-1:LR_ST_VERDICT_LSB+2]};
    end
  endgenerate

  // push one burst per cycle, the ports in turn
  generate
    if (NPORT > 1) begin : g_push_rr
      lr_arb_rr #(
          .NREQ(NPORT)
      ) u_push_arb (
          .clk(clk),
          .rst_n(rst_n),
          .rr_block(1'b0),
          .rr_req(push_valid_q),
          .rr_gnt(push_gnt)
      );

      // start one operation at a time, the waiting ports in turn
      lr_arb_rr #(
          .NREQ(NPORT)
      ) u_op_arb (
          .clk(clk),
          .rst_n(rst_n),
          .rr_block(!run_en || (state_q != ST_IDLE)),
          .rr_req(port_req),
          .rr_gnt(match_gnt)
      );
    end else begin : g_single
      assign push_gnt  = push_valid_q;
      assign match_gnt = port_req & {NPORT{run_en && (state_q == ST_IDLE)}};
    end
  endgenerate

  // Select the pushed burst, and the port granted now or served by the
  // operation. A record stays in its port register until its operation
  // ends, so the operation reads it, the mark count and the threshold there.
  always @(*) begin
    push_port = {LR_PORT_W{1'b0}};
    push_data = push_data_q[0];
    for (p = 0; p < NPORT; p = p + 1) begin
      sel[p] = match_gnt[p] || ((state_q != ST_IDLE) && (op_port_q == p[LR_PORT_W-1:0]));
    end
    sel_port = {LR_PORT_W{1'b0}};
    sel_rec = rec_data_q[0];
    sel_rec_valid = rec_valid_q[0];
    sel_mark = mark_q[0];
    sel_threshold = threshold_q[0];
    op_count = fifo_count[0+:CNT_W];
    for (p = 1; p < NPORT; p = p + 1) begin
      if (push_gnt[p]) begin
        push_port = p[LR_PORT_W-1:0];
        push_data = push_data_q[p];
      end
      if (sel[p]) begin
        sel_port = p[LR_PORT_W-1:0];
        sel_rec = rec_data_q[p];
        sel_rec_valid = rec_valid_q[p];
        sel_mark = mark_q[p];
        sel_threshold = threshold_q[p];
      end
      if (op_port_q == p[LR_PORT_W-1:0]) begin
        op_count = fifo_count[p*CNT_W+:CNT_W];
      end
    end
  end

  assign start = |match_gnt;
  assign match_port = sel_port;
  assign start_rogue = start && sel_rec_valid && sel_rec[REC_ROGUE];
  assign start_rec = start && sel_rec_valid && !sel_rec[REC_ROGUE];
  assign start_mark = start && !sel_rec_valid;

  // Read the next head after a start or a verdict. A push of any port takes
  // the SRAM in that cycle, so the read is tried again.
  assign step = (state_q == ST_READ) || ((state_q == ST_WRITE) && !op_last_q);
  assign read_issue = step && (op_count != {CNT_W{1'b0}});

  lr_mon_fifo #(
      .NPORT(NPORT),
      .DEPTH(DEPTH),
      .WIDTH(XB_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(|push_gnt),
      .fifo_push_port(push_port),
      .fifo_push_data(push_data),
      .fifo_read(read_issue),
      .fifo_read_port(op_port_q),
      .fifo_read_done(read_done),
      .fifo_read_data(head_data),
      .fifo_pop(pop),
      .fifo_count(fifo_count)
  );

  // compare the head with the record or the close mark
  assign head_start = head_data[XB_START_LSB+:LR_WORD_W];
  assign head_onu = head_data[XB_ONU_LSB+:LR_ONU_W];
  assign head_ftag = head_data[XB_FTAG_LSB+:LR_FTAG_W];
  assign rec_start = sel_rec[XB_START_LSB+:LR_WORD_W];
  assign rec_onu = sel_rec[XB_ONU_LSB+:LR_ONU_W];
  assign rec_ftag = sel_rec[XB_FTAG_LSB+:LR_FTAG_W];
  assign rec_diff = rec_ftag - head_ftag;
  assign close_diff = sel_mark - 1'b1 - head_ftag;
  assign head_match = (head_ftag == rec_ftag) && (head_onu == rec_onu) && (head_start == rec_start);
  assign head_before = ((rec_diff != {LR_FTAG_W{1'b0}}) && !rec_diff[LR_FTAG_W-1]) ||
      ((rec_diff == {LR_FTAG_W{1'b0}}) && (head_start < rec_start));
  assign head_closed = (close_diff != {LR_FTAG_W{1'b0}}) && !close_diff[LR_FTAG_W-1];

  // the head leaves the queue with a verdict
  assign pop = (state_q == ST_CMP) && (op_rec_q ? (head_match || head_before) : head_closed);
  assign miss_head = pop && (!op_rec_q || !head_match || sel_rec[REC_MISSING]);
  assign protocol_empty = step && op_rec_q && (op_count == {CNT_W{1'b0}});
  assign protocol_head = (state_q == ST_CMP) && op_rec_q && !head_match && !head_before;

  // step the pipeline
  always @(*) begin
    state_next = state_q;
    case (state_q)
      ST_IDLE: begin
        if (start_rec || start_mark) begin
          state_next = ST_READ;
        end
      end
      ST_CMP: begin
        state_next = pop ? ST_WRITE : ST_IDLE;
      end
      default: begin
        if ((state_q == ST_WRITE) && op_last_q) begin
          state_next = ST_IDLE;
        end else if (op_count == {CNT_W{1'b0}}) begin
          state_next = ST_IDLE;
        end else if (read_done) begin
          state_next = ST_CMP;
        end else begin
          state_next = ST_READ;
        end
      end
    endcase
  end

  assign op_end = (state_q != ST_IDLE) && (state_next == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // take the port of the operation at its start
  always @(posedge clk) begin
    if (start) begin
      op_port_q <= sel_port;
      op_rec_q  <= sel_rec_valid;
    end
    if (pop) begin
      op_last_q   <= op_rec_q && head_match;
      miss_inc_q  <= miss_head;
      miss_onu_q  <= head_onu;
      miss_ftag_q <= head_ftag;
    end
  end

  // Read the miss count with the compare and write it back in the next
  // cycle. The next read comes two cycles later at the earliest, so no
  // forward is needed.
  assign miss_addr = {
    op_port_q[MISS_SEL_W-1:0],
    (state_q == ST_CMP) ? head_onu[ONU_ADDR_W-1:0] : miss_onu_q[ONU_ADDR_W-1:0]
  };
  assign miss_next = !miss_inc_q ? 8'd0 : (miss_rdata == 8'hFF) ? 8'hFF : miss_rdata + 8'd1;
  assign miss_alarm = miss_inc_q && (sel_threshold != 8'd0) &&
      (miss_rdata == sel_threshold - 8'd1);

  lr_spram #(
      .DEPTH(MISS_DEPTH),
      .WIDTH(8)
  ) u_miss (
      .clk(clk),
      .ram_ce(miss_init_wr | pop | (state_q == ST_WRITE)),
      .ram_we(miss_init_wr | (state_q == ST_WRITE)),
      .ram_addr(miss_init_wr ? miss_init_addr : miss_addr),
      .ram_wdata(miss_init_wr ? 8'd0 : miss_next),
      .ram_rdata(miss_rdata)
  );

  // raise events, one per channel and cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      alarm_ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= start_rogue || miss_head || protocol_empty || protocol_head;
      alarm_ev_valid_q <= (state_q == ST_WRITE) && miss_alarm;
    end
  end

  always @(posedge clk) begin
    if (start_rogue) begin
      ev_port_q <= sel_port;
      ev_data_q <= {
        sel_rec[XB_START_LSB+2+:LR_WORD_W-2],
        {(INDEX_W - LR_ONU_W) {1'b0}},
        sel_rec[XB_ONU_LSB+:LR_ONU_W],
        sel_rec[XB_FTAG_LSB+:LR_FTAG_W],
        LR_EV_ROGUE
      };
    end else if (miss_head) begin
      ev_port_q <= op_port_q;
      ev_data_q <= {
        head_start[LR_WORD_W-1:2], {(INDEX_W - LR_ONU_W) {1'b0}}, head_onu, head_ftag, LR_EV_MISSING
      };
    end else begin
      ev_port_q <= op_port_q;
      ev_data_q <= {
        rec_start[LR_WORD_W-1:2], {(INDEX_W - LR_ONU_W) {1'b0}}, rec_onu, rec_ftag, LR_EV_PROTOCOL
      };
    end
    if (state_q == ST_WRITE) begin
      alarm_ev_port_q <= op_port_q;
      alarm_ev_data_q <= {
        {(AUX_W - 8) {1'b0}},
        miss_next,
        {(INDEX_W - LR_ONU_W) {1'b0}},
        miss_onu_q,
        miss_ftag_q,
        LR_EV_ALARM
      };
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_port = ev_port_q;
  assign ev_data = ev_valid_q ? ev_data_q : {LR_EV_W{1'b0}};
  assign alarm_ev_valid = alarm_ev_valid_q;
  assign alarm_ev_port = alarm_ev_port_q;
  assign alarm_ev_data = alarm_ev_valid_q ? alarm_ev_data_q : {LR_EV_W{1'b0}};

endmodule
