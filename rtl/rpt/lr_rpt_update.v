// Report table entry update
module lr_rpt_update #(
    parameter integer SWEEP_ONLY = 0
) (
    upd_entry,
    upd_kind,
    upd_payload,
    upd_frame,
    upd_used_tag,
    upd_used_tag_valid,
    upd_result,
    upd_changes
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  input wire [LR_RPT_E_W-1:0] upd_entry;
  input wire [1:0] upd_kind;
  input wire [LR_RPT_PL_W-1:0] upd_payload;
  input wire [LR_FNUM_W-1:0] upd_frame;
  input wire [LR_FTAG_W-1:0] upd_used_tag;
  input wire upd_used_tag_valid;
  output reg [LR_RPT_E_W-1:0] upd_result;
  output reg upd_changes;

  wire [LR_OCC_W-1:0] occupancy;
  wire [LR_FNUM_W-1:0] stamp;
  wire [LR_RPT_E_HOLD_W-1:0] holdover;
  wire stale;
  wire [LR_OCC_W-1:0] report_occ;
  wire [LR_WORD_W-1:0] grant_size;
  wire [LR_FTAG_W-1:0] grant_tag;
  wire [1:0] grant_slot;
  wire [LR_FNUM_W-1:0] age;
  wire [1:0] kind;

  reg [LR_RPT_NSLOT*LR_WORD_W-1:0] report_words;
  reg [LR_OCC_W:0] report_diff;
  reg [LR_OCC_W:0] grant_diff;
  reg [LR_WORD_W:0] grant_sum;
  reg [LR_RPT_SLOT_W-1:0] slot_word;
  reg [LR_FTAG_W-1:0] slot_age;
  reg [1:0] slot_back;
  reg [LR_FTAG_W-1:0] slot_tag;
  integer k;

  assign occupancy = upd_entry[LR_RPT_E_OCC_LSB+:LR_OCC_W];
  assign stamp = upd_entry[LR_RPT_E_STAMP_LSB+:LR_FNUM_W];
  assign holdover = upd_entry[LR_RPT_E_HOLD_LSB+:LR_RPT_E_HOLD_W];
  assign stale = upd_entry[LR_RPT_E_STALE];
  assign report_occ = upd_payload[LR_RPT_PL_OCC_LSB+:LR_OCC_W];
  assign grant_size = upd_payload[LR_RPT_PL_SIZE_LSB+:LR_WORD_W];
  assign grant_tag = upd_payload[LR_RPT_PL_TAG_LSB+:LR_FTAG_W];
  assign grant_slot = grant_tag[1:0];
  assign age = upd_frame - stamp;

  // An instance that only checks for the sweep's changes drops the other kinds
  assign kind = (SWEEP_ONLY != 0) ? LR_RPT_OP_SWEEP : upd_kind;

  always @(*) begin
    upd_result = upd_entry;
    upd_changes = 1'b0;
    report_words = {(LR_RPT_NSLOT * LR_WORD_W) {1'b0}};
    report_diff = {(LR_OCC_W + 1) {1'b0}};
    grant_diff = {(LR_OCC_W + 1) {1'b0}};
    grant_sum = {(LR_WORD_W + 1) {1'b0}};
    slot_word = {LR_RPT_SLOT_W{1'b0}};
    slot_age = {LR_FTAG_W{1'b0}};
    slot_back = 2'd0;
    slot_tag = {LR_FTAG_W{1'b0}};
    k = 0;
    case (kind)

      // Take a good report, less the grants of the frames after its tag. The
      // frame wanted in slot k is the newest one up to the used tag of the
      // record whose low bits are k.
      LR_RPT_OP_REPORT: begin
        for (k = 0; k < LR_RPT_NSLOT; k = k + 1) begin
          slot_word = upd_entry[LR_RPT_E_SLOT_LSB+k*LR_RPT_SLOT_W+:LR_RPT_SLOT_W];
          slot_back = upd_payload[LR_RPT_PL_UTAG_LSB+:2] - k[1:0];
          slot_tag  = upd_payload[LR_RPT_PL_UTAG_LSB+:LR_FTAG_W] - {2'b00, slot_back};
          if (upd_payload[LR_RPT_PL_WANT_LSB+k] &&
              ({slot_word[LR_RPT_SLOT_TAG_LSB+:LR_RPT_SLOT_TAG_W], k[1:0]} == slot_tag)) begin
            report_words[k*LR_WORD_W+:LR_WORD_W] = slot_word[LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W];
          end
        end

        // one multi-operand subtraction, so that synthesis builds a carry-save tree
        report_diff = {1'b0, report_occ} - {9'd0, report_words[0+:LR_WORD_W]} -
            {9'd0, report_words[LR_WORD_W+:LR_WORD_W]} -
            {9'd0, report_words[2*LR_WORD_W+:LR_WORD_W]} -
            {9'd0, report_words[3*LR_WORD_W+:LR_WORD_W]};
        upd_result[LR_RPT_E_OCC_LSB+:LR_OCC_W] = report_diff[LR_OCC_W] ? {LR_OCC_W{1'b0}} :
            report_diff[LR_OCC_W-1:0];
        upd_result[LR_RPT_E_STAMP_LSB+:LR_FNUM_W] = upd_payload[LR_RPT_PL_STAMP_LSB+:LR_FNUM_W];
        upd_result[LR_RPT_E_HOLD_LSB+:LR_RPT_E_HOLD_W] = {LR_RPT_E_HOLD_W{1'b0}};
        upd_result[LR_RPT_E_STALE] = 1'b0;
      end

      // count a corrupted report
      LR_RPT_OP_CORRUPT: begin
        if (holdover != {LR_RPT_E_HOLD_W{1'b1}}) begin
          upd_result[LR_RPT_E_HOLD_LSB+:LR_RPT_E_HOLD_W] = holdover + 1'b1;
        end
      end

      // take a replayed grant off the occupancy and record it
      LR_RPT_OP_GRANT: begin
        grant_diff = {1'b0, occupancy} - {{(LR_OCC_W - LR_WORD_W + 1) {1'b0}}, grant_size};
        upd_result[LR_RPT_E_OCC_LSB+:LR_OCC_W] = grant_diff[LR_OCC_W] ? {LR_OCC_W{1'b0}} :
            grant_diff[LR_OCC_W-1:0];
        slot_word = upd_entry[LR_RPT_E_SLOT_LSB+grant_slot*LR_RPT_SLOT_W+:LR_RPT_SLOT_W];
        if (slot_word[LR_RPT_SLOT_TAG_LSB+:LR_RPT_SLOT_TAG_W] == grant_tag[LR_FTAG_W-1:2]) begin
          grant_sum = {1'b0, slot_word[LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W]} + {1'b0, grant_size};
          slot_word[LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W] = grant_sum[LR_WORD_W] ?
              {LR_WORD_W{1'b1}} : grant_sum[LR_WORD_W-1:0];
        end else begin
          slot_word[LR_RPT_SLOT_TAG_LSB+:LR_RPT_SLOT_TAG_W] = grant_tag[LR_FTAG_W-1:2];
          slot_word[LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W] = grant_size;
        end
        upd_result[LR_RPT_E_SLOT_LSB+grant_slot*LR_RPT_SLOT_W+:LR_RPT_SLOT_W] = slot_word;
      end

      // mark old entries stale
      default: begin
        if (age[LR_FNUM_W-1] && !stale) begin
          upd_result[LR_RPT_E_STALE] = 1'b1;
          upd_changes = 1'b1;
        end
      end
    endcase

    // Every update empties the history slots older than four frames, as the
    // sweep does, so that a port whose reports keep its slice busy leaves the
    // sweep little to write. The slot of a grant update is new.
    for (k = 0; k < LR_RPT_NSLOT; k = k + 1) begin
      slot_word = upd_entry[LR_RPT_E_SLOT_LSB+k*LR_RPT_SLOT_W+:LR_RPT_SLOT_W];
      slot_age  = upd_used_tag - {slot_word[LR_RPT_SLOT_TAG_LSB+:LR_RPT_SLOT_TAG_W], k[1:0]};
      if (upd_used_tag_valid && (slot_word[LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W] != {LR_WORD_W{1'b0}}) &&
          (slot_age > 4'd3) && !((kind == LR_RPT_OP_GRANT) && (grant_slot == k[1:0]))) begin
        upd_result[LR_RPT_E_SLOT_LSB+k*LR_RPT_SLOT_W+LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W] =
            {LR_WORD_W{1'b0}};
        upd_changes = 1'b1;
      end
    end
  end

endmodule
