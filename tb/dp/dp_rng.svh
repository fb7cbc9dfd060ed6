// dp_rng: the benches' seeded generator with the draws the datapath stimulus uses, so every
// stimulus stream is fixed by +seed alone.
class dp_rng extends cedar_rng_pkg::cedar_rng;
  function new(longint unsigned seed);
    super.new(seed ^ 64'h9E37_79B9_7F4A_7C15);
    repeat (8) void'(next64());
  endfunction

  // Uniform in 0 .. limit-1 (0 for a limit of 0).
  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return next32() % limit;
  endfunction

  // Uniform in low .. high inclusive.
  function int range(int low, int high);
    return low + int'(below(int'(high - low + 1)));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Uniform in [0, 1).
  function real uniform();
    return real'(next32()) / 4294967296.0;
  endfunction

  // Approximately standard normal: sum of twelve uniforms.
  function real gauss();
    real sum = 0.0;
    repeat (12) sum += uniform();
    return sum - 6.0;
  endfunction
endclass
