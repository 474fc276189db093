// Exact weighted max-min share
//
// Included inside a module body. The including module defines MDL_NALLOC.

// inputs, one class of one port over a measurement window
reg mi_member[0:MDL_NALLOC-1];
integer mi_weight[0:MDL_NALLOC-1];
longint mi_words[0:MDL_NALLOC-1];
longint mi_limit[0:MDL_NALLOC-1];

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
