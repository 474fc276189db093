// Burst planner obstacle layout
module lr_bpl_layout (
    clk,
    rst_n,
    lay_clear,
    lay_start,
    ing_len,
    ing_cnt,
    lay_win_valid,
    lay_win_alloc,
    lay_win_start,
    lay_win_end,
    lay_done,
    lay_nobs,
    lay_index,
    lay_obs_start,
    lay_obs_end,
    lay_obs_next_start,
    lay_obs_eighth,
    lay_obs_window,
    lay_obs_alloc
);

  `include "lr_defs.vh"
  `include "lr_bpl_defs.vh"

  localparam integer LEN_W = LR_BPL_LEN_W;
  localparam integer NOBS = 8 + LR_QW_MAX;
  localparam integer WIN_W = $clog2(LR_QW_MAX + 1);
  localparam integer WIN_N = 1 << WIN_W;
  localparam integer LAST_OBS_INDEX = NOBS - 1;
  localparam [3:0] LAST_OBS = LAST_OBS_INDEX[3:0];

  input wire clk;
  input wire rst_n;
  input wire lay_clear;
  input wire lay_start;

  // cluster sums from the ingest
  input wire [8*LEN_W-1:0] ing_len;
  input wire [8*LR_GCNT_W-1:0] ing_cnt;

  // quiet windows of the plan, valid ones first, ascending start
  input wire [LR_QW_MAX-1:0] lay_win_valid;
  input wire [LR_QW_MAX*LR_ALLOC_W-1:0] lay_win_alloc;
  input wire [LR_QW_MAX*LEN_W-1:0] lay_win_start;
  input wire [LR_QW_MAX*LEN_W-1:0] lay_win_end;

  // obstacle list in start order, read by the walk
  output wire lay_done;
  output wire [3:0] lay_nobs;
  input wire [3:0] lay_index;
  output wire [LEN_W-1:0] lay_obs_start;
  output wire [LEN_W-1:0] lay_obs_end;
  output wire [LEN_W-1:0] lay_obs_next_start;
  output wire [2:0] lay_obs_eighth;
  output wire lay_obs_window;
  output wire [LR_ALLOC_W-1:0] lay_obs_alloc;

  // layout states
  localparam [2:0] L_IDLE = 3'd0;
  localparam [2:0] L_CLUSTER = 3'd1;
  localparam [2:0] L_SPAN = 3'd2;
  localparam [2:0] L_WINDOW = 3'd3;
  localparam [2:0] L_LIST = 3'd4;
  localparam [2:0] L_TAIL = 3'd5;

  reg [2:0] st_q;
  reg [2:0] eighth_q;
  reg [LEN_W-1:0] start_q;
  reg [LEN_W-1:0] span_end_q;
  reg [LEN_W-1:0] near_q;
  reg [WIN_W-1:0] win_q;
  reg [WIN_W-1:0] insert_q;
  reg [LEN_W-1:0] prev_end_q;
  reg [LEN_W-1:0] obs_start_q[0:NOBS-1];
  reg [LEN_W-1:0] obs_end_q[0:NOBS-1];
  reg [2:0] obs_eighth_q[0:NOBS-1];
  reg obs_window_q[0:NOBS-1];
  reg [3:0] nobs_q;

  // per-eighth views
  wire [LEN_W-1:0] len_of[0:7];
  wire [LR_GCNT_W-1:0] cnt_of[0:7];
  wire [LEN_W-1:0] eighth_start[0:7];
  genvar e;
  generate
    for (e = 0; e < 8; e = e + 1) begin : g_eighth
      assign len_of[e] = ing_len[e*LEN_W+:LEN_W];
      assign cnt_of[e] = ing_cnt[e*LR_GCNT_W+:LR_GCNT_W];
      localparam integer START = e * LR_EIGHTH_WORDS;
      assign eighth_start[e] = START[LEN_W-1:0];
    end
  endgenerate

  // per-window views, padded to a power of two
  wire [LR_ALLOC_W-1:0] win_alloc[0:WIN_N-1];
  wire [LEN_W-1:0] win_start[0:WIN_N-1];
  wire [LEN_W-1:0] win_end[0:WIN_N-1];
  generate
    for (e = 0; e < WIN_N; e = e + 1) begin : g_window
      if (e < LR_QW_MAX) begin : g_entry
        assign win_alloc[e] = lay_win_alloc[e*LR_ALLOC_W+:LR_ALLOC_W];
        assign win_start[e] = lay_win_start[e*LEN_W+:LEN_W];
        assign win_end[e]   = lay_win_end[e*LEN_W+:LEN_W];
      end else begin : g_pad
        assign win_alloc[e] = {LR_ALLOC_W{1'b0}};
        assign win_start[e] = {LEN_W{1'b0}};
        assign win_end[e]   = {LEN_W{1'b0}};
      end
    end
  endgenerate

  reg [WIN_W-1:0] win_count;
  integer k;
  always @(*) begin
    win_count = {WIN_W{1'b0}};
    for (k = 0; k < LR_QW_MAX; k = k + 1) begin
      win_count = win_count + {{(WIN_W - 1) {1'b0}}, lay_win_valid[k]};
    end
  end

  // A window that overlaps the cluster span moves the cluster before it when
  // the cluster fits after the nearest earlier obstacle, else after it.
  wire more_windows = win_q != win_count;
  wire [LEN_W-1:0] len = len_of[eighth_q];
  wire overlap = more_windows && (win_start[win_q] < span_end_q) && (win_end[win_q] > start_q);
  wire fit = win_start[win_q] >= near_q + len;
  wire [LEN_W-1:0] near_next = (win_end[win_q] > near_q) ? win_end[win_q] : near_q;

  // a window that starts before the cluster goes into the list first
  wire insert = (insert_q != win_count) && (win_start[insert_q] < start_q);

  // The list is complete in the cycle that handles eighth 7 or the last
  // window, so that the walk can start in the next cycle.
  wire last_eighth = (eighth_q == 3'd7) &&
      (((st_q == L_CLUSTER) && (cnt_of[eighth_q] == {LR_GCNT_W{1'b0}})) ||
       ((st_q == L_LIST) && !insert));
  wire windows_listed = insert_q == win_count;
  assign lay_done = (last_eighth || (st_q == L_TAIL)) && windows_listed;

  // layout control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= L_IDLE;
      eighth_q <= 3'd0;
      win_q <= {WIN_W{1'b0}};
      insert_q <= {WIN_W{1'b0}};
      nobs_q <= 4'd0;
    end else if (lay_clear) begin
      st_q <= L_IDLE;
    end else begin
      case (st_q)
        L_IDLE: begin
          if (lay_start) begin
            st_q <= L_CLUSTER;
            eighth_q <= 3'd0;
            insert_q <= {WIN_W{1'b0}};
            nobs_q <= 4'd0;
          end
        end

        // place the clusters in eighth order
        L_CLUSTER: begin
          win_q <= {WIN_W{1'b0}};
          if (cnt_of[eighth_q] != {LR_GCNT_W{1'b0}}) begin
            st_q <= (win_count != {WIN_W{1'b0}}) ? L_SPAN : L_LIST;
          end else if (eighth_q == 3'd7) begin
            st_q <= windows_listed ? L_IDLE : L_TAIL;
          end else begin
            eighth_q <= eighth_q + 1'b1;
          end
        end
        L_SPAN: begin
          st_q <= L_WINDOW;
        end
        L_WINDOW: begin
          if (!more_windows || (overlap && fit)) begin
            st_q <= L_LIST;
          end else begin
            win_q <= win_q + 1'b1;
            if (overlap) begin
              st_q <= L_SPAN;
            end
          end
        end

        // list the windows and clusters in start order
        L_LIST: begin
          nobs_q <= nobs_q + 1'b1;
          if (insert) begin
            insert_q <= insert_q + 1'b1;
          end else if (eighth_q == 3'd7) begin
            st_q <= windows_listed ? L_IDLE : L_TAIL;
          end else begin
            st_q <= L_CLUSTER;
            eighth_q <= eighth_q + 1'b1;
          end
        end
        L_TAIL: begin
          if (!windows_listed) begin
            nobs_q   <= nobs_q + 1'b1;
            insert_q <= insert_q + 1'b1;
          end else begin
            st_q <= L_IDLE;
          end
        end
        default: begin
          st_q <= L_IDLE;
        end
      endcase
    end
  end

  // layout datapath
  always @(posedge clk) begin
    case (st_q)
      L_IDLE: begin
        prev_end_q <= {LEN_W{1'b0}};
      end
      L_CLUSTER: begin
        start_q <= (prev_end_q > eighth_start[eighth_q]) ? prev_end_q : eighth_start[eighth_q];
        near_q  <= prev_end_q;
      end
      L_SPAN: begin
        span_end_q <= start_q + len;
      end
      L_WINDOW: begin
        if (overlap && fit) begin
          start_q <= win_start[win_q] - len;
        end else if (more_windows) begin
          near_q <= near_next;
          if (overlap) begin
            start_q <= win_end[win_q];
          end
        end
      end
      L_LIST: begin
        if (insert) begin
          obs_start_q[nobs_q] <= win_start[insert_q];
          obs_end_q[nobs_q] <= win_end[insert_q];
          obs_eighth_q[nobs_q] <= {{(3 - WIN_W) {1'b0}}, insert_q};
          obs_window_q[nobs_q] <= 1'b1;
        end else begin
          obs_start_q[nobs_q] <= start_q;
          obs_end_q[nobs_q] <= start_q + len;
          obs_eighth_q[nobs_q] <= eighth_q;
          obs_window_q[nobs_q] <= 1'b0;
          prev_end_q <= start_q + len;
        end
      end
      L_TAIL: begin
        obs_start_q[nobs_q] <= win_start[insert_q];
        obs_end_q[nobs_q] <= win_end[insert_q];
        obs_eighth_q[nobs_q] <= {{(3 - WIN_W) {1'b0}}, insert_q};
        obs_window_q[nobs_q] <= 1'b1;
      end
      default: begin
      end
    endcase
  end

  // read port of the walk
  wire [3:0] next_index = (lay_index == LAST_OBS) ? lay_index : lay_index + 1'b1;
  wire [2:0] tag = obs_eighth_q[lay_index];

  assign lay_nobs = nobs_q;
  assign lay_obs_start = obs_start_q[lay_index];
  assign lay_obs_end = obs_end_q[lay_index];
  assign lay_obs_next_start = obs_start_q[next_index];
  assign lay_obs_eighth = tag;
  assign lay_obs_window = obs_window_q[lay_index];
  assign lay_obs_alloc = win_alloc[tag[WIN_W-1:0]];

endmodule
