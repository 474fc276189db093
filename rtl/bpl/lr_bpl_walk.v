// Burst planner list walk
module lr_bpl_walk #(
    parameter integer NONU   = 256,
    parameter integer LINK_W = 10
) (
    clk,
    rst_n,
    walk_clear,
    walk_start,
    walk_oh_table,
    ing_cnt,
    ing_anc_tail,
    ing_order_cnt,
    walk_tail_rd,
    walk_onu,
    ing_onu_tail,
    lay_done,
    lay_nobs,
    walk_obs_index,
    walk_obs_next,
    lay_obs_start,
    lay_obs_end,
    lay_obs_next_start,
    lay_obs_eighth,
    lay_obs_window,
    lay_obs_alloc,
    walk_ram_rd,
    walk_ram_addr,
    ram_rdata,
    walk_wr_en,
    walk_wr_addr,
    walk_wr_data,
    walk_wr_first,
    walk_wr_oh,
    walk_done,
    walk_len
);

  `include "lr_defs.vh"
  `include "lr_bpl_defs.vh"

  localparam integer ORDER_W = $clog2(NONU + 1);
  localparam integer ONU_IDX_W = (NONU > 1) ? $clog2(NONU) : 1;
  localparam integer GL_NEXT_LSB = LR_BPL_REC_W;
  localparam integer GL_HEAD_LSB = GL_NEXT_LSB + LINK_W;
  localparam integer GL_PREV_LSB = GL_HEAD_LSB + LINK_W;
  localparam integer GL_ORDER_LSB = GL_PREV_LSB + LR_BPL_NLIST * (LINK_W + 1);
  localparam integer GL_W = GL_ORDER_LSB + ONU_IDX_W;
  localparam integer OH_W = LR_BPL_OH_W;
  localparam integer LEN_W = LR_BPL_LEN_W;

  input wire clk;
  input wire rst_n;
  input wire walk_clear;
  input wire walk_start;
  input wire [LR_NPROF*OH_W-1:0] walk_oh_table;

  // lists built by the ingest
  input wire [8*LR_GCNT_W-1:0] ing_cnt;
  input wire [LR_BPL_NLIST*LINK_W-1:0] ing_anc_tail;
  input wire [ORDER_W-1:0] ing_order_cnt;
  output wire walk_tail_rd;
  output wire [LR_ONU_W-1:0] walk_onu;
  input wire [LINK_W-1:0] ing_onu_tail;

  // obstacle list in start order
  input wire lay_done;
  input wire [3:0] lay_nobs;
  output wire [3:0] walk_obs_index;
  output wire walk_obs_next;
  input wire [LEN_W-1:0] lay_obs_start;
  input wire [LEN_W-1:0] lay_obs_end;
  input wire [LEN_W-1:0] lay_obs_next_start;
  input wire [2:0] lay_obs_eighth;
  input wire lay_obs_window;
  input wire [LR_ALLOC_W-1:0] lay_obs_alloc;

  // grant-list reads
  output reg walk_ram_rd;
  output reg [LINK_W-1:0] walk_ram_addr;
  input wire [GL_W-1:0] ram_rdata;

  // descriptor writes
  output reg walk_wr_en;
  output reg [LR_GIDX_W-1:0] walk_wr_addr;
  output reg [LR_ME_W-1:0] walk_wr_data;
  output reg walk_wr_first;
  output reg [OH_W-1:0] walk_wr_oh;
  output reg walk_done;
  output reg [LR_GCNT_W-1:0] walk_len;

  // walk states
  localparam [3:0] W_IDLE = 4'd0;
  localparam [3:0] W_LAYOUT = 4'd1;
  localparam [3:0] W_BEGIN = 4'd3;
  localparam [3:0] W_REC = 4'd4;
  localparam [3:0] W_OPEN = 4'd5;
  localparam [3:0] W_PLACE = 4'd6;
  localparam [3:0] W_XSTART = 4'd7;
  localparam [3:0] W_XREC = 4'd8;
  localparam [3:0] W_XPLACE = 4'd9;
  localparam [3:0] W_XDONE = 4'd10;
  localparam [3:0] W_TAIL = 4'd11;
  localparam [3:0] W_FIN = 4'd12;

  reg [3:0] st_q;
  reg ret_tail_q;

  // obstacle passed next
  reg [3:0] obs_index_q;

  // regular packing
  reg [LEN_W-1:0] cur_q;
  reg [LEN_W-1:0] avail_q;
  reg [ORDER_W-1:0] order_index_q;
  reg [OH_W-1:0] oh_q;
  reg [LINK_W-1:0] tail_q;
  reg tail_fresh_q;
  reg [LINK_W-1:0] next_head_q;
  reg rec_first_q;
  reg piece_first_q;
  reg [LR_ALLOC_W-1:0] rec_alloc_q;
  reg [LR_ONU_W-1:0] rec_onu_q;
  reg [LR_PROF_W-1:0] rec_prof_q;
  reg [LINK_W-1:0] rec_next_q;
  reg [LR_WORD_W-1:0] rem_q;
  reg rreq_q;
  reg ploam_q;
  reg rec_anchored_q;
  reg [2:0] rec_last_eighth_q;
  reg [LINK_W-1:0] read_addr_q;
  reg [LINK_W-1:0] rec_addr_q;
  reg [7:0] walked_q;
  reg [LR_GCNT_W-1:0] count_q;

  // cluster walk
  reg [2:0] x_eighth_q;
  reg [1:0] x_list_q;
  reg [LEN_W-1:0] x_end_q;
  reg [LR_GCNT_W-1:0] x_addr_q;
  reg [LR_GCNT_W-1:0] x_total_q;
  reg [LR_WORD_W-1:0] share_q;
  reg [OH_W-1:0] x_oh_q;
  reg [LR_ALLOC_W-1:0] x_alloc_q;
  reg [LR_ONU_W-1:0] x_onu_q;
  reg [LR_PROF_W-1:0] x_prof_q;
  reg [1:0] x_flags_q;
  reg x_prev_valid_q;
  reg [LINK_W-1:0] x_prev_q;
  reg [LINK_W-1:0] x_read_addr_q;
  reg x_window_q;

  // anchored grant counts per eighth
  wire [LR_GCNT_W-1:0] cnt_of[0:7];
  genvar e;
  generate
    for (e = 0; e < 8; e = e + 1) begin : g_eighth
      assign cnt_of[e] = ing_cnt[e*LR_GCNT_W+:LR_GCNT_W];
    end
  endgenerate

  function [OH_W-1:0] overhead;
    input [LR_PROF_W-1:0] prof;
    begin
      overhead = walk_oh_table[prof*OH_W+:OH_W];
    end
  endfunction

  // list of eighth e: 0 when odd, 1 for eighths 2 and 6, 2 for 0 and 4
  function [1:0] list_of;
    input [1:0] eighth;
    begin
      list_of = eighth[0] ? 2'd0 : (eighth[1] ? 2'd1 : 2'd2);
    end
  endfunction

  // eighth of the last anchored grant with words
  function [2:0] last_eighth;
    input [LR_WORD_W-1:0] anchor;
    input [LR_SPREAD_W-1:0] spread;
    reg [2:0] index;
    begin
      if ((anchor >> spread) != {LR_WORD_W{1'b0}}) begin
        index = ~(3'b111 << spread);
      end else begin
        index = anchor[2:0] - 1'b1;
      end
      last_eighth = index << (2'd3 - spread);
    end
  endfunction

  // grant-list entry fields
  wire [LR_ALLOC_W-1:0] rd_alloc = ram_rdata[LR_GR_ALLOC_LSB+:LR_ALLOC_W];
  wire [LR_ONU_W-1:0] rd_onu = ram_rdata[LR_GR_ONU_LSB+:LR_ONU_W];
  wire [LR_PROF_W-1:0] rd_prof = ram_rdata[LR_GR_PROF_LSB+:LR_PROF_W];
  wire [LR_WORD_W-1:0] rd_size = ram_rdata[LR_GR_SIZE_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] rd_anchor = ram_rdata[LR_GR_ANCHOR_LSB+:LR_WORD_W];
  wire [LR_SPREAD_W-1:0] rd_spread = ram_rdata[LR_GR_SPREAD_LSB+:LR_SPREAD_W];
  wire rd_rreq = ram_rdata[LR_GR_RREQ];
  wire rd_ploam = ram_rdata[LR_GR_PLOAM];
  wire rd_anchored = (rd_spread != LR_SPREAD_NONE) && (rd_anchor != {LR_WORD_W{1'b0}});
  wire [2:0] rd_last_eighth = last_eighth(rd_anchor, rd_spread);
  wire [ONU_IDX_W-1:0] rd_order = ram_rdata[GL_ORDER_LSB+:ONU_IDX_W];
  wire [LINK_W-1:0] rd_next = ram_rdata[GL_NEXT_LSB+:LINK_W];
  wire [LINK_W-1:0] rd_head = ram_rdata[GL_HEAD_LSB+:LINK_W];
  wire [LINK_W:0] rd_prev = ram_rdata[GL_PREV_LSB+x_list_q*(LINK_W+1)+:LINK_W+1];

  // anchored share of the eighth being walked
  wire [LR_WORD_W-1:0] rd_base = rd_anchor >> rd_spread;
  wire [2:0] rd_rem = rd_anchor[2:0] & ~(3'b111 << rd_spread);
  wire [2:0] rd_index = (rd_spread == LR_SPREAD_8) ? x_eighth_q :
      (rd_spread == LR_SPREAD_4) ? {1'b0, x_eighth_q[2:1]} : {2'b00, x_eighth_q[2]};
  wire [LR_WORD_W-1:0] rd_share = rd_base + {{(LR_WORD_W - 1) {1'b0}}, rd_index < rd_rem};

  // placement decisions
  wire have_obs = obs_index_q < lay_nobs;
  wire obs_window = lay_obs_window;
  // A burst opens with the overhead of its first record's profile.
  wire [OH_W-1:0] open_oh = (st_q == W_REC) ? overhead(rd_prof) : oh_q;
  wire [LEN_W-1:0] rem_long = {{(LEN_W - LR_WORD_W) {1'b0}}, rem_q};
  wire [LEN_W-1:0] oh_long = {{(LEN_W - OH_W) {1'b0}}, open_oh};

  // A placed grant and an opened burst share one adder for the position and
  // one subtractor for the room, whose borrow also gives the fit tests.
  wire [LEN_W-1:0] step = (st_q == W_PLACE) ? rem_long : oh_long;
  wire [LEN_W-1:0] cur_next = cur_q + step;
  wire [LEN_W:0] room_diff = {1'b0, avail_q} - {1'b0, step};
  wire [LEN_W-1:0] avail_next = room_diff[LEN_W-1:0];
  wire room_short = room_diff[LEN_W];
  wire move_past = have_obs && (room_short || (avail_next == {LEN_W{1'b0}}));
  wire place_whole = !have_obs || !room_short;
  wire [LINK_W-1:0] burst_tail = tail_fresh_q ? ing_onu_tail : tail_q;
  wire burst_end = rec_next_q == burst_tail;
  wire more_bursts = order_index_q != ing_order_cnt;
  wire [LEN_W-1:0] share_long = {{(LEN_W - LR_WORD_W) {1'b0}}, share_q};
  wire [LEN_W-1:0] x_oh_long = {{(LEN_W - OH_W) {1'b0}}, x_oh_q};
  wire [LEN_W-1:0] x_start = x_end_q - share_long;
  wire [2:0] x_eighth_next = lay_obs_eighth;
  wire [1:0] x_list_next = list_of(x_eighth_next[1:0]);
  wire [LR_GCNT_W-1:0] x_total = count_q + cnt_of[x_eighth_next];

  // A cluster is written downwards from the address after its last grant.
  wire [LR_GCNT_W-1:0] x_addr_down = x_addr_q - 1'b1;

  // The size of a window and the room after an obstacle share a subtractor.
  wire [LEN_W-1:0] gap_end = (st_q == W_XDONE) ? lay_obs_next_start : lay_obs_end;
  wire [LEN_W-1:0] gap_start = (st_q == W_XDONE) ? lay_obs_end : lay_obs_start;
  wire [LEN_W-1:0] obs_gap = gap_end - gap_start;

  // The report request goes on the record's last descriptor. Along one ONU's
  // list the entry addresses rise, so a record of the current burst with a
  // lower address than the current record has been placed.
  wire [ORDER_W-1:0] burst_index = order_index_q - 1'b1;
  wire rd_regular_placed = ret_tail_q || ({1'b0, rd_order} < burst_index) ||
      (({1'b0, rd_order} == burst_index) && (x_read_addr_q < rec_addr_q));
  wire x_rreq = rd_rreq && rd_anchored && (x_eighth_q == rd_last_eighth) &&
      ((rd_size == {LR_WORD_W{1'b0}}) || rd_regular_placed);
  wire place_rreq = rreq_q && place_whole && (!rec_anchored_q || walked_q[rec_last_eighth_q]);

  // look up the tail of a burst when its first record is read
  assign walk_tail_rd = (st_q == W_REC) && rec_first_q;
  assign walk_onu = rd_onu;
  assign walk_obs_index = obs_index_q;
  assign walk_obs_next = st_q == W_XDONE;

  // list reads
  always @(*) begin
    walk_ram_rd   = 1'b0;
    walk_ram_addr = next_head_q;
    case (st_q)
      W_BEGIN: begin
        walk_ram_rd   = more_bursts;
        walk_ram_addr = {LINK_W{1'b0}};
      end
      W_PLACE: begin
        if (place_whole && !burst_end) begin
          walk_ram_rd   = 1'b1;
          walk_ram_addr = rec_next_q;
        end else if (place_whole) begin
          walk_ram_rd = more_bursts;
        end
      end
      W_XSTART: begin
        walk_ram_rd   = !obs_window;
        walk_ram_addr = ing_anc_tail[x_list_next*LINK_W+:LINK_W];
      end
      W_XPLACE: begin
        walk_ram_rd   = x_prev_valid_q;
        walk_ram_addr = x_prev_q;
      end
      default: begin
      end
    endcase
  end

  // walk control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= W_IDLE;
      ret_tail_q <= 1'b0;
      obs_index_q <= 4'd0;
      order_index_q <= {ORDER_W{1'b0}};
      count_q <= {LR_GCNT_W{1'b0}};
      rec_first_q <= 1'b0;
      piece_first_q <= 1'b0;
      x_prev_valid_q <= 1'b0;
      walked_q <= 8'd0;
      tail_fresh_q <= 1'b0;
      walk_wr_en <= 1'b0;
      walk_done <= 1'b0;
    end else if (walk_clear) begin
      st_q <= W_IDLE;
      tail_fresh_q <= 1'b0;
      walk_wr_en <= 1'b0;
      walk_done <= 1'b0;
    end else begin
      walk_wr_en <= 1'b0;
      walk_done <= 1'b0;
      tail_fresh_q <= walk_tail_rd;
      case (st_q)
        W_IDLE: begin
          if (walk_start) begin
            st_q <= W_LAYOUT;
            obs_index_q <= 4'd0;
            order_index_q <= {ORDER_W{1'b0}};
            count_q <= {LR_GCNT_W{1'b0}};
            walked_q <= 8'd0;
          end
        end

        // wait for the obstacle list
        W_LAYOUT: begin
          if (lay_done) begin
            st_q <= W_BEGIN;
          end
        end

        // open the first burst
        W_BEGIN: begin
          if (more_bursts) begin
            st_q <= W_REC;
            rec_first_q <= 1'b1;
            order_index_q <= order_index_q + 1'b1;
          end else begin
            st_q <= W_TAIL;
          end
        end

        // take a record, opening its burst when it is the first
        W_REC: begin
          rec_first_q <= 1'b0;
          if (rec_first_q && move_past) begin
            st_q <= W_XSTART;
            ret_tail_q <= 1'b0;
          end else begin
            st_q <= W_PLACE;
            if (rec_first_q) begin
              piece_first_q <= 1'b1;
            end
          end
        end
        W_OPEN: begin
          if (move_past) begin
            st_q <= W_XSTART;
            ret_tail_q <= 1'b0;
          end else begin
            st_q <= W_PLACE;
            piece_first_q <= 1'b1;
          end
        end

        // place a grant or the part that fits before the obstacle
        W_PLACE: begin
          if (place_whole) begin
            walk_wr_en <= 1'b1;
            count_q <= count_q + 1'b1;
            piece_first_q <= 1'b0;
            if (!burst_end) begin
              st_q <= W_REC;
            end else if (more_bursts) begin
              st_q <= W_REC;
              rec_first_q <= 1'b1;
              order_index_q <= order_index_q + 1'b1;
            end else begin
              st_q <= W_TAIL;
            end
          end else begin
            st_q <= W_XSTART;
            ret_tail_q <= 1'b0;
            if (avail_q != {LEN_W{1'b0}}) begin
              walk_wr_en <= 1'b1;
              count_q <= count_q + 1'b1;
              piece_first_q <= 1'b0;
            end
          end
        end

        // walk the cluster list from its tail
        W_XSTART: begin
          if (obs_window) begin
            walk_wr_en <= 1'b1;
            st_q <= W_XDONE;
          end else begin
            st_q <= W_XREC;
          end
        end
        W_XREC: begin
          st_q <= W_XPLACE;
          x_prev_valid_q <= rd_prev[LINK_W];
        end
        W_XPLACE: begin
          if (share_q != {LR_WORD_W{1'b0}}) begin
            walk_wr_en <= 1'b1;
          end
          st_q <= x_prev_valid_q ? W_XREC : W_XDONE;
        end
        W_XDONE: begin
          if (x_window_q) begin
            count_q <= count_q + 1'b1;
          end else begin
            count_q <= x_total_q;
            walked_q[x_eighth_q] <= 1'b1;
          end
          obs_index_q <= obs_index_q + 1'b1;
          st_q <= ret_tail_q ? W_TAIL : W_OPEN;
        end

        // write the clusters after the last burst
        W_TAIL: begin
          if (have_obs) begin
            st_q <= W_XSTART;
            ret_tail_q <= 1'b1;
          end else begin
            st_q <= W_FIN;
          end
        end
        W_FIN: begin
          st_q <= W_IDLE;
          walk_done <= 1'b1;
        end
        default: begin
          st_q <= W_IDLE;
        end
      endcase
    end
  end

  // walk datapath
  always @(posedge clk) begin
    if (tail_fresh_q) begin
      tail_q <= ing_onu_tail;
    end
    if (walk_ram_rd && ((st_q == W_BEGIN) || (st_q == W_PLACE))) begin
      read_addr_q <= walk_ram_addr;
    end
    if (walk_ram_rd && ((st_q == W_XSTART) || (st_q == W_XPLACE))) begin
      x_read_addr_q <= walk_ram_addr;
    end

    case (st_q)
      W_BEGIN: begin
        cur_q   <= {LEN_W{1'b0}};
        avail_q <= lay_obs_start;
      end
      W_REC: begin
        rec_alloc_q <= rd_alloc;
        rec_onu_q <= rd_onu;
        rec_prof_q <= rd_prof;
        rec_next_q <= rd_next;
        rem_q <= rd_size;
        rreq_q <= rd_rreq;
        ploam_q <= rd_ploam;
        rec_anchored_q <= rd_anchored;
        rec_last_eighth_q <= rd_last_eighth;
        rec_addr_q <= read_addr_q;
        if (rec_first_q) begin
          oh_q <= open_oh;
          next_head_q <= rd_head;
        end
        if (rec_first_q && !move_past) begin
          cur_q   <= cur_next;
          avail_q <= avail_next;
        end
      end
      W_OPEN: begin
        if (!move_past) begin
          cur_q   <= cur_next;
          avail_q <= avail_next;
        end
      end
      W_PLACE: begin
        if (place_whole) begin
          cur_q   <= cur_next;
          avail_q <= avail_next;
        end else begin
          rem_q   <= rem_q - avail_q[LR_WORD_W-1:0];
          ploam_q <= (avail_q != {LEN_W{1'b0}}) ? 1'b0 : ploam_q;
        end
      end
      W_XSTART: begin
        x_window_q <= obs_window;
        x_eighth_q <= x_eighth_next;
        x_list_q <= x_list_next;
        x_end_q <= lay_obs_end;
        x_total_q <= x_total;
        x_addr_q <= x_total;
      end
      W_XREC: begin
        share_q <= rd_share;
        x_oh_q <= overhead(rd_prof);
        x_alloc_q <= rd_alloc;
        x_onu_q <= rd_onu;
        x_prof_q <= rd_prof;
        x_flags_q <= {rd_ploam && (x_eighth_q == 3'd0) && (rd_size == {LR_WORD_W{1'b0}}), x_rreq};
        x_prev_q <= rd_prev[LINK_W-1:0];
      end
      W_XPLACE: begin
        if (share_q != {LR_WORD_W{1'b0}}) begin
          x_end_q  <= x_start - x_oh_long;
          x_addr_q <= x_addr_down;
        end
      end
      W_XDONE: begin
        cur_q   <= lay_obs_end;
        avail_q <= obs_gap;
      end
      default: begin
      end
    endcase
  end

  // descriptor fields
  always @(posedge clk) begin
    walk_wr_data <= {LR_ME_W{1'b0}};
    if (st_q == W_PLACE) begin
      walk_wr_addr <= count_q[LR_GIDX_W-1:0];
      walk_wr_data[LR_ME_ALLOC_LSB+:LR_ALLOC_W] <= rec_alloc_q;
      walk_wr_data[LR_ME_START_LSB+:LR_WORD_W] <= cur_q[LR_WORD_W-1:0];
      walk_wr_data[LR_ME_SIZE_LSB+:LR_WORD_W] <= place_whole ? rem_q : avail_q[LR_WORD_W-1:0];
      walk_wr_data[LR_ME_PROF_LSB+:LR_PROF_W] <= rec_prof_q;
      walk_wr_data[LR_ME_RREQ] <= place_rreq;
      walk_wr_data[LR_ME_PLOAM] <= ploam_q;
      walk_wr_data[LR_ME_ONU_LSB+:LR_ONU_W] <= rec_onu_q;
      walk_wr_first <= piece_first_q;
      walk_wr_oh <= oh_q;
    end else if (st_q == W_XSTART) begin
      walk_wr_addr <= count_q[LR_GIDX_W-1:0];
      walk_wr_data[LR_ME_ALLOC_LSB+:LR_ALLOC_W] <= lay_obs_alloc;
      walk_wr_data[LR_ME_START_LSB+:LR_WORD_W] <= lay_obs_start[LR_WORD_W-1:0];
      walk_wr_data[LR_ME_SIZE_LSB+:LR_WORD_W] <= obs_gap[LR_WORD_W-1:0];
      walk_wr_data[LR_ME_PLOAM] <= 1'b1;
      walk_wr_data[LR_ME_WINDOW] <= 1'b1;
      walk_wr_first <= 1'b1;
      walk_wr_oh <= {OH_W{1'b0}};
    end else begin
      walk_wr_addr <= x_addr_down[LR_GIDX_W-1:0];
      walk_wr_data[LR_ME_ALLOC_LSB+:LR_ALLOC_W] <= x_alloc_q;
      walk_wr_data[LR_ME_START_LSB+:LR_WORD_W] <= x_start[LR_WORD_W-1:0];
      walk_wr_data[LR_ME_SIZE_LSB+:LR_WORD_W] <= share_q;
      walk_wr_data[LR_ME_PROF_LSB+:LR_PROF_W] <= x_prof_q;
      walk_wr_data[LR_ME_RREQ] <= x_flags_q[0];
      walk_wr_data[LR_ME_PLOAM] <= x_flags_q[1];
      walk_wr_data[LR_ME_ONU_LSB+:LR_ONU_W] <= x_onu_q;
      walk_wr_first <= 1'b1;
      walk_wr_oh <= x_oh_q;
    end
    if (st_q == W_FIN) begin
      walk_len <= count_q;
    end
  end

endmodule
