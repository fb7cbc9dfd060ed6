// top_rng: small seeded pseudo-random generator (xorshift64*), one per bench component, so a
// test's stimulus depends only on its seed and not on the simulator's thread scheduling.
class top_rng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 64'h1;
    void'(next64());
  endfunction

  function longint unsigned next64();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value = next64();
    return value[63:32];
  endfunction

  // Uniform in [low, high], both included.
  function int range(int low, int high);
    longint unsigned span;
    if (high <= low) return low;
    span = longint'(high) - longint'(low) + 1;
    return int'(longint'(low) + longint'(next32() % span));
  endfunction

  // True with probability per_65536 / 65536.
  function bit chance(int unsigned per_65536);
    return (next32() & 32'hFFFF) < per_65536;
  endfunction
endclass
