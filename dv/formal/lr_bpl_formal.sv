// Burst planner proof harness
module lr_bpl_formal #(
    parameter integer NPORT = 2,
    parameter integer NONU = 8,
    parameter integer NGRANT = 16,
    parameter integer NBURST = 12,
    parameter integer NALLOC = 8,
    parameter integer WINDOWS = 0,
    parameter integer PLAN_END_BY = 0
) (
    input wire clk,
    input wire [NPORT-1:0] co,
    input wire asg_plan_start,
    input wire [1:0] asg_plan_port,
    input wire asg_plan_kind,
    input wire asg_plan_bank,
    input wire [15:0] asg_plan_frame,
    input wire asg_gr_valid,
    input wire [56:0] asg_gr_data,
    input wire asg_plan_end,
    input wire [NPORT*2*43-1:0] qwn_win
);

  localparam integer FRAME_WORDS = 38880;
  localparam integer NWORD = 20;

  integer i, j, e;

  // reset for the first cycle only
  reg rst_n = 1'b0;
  reg open_cycle_q = 1'b0;
  reg [5:0] cycle_q = 6'd0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
    open_cycle_q <= !rst_n;
    if (cycle_q != 6'd63) cycle_q <= cycle_q + 6'd1;
  end

  // Fix the burst profiles, guard, preamble and delimiter, so that the
  // solver only searches the records. Bank 1 uses longer overheads than bank 0.
  localparam [95:0] PROFILES_BANK0 = {
    8'd6, 8'd40, 8'd32, 8'd4, 8'd20, 8'd16, 8'd2, 8'd8, 8'd4, 8'd1, 8'd2, 8'd1
  };
  localparam [95:0] PROFILES_BANK1 = {
    8'd8, 8'd160, 8'd64, 8'd6, 8'd80, 8'd32, 8'd4, 8'd32, 8'd16, 8'd2, 8'd12, 8'd8
  };
  reg [NPORT*2*320-1:0] csr_pcfg;
  always @(*) begin
    csr_pcfg = {NPORT * 2 * 320{1'b0}};
    for (i = 0; i < NPORT * 2; i = i + 1) begin
      csr_pcfg[i*320+20+:96] = (i % 2 == 0) ? PROFILES_BANK0 : PROFILES_BANK1;
    end
  end

  // job row of the plan's port and bank, overheads only, as lr_csr holds it
  reg [155:0] csr_job_cfg;
  always @(*) begin
    csr_job_cfg = 156'd0;
    for (i = 0; i < NPORT * 2; i = i + 1) begin
      if (i == asg_plan_port * 2 + asg_plan_bank) begin
        for (j = 0; j < 4; j = j + 1) begin
          csr_job_cfg[20+j*8+:8] = csr_pcfg[i*320+20+j*24+:8] + csr_pcfg[i*320+20+j*24+8+:8] +
              csr_pcfg[i*320+20+j*24+16+:8];
        end
      end
    end
  end

  wire bpl_busy;
  wire bpl_wr_en;
  wire [1:0] bpl_wr_port;
  wire bpl_wr_kind;
  wire [8:0] bpl_wr_addr;
  wire [54:0] bpl_wr_data;
  wire bpl_done;
  wire [1:0] bpl_done_port;
  wire bpl_done_kind;
  wire [9:0] bpl_done_len;
  wire bpl_done_ok;

  lr_bpl #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT),
      .NBURST(NBURST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .co(co),
      .asg_plan_start(asg_plan_start),
      .asg_plan_port(asg_plan_port),
      .asg_plan_kind(asg_plan_kind),
      .asg_plan_bank(asg_plan_bank),
      .asg_plan_frame(asg_plan_frame),
      .asg_gr_valid(asg_gr_valid),
      .asg_gr_data(asg_gr_data),
      .asg_plan_end(asg_plan_end),
      .csr_job_cfg(csr_job_cfg),
      .qwn_win(qwn_win),
      .bpl_busy(bpl_busy),
      .bpl_wr_en(bpl_wr_en),
      .bpl_wr_port(bpl_wr_port),
      .bpl_wr_kind(bpl_wr_kind),
      .bpl_wr_addr(bpl_wr_addr),
      .bpl_wr_data(bpl_wr_data),
      .bpl_done(bpl_done),
      .bpl_done_port(bpl_done_port),
      .bpl_done_kind(bpl_done_kind),
      .bpl_done_len(bpl_done_len),
      .bpl_done_ok(bpl_done_ok)
  );

  // The planner marks the descriptor that opens a burst only internally.
  wire wr_first = dut.u_walk.walk_wr_first;

  // record fields
  wire [9:0] gr_alloc = asg_gr_data[9:0];
  wire [7:0] gr_onu = asg_gr_data[17:10];
  wire [1:0] gr_prof = asg_gr_data[19:18];
  wire [15:0] gr_size = asg_gr_data[35:20];
  wire [15:0] gr_anchor = asg_gr_data[51:36];
  wire [1:0] gr_spread = asg_gr_data[53:52];
  wire gr_window = asg_gr_data[56];

  // plan as lr_asg sends it
  reg in_plan_q = 1'b0;
  wire take = rst_n && asg_gr_valid && (in_plan_q || asg_plan_start);

  always @(posedge clk) begin
    if (!rst_n) in_plan_q <= 1'b0;
    else if (asg_plan_end) in_plan_q <= 1'b0;
    else if (asg_plan_start) in_plan_q <= 1'b1;
  end

  // overheads of the plan's bank, taken at the plan start
  reg [9:0] oh_q[0:3];
  reg [9:0] oh_now[0:3];
  reg [9:0] oh_max;
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      oh_now[i] = 10'd0;
      for (j = 0; j < NPORT * 2; j = j + 1) begin
        if (j == asg_plan_port * 2 + asg_plan_bank) begin
          oh_now[i] = {2'b00, csr_pcfg[j*320+20+i*24+:8]} + {2'b00, csr_pcfg[j*320+20+i*24+8+:8]}
              + {2'b00, csr_pcfg[j*320+20+i*24+16+:8]};
        end
      end
    end
    oh_max = 10'd0;
    for (i = 0; i < 4; i = i + 1) begin
      if (oh_q[i] > oh_max) oh_max = oh_q[i];
    end
  end

  always @(posedge clk) begin
    if (asg_plan_start && !bpl_busy) begin
      for (i = 0; i < 4; i = i + 1) oh_q[i] <= oh_now[i];
    end
  end

  // quiet windows of the plan's port, taken at the plan start, none for a
  // fallback-kind plan
  reg [1:0] win_valid_q = 2'b00;
  reg [9:0] win_alloc_q[0:1];
  reg [NWORD-1:0] win_start_q[0:1];
  reg [NWORD-1:0] win_len_q[0:1];
  reg [42:0] win_entry;
  always @(posedge clk) begin
    if (asg_plan_start && !bpl_busy) begin
      for (i = 0; i < 2; i = i + 1) begin
        win_entry = 43'd0;
        for (j = 0; j < NPORT; j = j + 1) begin
          if (j == asg_plan_port) win_entry = qwn_win[(j*2+i)*43+:43];
        end
        win_valid_q[i] <= win_entry[0] && !asg_plan_kind;
        win_alloc_q[i] <= win_entry[10:1];
        win_start_q[i] <= win_entry[26:11];
        win_len_q[i]   <= win_entry[42:27];
      end
    end
  end

  // overhead of the record
  wire [9:0] gr_oh = oh_q[gr_prof];
  wire [9:0] gr_oh_now = oh_now[gr_prof];
  wire [9:0] rec_oh = asg_plan_start ? gr_oh_now : gr_oh;

  // anchored grants of the record, per eighth
  reg [15:0] share[0:7];
  reg [3:0] anchor_grants;
  reg [NWORD-1:0] anchor_oh;
  always @(*) begin
    anchor_grants = 4'd0;
    anchor_oh = 0;
    for (e = 0; e < 8; e = e + 1) begin
      share[e] = 16'd0;
      case (gr_spread)
        2'd1: if (e % 4 == 0) share[e] = (gr_anchor >> 1) + ((e / 4) < gr_anchor[0:0]);
        2'd2: if (e % 2 == 0) share[e] = (gr_anchor >> 2) + ((e / 2) < gr_anchor[1:0]);
        2'd3: share[e] = (gr_anchor >> 3) + (e < gr_anchor[2:0]);
        default: share[e] = 16'd0;
      endcase
      if (share[e] != 16'd0) begin
        anchor_grants = anchor_grants + 4'd1;
        anchor_oh = anchor_oh + rec_oh;
      end
    end
  end

  // budget of the assignment engine, summed over the plan
  reg [NWORD-1:0] words_q = 0;
  reg [NWORD-1:0] grants_q = 0;
  reg [NWORD-1:0] bursts_q = 0;
  reg [7:0] eighth_used_q = 8'd0;
  reg [NWORD-1:0] cluster_len_q[0:7];
  reg [NONU-1:0] onu_open_q = {NONU{1'b0}};
  reg [NONU-1:0] onu_named_q = {NONU{1'b0}};
  reg [1:0] onu_prof_q[0:NONU-1];
  reg [NALLOC-1:0] alloc_seen_q = {NALLOC{1'b0}};
  reg [NWORD-1:0] asked_q[0:NALLOC-1];

  wire gr_regular = gr_size != 16'd0;
  wire gr_opens = gr_regular && (asg_plan_start || !onu_open_q[gr_onu]);
  reg [7:0] rec_eighths;
  always @(*) begin
    for (e = 0; e < 8; e = e + 1) rec_eighths[e] = share[e] != 16'd0;
  end

  always @(posedge clk) begin
    if (asg_plan_start && !bpl_busy) begin
      words_q <= 0;
      grants_q <= 0;
      bursts_q <= 0;
      eighth_used_q <= 8'd0;
      for (e = 0; e < 8; e = e + 1) cluster_len_q[e] <= 0;
      onu_open_q   <= {NONU{1'b0}};
      onu_named_q  <= {NONU{1'b0}};
      alloc_seen_q <= {NALLOC{1'b0}};
      for (i = 0; i < NALLOC; i = i + 1) asked_q[i] <= 0;
    end
    if (take) begin
      words_q <= (asg_plan_start ? 0 : words_q) + gr_size + (gr_opens ? rec_oh : 10'd0)
          + gr_anchor + anchor_oh;
      grants_q <= (asg_plan_start ? 0 : grants_q) + gr_regular + anchor_grants;
      bursts_q <= (asg_plan_start ? 0 : bursts_q) + gr_opens + anchor_grants;
      eighth_used_q <= (asg_plan_start ? 8'd0 : eighth_used_q) | rec_eighths;
      for (e = 0; e < 8; e = e + 1) begin
        cluster_len_q[e] <= (asg_plan_start ? 0 : cluster_len_q[e])
            + (rec_eighths[e] ? share[e] + rec_oh : 0);
      end
      if (gr_regular) onu_open_q[gr_onu] <= 1'b1;
      onu_named_q[gr_onu] <= 1'b1;
      onu_prof_q[gr_onu] <= gr_prof;
      alloc_seen_q[gr_alloc] <= 1'b1;
      asked_q[gr_alloc] <= gr_size + gr_anchor;
    end
  end

  // Every window costs its words, its grant and burst, and the obstacle
  // reserve like a cluster.
  reg [3:0] nobs;
  reg [NWORD-1:0] reserve;
  always @(*) begin
    nobs = 4'd0;
    reserve = 0;
    for (e = 0; e < 8; e = e + 1) begin
      if (eighth_used_q[e]) begin
        nobs = nobs + 4'd1;
        reserve = reserve + oh_max + 1;
      end
    end
    for (i = 0; i < 2; i = i + 1) begin
      if (win_valid_q[i]) begin
        nobs = nobs + 4'd2;
        reserve = reserve + oh_max + 1 + win_len_q[i];
      end
    end
  end

  // Place the clusters around the windows as lr_qwn checks a request, so
  // that only plans whose moved clusters stay inside the frame are searched.
  reg [NWORD-1:0] lay_prev;
  reg [NWORD-1:0] lay_pos;
  reg [NWORD-1:0] lay_near;
  reg lay_placed;
  always @(*) begin
    lay_prev = 0;
    for (e = 0; e < 8; e = e + 1) begin
      if (eighth_used_q[e]) begin
        lay_pos = (lay_prev > e * 4860) ? lay_prev : e * 4860;
        lay_placed = 1'b0;
        for (i = 0; i < 2; i = i + 1) begin
          if (win_valid_q[i] && !lay_placed && win_start_q[i] < lay_pos + cluster_len_q[e] &&
              win_start_q[i] + win_len_q[i] > lay_pos) begin
            lay_near = lay_prev;
            if (i == 1 && win_valid_q[0] && win_start_q[0] + win_len_q[0] > lay_near)
              lay_near = win_start_q[0] + win_len_q[0];
            if (win_start_q[i] >= lay_near + cluster_len_q[e]) begin
              lay_pos = win_start_q[i] - cluster_len_q[e];
              lay_placed = 1'b1;
            end else begin
              lay_pos = win_start_q[i] + win_len_q[i];
            end
          end
        end
        lay_prev = lay_pos + cluster_len_q[e];
      end
    end
  end

  // legal plans
  always @(*) begin
    if (rst_n) begin
      assume (asg_plan_start == open_cycle_q);
      assume (!asg_gr_valid || in_plan_q || asg_plan_start);
      assume (!asg_plan_end || in_plan_q || asg_plan_start);
      assume (!asg_plan_start || asg_plan_port < NPORT);
      if (take) begin
        assume (!gr_window);
        assume (gr_spread != 2'd0 || gr_anchor == 16'd0);
        assume (gr_onu < NONU);
        assume (gr_alloc < NALLOC);
        assume (asg_plan_start || !alloc_seen_q[gr_alloc]);
        assume (asg_plan_start || !onu_named_q[gr_onu] || onu_prof_q[gr_onu] == gr_prof);
      end
      assume (words_q + reserve <= FRAME_WORDS);
      assume (grants_q + nobs <= NGRANT);
      assume (bursts_q + nobs <= NBURST);
      for (i = 0; i < 2; i = i + 1) begin
        if (win_valid_q[i]) begin
          assume (win_len_q[i] != 0);
          assume (win_start_q[i] + win_len_q[i] <= FRAME_WORDS);
          assume (win_alloc_q[i] < NALLOC);
        end
      end
      if (win_valid_q == 2'b11) assume (win_start_q[0] + win_len_q[0] <= win_start_q[1]);

      // WINDOWS 0 keeps every window entry empty. Otherwise PLAN_END_BY closes
      // the plan by that cycle, so that the deep proof searches a few records
      // only, and the cluster layout is checked once in the cycle after.
      if (WINDOWS == 0) begin
        for (j = 0; j < NPORT * 2; j = j + 1) assume (!qwn_win[j*43]);
      end else begin
        if (cycle_q >= PLAN_END_BY) assume (!in_plan_q || asg_plan_end);
        if (cycle_q == PLAN_END_BY + 1) assume (lay_prev <= FRAME_WORDS);
      end
    end
  end

  // descriptors of the plan
  wire [9:0] wr_alloc = bpl_wr_data[9:0];
  wire [15:0] wr_start = bpl_wr_data[25:10];
  wire [15:0] wr_size = bpl_wr_data[41:26];
  wire [1:0] wr_prof = bpl_wr_data[43:42];
  wire [7:0] wr_onu = bpl_wr_data[53:46];
  wire wr_window = bpl_wr_data[54];
  wire [NWORD-1:0] wr_lo = wr_start - ((wr_first && !wr_window) ? oh_q[wr_prof] : 10'd0);
  wire [NWORD-1:0] wr_hi = wr_start + wr_size;

  reg [NGRANT-1:0] mask_q = {NGRANT{1'b0}};
  reg [NWORD-1:0] lo_q[0:NGRANT-1];
  reg [NWORD-1:0] hi_q[0:NGRANT-1];
  reg [15:0] start_q[0:NGRANT-1];
  reg [7:0] onu_q[0:NGRANT-1];
  reg [NGRANT-1:0] first_q;
  reg [NWORD-1:0] written_q[0:NALLOC-1];
  reg [1:0] win_written_q = 2'b00;

  always @(posedge clk) begin
    if (asg_plan_start && !bpl_busy) begin
      mask_q <= {NGRANT{1'b0}};
      win_written_q <= 2'b00;
      for (i = 0; i < NALLOC; i = i + 1) written_q[i] <= 0;
    end else if (bpl_wr_en && bpl_wr_addr < NGRANT) begin
      mask_q[bpl_wr_addr] <= 1'b1;
      lo_q[bpl_wr_addr] <= wr_lo;
      hi_q[bpl_wr_addr] <= wr_hi;
      start_q[bpl_wr_addr] <= wr_start;
      onu_q[bpl_wr_addr] <= wr_onu;
      first_q[bpl_wr_addr] <= wr_first;
      for (i = 0; i < NALLOC; i = i + 1) begin
        if (wr_alloc == i && !wr_window) written_q[i] <= written_q[i] + wr_size;
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (wr_window && win_valid_q[i] && wr_start == win_start_q[i]) win_written_q[i] <= 1'b1;
      end
    end
  end

  // every descriptor as it is written
  always @(*) begin
    if (rst_n && bpl_wr_en) begin
      assert (bpl_wr_addr < NGRANT);
      assert (!mask_q[bpl_wr_addr]);
      assert (wr_size != 16'd0);
      assert (wr_alloc < NALLOC);
      assert (!wr_first || wr_window || wr_start >= oh_q[wr_prof]);
      assert (wr_hi <= FRAME_WORDS);
      if (wr_window) begin
        assert (wr_first && bpl_wr_data[45] && !bpl_wr_data[44]);
        assert ((win_valid_q[0] && wr_start == win_start_q[0] && wr_size == win_len_q[0] &&
                 wr_alloc == win_alloc_q[0] && !win_written_q[0]) ||
                (win_valid_q[1] && wr_start == win_start_q[1] && wr_size == win_len_q[1] &&
                 wr_alloc == win_alloc_q[1] && !win_written_q[1]));
      end
      for (j = 0; j < NGRANT; j = j + 1) begin
        if (mask_q[j]) begin
          assert (wr_hi <= lo_q[j] || hi_q[j] <= wr_lo);
          assert ((j < bpl_wr_addr) == (start_q[j] < wr_start));
        end
      end
    end
  end

  // the whole map at the end of the plan
  reg [NWORD-1:0] burst_count;
  reg [NWORD-1:0] asked_total;
  reg [NWORD-1:0] written_total;
  always @(*) begin
    burst_count = 0;
    for (j = 0; j < NGRANT; j = j + 1) burst_count = burst_count + (mask_q[j] && first_q[j]);
    asked_total   = 0;
    written_total = 0;
    for (i = 0; i < NALLOC; i = i + 1) begin
      asked_total   = asked_total + (alloc_seen_q[i] ? asked_q[i] : 0);
      written_total = written_total + written_q[i];
    end
  end

  always @(*) begin
    if (rst_n && bpl_done && bpl_done_ok) begin
      assert (bpl_done_len <= NGRANT);
      assert (burst_count <= NBURST);
      for (j = 0; j < NGRANT; j = j + 1) begin
        assert (mask_q[j] == (j < bpl_done_len));
        if (j > 0 && mask_q[j] && !first_q[j]) begin
          assert (start_q[j] == hi_q[j-1] && onu_q[j] == onu_q[j-1]);
        end
      end
      assert (mask_q[0] == 1'b0 || first_q[0]);
      for (i = 0; i < NALLOC; i = i + 1) begin
        assert (written_q[i] == (alloc_seen_q[i] ? asked_q[i] : 0));
      end
      assert (win_written_q == win_valid_q);
    end
  end

  // reachable plans
  always @(*) begin
    if (rst_n) begin
      cover (bpl_wr_en && !wr_first);
      cover (bpl_done && bpl_done_ok && bpl_done_len != 0);
      cover (bpl_done && !bpl_done_ok);
      cover (bpl_wr_en && eighth_used_q != 8'd0);
      if (WINDOWS != 0) begin
        cover (bpl_wr_en && wr_window && grants_q != 0);
        cover (bpl_wr_en && wr_window && eighth_used_q != 8'd0);
        cover (bpl_wr_en && wr_window && win_written_q != 2'b00);
      end
    end
  end

endmodule
