// Testbench random numbers
//
// Included inside a testbench module, which seeds rng_state before the first
// draw. A zero state stays zero, so the seed must not be zero.

int unsigned rng_state;

// step the xorshift generator
function automatic int unsigned rnd();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 17);
  rng_state = rng_state ^ (rng_state << 5);
  return rng_state;
endfunction

function automatic int rnd_below(int limit);
  return (limit <= 1) ? 0 : int'(rnd() % limit);
endfunction

function automatic bit chance(int percent);
  return rnd_below(100) < percent;
endfunction
