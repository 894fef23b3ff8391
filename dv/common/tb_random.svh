// ============================================================================
// tb_random.svh : xorshift random numbers of the unit testbenches
// ============================================================================

// A zero state stays zero, so the including bench seeds rng_state with a
// nonzero value derived from its seed plusarg.

int unsigned rng_state;

function automatic int unsigned rand32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

function automatic int rand_below(int limit);
  return (limit <= 1) ? 0 : int'(rand32() % limit);
endfunction

function automatic bit chance(int percent);
  return rand_below(100) < percent;
endfunction
