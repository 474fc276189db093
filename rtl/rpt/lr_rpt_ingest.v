// Status ingest staging, region pointers and head of one port
module lr_rpt_ingest #(
    parameter integer DEPTH = 2048,
    parameter integer SPARE = 8
) (
    clk,
    rst_n,
    rec_en,
    fs,
    co,
    st_valid,
    st_ready,
    st_data,
    wr_want,
    wr_bank,
    wr_row,
    wr_entry,
    wr_gnt,
    rd_want,
    rd_bank,
    rd_row,
    rd_gnt,
    bank_rdata,
    head_valid,
    head_data,
    head_pop,
    full,
    rearm
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer FLAG_W = 3;
  localparam integer LEVEL_MAX = DEPTH - SPARE;
  localparam integer LEVEL_REARM = DEPTH / 2;

  input wire clk;
  input wire rst_n;
  input wire rec_en;
  input wire fs;
  input wire co;

  input wire st_valid;
  output wire st_ready;
  input wire [LR_ST_W-1:0] st_data;

  output wire wr_want;
  output wire wr_bank;
  output wire [PTR_W-2:0] wr_row;
  output wire [LR_RPT_FE_W-1:0] wr_entry;
  input wire wr_gnt;
  output wire rd_want;
  output wire rd_bank;
  output wire [PTR_W-2:0] rd_row;
  input wire rd_gnt;
  input wire [2*LR_RPT_FE_W-1:0] bank_rdata;

  output wire head_valid;
  output wire [LR_RPT_FE_W-1:0] head_data;
  input wire head_pop;
  output wire full;
  output wire rearm;

  reg st_ready_q;
  reg rec_valid_s1;
  reg [LR_ST_W-1:0] rec_q[0:1];
  reg rec_rd_q;
  reg rec_wr_q;
  reg [1:0] rec_count_q;
  reg [FLAG_W-1:0] stage_q[0:LR_RPT_STAGE_DEPTH-1];
  reg [1:0] stage_rd_q;
  reg [1:0] stage_wr_q;
  reg [2:0] stage_count_q;
  reg offer_q;
  reg tail_valid_q;
  reg [FLAG_W-1:0] tail_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg landing_q;
  reg landing_bank_q;
  reg head_valid_q;
  reg [LR_RPT_FE_W-1:0] head_q;
  reg full_q;
  reg rearm_q;

  wire st_xfer;
  wire [FLAG_W-1:0] slot_flags;
  wire slot_valid;
  wire slot_plain;
  wire tail_bare;
  wire tail_merge;
  wire tail_push;
  wire tail_load;
  wire tail_valid_next;
  wire [FLAG_W-1:0] form_flags;
  wire form_valid;
  wire stage_empty;
  wire [FLAG_W-1:0] write_flags;
  wire write_valid;
  wire stage_push;
  wire stage_pop;
  wire rec_pop;
  wire head_free;
  wire accept;
  wire [PTR_W-1:0] rd_addr;
  wire [2:0] stage_count_next;
  wire [1:0] rec_count_next;
  reg [CNT_W-1:0] ram_count_next;
  wire [CNT_W-1:0] ram_count_up;
  wire [CNT_W-1:0] ram_count_down;
  wire [CNT_W:0] level_stay;
  wire rec_room;
  wire level_room;
  wire level_full;
  wire level_low;

  assign st_xfer  = st_valid && st_ready_q;
  assign st_ready = st_ready_q;

  // take records into a two-entry queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1 <= 1'b0;
      rec_wr_q <= 1'b0;
      rec_rd_q <= 1'b0;
      rec_count_q <= 2'd0;
    end else begin
      rec_valid_s1 <= st_xfer;
      if (st_xfer) begin
        rec_wr_q <= ~rec_wr_q;
      end
      if (rec_pop) begin
        rec_rd_q <= ~rec_rd_q;
      end
      rec_count_q <= rec_count_next;
    end
  end

  always @(posedge clk) begin
    if (st_xfer) begin
      rec_q[rec_wr_q] <= st_data;
    end
  end

  // Form one entry from the strobes and the record of the last transfer, which
  // lines up with the registered strobes.
  assign slot_flags = {co, fs, rec_valid_s1};
  assign slot_valid = co | fs | rec_valid_s1;
  assign slot_plain = rec_valid_s1 && !co && !fs;

  // A barrier without a record waits in the tail while the port offers a
  // record, and rides in the entry of that record, so that it takes no RAM
  // write or read of its own while the port sends records. It is pushed out
  // in the cycle after the offer ends, or by any other entry arriving behind
  // it, and an entry that pushes it out while carrying a record takes the
  // tail for one cycle.
  assign tail_bare = tail_valid_q && !tail_q[0];
  assign tail_merge = tail_bare && slot_plain;
  assign tail_push = tail_valid_q && !tail_merge && (tail_q[0] || slot_valid || !offer_q);
  assign tail_load = slot_valid && !tail_merge && (tail_valid_q || !rec_valid_s1);
  assign tail_valid_next = tail_load || (tail_valid_q && !tail_push && !tail_merge);

  assign form_flags = tail_merge ? {tail_q[2:1], 1'b1} : tail_push ? tail_q : slot_flags;
  assign form_valid = tail_merge || tail_push || (slot_valid && !tail_valid_q && rec_valid_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      tail_valid_q <= 1'b0;
      tail_q <= {FLAG_W{1'b0}};
    end else begin
      offer_q <= st_valid;
      tail_valid_q <= tail_valid_next;
      if (tail_load) begin
        tail_q <= slot_flags;
      end
    end
  end

  // An entry goes straight to the RAM when nothing is staged ahead of it and
  // its bank is granted.
  assign stage_empty = (stage_count_q == 3'd0);
  assign write_flags = stage_empty ? form_flags : stage_q[stage_rd_q];
  assign write_valid = !stage_empty || form_valid;

  assign wr_want = write_valid && (ram_count_q != DEPTH[CNT_W-1:0]);
  assign wr_bank = wr_ptr_q[0];
  assign wr_row = wr_ptr_q[PTR_W-1:1];
  assign wr_entry = {write_flags, write_flags[0] ? rec_q[rec_rd_q] : {LR_ST_W{1'b0}}};

  assign stage_push = form_valid && !(stage_empty && wr_gnt);
  assign stage_pop = !stage_empty && wr_gnt;
  assign rec_pop = wr_gnt && write_flags[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_rd_q <= 2'd0;
      stage_wr_q <= 2'd0;
      stage_count_q <= 3'd0;
      wr_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (stage_push) begin
        stage_wr_q <= stage_wr_q + 2'd1;
      end
      if (stage_pop) begin
        stage_rd_q <= stage_rd_q + 2'd1;
      end
      if (wr_gnt) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      stage_count_q <= stage_count_next;
    end
  end

  always @(posedge clk) begin
    if (stage_push) begin
      stage_q[stage_wr_q] <= form_flags;
    end
  end

  // Read ahead while the head is free. A read lands in the next cycle and is
  // kept only if the head is free then; otherwise it is dropped and made
  // again, so the read pointer moves only when the head takes an entry.
  assign head_free = !head_valid_q || head_pop;
  assign accept = landing_q && head_free;
  assign rd_addr = rd_ptr_q + {{(PTR_W - 1) {1'b0}}, landing_q};
  assign rd_want = head_free && (ram_count_q > {{(CNT_W - 1) {1'b0}}, landing_q});
  assign rd_bank = rd_addr[0];
  assign rd_row = rd_addr[PTR_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      landing_q <= 1'b0;
      landing_bank_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_next;
      landing_q <= rd_gnt;
      landing_bank_q <= rd_bank;
      if (accept) begin
        head_valid_q <= 1'b1;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      head_q <= bank_rdata[landing_bank_q*LR_RPT_FE_W+:LR_RPT_FE_W];
    end
  end

  assign stage_count_next = stage_count_q + {2'b00, stage_push} - {2'b00, stage_pop};
  assign rec_count_next = rec_count_q + {1'b0, st_xfer} - {1'b0, rec_pop};

  // count up and down ahead of the late write grant and head
  assign ram_count_up = ram_count_q + 1'b1;
  assign ram_count_down = ram_count_q - 1'b1;

  always @(*) begin
    case ({wr_gnt, accept})
      2'b10:   ram_count_next = ram_count_up;
      2'b01:   ram_count_next = ram_count_down;
      default: ram_count_next = ram_count_q;
    endcase
  end

  assign head_valid = head_valid_q;
  assign head_data = head_q;

  // The level counts the region, the staged entries, the tail and the record
  // whose entry forms in the next cycle. A record is taken only while the
  // queue has room and the level stays within LEVEL_MAX. Barriers are never
  // refused, and the spare entries take them.
  //
  // An entry moves from the staging to the region in the cycle of its write,
  // so the write grant leaves the level unchanged and only the head taking
  // an entry lowers it. The head and the write grant settle late in the
  // cycle, after the issue of the RMW pipeline, so the compares are made
  // for both outcomes and the late signals pick one at the end.
  assign level_stay = {1'b0, ram_count_q} + {{(CNT_W - 2) {1'b0}}, stage_count_q} +
      {{CNT_W{1'b0}}, form_valid} + {{CNT_W{1'b0}}, tail_valid_next} + {{CNT_W{1'b0}}, st_xfer};

  assign rec_room = rec_pop ? (rec_count_q + {1'b0, st_xfer} <= 2'd2) :
      (rec_count_q + {1'b0, st_xfer} <= 2'd1);
  assign level_room = accept ? (level_stay <= LEVEL_MAX[CNT_W:0]) :
      (level_stay < LEVEL_MAX[CNT_W:0]);
  assign level_full = accept ? (level_stay > LEVEL_MAX[CNT_W:0]) :
      (level_stay >= LEVEL_MAX[CNT_W:0]);
  assign level_low = accept ? (level_stay <= LEVEL_REARM[CNT_W:0] + 1'b1) :
      (level_stay <= LEVEL_REARM[CNT_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_ready_q <= 1'b0;
      full_q <= 1'b0;
      rearm_q <= 1'b1;
    end else begin
      st_ready_q <= rec_en && rec_room && level_room;
      full_q <= level_full;
      rearm_q <= level_low;
    end
  end

  assign full  = full_q;
  assign rearm = rearm_q;

endmodule
