// ============================================================================
// cwk_tb_pkg.sv : shared testbench modes and seeded generator
// ============================================================================

package cwk_tb_pkg;

  // --------------------------------------------------------------------------
  // Source and sink modes
  // --------------------------------------------------------------------------
  typedef enum int {
    SRC_BACK_TO_BACK = 0,
    SRC_FULL_LOAD    = 1,
    SRC_RANDOM_GAPS  = 2,
    SRC_BEAT_LIMITS  = 3,
    SRC_FIXED_RATE   = 4
  } src_mode_e;

  typedef enum int {
    SINK_ALWAYS      = 0,
    SINK_RANDOM      = 1,
    SINK_LONG_STALLS = 2
  } sink_mode_e;

  // --------------------------------------------------------------------------
  // Seeded generator
  // --------------------------------------------------------------------------
  // Every module keeps its own state, so stimulus does not depend on the
  // order in which a simulator runs processes.
  typedef logic [63:0] rng_t;

  function automatic rng_t rng_seed(input int unsigned seed, input int unsigned stream);
    return {seed, stream ^ 32'h9E37_79B9} ^ 64'hD1B5_4A32_D192_ED03;
  endfunction

  function automatic logic [31:0] rng_next(ref rng_t state);
    logic [63:0] z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z     = state;
    z     = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z     = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z     = z ^ (z >> 31);
    return z[63:32];
  endfunction

  function automatic int unsigned rng_below(ref rng_t state, input int unsigned bound);
    if (bound == 0) return 0;
    return rng_next(state) % bound;
  endfunction

  function automatic int rng_range(ref rng_t state, input int low, input int high);
    int unsigned span;
    span = high - low + 1;
    return low + int'(rng_below(state, span));
  endfunction

endpackage
