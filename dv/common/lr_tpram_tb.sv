// One-read one-write RAM wrapper testbench

module lr_tpram_check #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer SEED   = 1,
    parameter integer CYCLES = 20000
) (
    input wire clk,
    output reg done,
    output integer compares,
    output integer errors
);

  localparam integer ADDR_W = $clog2(DEPTH);

  reg ram_re;
  reg [ADDR_W-1:0] ram_raddr;
  wire [WIDTH-1:0] ram_rdata;
  reg ram_we;
  reg [ADDR_W-1:0] ram_waddr;
  reg [WIDTH-1:0] ram_wdata;

  integer cycle;

  lr_tpram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  `include "lr_tb_ram_ref.svh"

  initial begin
    done = 1'b0;
    ref_reset(32'h7f4a7c15 ^ SEED);
    ram_re = 1'b0;
    ram_we = 1'b0;
    ram_raddr = '0;
    ram_waddr = '0;
    ram_wdata = '0;

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);

      // compare the read of the previous cycle, held while no read is made
      compare_read(ram_rdata);

      // choose a read and a write, never of the same word
      step();
      ram_re = rng[2:0] < 3'd6;
      ram_we = rng[5:3] < 3'd5;
      step();
      ram_raddr = ADDR_W'(rng % DEPTH);
      step();
      ram_waddr = ADDR_W'(rng % DEPTH);
      if (ram_re && ram_we && ram_raddr == ram_waddr) begin
        ram_waddr = ram_waddr + 1'b1;
        if (ram_waddr >= DEPTH) begin
          ram_waddr = '0;
        end
      end
      fill_word(ram_wdata);

      // apply the read, then the write, to the reference
      if (ram_re) begin
        expect_data  = ref_mem[ram_raddr];
        expect_known = ref_written[ram_raddr];
      end
      if (ram_we) begin
        ref_mem[ram_waddr] = ram_wdata;
        ref_written[ram_waddr] = 1'b1;
      end
    end

    @(negedge clk);
    ram_re = 1'b0;
    ram_we = 1'b0;
    done   = 1'b1;
  end

endmodule

module lr_tpram_tb;

  `include "lr_tb_check.svh"

  localparam integer NCONFIG = 5;

  `include "lr_tb_ram_top.svh"

  lr_tpram_check #(
      .DEPTH(64),
      .WIDTH(40),
      .SEED (1)
  ) u_64x40 (
      .clk(clk),
      .done(done[0]),
      .compares(compares[0]),
      .errors(errors[0])
  );

  lr_tpram_check #(
      .DEPTH(128),
      .WIDTH(64),
      .SEED (2)
  ) u_128x64 (
      .clk(clk),
      .done(done[1]),
      .compares(compares[1]),
      .errors(errors[1])
  );

  lr_tpram_check #(
      .DEPTH(256),
      .WIDTH(100),
      .SEED (3)
  ) u_256x100 (
      .clk(clk),
      .done(done[2]),
      .compares(compares[2]),
      .errors(errors[2])
  );

  lr_tpram_check #(
      .DEPTH(16),
      .WIDTH(70),
      .SEED (4)
  ) u_16x70 (
      .clk(clk),
      .done(done[3]),
      .compares(compares[3]),
      .errors(errors[3])
  );

  lr_tpram_check #(
      .DEPTH(8),
      .WIDTH(20),
      .SEED (5)
  ) u_8x20 (
      .clk(clk),
      .done(done[4]),
      .compares(compares[4]),
      .errors(errors[4])
  );

  initial begin
    wait (&done);

`ifdef SYNTHESIS
    // check that every array took the expected macro
    $display("synthesis branch");
    tb_check(u_64x40.u_ram.g_macro.MACRO_DEPTH == 64 && u_64x40.u_ram.g_macro.TILES_D == 1,
             "64x40 on one 64x64 register file");
    tb_check(
        u_128x64.u_ram.g_macro.MACRO_DEPTH == 128 && u_128x64.u_ram.g_macro.TILES_D == 1 &&
             u_128x64.u_ram.g_macro.TILES_W == 1,
        "128x64 on one 128x64 register file");
    tb_check(
        u_256x100.u_ram.g_macro.MACRO_DEPTH == 128 && u_256x100.u_ram.g_macro.TILES_D == 2 &&
             u_256x100.u_ram.g_macro.TILES_W == 2,
        "256x100 on 2x2 128x64 register files");
    tb_check(u_16x70.u_ram.USE_MACRO == 1 && u_16x70.u_ram.g_macro.MACRO_DEPTH == 32,
             "16x70, 1,120 bits, on 32x46 register files");
    tb_check(u_8x20.u_ram.USE_MACRO == 0, "8x20 stays in flops");
`else
    $display("behavioural branch");
    tb_check(u_64x40.u_ram.USE_MACRO == 0, "simulation uses the behavioural array");
`endif

    check_configs();
    tb_finish();
  end

endmodule
