// Map emission proof harness
module lr_map_formal #(
    parameter integer NPORT  = 2,
    parameter integer NONU   = 8,
    parameter integer NGRANT = 4,
    parameter [NPORT-1:0] CHECK_PORTS = {NPORT{1'b1}},
    parameter [4:0] CHECK_GROUPS = 5'b11111,
    parameter [1:0] ASSUME_LEMMAS = 2'b00
) (
    input wire clk,
    input wire [NPORT-1:0] fs,
    input wire [NPORT-1:0] co,
    input wire plan_start,
    input wire [1:0] plan_port,
    input wire plan_kind,
    input wire bpl_wr_en,
    input wire [8:0] bpl_wr_addr,
    input wire [54:0] bpl_wr_data,
    input wire bpl_done,
    input wire [9:0] bpl_done_len,
    input wire bpl_done_ok,
    input wire bpl_done_bank,
    input wire [NPORT-1:0] csr_flip,
    input wire [NPORT*NONU-1:0] csr_onu_en,
    input wire [NPORT*16-1:0] csr_frame_num,
    input wire [NPORT-1:0] gd_ready,
    input wire [NPORT-1:0] map_rp_ready
);

  localparam integer ME_W = 55;
  localparam integer GD_W = 47;
  localparam integer RP_W = 61;
  localparam integer AW = $clog2(NGRANT);
  localparam integer OW = $clog2(NONU);

  // compared fields, the low allocation bits and the ONU
  localparam integer TAG_W = 4;
  localparam integer KEY_W = TAG_W + OW;

  // property groups and the lemmas that a task may assume
  localparam integer GROUP_ORDER = 0;
  localparam integer GROUP_CUTOFF = 1;
  localparam integer GROUP_REPLAY = 2;
  localparam integer GROUP_REGION = 3;
  localparam integer GROUP_READER = 4;
  localparam integer LEMMA_REGION = 0;
  localparam integer LEMMA_READER = 1;

  // Stop a task that assumes a lemma it checks, or that checks the region
  // lemma on top of any lemma, so that no lemma rests on itself.
  if (CHECK_GROUPS[GROUP_REGION] && ASSUME_LEMMAS != 2'b00) begin : g_region_alone
    $error("the region lemma is checked with a lemma assumed");
  end
  if (CHECK_GROUPS[GROUP_READER] && ASSUME_LEMMAS[LEMMA_READER]) begin : g_reader_alone
    $error("the reader lemma is assumed where it is checked");
  end

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // one plan at a time, as lr_bpl sends it
  reg plan_open_q = 1'b0;
  reg [1:0] plan_port_q = 2'd0;
  reg plan_kind_q = 1'b0;
  reg [NGRANT-1:0] plan_mask_q = {NGRANT{1'b0}};

  wire [NPORT-1:0] gd_valid;
  wire [NPORT*GD_W-1:0] gd_data;
  wire [NPORT-1:0] map_rp_valid;
  wire [NPORT*RP_W-1:0] map_rp_data;
  wire [NPORT-1:0] map_replay_busy;
  wire [NPORT-1:0] map_co_valid;
  wire [NPORT-1:0] map_co_used;
  wire [NPORT-1:0] map_ev_valid;
  wire [NPORT*32-1:0] map_ev_data;
  wire [NPORT-1:0] map_standby_busy;

  lr_map #(
      .NPORT (NPORT),
      .NONU  (NONU),
      .NGRANT(NGRANT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fs(fs),
      .co(co),
      .bpl_wr_en(bpl_wr_en),
      .bpl_wr_port(plan_port_q),
      .bpl_wr_kind(plan_kind_q),
      .bpl_wr_addr(bpl_wr_addr),
      .bpl_wr_data(bpl_wr_data),
      .bpl_done(bpl_done),
      .bpl_done_port(plan_port_q),
      .bpl_done_kind(plan_kind_q),
      .bpl_done_len(bpl_done_len),
      .bpl_done_ok(bpl_done_ok),
      .bpl_done_bank(bpl_done_bank),
      .csr_flip(csr_flip),
      .csr_onu_en(csr_onu_en),
      .csr_frame_num(csr_frame_num),
      .gd_valid(gd_valid),
      .gd_ready(gd_ready),
      .gd_data(gd_data),
      .map_rp_valid(map_rp_valid),
      .map_rp_ready(map_rp_ready),
      .map_rp_data(map_rp_data),
      .map_replay_busy(map_replay_busy),
      .map_co_valid(map_co_valid),
      .map_co_used(map_co_used),
      .map_ev_valid(map_ev_valid),
      .map_ev_data(map_ev_data),
      .map_standby_busy(map_standby_busy),
      .map_bank_busy()
  );

  // track the plan
  always @(posedge clk) begin
    if (!rst_n) begin
      plan_open_q <= 1'b0;
    end else if (plan_start) begin
      plan_open_q <= 1'b1;
      plan_port_q <= plan_port;
      plan_kind_q <= plan_kind;
      plan_mask_q <= {NGRANT{1'b0}};
    end else begin
      if (bpl_wr_en) plan_mask_q[bpl_wr_addr[AW-1:0]] <= 1'b1;
      if (bpl_done) plan_open_q <= 1'b0;
    end
  end

  // per-port state for the plan rules
  wire [NPORT-1:0] job_queued;
  wire [NPORT-1:0] rp_open;

  // one emission start per cycle, round robin from the port after the last one started
  wire [NPORT-1:0] start_req;
  reg [NPORT-1:0] start_gnt;
  reg [1:0] start_last_q = NPORT - 1;
  integer s, t;
  always @(*) begin
    start_gnt = {NPORT{1'b0}};
    for (s = 1; s <= NPORT; s = s + 1) begin
      t = (start_last_q + s) % NPORT;
      if (start_req[t] && start_gnt == {NPORT{1'b0}}) start_gnt[t] = 1'b1;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) start_last_q <= NPORT - 1;
    else begin
      for (s = 0; s < NPORT; s = s + 1) if (start_gnt[s]) start_last_q <= s;
    end
  end

  reg [NGRANT-1:0] len_mask;
  integer a;
  always @(*) begin
    for (a = 0; a < NGRANT; a = a + 1) len_mask[a] = a < bpl_done_len;
  end

  // legal plans
  always @(*) begin
    if (rst_n) begin
      assume (!plan_start || !plan_open_q);
      assume (!plan_start || plan_port < NPORT);
      assume (!plan_start || plan_kind == 1'b1 || (job_queued[plan_port] &&
          !map_replay_busy[plan_port] && !co[plan_port]));
      assume (!plan_start || plan_kind == 1'b0 || !map_standby_busy[plan_port]);
      assume (!bpl_wr_en || (plan_open_q && !plan_start));
      assume (!bpl_wr_en || bpl_wr_addr < NGRANT);
      assume (!bpl_wr_en || bpl_wr_data[53:46] < NONU);
      assume (!bpl_done || (plan_open_q && !plan_start && !bpl_wr_en));
      assume (!bpl_done || bpl_done_ok || (plan_kind_q == 1'b0 && bpl_done_len == 0));
      assume (!bpl_done || !bpl_done_ok || (bpl_done_len <= NGRANT &&
          (plan_mask_q & len_mask) == len_mask));
    end
  end

  genvar gport;
  generate
    for (gport = 0; gport < NPORT; gport = gport + 1) begin : g_port
      localparam [1:0] PORT = gport;

      // strobes alternate, FS first, with two free cycles between
      reg strobe_co_q = 1'b0;
      reg [1:0] gap_q = 2'd3;
      reg queued_q = 1'b0;
      reg fb_plan_q = 1'b0;
      reg fs_q = 1'b0;

      always @(posedge clk) begin
        fs_q <= fs[gport];
        if (fs[gport] || co[gport]) gap_q <= 2'd0;
        else if (gap_q != 2'd3) gap_q <= gap_q + 2'd1;
        if (fs[gport]) strobe_co_q <= 1'b1;
        if (co[gport]) strobe_co_q <= 1'b0;
        if (!rst_n) queued_q <= 1'b0;
        else if (fs[gport]) queued_q <= 1'b1;
        else if (co[gport] || (plan_start && plan_kind == 1'b0 && plan_port == PORT))
          queued_q <= 1'b0;
        if (!rst_n) fb_plan_q <= 1'b0;
        else if (plan_start && plan_kind == 1'b1 && plan_port == PORT) fb_plan_q <= 1'b1;
        else if (bpl_done && plan_kind_q == 1'b1 && plan_port_q == PORT) fb_plan_q <= 1'b0;
      end
      assign job_queued[gport] = queued_q;

      always @(*) begin
        if (rst_n) begin
          assume (!(fs[gport] && co[gport]));
          assume (!(fs[gport] || co[gport]) || gap_q == 2'd3);
          assume (!fs[gport] || !strobe_co_q);
          assume (!co[gport] || strobe_co_q);
          assume (!csr_flip[gport] || (fs_q && !fb_plan_q));
          assume (!co[gport] || !rp_open[gport]);
        end
        assume (!rst_n || !(plan_start && plan_port == PORT && plan_kind) || !csr_flip[gport]);
      end

      // reference region roles, lengths and contents
      reg build_q = 1'b0;
      reg fb_act_q = 1'b0;
      reg [9:0] len_q[0:3];
      reg [KEY_W-1:0] shadow_q[0:4*NGRANT-1];
      reg shadow_window_q[0:4*NGRANT-1];
      reg armed_q = 1'b0;
      reg pend_q = 1'b0;
      reg pend_region_q = 1'b0;
      reg pend_started_q = 1'b0;
      reg sent_q = 1'b0;
      reg sent_old_q = 1'b0;
      integer r;

      wire mine = plan_port_q == PORT;
      wire [1:0] wr_region = plan_kind_q ? {1'b1, ~fb_act_q} : {1'b0, build_q};
      reg done_q = 1'b0;
      reg done_ok_q = 1'b0;
      reg done_kind_q = 1'b0;
      reg [9:0] done_len_q = 10'd0;

      // emission reference
      reg em_q = 1'b0;
      reg em_fb_q = 1'b0;
      reg [1:0] em_region_q = 2'd0;
      reg [NONU-1:0] em_filter_q = {NONU{1'b0}};
      reg [AW:0] em_index_q = 0;
      reg [9:0] em_len_q = 10'd0;
      reg em_sent_q = 1'b0;
      reg used_q = 1'b0;
      reg co_q = 1'b0;
      reg fb_start_q = 1'b0;
      reg fb_region_q = 1'b0;

      // replay reference
      reg rp_q = 1'b0;
      reg [1:0] rp_region_q = 2'd0;
      reg rp_filter_late_q = 1'b0;
      reg [NONU-1:0] rp_filter_q = {NONU{1'b0}};
      reg [3:0] rp_tag_q = 4'd0;
      reg [AW:0] rp_index_q = 0;
      reg [9:0] rp_len_q = 10'd0;
      reg rp_sent_q = 1'b0;
      assign rp_open[gport] = rp_q;

      wire [NONU-1:0] onu_en = csr_onu_en[gport*NONU+:NONU];
      wire used = pend_q && sent_old_q;
      wire pend_start = pend_q && !pend_started_q && !em_q && !co[gport];
      assign start_req[gport] = fb_start_q || pend_start;
      wire em_start = start_gnt[gport];
      wire [1:0] em_start_region = fb_start_q ? {1'b1, fb_region_q} : {1'b0, pend_region_q};

      // port outputs
      wire gd_v = gd_valid[gport];
      wire gd_r = gd_ready[gport];
      wire [GD_W-1:0] gd_d = gd_data[gport*GD_W+:GD_W];
      wire rp_v = map_rp_valid[gport];
      wire rp_r = map_rp_ready[gport];
      wire [RP_W-1:0] rp_d = map_rp_data[gport*RP_W+:RP_W];

      // next kept entry of the emission and of the replay
      reg em_found, em_more, rp_found, rp_more;
      reg [KEY_W-1:0] em_entry, rp_entry;
      reg [AW:0] em_at, rp_at;
      integer k;
      always @(*) begin
        em_found = 1'b0;
        em_more = 1'b0;
        em_entry = {KEY_W{1'b0}};
        em_at = 0;
        rp_found = 1'b0;
        rp_more = 1'b0;
        rp_entry = {KEY_W{1'b0}};
        rp_at = 0;
        for (k = 0; k < NGRANT; k = k + 1) begin
          if (k >= em_index_q && k < em_len_q &&
              (em_filter_q[shadow_q[em_region_q*NGRANT+k][TAG_W+:OW]] ||
               shadow_window_q[em_region_q*NGRANT+k])) begin
            if (em_found) em_more = 1'b1;
            else begin
              em_found = 1'b1;
              em_entry = shadow_q[em_region_q*NGRANT+k];
              em_at = k;
            end
          end
          if (k >= rp_index_q && k < rp_len_q &&
              (rp_filter_q[shadow_q[rp_region_q*NGRANT+k][TAG_W+:OW]] ||
               shadow_window_q[rp_region_q*NGRANT+k])) begin
            if (rp_found) rp_more = 1'b1;
            else begin
              rp_found = 1'b1;
              rp_entry = shadow_q[rp_region_q*NGRANT+k];
              rp_at = k;
            end
          end
        end
      end

      wire [TAG_W:0] gd_expect = em_found ? {!em_more, em_entry[TAG_W-1:0]} : {1'b1, {TAG_W{1'b0}}};
      wire [4+KEY_W:0] rp_expect = rp_found ? {!rp_more, rp_tag_q, rp_entry} :
          {1'b1, rp_tag_q, {KEY_W{1'b0}}};
      wire [TAG_W:0] gd_key = {gd_d[GD_W-1], gd_d[TAG_W-1:0]};
      wire [4+KEY_W:0] rp_key = {rp_d[59], rp_d[58-:4], rp_d[46+:OW], rp_d[TAG_W-1:0]};
      wire gd_take = gd_v && gd_r;
      wire rp_take = rp_v && rp_r && !rp_filter_late_q;

      reg gd_wait_q = 1'b0;
      reg [TAG_W:0] gd_hold_q;
      reg co_hold_q = 1'b0;

      always @(posedge clk) begin
        if (!rst_n) begin
          build_q  <= 1'b0;
          fb_act_q <= 1'b0;
          for (r = 0; r < 4; r = r + 1) len_q[r] <= 10'd0;
          armed_q <= 1'b0;
          pend_q <= 1'b0;
          sent_q <= 1'b0;
          sent_old_q <= 1'b0;
          done_q <= 1'b0;
          em_q <= 1'b0;
          rp_q <= 1'b0;
          co_q <= 1'b0;
          fb_start_q <= 1'b0;
          gd_wait_q <= 1'b0;
          rp_filter_late_q <= 1'b0;
        end else begin
          // copy the writes of this port's plans, one cycle late like the unit
          // quiet-window entries pass the ONU filter
          if (bpl_wr_en && mine) begin
            shadow_q[wr_region*NGRANT+bpl_wr_addr[AW-1:0]] <= {
              bpl_wr_data[46+:OW], bpl_wr_data[TAG_W-1:0]
            };
            shadow_window_q[wr_region*NGRANT+bpl_wr_addr[AW-1:0]] <= bpl_wr_data[54];
          end
          done_q <= bpl_done && mine;
          done_ok_q <= bpl_done_ok;
          done_kind_q <= plan_kind_q;
          done_len_q <= bpl_done_len;
          if (csr_flip[gport]) fb_act_q <= ~fb_act_q;

          // accept a finished plan
          if (done_q && done_kind_q && done_ok_q) len_q[{1'b1, ~fb_act_q}] <= done_len_q;
          if (done_q && !done_kind_q && done_ok_q && armed_q && !co[gport]) begin
            len_q[{1'b0, build_q}] <= done_len_q;
            build_q <= ~build_q;
            pend_q <= 1'b1;
            pend_region_q <= build_q;
            pend_started_q <= 1'b0;
            armed_q <= 1'b0;
          end

          // emissions
          if (em_start) fb_start_q <= 1'b0;
          if (em_start) begin
            em_q <= 1'b1;
            em_fb_q <= fb_start_q;
            em_region_q <= em_start_region;
            em_filter_q <= onu_en;
            em_index_q <= 0;
            em_len_q <= len_q[em_start_region];
            em_sent_q <= 1'b0;
            if (!fb_start_q) pend_started_q <= 1'b1;
          end
          if (gd_take) begin
            em_index_q <= em_at + 1'b1;
            em_sent_q  <= 1'b1;
            if (!em_more) em_q <= 1'b0;
            if (!em_more && !em_fb_q) sent_q <= 1'b1;
          end
          sent_old_q <= sent_q;

          // frame window
          if (fs[gport]) armed_q <= 1'b1;
          co_q <= co[gport];
          if (co[gport]) begin
            armed_q <= 1'b0;
            pend_q <= 1'b0;
            sent_q <= 1'b0;
            sent_old_q <= 1'b0;
            em_q <= 1'b0;
            used_q <= used;
            fb_start_q <= !used;
            fb_region_q <= fb_act_q;
            rp_q <= 1'b1;
            rp_region_q <= used ? {1'b0, pend_region_q} : {1'b1, fb_act_q};
            rp_filter_q <= em_filter_q;
            rp_filter_late_q <= !used;
            rp_tag_q <= csr_frame_num[gport*16+:4] + 4'd1;
            rp_index_q <= 0;
            rp_len_q <= used ? len_q[{1'b0, pend_region_q}] : len_q[{1'b1, fb_act_q}];
            rp_sent_q <= 1'b0;
          end

          // replay, with the enables of the fallback start
          if (rp_filter_late_q && em_start) begin
            rp_filter_q <= onu_en;
            rp_filter_late_q <= 1'b0;
          end
          if (rp_take) begin
            rp_index_q <= rp_at + 1'b1;
            rp_sent_q  <= 1'b1;
            if (!rp_more) rp_q <= 1'b0;
          end

          // held descriptor
          gd_wait_q <= gd_v && !gd_r;
          gd_hold_q <= gd_key;
        end
      end

      wire check = rst_n && CHECK_PORTS[gport];

      // emission order
      always @(*) begin
        if (check && CHECK_GROUPS[GROUP_ORDER]) begin
          assert (!gd_v || em_q);
          assert (!gd_take || em_found || !em_sent_q);
          assert (!gd_take || gd_key == gd_expect);
        end
      end

      // cut-off, held descriptor and region writes
      always @(*) begin
        if (check && CHECK_GROUPS[GROUP_CUTOFF]) begin
          assert (!co[gport] || !gd_v);
          assert (!gd_wait_q || co[gport] || (gd_v && gd_key == gd_hold_q));
          assert (!co_q || (map_co_valid[gport] && map_co_used[gport] == used_q));
          assert (!map_co_valid[gport] || co_q);
          assert (!(bpl_wr_en && mine && em_q && wr_region == em_region_q));
          assert (!(bpl_wr_en && mine && rp_q && wr_region == rp_region_q));
        end
      end

      // replay
      always @(*) begin
        if (check && CHECK_GROUPS[GROUP_REPLAY]) begin
          assert (!rp_v || (rp_q && !rp_filter_late_q));
          assert (!rp_take || rp_found || !rp_sent_q);
          assert (!rp_take || rp_key == rp_expect);
          assert (map_replay_busy[gport] == (rp_q || co[gport]));
        end
      end

      // Every written word of the reference regions is in the unit's region
      // RAM, or in its write register for the write still on its way. Unwritten
      // words start free in both and are left out.
      reg [4*NGRANT-1:0] written_q = {4*NGRANT{1'b0}};
      always @(posedge clk) begin
        if (!rst_n) written_q <= {4*NGRANT{1'b0}};
        else if (bpl_wr_en && mine) written_q[wr_region*NGRANT+bpl_wr_addr[AW-1:0]] <= 1'b1;
      end

      wire ram_pending = dut.map_wr_en_q && dut.map_wr_port_q == PORT;
      wire [AW+1:0] ram_pending_word = {dut.wr_region, dut.map_wr_addr_q[AW-1:0]};
      wire [KEY_W:0] ram_pending_key = {
        dut.map_wr_data_q[54], dut.map_wr_data_q[46+:OW], dut.map_wr_data_q[TAG_W-1:0]
      };
      reg region_equal;
      integer word;
      always @(*) begin
        region_equal = 1'b1;
        for (word = 0; word < 4 * NGRANT; word = word + 1) begin
          if (written_q[word] && {shadow_window_q[word], shadow_q[word]} != (
              (ram_pending && ram_pending_word == word) ? ram_pending_key : {
            dut.g_region[gport].u_region.g_flop.ram_array[word][54],
            dut.g_region[gport].u_region.g_flop.ram_array[word][46+:OW],
            dut.g_region[gport].u_region.g_flop.ram_array[word][TAG_W-1:0]
          }))
            region_equal = 1'b0;
        end
      end

      // The reader of a port in emission holds the reference's region, length
      // and filter.
      wire reader_equal = em_q == dut.u_emit.pipe_busy_q[gport] && (!em_q ||
          (dut.u_emit.pipe_region_q[gport] == em_region_q &&
           dut.u_emit.pipe_len_q[gport] == em_len_q &&
           dut.u_emit_filter.g_flop.ram_array[{PORT[0], dut.emit_slot[gport]}] == em_filter_q));

      // lemmas
      always @(*) begin
        if (check && CHECK_GROUPS[GROUP_REGION]) assert (region_equal);
        if (check && CHECK_GROUPS[GROUP_READER]) assert (reader_equal);
        if (rst_n && ASSUME_LEMMAS[LEMMA_REGION]) assume (region_equal);
        if (rst_n && ASSUME_LEMMAS[LEMMA_READER]) assume (reader_equal);
      end

      // reachable emissions and replays
      always @(*) begin
        if (rst_n) begin
          cover (gd_take && em_found && !em_more && !em_fb_q && em_index_q != 0);
          cover (gd_take && em_fb_q);
          cover (co_q && used_q);
          cover (rp_take && !rp_more && rp_index_q != 0);
        end
      end
    end
  endgenerate

endmodule
