// One-read one-write RAM wrapper
module lr_tpram #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ram_re,
    input  wire [$clog2(DEPTH)-1:0] ram_raddr,
    output reg  [        WIDTH-1:0] ram_rdata,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_waddr,
    input  wire [        WIDTH-1:0] ram_wdata
);

  // register-file macro candidates
  localparam integer NMACRO = 3;
  localparam integer TILE_COST_BITS = 2048;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 46;
        default: macro_width = 64;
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

      wire [MACRO_ADDR_W-1:0] tile_raddr;
      wire [MACRO_ADDR_W-1:0] tile_waddr;
      wire [TILES_D-1:0] tile_re;
      wire [TILES_D-1:0] tile_we;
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
          assign tile_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
          assign tile_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
        end else begin : g_exact
          assign tile_raddr = ram_raddr;
          assign tile_waddr = ram_waddr;
        end
        assign tile_re = ram_re;
        assign tile_we = ram_we;

        always @(*) begin
          ram_rdata = tile_rdata[WIDTH-1:0];
        end
      end else begin : g_rows
        localparam integer SEL_W = ADDR_W - MACRO_ADDR_W;
        wire [SEL_W-1:0] read_sel;
        wire [SEL_W-1:0] write_sel;
        wire [TILES_D-1:0] read_row;
        reg  [TILES_D-1:0] read_row_q;
        integer merge_row;
        genvar row;

        // decode the rows of macros
        assign tile_raddr = ram_raddr[MACRO_ADDR_W-1:0];
        assign tile_waddr = ram_waddr[MACRO_ADDR_W-1:0];
        assign read_sel   = ram_raddr[ADDR_W-1:MACRO_ADDR_W];
        assign write_sel  = ram_waddr[ADDR_W-1:MACRO_ADDR_W];
        for (row = 0; row < TILES_D; row = row + 1) begin : g_en
          assign read_row[row] = read_sel == row;
          assign tile_re[row] = ram_re && read_row[row];
          assign tile_we[row] = ram_we && (write_sel == row);
        end

        // Remember the row of the last read, one flop per row. The flops
        // take the row from the address alone, so that a late enable
        // reaches only their clock enable.
        always @(posedge clk) begin
          if (ram_re) begin
            read_row_q <= read_row;
          end
        end

        // Merge the rows with AND-OR gates on the one-hot row. An indexed
        // part-select maps onto a tree of 2:1 multiplexers with twice the
        // cells.
        always @(*) begin
          ram_rdata = {WIDTH{1'b0}};
          for (merge_row = 0; merge_row < TILES_D; merge_row = merge_row + 1) begin
            ram_rdata = ram_rdata | (tile_rdata[merge_row*ROW_W+:WIDTH] & {WIDTH{read_row_q[merge_row]}});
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
              fakeregfile_32x46 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re[tile_d]),
                  .raddr_in(tile_raddr),
                  .rdata_out(rd),
                  .wclk(clk),
                  .wen_in(tile_we[tile_d]),
                  .waddr_in(tile_waddr),
                  .wdata_in(wd),
                  .wmask_in({MACRO_WIDTH{1'b1}})
              );
            end
            1: begin : g_m
              fakeregfile_64x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re[tile_d]),
                  .raddr_in(tile_raddr),
                  .rdata_out(rd),
                  .wclk(clk),
                  .wen_in(tile_we[tile_d]),
                  .waddr_in(tile_waddr),
                  .wdata_in(wd),
                  .wmask_in({MACRO_WIDTH{1'b1}})
              );
            end
            default:
            begin : g_m
              fakeregfile_128x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re[tile_d]),
                  .raddr_in(tile_raddr),
                  .rdata_out(rd),
                  .wclk(clk),
                  .wen_in(tile_we[tile_d]),
                  .waddr_in(tile_waddr),
                  .wdata_in(wd),
                  .wmask_in({MACRO_WIDTH{1'b1}})
              );
            end
          endcase
        end
      end
    end else begin : g_flop
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];

      // write one word
      always @(posedge clk) begin
        if (ram_we) begin
          ram_array[ram_waddr] <= ram_wdata;
        end
      end

      // Read one word. A read of the word being written returns X, because
      // the macro does not define it, so the user must forward.
      always @(posedge clk) begin
        if (ram_re) begin
          if (ram_we && ram_waddr == ram_raddr) begin
            ram_rdata <= {WIDTH{1'bx}};
          end else begin
            ram_rdata <= ram_array[ram_raddr];
          end
        end
      end
    end
  endgenerate

endmodule
