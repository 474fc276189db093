// Exact weighted max-min share
//
// Included inside a module body. The including module defines MDL_NALLOC.

// inputs, one class of one port over a measurement window
reg mi_member[0:MDL_NALLOC-1];
integer mi_weight[0:MDL_NALLOC-1];
longint mi_words[0:MDL_NALLOC-1];
longint mi_limit[0:MDL_NALLOC-1];
reg mi_judged[0:MDL_NALLOC-1];

// results: every uncapped member's ideal is weight x mi_num / mi_den words
reg mi_capped[0:MDL_NALLOC-1];
longint mi_total;
longint mi_num;
longint mi_den;
integer mi_rounds;

// clear the inputs
task automatic mi_clear;
  integer i;
  begin
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      mi_member[i] = 1'b0;
      mi_weight[i] = 0;
      mi_words[i] = 0;
      mi_limit[i] = -1;
      mi_capped[i] = 1'b0;
      mi_judged[i] = 1'b0;
    end
  end
endtask

// Fill water to the level mi_num / mi_den per weight unit. A member whose limit lies below its
// level is capped at the limit, which only raises the level for the others, so the loop ends
// after at most one round per member.
task automatic mi_fill;
  integer i;
  reg changed;
  longint capped_words;
  begin
    mi_total = 0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      mi_capped[i] = 1'b0;
      if (mi_member[i] && mi_weight[i] > 0) mi_total = mi_total + mi_words[i];
    end
    mi_rounds = 0;
    changed = 1'b1;
    while (changed) begin
      changed = 1'b0;
      mi_rounds = mi_rounds + 1;

      // level of the uncapped members
      capped_words = 0;
      mi_den = 0;
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        if (mi_member[i] && mi_weight[i] > 0) begin
          if (mi_capped[i]) capped_words = capped_words + mi_limit[i];
          else mi_den = mi_den + mi_weight[i];
        end
      end
      mi_num = mi_total - capped_words;
      if (mi_num < 0) mi_num = 0;

      // cap every member whose limit is below its level
      for (i = 0; i < MDL_NALLOC; i = i + 1) begin
        if (mi_member[i] && mi_weight[i] > 0 && !mi_capped[i] && mi_limit[i] >= 0 &&
            mi_den > 0 && mi_limit[i] * mi_den < mi_weight[i] * mi_num) begin
          mi_capped[i] = 1'b1;
          changed = 1'b1;
        end
      end
    end
  end
endtask

// ideal words of a member over the window
function automatic real mi_ideal(input integer i);
  begin
    if (!mi_member[i] || mi_weight[i] == 0) mi_ideal = 0.0;
    else if (mi_capped[i]) mi_ideal = mi_limit[i];
    else if (mi_den == 0) mi_ideal = 0.0;
    else mi_ideal = (1.0 * mi_weight[i] * mi_num) / mi_den;
  end
endfunction

// relative error of an uncapped member against its ideal, signed
function automatic real mi_error(input integer i, input longint words);
  longint ideal_scaled;
  begin
    ideal_scaled = mi_weight[i] * mi_num;
    if (ideal_scaled == 0) mi_error = (words == 0) ? 0.0 : 1.0;
    else mi_error = (1.0 * (words * mi_den - ideal_scaled)) / ideal_scaled;
  end
endfunction

// Compare exactly in integers: |words - ideal| > ideal x bound_num / bound_den.
function automatic bit mi_outside(input integer i, input longint words, input integer bound_num,
                                  input integer bound_den);
  longint difference;
  longint ideal_scaled;
  begin
    ideal_scaled = mi_weight[i] * mi_num;
    difference = words * mi_den - ideal_scaled;
    if (difference < 0) difference = -difference;
    mi_outside = (difference * bound_den > ideal_scaled * bound_num);
  end
endfunction

// share verdict of a table
integer mi_v_large;
real mi_v_large_worst;
integer mi_v_small;
real mi_v_small_worst;
real mi_v_small_sum;
integer mi_v_outside;
integer mi_v_zero;
integer mi_v_zero_outside;

task automatic mi_verdict_clear;
  begin
    mi_v_large = 0;
    mi_v_outside = 0;
    mi_v_large_worst = 0.0;
    mi_v_small = 0;
    mi_v_small_worst = 0.0;
    mi_v_small_sum = 0.0;
    mi_v_zero = 0;
    mi_v_zero_outside = 0;
  end
endtask

// judge the selected members of one class, returning how many miss their bound
task automatic mi_judge(input string label, output integer outside);
  integer i;
  integer above;
  integer below;
  integer printed;
  longint ideal;
  longint difference;
  longint scale;
  real error;
  real words_off;
  real above_worst;
  real below_worst;
  real below_sum;
  begin
    outside = 0;
    above = 0;
    below = 0;
    printed = 0;
    above_worst = 0.0;
    below_worst = 0.0;
    below_sum = 0.0;
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      if (mi_member[i] && mi_judged[i] && mi_weight[i] > 0 && (mi_den > 0 || mi_capped[i])) begin

        // exact integers in 1/scale word
        scale = mi_capped[i] ? 1 : mi_den;
        ideal = mi_capped[i] ? mi_limit[i] : mi_weight[i] * mi_num;
        difference = mi_words[i] * scale - ideal;
        words_off = (1.0 * difference) / scale;
        if (ideal >= 200 * scale) begin
          above = above + 1;
          error = (ideal == 0) ? 0.0 : (1.0 * difference) / ideal;
          if (error < 0.0) error = -error;
          if (error > above_worst) above_worst = error;
          if ((difference < 0 ? -difference : difference) * 1000 > ideal * 5) begin
            outside = outside + 1;
            if (printed < 5)
              $display("  %s: allocation %0d (weight %0d%s) got %0d words against %0.3f (%0.3f%%)", label, i,
                       mi_weight[i], mi_capped[i] ? ", capped" : "", mi_words[i], (1.0 * ideal) / scale,
                       error * 100.0);
            printed = printed + 1;
          end
        end else begin
          below = below + 1;
          below_sum = below_sum + words_off;
          if ((words_off < 0.0 ? -words_off : words_off) > below_worst)
            below_worst = words_off < 0.0 ? -words_off : words_off;
          if ((difference < 0 ? -difference : difference) > scale) begin
            outside = outside + 1;
            if (printed < 5)
              $display("  %s: allocation %0d (weight %0d%s) got %0d words against %0.3f, more than one word off",
                       label, i, mi_weight[i], mi_capped[i] ? ", capped" : "", mi_words[i], (1.0 * ideal) / scale);
            printed = printed + 1;
          end
        end
      end
    end
    $display("%s: %0d class words, %0d allocations with an ideal of 200 words or more, worst %0.3f%%; %0d below 200 words, worst %0.3f words, mean signed error %0.4f words; %0d outside their bound",
             label, mi_total, above, above_worst * 100.0, below, below_worst, below > 0 ? below_sum / below : 0.0,
             outside);
    mi_v_large = mi_v_large + above;
    mi_v_small = mi_v_small + below;
    mi_v_small_sum = mi_v_small_sum + below_sum;
    if (above_worst > mi_v_large_worst) mi_v_large_worst = above_worst;
    if (below_worst > mi_v_small_worst) mi_v_small_worst = below_worst;
    mi_v_outside = mi_v_outside + outside;
  end
endtask

// A class that the rules leave no share words has an ideal of zero and may take at most 0.5% of
// the sharing words of its port.
task automatic mi_judge_zero(input string label, input longint class_words, input longint sharing_words,
                             output integer outside);
  begin
    outside = (class_words * 200 > sharing_words) ? 1 : 0;
    mi_v_zero = mi_v_zero + 1;
    mi_v_zero_outside = mi_v_zero_outside + outside;
    $display("%s: ideal zero beside a saturated non-assured allocation below its cap, %0d of %0d sharing words (%0.3f%%, at most 0.5%%)",
             label, class_words, sharing_words, sharing_words > 0 ? 100.0 * class_words / sharing_words : 0.0);
  end
endtask

// mean signed error in words of the members below 200 words
function automatic real mi_small_mean;
  mi_small_mean = (mi_v_small > 0) ? mi_v_small_sum / mi_v_small : 0.0;
endfunction

// the verdict of the table: every bound met and the mean within a tenth of a word
function automatic bit mi_verdict_met;
  mi_verdict_met = mi_v_outside == 0 && mi_v_zero_outside == 0 &&
      mi_small_mean() <= 0.1 && mi_small_mean() >= -0.1;
endfunction

// one line of figures for the table
task automatic mi_verdict_print(input string label);
  $display("%s: %0d allocations of 200 words or more, worst %0.3f%% (0.5%%); %0d below 200 words, worst %0.3f words (1), mean signed error %0.4f words (0.1); %0d outside their bound; %0d classes of ideal zero, %0d over 0.5%%",
           label, mi_v_large, mi_v_large_worst * 100.0, mi_v_small, mi_v_small_worst, mi_small_mean(),
           mi_v_outside, mi_v_zero, mi_v_zero_outside);
endtask

// Add the headroom of the judged members below their caps to a port's figure. A member without a
// cap has unbounded headroom, which is held as -1 from then on.
task automatic mi_headroom_add(inout longint headroom, inout integer judged);
  integer i;
  begin
    for (i = 0; i < MDL_NALLOC; i = i + 1) begin
      if (mi_member[i] && mi_judged[i] && mi_weight[i] > 0) begin
        judged = judged + 1;
        if (mi_limit[i] < 0) headroom = -1;
        else if (headroom >= 0 && mi_limit[i] > mi_words[i]) headroom = headroom + mi_limit[i] - mi_words[i];
      end
    end
  end
endtask

// Charge the unused words up to the headroom. With no judged member there is no headroom to
// form, so every unused word is charged.
function automatic longint mi_unused_charge(input longint unused, input longint headroom, input integer judged);
  begin
    if (judged == 0 || headroom < 0 || unused < headroom) mi_unused_charge = unused;
    else mi_unused_charge = headroom;
  end
endfunction

// one line of the unused words of a port: unused, headroom, charged and class words
task automatic mi_unused_print(input string label, input longint unused, input longint headroom,
                               input integer judged, input longint class_words);
  longint charged;
  string headroom_text;
  begin
    charged = mi_unused_charge(unused, headroom, judged);
    if (judged == 0) begin
      headroom_text = "not formed";
      $display("%s: no saturated sharing allocation judged, so no headroom is formed and every unused word is charged",
               label);
    end else if (headroom < 0) begin
      headroom_text = "unbounded";
    end else begin
      headroom_text = $sformatf("%0d words", headroom);
    end
    $display("%s: unused %0d words, headroom %s, charged %0d words, class words %0d (%0.3f%% charged, below 1%%)",
             label, unused, headroom_text, charged, class_words,
             class_words > 0 ? 100.0 * charged / class_words : 0.0);
  end
endtask
