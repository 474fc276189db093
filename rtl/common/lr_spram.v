// Single-port RAM wrapper
module lr_spram #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ram_ce,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output reg  [        WIDTH-1:0] ram_rdata
);

  // macro candidates
  localparam integer NMACRO = 15;
  localparam integer TILE_COST_BITS = 8192;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 2048;
        1, 2, 3, 9, 10: macro_depth = 256;
        4: macro_depth = 128;
        11: macro_depth = 32;
        12: macro_depth = 512;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 39;
        1, 5: macro_width = 256;
        2: macro_width = 32;
        3: macro_width = 34;
        4, 10: macro_width = 64;
        6: macro_width = 21;
        7: macro_width = 25;
        8: macro_width = 28;
        9: macro_width = 128;
        11: macro_width = 46;
        12: macro_width = 8;
        13: macro_width = 20;
        default: macro_width = 22;
      endcase
    end
  endfunction

  function integer ceil_div;
    input integer numerator;
    input integer denominator;
    begin
      ceil_div = (numerator + denominator - 1) / denominator;
    end
  endfunction

  // Pick the macro with the fewest bits, counting every tile as TILE_COST_BITS
  // more, so that a few large macros win over many small ones.
  function integer macro_choice;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      macro_choice = 0;
      best_cost = 0;
      for (kind = 0; kind < NMACRO; kind = kind + 1) begin
        tiles = ceil_div(depth, macro_depth(kind)) * ceil_div(width, macro_width(kind));
        cost  = tiles * (macro_depth(kind) * macro_width(kind) + TILE_COST_BITS);
        if (kind == 0 || cost < best_cost) begin
          macro_choice = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  localparam integer ADDR_W = $clog2(DEPTH);

`ifdef SYNTHESIS
  // arrays of 32 entries or 1,024 bits and more go to macros
  localparam integer MACRO_MIN_DEPTH = 32;
  localparam integer MACRO_MIN_BITS = 1024;
  localparam integer USE_MACRO = (DEPTH >= MACRO_MIN_DEPTH || DEPTH * WIDTH >= MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      localparam integer KIND = macro_choice(DEPTH, WIDTH);
      localparam integer MACRO_DEPTH = macro_depth(KIND);
      localparam integer MACRO_WIDTH = macro_width(KIND);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer TILES_D = ceil_div(DEPTH, MACRO_DEPTH);
      localparam integer TILES_W = ceil_div(WIDTH, MACRO_WIDTH);
      localparam integer ROW_W = TILES_W * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] tile_addr;
      wire [TILES_D-1:0] tile_ce;
      wire [ROW_W-1:0] tile_wdata;
      wire [TILES_D*ROW_W-1:0] tile_rdata;

      // pad write data, unused columns tied low
      if (ROW_W > WIDTH) begin : g_pad
        assign tile_wdata = {{(ROW_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_nopad
        assign tile_wdata = ram_wdata;
      end

      if (TILES_D == 1) begin : g_single
        // extend short addresses, upper macro rows unused
        if (MACRO_ADDR_W > ADDR_W) begin : g_extend
          assign tile_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
        end else begin : g_exact
          assign tile_addr = ram_addr;
        end
        assign tile_ce = ram_ce;

        always @(*) begin
          ram_rdata = tile_rdata[WIDTH-1:0];
        end
      end else begin : g_rows
        localparam integer SEL_W = ADDR_W - MACRO_ADDR_W;
        wire [SEL_W-1:0] tile_sel;
        wire [TILES_D-1:0] tile_row;
        reg  [TILES_D-1:0] read_row_q;
        integer read_row;
        genvar row;

        // decode the row of macros
        assign tile_addr = ram_addr[MACRO_ADDR_W-1:0];
        assign tile_sel  = ram_addr[ADDR_W-1:MACRO_ADDR_W];
        for (row = 0; row < TILES_D; row = row + 1) begin : g_ce
          assign tile_row[row] = tile_sel == row;
          assign tile_ce[row]  = ram_ce && tile_row[row];
        end

        // Remember the row of the last read, one flop per row. The flops
        // take the row from the address alone, so that a late enable
        // reaches only their clock enable.
        always @(posedge clk) begin
          if (ram_ce && !ram_we) begin
            read_row_q <= tile_row;
          end
        end

        // Merge the rows with AND-OR gates on the one-hot row. An indexed
        // part-select maps onto a tree of 2:1 multiplexers with twice the
        // cells.
        always @(*) begin
          ram_rdata = {WIDTH{1'b0}};
          for (read_row = 0; read_row < TILES_D; read_row = read_row + 1) begin
            ram_rdata = ram_rdata | (tile_rdata[read_row*ROW_W+:WIDTH] & {WIDTH{read_row_q[read_row]}});
          end
        end
      end

      genvar tile_d;
      genvar tile_w;
      for (tile_d = 0; tile_d < TILES_D; tile_d = tile_d + 1) begin : g_d
        for (tile_w = 0; tile_w < TILES_W; tile_w = tile_w + 1) begin : g_w
          wire [MACRO_WIDTH-1:0] wd = tile_wdata[tile_w*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] rd;
          assign tile_rdata[tile_d*ROW_W+tile_w*MACRO_WIDTH+:MACRO_WIDTH] = rd;

          case (KIND)
            0: begin : g_m
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            1: begin : g_m
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            2: begin : g_m
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            3: begin : g_m
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            4: begin : g_m
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            5: begin : g_m
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            6: begin : g_m
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            7: begin : g_m
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            8: begin : g_m
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            9: begin : g_m
              fakeram_256x128 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            10: begin : g_m
              fakeram_256x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            11: begin : g_m
              fakeram_32x46 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            12: begin : g_m
              fakeram_512x8 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            13: begin : g_m
              fakeram_64x20 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
            default:
            begin : g_m
              fakeram_64x22 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce[tile_d]),
                  .we_in(ram_we),
                  .addr_in(tile_addr),
                  .wd_in(wd),
                  .rd_out(rd)
              );
            end
          endcase
        end
      end
    end else begin : g_flop
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];

      // write or read one word
      always @(posedge clk) begin
        if (ram_ce) begin
          if (ram_we) begin
            ram_array[ram_addr] <= ram_wdata;
            ram_rdata <= {WIDTH{1'bx}};
          end else begin
            ram_rdata <= ram_array[ram_addr];
          end
        end
      end
    end
  endgenerate

endmodule
