class tvn_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  // xorshift64*
  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned bound);
    if (bound == 0) return 0;
    return int'(next() % longint'(bound));
  endfunction

  function int range(int low, int high);
    return low + int'(below(int'(high - low + 1)));
  endfunction

  function bit chance(real probability);
    return uniform() < probability;
  endfunction

  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  // box-muller, the second value is dropped to keep the stream simple
  function real gauss();
    real u1;
    real u2;
    u1 = uniform();
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction
endclass
