// RAM wrapper testbench

module lr_spram_check #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32,
    parameter integer SEED = 1,
    parameter integer CYCLES = 20000,
    parameter integer MACRO_DEPTH = 0,
    parameter integer MACRO_WIDTH = 0
) (
    input wire clk,
    output reg done,
    output integer compares,
    output integer errors
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer NHOT = 16;

  reg ram_ce;
  reg ram_we;
  reg [ADDR_W-1:0] ram_addr;
  reg [WIDTH-1:0] ram_wdata;
  wire [WIDTH-1:0] ram_rdata;

  reg [ADDR_W-1:0] hot[0:NHOT-1];
  integer cycle;
  integer index;
  integer choice;

  lr_spram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .ram_ce(ram_ce),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  `include "lr_tb_ram_ref.svh"

  // draw a random word of any width, inverted at random
  task automatic random_word(output reg [WIDTH-1:0] word);
    begin
      fill_word(word);
      step();
      word = word ^ {WIDTH{rng[7]}};
    end
  endtask

  // draw an address, mostly from a small hot set spread over the array
  task automatic random_address(output reg [ADDR_W-1:0] address);
    begin
      step();
      if (rng[3:0] < 4'd11) begin
        address = hot[rng[19:16]];
      end else begin
        step();
        address = ADDR_W'(rng % DEPTH);
      end
    end
  endtask

  initial begin
    done = 1'b0;
    ref_reset(32'h9e3779b9 ^ SEED);
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    for (index = 0; index < NHOT; index = index + 1) begin
      step();
      hot[index] = ADDR_W'(rng % DEPTH);
    end
    hot[0] = '0;
    hot[1] = ADDR_W'(DEPTH - 1);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);

      // compare the output of the previous cycles
      compare_read(ram_rdata);

      // choose this cycle's access
      step();
      choice = rng % 10;
      ram_ce = choice < 8;
      ram_we = choice < 4;
      random_address(ram_addr);
      random_word(ram_wdata);

      // apply it to the reference
      if (ram_ce && ram_we) begin
        ref_mem[ram_addr] = ram_wdata;
        ref_written[ram_addr] = 1'b1;
        expect_known = 1'b0;
      end else if (ram_ce) begin
        expect_data  = ref_mem[ram_addr];
        expect_known = ref_written[ram_addr];
      end
    end

    @(negedge clk);
    ram_ce = 1'b0;
    done   = 1'b1;
  end

endmodule

module lr_spram_tb;

  `include "lr_tb_check.svh"

  localparam integer NCONFIG = 8;

  `include "lr_tb_ram_top.svh"

  // sizes used in the design, macro expected under synthesis
  lr_spram_check #(
      .DEPTH(1024),
      .WIDTH(32),
      .SEED(1),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_1024x32 (
      .clk(clk),
      .done(done[0]),
      .compares(compares[0]),
      .errors(errors[0])
  );

  lr_spram_check #(
      .DEPTH(1024),
      .WIDTH(64),
      .SEED(2),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(64)
  ) u_1024x64 (
      .clk(clk),
      .done(done[1]),
      .compares(compares[1]),
      .errors(errors[1])
  );

  lr_spram_check #(
      .DEPTH(512),
      .WIDTH(55),
      .SEED(3),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(64)
  ) u_512x54 (
      .clk(clk),
      .done(done[2]),
      .compares(compares[2]),
      .errors(errors[2])
  );

  lr_spram_check #(
      .DEPTH(2048),
      .WIDTH(64),
      .SEED(4),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_2048x64 (
      .clk(clk),
      .done(done[3]),
      .compares(compares[3]),
      .errors(errors[3])
  );

  lr_spram_check #(
      .DEPTH(256),
      .WIDTH(16),
      .SEED (5)
  ) u_256x16 (
      .clk(clk),
      .done(done[4]),
      .compares(compares[4]),
      .errors(errors[4])
  );

  lr_spram_check #(
      .DEPTH(4096),
      .WIDTH(60),
      .SEED(6),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_4096x60 (
      .clk(clk),
      .done(done[5]),
      .compares(compares[5]),
      .errors(errors[5])
  );

  lr_spram_check #(
      .DEPTH(32),
      .WIDTH(12),
      .SEED (7)
  ) u_32x12 (
      .clk(clk),
      .done(done[6]),
      .compares(compares[6]),
      .errors(errors[6])
  );

  // short array on a deeper macro, upper macro rows unused
  lr_spram_check #(
      .DEPTH(30),
      .WIDTH(150),
      .SEED(8),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(256)
  ) u_30x150 (
      .clk(clk),
      .done(done[7]),
      .compares(compares[7]),
      .errors(errors[7])
  );

  initial begin
    wait (&done);

`ifdef SYNTHESIS
    // check that large arrays took the expected macro
    $display("synthesis branch");
    tb_check(
        u_1024x32.u_ram.g_macro.MACRO_DEPTH == 256 &&
             u_1024x32.u_ram.g_macro.MACRO_WIDTH == 32 && u_1024x32.u_ram.g_macro.TILES_D == 4,
        "1024x32 on four 256x32 macros");
    tb_check(
        u_1024x64.u_ram.g_macro.MACRO_DEPTH == 256 &&
             u_1024x64.u_ram.g_macro.MACRO_WIDTH == 64 && u_1024x64.u_ram.g_macro.TILES_D == 4,
        "1024x64 on four 256x64 macros");
    tb_check(
        u_512x54.u_ram.g_macro.MACRO_DEPTH == 256 &&
             u_512x54.u_ram.g_macro.MACRO_WIDTH == 64 && u_512x54.u_ram.g_macro.TILES_D == 2,
        "512x54 on two 256x64 macros");
    tb_check(
        u_2048x64.u_ram.g_macro.MACRO_DEPTH == 2048 &&
             u_2048x64.u_ram.g_macro.MACRO_WIDTH == 39 && u_2048x64.u_ram.g_macro.TILES_W == 2,
        "2048x64 on two 2048x39 macros side by side");
    tb_check(
        u_4096x60.u_ram.g_macro.TILES_D == 2 && u_4096x60.u_ram.g_macro.TILES_W == 2 &&
             u_4096x60.u_ram.g_macro.MACRO_WIDTH == 39,
        "4096x60 on 2x2 2048x39 macros");
    tb_check(
        u_30x150.u_ram.g_macro.MACRO_DEPTH == 64 &&
             u_30x150.u_ram.g_macro.MACRO_WIDTH == 256 && u_30x150.u_ram.g_macro.TILES_D == 1,
        "30x150 on one 64x256 macro");
    tb_check(u_256x16.u_ram.USE_MACRO == 1, "256x16 on a macro");
    tb_check(u_32x12.u_ram.USE_MACRO == 1, "32x12 on a macro, 32 entries");
`else
    $display("behavioural branch");
    tb_check(u_1024x32.u_ram.USE_MACRO == 0, "simulation uses the behavioural array");
`endif

    check_configs();
    tb_finish();
  end

endmodule
