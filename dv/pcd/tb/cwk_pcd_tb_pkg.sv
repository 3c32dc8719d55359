// ============================================================================
// cwk_pcd_tb_pkg.sv : precoder testbench types, modes and generators
// ============================================================================

package cwk_pcd_tb_pkg;

  import cwk_pcd_pkg::*;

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
  // Stream beats as the buses carry them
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

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
  } coef_beat_t;

  // Latest acceptance of beats 1 to 3 of a tone after beat 0
  localparam int BEAT_LIMIT_1 = 17;
  localparam int BEAT_LIMIT_2 = 35;
  localparam int BEAT_LIMIT_3 = 52;

  // Full-load pacing of 17.5 cycles a beat
  localparam int PACE_SHORT = 17;
  localparam int PACE_LONG = 18;

  // Targets of the specification
  localparam int LATENCY_LIMIT = 320;
  localparam int SYMBOL_CYCLES = 143_750;
  localparam int LANE_BUSY_LIMIT = 90;
  localparam int REFRESH_SYMBOLS = 4;
  localparam real ACCURACY_DB = 45.0;
  localparam real ACCURACY_PAIRS = 0.95;
  localparam real ACCURACY_EXCESS_DB = 1.0;

  // --------------------------------------------------------------------------
  // Derived sizes of the build, as the specification gives them
  // --------------------------------------------------------------------------
  localparam int WB = FB_WORDS;
  localparam int SB = FB_STRIDE;
  localparam int WP = FF_WORDS;
  localparam int SP = FF_STRIDE;
  localparam int PACKET_BEATS = WB + WP;
  localparam int GROUPS = NUM_BEATS;
  localparam int COMMIT_CYCLES = (WB > WP) ? WB : WP;
  localparam int FILL_CYCLES = MAX_TONES * COMMIT_CYCLES;

  localparam line_set_t ALL_LINES = line_set_t'((32'd1 << NUM_LINES) - 1);

  // --------------------------------------------------------------------------
  // Sideband packing
  // --------------------------------------------------------------------------
  function automatic logic [TUSER_IN_W-1:0] pack_user(
      input int unsigned symbol, input logic sync, input line_set_t line_valid,
      input int unsigned tone, input int unsigned group, input code_beat_t codes);
    tuser_in_t user;
    user.base.symbol     = SYMBOL_W'(symbol);
    user.base.sync       = sync;
    user.base.line_valid = line_valid;
    user.base.tone       = TUSER_TONE_W'(tone);
    user.base.group      = GROUP_W'(group);
    user.codes           = codes;
    return user;
  endfunction

  // --------------------------------------------------------------------------
  // Points and codes
  // --------------------------------------------------------------------------
  typedef enum int {
    DATA_POINTS = 0,
    DATA_RANDOM = 1,
    DATA_FULL   = 2,
    DATA_ZERO   = 3,
    DATA_CODES  = 4
  } data_kind_e;

  typedef enum int {
    CODES_RANDOM = 0,
    CODES_LINEAR = 1,
    CODES_SWEEP  = 2
  } code_kind_e;

  // Odd multiple of 64 inside [-2^bits x 64, 2^bits x 64)
  function automatic logic [15:0] grid_part(ref rng_t state, input int bits);
    int steps;
    int index;
    steps = 1 << bits;
    index = int'(rng_below(state, steps));
    return 16'((2 * index - steps + 1) * 64);
  endfunction

  function automatic logic [31:0] gen_sample(ref rng_t state, input data_kind_e kind,
                                             input int code);
    /*verilator no_inline_task*/
    logic [15:0] re;
    logic [15:0] im;
    case (kind)
      DATA_FULL: begin
        re = (rng_below(state, 2) != 0) ? 16'h7FFF : 16'h8000;
        im = (rng_below(state, 2) != 0) ? 16'h7FFF : 16'h8000;
      end
      DATA_ZERO: begin
        re = '0;
        im = '0;
      end
      DATA_RANDOM: begin
        re = rng_next(state) [15:0];
        im = rng_next(state) [15:0];
      end
      default: begin
        if (code < 2) begin
          re = grid_part(state, 8);
          im = grid_part(state, 8);
        end else begin
          re = grid_part(state, (code + 1) / 2);
          im = grid_part(state, code / 2);
        end
      end
    endcase
    return {im, re};
  endfunction

  function automatic int gen_code(ref rng_t state, input code_kind_e kind, input int line,
                                  input int unsigned tone);
    case (kind)
      CODES_LINEAR: return int'(rng_below(state, 2));
      CODES_SWEEP:  return int'((tone + 5 * line) % 16);
      default:      return rng_range(state, 2, 15);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Framing faults
  // --------------------------------------------------------------------------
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
    FRAME_SYNC_MISMATCH = 9,
    FRAME_RESTART       = 10
  } frame_kind_e;

  localparam int NUM_FRAME_KINDS = 11;

  // Beats of one symbol. A fault acts at error_beat, the beat's position in
  // the well-formed sequence. A restart ends the symbol there with tone 0 of
  // a new index, which the caller sends next.
  function automatic void build_symbol(
      ref rng_t state, input int unsigned symbol, input logic sync, input int unsigned tones,
      input line_set_t valid, input data_kind_e kind, input code_kind_e code_kind,
      input frame_kind_e frame, input int unsigned error_beat, ref in_beat_t beats[$]);
    /*verilator no_inline_task*/
    int unsigned total;
    in_beat_t    beat;
    int unsigned tone;
    int unsigned group;
    int unsigned symbol_field;
    logic        sync_field;
    line_set_t   valid_field;
    code_beat_t  codes;
    int          code;

    beats.delete();
    total        = tones * GROUPS;
    symbol_field = symbol;
    sync_field   = sync;
    valid_field  = valid;

    for (int unsigned n = 0; n < total; n++) begin
      tone  = n / GROUPS;
      group = n % GROUPS;
      if (frame == FRAME_RESTART && n == error_beat) break;
      if (n == error_beat) begin
        case (frame)
          FRAME_MASK_CHANGE:   valid_field = valid_field ^ 16'h0001;
          FRAME_INDEX_CHANGE:  symbol_field = (symbol_field + 1) & 32'hFFFF;
          FRAME_SYNC_MISMATCH: sync_field = !sync_field;
          FRAME_WRONG_TONE:    tone = (tone + 1) % MAX_TONES;
          FRAME_WRONG_GROUP:   group = (group + 1) % 4;
          default:             ;
        endcase
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        code            = gen_code(state, code_kind, int'(4 * group) + k, tone);
        codes[k]        = CODE_W'(code);
        beat.data[32*k+:32] = gen_sample(state, kind, code);
      end
      beat.user = pack_user(symbol_field, sync_field, valid_field, tone, group, codes);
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

  // --------------------------------------------------------------------------
  // Coefficient packets
  // --------------------------------------------------------------------------
  typedef enum int {
    PKT_OK        = 0,
    PKT_SHORT     = 1,
    PKT_NO_LAST   = 2,
    PKT_BAD_TONE  = 3,
    PKT_BAD_ORDER = 4
  } packet_kind_e;

  // Random order of the built lines; positions at or above L hold noise.
  function automatic logic [63:0] gen_order(ref rng_t state);
    logic [MAX_LINES-1:0][LINE_W-1:0] order;
    int                               swap;
    logic [LINE_W-1:0]                held;
    for (int k = 0; k < MAX_LINES; k++) begin
      order[k] = (k < NUM_LINES) ? LINE_W'(k) : LINE_W'(rng_below(state, 16));
    end
    for (int k = NUM_LINES - 1; k > 0; k--) begin
      swap        = int'(rng_below(state, k + 1));
      held        = order[k];
      order[k]    = order[swap];
      order[swap] = held;
    end
    return order;
  endfunction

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

  // One packet. A faulty kind breaks it as named; PKT_NO_LAST leaves the
  // last beat open, so the next packet's beats join the dropped one.
  function automatic void build_packet(ref rng_t state, input int unsigned tone, input int tag,
                                       input int magnitude, input int max_scale,
                                       input packet_kind_e kind, ref coef_beat_t beats[$]);
    /*verilator no_inline_task*/
    header_t    header;
    coef_beat_t beat;
    int         count;

    beats.delete();
    header          = '0;
    header.order    = gen_order(state);
    header.tag      = TAG_W'(tag);
    header.scale_b  = SCALE_W'(rng_range(state, 0, max_scale));
    header.scale_p  = SCALE_W'(rng_range(state, 0, max_scale));
    header.tone     = HDR_TONE_W'(tone);
    header.reserved_hi = rng_next(state);
    if (kind == PKT_BAD_TONE) header.tone = HDR_TONE_W'(MAX_TONES + rng_below(state, 4));
    if (kind == PKT_BAD_ORDER) begin
      int position;
      position = int'(rng_below(state, NUM_LINES));
      header.order[position] = header.order[(position + 1) % NUM_LINES];
    end
    count = PACKET_BEATS;
    if (kind == PKT_SHORT) count = rng_range(state, 1, PACKET_BEATS - 1);
    for (int n = 0; n < count; n++) begin
      beat.data = (n == 0) ? DATA_W'(header) : gen_coef_word(state, magnitude);
      beat.last = n == count - 1 && kind != PKT_NO_LAST;
      beats.push_back(beat);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  function automatic int unsigned fb_address(input int unsigned tone, input int unsigned word);
    return tone * SB + word;
  endfunction

  function automatic int unsigned ff_address(input int unsigned tone, input int unsigned word);
    return tone * SP + word;
  endfunction

endpackage
