// Model-only share harness
module lr_model_share_tb;

`include "lr_defs.vh"
`include "lr_tb_check.svh"

`ifdef LR_TB_SMALL
  localparam integer MDL_NALLOC = 64;
  localparam integer MDL_NONU = 16;
  localparam integer MDL_NGRANT = 64;
  localparam integer MDL_NBURST = 32;
  localparam integer NPORT = 2;
`else
  localparam integer MDL_NALLOC = 1024;
  localparam integer MDL_NONU = 256;
  localparam integer MDL_NGRANT = 512;
  localparam integer MDL_NBURST = 256;
  localparam integer NPORT = 4;
`endif
  localparam integer NALLOC = MDL_NALLOC;
  localparam integer NONU = MDL_NONU;

`include "lr_model_asg.svh"
`include "lr_model_bpl.svh"
`include "lr_model_adm.svh"
`include "lr_model_ideal.svh"

  localparam integer ROLE_IDLE = 0;
  localparam integer ROLE_LIMITED = 1;
  localparam integer ROLE_SATURATED = 2;
  localparam integer ROLE_ON_OFF = 3;
  localparam integer ROLE_SWING = 4;
  localparam integer ROLE_OTHER = 5;
  localparam integer MODE_IDLE = 0;
  localparam integer MODE_SATURATED = 1;
  localparam integer MODE_ON_OFF = 2;
  localparam integer MODE_REFILL = 3;
  localparam integer SATURATED_RATE = 1 << 20;
  localparam integer OCC_MAX = (1 << LR_OCC_W) - 1;
  localparam integer RECORDS = 8192;
  localparam integer MARKS = 16;

  // options
  string table_name;
  integer seed;
  integer dba;
  integer capped_percent;
  integer frame_cycles;
  integer co_offset;
  integer report_delay;
  integer warm;
  integer share_rounds;
  integer direct_demand;
  integer all_members;
  integer align_window;
  integer first_frame;
  integer trace;
  integer trace_alloc;
  integer poll_interval;
  integer onu_group;
  integer window_shift;
  integer capacity_option;
  integer count_option;
  reg [31:0] rng;

  // tables of every port, drawn in the order of the top-level tests
  reg [LR_CFG_W-1:0] table_cfg[0:NPORT*NALLOC-1];
  reg [LR_CFG_W-1:0] commit_cfg[0:NPORT*NALLOC-1];
  reg [LR_PCFG_W-1:0] table_pcfg[0:NPORT-1];
  integer share_role[0:NPORT*NALLOC-1];
  integer traffic_mode[0:NPORT*NALLOC-1];
  integer traffic_rate[0:NPORT*NALLOC-1];
  integer traffic_from[0:NPORT*NALLOC-1];
  integer traffic_until[0:NPORT*NALLOC-1];
  integer traffic_burst[0:NPORT*NALLOC-1];
  reg port_on[0:NPORT-1];
  integer commit_frame;
  integer window_every;
  integer window_start;
  integer window_length;
  integer window_alloc;
  integer swing_frames;
  integer swing_onus;

  // traffic and report table of the port under test
  integer queue_words[0:NALLOC-1];
  reg traffic_on[0:NALLOC-1];
  longint drained[0:NALLOC-1];
  integer rt_occ[0:NALLOC-1];
  integer rt_stamp[0:NALLOC-1];
  integer rt_hold[0:NALLOC-1];
  reg rt_hvalid[0:4*NALLOC-1];
  integer rt_hframe[0:4*NALLOC-1];
  integer rt_hwords[0:4*NALLOC-1];
  integer rt_v;
  reg rt_v_valid;
  integer snap_occ[0:NALLOC-1];
  integer snap_stamp[0:NALLOC-1];
  integer snap_hold[0:NALLOC-1];
  reg [31:0] up_rng;

  // status records in flight, by transfer cycle
  longint rec_time[0:RECORDS-1];
  integer rec_alloc[0:RECORDS-1];
  integer rec_occ[0:RECORDS-1];
  integer rec_tag[0:RECORDS-1];
  longint rec_mark[0:RECORDS-1];
  integer rec_head;
  integer rec_tail;
  longint rec_last;

  // reports of demand-limited queues waiting to be served
  longint mark_words[0:NALLOC*MARKS-1];
  integer mark_seen[0:NALLOC*MARKS-1];
  integer mark_head[0:NALLOC-1];
  integer mark_tail[0:NALLOC-1];
  integer marks_dropped;

  // their latency per class, 0 non-assured and 1 best effort
  integer latency_worst[0:1];
  integer latency_worst_index[0:1];
  integer latency_bound[0:1];
  integer latency_outside[0:1];
  integer latency_count[0:1];

  // map of the next frame, as planned
  reg [LR_ME_W-1:0] next_map[0:MP_MAXD-1];
  integer next_len;
  integer next_frame;

  // window figures
  longint window_words[0:NALLOC-1];
  longint window_poll[0:NALLOC-1];
  integer window_maps;
  integer window_first;
  integer period_low;
  integer period_high;
  reg measuring;

  // verdict of the table
  integer total_outside;
  reg class_na_open;
  reg class_be_zero;
  longint class_be_words;
  longint class_na_words;
  integer latency_total_outside;
  integer latency_total_worst;
  integer latency_total_count;
  integer period_summary;
  reg static_table;
  reg small_capacity;

  // round figures of the window
  longint round_class_words;
  longint round_unused;
  longint port_headroom;
  integer port_judged;
  integer laps_unended;
  integer rounds_seen;
  integer deficits_at_bound;
  integer model_faults;
  integer total_faults;
  longint total_class_words;
  longint total_unused;
  longint total_charged;
  integer total_unended;
  integer total_rounds;
  integer total_at_bound;

  // table of the full_credit test: index, ONU, profile and fixed rate, or index, ONU, profile, maximum and weight
  integer full_fixed[0:39] = '{
      171, 207, 0, 17, 193, 202, 3, 28, 274, 8, 3, 2, 308, 202, 3, 19, 551, 104, 1, 20, 557, 117, 1, 4,
      646, 1, 1, 29, 651, 95, 3, 13, 686, 176, 3, 30, 1010, 2, 1, 30
  };
  integer full_na[0:499] = '{
      0, 73, 0, 48, 242, 38, 118, 3, 39, 146, 52, 132, 1, 50, 232, 67, 64, 0, 51, 97, 78, 83, 0, 60, 214, 81, 213, 2, 49, 85,
      87, 186, 3, 18, 48, 95, 96, 0, 6, 73, 106, 185, 1, 27, 27, 126, 230, 0, 24, 74, 140, 133, 1, 11, 165, 161, 28, 2, 37, 129,
      176, 49, 2, 53, 154, 177, 180, 3, 19, 69, 178, 104, 1, 56, 193, 196, 51, 1, 37, 105, 198, 150, 3, 21, 127, 204, 218, 0, 46, 220,
      209, 134, 0, 24, 94, 211, 201, 3, 32, 89, 216, 137, 1, 38, 200, 240, 21, 2, 44, 92, 241, 196, 3, 19, 74, 249, 14, 1, 55, 237,
      263, 57, 0, 23, 97, 267, 161, 1, 23, 147, 268, 42, 1, 7, 207, 269, 236, 2, 32, 142, 270, 171, 1, 8, 79, 286, 12, 3, 11, 142,
      291, 243, 2, 42, 191, 318, 196, 3, 42, 34, 355, 230, 0, 35, 57, 389, 66, 0, 55, 141, 394, 81, 1, 52, 166, 406, 51, 1, 35, 61,
      407, 125, 0, 53, 210, 411, 147, 3, 33, 105, 413, 120, 1, 17, 130, 422, 2, 1, 2, 11, 427, 113, 3, 24, 169, 437, 34, 0, 31, 92,
      442, 89, 3, 31, 118, 462, 166, 3, 1, 243, 472, 120, 1, 9, 18, 474, 128, 3, 1, 212, 485, 52, 0, 35, 142, 497, 182, 0, 60, 77,
      498, 160, 2, 42, 72, 502, 86, 0, 41, 168, 503, 22, 2, 30, 53, 505, 144, 1, 38, 41, 509, 236, 2, 5, 112, 537, 184, 0, 23, 241,
      568, 198, 2, 43, 31, 571, 2, 1, 29, 114, 580, 49, 2, 58, 79, 582, 5, 3, 13, 212, 589, 95, 3, 44, 79, 592, 85, 3, 13, 30,
      628, 16, 0, 36, 11, 644, 116, 0, 36, 140, 661, 176, 3, 51, 175, 665, 126, 1, 13, 164, 670, 224, 2, 28, 118, 711, 85, 3, 50, 64,
      719, 175, 3, 27, 161, 736, 224, 2, 48, 199, 740, 214, 1, 11, 241, 741, 246, 2, 25, 219, 747, 180, 3, 60, 51, 752, 241, 3, 50, 201,
      776, 244, 3, 16, 209, 785, 105, 2, 39, 217, 793, 238, 1, 19, 227, 798, 197, 2, 8, 230, 802, 131, 3, 53, 48, 815, 71, 0, 27, 166,
      820, 20, 3, 17, 79, 827, 9, 2, 17, 71, 830, 212, 0, 56, 79, 845, 70, 2, 19, 164, 849, 47, 1, 9, 134, 852, 84, 1, 45, 77,
      871, 245, 0, 18, 17, 879, 133, 1, 60, 105, 880, 116, 0, 50, 88, 894, 253, 0, 18, 211, 906, 239, 2, 44, 239, 910, 236, 2, 25, 248,
      911, 139, 3, 26, 130, 919, 44, 2, 21, 220, 925, 41, 2, 28, 1, 937, 161, 1, 31, 204, 942, 105, 2, 32, 116, 952, 102, 0, 29, 75,
      988, 67, 0, 57, 255, 1006, 124, 0, 36, 159, 1021, 6, 1, 31, 253, 1022, 155, 3, 12, 148
  };
  integer full_be[0:499] = '{
      14, 24, 2, 50, 251, 15, 233, 2, 19, 124, 20, 102, 0, 31, 78, 22, 66, 0, 6, 235, 25, 222, 2, 32, 104, 27, 176, 3, 46, 98,
      33, 43, 1, 7, 105, 49, 216, 3, 43, 207, 51, 4, 1, 48, 2, 77, 84, 1, 1, 229, 115, 34, 0, 34, 181, 136, 156, 2, 4, 111,
      147, 245, 0, 36, 113, 187, 190, 2, 35, 147, 189, 186, 3, 22, 198, 197, 32, 3, 44, 107, 206, 17, 2, 13, 76, 214, 233, 2, 2, 37,
      232, 45, 3, 20, 179, 260, 136, 2, 28, 94, 273, 83, 0, 50, 163, 292, 3, 1, 45, 101, 310, 179, 0, 32, 153, 315, 179, 0, 40, 89,
      319, 121, 2, 58, 4, 320, 241, 3, 25, 235, 325, 218, 0, 4, 48, 348, 210, 0, 13, 92, 354, 81, 1, 32, 223, 363, 96, 0, 55, 68,
      366, 176, 3, 30, 51, 369, 181, 3, 48, 136, 370, 65, 2, 26, 174, 379, 83, 0, 2, 191, 383, 47, 1, 5, 17, 384, 191, 1, 41, 33,
      400, 144, 1, 59, 104, 415, 243, 2, 30, 64, 420, 77, 1, 51, 177, 426, 246, 2, 37, 196, 430, 150, 3, 1, 249, 435, 83, 0, 7, 40,
      447, 139, 3, 14, 141, 468, 201, 3, 52, 119, 482, 5, 3, 48, 123, 484, 41, 2, 35, 116, 488, 137, 1, 2, 59, 490, 9, 2, 17, 227,
      492, 87, 2, 25, 192, 496, 49, 2, 57, 222, 499, 146, 3, 39, 135, 504, 183, 1, 9, 75, 519, 123, 0, 10, 174, 525, 184, 0, 18, 105,
      546, 71, 0, 25, 220, 565, 178, 2, 48, 211, 577, 212, 0, 26, 85, 590, 1, 1, 34, 114, 595, 232, 3, 33, 80, 611, 131, 3, 4, 235,
      615, 85, 3, 33, 151, 625, 19, 1, 53, 92, 631, 227, 2, 52, 170, 645, 225, 3, 40, 131, 655, 153, 1, 25, 186, 675, 130, 1, 20, 7,
      677, 110, 1, 46, 125, 678, 219, 0, 17, 19, 682, 162, 2, 3, 70, 685, 96, 0, 18, 10, 700, 136, 2, 58, 109, 703, 127, 2, 32, 188,
      716, 220, 0, 41, 110, 735, 85, 3, 36, 61, 748, 185, 1, 44, 6, 770, 137, 1, 8, 102, 774, 205, 1, 21, 250, 781, 149, 3, 11, 65,
      788, 251, 3, 51, 27, 795, 250, 1, 55, 38, 796, 90, 1, 32, 200, 821, 253, 0, 27, 247, 843, 78, 3, 21, 73, 847, 225, 3, 22, 95,
      866, 170, 3, 30, 250, 867, 39, 2, 24, 86, 870, 82, 0, 57, 30, 878, 144, 1, 15, 183, 881, 233, 2, 19, 38, 882, 164, 3, 2, 146,
      913, 220, 0, 57, 132, 928, 239, 2, 54, 70, 964, 39, 2, 43, 116, 967, 107, 2, 4, 166, 984, 108, 2, 30, 16, 985, 219, 0, 54, 168,
      999, 10, 3, 37, 147, 1008, 58, 2, 33, 233, 1016, 61, 0, 6, 81, 1019, 134, 0, 43, 243
  };

  // draw a number below a bound, as the top-level testbench does
  function automatic integer draw(input integer bound);
    begin
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 17);
      rng = rng ^ (rng << 5);
      draw = (bound <= 1) ? 0 : (rng % bound);
    end
  endfunction

  // draw of the upstream framer of the port under test
  function automatic integer up_draw(input integer bound);
    begin
      up_rng = up_rng ^ (up_rng << 13);
      up_rng = up_rng ^ (up_rng >> 17);
      up_rng = up_rng ^ (up_rng << 5);
      up_draw = (bound <= 1) ? 0 : (up_rng % bound);
    end
  endfunction

  // port registers of the top-level tests: overheads 14, 7, 32 and 4 words
  task automatic set_port(input integer p, input integer capacity, input integer dba_cycle,
                          input integer aging, input integer holdover);
    reg [LR_PCFG_W-1:0] pcfg;
    begin
      pcfg = {LR_PCFG_W{1'b0}};
      pcfg[LR_PCFG_CAP_LSB+:16] = capacity;
      pcfg[LR_PCFG_DBA_LSB+:4] = dba_cycle;
      pcfg[LR_PCFG_PROF_LSB+0*LR_PCFG_PROF_W+:24] = {8'd2, 8'd8, 8'd4};
      pcfg[LR_PCFG_PROF_LSB+1*LR_PCFG_PROF_W+:24] = {8'd1, 8'd4, 8'd2};
      pcfg[LR_PCFG_PROF_LSB+2*LR_PCFG_PROF_W+:24] = {8'd4, 8'd20, 8'd8};
      pcfg[LR_PCFG_PROF_LSB+3*LR_PCFG_PROF_W+:24] = {8'd1, 8'd2, 8'd1};
      pcfg[LR_PCFG_AGING_LSB+:16] = aging;
      pcfg[LR_PCFG_HOLD_LSB+:8] = holdover;
      table_pcfg[p] = pcfg;
      port_on[p] = 1'b1;
    end
  endtask

  // profile of the unit testbench of lr_asg
  task automatic set_profile(input integer p, input integer prof, input integer guard, input integer preamble,
                             input integer delimiter);
    begin
      table_pcfg[p][LR_PCFG_PROF_LSB+prof*LR_PCFG_PROF_W+LR_PROF_GUARD_LSB+:8] = guard;
      table_pcfg[p][LR_PCFG_PROF_LSB+prof*LR_PCFG_PROF_W+LR_PROF_PRE_LSB+:8] = preamble;
      table_pcfg[p][LR_PCFG_PROF_LSB+prof*LR_PCFG_PROF_W+LR_PROF_DELIM_LSB+:8] = delimiter;
    end
  endtask

  function automatic [31:0] ctrl_word(input integer class_code, input integer monitored, input integer onu,
                                      input integer prof, input integer spread, input integer weight,
                                      input integer poll);
    reg [31:0] word;
    begin
      word = 32'd1;
      word[LR_CFG_CLASS_LSB+:LR_CLASS_W] = class_code;
      word[LR_CFG_TM] = monitored[0];
      word[LR_CFG_ONU_LSB+:LR_ONU_W] = onu;
      word[LR_CFG_PROF_LSB+:LR_PROF_W] = prof;
      word[LR_CFG_SPREAD_LSB+:LR_SPREAD_W] = spread;
      word[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = weight;
      word[LR_CFG_POLL_LSB+:LR_POLL_W] = poll;
      ctrl_word = word;
    end
  endfunction

  task automatic write_entry(input integer p, input integer i, input [31:0] ctrl, input integer fixed,
                             input integer assured, input integer maximum);
    reg [LR_CFG_W-1:0] entry;
    begin
      entry = {LR_CFG_W{1'b0}};
      entry[31:0] = ctrl;
      entry[LR_CFG_FIXED_LSB+:LR_WORD_W] = fixed;
      entry[LR_CFG_ASSURED_LSB+:LR_WORD_W] = assured;
      entry[LR_CFG_MAX_LSB+:LR_WORD_W] = maximum;
      table_cfg[p*NALLOC+i] = entry;
      commit_cfg[p*NALLOC+i] = entry;
    end
  endtask

  task automatic set_traffic(input integer p, input integer i, input integer role, input integer mode,
                             input integer rate);
    begin
      share_role[p*NALLOC+i] = role;
      traffic_mode[p*NALLOC+i] = mode;
      traffic_rate[p*NALLOC+i] = rate;
    end
  endtask

  // Limit the direct demand of an allocation to the frames from first_frame + from to first_frame + stop
  // (none when stop is below 0), with a burst of words that the queue takes once at the start.
  task automatic set_schedule(input integer p, input integer i, input integer from, input integer stop,
                              input integer burst);
    begin
      traffic_from[p*NALLOC+i] = from;
      traffic_until[p*NALLOC+i] = stop;
      traffic_burst[p*NALLOC+i] = burst;
    end
  endtask

  // Draw a table of sharing allocations with random weights and roles, with the draws of the
  // top-level share tests in their order.
  task automatic share_table(input integer p, input integer dba_cycle, input integer na_percent,
                             input integer limited_role, input bit na_limited, input integer capacity);
    integer i;
    integer per_onu;
    integer class_code;
    integer weight[0:NALLOC-1];
    integer role;
    integer active_weight;
    integer rate;
    integer maximum;
    real level;
    begin
      per_onu = NALLOC / NONU;
      set_port(p, capacity, dba_cycle, 1000, 10);
      active_weight = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        weight[i] = 1 + draw(255);
        role = draw(3);
        share_role[p*NALLOC+i] = (role == 0) ? ROLE_IDLE : ((role == 1) ? limited_role : ROLE_SATURATED);
        if (share_role[p*NALLOC+i] != ROLE_IDLE) active_weight = active_weight + weight[i];
      end
      level = (capacity - 2000.0) / active_weight;
      for (i = 0; i < NALLOC; i = i + 1) begin
        class_code = (draw(100) < na_percent) ? 2 : 3;
        rate = $rtoi(level * weight[i] / 2.0);
        if (class_code == 2 && na_limited && share_role[p*NALLOC+i] != ROLE_IDLE) begin
          share_role[p*NALLOC+i] = limited_role;
          if (rate < 1) rate = 1;
        end
        if (share_role[p*NALLOC+i] != ROLE_SATURATED && share_role[p*NALLOC+i] != ROLE_IDLE && rate < 1)
          share_role[p*NALLOC+i] = ROLE_SATURATED;
        maximum = 38880;
        if (capped_percent > 0 && share_role[p*NALLOC+i] == ROLE_SATURATED && draw(100) < capped_percent) begin
          maximum = rate;
          if (maximum < 1) maximum = 1;
        end
        write_entry(p, i, ctrl_word(class_code, 0, i / per_onu, 1, 0, weight[i], 8), 0, 0, maximum);
        case (share_role[p*NALLOC+i])
          ROLE_IDLE: set_traffic(p, i, ROLE_IDLE, MODE_IDLE, 0);
          ROLE_SATURATED: set_traffic(p, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          ROLE_ON_OFF: set_traffic(p, i, ROLE_ON_OFF, MODE_ON_OFF, rate);
          default: set_traffic(p, i, ROLE_LIMITED, MODE_SATURATED, rate);
        endcase
      end
      $display("port %0d: random weights, DBA cycle %0d frames, about %0d%% non-assured, even-split level %0.3f words per weight, %0d%% of the saturated held to a maximum rate",
               p, dba_cycle, na_percent, level, capped_percent);
    end
  endtask

  // saturated table of one class, with the weights that a function of the index or the draw gives
  task automatic saturated_table(input integer p, input integer dba_cycle, input integer class_code,
                                 input integer kind, input integer maximum);
    integer i;
    integer weight;
    integer weight_sum;
    begin
      set_port(p, 38000, dba_cycle, 1000, 10);
      weight_sum = 0;
      for (i = 0; i < NALLOC; i = i + 1) begin
        case (kind)
          0: weight = (i < NALLOC / 2) ? 10 : 1;
          1: weight = i % 8 + 1;
          2: weight = 1 + draw(255);
          default: weight = (i % 2 == 1) ? 1 : 1 + draw(255);
        endcase
        weight_sum = weight_sum + weight;
        write_entry(p, i, ctrl_word(class_code, 0, i / 4, 1, 0, weight, 8), 0, 0, maximum);
        set_traffic(p, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
      end
      $display("port %0d: %0d saturated allocations of class %0d, weight sum %0d, maximum %0d, DBA cycle %0d",
               p, NALLOC, class_code, weight_sum, maximum, dba_cycle);
    end
  endtask

  // Tables of the unit tests of lr_asg, whose demand goes straight into the job as those tests write
  // it. The random draws are those of the unit test in the same simulator.
  task automatic asg_table(input integer mix, input integer asg_seed);
    integer i;
    integer weight[0:NALLOC-1];
    integer kind[0:NALLOC-1];
    real active_weight;
    real fair;
    begin
      set_port(0, 38880, 1, 1000, 10);
      table_pcfg[0][LR_PCFG_PROF_LSB+:4*LR_PCFG_PROF_W] = {4 * LR_PCFG_PROF_W{1'b0}};
      direct_demand = 1;
      if (mix < 0) begin
        set_profile(0, 0, 20, 20, 20);
        for (i = 0; i < NALLOC; i = i + 1) begin
          write_entry(0, i, ctrl_word(3, 0, i % 256, 0, 0, (i < 512) ? 10 : 1, 0), 0, 0, 65535);
          set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
        end
      end else begin
        void'($urandom(asg_seed));
        set_profile(0, 0, 4, 3, 3);
        active_weight = 0.0;
        for (i = 0; i < NALLOC; i = i + 1) begin
          weight[i] = 1 + $urandom_range(254);
          kind[i] = (mix != 0) ? $urandom_range(2) : 0;
          write_entry(0, i, ctrl_word(3, 0, i / 4, 0, 0, weight[i], 0), 0, 0, 65535);
          if (kind[i] != 1) active_weight = active_weight + weight[i];
        end
        fair = (38880.0 - 2560.0) / active_weight;
        for (i = 0; i < NALLOC; i = i + 1) begin
          if (kind[i] == 0) set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          else if (kind[i] == 1) set_traffic(0, i, ROLE_IDLE, MODE_IDLE, 0);
          else set_traffic(0, i, ROLE_LIMITED, MODE_SATURATED,
                           $rtoi(fair * weight[i] * (10 + $urandom_range(50)) / 100.0));
        end
      end
    end
  endtask

  // words of a weight's share of about 36,000 words a frame, times a factor
  function automatic integer share_words(input integer weight, input integer weight_sum, input real factor);
    share_words = $rtoi(36000.0 * weight * factor / weight_sum);
  endfunction

  // build the named table
  task automatic build_table;
    integer i;
    integer k;
    integer onu;
    integer p;
    integer weight;
    integer weight_sum;
    integer heavy;
    integer maximum;
    integer maximum_sum;
    integer count;
    integer index;
    integer index_sum;
    reg taken[0:NALLOC-1];
    begin
      for (i = 0; i < NPORT * NALLOC; i = i + 1) begin
        table_cfg[i] = {LR_CFG_W{1'b0}};
        commit_cfg[i] = {LR_CFG_W{1'b0}};
        share_role[i] = ROLE_OTHER;
        traffic_mode[i] = MODE_IDLE;
        traffic_rate[i] = 0;
        traffic_from[i] = 0;
        traffic_until[i] = -1;
        traffic_burst[i] = 0;
      end
      for (p = 0; p < NPORT; p = p + 1) begin
        port_on[p] = 1'b0;
        table_pcfg[p] = {LR_PCFG_W{1'b0}};
      end
      commit_frame = -1;
      window_every = 0;
      swing_frames = 0;
      all_members = 0;
      direct_demand = 0;
      static_table = 1'b1;
      small_capacity = 1'b0;
      align_window = 1;
      first_frame = 64;

      // the strobe phases that the top-level tests draw before their tables
      if (table_name == "fair_share" || table_name == "fair_share_random") begin
        frame_cycles = 50000;
        co_offset = 46000;
        for (p = 0; p < NPORT; p = p + 1) void'(draw(frame_cycles));
      end

      if (table_name == "fair_share") begin
        all_members = 1;
        align_window = 0;
        saturated_table(0, 1, 3, 0, 38880);
        saturated_table(1, 1, 2, 1, 38880);
      end else if (table_name == "fair_share_random") begin
        all_members = 1;
        align_window = 0;
        saturated_table(2, 1, 3, 2, 38880);
      end else if (table_name == "share_mixed") begin
        void'(draw(frame_cycles));
        share_table(3, dba, 0, ROLE_LIMITED, 1'b0, 38000);
      end else if (table_name == "share_classes") begin
        void'(draw(frame_cycles));
        void'(draw(frame_cycles));
        share_table(0, 1, 30, ROLE_LIMITED, 1'b1, 38000);
        share_table(1, 1, 50, ROLE_LIMITED, 1'b0, 38000);
      end else if (table_name == "share_on_off") begin
        void'(draw(frame_cycles));
        static_table = 1'b0;
        share_table(3, 1, 0, ROLE_ON_OFF, 1'b0, 38000);
      end else if (table_name == "asg_share") begin
        warm = 8;
        align_window = 0;
        all_members = 1;
        first_frame = 1;
        asg_table(-1, 0);
      end else if (table_name == "asg_share_random") begin
        first_frame = 1;
        asg_table(0, seed);
        align_window = 0;
      end else if (table_name == "asg_share_mixed") begin
        first_frame = 1;
        asg_table(1, seed);
        align_window = 0;

      // a 10-word cap on a heavy non-assured allocation beside caps and demand-limited queues
      end else if (table_name == "capped_limited") begin
        share_table(0, dba, 30, ROLE_LIMITED, 1'b1, 38000);
        write_entry(0, 0, ctrl_word(2, 0, 0, 1, 0, 200, 8), 0, 0, 10);
        set_traffic(0, 0, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);

      // a 200-word maximum above every share, random weights
      end else if (table_name == "max_above") begin
        saturated_table(0, dba, 3, 2, 200);

      // weight 1 on every odd index
      end else if (table_name == "weight_one") begin
        saturated_table(0, dba, 3, 3, 38880);

      // 448 fixed grants and 576 sharing allocations of weight 1, one raised to 255 by a commit. The poll
      // interval is 64 frames unless a plusarg sets it, because a poll that comes due before the next
      // round takes a descriptor that the lap needs.
      end else if (table_name == "heavy") begin
        set_port(0, 38000, dba, 1000, 10);
        for (i = 0; i < 448; i = i + 1) write_entry(0, i, ctrl_word(0, 0, i / 2, 1, 0, 0, 0), 20, 0, 20);
        for (i = 448; i < NALLOC; i = i + 1) begin
          write_entry(0, i, ctrl_word(3, 0, (i - 448) % 224, 1, 0, 1, poll_interval), 0, 0, 38880);
          set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
        end
        heavy = 448 + 100;
        commit_cfg[heavy][LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] = 255;
        commit_frame = 12;

      // Each of 128 ONUs holds two capped and two demand-limited non-assured allocations and four saturated
      // best-effort ones. With +onu_group=4 each of 256 ONUs holds one, one and two, and the every-frame
      // grants alone need every burst of the map.
      end else if (table_name == "mixed_onu") begin
        set_port(0, 38000, dba, 1000, 10);
        for (i = 0; i < NALLOC; i = i + 1) begin
          weight = 1 + draw(255);
          if (i % onu_group < onu_group / 4) begin
            write_entry(0, i, ctrl_word(2, 0, i / onu_group, 1, 0, weight, 8), 0, 0, 5);
            set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          end else if (i % onu_group < onu_group / 2) begin
            write_entry(0, i, ctrl_word(2, 0, i / onu_group, 1, 0, weight, 8), 0, 0, 38880);
            set_traffic(0, i, ROLE_LIMITED, MODE_SATURATED, 1 + draw(8));
          end else begin
            write_entry(0, i, ctrl_word(3, 0, i / onu_group, 1, 0, weight, 8), 0, 0, 38880);
            set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          end
        end

      // a quarter held to a maximum between the share of a frame and the credit of a round of 4
      end else if (table_name == "cap_between") begin
        saturated_table(0, dba, 3, 2, 38880);
        weight_sum = 0;
        for (i = 0; i < NALLOC; i = i + 1) weight_sum = weight_sum + table_cfg[i][LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W];
        for (i = 0; i < NALLOC; i = i + 4) begin
          weight = table_cfg[i][LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W];
          write_entry(0, i, ctrl_word(3, 0, i / 4, 1, 0, weight, 8), 0, 0,
                      1 + share_words(weight, weight_sum, 1.5 + draw(200) / 100.0));
        end

      // four non-assured allocations of weight 100, each fed 5,000 words a frame, beside saturated best effort
      end else if (table_name == "heavy_na") begin
        saturated_table(0, dba, 3, 2, 38880);
        for (i = 0; i < 4; i = i + 1) begin
          write_entry(0, i * 256, ctrl_word(2, 0, i * 64, 1, 0, 100, 8), 0, 0, 12000);
          set_traffic(0, i * 256, ROLE_LIMITED, MODE_SATURATED, 5000);
        end

      // a ranging window of 10,000 words every 16 frames, outside a capacity of 28,000 words
      end else if (table_name == "ranging") begin
        share_table(0, dba, 0, ROLE_LIMITED, 1'b0, 28000);
        static_table = 1'b0;
        window_every = 16;
        window_start = 12000;
        window_length = 10000;
        window_alloc = 1023;
        write_entry(0, 1023, ctrl_word(0, 0, 255, 1, 0, 0, 0), 4, 0, 4);
        set_traffic(0, 1023, ROLE_OTHER, MODE_IDLE, 0);

      // three quarters of the ONUs off and on again every 32 frames, so that the period swings
      end else if (table_name == "period_swing") begin
        saturated_table(0, dba, 3, 2, 38880);
        for (i = 0; i < NALLOC; i = i + 1) if (i / 4 >= 64) share_role[i] = ROLE_SWING;
        swing_frames = 32;
        static_table = 1'b0;
        swing_onus = 64;

      // assured allocations with on-off traffic beside saturated best effort
      end else if (table_name == "assured_on_off") begin
        static_table = 1'b0;
        saturated_table(0, dba, 3, 2, 38880);
        for (i = 0; i < NALLOC; i = i + 8) begin
          write_entry(0, i, ctrl_word(1, 0, i / 4, 1, 0, 0, 4), 0, 150, 150);
          set_traffic(0, i, ROLE_OTHER, MODE_ON_OFF, 150);
        end

      // one non-assured allocation of weight 1 beside 1,023 best-effort ones
      end else if (table_name == "small_weight") begin
        saturated_table(0, dba, 3, 2, 38880);
        write_entry(0, 0, ctrl_word(2, 0, 0, 1, 0, 1, 8), 0, 0, 38880);

      // Three best-effort allocations at 3,000 words. Allocation 0 of weight 1 reports 30,000 words and,
      // three frames later, 0. Then allocation 1 of weight 100 reports 60,000 once and allocation 2 of
      // weight 100 on the same ONU 20,000 before every job.
      end else if (table_name == "starve") begin
        small_capacity = 1'b1;
        set_port(0, 3000, 1, 1000, 10);
        direct_demand = 1;
        write_entry(0, 0, ctrl_word(3, 0, 0, 1, 0, 1, 0), 0, 0, 38880);
        write_entry(0, 1, ctrl_word(3, 0, 1, 1, 0, 100, 0), 0, 0, 38880);
        write_entry(0, 2, ctrl_word(3, 0, 1, 1, 0, 100, 0), 0, 0, 38880);
        set_traffic(0, 0, ROLE_LIMITED, MODE_SATURATED, 0);
        set_schedule(0, 0, 0, 3, 30000);
        set_traffic(0, 1, ROLE_LIMITED, MODE_SATURATED, 0);
        set_schedule(0, 1, 3, -1, 60000);
        set_traffic(0, 2, ROLE_SATURATED, MODE_REFILL, 20000);
        set_schedule(0, 2, 3, -1, 0);

      // 80 saturated non-assured allocations of maxima 10 to 60 words at 2,000 words, of which only
      // allocation 0, of weight 1, reports for the first three frames
      end else if (table_name == "stale_quantum") begin
        small_capacity = 1'b1;
        set_port(0, 2000, dba, 1000, 10);
        direct_demand = 1;
        for (i = 0; i < 80; i = i + 1) begin
          weight = (i == 0) ? 1 : 1 + draw(255);
          write_entry(0, i, ctrl_word(2, 0, i % NONU, 1, 0, weight, 0), 0, 0, 10 + draw(51));
          set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          if (i > 0) set_schedule(0, i, 3, -1, 0);
        end

      // 100 saturated non-assured allocations of random weight and maxima of 1 to 120 words, at a capacity
      // from 3,000 words up to the sum of the maxima, so that the maxima add up to more than the class gets
      end else if (table_name == "cap_dba") begin
        small_capacity = 1'b1;
        set_port(0, 38000, dba, 1000, 10);
        direct_demand = 1;
        maximum_sum = 0;
        for (i = 0; i < 100; i = i + 1) begin
          weight = 1 + draw(255);
          maximum = 1 + draw(120);
          maximum_sum = maximum_sum + maximum;
          write_entry(0, i, ctrl_word(2, 0, i % NONU, 1, 0, weight, 0), 0, 0, maximum);
          set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
        end
        table_pcfg[0][LR_PCFG_CAP_LSB+:16] = (capacity_option > 0) ? capacity_option :
            3000 + draw(maximum_sum - 3000);
        $display("port 0: CAPACITY %0d words, DBA cycle %0d", table_pcfg[0][LR_PCFG_CAP_LSB+:16], dba);

      // Limits that fail: 10 fixed allocations, 100 saturated non-assured allocations whose maxima add up
      // to 3,130 words and 100 saturated best-effort ones, with weights and maxima that follow the index.
      end else if (table_name == "unfit") begin
        direct_demand = 1;
        set_port(0, (capacity_option > 0) ? capacity_option : 5513, dba, 65535, 255);
        for (i = 0; i < 10; i = i + 1)
          write_entry(0, i, ctrl_word(0, 0, 7 * i + 1, (7 * i + 1) % 4, 0, 0, 0), 1 + (11 * i) % 30, 0, 100);
        for (k = 0; k < 100; k = k + 1) begin
          onu = (53 * k + 3) % 256;
          write_entry(0, 10 + k, ctrl_word(2, 0, onu, onu % 4, 0, 1 + (37 * k) % 255, 0), 0, 0, 1 + (29 * k) % 60);
          set_traffic(0, 10 + k, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          onu = (101 * k + 5) % 256;
          write_entry(0, 110 + k, ctrl_word(3, 0, onu, onu % 4, 0, 1 + (91 * k) % 255, 0), 0, 0, 1 + (23 * k) % 60);
          set_traffic(0, 110 + k, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
        end

      // Best effort whose weights add up to more than 256 times the words of a round: every allocation of
      // the build, at most 400, of weight 255, four to an ONU of profile 3
      end else if (table_name == "remainder") begin
        direct_demand = 1;
        set_port(0, (NALLOC >= 400) ? 430 : 80, 1, 65535, 255);
        for (i = 0; i < NALLOC && i < 400; i = i + 1) begin
          write_entry(0, i, ctrl_word(3, 0, i / 4, 3, 0, 255, 0), 0, 0, 38880);
          set_traffic(0, i, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
        end

      // 10 fixed, 100 saturated non-assured allocations that all reach their maxima and 100 saturated
      // best-effort ones with a few of small weight
      end else if (table_name == "full_credit") begin
        direct_demand = 1;
        set_port(0, 5924, dba, 65535, 255);
        for (k = 0; k < 10; k = k + 1)
          write_entry(0, full_fixed[4*k], ctrl_word(0, 0, full_fixed[4*k+1], full_fixed[4*k+2], 0, 0, 0),
                      full_fixed[4*k+3], 0, 100);
        for (k = 0; k < 100; k = k + 1) begin
          write_entry(0, full_na[5*k], ctrl_word(2, 0, full_na[5*k+1], full_na[5*k+2], 0, full_na[5*k+4], 0),
                      0, 0, full_na[5*k+3]);
          set_traffic(0, full_na[5*k], ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          write_entry(0, full_be[5*k], ctrl_word(3, 0, full_be[5*k+1], full_be[5*k+2], 0, full_be[5*k+4], 0),
                      0, 0, full_be[5*k+3]);
          set_traffic(0, full_be[5*k], ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
        end

      // Non-assured allocations at drawn indexes with weights of 1 to 255 and maxima of 1 to 120 words,
      // ONU 37k + 11 of the build's ONUs for the k-th drawn, of profile ONU mod 4: 100 on ONUs of their
      // own, or 40 in the reduced build, two or three to each of its 16 ONUs. The strobe phase that
      // the top-level test draws first is drawn and dropped, so that a seed gives both the same table.
      end else if (table_name == "binding_max") begin
        direct_demand = 1;
        if (capacity_option <= 0) tb_error("table binding_max needs +capacity=WORDS");
        set_port(0, capacity_option, dba, 65535, 255);
        void'(draw(frame_cycles));
        count = (NALLOC > 64) ? 100 : 40;
        for (i = 0; i < NALLOC; i = i + 1) taken[i] = 1'b0;
        weight_sum = 0;
        maximum_sum = 0;
        index_sum = 0;
        for (k = 0; k < count; k = k + 1) begin
          index = draw(NALLOC);
          while (taken[index]) index = (index + 1) % NALLOC;
          taken[index] = 1'b1;
          onu = (37 * k + 11) % NONU;
          weight = 1 + draw(255);
          maximum = 1 + draw(120);
          write_entry(0, index, ctrl_word(2, 0, onu, onu % 4, 0, weight, 0), 0, 0, maximum);
          set_traffic(0, index, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          weight_sum = weight_sum + weight;
          maximum_sum = maximum_sum + maximum;
          index_sum = index_sum + index;
        end
        $display("port 0: CAPACITY %0d words, DBA cycle %0d, %0d non-assured allocations, weights adding up to %0d, maxima to %0d words a frame, indexes to %0d",
                 capacity_option, dba, count, weight_sum, maximum_sum, index_sum);
      // Four fixed allocations and +count saturated best-effort allocations of weights 1 to 255 and
      // maxima of 1,000 to 38,880 words, each on a drawn ONU of profile ONU mod 4, the table of
      // top_share_random_class with the same seed
      end else if (table_name == "random_class") begin
        direct_demand = 1;
        if (capacity_option <= 0 || count_option <= 0 || count_option > NALLOC - 4)
          tb_error($sformatf("table random_class needs +capacity and +count of 1 to %0d", NALLOC - 4));
        set_port(0, capacity_option, dba, 65535, 255);
        void'(draw(frame_cycles));
        for (k = 0; k < 4; k = k + 1) begin
          onu = draw(NONU);
          write_entry(0, k, ctrl_word(0, 0, onu, onu % 4, 0, 0, 0), 1 + draw(30), 0, 100);
        end
        weight_sum = 0;
        for (k = 0; k < count_option && k < NALLOC - 4; k = k + 1) begin
          onu = draw(NONU);
          weight = 1 + draw(255);
          maximum = 1000 + draw(37881);
          write_entry(0, 4 + k, ctrl_word(3, 0, onu, onu % 4, 0, weight, 0), 0, 0, maximum);
          set_traffic(0, 4 + k, ROLE_SATURATED, MODE_SATURATED, SATURATED_RATE);
          weight_sum = weight_sum + weight;
        end
        $display("port 0: CAPACITY %0d words, DBA cycle %0d, 4 fixed and %0d best-effort allocations, weights adding up to %0d",
                 capacity_option, dba, k, weight_sum);
      end else begin
        tb_error($sformatf("unknown table %s", table_name));
      end
    end
  endtask

  // admit the table of a port with the admission model and take its cluster lengths
  task automatic admit(input integer p, input bit committed);
    integer i;
    integer e;
    begin
      for (i = 0; i < NALLOC; i = i + 1) mc_cfg[i] = committed ? commit_cfg[p*NALLOC+i] : table_cfg[p*NALLOC+i];
      mc_pcfg = table_pcfg[p];
      mc_check;
      tb_check(mc_rule == 0, $sformatf("port %0d: table rejected, rule %0d index %0d total %0d", p, mc_rule,
                                       mc_index, mc_total));
      for (e = 0; e < 8; e = e + 1) table_pcfg[p][LR_PCFG_CLUSTER_LSB+e*16+:16] = mc_cluster[e];
    end
  endtask

  // report table, as the Reports document gives it
  task automatic grant_update(input integer i, input integer size, input integer frame);
    integer slot;
    begin
      if (size > 0) begin
        rt_occ[i] = (rt_occ[i] > size) ? rt_occ[i] - size : 0;
        slot = i * 4 + frame % 4;
        if (rt_hvalid[slot] && rt_hframe[slot] == frame)
          rt_hwords[slot] = (rt_hwords[slot] + size > 65535) ? 65535 : rt_hwords[slot] + size;
        else begin
          rt_hvalid[slot] = 1'b1;
          rt_hframe[slot] = frame;
          rt_hwords[slot] = size;
        end
      end
    end
  endtask

  task automatic report_record(input integer i, input integer occupancy, input integer tag, input integer frame_now);
    integer distance;
    integer subtract;
    integer k;
    begin
      distance = rt_v_valid ? ((rt_v % 16) - tag + 16) % 16 : 0;
      if (distance >= 4) begin
        if (rt_hold[i] < 255) rt_hold[i] = rt_hold[i] + 1;
      end else begin
        subtract = 0;
        for (k = 0; k < 4; k = k + 1)
          if (rt_hvalid[i*4+k] && rt_v - rt_hframe[i*4+k] < distance && rt_v >= rt_hframe[i*4+k])
            subtract = subtract + rt_hwords[i*4+k];
        rt_occ[i] = (occupancy > subtract) ? occupancy - subtract : 0;
        rt_stamp[i] = frame_now;
        rt_hold[i] = 0;
      end
    end
  endtask

  function automatic integer snap_demand(input integer i, input integer frame_now);
    integer age;
    begin
      age = frame_now - snap_stamp[i];
      if (age > ma_pcfg[LR_PCFG_AGING_LSB+:16] || age >= 32768 || snap_hold[i] > ma_pcfg[LR_PCFG_HOLD_LSB+:8])
        snap_demand = 0;
      else snap_demand = snap_occ[i];
    end
  endfunction

  // queue one record at the first free cycle of the stream from its due cycle
  task automatic push_record(input longint due, input integer alloc, input integer occupancy, input integer tag,
                             input longint mark);
    begin
      rec_last = (due + 1 > rec_last + 1) ? due + 1 : rec_last + 1;
      if (rec_tail - rec_head >= RECORDS) begin
        tb_error("record queue of the harness overflowed");
      end else begin
        rec_time[rec_tail%RECORDS] = rec_last;
        rec_alloc[rec_tail%RECORDS] = alloc;
        rec_occ[rec_tail%RECORDS] = occupancy;
        rec_tag[rec_tail%RECORDS] = tag;
        rec_mark[rec_tail%RECORDS] = mark;
        rec_tail = rec_tail + 1;
      end
    end
  endtask

  // apply the records transferred before a cycle
  task automatic apply_records(input longint limit, input integer frame_now);
    integer k;
    integer i;
    begin
      while (rec_head != rec_tail && rec_time[rec_head%RECORDS] < limit) begin
        k = rec_head % RECORDS;
        i = rec_alloc[k];
        if (i >= 0) begin
          report_record(i, rec_occ[k], rec_tag[k], frame_now);
          if (rec_mark[k] >= 0 && mark_tail[i] - mark_head[i] < MARKS) begin
            mark_words[i*MARKS+mark_tail[i]%MARKS] = rec_mark[k];
            mark_seen[i*MARKS+mark_tail[i]%MARKS] = -1;
            mark_tail[i] = mark_tail[i] + 1;
          end else if (rec_mark[k] >= 0) begin
            // count a report that finds its queue's marks full as late, because 16 wait before it
            marks_dropped = marks_dropped + 1;
            if (measuring) count_report(i, 0, 0, 1'b1);
          end
        end
        rec_head = rec_head + 1;
      end
    end
  endtask

  // arrivals of one frame, then the map of the frame drains the queues and sends its records
  task automatic play_frame(input integer p, input integer frame, input longint fs_cycle);
    integer i;
    integer k;
    integer alloc;
    integer start;
    integer size;
    integer used;
    integer previous_onu;
    integer previous_end;
    integer onu;
    longint due;
    longint mark;
    begin
      if (direct_demand != 0) return;
      for (i = 0; i < NALLOC; i = i + 1) begin
        if (traffic_mode[p*NALLOC+i] == MODE_ON_OFF) begin
          if (traffic_on[i] && up_draw(1000) < 200) traffic_on[i] = 1'b0;
          else if (!traffic_on[i] && up_draw(1000) < 200) traffic_on[i] = 1'b1;
        end
        if (traffic_mode[p*NALLOC+i] != MODE_IDLE && traffic_on[i])
          queue_words[i] = (queue_words[i] + traffic_rate[p*NALLOC+i] > OCC_MAX) ? OCC_MAX :
              queue_words[i] + traffic_rate[p*NALLOC+i];
      end
      if (next_frame == frame) begin
        previous_onu = -1;
        previous_end = -1;
        for (k = 0; k < next_len; k = k + 1) begin
          alloc = next_map[k][LR_ME_ALLOC_LSB+:LR_ALLOC_W];
          start = next_map[k][LR_ME_START_LSB+:LR_WORD_W];
          size = next_map[k][LR_ME_SIZE_LSB+:LR_WORD_W];
          onu = next_map[k][LR_ME_ONU_LSB+:LR_ONU_W];
          if (size != 0) begin
            due = fs_cycle + ((start + size) * frame_cycles) / LR_FRAME_WORDS + report_delay;

            // one burst record ahead of the first grant of a burst
            if (next_map[k][LR_ME_WINDOW]) begin
              previous_onu = -1;
              previous_end = -1;
            end else begin
              if (onu != previous_onu || start != previous_end) push_record(due, -1, 0, 0, -1);
              previous_onu = onu;
              previous_end = start + size;
            end
            used = (queue_words[alloc] < size) ? queue_words[alloc] : size;
            queue_words[alloc] = queue_words[alloc] - used;
            drained[alloc] = drained[alloc] + used;
            mark = (share_role[p*NALLOC+alloc] == ROLE_LIMITED || share_role[p*NALLOC+alloc] == ROLE_ON_OFF) &&
                queue_words[alloc] > 0 ? drained[alloc] + queue_words[alloc] : -1;
            if (next_map[k][LR_ME_RREQ]) push_record(due, alloc, queue_words[alloc], frame % 16, mark);
            else push_record(due, -1, 0, 0, -1);
          end
        end
      end
    end
  endtask

  // count one report of a demand-limited queue in its class
  task automatic count_report(input integer i, input integer latency, input integer period, input bit late);
    integer c;
    begin
      c = (ma_cfg[i][LR_CFG_CLASS_LSB+:LR_CLASS_W] == 3) ? 1 : 0;
      latency_count[c] = latency_count[c] + 1;
      if (latency > latency_worst[c]) begin
        latency_worst[c] = latency;
        latency_worst_index[c] = i;
      end
      if (late || latency > 2 * period) begin
        latency_outside[c] = latency_outside[c] + 1;
        if (latency - 2 * period > latency_bound[c]) latency_bound[c] = latency - 2 * period;
      end
    end
  endtask

  // serve the reports of demand-limited queues whose words the drained total has passed
  task automatic serve_marks(input integer frame, input integer period);
    integer i;
    integer k;
    integer latency;
    begin
      for (i = 0; i < NALLOC; i = i + 1) begin
        while (mark_head[i] != mark_tail[i] && drained[i] >= mark_words[i*MARKS+mark_head[i]%MARKS]) begin
          k = i * MARKS + mark_head[i] % MARKS;
          if (measuring && mark_seen[k] >= window_first) begin
            latency = frame - mark_seen[k];
            if (latency > 2 * period && trace != 0)
              $display("trace late report: allocation %0d seen in frame %0d served in frame %0d, %0d words", i,
                       mark_seen[k], frame, mark_words[k]);
            count_report(i, latency, period, 1'b0);
          end
          mark_head[i] = mark_head[i] + 1;
        end
      end
    end
  endtask

  // the job of a frame start marks the reports it sees
  task automatic see_marks(input integer frame);
    integer i;
    integer k;
    begin
      for (i = 0; i < NALLOC; i = i + 1)
        for (k = mark_head[i]; k != mark_tail[i]; k = k + 1)
          if (mark_seen[i*MARKS+k%MARKS] < 0) mark_seen[i*MARKS+k%MARKS] = frame;
    end
  endtask

  // period of a state copy in the mode of the run
  function automatic integer period_of(input integer copy);
    period_of = (share_rounds != 0) ? (1 << mr_e[copy]) : (1 << ma_e[copy]);
  endfunction

  // ONU enables of the swing table
  function automatic bit onu_enabled(input integer onu, input integer frame);
    begin
      if (swing_frames == 0) onu_enabled = 1'b1;
      else onu_enabled = onu < swing_onus || (frame / swing_frames) % 2 == 0;
    end
  endfunction

  // Judge one class of the window against the exact ideal. Fixed, poll and PLOAM words are no
  // share words. A best-effort class beside a saturated non-assured one is only summed here.
  task automatic measure_class(input integer p, input integer class_code, input integer frames);
    integer i;
    integer outside;
    longint words;
    longint limit;
    reg [LR_CFG_W-1:0] entry;
    reg saturated;
    begin
      mi_clear;
      for (i = 0; i < NALLOC; i = i + 1) begin
        entry = ma_cfg[i];
        if (entry[LR_CFG_VALID] && entry[LR_CFG_CLASS_LSB+:LR_CLASS_W] == class_code &&
            entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W] != 0) begin
          words = window_words[i] - frames * entry[LR_CFG_FIXED_LSB+:LR_WORD_W] - window_poll[i];
          limit = (entry[LR_CFG_MAX_LSB+:LR_WORD_W] - entry[LR_CFG_FIXED_LSB+:LR_WORD_W]) * frames - window_poll[i];
          saturated = all_members || share_role[p*NALLOC+i] == ROLE_SATURATED;
          mi_member[i] = 1'b1;
          mi_judged[i] = saturated;
          mi_weight[i] = entry[LR_CFG_WEIGHT_LSB+:LR_WEIGHT_W];
          mi_words[i] = words;
          if (!saturated) mi_limit[i] = words;
          else if (!all_members) mi_limit[i] = limit;
        end
      end
      mi_fill;
      mi_headroom_add(port_headroom, port_judged);

      // a saturated non-assured allocation below its cap takes every word that best effort could have
      if (class_code == 2) begin
        class_na_open = 1'b0;
        for (i = 0; i < NALLOC; i = i + 1)
          if (mi_member[i] && mi_judged[i] && (mi_limit[i] < 0 || mi_words[i] * 1000 < mi_limit[i] * 995))
            class_na_open = 1'b1;
      end else begin
        class_be_words = mi_total;
      end
      if (class_code == 3 && class_be_zero) return;

      mi_judge($sformatf("port %0d class %0d", p, class_code), outside);
      total_outside = total_outside + outside;
    end
  endtask

  // run one port: warm-up, then a window of 64 DBA cycles on a round and DBA-cycle boundary
  task automatic run_port(input integer p);
    integer f;
    integer i;
    integer k;
    integer dba_index;
    integer dba_tag;
    integer window_frames;
    integer window_end;
    integer period;
    integer size;
    integer alloc;
    integer jobs;
    longint fs_cycle;
    reg used;
    reg committed;
    reg lap_running;
    reg last_lap_open;
    reg window_now;
    reg [LR_QWE_W-1:0] window_entry;
    integer outside;
    begin
      ma_reset_state;
      admit(p, 1'b0);
      if (commit_frame >= 0) admit(p, 1'b1);
      up_rng = 32'h1234_5678 ^ (seed * 4 + p) ^ (p * 32'h0badcafe);
      if (up_rng == 0) up_rng = 1;
      for (i = 0; i < NALLOC; i = i + 1) begin
        queue_words[i] = 0;
        traffic_on[i] = (traffic_mode[p*NALLOC+i] == MODE_SATURATED);
        drained[i] = 0;
        rt_occ[i] = 0;
        rt_stamp[i] = 0;
        rt_hold[i] = 0;
        for (k = 0; k < 4; k = k + 1) rt_hvalid[i*4+k] = 1'b0;
        window_words[i] = 0;
        window_poll[i] = 0;
        mark_head[i] = 0;
        mark_tail[i] = 0;
        ma_cfg[i] = table_cfg[p*NALLOC+i];
      end
      rt_v = 0;
      rt_v_valid = 1'b0;
      rec_head = 0;
      rec_tail = 0;
      rec_last = 0;
      next_frame = -1;
      next_len = 0;
      marks_dropped = 0;
      for (k = 0; k < 2; k = k + 1) begin
        latency_worst[k] = 0;
        latency_worst_index[k] = -1;
        latency_bound[k] = 0;
        latency_outside[k] = 0;
        latency_count[k] = 0;
      end
      measuring = 1'b0;
      window_first = -1;
      window_maps = 0;
      period_low = 64;
      period_high = 1;
      dba_index = 0;
      dba_tag = 0;
      committed = 1'b0;
      used = 1'b0;
      last_lap_open = 1'b0;
      ma_pcfg = table_pcfg[p];
      window_frames = 64 * ma_pcfg[LR_PCFG_DBA_LSB+:4];
      window_end = -1;
      jobs = 0;
      round_class_words = 0;
      round_unused = 0;
      port_headroom = 0;
      port_judged = 0;
      laps_unended = 0;
      rounds_seen = 0;
      deficits_at_bound = 0;
      model_faults = 0;
      ma_rounds = share_rounds;

      // Number the frames from 64, so that DBA cycles start on multiples of every period.
      f = first_frame - 1;
      while (window_end < 0 || f < window_end) begin
        f = f + 1;
        fs_cycle = longint'(f) * frame_cycles;
        apply_records(fs_cycle, f);
        if (window_end < 0 && f > first_frame + warm + 2 * window_frames) begin
          tb_error($sformatf("port %0d: no DBA-cycle and round boundary by frame %0d", p, f));
          break;
        end

        // DBA cycle of the frame start, and a commit that flips at its boundary
        if (f == first_frame) begin
          dba_index = 0;
          dba_tag = 1;
        end else begin
          dba_index = (dba_index + 1 >= ma_pcfg[LR_PCFG_DBA_LSB+:4]) ? 0 : dba_index + 1;
          if (dba_index == 0) dba_tag = (dba_tag + 1) % 16;
        end
        if (commit_frame >= 0 && !committed && f >= first_frame + commit_frame && dba_index == 0) begin
          for (i = 0; i < NALLOC; i = i + 1) ma_cfg[i] = commit_cfg[p*NALLOC+i];
          committed = 1'b1;
          $display("frame %0d: committed table in force", f);
        end

        // traffic of the frame and the records of the map it plays
        play_frame(p, f, fs_cycle);
        period = period_of(used ? 1 : 0);
        serve_marks(f, period);

        // job of the frame start
        for (i = 0; i < NALLOC; i = i + 1) begin
          snap_occ[i] = rt_occ[i];
          snap_stamp[i] = rt_stamp[i];
          snap_hold[i] = rt_hold[i];
        end
        see_marks(f);
        for (i = 0; i < NALLOC; i = i + 1) begin
          if (direct_demand != 0 && f == first_frame + traffic_from[p*NALLOC+i])
            queue_words[i] = traffic_burst[p*NALLOC+i];
          if (direct_demand != 0 && f == first_frame + traffic_until[p*NALLOC+i]) queue_words[i] = 0;
          if (direct_demand != 0 && (f < first_frame + traffic_from[p*NALLOC+i] ||
                                     (traffic_until[p*NALLOC+i] >= 0 && f >= first_frame + traffic_until[p*NALLOC+i]))) begin
            ma_demand[i] = 0;
          end else if (direct_demand != 0) begin
            if (traffic_mode[p*NALLOC+i] == MODE_REFILL) ma_demand[i] = traffic_rate[p*NALLOC+i];
            else if (share_role[p*NALLOC+i] == ROLE_SATURATED) ma_demand[i] = 24'hffffff;
            else if (share_role[p*NALLOC+i] == ROLE_LIMITED) begin
              queue_words[i] = queue_words[i] + traffic_rate[p*NALLOC+i];
              ma_demand[i] = queue_words[i];
            end else ma_demand[i] = 0;
          end else begin
            ma_demand[i] = snap_demand(i, f);
          end
        end
        for (i = 0; i < NONU; i = i + 1) ma_onu_en[i] = onu_enabled(i, f);
        ma_frame = f % 65536;
        ma_tag = dba_tag;
        ma_apply = used;
        ma_nw = 0;
        mp_win = {LR_QW_MAX * LR_QWE_W{1'b0}};
        // a round takes windows in its first job only
        ma_bank = committed ? 1 : 0;
        window_now = window_every > 0 && f % window_every == 0;
        if (share_rounds != 0 && !mr_job_starts_round()) window_now = 1'b0;
        lap_running = mr_ld[used ? 1 : 0] < NONU;
        if (window_now) begin
          window_entry = {LR_QWE_W{1'b0}};
          window_entry[LR_QWE_VALID] = 1'b1;
          window_entry[LR_QWE_ALLOC_LSB+:LR_ALLOC_W] = window_alloc;
          window_entry[LR_QWE_START_LSB+:LR_WORD_W] = window_start;
          window_entry[LR_QWE_LEN_LSB+:LR_WORD_W] = window_length;
          mp_win[0+:LR_QWE_W] = window_entry;
          ma_nw = 1;
        end
        ma_map_job;
        jobs = jobs + 1;
        for (k = 0; k < ma_gr_count; k = k + 1) mp_rec[k] = ma_gr[k];
        mp_rec_count = ma_gr_count;
        mp_pcfg = ma_pcfg;
        mp_plan;
        tb_check(mp_len <= MDL_NGRANT && mp_bursts <= MDL_NBURST,
                 $sformatf("frame %0d: map of %0d descriptors in %0d bursts", f, mp_len, mp_bursts));

        // deficits of every job, the warm-up and the commit included
        if (share_rounds != 0) begin
          model_faults = model_faults + mr_faults;
          for (i = 0; i < NALLOC; i = i + 1)
            if (ma_def[NALLOC+i] >= MR_DEF_MAX || ma_def[NALLOC+i] <= MR_DEF_MIN || mr_d1[i] >= MR_DEF_MAX) begin
              deficits_at_bound = deficits_at_bound + 1;
              if (deficits_at_bound <= 5)
                $display("frame %0d: deficit of allocation %0d at its bound, %0d after the credit, %0d written, kind %0d",
                         f, i, mr_d1[i], ma_def[NALLOC+i], mr_kind[NALLOC+i]);
            end
        end

        // the window opens on a DBA-cycle and round boundary after the warm-up
        period = period_of(1);
        if (!measuring && window_end < 0 && f >= first_frame + warm && dba_index == window_shift &&
            ((align_window == 0 && share_rounds == 0) || f % period == 0)) begin
          measuring = 1'b1;
          window_first = f;
          window_end = f + window_frames;
          $display("frame %0d: window of %0d frames opens, period %0d", f, window_frames, period);
        end
        if (measuring) begin
          if (period < period_low) period_low = period;
          if (period > period_high) period_high = period;
          if (share_rounds != 0) begin
            round_class_words = round_class_words + ma_max(mr_class_words, 0);
            if (mr_round_start) rounds_seen = rounds_seen + 1;
            if (mr_round_start && f > window_first && lap_running) begin
              laps_unended = laps_unended + 1;
              if (laps_unended <= 5) $display("frame %0d: the lap of the round before did not end", f);
            end
          end else begin
            round_class_words = round_class_words + ma_max(ma_cl, 0);
          end
          round_unused = round_unused + ma_max(ma_cl, 0);
        end

        // the records of the frame reach the report table before and after the cut-off
        apply_records(fs_cycle + co_offset, f);
        used = 1'b1;
        for (k = 0; k < mp_len; k = k + 1) begin
          next_map[k] = mp_entry[k];
          alloc = mp_entry[k][LR_ME_ALLOC_LSB+:LR_ALLOC_W];
          size = mp_entry[k][LR_ME_SIZE_LSB+:LR_WORD_W];
          if (!mp_entry[k][LR_ME_WINDOW]) begin
            grant_update(alloc, size, f + 1);
            if (measuring) window_words[alloc] = window_words[alloc] + size;
          end
          if (direct_demand != 0 && share_role[p*NALLOC+alloc] == ROLE_LIMITED)
            queue_words[alloc] = (queue_words[alloc] > size) ? queue_words[alloc] - size : 0;
        end
        next_len = mp_len;
        next_frame = f + 1;
        rt_v = f + 1;
        rt_v_valid = 1'b1;
        if (measuring) begin
          window_maps = window_maps + 1;
          for (i = 0; i < NALLOC; i = i + 1) window_poll[i] = window_poll[i] + ma_pg[i];
        end
        if (f % 100 == 0) $display("frame %0d: %0d jobs run, period %0d", f, jobs, period);
        if (trace_alloc >= 0)
          $display("trace alloc %0d frame %0d: demand %0d queue %0d drained %0d granted %0d kind %0d credit %0d def %0d -> %0d rstart %0d lm %0d marks %0d",
                   trace_alloc, f, ma_demand[trace_alloc], queue_words[trace_alloc], drained[trace_alloc],
                   ma_reg[trace_alloc], mr_kind[NALLOC+trace_alloc], mr_credit[trace_alloc], ma_def[trace_alloc],
                   ma_def[NALLOC+trace_alloc], mr_round_start, mr_lm[trace_alloc], mark_tail[trace_alloc] - mark_head[trace_alloc]);
        if (trace != 0)
          $display("trace frame %0d: start %0d ld %0d -> %0d nt %0d cut %0d wc %0d lap end %0d class words %0d left %0d descriptors left %0d bursts left %0d k %0d ndl %0d period %0d r %0d pool %0d ds %0d ct %0d lt %0d sw %0d overhead %0d qn %0d qb %0d w %0d %0d", f,
                   mr_round_start, mr_ld[0], mr_ld[1], mr_nt, mr_cuto, mr_wc, mr_lap_end, mr_class_words, ma_cl, ma_gl, ma_bl, mr_k,
                   mr_ndl, 1 << mr_ej, mr_r, mr_pool, mr_ds, mr_ct, mr_lt, mr_sw, mr_ov, mr_qn[1], mr_qb[1], mr_w_na, mr_w_be);
        if (measuring && f + 1 >= window_end) begin
          measuring = 1'b0;
          last_lap_open = share_rounds != 0 && mr_ld[1] < NONU;
        end
      end

      // the reports of the last maps of the window
      for (k = 0; k < 2 * period_high + 2; k = k + 1) begin
        f = f + 1;
        measuring = 1'b1;
        apply_records(longint'(f) * frame_cycles, f);
        play_frame(p, f, longint'(f) * frame_cycles);
        serve_marks(f, period_high);
        see_marks(f);
        measuring = 1'b0;
        next_frame = -1;
      end
      $display("port %0d: window of %0d maps from frame %0d, period %0d to %0d", p, window_maps, window_first,
               period_low, period_high);

      // Count a report still waiting as late when the maps built after it covered 2P frames. The last
      // map built is that of the job at the window end.
      for (i = 0; i < NALLOC; i = i + 1) begin
        for (k = mark_head[i]; k != mark_tail[i]; k = k + 1) begin
          alloc = i * MARKS + k % MARKS;
          if (mark_seen[alloc] >= window_first && mark_seen[alloc] + 2 * period_high <= window_end)
            count_report(i, f - mark_seen[alloc], period_high, 1'b1);
        end
      end

      // the round in progress at the end of the window
      if (last_lap_open) begin
        laps_unended = laps_unended + 1;
        $display("frame %0d: the last lap of the window did not end", window_end - 1);
      end
      tb_check(window_maps == window_frames, $sformatf("port %0d: %0d maps in the window of %0d frames", p,
                                                       window_maps, window_frames));
      class_be_zero = 1'b0;
      measure_class(p, 2, window_maps);
      class_na_words = mi_total;
      class_be_zero = class_na_open;
      measure_class(p, 3, window_maps);
      if (class_be_zero) begin
        mi_judge_zero($sformatf("port %0d class 3", p), class_be_words, class_na_words + class_be_words, outside);
        total_outside = total_outside + outside;
      end

      // demand-limited queues within 2P frames of their reports, best effort exempt beside a saturated class
      for (k = 0; k < 2; k = k + 1) begin
        if (latency_count[k] > 0)
          $display("port %0d class %0d: %0d reports of demand-limited queues served, worst %0d frames (allocation %0d), %0d later than 2P, worst by %0d frames%s",
                   p, k + 2, latency_count[k], latency_worst[k], latency_worst_index[k], latency_outside[k],
                   latency_bound[k], (k == 1 && class_be_zero) ? ", exempt" : "");
        if (k == 0 || !class_be_zero) begin
          latency_total_outside = latency_total_outside + latency_outside[k];
          latency_total_count = latency_total_count + latency_count[k];
          if (latency_worst[k] > latency_total_worst) latency_total_worst = latency_worst[k];
        end
      end
      if (marks_dropped > 0) $display("port %0d: %0d reports not tracked", p, marks_dropped);
      if (share_rounds != 0) begin
        $display("port %0d: %0d rounds, %0d laps not ended, %0d of %0d class words unused (%0.3f%%), %0d deficits at their bound, %0d model faults",
                 p, rounds_seen, laps_unended, round_unused, round_class_words,
                 round_class_words > 0 ? 100.0 * round_unused / round_class_words : 0.0, deficits_at_bound,
                 model_faults);
        mi_unused_print($sformatf("port %0d", p), round_unused, port_headroom, port_judged, round_class_words);
      end else begin
        $display("port %0d: %0d words left in the frames after the grants", p, round_unused);
      end
      total_class_words = total_class_words + round_class_words;
      total_unused = total_unused + round_unused;
      total_charged = total_charged + mi_unused_charge(round_unused, port_headroom, port_judged);
      total_unended = total_unended + laps_unended;
      total_rounds = total_rounds + rounds_seen;
      total_at_bound = total_at_bound + deficits_at_bound;
      total_faults = total_faults + model_faults;
      period_summary = period_high;
    end
  endtask

  initial begin
    integer p;
    string mode_name;
    table_name = "share_mixed";
    seed = 1;
    dba = 1;
    capped_percent = 0;
    frame_cycles = 20000;
    co_offset = 17000;
    report_delay = 2000;
    warm = 24;
    share_rounds = 0;
    window_shift = 0;
    trace = 0;
    trace_alloc = -1;
    void'($value$plusargs("trace_alloc=%d", trace_alloc));
    poll_interval = 64;
    onu_group = 8;
    void'($value$plusargs("poll=%d", poll_interval));
    void'($value$plusargs("onu_group=%d", onu_group));
    void'($value$plusargs("trace=%d", trace));
    void'($value$plusargs("table=%s", table_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dba=%d", dba));
    void'($value$plusargs("capped=%d", capped_percent));
    capacity_option = 0;
    void'($value$plusargs("capacity=%d", capacity_option));
    count_option = 0;
    void'($value$plusargs("count=%d", count_option));
    void'($value$plusargs("share_rounds=%d", share_rounds));
    rng = 32'h6A09_E667 ^ seed;
    mode_name = (share_rounds != 0) ? "rounds" : "phase groups";
    $display("share harness: table %s, seed %0d, DBA cycle %0d, %s", table_name, seed, dba, mode_name);

    build_table;
    // Let the period of the rounds settle first, because it rises one step at a time and only at a frame
    // number that is a multiple of the doubled period.
    if (share_rounds != 0 && warm < 128) warm = 128;
    void'($value$plusargs("warm=%d", warm));
    void'($value$plusargs("window_shift=%d", window_shift));
    void'($value$plusargs("first_frame=%d", first_frame));
    void'($value$plusargs("frame_cycles=%d", frame_cycles));
    void'($value$plusargs("co_offset=%d", co_offset));
    total_outside = 0;
    mi_verdict_clear;
    latency_total_outside = 0;
    latency_total_worst = 0;
    latency_total_count = 0;
    total_class_words = 0;
    total_unused = 0;
    total_charged = 0;
    total_unended = 0;
    total_rounds = 0;
    total_at_bound = 0;
    total_faults = 0;
    for (p = 0; p < NPORT; p = p + 1) if (port_on[p]) run_port(p);

    mi_verdict_print($sformatf("summary: table %s, %s", table_name, mode_name));
    if (share_rounds != 0)
      $display("summary: unused %0.3f%%, charged %0.3f%%, %0d laps not ended, %0d deficits at bound, %0d reports, latency worst %0d frames (2P = %0d), %0d late",
               total_class_words > 0 ? 100.0 * total_unused / total_class_words : 0.0,
               total_class_words > 0 ? 100.0 * total_charged / total_class_words : 0.0, total_unended, total_at_bound,
               latency_total_count, latency_total_worst, 2 * period_summary, latency_total_outside);
    else
      $display("summary: %0d reports, latency worst %0d frames (2P = %0d), %0d late", latency_total_count,
               latency_total_worst, 2 * period_summary, latency_total_outside);
    if (share_rounds != 0) begin
      // At a few thousand words the split reserve and the fractions that the deficits keep alone exceed 1%.
      if (small_capacity)
        $display("unused words are printed, not checked, because the capacity of this table is small");
      else
        tb_check(total_charged * 100 < total_class_words,
                 $sformatf("%0d of %0d class words charged as unused after the laps (%0d unused)", total_charged,
                           total_class_words, total_unused));
      tb_check(total_rounds > 0, "no round started in the window");
      tb_check(total_at_bound == 0, $sformatf("%0d deficits reached their bound", total_at_bound));
      tb_check(total_faults == 0, $sformatf("the model counted %0d values past their bound or width", total_faults));
      if (static_table) tb_check(total_unended == 0, $sformatf("%0d laps did not end after the warm-up", total_unended));
      else $display("laps not ended are printed, not checked, because the traffic of this table changes");
    end
    tb_check(total_outside == 0, $sformatf("%0d saturated allocations or classes outside their bounds", total_outside));
    tb_check(mi_small_mean() <= 0.1 && mi_small_mean() >= -0.1,
             $sformatf("mean signed error %0.4f words of the allocations below 200 words", mi_small_mean()));
    tb_check(latency_total_outside == 0, $sformatf("%0d reports of demand-limited queues served later than 2P frames",
                                                   latency_total_outside));
    tb_finish;
  end

endmodule
