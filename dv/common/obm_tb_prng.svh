// Seeded xorshift generator

class obm_tb_prng;
  int unsigned state;

  // Avoid the all-zero state, where xorshift stays stuck at zero
  function new(int unsigned seed);
    state = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    return next() % limit;
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Fill from bit 0 up, one draw per started 32 bits
  function word_t word(int unsigned width);
    word_t value = '0;
    for (int unsigned k = 0; k < width; k += 32) value |= word_t'(next()) << k;
    return value & ((word_t'(1) << width) - 1);
  endfunction
endclass
