// Configuration slice of one port
module lr_csr_slice #(
    parameter integer NALLOC = 1024
) (
    clk,
    rst_n,
    init_active,
    init_addr,
    p1_rd,
    p1_bank,
    p1_index,
    apb_gnt,
    apb_bank,
    apb_col,
    apb_we,
    apb_index,
    apb_wdata,
    scan_gnt,
    scan_bank,
    scan_index,
    copy_start,
    copy_src_bank,
    copy_gnt,
    copy_req,
    copy_done,
    slice_rdata0,
    slice_rdata1
);

  `include "lr_defs.vh"

  localparam integer IDX_W = $clog2(NALLOC);
  localparam integer CNT_W = $clog2(NALLOC + 1);
  localparam [CNT_W-1:0] COUNT_END = NALLOC[CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // initialization sweep
  input wire init_active;
  input wire [IDX_W-1:0] init_addr;

  // pass 1 read, no grant
  input wire p1_rd;
  input wire p1_bank;
  input wire [IDX_W-1:0] p1_index;

  // APB access, one column
  input wire apb_gnt;
  input wire apb_bank;
  input wire [1:0] apb_col;
  input wire apb_we;
  input wire [IDX_W-1:0] apb_index;
  input wire [31:0] apb_wdata;

  // admission scan read
  input wire scan_gnt;
  input wire scan_bank;
  input wire [IDX_W-1:0] scan_index;

  // post-commit copy
  input wire copy_start;
  input wire copy_src_bank;
  input wire copy_gnt;
  output wire copy_req;
  output reg copy_done;

  // registered RAM outputs per bank
  output wire [LR_CFG_W-1:0] slice_rdata0;
  output wire [LR_CFG_W-1:0] slice_rdata1;

  reg copy_active_q;
  reg [CNT_W-1:0] copy_count_q;
  reg copy_rd_valid_q;
  reg [LR_CFG_W-1:0] copy_hold_q;
  wire copy_rd;
  wire copy_wr;
  wire [IDX_W-1:0] copy_rd_index;
  wire [IDX_W-1:0] copy_wr_index;
  wire [LR_CFG_W-1:0] copy_src_rdata;
  wire [LR_CFG_W-1:0] copy_wdata;

  // copy engine, read entry k and write entry k-1 on each grant
  assign copy_req = copy_active_q;
  assign copy_rd = copy_gnt && copy_active_q && (copy_count_q < COUNT_END);
  assign copy_wr = copy_gnt && copy_active_q && (copy_count_q != {CNT_W{1'b0}});
  assign copy_rd_index = copy_count_q[IDX_W-1:0];
  assign copy_wr_index = copy_count_q[IDX_W-1:0] - 1'b1;
  assign copy_src_rdata = copy_src_bank ? slice_rdata1 : slice_rdata0;

  // Take the source word straight from the RAM in the cycle after its read,
  // because a later access of the active bank overwrites the RAM output.
  assign copy_wdata = copy_rd_valid_q ? copy_src_rdata : copy_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_count_q <= {CNT_W{1'b0}};
      copy_rd_valid_q <= 1'b0;
      copy_done <= 1'b0;
    end else begin
      copy_rd_valid_q <= copy_rd;
      copy_done <= 1'b0;
      if (copy_start) begin
        copy_active_q <= 1'b1;
        copy_count_q  <= {CNT_W{1'b0}};
      end else if (copy_gnt && copy_active_q) begin
        if (copy_count_q == COUNT_END) begin
          copy_active_q <= 1'b0;
          copy_done <= 1'b1;
        end
        copy_count_q <= copy_count_q + 1'b1;
      end
    end
  end

  // hold the copied word until the next grant
  always @(posedge clk) begin
    if (copy_rd_valid_q) begin
      copy_hold_q <= copy_src_rdata;
    end
  end

  genvar bank;
  genvar col;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire p1_hit = p1_rd && (p1_bank == bank);
      wire apb_hit = apb_gnt && (apb_bank == bank);
      wire scan_hit = scan_gnt && (scan_bank == bank);
      wire copy_rd_hit = copy_rd && (copy_src_bank == bank);
      wire copy_wr_hit = copy_wr && (copy_src_bank != bank);
      wire [LR_CFG_W-1:0] rdata;

      for (col = 0; col < LR_CFG_COLS; col = col + 1) begin : g_col
        reg ram_ce;
        reg ram_we;
        reg [IDX_W-1:0] ram_addr;
        reg [31:0] ram_wdata;
        wire [31:0] ram_rdata;

        // select the one access of this cycle
        always @(*) begin
          ram_ce = 1'b0;
          ram_we = 1'b0;
          ram_addr = {IDX_W{1'b0}};
          ram_wdata = 32'd0;
          if (init_active) begin
            ram_ce   = 1'b1;
            ram_we   = 1'b1;
            ram_addr = init_addr;
          end else if (p1_hit) begin
            ram_ce   = 1'b1;
            ram_addr = p1_index;
          end else if (apb_hit && (apb_col == col)) begin
            ram_ce = 1'b1;
            ram_we = apb_we;
            ram_addr = apb_index;
            ram_wdata = apb_wdata;
          end else if (scan_hit) begin
            ram_ce   = 1'b1;
            ram_addr = scan_index;
          end else if (copy_rd_hit) begin
            ram_ce   = 1'b1;
            ram_addr = copy_rd_index;
          end else if (copy_wr_hit) begin
            ram_ce = 1'b1;
            ram_we = 1'b1;
            ram_addr = copy_wr_index;
            ram_wdata = copy_wdata[col*32+:32];
          end
        end

        lr_spram #(
            .DEPTH(NALLOC),
            .WIDTH(32)
        ) u_ram (
            .clk(clk),
            .ram_ce(ram_ce),
            .ram_we(ram_we),
            .ram_addr(ram_addr),
            .ram_wdata(ram_wdata),
            .ram_rdata(ram_rdata)
        );

        assign rdata[col*32+:32] = ram_rdata;
      end
    end
  endgenerate

  assign slice_rdata0 = g_bank[0].rdata;
  assign slice_rdata1 = g_bank[1].rdata;

endmodule
