// top_rng: the benches' seeded generator with the draws the top-level stimulus uses, one per
// bench component, so a test's stimulus depends only on its seed, not on thread scheduling.
class top_rng extends cedar_rng_pkg::cedar_rng;
  function new(longint unsigned seed);
    super.new(seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D);
    void'(next64());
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
