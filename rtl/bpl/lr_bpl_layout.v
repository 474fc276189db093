// Burst planner obstacle layout
module lr_bpl_layout (
    clk,
    rst_n,
    lay_clear,
    lay_start,
    ing_len,
    ing_cnt,
    lay_win,
    lay_done,
    lay_nobs,
    lay_index,
    lay_advance,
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
  localparam integer WIN_W = $clog2(LR_QW_MAX + 1);
  localparam integer WIN_INDEX_W = (LR_QW_MAX > 1) ? $clog2(LR_QW_MAX) : 1;
  localparam integer OBS_W = 2 * LEN_W + 4;
  localparam integer OBS_DEPTH = 32;
  localparam integer OBS_ADDR_W = $clog2(OBS_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire lay_clear;
  input wire lay_start;

  // cluster sums from the ingest
  input wire [8*LEN_W-1:0] ing_len;
  input wire [8*LR_GCNT_W-1:0] ing_cnt;

  // quiet-window entries of the plan, valid ones in ascending start order
  input wire [LR_QW_MAX*LR_QWE_W-1:0] lay_win;

  // obstacle list in start order, read by the walk
  output wire lay_done;
  output wire [3:0] lay_nobs;
  input wire [3:0] lay_index;
  input wire lay_advance;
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
  reg [3:0] nobs_q;

  // obstacle under the walk and the one after it
  reg [OBS_W-1:0] obs_cur_q;
  reg [OBS_W-1:0] obs_next_q;
  reg obs_fetch_q;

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

  reg [WIN_W-1:0] win_count;
  integer k;
  always @(*) begin
    win_count = {WIN_W{1'b0}};
    for (k = 0; k < LR_QW_MAX; k = k + 1) begin
      win_count = win_count + {{(WIN_W - 1) {1'b0}}, lay_win[k*LR_QWE_W+LR_QWE_VALID]};
    end
  end

  // One window is looked at per cycle: the one tested against the cluster
  // in L_WINDOW, else the next one to list. Find its entry among the valid
  // ones.
  wire [WIN_W-1:0] pick = (st_q == L_WINDOW) ? win_q : insert_q;
  reg  [WIN_W-1:0] pick_entry;
  reg  [WIN_W-1:0] valid_before;
  always @(*) begin
    pick_entry   = {WIN_W{1'b0}};
    valid_before = {WIN_W{1'b0}};
    for (k = 0; k < LR_QW_MAX; k = k + 1) begin
      if (lay_win[k*LR_QWE_W+LR_QWE_VALID]) begin
        if (valid_before == pick) begin
          pick_entry = k[WIN_W-1:0];
        end
        valid_before = valid_before + 1'b1;
      end
    end
  end

  wire [LR_WORD_W-1:0] pick_start = lay_win[pick_entry*LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] pick_len = lay_win[pick_entry*LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W];
  wire [LEN_W-1:0] win_start = {1'b0, pick_start};
  wire [LEN_W-1:0] win_end = win_start + {1'b0, pick_len};

  // The cluster end in L_SPAN and L_LIST and the nearest end plus the cluster
  // in L_WINDOW share one adder, and the window start one comparator.
  wire [LEN_W-1:0] len = len_of[eighth_q];
  wire [LEN_W-1:0] reach = ((st_q == L_WINDOW) ? near_q : start_q) + len;
  wire starts_before = win_start < ((st_q == L_WINDOW) ? span_end_q : start_q);

  // A window that overlaps the cluster span moves the cluster before it when
  // the cluster fits after the nearest earlier obstacle, else after it.
  wire more_windows = win_q != win_count;
  wire overlap = more_windows && starts_before && (win_end > start_q);
  wire fit = win_start >= reach;
  wire [LEN_W-1:0] near_next = (win_end > near_q) ? win_end : near_q;

  // a window that starts before the cluster goes into the list first
  wire insert = (insert_q != win_count) && starts_before;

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
        span_end_q <= reach;
      end
      L_WINDOW: begin
        if (overlap && fit) begin
          start_q <= win_start - len;
        end else if (more_windows) begin
          near_q <= near_next;
          if (overlap) begin
            start_q <= win_end;
          end
        end
      end
      L_LIST: begin
        if (!insert) begin
          prev_end_q <= reach;
        end
      end
      default: begin
      end
    endcase
  end

  // Assemble the listed obstacle, a window in L_TAIL or when one goes first
  wire obs_window_entry = (st_q == L_TAIL) || insert;
  wire obs_write = ((st_q == L_LIST) || ((st_q == L_TAIL) && !windows_listed)) && !lay_clear;
  wire [OBS_W-1:0] obs_entry = obs_window_entry ?
      {1'b1, {{(3 - WIN_W) {1'b0}}, pick_entry}, win_end, win_start} :
      {1'b0, eighth_q, reach, start_q};

  // The walk reads the list in order, so it sees two registered entries and
  // the list itself sits in a register-file macro. The first two entries are
  // copied on their way in, and every step of the walk fetches the entry two
  // ahead, which arrives before the walk can step again.
  wire [OBS_ADDR_W-1:0] fetch_index = {{(OBS_ADDR_W - 4) {1'b0}}, lay_index + 4'd2};
  wire [OBS_W-1:0] obs_rdata;
  wire obs_fetch = lay_advance && !lay_clear;

  lr_tpram #(
      .DEPTH(OBS_DEPTH),
      .WIDTH(OBS_W)
  ) u_obstacles (
      .clk(clk),
      .ram_re(obs_fetch),
      .ram_raddr(fetch_index),
      .ram_rdata(obs_rdata),
      .ram_we(obs_write),
      .ram_waddr({{(OBS_ADDR_W - 4) {1'b0}}, nobs_q}),
      .ram_wdata(obs_entry)
  );

  // keep the two entries ahead of the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_fetch_q <= 1'b0;
    end else begin
      obs_fetch_q <= obs_fetch;
    end
  end

  always @(posedge clk) begin
    if (obs_write && (nobs_q == 4'd0)) begin
      obs_cur_q <= obs_entry;
    end else if (obs_fetch) begin
      obs_cur_q <= obs_next_q;
    end
    if (obs_write && (nobs_q == 4'd1)) begin
      obs_next_q <= obs_entry;
    end else if (obs_fetch_q) begin
      obs_next_q <= obs_rdata;
    end
  end

  // entry fields
  wire [2:0] tag = obs_cur_q[2*LEN_W+:3];

  assign lay_nobs = nobs_q;
  assign lay_obs_start = obs_cur_q[0+:LEN_W];
  assign lay_obs_end = obs_cur_q[LEN_W+:LEN_W];
  assign lay_obs_next_start = obs_next_q[0+:LEN_W];
  assign lay_obs_eighth = tag;
  assign lay_obs_window = obs_cur_q[2*LEN_W+3];
  assign lay_obs_alloc = lay_win[tag[WIN_INDEX_W-1:0]*LR_QWE_W+LR_QWE_ALLOC_LSB+:LR_ALLOC_W];

endmodule
