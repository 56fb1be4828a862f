class gw_tb_rng;
  local bit [63:0] state;

  function new(longint unsigned seed = 1);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
    void'(next());
    void'(next());
  endfunction

  // xorshift64* so that runs repeat on every simulator and seed
  function bit [31:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next() % (32'(high - low + 1)));
  endfunction

  function bit percent(int chance);
    if (chance <= 0) return 0;
    return (next() % 100) < chance;
  endfunction

  function bit coin();
    return next() >> 31;
  endfunction
endclass
