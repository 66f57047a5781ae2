// Private splitmix64 stream, so that each model draws from its own seed and a
// change in one model's knobs leaves the others' streams alone.
class zam_tb_rng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h2545F4914F6CDD1D + 64'h1234_5678_9ABC_DEF1;
    void'(next());
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state = state + 64'h9E3779B97F4A7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next() % longint'(n));
  endfunction

  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit chance(int percent);
    if (percent >= 100) return 1'b1;
    if (percent <= 0) return 1'b0;
    return below(100) < percent;
  endfunction

  function bit [255:0] bits256();
    bit [255:0] v;
    for (int i = 0; i < 4; i++) v[64*i+:64] = next();
    return v;
  endfunction

  function bit [511:0] bits512();
    bit [511:0] v;
    for (int i = 0; i < 8; i++) v[64*i+:64] = next();
    return v;
  endfunction

  // Stateless hash, so a line's initial content does not depend on the order
  // in which lines are first touched.
  static function longint unsigned mix(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction
endclass
