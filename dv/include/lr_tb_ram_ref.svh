// RAM checker reference
//
// Included inside a RAM checker module that has the DEPTH and WIDTH
// parameters and the compares and errors outputs.

reg [WIDTH-1:0] ref_mem[0:DEPTH-1];
reg ref_written[0:DEPTH-1];
reg [WIDTH-1:0] expect_data;
reg expect_known;
reg [31:0] rng;

// clear the reference and seed the generator
task automatic ref_reset(input [31:0] seed);
  integer index;
  begin
    compares = 0;
    errors = 0;
    rng = seed;
    expect_known = 1'b0;
    expect_data = '0;
    for (index = 0; index < DEPTH; index = index + 1) begin
      ref_written[index] = 1'b0;
    end
  end
endtask

// step the xorshift generator
task automatic step;
  begin
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
  end
endtask

// fill a word of any width from the generator
task automatic fill_word(output reg [WIDTH-1:0] word);
  integer bit_index;
  begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 32) begin
      step();
      word = (word << 32) | WIDTH'(rng);
    end
  end
endtask

// compare the read data with the reference, when the reference knows it
task automatic compare_read(input [WIDTH-1:0] data);
  begin
    if (expect_known) begin
      compares = compares + 1;
      if (data !== expect_data) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("ERROR %0t: %0dx%0d read data %h, expected %h", $time, DEPTH, WIDTH, data,
                   expect_data);
        end
      end
    end
  end
endtask
