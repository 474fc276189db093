// Quiet-window check of one map job
module lr_qwn_check (
    clk,
    rst_n,
    start,
    abandon,
    cfg,
    room_grants,
    room_bursts,
    cand_ready,
    cand_row,
    ram_re,
    ram_row,
    cand_entry,
    busy,
    done,
    accept_mask,
    reject_mask,
    accept_alloc,
    reject_alloc,
    win_count,
    win_words,
    win_list
);

  `include "lr_defs.vh"
  `include "lr_qwn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire abandon;

  // port configuration of the job's bank, stable while busy
  input wire [LR_PCFG_W-1:0] cfg;

  // descriptors and bursts the committed table leaves
  input wire [LR_GCNT_W-1:0] room_grants;
  input wire [LR_GCNT_W-1:0] room_bursts;

  // window requests of the job's port, READY mask sampled at start
  input wire [LR_QWN_DEPTH-1:0] cand_ready;
  input wire [LR_QWN_DEPTH*LR_QWN_SLOT_W-1:0] cand_row;

  // request RAM, read one cycle ahead of the slot
  output wire ram_re;
  output wire [LR_QWN_SLOT_W-1:0] ram_row;
  input wire [LR_QWN_QW_W-1:0] cand_entry;

  output wire busy;
  output wire done;
  output wire [LR_QWN_DEPTH-1:0] accept_mask;
  output wire [LR_QWN_DEPTH-1:0] reject_mask;
  output wire [LR_QW_MAX*LR_ALLOC_W-1:0] accept_alloc;
  output wire [LR_QWN_DEPTH*LR_ALLOC_W-1:0] reject_alloc;
  output wire [1:0] win_count;
  output wire [LR_WORD_W-1:0] win_words;
  output wire [LR_QW_MAX*LR_QWE_W-1:0] win_list;

  localparam integer POS_W = LR_QWN_POS_W;
  localparam integer NEIGHTH = 8;
  localparam [POS_W-1:0] FRAME_END = LR_FRAME_WORDS[POS_W-1:0];
  localparam [POS_W-1:0] RESERVE_WORD = 1;
  localparam integer LAST_SLOT_INDEX = LR_QWN_DEPTH - 1;
  localparam integer LAST_EIGHTH_INDEX = NEIGHTH - 1;
  localparam [LR_QWN_SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[LR_QWN_SLOT_W-1:0];
  localparam [1:0] MAX_WINDOWS = LR_QW_MAX[1:0];
  localparam [2:0] LAST_EIGHTH = LAST_EIGHTH_INDEX[2:0];

  // sequencer states
  localparam [2:0] CK_IDLE = 3'd0;
  localparam [2:0] CK_SETUP = 3'd1;
  localparam [2:0] CK_CAND = 3'd2;
  localparam [2:0] CK_TEST = 3'd3;
  localparam [2:0] CK_POS = 3'd4;
  localparam [2:0] CK_RESULT = 3'd5;
  localparam [2:0] CK_DONE = 3'd6;

  // placement phases of one eighth
  localparam [1:0] PH_BASE = 2'd0;
  localparam [1:0] PH_WIN0 = 2'd1;
  localparam [1:0] PH_WIN1 = 2'd2;
  localparam [1:0] PH_END = 2'd3;

  reg [2:0] check_state_q;
  reg [LR_QWN_DEPTH-1:0] check_ready_q;
  reg [LR_QWN_SLOT_W-1:0] check_slot_q;
  reg [LR_QWN_OH_W-1:0] check_h_q;

  // accepted windows, sorted by start
  reg [1:0] acc_count_q;
  reg [POS_W-1:0] acc_cost_q;
  reg [LR_WORD_W-1:0] acc_start_q[0:LR_QW_MAX-1];
  reg [LR_WORD_W-1:0] acc_len_q[0:LR_QW_MAX-1];
  reg [LR_ALLOC_W-1:0] acc_alloc_q[0:LR_QW_MAX-1];

  // trial list of the accepted windows and the candidate
  reg [1:0] trial_count_q;
  reg [POS_W-1:0] trial_cost_q;
  reg [LR_WORD_W-1:0] trial_start_q[0:LR_QW_MAX-1];
  reg [LR_WORD_W-1:0] trial_len_q[0:LR_QW_MAX-1];
  reg [POS_W-1:0] trial_end_q[0:LR_QW_MAX-1];
  reg [LR_ALLOC_W-1:0] trial_alloc_q[0:LR_QW_MAX-1];

  // cluster placement
  reg [2:0] pos_eighth_q;
  reg [1:0] pos_phase_q;
  reg [POS_W-1:0] pos_start_q;
  reg [POS_W-1:0] pos_prev_q;
  reg pos_settled_q;
  reg pos_fail_q;

  // cluster length and limit of the current eighth, taken in the base phase
  reg [POS_W-1:0] clu_len_q;
  reg [POS_W-1:0] clu_limit_q;

  reg [LR_QWN_DEPTH-1:0] accept_q;
  reg [LR_QWN_DEPTH-1:0] reject_q;
  reg [LR_ALLOC_W-1:0] reject_alloc_q[0:LR_QWN_DEPTH-1];

  // accepted allocations in queue order
  reg trial_swap_q;
  reg acc_swap_q;

  // candidate fields
  wire [LR_ALLOC_W-1:0] cand_alloc = cand_entry[LR_QWN_QW_ALLOC_LSB+:LR_ALLOC_W];
  wire [LR_WORD_W-1:0] cand_start = cand_entry[LR_QWN_QW_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] cand_len = cand_entry[LR_QWN_QW_LEN_LSB+:LR_WORD_W];
  wire cand_first = (acc_count_q == 2'd0) || (cand_start < acc_start_q[0]);
  wire last_slot = (check_slot_q == LAST_SLOT);

  // largest profile overhead of the bank
  reg [LR_QWN_OH_W-1:0] cfg_h;
  reg [LR_QWN_OH_W-1:0] prof_oh;
  integer prof;
  always @(*) begin
    cfg_h = {LR_QWN_OH_W{1'b0}};
    for (prof = 0; prof < LR_NPROF; prof = prof + 1) begin
      prof_oh = {2'b00, cfg[LR_PCFG_PROF_LSB+prof*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8]} +
          {2'b00, cfg[LR_PCFG_PROF_LSB+prof*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8]} +
          {2'b00, cfg[LR_PCFG_PROF_LSB+prof*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8]};
      if (prof_oh > cfg_h) begin
        cfg_h = prof_oh;
      end
    end
  end

  // space left outside CAPACITY
  wire [POS_W-1:0] cfg_cap = {1'b0, cfg[LR_PCFG_CAP_LSB+:LR_WORD_W]};
  wire space_ok = (cfg_cap <= FRAME_END) && (trial_cost_q <= FRAME_END - cfg_cap);
  wire [LR_GCNT_W-1:0] room_need = {{(LR_GCNT_W - 3) {1'b0}}, trial_count_q, 1'b0};
  wire room_ok = (room_need <= room_grants) && (room_need <= room_bursts);
  wire disjoint_ok = (trial_count_q == 2'd1) || (trial_end_q[0] <= {1'b0, trial_start_q[1]});

  // start point and cluster length of every eighth
  wire [POS_W-1:0] eighth_point[0:NEIGHTH-1];
  wire [NEIGHTH-1:0] eighth_used;
  genvar point;
  generate
    for (point = 0; point < NEIGHTH; point = point + 1) begin : g_point
      localparam integer START = point * LR_EIGHTH_WORDS;
      assign eighth_point[point] = START[POS_W-1:0];
      assign eighth_used[point]  = (cfg[LR_PCFG_CLUSTER_LSB+point*LR_WORD_W+:LR_WORD_W] != 0);
    end
  endgenerate

  // cluster of the current eighth and its limit
  wire [POS_W-1:0] cfg_len = {1'b0, cfg[LR_PCFG_CLUSTER_LSB+pos_eighth_q*LR_WORD_W+:LR_WORD_W]};
  wire [POS_W-1:0] clu_point = eighth_point[pos_eighth_q];
  reg [POS_W-1:0] cfg_limit;
  integer eighth;
  always @(*) begin
    cfg_limit = FRAME_END;
    for (eighth = NEIGHTH - 1; eighth > 0; eighth = eighth - 1) begin
      if ((eighth > {29'd0, pos_eighth_q}) && eighth_used[eighth]) begin
        cfg_limit = eighth_point[eighth];
      end
    end
  end

  // one window step: before the window when it fits, else after it
  wire pos_win = (pos_phase_q == PH_WIN1);
  wire [POS_W-1:0] win_start = {1'b0, trial_start_q[pos_win]};
  wire [POS_W-1:0] win_end = trial_end_q[pos_win];
  wire [POS_W-1:0] win_lo = (pos_win && (trial_end_q[0] > pos_prev_q)) ? trial_end_q[0] : pos_prev_q;
  wire win_overlap = (pos_start_q < win_end) && (pos_start_q + clu_len_q > win_start);
  wire win_fits = (win_lo + clu_len_q <= win_start);
  wire win_step = (clu_len_q != 0) && !pos_settled_q && ({1'b0, pos_win} < trial_count_q) &&
      win_overlap;
  wire [POS_W-1:0] clu_end = pos_start_q + clu_len_q;

  // Read the next slot's request in the cycles that lead to CK_CAND.
  wire [LR_QWN_SLOT_W-1:0] next_slot = (check_state_q == CK_SETUP) ? {LR_QWN_SLOT_W{1'b0}} :
      check_slot_q + 1'b1;
  wire cand_skip = !check_ready_q[check_slot_q] || (acc_count_q == MAX_WINDOWS);
  assign ram_re = (check_state_q == CK_SETUP) || ((check_state_q == CK_CAND) && cand_skip) ||
      (check_state_q == CK_RESULT);
  assign ram_row = cand_row[next_slot*LR_QWN_SLOT_W+:LR_QWN_SLOT_W];

  integer reject_slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (reject_slot = 0; reject_slot < LR_QWN_DEPTH; reject_slot = reject_slot + 1) begin
        reject_alloc_q[reject_slot] <= {LR_ALLOC_W{1'b0}};
      end
    end else if ((check_state_q == CK_RESULT) && !abandon) begin
      reject_alloc_q[check_slot_q] <= cand_alloc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= CK_IDLE;
      check_ready_q <= {LR_QWN_DEPTH{1'b0}};
      check_slot_q <= {LR_QWN_SLOT_W{1'b0}};
      check_h_q <= {LR_QWN_OH_W{1'b0}};
      acc_count_q <= 2'd0;
      acc_cost_q <= {POS_W{1'b0}};
      acc_start_q[0] <= {LR_WORD_W{1'b0}};
      acc_start_q[1] <= {LR_WORD_W{1'b0}};
      acc_len_q[0] <= {LR_WORD_W{1'b0}};
      acc_len_q[1] <= {LR_WORD_W{1'b0}};
      acc_alloc_q[0] <= {LR_ALLOC_W{1'b0}};
      acc_alloc_q[1] <= {LR_ALLOC_W{1'b0}};
      trial_count_q <= 2'd0;
      trial_cost_q <= {POS_W{1'b0}};
      trial_start_q[0] <= {LR_WORD_W{1'b0}};
      trial_start_q[1] <= {LR_WORD_W{1'b0}};
      trial_len_q[0] <= {LR_WORD_W{1'b0}};
      trial_len_q[1] <= {LR_WORD_W{1'b0}};
      trial_end_q[0] <= {POS_W{1'b0}};
      trial_end_q[1] <= {POS_W{1'b0}};
      trial_alloc_q[0] <= {LR_ALLOC_W{1'b0}};
      trial_alloc_q[1] <= {LR_ALLOC_W{1'b0}};
      pos_eighth_q <= 3'd0;
      pos_phase_q <= PH_BASE;
      pos_start_q <= {POS_W{1'b0}};
      pos_prev_q <= {POS_W{1'b0}};
      pos_settled_q <= 1'b0;
      pos_fail_q <= 1'b0;
      clu_len_q <= {POS_W{1'b0}};
      clu_limit_q <= {POS_W{1'b0}};
      accept_q <= {LR_QWN_DEPTH{1'b0}};
      reject_q <= {LR_QWN_DEPTH{1'b0}};
      trial_swap_q <= 1'b0;
      acc_swap_q <= 1'b0;
    end else if (abandon) begin
      check_state_q <= CK_IDLE;
    end else begin
      case (check_state_q)
        CK_IDLE: begin
          if (start) begin
            check_state_q <= CK_SETUP;
            check_ready_q <= cand_ready;
            check_slot_q <= {LR_QWN_SLOT_W{1'b0}};
            acc_count_q <= 2'd0;
            acc_cost_q <= {POS_W{1'b0}};
            acc_swap_q <= 1'b0;
            accept_q <= {LR_QWN_DEPTH{1'b0}};
            reject_q <= {LR_QWN_DEPTH{1'b0}};
          end
        end

        CK_SETUP: begin
          check_h_q <= cfg_h;
          check_state_q <= CK_CAND;
        end

        // skip empty and deferred slots, else form the trial list
        CK_CAND: begin
          if (cand_skip) begin
            check_slot_q  <= check_slot_q + 1'b1;
            check_state_q <= last_slot ? CK_DONE : CK_CAND;
          end else begin
            check_state_q <= CK_TEST;
            trial_count_q <= acc_count_q + 1'b1;
            trial_swap_q <= cand_first && (acc_count_q != 2'd0);
            trial_cost_q <= acc_cost_q + {1'b0, cand_len} + {{(POS_W - LR_QWN_OH_W) {1'b0}}, check_h_q} +
                RESERVE_WORD;
            if (cand_first) begin
              trial_start_q[0] <= cand_start;
              trial_len_q[0]   <= cand_len;
              trial_end_q[0]   <= {1'b0, cand_start} + {1'b0, cand_len};
              trial_alloc_q[0] <= cand_alloc;
              trial_start_q[1] <= acc_start_q[0];
              trial_len_q[1]   <= acc_len_q[0];
              trial_end_q[1]   <= {1'b0, acc_start_q[0]} + {1'b0, acc_len_q[0]};
              trial_alloc_q[1] <= acc_alloc_q[0];
            end else begin
              trial_start_q[0] <= acc_start_q[0];
              trial_len_q[0]   <= acc_len_q[0];
              trial_end_q[0]   <= {1'b0, acc_start_q[0]} + {1'b0, acc_len_q[0]};
              trial_alloc_q[0] <= acc_alloc_q[0];
              trial_start_q[1] <= cand_start;
              trial_len_q[1]   <= cand_len;
              trial_end_q[1]   <= {1'b0, cand_start} + {1'b0, cand_len};
              trial_alloc_q[1] <= cand_alloc;
            end
          end
        end

        // space and overlap
        CK_TEST: begin
          pos_eighth_q <= 3'd0;
          pos_phase_q <= PH_BASE;
          pos_prev_q <= {POS_W{1'b0}};
          pos_settled_q <= 1'b0;
          pos_fail_q <= !(room_ok && space_ok && disjoint_ok);
          check_state_q <= (room_ok && space_ok && disjoint_ok) ? CK_POS : CK_RESULT;
        end

        // place the clusters around the trial windows
        CK_POS: begin
          pos_phase_q <= pos_phase_q + 1'b1;
          case (pos_phase_q)
            PH_BASE: begin
              pos_start_q <= (clu_point > pos_prev_q) ? clu_point : pos_prev_q;
              pos_settled_q <= 1'b0;
              clu_len_q <= cfg_len;
              clu_limit_q <= cfg_limit;
            end
            PH_WIN0, PH_WIN1: begin
              if (win_step) begin
                if (win_fits) begin
                  pos_start_q   <= win_start - clu_len_q;
                  pos_settled_q <= 1'b1;
                end else begin
                  pos_start_q <= win_end;
                end
              end
            end
            PH_END: begin
              if (clu_len_q != 0) begin
                pos_prev_q <= clu_end;
                if (clu_end > clu_limit_q) begin
                  pos_fail_q <= 1'b1;
                end
              end
              pos_eighth_q <= pos_eighth_q + 1'b1;
              if (pos_eighth_q == LAST_EIGHTH) begin
                check_state_q <= CK_RESULT;
              end
            end
          endcase
        end

        CK_RESULT: begin
          if (pos_fail_q) begin
            reject_q[check_slot_q] <= 1'b1;
          end else begin
            accept_q[check_slot_q] <= 1'b1;
            acc_count_q <= trial_count_q;
            acc_cost_q <= trial_cost_q;
            acc_swap_q <= trial_swap_q;
            acc_start_q[0] <= trial_start_q[0];
            acc_start_q[1] <= trial_start_q[1];
            acc_len_q[0] <= trial_len_q[0];
            acc_len_q[1] <= trial_len_q[1];
            acc_alloc_q[0] <= trial_alloc_q[0];
            acc_alloc_q[1] <= trial_alloc_q[1];
          end
          check_slot_q  <= check_slot_q + 1'b1;
          check_state_q <= last_slot ? CK_DONE : CK_CAND;
        end

        default: begin
          check_state_q <= CK_IDLE;
        end
      endcase
    end
  end

  // accepted list, valid entries first
  genvar win;
  generate
    for (win = 0; win < LR_QW_MAX; win = win + 1) begin : g_win
      assign win_list[win*LR_QWE_W+LR_QWE_VALID] = (win < acc_count_q);
      assign win_list[win*LR_QWE_W+LR_QWE_ALLOC_LSB+:LR_ALLOC_W] =
          (win < acc_count_q) ? acc_alloc_q[win] : {LR_ALLOC_W{1'b0}};
      assign win_list[win*LR_QWE_W+LR_QWE_START_LSB+:LR_WORD_W] =
          (win < acc_count_q) ? acc_start_q[win] : {LR_WORD_W{1'b0}};
      assign win_list[win*LR_QWE_W+LR_QWE_LEN_LSB+:LR_WORD_W] =
          (win < acc_count_q) ? acc_len_q[win] : {LR_WORD_W{1'b0}};
    end
  endgenerate

  wire [LR_WORD_W-1:0] acc_words = ((acc_count_q != 0) ? acc_len_q[0] : {LR_WORD_W{1'b0}}) +
      ((acc_count_q == 2'd2) ? acc_len_q[1] : {LR_WORD_W{1'b0}});

  // accepted allocations, oldest first, and rejected ones by slot
  assign accept_alloc = acc_swap_q ? {acc_alloc_q[0], acc_alloc_q[1]} : {acc_alloc_q[1], acc_alloc_q[0]};
  generate
    for (win = 0; win < LR_QWN_DEPTH; win = win + 1) begin : g_reject
      assign reject_alloc[win*LR_ALLOC_W+:LR_ALLOC_W] = reject_alloc_q[win];
    end
  endgenerate

  assign busy = (check_state_q != CK_IDLE);
  assign done = (check_state_q == CK_DONE) && !abandon;
  // results only with done
  assign accept_mask = done ? accept_q : {LR_QWN_DEPTH{1'b0}};
  assign reject_mask = done ? reject_q : {LR_QWN_DEPTH{1'b0}};
  assign win_count = acc_count_q;
  assign win_words = acc_words;

endmodule
