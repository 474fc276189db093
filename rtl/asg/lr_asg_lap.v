// Lap scan and period walk
module lr_asg_lap #(
    parameter integer NONU = 256
) (
    clk,
    rst_n,
    lap_start,
    lap_ls,
    lap_ld,
    lap_k,
    lap_cl,
    lap_gl,
    lap_bl,
    lap_overhead,
    flag_re,
    flag_read_onu,
    flag_use_onu,
    flag_data,
    want_re,
    want_read_onu,
    want_use_onu,
    want_data,
    lap_done,
    lap_scan,
    lap_cut_words,
    lap_split,
    lap_ndw,
    lap_nbw,
    lap_full
);

  `include "lr_defs.vh"
  `include "lr_asg_defs.vh"

  localparam integer OW = $clog2(NONU);
  localparam integer OH_W = 10;
  localparam integer WD = LR_WORD_W;
  localparam integer CL_W = LR_AS_CL_W;
  localparam integer CNT_W = LR_AS_CNT_W;
  localparam integer WS_W = LR_AS_WS_W;
  localparam integer ND_W = LR_AS_ND_W;
  localparam integer K_W = LR_AS_K_W;
  localparam integer FRAC_W = 16;
  localparam integer SCALE_W = WS_W + K_W;
  localparam [OW:0] ALL_ONUS = NONU[OW:0];

  input wire clk;
  input wire rst_n;
  input wire lap_start;
  input wire [OW-1:0] lap_ls;
  input wire [OW:0] lap_ld;
  input wire [K_W-1:0] lap_k;
  input wire [CL_W-1:0] lap_cl;
  input wire [CNT_W-1:0] lap_gl;
  input wire [CNT_W-1:0] lap_bl;
  input wire [4*OH_W-1:0] lap_overhead;
  output wire flag_re;
  output wire [OW-1:0] flag_read_onu;
  output wire [OW-1:0] flag_use_onu;
  input wire [LR_AF_W-1:0] flag_data;
  output wire want_re;
  output wire [OW-1:0] want_read_onu;
  output wire [OW-1:0] want_use_onu;
  input wire [LR_WR_W-1:0] want_data;
  output reg lap_done;
  output wire [LR_SCAN_W-1:0] lap_scan;
  output wire lap_cut_words;
  output reg [WD-1:0] lap_split;
  output reg [ND_W-1:0] lap_ndw;
  output reg [ND_W-1:0] lap_nbw;
  output reg lap_full;

  // Walk the lap positions from the cursor, one every other cycle, so that
  // one multiplier scales the wants of both classes of an ONU.
  reg issue_q;
  reg gap_q;
  reg [OW-1:0] pos_q;
  reg [OW:0] left_q;
  reg [6:1] lv_q;
  reg [OW-1:0] onu1_q, onu2_q, onu3_q, onu4_q, onu5_q, onu6_q;
  wire [OW-1:0] issue_onu = reverse(pos_q);
  wire issue = issue_q && !gap_q && (left_q != {(OW + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      gap_q   <= 1'b0;
      pos_q   <= {OW{1'b0}};
      left_q  <= {(OW + 1) {1'b0}};
    end else if (lap_start) begin
      issue_q <= 1'b1;
      gap_q   <= 1'b0;
      pos_q   <= lap_ls + lap_ld[OW-1:0];
      left_q  <= ALL_ONUS - lap_ld;
    end else begin
      gap_q <= issue;
      if (issue) begin
        pos_q  <= pos_q + 1'b1;
        left_q <= left_q - 1'b1;
      end else if (left_q == {(OW + 1) {1'b0}}) begin
        issue_q <= 1'b0;
      end
    end
  end

  assign flag_re = issue;
  assign flag_read_onu = issue_onu;
  assign want_re = issue;
  assign want_read_onu = issue_onu;
  assign flag_use_onu = onu1_q;
  assign want_use_onu = onu1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_q <= 6'd0;
    end else if (lap_start) begin
      lv_q <= 6'd0;
    end else begin
      lv_q <= {lv_q[5:1], issue};
    end
  end

  // stage 1: register the RAM rows
  reg [WS_W-1:0] ws2_q, ws3_q, wl2_q, wl3_q;
  reg [ND_W-1:0] nd2_q, nd3_q;
  reg [LR_PROF_W-1:0] prf_q;
  reg open_q;
  always @(posedge clk) begin
    onu1_q <= issue_onu;
    onu2_q <= onu1_q;
    onu3_q <= onu2_q;
    onu4_q <= onu3_q;
    onu5_q <= onu4_q;
    onu6_q <= onu5_q;
    ws2_q <= want_data[LR_WR_WS2_LSB+:WS_W];
    ws3_q <= want_data[LR_WR_WS3_LSB+:WS_W];
    wl2_q <= want_data[LR_WR_WL2_LSB+:WS_W];
    wl3_q <= want_data[LR_WR_WL3_LSB+:WS_W];
    nd2_q <= want_data[LR_WR_ND2_LSB+:ND_W];
    nd3_q <= want_data[LR_WR_ND3_LSB+:ND_W];
    prf_q <= want_data[LR_WR_PRF_LSB+:LR_PROF_W];
    open_q <= flag_data[LR_AF_OPEN];
  end

  // stage 2: wants above the limited part
  reg [WS_W-1:0] free2_q, free3_q;
  reg [WS_W-1:0] wl2_2_q, wl3_2_q;
  reg [ND_W-1:0] nd2_2_q, nd_2_q;
  reg [LR_PROF_W-1:0] prf_2_q;
  reg open_2_q;
  always @(posedge clk) begin
    free2_q <= ws2_q - wl2_q;
    free3_q <= ws3_q - wl3_q;
    wl2_2_q <= wl2_q;
    wl3_2_q <= wl3_q;
    nd2_2_q <= nd2_q;
    nd_2_q <= nd2_q + nd3_q;
    prf_2_q <= prf_q;
    open_2_q <= open_q;
  end

  // Scale the unlimited want by K and add the limited part, class 2 in stage
  // 3 and class 3 in stage 4. The limited part enters above the fraction
  // bits, so one multiply-add gives exactly the limited words plus the whole
  // scaled words.
  reg [WS_W-1:0] free3_3_q, wl3_3_q;
  wire [WS_W-1:0] scale_free = lv_q[3] ? free2_q : free3_3_q;
  wire [WS_W-1:0] scale_limited = lv_q[3] ? wl2_2_q : wl3_3_q;
  wire [SCALE_W-1:0] scaled = scale_free * lap_k + {1'b0, scale_limited, {FRAC_W{1'b0}}};

  // stage 3: class 2 scaled
  reg [WS_W-1:0] scale_q;
  reg [ND_W-1:0] nd2_3_q, nd_3_q;
  reg [OH_W-1:0] ohc_3_q;
  reg nb_3_q;
  always @(posedge clk) begin
    scale_q <= scaled[WS_W+FRAC_W-1:FRAC_W];
    free3_3_q <= free3_q;
    wl3_3_q <= wl3_2_q;
    nd2_3_q <= nd2_2_q;
    nd_3_q <= nd_2_q;
    ohc_3_q <= open_2_q ? {OH_W{1'b0}} : lap_overhead[prf_2_q*OH_W+:OH_W];
    nb_3_q <= !open_2_q;
  end

  // stage 4: class 3 scaled
  reg [WS_W-1:0] s2_q;
  reg [ND_W-1:0] nd2_4_q, nd_4_q;
  reg [OH_W-1:0] ohc_4_q;
  reg nb_4_q;
  always @(posedge clk) begin
    s2_q <= scale_q;
    nd2_4_q <= nd2_3_q;
    nd_4_q <= nd_3_q;
    ohc_4_q <= ohc_3_q;
    nb_4_q <= nb_3_q;
  end

  // stage 5: words and cost of the ONU
  wire [WS_W-1:0] s3 = scale_q;
  reg [WS_W:0] w_q;
  reg [WS_W+1:0] cost_q;
  reg [WS_W-1:0] s2_5_q;
  reg [ND_W-1:0] nd2_5_q, nd_5_q;
  reg [OH_W-1:0] ohc_5_q;
  reg nb_5_q;
  always @(posedge clk) begin
    w_q <= {1'b0, s2_q} + {1'b0, s3};
    cost_q <= {2'b00, s2_q} + {2'b00, s3} + {{(WS_W + 2 - OH_W) {1'b0}}, ohc_4_q};
    s2_5_q <= s2_q;
    nd2_5_q <= nd2_4_q;
    nd_5_q <= nd_4_q;
    ohc_5_q <= ohc_4_q;
    nb_5_q <= nb_4_q;
  end

  // stage 6: scan and walk budgets
  reg signed [CL_W-1:0] lw_q;
  reg signed [CNT_W-1:0] gw_q;
  reg signed [CNT_W-1:0] bw_q;
  reg signed [CL_W-1:0] mw_q;
  reg scan_on_q;
  reg [OW:0] nt_q;
  reg cut_q;
  reg [OW-1:0] cuto_q;
  reg cut_calc_q;
  reg [WS_W-1:0] cut_s2_q;
  reg [ND_W-1:0] cut_nd2_q;
  reg [OH_W-1:0] cut_ohc_q;
  reg cut_nb_q;
  wire signed [CL_W+1:0] cost_ext = $signed({{(CL_W - WS_W) {1'b0}}, cost_q});
  wire signed [CNT_W-1:0] nd_ext = $signed({{(CNT_W - ND_W) {1'b0}}, nd_5_q});
  wire signed [CNT_W-1:0] nb_ext = $signed({{(CNT_W - 1) {1'b0}}, nb_5_q});
  wire want_any = w_q != {(WS_W + 1) {1'b0}};
  wire fits = (cost_ext <= $signed({{2{lw_q[CL_W-1]}}, lw_q})) && (nd_ext <= gw_q) && (nb_ext <= bw_q);
  wire walk_fits = cost_ext <= $signed({{2{mw_q[CL_W-1]}}, mw_q});
  wire step = lv_q[6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_q <= {CL_W{1'b0}};
      gw_q <= {CNT_W{1'b0}};
      bw_q <= {CNT_W{1'b0}};
      mw_q <= {CL_W{1'b0}};
      scan_on_q <= 1'b0;
      nt_q <= {(OW + 1) {1'b0}};
      cut_q <= 1'b0;
      cuto_q <= {OW{1'b0}};
      lap_full <= 1'b0;
      lap_ndw <= {ND_W{1'b0}};
      lap_nbw <= {ND_W{1'b0}};
    end else if (lap_start) begin
      lw_q <= lap_cl;
      gw_q <= lap_gl;
      bw_q <= lap_bl;
      mw_q <= lap_cl;
      scan_on_q <= 1'b1;
      nt_q <= {(OW + 1) {1'b0}};
      cut_q <= 1'b0;
      lap_full <= 1'b0;
      lap_ndw <= {ND_W{1'b0}};
      lap_nbw <= {ND_W{1'b0}};
    end else if (step) begin
      if (scan_on_q && (!want_any || fits)) begin
        nt_q <= nt_q + 1'b1;
        if (want_any) begin
          lw_q <= lw_q - cost_ext[CL_W-1:0];
          gw_q <= gw_q - nd_ext;
          bw_q <= bw_q - nb_ext;
        end
      end else if (scan_on_q) begin
        scan_on_q <= 1'b0;
        cut_q <= 1'b1;
        cuto_q <= onu6_q;
      end
      if (!lap_full && want_any && !walk_fits) begin
        lap_full <= 1'b1;
      end else if (!lap_full && want_any) begin
        mw_q <= mw_q - cost_ext[CL_W-1:0];
        lap_ndw <= lap_ndw + nd_5_q;
        lap_nbw <= lap_nbw + {{(ND_W - 1) {1'b0}}, nb_5_q};
      end
    end
  end

  // keep the cut ONU's wants for the words it may still take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_calc_q <= 1'b0;
    end else begin
      cut_calc_q <= step && scan_on_q && want_any && !fits;
    end
  end

  always @(posedge clk) begin
    if (step && scan_on_q && want_any && !fits) begin
      cut_s2_q  <= s2_5_q;
      cut_nd2_q <= nd2_5_q;
      cut_ohc_q <= ohc_5_q;
      cut_nb_q  <= nb_5_q;
    end
  end

  // share the rest of the frame between the cut ONU's classes
  wire signed [CL_W-1:0] cut_ohc = $signed({{(CL_W - OH_W) {1'b0}}, cut_ohc_q});
  wire cut_room = ($signed({{(CNT_W - 1) {1'b0}}, cut_nb_q}) <= bw_q) && (lw_q > cut_ohc);
  wire signed [CL_W-1:0] wc = cut_room ? lw_q - cut_ohc : {CL_W{1'b0}};
  wire signed [CNT_W-1:0] dc = cut_room ? gw_q : {CNT_W{1'b0}};
  wire na_fits = ($signed({{(CL_W - WS_W) {1'b0}}, cut_s2_q}) <= wc) &&
      ($signed({{(CNT_W - ND_W) {1'b0}}, cut_nd2_q}) <= dc);
  reg [WD-1:0] cw2_q, cw3_q;
  reg signed [CNT_W-1:0] cd2_q, cd3_q;
  reg wc_pos_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw2_q <= {WD{1'b0}};
      cw3_q <= {WD{1'b0}};
      cd2_q <= {CNT_W{1'b0}};
      cd3_q <= {CNT_W{1'b0}};
      wc_pos_q <= 1'b0;
      lap_split <= {WD{1'b0}};
    end else if (lap_start) begin
      cw2_q <= {WD{1'b0}};
      cw3_q <= {WD{1'b0}};
      cd2_q <= {CNT_W{1'b0}};
      cd3_q <= {CNT_W{1'b0}};
      wc_pos_q <= 1'b0;
      lap_split <= {WD{1'b0}};
    end else if (cut_calc_q) begin
      wc_pos_q <= wc > 0;
      lap_split <= cut_room ? {{(WD - OH_W) {1'b0}}, cut_ohc_q} : lw_q[WD-1:0];
      if (na_fits) begin
        cw2_q <= cut_s2_q[WD-1:0];
        cd2_q <= $signed({{(CNT_W - ND_W) {1'b0}}, cut_nd2_q});
        cw3_q <= wc[WD-1:0] - cut_s2_q[WD-1:0];
        cd3_q <= dc - $signed({{(CNT_W - ND_W) {1'b0}}, cut_nd2_q});
      end else begin
        cw2_q <= wc[WD-1:0];
        cd2_q <= dc;
        cw3_q <= {WD{1'b0}};
        cd3_q <= {CNT_W{1'b0}};
      end
    end
  end

  // finish once the last position and the cut words have settled
  reg draining_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
      lap_done   <= 1'b0;
    end else begin
      lap_done <= 1'b0;
      if (lap_start) begin
        draining_q <= 1'b1;
      end else if (draining_q && !issue_q && (lv_q == 6'd0) && !cut_calc_q) begin
        draining_q <= 1'b0;
        lap_done   <= 1'b1;
      end
    end
  end

  assign lap_cut_words = wc_pos_q;
  assign lap_scan[LR_SCAN_NT_LSB+:9] = {{(8 - OW) {1'b0}}, nt_q};
  assign lap_scan[LR_SCAN_CUT] = cut_q;
  assign lap_scan[LR_SCAN_CUTO_LSB+:8] = {{(8 - OW) {1'b0}}, cuto_q};
  assign lap_scan[LR_SCAN_CW2_LSB+:WD] = cw2_q;
  assign lap_scan[LR_SCAN_CW3_LSB+:WD] = cw3_q;
  assign lap_scan[LR_SCAN_CD2_LSB+:CNT_W] = cd2_q;
  assign lap_scan[LR_SCAN_CD3_LSB+:CNT_W] = cd3_q;

  // The fraction bits of a scaled want are dropped, and a want scaled by at
  // most one never passes the want's own width.
  wire lap_unused = ^{scaled[FRAC_W-1:0], scaled[SCALE_W-1:WS_W+FRAC_W]};

  // ONU at a lap position, its address bits reversed
  function automatic [OW-1:0] reverse;
    input [OW-1:0] position;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < OW; bit_index = bit_index + 1) begin
        reverse[bit_index] = position[OW-1-bit_index];
      end
    end
  endfunction

endmodule
