// Report table and its RMW pipeline, one port
module lr_rpt_rmw #(
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    rmw_en,
    init_wr,
    init_addr,
    cur_frame,
    used_tag,
    used_tag_valid,
    op_valid,
    op_ready,
    op_kind,
    op_addr,
    op_payload,
    rmw_busy,
    rmw_req,
    rmw_gnt,
    p1_rd,
    p1_index,
    table_rdata
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer ADDR_W = $clog2(NALLOC);
  localparam integer NBUF = LR_RPT_NBUF;
  localparam integer IDX_W = $clog2(NBUF);
  localparam integer PTR_W = IDX_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rmw_en;
  input wire init_wr;
  input wire [ADDR_W-1:0] init_addr;
  input wire [LR_FNUM_W-1:0] cur_frame;
  input wire [LR_FTAG_W-1:0] used_tag;
  input wire used_tag_valid;

  input wire op_valid;
  output wire op_ready;
  input wire [1:0] op_kind;
  input wire [ADDR_W-1:0] op_addr;
  input wire [LR_RPT_PL_W-1:0] op_payload;
  output reg rmw_busy;

  output wire [LR_RPT_NREQ-1:0] rmw_req;
  input wire [LR_RPT_NREQ-1:0] rmw_gnt;

  input wire p1_rd;
  input wire [ADDR_W-1:0] p1_index;
  output wire [LR_RPT_E_W-1:0] table_rdata;

  // updates in flight, oldest at buf_head_q
  reg [1:0] buf_kind_q[0:NBUF-1];
  reg [ADDR_W-1:0] buf_addr_q[0:NBUF-1];
  reg [LR_RPT_PL_W-1:0] buf_payload_q[0:NBUF-1];
  reg [LR_RPT_E_W-1:0] buf_entry_q[0:NBUF-1];
  reg [NBUF-1:0] buf_write_q;

  // pointers count modulo 2*NBUF so that full and empty differ
  reg [PTR_W-1:0] buf_head_q;
  reg [PTR_W-1:0] buf_cp_q;
  reg [PTR_W-1:0] buf_rd_q;
  reg [PTR_W-1:0] buf_tail_q;
  reg capture_q;
  reg [IDX_W-1:0] capture_idx_q;

  // the update being computed, loaded at its capture
  reg compute_q;
  reg [IDX_W-1:0] compute_idx_q;
  wire [1:0] compute_kind;
  wire [ADDR_W-1:0] compute_addr;
  wire [LR_RPT_PL_W-1:0] compute_payload;
  reg [LR_RPT_E_W-1:0] compute_entry_q;
  reg pend_q;
  reg pend_write_q;

  reg [4:0] sweep_timer_q;
  reg sweep_due_q;
  reg [ADDR_W-1:0] sweep_addr_q;

  wire [IDX_W-1:0] head_idx;
  wire [IDX_W-1:0] rd_idx;
  wire [IDX_W-1:0] tail_idx;
  wire [PTR_W-1:0] buf_count;
  wire [PTR_W-1:0] cp_count;
  wire sweep_insert;
  wire enqueue;
  wire [1:0] enq_kind;
  wire [ADDR_W-1:0] enq_addr;
  wire want_write;
  wire want_read;
  wire free_retire;
  wire req_any;
  wire req_write;
  wire [1:0] req_kind;
  reg [LR_RPT_NREQ-1:0] req_line;
  wire gnt_any;
  wire do_write;
  wire do_read;
  wire compute;
  wire [LR_RPT_E_W-1:0] compute_result;
  wire compute_changes;
  reg [LR_RPT_E_W-1:0] capture_entry;

  wire ram_ce;
  wire ram_we;
  wire [ADDR_W-1:0] ram_addr;
  wire [LR_RPT_E_W-1:0] ram_wdata;

  integer rel;
  integer slot;

  assign head_idx = buf_head_q[IDX_W-1:0];
  assign rd_idx = buf_rd_q[IDX_W-1:0];
  assign tail_idx = buf_tail_q[IDX_W-1:0];
  assign buf_count = buf_tail_q - buf_head_q;
  assign cp_count = buf_cp_q - buf_head_q;

  // take a new update, the sweep only when nothing else waits
  assign op_ready = rmw_en && (buf_count != NBUF[PTR_W-1:0]);
  assign sweep_insert = rmw_en && sweep_due_q && !op_valid && (buf_count != NBUF[PTR_W-1:0]);
  assign enqueue = (op_valid && op_ready) || sweep_insert;
  assign enq_kind = sweep_insert ? LR_RPT_OP_SWEEP : op_kind;
  assign enq_addr = sweep_insert ? sweep_addr_q : op_addr;

  // pace the sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer_q <= 5'd0;
      sweep_due_q   <= 1'b0;
      sweep_addr_q  <= {ADDR_W{1'b0}};
    end else if (rmw_en) begin
      sweep_timer_q <= sweep_timer_q + 5'd1;
      if (sweep_insert) begin
        sweep_due_q <= 1'b0;
        sweep_addr_q <= (sweep_addr_q == NALLOC[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} :
            sweep_addr_q + 1'b1;
      end else if (sweep_timer_q == 5'd31) begin
        sweep_due_q <= 1'b1;
      end
    end
  end

  // choose the next slice access, writes first
  assign want_write = (buf_head_q != buf_cp_q) && buf_write_q[head_idx];
  assign free_retire = (buf_head_q != buf_cp_q) && !buf_write_q[head_idx];
  assign want_read = buf_rd_q != buf_tail_q;
  assign req_write = pend_q ? pend_write_q : want_write;
  assign req_any = rmw_en && (pend_q || want_write || want_read);
  assign req_kind = req_write ? buf_kind_q[head_idx] : buf_kind_q[rd_idx];

  always @(*) begin
    req_line = {LR_RPT_NREQ{1'b0}};
    if (req_any) begin
      case (req_kind)
        LR_RPT_OP_GRANT: req_line[LR_RPT_REQ_GRANT] = 1'b1;
        LR_RPT_OP_SWEEP: req_line[LR_RPT_REQ_SWEEP] = 1'b1;
        default: req_line[LR_RPT_REQ_INGEST] = 1'b1;
      endcase
    end
  end

  assign rmw_req  = req_line;
  assign gnt_any  = |(rmw_gnt & req_line);
  assign do_write = gnt_any && req_write;
  assign do_read  = gnt_any && !req_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_write_q <= 1'b0;
    end else begin
      pend_q <= req_any && !gnt_any;
      pend_write_q <= req_write;
    end
  end

  // report table slice
  assign ram_ce = init_wr || p1_rd || gnt_any;
  assign ram_we = init_wr || (!p1_rd && do_write);
  assign ram_addr = init_wr ? init_addr : p1_rd ? p1_index : do_write ? buf_addr_q[head_idx] :
      buf_addr_q[rd_idx];
  assign ram_wdata = init_wr ? {LR_RPT_E_W{1'b0}} : buf_entry_q[head_idx];

  lr_spram #(
      .DEPTH(NALLOC),
      .WIDTH(LR_RPT_E_W)
  ) u_table (
      .clk(clk),
      .ram_ce(ram_ce),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(table_rdata)
  );

  // Compute every update in the cycle after its capture, in order. Its
  // kind, entry address and payload stay in its slot until it retires.
  assign compute = compute_q;
  assign compute_kind = buf_kind_q[compute_idx_q];
  assign compute_addr = buf_addr_q[compute_idx_q];
  assign compute_payload = buf_payload_q[compute_idx_q];

  lr_rpt_update u_update (
      .upd_entry(compute_entry_q),
      .upd_kind(compute_kind),
      .upd_payload(compute_payload),
      .upd_frame(cur_frame),
      .upd_used_tag(used_tag),
      .upd_used_tag_valid(used_tag_valid),
      .upd_result(compute_result),
      .upd_changes(compute_changes)
  );

  // Forward into a captured entry: the update computing now wins, then the
  // newest older update that has computed. Both are older than the capture.
  always @(*) begin
    capture_entry = table_rdata;
    for (rel = 0; rel < NBUF; rel = rel + 1) begin
      if ((rel[PTR_W-1:0] < cp_count) &&
          (buf_addr_q[head_idx+rel[IDX_W-1:0]] == buf_addr_q[capture_idx_q])) begin
        capture_entry = buf_entry_q[head_idx+rel[IDX_W-1:0]];
      end
    end
    if (compute && (compute_addr == buf_addr_q[capture_idx_q])) begin
      capture_entry = compute_result;
    end
  end

  // Every update computes in the cycle after its entry is captured, so no
  // update holds an entry while an older one is still to compute. Forwarding
  // at the capture is therefore enough.
  always @(posedge clk) begin
    if (enqueue) begin
      buf_kind_q[tail_idx] <= enq_kind;
      buf_addr_q[tail_idx] <= enq_addr;
      buf_payload_q[tail_idx] <= op_payload;
    end
    if (compute) begin
      buf_entry_q[compute_idx_q] <= compute_result;
      buf_write_q[compute_idx_q] <= (compute_kind != LR_RPT_OP_SWEEP) || compute_changes;
    end
    if (capture_q) begin
      compute_idx_q   <= capture_idx_q;
      compute_entry_q <= capture_entry;
    end
  end

  // advance the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_head_q <= {PTR_W{1'b0}};
      buf_cp_q <= {PTR_W{1'b0}};
      buf_rd_q <= {PTR_W{1'b0}};
      buf_tail_q <= {PTR_W{1'b0}};
      capture_q <= 1'b0;
      capture_idx_q <= {IDX_W{1'b0}};
      compute_q <= 1'b0;
    end else begin
      if (enqueue) begin
        buf_tail_q <= buf_tail_q + 1'b1;
      end
      if (do_read) begin
        buf_rd_q <= buf_rd_q + 1'b1;
        capture_idx_q <= rd_idx;
      end
      capture_q <= do_read;
      compute_q <= capture_q;
      if (compute) begin
        buf_cp_q <= buf_cp_q + 1'b1;
      end
      if (do_write || free_retire) begin
        buf_head_q <= buf_head_q + 1'b1;
      end
    end
  end

  // report busy while a report or grant update is in flight
  always @(*) begin
    rmw_busy = 1'b0;
    for (slot = 0; slot < NBUF; slot = slot + 1) begin
      if ((slot[PTR_W-1:0] < buf_count) &&
          (buf_kind_q[head_idx+slot[IDX_W-1:0]] != LR_RPT_OP_SWEEP)) begin
        rmw_busy = 1'b1;
      end
    end
  end

endmodule
