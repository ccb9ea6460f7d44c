// ============================================================================
// pcpm_rng.svh : seeded xorshift generator and Gaussian noise
// ============================================================================

class pcpm_rng;

  protected longint unsigned state;
  protected bit              have_spare;
  protected real             spare;

  function new(longint unsigned seed = 1);
    set_seed(seed);
  endfunction

  function void set_seed(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
    have_spare = 0;
    repeat (4) void'(next());
  endfunction

  // xorshift64*
  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value = next();
    return value[63:32];
  endfunction

  // Uniform on (0, 1]
  function real uniform();
    longint unsigned value = next() >> 11;
    return (real'(value) + 1.0) / 9007199254740992.0;
  endfunction

  function bit chance(real probability);
    return uniform() <= probability;
  endfunction

  // Box-Muller, unit variance
  function real gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    radius     = $sqrt(-2.0 * $ln(uniform()));
    angle      = 2.0 * pcpm_pi * uniform();
    spare      = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction

endclass
