// Expected bursts and verdicts of one port
module lr_mon_match #(
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    run_en,
    rp_valid,
    rp_ready,
    rp_data,
    burst_valid,
    burst_ready,
    burst_data,
    fs_mark,
    alarm_threshold,
    miss_req,
    miss_inc,
    miss_onu,
    miss_threshold,
    miss_done,
    miss_alarm,
    miss_count,
    ev_valid,
    ev_data,
    alarm_ev_valid,
    alarm_ev_data
);

  `include "lr_defs.vh"

  localparam integer DEPTH = 4 * NBURST;
  localparam integer CNT_W = $clog2(DEPTH) + 1;
  localparam integer XB_W = LR_FTAG_W + LR_ONU_W + LR_WORD_W;
  localparam integer XB_START_LSB = 0;
  localparam integer XB_ONU_LSB = LR_WORD_W;
  localparam integer XB_FTAG_LSB = LR_WORD_W + LR_ONU_W;
  localparam integer MARK_W = 3;
  localparam integer AUX_W = LR_EV_W - LR_EV_AUX_LSB;
  localparam integer INDEX_W = LR_EV_AUX_LSB - LR_EV_INDEX_LSB;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_REC = 2'd1;
  localparam [1:0] ST_CLOSE = 2'd2;
  localparam [1:0] ST_MISS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire run_en;

  // replay, valid already gated by every other consumer
  input wire rp_valid;
  output wire rp_ready;
  input wire [LR_RP_W-1:0] rp_data;

  // burst records and frame-start marks in ingest order
  input wire burst_valid;
  output wire burst_ready;
  input wire [LR_ST_W-1:0] burst_data;
  input wire fs_mark;
  input wire [7:0] alarm_threshold;

  // miss count update in the shared table
  output wire miss_req;
  output wire miss_inc;
  output wire [LR_ONU_W-1:0] miss_onu;
  output wire [7:0] miss_threshold;
  input wire miss_done;
  input wire miss_alarm;
  input wire [7:0] miss_count;

  // events
  output wire ev_valid;
  output wire [LR_EV_W-1:0] ev_data;
  output wire alarm_ev_valid;
  output wire [LR_EV_W-1:0] alarm_ev_data;

  // burst cut of the replay
  reg prev_valid_q;
  reg prev_window_q;
  reg [LR_ONU_W-1:0] prev_onu_q;
  reg [LR_WORD_W-1:0] prev_end_q;
  reg push_s1;
  reg [XB_W-1:0] push_data_s1;

  // matcher
  reg [1:0] state_q;
  reg [1:0] return_q;
  reg [MARK_W-1:0] marks_pending_q;
  reg [LR_FTAG_W-1:0] mark_q;
  reg [7:0] threshold_q;
  reg [LR_FTAG_W-1:0] rec_ftag_q;
  reg [LR_ONU_W-1:0] rec_onu_q;
  reg [LR_WORD_W-1:0] rec_start_q;
  reg rec_missing_q;
  reg miss_inc_q;
  reg [LR_ONU_W-1:0] miss_onu_q;
  reg [LR_FTAG_W-1:0] miss_ftag_q;

  reg ev_valid_q;
  reg [LR_EV_W-1:0] ev_data_q;
  reg alarm_ev_valid_q;
  reg [LR_EV_W-1:0] alarm_ev_data_q;

  wire rp_xfer;
  wire [LR_WORD_W-1:0] rp_start;
  wire [LR_WORD_W-1:0] rp_size;
  wire [LR_ONU_W-1:0] rp_onu;
  wire rp_window;
  wire rp_last;
  wire rp_nonzero;
  wire rp_new_burst;

  wire fifo_pop;
  wire fifo_head_valid;
  wire [XB_W-1:0] fifo_head_data;
  wire [CNT_W-1:0] fifo_ram_count;
  wire fifo_empty;

  wire [LR_WORD_W-1:0] head_start;
  wire [LR_ONU_W-1:0] head_onu;
  wire [LR_FTAG_W-1:0] head_ftag;
  wire [LR_FTAG_W-1:0] rec_diff;
  wire [LR_FTAG_W-1:0] close_diff;
  wire head_match;
  wire head_before;
  wire head_closed;

  wire burst_xfer;
  wire [LR_ONU_W-1:0] burst_onu;
  wire [LR_WORD_W-1:0] burst_start;
  wire [1:0] burst_verdict;
  wire [LR_FTAG_W-1:0] burst_ftag;

  wire miss_head;
  wire rec_done_head;
  wire rec_protocol;

  // Record bits between the verdict and the tag are zero by format.
  wire unused_burst_bits = ^{
    burst_data[LR_ST_KIND],
    burst_data[LR_ST_FTAG_LSB-1:LR_ST_VERDICT_LSB+2],
    rp_data[LR_ME_ALLOC_LSB+:LR_ALLOC_W],
    rp_data[LR_ME_PROF_LSB+:LR_PROF_W],
    rp_data[LR_ME_RREQ],
    rp_data[LR_ME_PLOAM]
  };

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

  // Hold the replay while a record walks the queue, so that a record with a
  // tag from the future cannot take the bursts of a later replay.
  assign rp_ready = run_en && (state_q != ST_REC) &&
      !((state_q == ST_MISS) && (return_q == ST_REC)) &&
      ({{(CNT_W - 1) {1'b0}}, push_s1} + fifo_ram_count < DEPTH[CNT_W-1:0]);

  // cut the replay into bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_window_q <= 1'b0;
      push_s1 <= 1'b0;
    end else begin
      push_s1 <= rp_xfer && rp_nonzero && rp_new_burst && !rp_window;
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
      push_data_s1 <= {rp_data[LR_RP_FTAG_LSB+:LR_FTAG_W], rp_onu, rp_start};
    end
  end

  lr_mon_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(XB_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(push_s1),
      .fifo_push_data(push_data_s1),
      .fifo_pop(fifo_pop),
      .fifo_head_valid(fifo_head_valid),
      .fifo_head_data(fifo_head_data),
      .fifo_ram_count(fifo_ram_count),
      .fifo_empty(fifo_empty)
  );

  // compare the head with the record and the close mark
  assign head_start = fifo_head_data[XB_START_LSB+:LR_WORD_W];
  assign head_onu = fifo_head_data[XB_ONU_LSB+:LR_ONU_W];
  assign head_ftag = fifo_head_data[XB_FTAG_LSB+:LR_FTAG_W];
  assign rec_diff = rec_ftag_q - head_ftag;
  assign close_diff = mark_q - 1'b1 - head_ftag;
  assign head_match = (head_ftag == rec_ftag_q) && (head_onu == rec_onu_q) &&
      (head_start == rec_start_q);
  assign head_before = ((rec_diff != {LR_FTAG_W{1'b0}}) && !rec_diff[LR_FTAG_W-1]) ||
      ((rec_diff == {LR_FTAG_W{1'b0}}) && (head_start < rec_start_q));
  assign head_closed = (close_diff != {LR_FTAG_W{1'b0}}) && !close_diff[LR_FTAG_W-1];

  // burst record fields
  assign burst_ready = run_en && (state_q == ST_IDLE) && (marks_pending_q == {MARK_W{1'b0}});
  assign burst_xfer = burst_valid && burst_ready;
  assign burst_onu = burst_data[LR_ST_ONU_LSB+:LR_ONU_W];
  assign burst_start = burst_data[LR_ST_BSTART_LSB+:LR_WORD_W];
  assign burst_verdict = burst_data[LR_ST_VERDICT_LSB+:2];
  assign burst_ftag = burst_data[LR_ST_FTAG_LSB+:LR_FTAG_W];

  // head leaves the queue with a verdict
  assign rec_done_head = (state_q == ST_REC) && fifo_head_valid && (head_match || head_before);
  assign miss_head = ((state_q == ST_REC) && fifo_head_valid && !head_match && head_before) ||
      ((state_q == ST_REC) && fifo_head_valid && head_match && rec_missing_q) ||
      ((state_q == ST_CLOSE) && fifo_head_valid && head_closed);
  assign rec_protocol = (state_q == ST_REC) &&
      ((fifo_head_valid && !head_match && !head_before) || (!fifo_head_valid && fifo_empty));
  assign fifo_pop = rec_done_head || ((state_q == ST_CLOSE) && fifo_head_valid && head_closed);

  // step the matcher
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      return_q <= ST_IDLE;
      marks_pending_q <= {MARK_W{1'b0}};
      mark_q <= {LR_FTAG_W{1'b0}};
      threshold_q <= 8'd0;
    end else begin
      marks_pending_q <= marks_pending_q + {{(MARK_W - 1) {1'b0}}, fs_mark} -
          {{(MARK_W - 1) {1'b0}}, (run_en && (state_q == ST_IDLE) &&
          (marks_pending_q != {MARK_W{1'b0}}))};
      case (state_q)
        ST_IDLE: begin
          if (run_en && (marks_pending_q != {MARK_W{1'b0}})) begin
            mark_q <= mark_q + 1'b1;
            threshold_q <= alarm_threshold;
            state_q <= ST_CLOSE;
          end else if (burst_xfer && (burst_verdict != LR_VERDICT_ROGUE)) begin
            state_q <= ST_REC;
          end
        end
        ST_REC: begin
          if (fifo_pop) begin
            state_q  <= ST_MISS;
            return_q <= head_match ? ST_IDLE : ST_REC;
          end else if (rec_protocol) begin
            state_q <= ST_IDLE;
          end
        end
        ST_CLOSE: begin
          if (fifo_pop) begin
            state_q  <= ST_MISS;
            return_q <= ST_CLOSE;
          end else if (fifo_head_valid || fifo_empty) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (miss_done) begin
            state_q <= return_q;
          end
        end
      endcase
    end
  end

  // latch the record and the miss update
  always @(posedge clk) begin
    if (burst_xfer) begin
      rec_ftag_q <= burst_ftag;
      rec_onu_q <= burst_onu;
      rec_start_q <= burst_start;
      rec_missing_q <= burst_verdict != LR_VERDICT_RECEIVED;
    end
    if (fifo_pop) begin
      miss_inc_q  <= miss_head;
      miss_onu_q  <= head_onu;
      miss_ftag_q <= head_ftag;
    end
  end

  assign miss_req = state_q == ST_MISS;
  assign miss_inc = miss_inc_q;
  assign miss_onu = miss_onu_q;
  assign miss_threshold = threshold_q;

  // raise events, one per channel and cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      alarm_ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= miss_head || rec_protocol ||
          (burst_xfer && (burst_verdict == LR_VERDICT_ROGUE));
      alarm_ev_valid_q <= (state_q == ST_MISS) && miss_done && miss_alarm;
    end
  end

  always @(posedge clk) begin
    if (miss_head) begin
      ev_data_q <= {
        head_start[LR_WORD_W-1:2], {(INDEX_W - LR_ONU_W) {1'b0}}, head_onu, head_ftag, LR_EV_MISSING
      };
    end else if (rec_protocol) begin
      ev_data_q <= {
        rec_start_q[LR_WORD_W-1:2],
        {(INDEX_W - LR_ONU_W) {1'b0}},
        rec_onu_q,
        rec_ftag_q,
        LR_EV_PROTOCOL
      };
    end else begin
      ev_data_q <= {
        burst_start[LR_WORD_W-1:2],
        {(INDEX_W - LR_ONU_W) {1'b0}},
        burst_onu,
        burst_ftag,
        LR_EV_ROGUE
      };
    end
    if (miss_done) begin
      alarm_ev_data_q <= {
        {(AUX_W - 8) {1'b0}},
        miss_count,
        {(INDEX_W - LR_ONU_W) {1'b0}},
        miss_onu_q,
        miss_ftag_q,
        LR_EV_ALARM
      };
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data = ev_valid_q ? ev_data_q : {LR_EV_W{1'b0}};
  assign alarm_ev_valid = alarm_ev_valid_q;
  assign alarm_ev_data = alarm_ev_valid_q ? alarm_ev_data_q : {LR_EV_W{1'b0}};

endmodule
