// Stream of one model

bit [63:0] stream_state;
bit stream_ready = 0;

// draw from the stream of this model, started by its first draw
function automatic int unsigned draw();
  bit [63:0] z;
  if (!stream_ready) stream_state = stream_start(stream_seed(), STREAM);
  stream_ready = 1;
  stream_state = stream_state + STREAM_STEP;
  z = stream_mix(stream_state);
  return z[63:32];
endfunction
