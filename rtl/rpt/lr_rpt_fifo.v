// Status ingest FIFO shared by the ports
module lr_rpt_fifo #(
    parameter integer NPORT = 4,
    parameter integer DEPTH = 2048,
    parameter integer SPARE = 8
) (
    clk,
    rst_n,
    fifo_rec_en,
    fifo_turn,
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

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer RAM_DEPTH = NPORT * DEPTH;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire fifo_rec_en;
  input wire [1:0] fifo_turn;
  input wire [NPORT-1:0] fs;
  input wire [NPORT-1:0] co;

  input wire [NPORT-1:0] st_valid;
  output wire [NPORT-1:0] st_ready;
  input wire [NPORT*LR_ST_W-1:0] st_data;

  output wire [NPORT-1:0] fifo_head_valid;
  output wire [NPORT*LR_RPT_FE_W-1:0] fifo_head_data;
  input wire [NPORT-1:0] fifo_head_pop;
  output wire [NPORT-1:0] fifo_full;

  wire [1:0] ram_port;
  wire [NPORT-1:0] ram_write;
  wire [NPORT-1:0] ram_read;
  wire [NPORT*PTR_W-1:0] ram_ptr;
  wire [NPORT*LR_RPT_FE_W-1:0] ram_entry;
  reg ram_write_any;
  reg ram_read_any;
  reg [RAM_ADDR_W-1:0] ram_addr;
  reg [LR_RPT_FE_W-1:0] ram_wdata;
  wire [LR_RPT_FE_W-1:0] ram_rdata;
  reg rd_pending_q;
  reg [1:0] rd_port_q;
  integer q;

  // A port owns the RAM two cycles after its pipeline slot, so that a head
  // taken in the slot is refilled before the next one.
  assign ram_port = fifo_turn - 2'd2;

  genvar p;
  generate
    for (p = 0; p < NPORT; p = p + 1) begin : g_port
      localparam [1:0] PORT_ID = p;

      lr_rpt_ingest #(
          .DEPTH(DEPTH),
          .SPARE(SPARE)
      ) u_ingest (
          .clk(clk),
          .rst_n(rst_n),
          .rec_en(fifo_rec_en),
          .ram_turn(ram_port == PORT_ID),
          .fs(fs[p]),
          .co(co[p]),
          .st_valid(st_valid[p]),
          .st_ready(st_ready[p]),
          .st_data(st_data[p*LR_ST_W+:LR_ST_W]),
          .ram_write(ram_write[p]),
          .ram_read(ram_read[p]),
          .ram_ptr(ram_ptr[p*PTR_W+:PTR_W]),
          .ram_entry(ram_entry[p*LR_RPT_FE_W+:LR_RPT_FE_W]),
          .head_load(rd_pending_q && (rd_port_q == PORT_ID)),
          .ram_rdata(ram_rdata),
          .head_valid(fifo_head_valid[p]),
          .head_data(fifo_head_data[p*LR_RPT_FE_W+:LR_RPT_FE_W]),
          .head_pop(fifo_head_pop[p]),
          .full(fifo_full[p])
      );
    end
  endgenerate

  // one RAM access per cycle, for the port in turn
  always @(*) begin
    ram_write_any = 1'b0;
    ram_read_any = 1'b0;
    ram_addr = {RAM_ADDR_W{1'b0}};
    ram_wdata = {LR_RPT_FE_W{1'b0}};
    for (q = 0; q < NPORT; q = q + 1) begin
      if (ram_port == q[1:0]) begin
        ram_write_any = ram_write[q];
        ram_read_any = ram_read[q];
        ram_addr = q[RAM_ADDR_W-1:0] * DEPTH[RAM_ADDR_W-1:0] + {{(RAM_ADDR_W - PTR_W) {1'b0}},
            ram_ptr[q*PTR_W+:PTR_W]};
        ram_wdata = ram_entry[q*LR_RPT_FE_W+:LR_RPT_FE_W];
      end
    end
  end

  lr_spram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(LR_RPT_FE_W)
  ) u_ram (
      .clk(clk),
      .ram_ce(ram_write_any | ram_read_any),
      .ram_we(ram_write_any),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // hand the read entry to its port's head register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      rd_port_q <= 2'd0;
    end else begin
      rd_pending_q <= ram_read_any;
      rd_port_q <= ram_port;
    end
  end

endmodule
