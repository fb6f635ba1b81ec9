// Seeded random numbers for the physical models, the same in every simulator
class kt_rng;

  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  static function longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // 53 random bits scaled to [0, 1)
  static function real to_unit(longint unsigned value);
    return real'(value >> 11) / 9007199254740992.0;
  endfunction

  // Box-Muller on two hashed words, so a key always gives the same draw
  static function real gauss_of(longint unsigned key);
    real u1;
    real u2;
    u1 = to_unit(mix(key));
    u2 = to_unit(mix(key ^ 64'h5851_F42D_4C95_7F2D));
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function longint unsigned next();
    state += 64'h9E37_79B9_7F4A_7C15;
    return mix(state);
  endfunction

  function real uniform();
    return to_unit(next());
  endfunction

  function real range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return uint32_t'(next() % longint'(limit));
  endfunction

  function bit chance(real probability);
    return uniform() < probability;
  endfunction

endclass
