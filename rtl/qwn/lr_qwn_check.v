// Quiet-window check of one map job
module lr_qwn_check (
    clk,
    rst_n,
    start,
    abandon,
    cfg_oh,
    cfg_cap,
    cfg_cluster,
    cfg_eighth,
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
    reject_alloc,
    win_count,
    win_swap,
    win_words,
    win_list
);

  `include "lr_defs.vh"
  `include "lr_qwn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire abandon;

  // fields of the job's port configuration, selected outside
  input wire [LR_NPROF*LR_JC_OH_W-1:0] cfg_oh;
  input wire [LR_WORD_W-1:0] cfg_cap;
  input wire [LR_WORD_W-1:0] cfg_cluster;
  output wire [2:0] cfg_eighth;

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
  output wire [LR_QWN_DEPTH*LR_ALLOC_W-1:0] reject_alloc;
  output wire [1:0] win_count;
  output wire win_swap;
  output wire [LR_WORD_W-1:0] win_words;
  output wire [LR_QW_MAX*LR_QWE_W-1:0] win_list;

  localparam integer POS_W = LR_QWN_POS_W;
  localparam [POS_W-1:0] FRAME_END = LR_FRAME_WORDS[POS_W-1:0];
  localparam [POS_W-1:0] EIGHTH = LR_EIGHTH_WORDS[POS_W-1:0];
  localparam [LR_QWN_OH_W:0] RESERVE_WORD = 1;
  localparam integer LAST_SLOT_INDEX = LR_QWN_DEPTH - 1;
  localparam [LR_QWN_SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[LR_QWN_SLOT_W-1:0];
  localparam [1:0] MAX_WINDOWS = LR_QW_MAX[1:0];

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
  reg [LR_QWN_OH_W:0] check_cost_q;
  reg [POS_W-1:0] space_left_q;

  // The first accepted window is kept here. The second one is the last
  // request read from the RAM, whose output holds because no read follows.
  reg [1:0] acc_count_q;
  reg [LR_WORD_W-1:0] acc_start_q;
  reg [LR_WORD_W-1:0] acc_len_q;
  reg [LR_WORD_W-1:0] acc_end_q;
  reg [LR_ALLOC_W-1:0] acc_alloc_q;
  reg acc_swap_q;
  reg trial_swap_q;

  // cluster placement
  reg [2:0] pos_eighth_q;
  reg [1:0] pos_phase_q;
  reg [POS_W-1:0] pos_start_q;
  reg [POS_W-1:0] pos_prev_q;
  reg pos_settled_q;
  reg pos_fail_q;
  reg [LR_WORD_W-1:0] clu_len_q;

  reg [LR_QWN_DEPTH-1:0] accept_q;
  reg [LR_QWN_DEPTH-1:0] reject_q;
  reg [LR_ALLOC_W-1:0] reject_alloc_q[0:LR_QWN_DEPTH-1];

  // candidate fields
  wire [LR_ALLOC_W-1:0] cand_alloc = cand_entry[LR_QWN_QW_ALLOC_LSB+:LR_ALLOC_W];
  wire [LR_WORD_W-1:0] cand_start = cand_entry[LR_QWN_QW_START_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] cand_len = cand_entry[LR_QWN_QW_LEN_LSB+:LR_WORD_W];
  wire [LR_WORD_W-1:0] cand_end = cand_entry[LR_QWN_QW_END_LSB+:LR_WORD_W];
  wire acc_any = (acc_count_q != 2'd0);
  wire last_slot = (check_slot_q == LAST_SLOT);

  // largest profile overhead of the bank
  reg [LR_QWN_OH_W-1:0] cfg_h;
  reg [LR_QWN_OH_W-1:0] prof_oh;
  integer prof;
  always @(*) begin
    cfg_h = {LR_QWN_OH_W{1'b0}};
    for (prof = 0; prof < LR_NPROF; prof = prof + 1) begin
      prof_oh = {{(LR_QWN_OH_W - LR_JC_OH_W) {1'b0}}, cfg_oh[prof*LR_JC_OH_W+:LR_JC_OH_W]};
      if (prof_oh > cfg_h) begin
        cfg_h = prof_oh;
      end
    end
  end

  // trial list: the accepted window and the candidate, by start
  wire first_cand = !acc_any || trial_swap_q;
  wire [POS_W-1:0] first_start = {1'b0, first_cand ? cand_start : acc_start_q};
  wire [POS_W-1:0] first_end = {1'b0, first_cand ? cand_end : acc_end_q};
  wire [POS_W-1:0] second_start = {1'b0, trial_swap_q ? acc_start_q : cand_start};
  wire [POS_W-1:0] second_end = {1'b0, trial_swap_q ? acc_end_q : cand_end};

  // Room, space and overlap of the trial list. The space left already has
  // the cost of the accepted window taken off.
  wire [POS_W-1:0] cand_cost = {1'b0, cand_len} + {{(POS_W - LR_QWN_OH_W - 1) {1'b0}}, check_cost_q};
  wire space_ok = (cand_cost <= space_left_q);
  wire [LR_GCNT_W-1:0] room_need = {{(LR_GCNT_W - 3) {1'b0}}, acc_any, !acc_any, 1'b0};
  wire room_ok = (room_need <= room_grants) && (room_need <= room_bursts);
  wire disjoint_ok = !acc_any || (first_end <= second_start);
  wire test_ok = room_ok && space_ok && disjoint_ok;

  // one subtractor for the space of the bank and the space after an accept
  wire space_init = (check_state_q == CK_SETUP);
  wire [POS_W:0] space_diff = {1'b0, space_init ? FRAME_END : space_left_q} -
      {1'b0, space_init ? {1'b0, cfg_cap} : cand_cost};
  wire [POS_W-1:0] space_next = space_diff[POS_W] ? {POS_W{1'b0}} : space_diff[POS_W-1:0];

  // start point of the current eighth
  reg [POS_W-1:0] clu_point;
  integer eighth;
  always @(*) begin
    clu_point = {POS_W{1'b0}};
    for (eighth = 1; eighth < 8; eighth = eighth + 1) begin
      if (pos_eighth_q == eighth[2:0]) begin
        clu_point = EIGHTH * eighth[2:0];
      end
    end
  end
  wire [POS_W-1:0] cfg_len = {1'b0, cfg_cluster};
  wire [POS_W-1:0] clu_len = {1'b0, clu_len_q};

  // One window step: before the window when it fits, else after it. The
  // cluster fits before the window when the room from the previous cluster,
  // and in the second step from the first window, holds it.
  wire pos_win = (pos_phase_q == PH_WIN1);
  wire [POS_W-1:0] win_start = pos_win ? second_start : first_start;
  wire [POS_W-1:0] win_end = pos_win ? second_end : first_end;
  wire [POS_W-1:0] clu_end = pos_start_q + clu_len;
  wire [POS_W:0] win_before = {1'b0, win_start} - {1'b0, clu_len};
  wire win_overlap = (pos_start_q < win_end) && (clu_end > win_start);
  wire win_fits = !win_before[POS_W] && (pos_prev_q <= win_before[POS_W-1:0]) &&
      (!pos_win || (first_end <= win_before[POS_W-1:0]));
  wire win_step = (clu_len_q != 0) && !pos_settled_q && (!pos_win || acc_any) && win_overlap;
  wire [POS_W-1:0] last_end = (clu_len_q != 0) ? clu_end : pos_prev_q;

  // Read the next READY slot's request in the cycles that lead to CK_CAND,
  // and nothing once the second window is taken.
  wire [LR_QWN_SLOT_W-1:0] next_slot = (check_state_q == CK_SETUP) ? {LR_QWN_SLOT_W{1'b0}} :
      check_slot_q + 1'b1;
  wire cand_skip = !check_ready_q[check_slot_q] || (acc_count_q == MAX_WINDOWS);
  wire second_accept = (check_state_q == CK_RESULT) && !pos_fail_q && acc_any;
  wire read_turn = (check_state_q == CK_SETUP) || ((check_state_q == CK_CAND) && cand_skip) ||
      (check_state_q == CK_RESULT);
  assign ram_re = read_turn && check_ready_q[next_slot] && (acc_count_q != MAX_WINDOWS) &&
      !second_accept && !((check_state_q != CK_SETUP) && last_slot);
  assign ram_row = cand_row[next_slot*LR_QWN_SLOT_W+:LR_QWN_SLOT_W];
  assign cfg_eighth = pos_eighth_q;

  // keep the rejected allocations by slot
  always @(posedge clk) begin
    if ((check_state_q == CK_RESULT) && !abandon) begin
      reject_alloc_q[check_slot_q] <= cand_alloc;
    end
  end

  // accepted window and job settings, data only
  always @(posedge clk) begin
    if (check_state_q == CK_SETUP) begin
      check_cost_q <= {1'b0, cfg_h} + RESERVE_WORD;
    end
    if (space_init || ((check_state_q == CK_RESULT) && !pos_fail_q && !acc_any)) begin
      space_left_q <= space_next;
    end
    if ((check_state_q == CK_RESULT) && !pos_fail_q && !acc_any) begin
      acc_start_q <= cand_start;
      acc_len_q   <= cand_len;
      acc_end_q   <= cand_end;
      acc_alloc_q <= cand_alloc;
    end
    if ((check_state_q == CK_POS) && (pos_phase_q == PH_BASE)) begin
      clu_len_q <= cfg_cluster;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= CK_IDLE;
      check_ready_q <= {LR_QWN_DEPTH{1'b0}};
      check_slot_q <= {LR_QWN_SLOT_W{1'b0}};
      acc_count_q <= 2'd0;
      acc_swap_q <= 1'b0;
      trial_swap_q <= 1'b0;
      pos_eighth_q <= 3'd0;
      pos_phase_q <= PH_BASE;
      pos_start_q <= {POS_W{1'b0}};
      pos_prev_q <= {POS_W{1'b0}};
      pos_settled_q <= 1'b0;
      pos_fail_q <= 1'b0;
      accept_q <= {LR_QWN_DEPTH{1'b0}};
      reject_q <= {LR_QWN_DEPTH{1'b0}};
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
            acc_swap_q <= 1'b0;
            accept_q <= {LR_QWN_DEPTH{1'b0}};
            reject_q <= {LR_QWN_DEPTH{1'b0}};
          end
        end

        CK_SETUP: begin
          check_state_q <= CK_CAND;
        end

        // skip empty and deferred slots, else order the trial list
        CK_CAND: begin
          if (cand_skip) begin
            check_slot_q  <= check_slot_q + 1'b1;
            check_state_q <= last_slot ? CK_DONE : CK_CAND;
          end else begin
            check_state_q <= CK_TEST;
            trial_swap_q  <= acc_any && (cand_start < acc_start_q);
          end
        end

        // room, space and overlap
        CK_TEST: begin
          pos_eighth_q <= 3'd0;
          pos_phase_q <= PH_BASE;
          pos_prev_q <= {POS_W{1'b0}};
          pos_settled_q <= 1'b0;
          pos_fail_q <= !test_ok;
          check_state_q <= test_ok ? CK_POS : CK_RESULT;
        end

        // Place the clusters around the trial windows. A cluster must end
        // by the point of the next used eighth, which is checked when that
        // eighth is reached, and the last one by the frame end.
        CK_POS: begin
          pos_phase_q <= pos_phase_q + 1'b1;
          case (pos_phase_q)
            PH_BASE: begin
              pos_start_q <= (clu_point > pos_prev_q) ? clu_point : pos_prev_q;
              pos_settled_q <= 1'b0;
              if ((cfg_len != 0) && (pos_prev_q > clu_point)) begin
                pos_fail_q <= 1'b1;
              end
            end
            PH_WIN0, PH_WIN1: begin
              if (win_step) begin
                if (win_fits) begin
                  pos_start_q   <= win_before[POS_W-1:0];
                  pos_settled_q <= 1'b1;
                end else begin
                  pos_start_q <= win_end;
                end
              end
            end
            PH_END: begin
              pos_prev_q   <= last_end;
              pos_eighth_q <= pos_eighth_q + 1'b1;
              if (pos_eighth_q == 3'd7) begin
                check_state_q <= CK_RESULT;
                if (last_end > FRAME_END) begin
                  pos_fail_q <= 1'b1;
                end
              end
            end
          endcase
        end

        CK_RESULT: begin
          if (pos_fail_q) begin
            reject_q[check_slot_q] <= 1'b1;
          end else begin
            accept_q[check_slot_q] <= 1'b1;
            acc_count_q <= acc_count_q + 1'b1;
            acc_swap_q <= trial_swap_q;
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

  // accepted list by start, valid entries first
  wire two = (acc_count_q == MAX_WINDOWS);
  wire [LR_QWE_W-1:0] acc_entry;
  wire [LR_QWE_W-1:0] cand_window;
  assign acc_entry[LR_QWE_VALID] = acc_any;
  assign acc_entry[LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = acc_alloc_q;
  assign acc_entry[LR_QWE_START_LSB+:LR_WORD_W] = acc_start_q;
  assign acc_entry[LR_QWE_LEN_LSB+:LR_WORD_W] = acc_len_q;
  assign cand_window[LR_QWE_VALID] = 1'b1;
  assign cand_window[LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = cand_alloc;
  assign cand_window[LR_QWE_START_LSB+:LR_WORD_W] = cand_start;
  assign cand_window[LR_QWE_LEN_LSB+:LR_WORD_W] = cand_len;
  assign win_list[0+:LR_QWE_W] = !acc_any ? {LR_QWE_W{1'b0}} :
      (two && acc_swap_q) ? cand_window : acc_entry;
  assign win_list[LR_QWE_W+:LR_QWE_W] = !two ? {LR_QWE_W{1'b0}} :
      acc_swap_q ? acc_entry : cand_window;

  // rejected allocations by slot
  genvar slot;
  generate
    for (slot = 0; slot < LR_QWN_DEPTH; slot = slot + 1) begin : g_reject
      assign reject_alloc[slot*LR_ALLOC_W+:LR_ALLOC_W] = reject_alloc_q[slot];
    end
  endgenerate

  assign busy = (check_state_q != CK_IDLE);
  assign done = (check_state_q == CK_DONE) && !abandon;
  // results only with done
  assign accept_mask = done ? accept_q : {LR_QWN_DEPTH{1'b0}};
  assign reject_mask = done ? reject_q : {LR_QWN_DEPTH{1'b0}};
  assign win_count = acc_count_q;
  assign win_swap = two && acc_swap_q;
  assign win_words = (acc_any ? acc_len_q : {LR_WORD_W{1'b0}}) + (two ? cand_len : {LR_WORD_W{1'b0}});

endmodule
