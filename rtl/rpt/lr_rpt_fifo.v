// Status ingest FIFO shared by the ports
module lr_rpt_fifo #(
    parameter integer NPORT = 4,
    parameter integer DEPTH = 2048,
    parameter integer SPARE = 8
) (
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
    fifo_full,
    fifo_rearm
);

  `include "lr_defs.vh"
  `include "lr_rpt_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer ROW_W = PTR_W - 1;
  localparam integer BANK_DEPTH = NPORT * DEPTH / 2;
  localparam integer BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam [BANK_ADDR_W-1:0] REGION_ROWS = BANK_ADDR_W'(DEPTH / 2);

  input wire clk;
  input wire rst_n;
  input wire fifo_rec_en;
  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  input wire [NPORT-1:0] st_valid;
  output wire [NPORT-1:0] st_ready;
  input wire [NPORT*LR_ST_W-1:0] st_data;

  output wire [NPORT-1:0] fifo_head_valid;
  output wire [NPORT*LR_RPT_FE_W-1:0] fifo_head_data;
  input wire [NPORT-1:0] fifo_head_pop;
  output wire [NPORT-1:0] fifo_full;
  output wire [NPORT-1:0] fifo_rearm;

  wire [NPORT-1:0] wr_want;
  wire [NPORT-1:0] wr_bank;
  wire [NPORT*ROW_W-1:0] wr_row;
  wire [NPORT*LR_RPT_FE_W-1:0] wr_entry;
  wire [NPORT-1:0] rd_want;
  wire [NPORT-1:0] rd_bank;
  wire [NPORT*ROW_W-1:0] rd_row;
  wire [NPORT-1:0] wr_gnt;
  wire [NPORT-1:0] rd_gnt;
  wire [2*NPORT-1:0] bank_wr_gnt;
  wire [2*NPORT-1:0] bank_rd_gnt;
  wire [2*LR_RPT_FE_W-1:0] bank_rdata;

  // Round-robin pick: requesters above the last winner go first, then the
  // others, each group from the lowest index. The order comes from the mask
  // alone, so a late request passes only two gates.
  function automatic [NPORT-1:0] rr_pick;
    input [NPORT-1:0] req;
    input [NPORT-1:0] mask;
    integer i;
    integer j;
    reg beaten;
    begin
      for (i = 0; i < NPORT; i = i + 1) begin
        beaten = 1'b0;
        for (j = 0; j < NPORT; j = j + 1) begin
          if ((j != i) && ((mask[j] && !mask[i]) || ((mask[j] == mask[i]) && (j < i)))) begin
            beaten = beaten | req[j];
          end
        end
        rr_pick[i] = req[i] && !beaten;
      end
    end
  endfunction

  // mask of the requesters above a one-hot winner
  function automatic [NPORT-1:0] rr_above;
    input [NPORT-1:0] winner;
    integer i;
    begin
      rr_above[0] = 1'b0;
      for (i = 1; i < NPORT; i = i + 1) begin
        rr_above[i] = rr_above[i-1] | winner[i-1];
      end
    end
  endfunction

  genvar p;
  genvar b;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      lr_rpt_ingest #(
          .DEPTH(DEPTH),
          .SPARE(SPARE)
      ) u_ingest (
          .clk(clk),
          .rst_n(rst_n),
          .rec_en(fifo_rec_en),
          .fs(fs[p]),
          .co(co[p]),
          .st_valid(st_valid[p]),
          .st_ready(st_ready[p]),
          .st_data(st_data[p*LR_ST_W+:LR_ST_W]),
          .wr_want(wr_want[p]),
          .wr_bank(wr_bank[p]),
          .wr_row(wr_row[p*ROW_W+:ROW_W]),
          .wr_entry(wr_entry[p*LR_RPT_FE_W+:LR_RPT_FE_W]),
          .wr_gnt(wr_gnt[p]),
          .rd_want(rd_want[p]),
          .rd_bank(rd_bank[p]),
          .rd_row(rd_row[p*ROW_W+:ROW_W]),
          .rd_gnt(rd_gnt[p]),
          .bank_rdata(bank_rdata),
          .head_valid(fifo_head_valid[p]),
          .head_data(fifo_head_data[p*LR_RPT_FE_W+:LR_RPT_FE_W]),
          .head_pop(fifo_head_pop[p]),
          .full(fifo_full[p]),
          .rearm(fifo_rearm[p])
      );

      assign wr_gnt[p] = bank_wr_gnt[p] | bank_wr_gnt[NPORT+p];
      assign rd_gnt[p] = bank_rd_gnt[p] | bank_rd_gnt[NPORT+p];
    end

    // Each bank holds the entries of one pointer parity of every region and
    // makes one access per cycle. A write goes ahead of a read unless a read
    // that lost the bank in the last cycle asks again, so the pointers of a
    // lone port fall out of step after one lost read and its writes never
    // wait. A read that lost asks again for the same entry while its port's
    // head is free. The reads settle late, after the heads are taken, so the
    // turn takes only the head pops of the ports whose read lost, and the
    // write is picked from the write requests alone.
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      localparam [0:0] BANK_ID = b;

      wire [NPORT-1:0] write_req;
      wire [NPORT-1:0] read_req;
      wire [NPORT-1:0] write_pick;
      wire [NPORT-1:0] write_gnt;
      wire [NPORT-1:0] read_gnt;
      wire write_turn;
      reg [NPORT-1:0] write_mask_q;
      reg [NPORT-1:0] read_mask_q;
      reg [NPORT-1:0] read_waited_q;
      reg [BANK_ADDR_W-1:0] write_addr;
      reg [BANK_ADDR_W-1:0] read_addr;
      reg [LR_RPT_FE_W-1:0] ram_wdata;
      integer q;

      for (p = 0; p < NPORT; p = p + 1) begin : g_req
        assign write_req[p] = wr_want[p] && (wr_bank[p] == BANK_ID);
        assign read_req[p]  = rd_want[p] && (rd_bank[p] == BANK_ID);
      end

      assign write_turn = (|write_req) &&
          !(|(read_waited_q & (~fifo_head_valid | fifo_head_pop)));
      assign write_pick = rr_pick(write_req, write_mask_q);
      assign write_gnt = write_turn ? write_pick : {NPORT{1'b0}};
      assign read_gnt = write_turn ? {NPORT{1'b0}} : rr_pick(read_req, read_mask_q);

      assign bank_wr_gnt[b*NPORT+:NPORT] = write_gnt;
      assign bank_rd_gnt[b*NPORT+:NPORT] = read_gnt;

      // move each turn order past its last winner
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_waited_q <= {NPORT{1'b0}};
          write_mask_q  <= {NPORT{1'b1}};
          read_mask_q   <= {NPORT{1'b1}};
        end else begin
          read_waited_q <= write_turn ? read_req : {NPORT{1'b0}};
          if (write_turn) begin
            write_mask_q <= rr_above(write_pick);
          end
          if (|read_gnt) begin
            read_mask_q <= rr_above(read_gnt);
          end
        end
      end

      // select the addresses and the entry of the picked ports
      always @(*) begin
        write_addr = {BANK_ADDR_W{1'b0}};
        read_addr  = {BANK_ADDR_W{1'b0}};
        ram_wdata  = {LR_RPT_FE_W{1'b0}};
        for (q = 0; q < NPORT; q = q + 1) begin
          if (write_pick[q]) begin
            write_addr = q[BANK_ADDR_W-1:0] * REGION_ROWS + {{(BANK_ADDR_W - ROW_W) {1'b0}},
                wr_row[q*ROW_W+:ROW_W]};
            ram_wdata  = wr_entry[q*LR_RPT_FE_W+:LR_RPT_FE_W];
          end
          if (read_gnt[q]) begin
            read_addr = q[BANK_ADDR_W-1:0] * REGION_ROWS + {{(BANK_ADDR_W - ROW_W) {1'b0}},
                rd_row[q*ROW_W+:ROW_W]};
          end
        end
      end

      lr_spram #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(LR_RPT_FE_W)
      ) u_ram (
          .clk(clk),
          .ram_ce(write_turn | (|read_req)),
          .ram_we(write_turn),
          .ram_addr(write_turn ? write_addr : read_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(bank_rdata[b*LR_RPT_FE_W+:LR_RPT_FE_W])
      );
    end
  endgenerate

endmodule
