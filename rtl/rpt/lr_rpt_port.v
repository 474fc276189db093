// Barriers, replay and outputs of one port
module lr_rpt_port #(
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    run_en,
    head_valid,
    head_data,
    head_pop,
    fs_ready,
    fs_release,
    fs_mark,
    tme_busy,
    rp_valid,
    rp_ready,
    rp_data,
    op_want,
    op_kind,
    op_addr,
    op_payload,
    op_go,
    op_issue,
    op_busy,
    used_tag,
    used_tag_valid,
    burst_valid,
    burst_ready,
    burst_data,
    used_valid,
    used_ready,
    used_data
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer USED_W = LR_ALLOC_W + LR_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire run_en;

  input wire head_valid;
  input wire [LR_RPT_FE_W-1:0] head_data;
  output wire head_pop;

  output wire fs_ready;
  input wire fs_release;
  output wire fs_mark;
  input wire tme_busy;

  input wire rp_valid;
  output wire rp_ready;
  input wire [LR_RP_W-1:0] rp_data;

  output wire op_want;
  output wire [1:0] op_kind;
  output wire [ADDR_W-1:0] op_addr;
  output reg [LR_RPT_PL_W-1:0] op_payload;
  output wire op_go;
  input wire op_issue;
  input wire op_busy;
  output wire [LR_FTAG_W-1:0] used_tag;
  output wire used_tag_valid;

  output wire burst_valid;
  input wire burst_ready;
  output wire [LR_ST_W-1:0] burst_data;
  output reg used_valid;
  input wire used_ready;
  output reg [USED_W-1:0] used_data;

  wire [LR_ST_W-1:0] head_rec;
  reg co_done_q;
  reg fs_done_q;
  reg fs_marked_q;
  reg [3:0] release_count_q;
  reg [LR_FNUM_W-1:0] ingest_frame_q;
  reg [LR_FTAG_W-1:0] used_tag_q;
  reg used_tag_valid_q;

  reg skid_valid_q;
  reg [ADDR_W-1:0] skid_alloc_q;
  reg [LR_WORD_W-1:0] skid_size_q;
  reg [LR_FTAG_W-1:0] skid_tag_q;
  reg skid_last_q;

  wire step_co;
  wire fs_head;
  wire step_rec;
  wire out_empty;
  wire fs_go;
  wire fs_pop;
  wire rp_xfer;
  wire grant_want;
  wire co_take;
  wire co_step;
  wire co_finish;
  wire rec_alloc;
  wire rec_update;
  wire rec_go;
  wire used_free;
  wire report_want;
  wire grant_issue;
  wire report_issue;
  wire rec_take;
  wire rec_done;
  wire [LR_FTAG_W-1:0] rec_tag;
  wire [LR_FTAG_W-1:0] rec_lag;
  wire rec_corrupt;
  reg [1:0] back_slot;
  integer j;

  // handle the head entry in the order CO, FS, record
  assign head_rec = head_data[LR_RPT_FE_REC_LSB+:LR_ST_W];
  assign out_empty = !used_valid;
  assign step_co = run_en && head_valid && head_data[LR_RPT_FE_CO] && !co_done_q;
  assign fs_head = run_en && head_valid && head_data[LR_RPT_FE_FS] && !fs_done_q && !step_co;
  assign step_rec = run_en && head_valid && head_data[LR_RPT_FE_RV] && !step_co && !fs_head;

  // A barrier waits until the records ahead of it have left on the used and
  // burst outputs, so that their consumers see them before the replay or the
  // FS mark. The FS barrier also waits for the replay updates of lr_tme, and
  // a job may start only when no report or grant update of the port is left
  // in the RMW pipeline.
  assign fs_go = fs_head && (fs_marked_q || out_empty) && !tme_busy;
  assign fs_mark = fs_head && !fs_marked_q && out_empty;
  assign fs_ready = fs_go && (release_count_q == 4'd0) && !op_busy;
  assign fs_pop = fs_go && (release_count_q != 4'd0);

  // CO barrier: take the replay into the skid register
  assign rp_ready = step_co && out_empty && !skid_valid_q;
  assign rp_xfer = rp_valid && rp_ready;
  assign grant_want = step_co && skid_valid_q && (skid_size_q != {LR_WORD_W{1'b0}});
  assign grant_issue = op_issue && step_co;
  assign co_take = step_co && skid_valid_q && (skid_size_q == {LR_WORD_W{1'b0}});
  assign co_step = co_take || grant_issue;
  assign co_finish = co_step && skid_last_q;

  // An update issued to the RMW pipeline always completes, so a record with a
  // report leaves the head when its update is issued. used_ready settles late
  // in the cycle, so it reaches the issue only through op_go, and op_want
  // holds for a report whatever the used output holds.
  assign rec_alloc = head_rec[LR_ST_KIND] == LR_ST_KIND_ALLOC;
  assign rec_update = rec_alloc && head_rec[LR_ST_RPRES];
  assign used_free = !used_valid || used_ready;
  assign rec_go = step_rec && (rec_alloc ? used_free : burst_ready);
  assign report_want = step_rec && rec_update;
  assign report_issue = op_issue && step_rec;
  assign rec_take = rec_go && !rec_update;
  assign rec_done = rec_take || report_issue;

  assign head_pop = rec_done || (fs_pop && !head_data[LR_RPT_FE_RV]) ||
      (co_finish && !head_data[LR_RPT_FE_FS] && !head_data[LR_RPT_FE_RV]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_done_q <= 1'b0;
      fs_done_q <= 1'b0;
      fs_marked_q <= 1'b0;
      release_count_q <= 4'd0;
      ingest_frame_q <= {LR_FNUM_W{1'b0}};
      used_tag_q <= {LR_FTAG_W{1'b0}};
      used_tag_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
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
        used_tag_q <= rp_data[LR_RP_FTAG_LSB+:LR_FTAG_W];
        used_tag_valid_q <= 1'b1;
        skid_valid_q <= 1'b1;
      end else if (co_step) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rp_xfer) begin
      skid_alloc_q <= rp_data[LR_ME_ALLOC_LSB+:ADDR_W];
      skid_size_q  <= rp_data[LR_ME_SIZE_LSB+:LR_WORD_W];
      skid_tag_q   <= rp_data[LR_RP_FTAG_LSB+:LR_FTAG_W];
      skid_last_q  <= rp_data[LR_RP_LAST];
    end
  end

  assign used_tag = used_tag_q;
  assign used_tag_valid = used_tag_valid_q;

  // lag of the record behind the newest used frame
  assign rec_tag = head_rec[LR_ST_FTAG_LSB+:LR_FTAG_W];
  assign rec_lag = used_tag_valid_q ? used_tag_q - rec_tag : {LR_FTAG_W{1'b0}};
  assign rec_corrupt = head_rec[LR_ST_CORRUPT] || (rec_lag > 4'd3);

  // ask the shared pipeline for an update
  assign op_want = grant_want || report_want;
  assign op_go = step_co || used_free;
  assign op_kind = step_co ? LR_RPT_OP_GRANT : rec_corrupt ? LR_RPT_OP_CORRUPT : LR_RPT_OP_REPORT;
  assign op_addr = step_co ? skid_alloc_q : head_rec[LR_ST_ALLOC_LSB+:ADDR_W];

  // The frames after the record's tag are the newest rec_lag used frames,
  // and each has its own history slot, so the slot match is an equality.
  always @(*) begin
    op_payload = {LR_RPT_PL_W{1'b0}};
    back_slot = 2'd0;
    j = 0;
    if (step_co) begin
      op_payload[LR_RPT_PL_SIZE_LSB+:LR_WORD_W] = skid_size_q;
      op_payload[LR_RPT_PL_TAG_LSB+:LR_FTAG_W]  = skid_tag_q;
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

  // A burst record is offered from the head and leaves when taken, so only
  // the used output can hold a record while a barrier is at the head.
  assign burst_valid = step_rec && !rec_alloc;
  assign burst_data  = head_rec;

  // send used words on, held until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_valid <= 1'b0;
    end else begin
      if (rec_done && rec_alloc) begin
        used_valid <= 1'b1;
      end else if (used_ready) begin
        used_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_done && rec_alloc) begin
      used_data <= {head_rec[LR_ST_USED_LSB+:LR_WORD_W], head_rec[LR_ST_ALLOC_LSB+:LR_ALLOC_W]};
    end
  end

endmodule
