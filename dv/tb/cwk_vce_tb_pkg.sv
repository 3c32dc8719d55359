// ============================================================================
// cwk_vce_tb_pkg.sv : testbench types, modes and generator
// ============================================================================

package cwk_vce_tb_pkg;

  import cwk_vce_pkg::*;

  // --------------------------------------------------------------------------
  // Shared modes and generator
  // --------------------------------------------------------------------------
  // Each name is imported by itself, so that the export passes it on to the
  // tests that import this package.
  import cwk_tb_pkg::src_mode_e;
  import cwk_tb_pkg::SRC_BACK_TO_BACK;
  import cwk_tb_pkg::SRC_FULL_LOAD;
  import cwk_tb_pkg::SRC_RANDOM_GAPS;
  import cwk_tb_pkg::SRC_BEAT_LIMITS;
  import cwk_tb_pkg::SRC_FIXED_RATE;
  import cwk_tb_pkg::sink_mode_e;
  import cwk_tb_pkg::SINK_ALWAYS;
  import cwk_tb_pkg::SINK_RANDOM;
  import cwk_tb_pkg::SINK_LONG_STALLS;
  import cwk_tb_pkg::rng_t;
  import cwk_tb_pkg::rng_seed;
  import cwk_tb_pkg::rng_next;
  import cwk_tb_pkg::rng_below;
  import cwk_tb_pkg::rng_range;
  export cwk_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Stream beats as the bus carries them
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  last;
    logic [TUSER_IN_W-1:0] user;
    logic [DATA_W-1:0]     data;
  } in_beat_t;

  typedef struct packed {
    logic                   last;
    logic [TUSER_OUT_W-1:0] user;
    logic [DATA_W-1:0]      data;
  } out_beat_t;

  // Latest acceptance of beats 1 to 3 of a tone after beat 0
  localparam int BEAT_LIMIT_1 = 34;
  localparam int BEAT_LIMIT_2 = 49;
  localparam int BEAT_LIMIT_3 = 64;

  // Full-load pacing of 17.5 cycles a beat
  localparam int PACE_SHORT = 17;
  localparam int PACE_LONG = 18;

  localparam int LATENCY_LIMIT = 96;
  localparam int SYMBOL_CYCLES = 143_750;
  localparam int LANE_BUSY_LIMIT = 90;

  // --------------------------------------------------------------------------
  // Sideband packing
  // --------------------------------------------------------------------------
  function automatic logic [TUSER_IN_W-1:0] pack_user(
      input int unsigned symbol, input logic sync, input line_set_t line_valid,
      input int unsigned tone, input int unsigned group);
    tuser_in_t user;
    user.symbol     = SYMBOL_W'(symbol);
    user.sync       = sync;
    user.line_valid = line_valid;
    user.tone       = TUSER_TONE_W'(tone);
    user.group      = GROUP_W'(group);
    return user;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus kinds
  // --------------------------------------------------------------------------
  typedef enum int {
    DATA_RANDOM = 0,
    DATA_SMALL  = 1,
    DATA_FULL   = 2,
    DATA_ZERO   = 3,
    DATA_PILOT  = 4
  } data_kind_e;

  // Pilot settings after reset
  localparam logic [22:0] PILOT_SEED_RESET = 23'h7F_FFFF;
  localparam int PILOT_SHIFT_RESET = 12;
  localparam int PILOT_NOISE = 64;

  typedef enum int {
    FRAME_OK            = 0,
    FRAME_MISSING_BEAT  = 1,
    FRAME_EXTRA_BEAT    = 2,
    FRAME_EARLY_LAST    = 3,
    FRAME_MISSING_LAST  = 4,
    FRAME_WRONG_TONE    = 5,
    FRAME_WRONG_GROUP   = 6,
    FRAME_MASK_CHANGE   = 7,
    FRAME_INDEX_CHANGE  = 8,
    FRAME_SYNC_MISMATCH = 9
  } frame_kind_e;

  localparam int NUM_FRAME_KINDS = 10;

  typedef enum int {
    TAPS_UNITY  = 0,
    TAPS_TWO    = 1,
    TAPS_RANDOM = 2
  } tap_kind_e;

  localparam int TAP_UNITY_MANT = 4096;
  localparam int TAP_UNITY_EXP = 12;
  localparam int TAP_TWO_EXP = 13;

  // --------------------------------------------------------------------------
  // Generators
  // --------------------------------------------------------------------------
  // The generators take every input as an argument, so one copy of each
  // serves all callers.
  function automatic logic [15:0] gen_sample_part(ref rng_t state, input data_kind_e kind);
    /*verilator no_inline_task*/
    case (kind)
      DATA_SMALL: return 16'(rng_range(state, -4096, 4095));
      DATA_FULL:  return (rng_below(state, 2) != 0) ? 16'h7FFF : 16'h8000;
      DATA_ZERO:  return 16'h0000;
      default:    return rng_next(state) [15:0];
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] gen_beat_data(ref rng_t state, input data_kind_e kind);
    /*verilator no_inline_task*/
    logic [DATA_W-1:0] data;
    for (int k = 0; k < 2 * NUM_LANES; k++) data[16*k+:16] = gen_sample_part(state, kind);
    return data;
  endfunction

  function automatic logic [31:0] gen_tap(ref rng_t state, input tap_kind_e kind);
    tap_t tap;
    case (kind)
      TAPS_TWO: begin
        tap.exponent = TAP_EXP_W'(TAP_TWO_EXP);
        case (rng_below(
            state, 4
        ))
          0: begin
            tap.re = TAP_MANT_W'(TAP_UNITY_MANT);
            tap.im = '0;
          end
          1: begin
            tap.re = TAP_MANT_W'(-TAP_UNITY_MANT);
            tap.im = '0;
          end
          2: begin
            tap.re = '0;
            tap.im = TAP_MANT_W'(TAP_UNITY_MANT);
          end
          default: begin
            tap.re = '0;
            tap.im = TAP_MANT_W'(-TAP_UNITY_MANT);
          end
        endcase
      end
      TAPS_RANDOM: begin
        tap.exponent = TAP_EXP_W'(rng_range(state, 8, 13));
        tap.re       = TAP_MANT_W'(rng_range(state, -8192, 8191));
        tap.im       = TAP_MANT_W'(rng_range(state, -8192, 8191));
      end
      default: begin
        tap.exponent = TAP_EXP_W'(TAP_UNITY_EXP);
        tap.re       = TAP_MANT_W'(TAP_UNITY_MANT);
        tap.im       = '0;
      end
    endcase
    return tap;
  endfunction

  function automatic logic [DATA_W-1:0] gen_tap_word(ref rng_t state, input tap_kind_e kind);
    logic [DATA_W-1:0] word;
    for (int k = 0; k < NUM_LANES; k++) word[32*k+:32] = gen_tap(state, kind);
    return word;
  endfunction

  // Parts in [-magnitude, magnitude-1], zero words for magnitude 0
  function automatic logic [DATA_W-1:0] gen_coef_word(ref rng_t state, input int magnitude);
    /*verilator no_inline_task*/
    logic [DATA_W-1:0] word;
    word = '0;
    if (magnitude == 0) return word;
    for (int k = 0; k < 2 * NUM_LANES; k++) begin
      word[16*k+:16] = 16'(rng_range(state, -magnitude, magnitude - 1));
    end
    return word;
  endfunction

  // Pilots of the four lines of a group with a little noise, so that a sync
  // symbol leaves small and steady errors. signs[0] set makes the real part
  // negative, signs[1] the imaginary part.
  function automatic logic [DATA_W-1:0] gen_pilot_beat(
      ref rng_t state, input int unsigned group, input logic [3:0] walsh_index,
      input logic [1:0] signs, input int unsigned pilot_shift);
    logic [DATA_W-1:0] data;
    int                amplitude;
    int                part;
    logic [       3:0] line;
    amplitude = 1 << pilot_shift;
    for (int k = 0; k < NUM_LANES; k++) begin
      line = 4'(4 * group + k);
      for (int half = 0; half < 2; half++) begin
        part = (signs[half] ^ walsh_negative(line, walsh_index)) ? -amplitude : amplitude;
        part = part + rng_range(state, -PILOT_NOISE, PILOT_NOISE);
        if (part > 32767) part = 32767;
        if (part < -32768) part = -32768;
        data[32*k+16*half+:16] = 16'(part);
      end
    end
    return data;
  endfunction

  function automatic bit symbol_is_sync(input int unsigned symbol, input int unsigned sync_log2);
    /*verilator no_inline_task*/
    return (symbol & ((32'd1 << sync_log2) - 1)) == 0;
  endfunction

  // Beats of one symbol. A frame error acts at error_beat, the beat's
  // position in the well-formed sequence.
  function automatic void build_symbol(
      ref rng_t state, input int unsigned symbol, input int unsigned tones, input line_set_t valid,
      input data_kind_e kind, input frame_kind_e frame, input int unsigned error_beat,
      input int unsigned sync_log2, input logic [22:0] pilot_seed, input int unsigned pilot_shift,
      ref in_beat_t beats[$]);
    /*verilator no_inline_task*/
    int unsigned        total;
    in_beat_t           beat;
    int unsigned        tone;
    int unsigned        group;
    int unsigned        symbol_field;
    bit                 sync_field;
    line_set_t          valid_field;
    line_set_t          valid_flip;
    logic        [22:0] prbs;
    logic        [ 1:0] signs;
    logic        [ 3:0] walsh_index;

    beats.delete();
    prbs         = pilot_seed;
    signs        = '0;
    walsh_index  = 4'(symbol >> sync_log2);
    total        = tones * NUM_BEATS;
    symbol_field = symbol;
    sync_field   = symbol_is_sync(symbol, sync_log2);
    valid_field  = valid;
    valid_flip   = line_set_t'(32'd1 << rng_below(state, NUM_LINES));

    for (int unsigned n = 0; n < total; n++) begin
      tone  = n / NUM_BEATS;
      group = n % NUM_BEATS;
      if (n == error_beat) begin
        case (frame)
          FRAME_MASK_CHANGE:   valid_field = valid_field ^ valid_flip;
          FRAME_INDEX_CHANGE:  symbol_field = (symbol_field + 1) & 32'hFFFF;
          FRAME_SYNC_MISMATCH: sync_field = !sync_field;
          FRAME_WRONG_TONE:    tone = (tone + 1) % MAX_TONES;
          FRAME_WRONG_GROUP:   group = (group + 1) % 4;
          default:             ;
        endcase
      end
      if (kind == DATA_PILOT) begin
        if (group == 0) begin
          for (int step = 0; step < 2; step++) begin
            signs[step] = prbs[22] ^ prbs[17];
            prbs        = {prbs[21:0], signs[step]};
          end
        end
        beat.data = gen_pilot_beat(state, group, walsh_index, signs, pilot_shift);
      end else begin
        beat.data = gen_beat_data(state, kind);
      end
      beat.user = pack_user(symbol_field, sync_field, valid_field, tone, group);
      beat.last = n == total - 1;
      if (frame == FRAME_MISSING_LAST && beat.last) beat.last = 1'b0;
      if (n == error_beat && frame == FRAME_MISSING_BEAT) continue;
      if (n == error_beat && frame == FRAME_EXTRA_BEAT) beats.push_back(beat);
      if (n == error_beat && frame == FRAME_EARLY_LAST) begin
        beat.last = 1'b1;
        beats.push_back(beat);
        break;
      end
      beats.push_back(beat);
    end
  endfunction

endpackage
