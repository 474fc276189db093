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
    slice_rdata
);

  `include "lr_defs.vh"

  localparam integer IDX_W = $clog2(NALLOC);
  localparam integer CNT_W = $clog2(NALLOC + 1);
  localparam [CNT_W-1:0] COUNT_END = NALLOC[CNT_W-1:0];
  localparam integer LAST_COL_W = LR_CFG_RSVD_LSB - 32 * (LR_CFG_COLS - 1);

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

  // RAM output of the bank read in the previous cycle
  output wire [LR_CFG_W-1:0] slice_rdata;

  reg copy_active_q;
  reg [CNT_W-1:0] copy_count_q;
  reg copy_wr_q;
  reg [IDX_W-1:0] copy_wr_index_q;
  reg read_bank_q;
  reg read_bank;
  wire copy_rd;
  wire [IDX_W-1:0] copy_rd_index;

  // copy engine, read entry k on grant k and write it in the next cycle
  assign copy_req = copy_active_q;
  assign copy_rd = copy_gnt && copy_active_q && (copy_count_q < COUNT_END);
  assign copy_rd_index = copy_count_q[IDX_W-1:0];

  // The copy writes the new shadow bank without a grant, because no other
  // requester reads or writes that bank while the copy runs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_count_q <= {CNT_W{1'b0}};
      copy_wr_q <= 1'b0;
      copy_done <= 1'b0;
    end else begin
      copy_wr_q <= copy_rd;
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

  always @(posedge clk) begin
    copy_wr_index_q <= copy_rd_index;
  end

  // note the bank read in this cycle, one read per slice at most
  always @(*) begin
    read_bank = read_bank_q;
    if (p1_rd) begin
      read_bank = p1_bank;
    end else if (apb_gnt && !apb_we) begin
      read_bank = apb_bank;
    end else if (scan_gnt) begin
      read_bank = scan_bank;
    end else if (copy_rd) begin
      read_bank = copy_src_bank;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else begin
      read_bank_q <= read_bank;
    end
  end

  // Write data is the same for every RAM, because initialization, APB
  // writes and copy writes never meet in one cycle. The APB data is zero
  // while the initialization runs.
  wire [LR_CFG_W-1:0] write_data = copy_wr_q ? slice_rdata : {LR_CFG_COLS{apb_wdata}};

  wire unused_reserved = &{1'b0, write_data[LR_CFG_W-1:LR_CFG_RSVD_LSB]};

  genvar bank;
  genvar col;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire p1_hit = p1_rd && (p1_bank == bank);
      wire apb_hit = apb_gnt && (apb_bank == bank);
      wire scan_hit = scan_gnt && (scan_bank == bank);
      wire copy_rd_hit = copy_rd && (copy_src_bank == bank);
      wire copy_wr_hit = copy_wr_q && (copy_src_bank != bank);
      wire [LR_CFG_W-1:0] rdata;
      reg bank_ce;
      reg bank_we;
      reg bank_apb;
      reg [IDX_W-1:0] bank_addr;

      // select the one access of this cycle
      always @(*) begin
        bank_ce   = 1'b0;
        bank_we   = 1'b0;
        bank_apb  = 1'b0;
        bank_addr = {IDX_W{1'b0}};
        if (init_active) begin
          bank_ce   = 1'b1;
          bank_we   = 1'b1;
          bank_addr = init_addr;
        end else if (p1_hit) begin
          bank_ce   = 1'b1;
          bank_addr = p1_index;
        end else if (apb_hit) begin
          bank_ce   = 1'b1;
          bank_we   = apb_we;
          bank_apb  = 1'b1;
          bank_addr = apb_index;
        end else if (scan_hit) begin
          bank_ce   = 1'b1;
          bank_addr = scan_index;
        end else if (copy_rd_hit) begin
          bank_ce   = 1'b1;
          bank_addr = copy_rd_index;
        end else if (copy_wr_hit) begin
          bank_ce   = 1'b1;
          bank_we   = 1'b1;
          bank_addr = copy_wr_index_q;
        end
      end

      // APB accesses one column, every other access the whole entry
      for (col = 0; col < LR_CFG_COLS; col = col + 1) begin : g_col
        localparam integer COL_W = (col == LR_CFG_COLS - 1) ? LAST_COL_W : 32;
        wire [COL_W-1:0] ram_rdata;

        lr_spram #(
            .DEPTH(NALLOC),
            .WIDTH(COL_W)
        ) u_ram (
            .clk(clk),
            .ram_ce(bank_ce && (!bank_apb || (apb_col == col))),
            .ram_we(bank_we),
            .ram_addr(bank_addr),
            .ram_wdata(write_data[col*32+:COL_W]),
            .ram_rdata(ram_rdata)
        );

        // Bits 95:80 are reserved and written as zero, so the last column
        // RAM holds only the low half of its word.
        if (COL_W < 32) begin : g_half
          assign rdata[col*32+:32] = {{(32 - COL_W) {1'b0}}, ram_rdata};
        end else begin : g_full
          assign rdata[col*32+:32] = ram_rdata;
        end
      end
    end
  endgenerate

  assign slice_rdata = read_bank_q ? g_bank[1].rdata : g_bank[0].rdata;

endmodule
