// Seeded random streams

// Draw from a seeded stream of each process, never from $urandom. Verilator
// reorders and merges $urandom calls differently in a coverage image, so the
// shared generator gave the coverage and plain images different stimulus.
// Keep each draw in a statement of its own, because the order of two calls
// in one expression is not defined.

localparam bit [63:0] STREAM_STEP = 64'h9E37_79B9_7F4A_7C15;

// scramble a stream state into a draw
function automatic bit [63:0] stream_mix(input bit [63:0] state);
  bit [63:0] z;
  z = (state ^ (state >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// start stream number id from the test seed
function automatic bit [63:0] stream_start(input int unsigned seed, input int unsigned id);
  return stream_mix({seed, id});
endfunction

// read the test seed, 1 without +seed
function automatic int unsigned stream_seed();
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  return seed;
endfunction
