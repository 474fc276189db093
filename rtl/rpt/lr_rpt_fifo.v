// Status ingest FIFO of one port
module lr_rpt_fifo (
    clk,
    rst_n,
    fifo_rec_en,
    fs,
    co,
    st_valid,
    st_ready,
    st_data,
    fifo_head_valid,
    fifo_head_data,
    fifo_head_pop,
    fifo_full
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer PTR_W = $clog2(LR_RPT_FIFO_DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer STAGE_DEPTH = 2;
  localparam integer LEVEL_MAX = LR_RPT_FIFO_DEPTH - LR_RPT_FIFO_SPARE;

  input wire clk;
  input wire rst_n;
  input wire fifo_rec_en;
  input wire fs;
  input wire co;

  input wire st_valid;
  output wire st_ready;
  input wire [LR_ST_W-1:0] st_data;

  output wire fifo_head_valid;
  output wire [LR_RPT_FE_W-1:0] fifo_head_data;
  input wire fifo_head_pop;
  output reg fifo_full;

  reg st_ready_q;
  reg rec_valid_s1;
  reg [LR_ST_W-1:0] rec_data_s1;

  reg [LR_RPT_FE_W-1:0] stage_data_q[0:STAGE_DEPTH-1];
  reg stage_rd_q;
  reg stage_wr_q;
  reg [2:0] stage_count_q;

  reg [PTR_W-1:0] ram_wr_ptr_q;
  reg [PTR_W-1:0] ram_rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg ram_rd_pending_q;
  wire [LR_RPT_FE_W-1:0] ram_rdata;

  reg [LR_RPT_FE_W-1:0] head_data_q[0:1];
  reg head_rd_q;
  reg head_wr_q;
  reg [1:0] head_count_q;

  wire st_xfer;
  wire slot_valid;
  wire [LR_RPT_FE_W-1:0] slot_data;
  wire ram_write;
  wire ram_read;
  wire [2:0] stage_count_next;
  wire [CNT_W-1:0] ram_count_next;
  wire [CNT_W:0] level_next;

  assign st_xfer  = st_valid & st_ready_q;
  assign st_ready = st_ready_q;

  // align records with the registered strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1 <= 1'b0;
    end else begin
      rec_valid_s1 <= st_xfer;
    end
  end

  always @(posedge clk) begin
    if (st_xfer) begin
      rec_data_s1 <= st_data;
    end
  end

  // form one entry from the strobes and the record of this cycle
  assign slot_valid = co | fs | rec_valid_s1;
  assign slot_data = {co, fs, rec_valid_s1, rec_valid_s1 ? rec_data_s1 : {LR_ST_W{1'b0}}};

  // pick the SRAM access, writes first
  assign ram_write = (stage_count_q != 3'd0) && (ram_count_q != LR_RPT_FIFO_DEPTH[CNT_W-1:0]);
  assign ram_read = !ram_write && (ram_count_q != {CNT_W{1'b0}}) &&
      ({1'b0, head_count_q} + {2'b00, ram_rd_pending_q} < 3'd2);

  lr_spram #(
      .DEPTH(LR_RPT_FIFO_DEPTH),
      .WIDTH(LR_RPT_FE_W)
  ) u_ram (
      .clk(clk),
      .ram_ce(ram_write | ram_read),
      .ram_we(ram_write),
      .ram_addr(ram_write ? ram_wr_ptr_q : ram_rd_ptr_q),
      .ram_wdata(stage_data_q[stage_rd_q]),
      .ram_rdata(ram_rdata)
  );

  // stage entries ahead of the SRAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_rd_q <= 1'b0;
      stage_wr_q <= 1'b0;
      stage_count_q <= 3'd0;
    end else begin
      if (slot_valid) begin
        stage_wr_q <= ~stage_wr_q;
      end
      if (ram_write) begin
        stage_rd_q <= ~stage_rd_q;
      end
      stage_count_q <= stage_count_next;
    end
  end

  always @(posedge clk) begin
    if (slot_valid) begin
      stage_data_q[stage_wr_q] <= slot_data;
    end
  end

  assign stage_count_next = stage_count_q + {2'b00, slot_valid} - {2'b00, ram_write};

  // SRAM pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_ptr_q <= {PTR_W{1'b0}};
      ram_rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      ram_rd_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        ram_wr_ptr_q <= ram_wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rd_ptr_q <= ram_rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_next;
      ram_rd_pending_q <= ram_read;
    end
  end

  assign ram_count_next = ram_count_q + {{PTR_W{1'b0}}, ram_write} - {{PTR_W{1'b0}}, ram_read};

  // hold the head entries read from the SRAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rd_q <= 1'b0;
      head_wr_q <= 1'b0;
      head_count_q <= 2'd0;
    end else begin
      if (ram_rd_pending_q) begin
        head_wr_q <= ~head_wr_q;
      end
      if (fifo_head_pop) begin
        head_rd_q <= ~head_rd_q;
      end
      head_count_q <= head_count_q + {1'b0, ram_rd_pending_q} - {1'b0, fifo_head_pop};
    end
  end

  always @(posedge clk) begin
    if (ram_rd_pending_q) begin
      head_data_q[head_wr_q] <= ram_rdata;
    end
  end

  assign fifo_head_valid = head_count_q != 2'd0;
  assign fifo_head_data = head_data_q[head_rd_q];

  // refuse records after a transfer and near full
  assign level_next = {1'b0, ram_count_next} + {{(CNT_W - 2) {1'b0}}, stage_count_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_ready_q <= 1'b0;
      fifo_full  <= 1'b0;
    end else begin
      st_ready_q <= fifo_rec_en && !st_xfer && (stage_count_next <= 3'd1) &&
          (level_next <= LEVEL_MAX[CNT_W:0]);
      fifo_full <= level_next > LEVEL_MAX[CNT_W:0];
    end
  end

endmodule
