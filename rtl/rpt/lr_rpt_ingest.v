// Status ingest staging, region pointers and head of one port
module lr_rpt_ingest #(
    parameter integer DEPTH = 2048,
    parameter integer SPARE = 8
) (
    clk,
    rst_n,
    rec_en,
    ram_turn,
    fs,
    co,
    st_valid,
    st_ready,
    st_data,
    ram_write,
    ram_read,
    ram_ptr,
    ram_entry,
    head_load,
    ram_rdata,
    head_valid,
    head_data,
    head_pop,
    full
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer SLOT_W = $clog2(LR_RPT_STAGE_DEPTH);
  localparam integer SCNT_W = SLOT_W + 1;
  localparam integer LEVEL_MAX = DEPTH - SPARE;
  localparam integer FLAG_W = 3;

  input wire clk;
  input wire rst_n;
  input wire rec_en;
  input wire ram_turn;
  input wire fs;
  input wire co;

  input wire st_valid;
  output wire st_ready;
  input wire [LR_ST_W-1:0] st_data;

  output wire ram_write;
  output wire ram_read;
  output wire [PTR_W-1:0] ram_ptr;
  output wire [LR_RPT_FE_W-1:0] ram_entry;
  input wire head_load;
  input wire [LR_RPT_FE_W-1:0] ram_rdata;

  output wire head_valid;
  output wire [LR_RPT_FE_W-1:0] head_data;
  input wire head_pop;
  output wire full;

  reg st_ready_q;
  reg rec_valid_s1;
  reg [LR_ST_W-1:0] rec_data_s1;
  reg rec_held_q;
  reg [FLAG_W-1:0] stage_q[0:LR_RPT_STAGE_DEPTH-1];
  reg [SLOT_W-1:0] stage_rd_q;
  reg [SLOT_W-1:0] stage_wr_q;
  reg [SCNT_W-1:0] stage_count_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg write_last_q;
  reg head_valid_q;
  reg [LR_RPT_FE_W-1:0] head_q;
  reg full_q;

  wire st_xfer;
  wire slot_valid;
  wire want_write;
  wire want_read;
  wire [FLAG_W-1:0] stage_head;
  wire [SCNT_W-1:0] stage_count_next;
  wire [CNT_W-1:0] ram_count_next;
  wire [CNT_W:0] level_next;
  wire rec_held_next;

  assign st_xfer  = st_valid && st_ready_q;
  assign st_ready = st_ready_q;

  // align records with the registered strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1 <= 1'b0;
    end else begin
      rec_valid_s1 <= st_xfer;
    end
  end

  // The record stays in its register until its entry is written, so the
  // staged entries only carry the barrier and record flags.
  always @(posedge clk) begin
    if (st_xfer) begin
      rec_data_s1 <= st_data;
    end
  end

  // form one entry from the strobes and the record of this cycle
  assign slot_valid = co | fs | rec_valid_s1;
  assign stage_head = stage_q[stage_rd_q];

  // take the RAM in the port's turn, alternating with reads when both wait
  assign want_write = (stage_count_q != {SCNT_W{1'b0}}) && (ram_count_q != DEPTH[CNT_W-1:0]);
  assign want_read = !head_valid_q && (ram_count_q != {CNT_W{1'b0}});
  assign ram_write = ram_turn && want_write && (!want_read || !write_last_q);
  assign ram_read = ram_turn && want_read && !ram_write;
  assign ram_ptr = ram_write ? wr_ptr_q : rd_ptr_q;
  assign ram_entry = {stage_head, stage_head[0] ? rec_data_s1 : {LR_ST_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_rd_q <= {SLOT_W{1'b0}};
      stage_wr_q <= {SLOT_W{1'b0}};
      stage_count_q <= {SCNT_W{1'b0}};
      rec_held_q <= 1'b0;
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      write_last_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (slot_valid) begin
        stage_wr_q <= stage_wr_q + 1'b1;
      end
      if (ram_write) begin
        stage_rd_q <= stage_rd_q + 1'b1;
        wr_ptr_q   <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ram_write || ram_read) begin
        write_last_q <= ram_write;
      end
      stage_count_q <= stage_count_next;
      ram_count_q <= ram_count_next;
      rec_held_q <= rec_held_next;
      if (head_load) begin
        head_valid_q <= 1'b1;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_valid) begin
      stage_q[stage_wr_q] <= {co, fs, rec_valid_s1};
    end
    if (head_load) begin
      head_q <= ram_rdata;
    end
  end

  assign stage_count_next = stage_count_q + {{SLOT_W{1'b0}}, slot_valid} -
      {{SLOT_W{1'b0}}, ram_write};
  assign ram_count_next = ram_count_q + {{PTR_W{1'b0}}, ram_write} - {{PTR_W{1'b0}}, ram_read};
  assign rec_held_next = rec_valid_s1 || (rec_held_q && !(ram_write && stage_head[0]));

  assign head_valid = head_valid_q;
  assign head_data = head_q;

  // Take a record only while none is held and at most one entry waits.
  // Barriers are never refused, and the spare entries take them.
  assign level_next = {1'b0, ram_count_next} + {{(CNT_W - SCNT_W + 1) {1'b0}}, stage_count_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_ready_q <= 1'b0;
      full_q <= 1'b0;
    end else begin
      st_ready_q <= rec_en && !st_xfer && !rec_held_next &&
          (stage_count_next <= {{(SCNT_W - 1) {1'b0}}, 1'b1}) &&
          (level_next <= LEVEL_MAX[CNT_W:0]);
      full_q <= level_next > LEVEL_MAX[CNT_W:0];
    end
  end

  assign full = full_q;

endmodule
