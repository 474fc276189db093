// Commit and frame state of one port
module lr_csr_port #(
    parameter integer NONU   = 256,
    parameter integer NGRANT = 512,
    parameter integer NBURST = 256
) (
    clk,
    rst_n,
    fs,
    dba_length,
    port_write,
    commit_write,
    write_word,
    write_value,
    scan_take,
    scan_done,
    scan_ok,
    scan_rule,
    scan_fail_index,
    scan_total,
    scan_room,
    admit_req,
    admit_done,
    build_done,
    build_ok,
    old_bank_busy,
    copy_start,
    copy_done,
    row_copy_busy,
    pending,
    queued,
    copy_phase,
    bank,
    flip,
    frame,
    dba_index,
    dba_tag,
    dba_first,
    status_phase,
    result,
    rule,
    fail_index,
    total,
    fbj_req,
    ev_valid,
    ev_data,
    onu_en,
    room
);

  `include "lr_defs.vh"
  `include "lr_regs.vh"
  `include "lr_csr_defs.vh"

  localparam [5:0] W_ONU_EN0 = LR_P_ONU_EN0[7:2];
  localparam [2*LR_GCNT_W-1:0] ROOM_RESET = {NBURST[LR_GCNT_W-1:0], NGRANT[LR_GCNT_W-1:0]};

  // commit states, PHASE shows COPY_WAIT and COPY alike
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_QUEUED = 3'd1;
  localparam [2:0] CS_SCAN = 3'd2;
  localparam [2:0] CS_BUILD = 3'd3;
  localparam [2:0] CS_FLIP = 3'd4;
  localparam [2:0] CS_COPY_WAIT = 3'd5;
  localparam [2:0] CS_COPY = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire fs;
  input wire [LR_DBA_W-1:0] dba_length;

  // register writes of the port, value merged with the byte lanes
  input wire port_write;
  input wire commit_write;
  input wire [5:0] write_word;
  input wire [31:0] write_value;

  // admission scan
  input wire scan_take;
  input wire scan_done;
  input wire scan_ok;
  input wire [3:0] scan_rule;
  input wire [LR_ALLOC_W-1:0] scan_fail_index;
  input wire [LR_WORD_W-1:0] scan_total;
  input wire [2*LR_GCNT_W-1:0] scan_room;
  output wire admit_req;
  input wire admit_done;

  // fallback build and post-commit copy
  input wire build_done;
  input wire build_ok;
  input wire old_bank_busy;
  output wire copy_start;
  input wire copy_done;
  input wire row_copy_busy;

  // state seen by the other units and the registers
  output wire pending;
  output wire queued;
  output wire copy_phase;
  output wire bank;
  output wire flip;
  output wire [LR_FNUM_W-1:0] frame;
  output wire [2:0] dba_index;
  output wire [LR_DTAG_W-1:0] dba_tag;
  output wire dba_first;
  output wire [2:0] status_phase;
  output wire [1:0] result;
  output wire [3:0] rule;
  output wire [LR_ALLOC_W-1:0] fail_index;
  output wire [LR_WORD_W-1:0] total;
  output wire fbj_req;
  output wire ev_valid;
  output wire [LR_EV_W-1:0] ev_data;
  output wire [NONU-1:0] onu_en;
  output wire [2*LR_GCNT_W-1:0] room;

  reg [2:0] state_q;
  reg bank_q;
  reg flip_q;
  reg started_q;
  reg [LR_FNUM_W-1:0] frame_q;
  reg [2:0] index_q;
  reg [LR_DTAG_W-1:0] tag_q;
  reg first_q;
  reg [2*LR_GCNT_W-1:0] room0_q;
  reg [2*LR_GCNT_W-1:0] room1_q;
  reg [NONU-1:0] onu_off_q;
  reg [1:0] result_q;
  reg [3:0] rule_q;
  reg [LR_ALLOC_W-1:0] fail_index_q;
  reg [LR_WORD_W-1:0] total_q;
  reg fbj_q;
  reg ev_valid_q;
  reg ev_reject_q;

  wire boundary = !started_q || (({1'b0, index_q} + 4'd1) >= dba_length);
  wire flip_now = fs && boundary && (state_q == CS_FLIP);
  wire scan_admit = scan_done && scan_ok && (state_q == CS_SCAN);

  // Copy once no job holds the old bank and no map built from it waits for
  // emission or replay, because a replay reads its own bank.
  assign copy_start = (state_q == CS_COPY_WAIT) && !old_bank_busy;

  // count frames and DBA cycles, flip at a boundary
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      flip_q <= 1'b0;
      started_q <= 1'b0;
      frame_q <= {LR_FNUM_W{1'b0}};
      index_q <= 3'd0;
      tag_q <= {LR_DTAG_W{1'b0}};
      first_q <= 1'b0;
    end else begin
      flip_q <= flip_now;
      if (fs) begin
        started_q <= 1'b1;
        frame_q   <= frame_q + 1'b1;
        first_q   <= boundary;
        if (boundary) begin
          index_q <= 3'd0;
          tag_q   <= tag_q + 1'b1;
        end else begin
          index_q <= index_q + 1'b1;
        end
      end
      if (flip_now) begin
        bank_q <= !bank_q;
      end
    end
  end

  // step the commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CS_IDLE;
      result_q <= LR_CSR_RESULT_NONE;
      rule_q <= LR_CSR_RULE_NONE;
      fail_index_q <= {LR_ALLOC_W{1'b0}};
      total_q <= {LR_WORD_W{1'b0}};
      fbj_q <= 1'b0;
      ev_valid_q <= 1'b0;
      ev_reject_q <= 1'b0;
    end else begin
      fbj_q <= 1'b0;
      ev_valid_q <= 1'b0;
      case (state_q)
        CS_IDLE: begin
          if (commit_write) begin
            state_q  <= CS_QUEUED;
            result_q <= LR_CSR_RESULT_NONE;
          end
        end
        CS_QUEUED: begin
          if (scan_take) begin
            state_q <= CS_SCAN;
          end
        end
        CS_SCAN: begin
          if (scan_done) begin
            rule_q <= scan_rule;
            fail_index_q <= scan_fail_index;
            total_q <= scan_total;
            if (scan_ok) begin
              state_q  <= CS_BUILD;
              result_q <= LR_CSR_RESULT_ADMITTED;
            end else begin
              state_q <= CS_IDLE;
              result_q <= LR_CSR_RESULT_REJECTED;
              ev_valid_q <= 1'b1;
              ev_reject_q <= 1'b1;
            end
          end
        end
        CS_BUILD: begin
          // The fallback build starts once the cluster lengths are in the
          // shadow row, because the build reads them at its job start.
          if (admit_done) begin
            fbj_q <= 1'b1;
          end
          if (build_done) begin
            if (build_ok) begin
              state_q <= CS_FLIP;
            end else begin
              fbj_q <= 1'b1;
            end
          end
        end
        CS_FLIP: begin
          if (flip_now) begin
            state_q <= CS_COPY_WAIT;
            ev_valid_q <= 1'b1;
            ev_reject_q <= 1'b0;
          end
        end
        CS_COPY_WAIT: begin
          if (copy_start) begin
            state_q <= CS_COPY;
          end
        end
        default: begin
          if (copy_done && !row_copy_busy) begin
            state_q <= CS_IDLE;
          end
        end
      endcase
    end
  end

  assign admit_req = scan_admit;

  // keep the room of each bank, descriptors in the low half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room0_q <= ROOM_RESET;
      room1_q <= ROOM_RESET;
    end else if (copy_start) begin
      if (bank_q) begin
        room0_q <= room1_q;
      end else begin
        room1_q <= room0_q;
      end
    end else if (scan_admit) begin
      if (bank_q) begin
        room0_q <= scan_room;
      end else begin
        room1_q <= scan_room;
      end
    end
  end

  // Hold the ONU enables inverted, set at reset. The library's flops with
  // an asynchronous set or reset give only the inverted output, which then
  // drives the enables without an inverter.
  integer onu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_off_q <= {NONU{1'b1}};
    end else begin
      for (onu = 0; onu < NONU; onu = onu + 1) begin
        if (port_write && (write_word == W_ONU_EN0 + onu[10:5])) begin
          onu_off_q[onu] <= !write_value[onu&31];
        end
      end
    end
  end

  // drive the outputs
  assign pending = (state_q != CS_IDLE);
  assign queued = (state_q == CS_QUEUED);
  assign copy_phase = (state_q == CS_COPY_WAIT) || (state_q == CS_COPY);
  assign bank = bank_q;
  assign flip = flip_q;
  assign frame = frame_q;
  assign dba_index = index_q;
  assign dba_tag = tag_q;
  assign dba_first = first_q;
  assign status_phase = (state_q == CS_COPY) ? LR_CSR_PHASE_COPY : state_q;
  assign result = result_q;
  assign rule = rule_q;
  assign fail_index = fail_index_q;
  assign total = total_q;
  assign fbj_req = fbj_q;
  assign onu_en = ~onu_off_q;
  assign room = bank_q ? room1_q : room0_q;
  assign ev_valid = ev_valid_q;

  // Form the event word in the cycle it is raised, from the frame, bank
  // and result registers that change at the same edge as the pulse.
  assign ev_data = ev_reject_q ? event_word(
      LR_EV_COMMIT_REJECT, frame_q[LR_FTAG_W-1:0], fail_index_q, {10'd0, rule_q}
  ) : event_word(
      LR_EV_COMMIT_DONE, frame_q[LR_FTAG_W-1:0], {LR_ALLOC_W{1'b0}}, {13'd0, bank_q}
  );

  function [LR_EV_W-1:0] event_word;
    input [3:0] code;
    input [LR_FTAG_W-1:0] frame_tag;
    input [LR_ALLOC_W-1:0] index;
    input [13:0] aux;
    begin
      event_word = {LR_EV_W{1'b0}};
      event_word[LR_EV_CODE_LSB+:4] = code;
      event_word[LR_EV_FTAG_LSB+:LR_FTAG_W] = frame_tag;
      event_word[LR_EV_INDEX_LSB+:LR_ALLOC_W] = index;
      event_word[LR_EV_AUX_LSB+:14] = aux;
    end
  endfunction

endmodule
