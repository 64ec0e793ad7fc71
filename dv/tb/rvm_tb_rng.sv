class rvm_tb_rng;
  logic [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E3779B97F4A7C15;
    if (state == 0) state = 1;
    repeat (4) void'(next());
  endfunction

  function logic [63:0] next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  function int unsigned below(int unsigned n);
    logic [63:0] r;
    if (n == 0) return 0;
    r = next();
    return int'(r[63:32] % n);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit percent(int unsigned pct);
    return below(100) < pct;
  endfunction

  function bit ppm(int unsigned rate);
    return below(1000000) < rate;
  endfunction
endclass
