// Status ingest and report table
module lr_rpt #(
    parameter integer NPORT      = 4,
    parameter integer NALLOC     = 1024,
    parameter integer FIFO_DEPTH = 2048,
    parameter integer FIFO_SPARE = 8
) (
    clk,
    rst_n,
    init_done,
    rpt_init_done,
    fs,
    co,
    st_valid,
    st_ready,
    st_data,
    rpt_fs_ready,
    arb_fs_release,
    map_rp_valid,
    rpt_rp_ready,
    map_rp_data,
    asg_p1_rd,
    asg_p1_port,
    asg_p1_index,
    rpt_p1_demand,
    rpt_req,
    rpt_gnt,
    csr_rpt_cfg,
    csr_bank,
    csr_frame_num,
    rpt_burst_valid,
    burst_ready,
    rpt_burst_data,
    rpt_used_valid,
    used_ready,
    rpt_used_data,
    tme_busy,
    rpt_fs_mark,
    rpt_ev_valid,
    rpt_ev_data
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;
  output wire rpt_init_done;

  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  // status streams from the upstream framers
  input wire [NPORT-1:0] st_valid;
  output wire [NPORT-1:0] st_ready;
  input wire [NPORT*LR_ST_W-1:0] st_data;

  // barriers
  output wire [NPORT-1:0] rpt_fs_ready;
  input wire [NPORT-1:0] arb_fs_release;

  // replayed grants
  input wire [NPORT-1:0] map_rp_valid;
  output wire [NPORT-1:0] rpt_rp_ready;
  input wire [NPORT*LR_RP_W-1:0] map_rp_data;

  // pass 1 demand, LR_P1_LAT cycles after the request
  input wire asg_p1_rd;
  input wire [LR_PORT_W-1:0] asg_p1_port;
  input wire [LR_ALLOC_W-1:0] asg_p1_index;
  output wire [LR_OCC_W-1:0] rpt_p1_demand;

  // slice arbitration
  output wire [NPORT*LR_RPT_NREQ-1:0] rpt_req;
  input wire [NPORT*LR_RPT_NREQ-1:0] rpt_gnt;

  // port configuration and frame state
  input wire [NPORT*LR_RPTC_W-1:0] csr_rpt_cfg;
  input wire [NPORT-1:0] csr_bank;
  input wire [NPORT*LR_FNUM_W-1:0] csr_frame_num;

  // burst records and used words, each held until taken
  output wire [NPORT-1:0] rpt_burst_valid;
  input wire [NPORT-1:0] burst_ready;
  output wire [NPORT*LR_ST_W-1:0] rpt_burst_data;
  output wire [NPORT-1:0] rpt_used_valid;
  input wire [NPORT-1:0] used_ready;
  output wire [NPORT*(LR_ALLOC_W+LR_WORD_W)-1:0] rpt_used_data;

  // replay updates of lr_tme still in flight, held at the FS barrier
  input wire [NPORT-1:0] tme_busy;

  // FS barrier reached, after the records ahead of it have left
  output wire [NPORT-1:0] rpt_fs_mark;

  // INGEST_FULL events
  output wire [NPORT-1:0] rpt_ev_valid;
  output wire [NPORT*LR_EV_W-1:0] rpt_ev_data;

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;
  localparam integer BRIEF_W = LR_RPT_E_SLOT_LSB + 3 * LR_RPT_NSLOT;

  reg init_active_q;
  reg init_done_q;
  reg [ADDR_W-1:0] init_addr_q;

  wire [NPORT-1:0] head_valid;
  wire [NPORT*LR_RPT_FE_W-1:0] head_data;
  wire [NPORT-1:0] head_pop;
  wire [NPORT-1:0] fifo_full;
  wire [NPORT-1:0] fifo_rearm;
  reg [NPORT-1:0] full_armed_q;

  wire [NPORT-1:0] op_want;
  wire [NPORT-1:0] op_go;
  wire [NPORT*2-1:0] op_kind;
  wire [NPORT*ADDR_W-1:0] op_addr;
  wire [NPORT*LR_RPT_PL_W-1:0] op_payload;
  wire [NPORT-1:0] op_issue;
  wire [NPORT-1:0] op_busy;
  wire [NPORT*LR_FTAG_W-1:0] used_tag;
  wire [NPORT-1:0] used_tag_valid;

  wire [NPORT*LR_RPT_E_W-1:0] table_rdata;

  reg p1_valid_s1;
  reg [LR_PORT_W-1:0] p1_port_s1;
  reg p1_valid_s2;
  reg [BRIEF_W-1:0] p1_brief_s2;
  wire [LR_RPT_E_W-1:0] p1_entry_s2;
  reg [LR_FNUM_W-1:0] p1_frame_s2;
  reg [LR_FNUM_W-1:0] p1_aging_s2;
  reg [LR_RPT_E_HOLD_W-1:0] p1_hold_s2;
  reg [LR_OCC_W-1:0] p1_demand_s3;

  reg [BRIEF_W-1:0] p1_brief_sel;
  reg [LR_FNUM_W-1:0] p1_frame_sel;
  reg [LR_FNUM_W-1:0] p1_aging_sel;
  reg [LR_RPT_E_HOLD_W-1:0] p1_hold_sel;
  wire [LR_FNUM_W-1:0] p1_age;
  wire p1_zero;

  // Reduced builds use only the low bits of the pass 1 index.
  wire unused_p1_index = ^{asg_p1_index, csr_bank};

  genvar p;
  integer q;

  // clear the report table after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_addr_q   <= {ADDR_W{1'b0}};
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == NALLOC[ADDR_W-1:0] - 1'b1) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign rpt_init_done = init_done_q;

  lr_rpt_fifo #(
      .NPORT(NPORT),
      .DEPTH(FIFO_DEPTH),
      .SPARE(FIFO_SPARE)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_rec_en(init_done && init_done_q),
      .fs(fs),
      .co(co),
      .st_valid(st_valid),
      .st_ready(st_ready),
      .st_data(st_data),
      .fifo_head_valid(head_valid),
      .fifo_head_data(head_data),
      .fifo_head_pop(head_pop),
      .fifo_full(fifo_full),
      .fifo_rearm(fifo_rearm)
  );

  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port

      lr_rpt_port #(
          .NALLOC(NALLOC)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .run_en(init_done_q),
          .head_valid(head_valid[p]),
          .head_data(head_data[p*LR_RPT_FE_W+:LR_RPT_FE_W]),
          .head_pop(head_pop[p]),
          .fs_ready(rpt_fs_ready[p]),
          .fs_release(arb_fs_release[p]),
          .fs_mark(rpt_fs_mark[p]),
          .tme_busy(tme_busy[p]),
          .rp_valid(map_rp_valid[p]),
          .rp_ready(rpt_rp_ready[p]),
          .rp_data(map_rp_data[p*LR_RP_W+:LR_RP_W]),
          .op_want(op_want[p]),
          .op_kind(op_kind[p*2+:2]),
          .op_addr(op_addr[p*ADDR_W+:ADDR_W]),
          .op_payload(op_payload[p*LR_RPT_PL_W+:LR_RPT_PL_W]),
          .op_go(op_go[p]),
          .op_issue(op_issue[p]),
          .op_busy(op_busy[p]),
          .used_tag(used_tag[p*LR_FTAG_W+:LR_FTAG_W]),
          .used_tag_valid(used_tag_valid[p]),
          .burst_valid(rpt_burst_valid[p]),
          .burst_ready(burst_ready[p]),
          .burst_data(rpt_burst_data[p*LR_ST_W+:LR_ST_W]),
          .used_valid(rpt_used_valid[p]),
          .used_ready(used_ready[p]),
          .used_data(rpt_used_data[p*USED_W+:USED_W])
      );

      // raise INGEST_FULL once per filling, armed again at half depth
      assign rpt_ev_valid[p] = fifo_full[p] && full_armed_q[p];
      assign rpt_ev_data[p*LR_EV_W+:LR_EV_W] = {
        {(LR_EV_W - LR_EV_INDEX_LSB) {1'b0}},
        csr_frame_num[p*LR_FNUM_W+:LR_FTAG_W],
        LR_EV_INGEST_FULL
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_armed_q <= {NPORT{1'b1}};
    end else begin
      full_armed_q <= (full_armed_q & ~rpt_ev_valid) | fifo_rearm;
    end
  end

  lr_rpt_rmw #(
      .NPORT (NPORT),
      .NALLOC(NALLOC)
  ) u_rmw (
      .clk(clk),
      .rst_n(rst_n),
      .rmw_en(init_done_q),
      .init_wr(init_active_q),
      .init_addr(init_addr_q),
      .cur_frame(csr_frame_num),
      .used_tag(used_tag),
      .used_tag_valid(used_tag_valid),
      .op_want(op_want),
      .op_kind(op_kind),
      .op_addr(op_addr),
      .op_payload(op_payload),
      .op_go(op_go),
      .op_issue(op_issue),
      .op_busy(op_busy),
      .rmw_req(rpt_req),
      .rmw_gnt(rpt_gnt),
      .p1_rd(asg_p1_rd),
      .p1_port(asg_p1_port),
      .p1_index(asg_p1_index[ADDR_W-1:0]),
      .p1_entry(p1_entry_s2),
      .table_rdata(table_rdata)
  );

  // Shorten the history words of an entry to a filled flag, which is all
  // that the demand and the sweep check of a pass 1 read need.
  function automatic [BRIEF_W-1:0] entry_brief;
    input [LR_RPT_E_W-1:0] entry;
    integer k;
    begin
      entry_brief[LR_RPT_E_SLOT_LSB-1:0] = entry[LR_RPT_E_SLOT_LSB-1:0];
      for (k = 0; k < LR_RPT_NSLOT; k = k + 1) begin
        entry_brief[LR_RPT_E_SLOT_LSB+k*3+:2] =
            entry[LR_RPT_E_SLOT_LSB+k*LR_RPT_SLOT_W+LR_RPT_SLOT_TAG_LSB+:LR_RPT_SLOT_TAG_W];
        entry_brief[LR_RPT_E_SLOT_LSB+k*3+2] =
            |entry[LR_RPT_E_SLOT_LSB+k*LR_RPT_SLOT_W+LR_RPT_SLOT_WORDS_LSB+:LR_WORD_W];
      end
    end
  endfunction

  // rebuild the entry with one word for a filled slot
  generate
    for (p = 0; p < LR_RPT_NSLOT; p = p + 1) begin : g_brief
      assign p1_entry_s2[LR_RPT_E_SLOT_LSB+p*LR_RPT_SLOT_W+:LR_RPT_SLOT_W] = {
        {(LR_WORD_W - 1) {1'b0}}, p1_brief_s2[LR_RPT_E_SLOT_LSB+p*3+:3]
      };
    end
  endgenerate

  assign p1_entry_s2[LR_RPT_E_SLOT_LSB-1:0] = p1_brief_s2[LR_RPT_E_SLOT_LSB-1:0];

  // pass 1 read: take the entry and the port limits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_s1 <= 1'b0;
      p1_valid_s2 <= 1'b0;
    end else begin
      p1_valid_s1 <= asg_p1_rd;
      p1_valid_s2 <= p1_valid_s1;
    end
  end

  always @(*) begin
    p1_brief_sel = entry_brief(table_rdata[LR_RPT_E_W-1:0]);
    p1_frame_sel = csr_frame_num[LR_FNUM_W-1:0];
    p1_aging_sel = csr_rpt_cfg[LR_RPTC_AGING_LSB+:LR_FNUM_W];
    p1_hold_sel  = csr_rpt_cfg[LR_RPTC_HOLD_LSB+:LR_RPT_E_HOLD_W];
    for (q = 0; q < NPORT; q = q + 1) begin
      if (p1_port_s1 == q[LR_PORT_W-1:0]) begin
        p1_brief_sel = entry_brief(table_rdata[q*LR_RPT_E_W+:LR_RPT_E_W]);
        p1_frame_sel = csr_frame_num[q*LR_FNUM_W+:LR_FNUM_W];
        p1_aging_sel = csr_rpt_cfg[q*LR_RPTC_W+LR_RPTC_AGING_LSB+:LR_FNUM_W];
        p1_hold_sel  = csr_rpt_cfg[q*LR_RPTC_W+LR_RPTC_HOLD_LSB+:LR_RPT_E_HOLD_W];
      end
    end
  end

  always @(posedge clk) begin
    p1_port_s1  <= asg_p1_port;
    p1_brief_s2 <= p1_brief_sel;
    p1_frame_s2 <= p1_frame_sel;
    p1_aging_s2 <= p1_aging_sel;
    p1_hold_s2  <= p1_hold_sel;
  end

  // zero the demand of stale or held-over entries
  assign p1_age = p1_frame_s2 - p1_entry_s2[LR_RPT_E_STAMP_LSB+:LR_FNUM_W];
  assign p1_zero = p1_entry_s2[LR_RPT_E_STALE] || p1_age[LR_FNUM_W-1] || (p1_age > p1_aging_s2) ||
      (p1_entry_s2[LR_RPT_E_HOLD_LSB+:LR_RPT_E_HOLD_W] > p1_hold_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_demand_s3 <= {LR_OCC_W{1'b0}};
    end else if (p1_valid_s2) begin
      p1_demand_s3 <= p1_zero ? {LR_OCC_W{1'b0}} : p1_entry_s2[LR_RPT_E_OCC_LSB+:LR_OCC_W];
    end
  end

  assign rpt_p1_demand = p1_demand_s3;

endmodule
