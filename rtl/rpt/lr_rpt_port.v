// Status ingest, barriers and report updates of one port
module lr_rpt_port #(
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    rec_en,
    run_en,
    init_wr,
    init_addr,
    fs,
    co,
    st_valid,
    st_ready,
    st_data,
    fs_ready,
    fs_release,
    rp_valid,
    rp_ready,
    rp_data,
    cur_frame,
    port_req,
    port_gnt,
    p1_rd,
    p1_index,
    table_rdata,
    burst_valid,
    burst_data,
    used_valid,
    used_ready,
    used_data,
    burst_ready,
    tme_busy,
    fs_mark,
    ev_valid,
    ev_data
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire rec_en;
  input wire run_en;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;
  input wire fs;
  input wire co;

  input wire st_valid;
  output wire st_ready;
  input wire [LR_ST_W-1:0] st_data;

  output wire fs_ready;
  input wire fs_release;

  input wire rp_valid;
  output wire rp_ready;
  input wire [LR_RP_W-1:0] rp_data;

  input wire [LR_FNUM_W-1:0] cur_frame;
  output wire [LR_RPT_NREQ-1:0] port_req;
  input wire [LR_RPT_NREQ-1:0] port_gnt;

  input wire p1_rd;
  input wire [ADDR_W-1:0] p1_index;
  output wire [LR_RPT_E_W-1:0] table_rdata;

  output reg burst_valid;
  input wire burst_ready;
  output reg [LR_ST_W-1:0] burst_data;
  output reg used_valid;
  input wire used_ready;
  output reg [USED_W-1:0] used_data;

  input wire tme_busy;
  output wire fs_mark;
  output wire ev_valid;
  output wire [LR_EV_W-1:0] ev_data;

  wire head_valid;
  wire [LR_RPT_FE_W-1:0] head_data;
  wire head_pop;
  wire [LR_ST_W-1:0] head_rec;

  reg co_done_q;
  reg fs_done_q;
  reg [3:0] release_count_q;
  reg [LR_FNUM_W-1:0] ingest_frame_q;
  reg [LR_FTAG_W-1:0] used_tag_q;
  reg used_tag_valid_q;
  reg fs_marked_q;
  reg fifo_full_q;
  wire fifo_full;

  wire step_co;
  wire co_go;
  wire fs_head;
  wire step_fs;
  wire step_rec;
  wire rec_go;
  wire out_empty;
  wire used_free;
  wire burst_free;
  wire rec_alloc;
  wire rec_needs_update;
  wire rec_done;
  wire rp_xfer;
  wire [LR_WORD_W-1:0] rp_size;
  wire [LR_FTAG_W-1:0] rp_tag;
  wire rp_last;
  wire fs_pop;
  wire co_finish;

  wire op_valid;
  wire op_ready;
  wire [1:0] op_kind;
  wire [ADDR_W-1:0] op_addr;
  reg [LR_RPT_PL_W-1:0] op_payload;
  wire rmw_busy;

  wire [LR_FTAG_W-1:0] rec_tag;
  wire [LR_FTAG_W-1:0] rec_lag;
  wire rec_corrupt;
  reg [1:0] back_slot;
  integer j;

  lr_rpt_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_rec_en(rec_en),
      .fs(fs),
      .co(co),
      .st_valid(st_valid),
      .st_ready(st_ready),
      .st_data(st_data),
      .fifo_head_valid(head_valid),
      .fifo_head_data(head_data),
      .fifo_head_pop(head_pop),
      .fifo_full(fifo_full)
  );

  // handle the head entry in the order CO, FS, record
  assign head_rec = head_data[LR_RPT_FE_REC_LSB+:LR_ST_W];
  assign out_empty = !used_valid && !burst_valid;
  assign step_co = run_en && head_valid && head_data[LR_RPT_FE_CO] && !co_done_q;
  assign fs_head = run_en && head_valid && head_data[LR_RPT_FE_FS] && !fs_done_q && !step_co;
  assign step_rec = run_en && head_valid && head_data[LR_RPT_FE_RV] && !step_co && !fs_head;

  // A barrier waits until the records ahead of it have left on the used and
  // burst outputs, so that their consumers see them before the replay or the
  // FS mark. The FS barrier also waits for the replay updates of lr_tme.
  assign co_go = step_co && out_empty;
  assign step_fs = fs_head && (fs_marked_q || out_empty) && !tme_busy;
  assign fs_mark = fs_head && !fs_marked_q && out_empty;

  // CO barrier: take the replay
  assign rp_ready = co_go && op_ready;
  assign rp_xfer = rp_valid && rp_ready;
  assign rp_size = rp_data[LR_ME_SIZE_LSB+:LR_WORD_W];
  assign rp_tag = rp_data[LR_RP_FTAG_LSB+:LR_FTAG_W];
  assign rp_last = rp_data[LR_RP_LAST];
  assign co_finish = rp_xfer && rp_last;

  // FS barrier: wait for its release
  assign fs_ready = step_fs && (release_count_q == 4'd0) && !rmw_busy;
  assign fs_pop = step_fs && (release_count_q != 4'd0);

  // record: send it on and queue its report
  assign rec_alloc = head_rec[LR_ST_KIND] == LR_ST_KIND_ALLOC;
  assign rec_needs_update = rec_alloc && head_rec[LR_ST_RPRES];
  assign used_free = !used_valid || used_ready;
  assign burst_free = !burst_valid || burst_ready;
  assign rec_go = step_rec && (rec_alloc ? used_free : burst_free);
  assign rec_done = rec_go && (!rec_needs_update || op_ready);

  assign head_pop = rec_done ||
      (fs_pop && !head_data[LR_RPT_FE_RV]) ||
      (co_finish && !head_data[LR_RPT_FE_FS] && !head_data[LR_RPT_FE_RV]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_done_q <= 1'b0;
      fs_done_q <= 1'b0;
      release_count_q <= 4'd0;
      ingest_frame_q <= {LR_FNUM_W{1'b0}};
      used_tag_q <= {LR_FTAG_W{1'b0}};
      used_tag_valid_q <= 1'b0;
      fs_marked_q <= 1'b0;
    end else begin
      if (head_pop) begin
        co_done_q   <= 1'b0;
        fs_done_q   <= 1'b0;
        fs_marked_q <= 1'b0;
      end else begin
        if (fs_mark) begin
          fs_marked_q <= 1'b1;
        end
        if (co_finish) begin
          co_done_q <= 1'b1;
        end
        if (fs_pop) begin
          fs_done_q <= 1'b1;
        end
      end
      release_count_q <= release_count_q + {3'b000, fs_release} - {3'b000, fs_pop};
      if (fs_pop) begin
        ingest_frame_q <= ingest_frame_q + 1'b1;
      end
      if (rp_xfer) begin
        used_tag_q <= rp_tag;
        used_tag_valid_q <= 1'b1;
      end
    end
  end

  // lag of the record behind the newest used frame
  assign rec_tag = head_rec[LR_ST_FTAG_LSB+:LR_FTAG_W];
  assign rec_lag = used_tag_valid_q ? used_tag_q - rec_tag : {LR_FTAG_W{1'b0}};
  assign rec_corrupt = head_rec[LR_ST_CORRUPT] || (rec_lag > 4'd3);

  // build the update
  assign op_valid = (co_go && rp_valid && (rp_size != {LR_WORD_W{1'b0}})) ||
      (rec_go && rec_needs_update);
  assign op_kind = step_co ? LR_RPT_OP_GRANT : rec_corrupt ? LR_RPT_OP_CORRUPT : LR_RPT_OP_REPORT;
  assign op_addr = step_co ? rp_data[LR_ME_ALLOC_LSB+:ADDR_W] : head_rec[LR_ST_ALLOC_LSB+:ADDR_W];

  // The frames after the record's tag are the newest rec_lag used frames,
  // and each has its own history slot, so the slot match is an equality.
  always @(*) begin
    op_payload = {LR_RPT_PL_W{1'b0}};
    back_slot = 2'd0;
    j = 0;
    if (step_co) begin
      op_payload[LR_RPT_PL_SIZE_LSB+:LR_WORD_W] = rp_size;
      op_payload[LR_RPT_PL_TAG_LSB+:LR_FTAG_W]  = rp_tag;
    end else begin
      op_payload[LR_RPT_PL_OCC_LSB+:LR_OCC_W] = head_rec[LR_ST_OCC_LSB+:LR_OCC_W];
      op_payload[LR_RPT_PL_STAMP_LSB+:LR_FNUM_W] = ingest_frame_q;
      for (j = 0; j < 3; j = j + 1) begin
        back_slot = used_tag_q[1:0] - j[1:0];
        if (j[LR_FTAG_W-1:0] < rec_lag) begin
          op_payload[LR_RPT_PL_WANT_LSB+{30'd0, back_slot}] = 1'b1;
        end
      end
      op_payload[LR_RPT_PL_UTAG_LSB+:LR_FTAG_W] = used_tag_q;
    end
  end

  lr_rpt_rmw #(
      .NALLOC(NALLOC)
  ) u_rmw (
      .clk(clk),
      .rst_n(rst_n),
      .rmw_en(run_en),
      .init_wr(init_wr),
      .init_addr(init_addr),
      .cur_frame(cur_frame),
      .used_tag(used_tag_q),
      .used_tag_valid(used_tag_valid_q),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_kind(op_kind),
      .op_addr(op_addr),
      .op_payload(op_payload),
      .rmw_busy(rmw_busy),
      .rmw_req(port_req),
      .rmw_gnt(port_gnt),
      .p1_rd(p1_rd),
      .p1_index(p1_index),
      .table_rdata(table_rdata)
  );

  // send used words and burst records on, each held until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid <= 1'b0;
      used_valid  <= 1'b0;
    end else begin
      if (rec_done && !rec_alloc) begin
        burst_valid <= 1'b1;
      end else if (burst_ready) begin
        burst_valid <= 1'b0;
      end
      if (rec_done && rec_alloc) begin
        used_valid <= 1'b1;
      end else if (used_ready) begin
        used_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_done && !rec_alloc) begin
      burst_data <= head_rec;
    end
    if (rec_done && rec_alloc) begin
      used_data <= {head_rec[LR_ST_USED_LSB+:LR_WORD_W], head_rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W]};
    end
  end

  // raise INGEST_FULL when the FIFO becomes full
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_full_q <= 1'b0;
    end else begin
      fifo_full_q <= fifo_full;
    end
  end

  assign ev_valid = fifo_full && !fifo_full_q;
  assign ev_data = {
    {(LR_EV_W - LR_EV_INDEX_LSB) {1'b0}}, cur_frame[LR_FTAG_W-1:0], LR_EV_INGEST_FULL
  };

endmodule
