// cedar_rng_pkg: the benches' seeded xorshift64* generator. Each bench component owns one, so
// its stream depends only on its seed, never on the simulator's thread scheduling.
package cedar_rng_pkg;

  class cedar_rng;
    local longint unsigned state;

    // The caller derives the initial state from its seed; a zero state would stay zero.
    function new(longint unsigned initial_state);
      state = (initial_state == 0) ? 64'd1 : initial_state;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next32();
      return 32'(next64() >> 32);
    endfunction
  endclass

endpackage
