// Random source and failure report shared by the egress testbenches.
package amp_egress_tb_pkg;

  // A private xorshift generator gives the same stimulus in every simulator.
  logic [63:0] prng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void seed_random(int unsigned seed);
    prng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rand32());
  endfunction

  function automatic logic [31:0] rand32();
    prng_state = prng_state ^ (prng_state << 13);
    prng_state = prng_state ^ (prng_state >> 7);
    prng_state = prng_state ^ (prng_state << 17);
    return prng_state[31:0] ^ prng_state[63:32];
  endfunction

  function automatic logic [63:0] rand64();
    return {rand32(), rand32()};
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

endpackage
