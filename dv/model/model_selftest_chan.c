/* ============================================================================
 * model_selftest_chan.c : channel generator and double-precision run checks
 * ============================================================================ */

#include "model_selftest.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define RUN_LINES    16
#define RUN_TONES    64
#define RUN_SEEDING  3
#define RUN_UPDATES  64
#define RUN_JOIN     16
#define RUN_AMPLITUDE 4096.0

/* ============================================================================
 * Helpers
 * ============================================================================ */

/* Model of RUN_LINES lines with the channel's taps and group scales; the
   lines of rejoin are ACTIVE from the first boundary */
static void model_setup_lines(int seed, int start_ideal, int scales,
                              int rejoin) {
  int tone;
  int line;
  int group;

  cwk_model_init(RUN_LINES, RUN_TONES, 1, 1, seed);
  cwk_model_set_join_built(1);
  CHECK_EQ("run period", cwk_model_apb_write(0x01C, 4, 0xF), 0);
  CHECK_EQ("run tones", cwk_model_apb_write(0x010, RUN_TONES, 0xF), 0);
  CHECK_EQ("run feq", cwk_model_apb_write(0x008, 1, 0xF), 0);
  CHECK_EQ("run scales", cwk_model_apb_write(0x100, scales, 0xF), 0);
  for (group = 0; group < 4; group++) {
    CHECK_EQ("run step", cwk_model_apb_write(0x0C0 + 4 * group, 0x07070707, 0xF),
             0);
  }

  for (tone = 0; tone < RUN_TONES; tone++) {
    for (group = 0; group < 4; group++) {
      svBitVecVal word[4];
      int lane;

      for (lane = 0; lane < 4; lane++) {
        word[lane] = (svBitVecVal)cwk_chan_tap(4 * group + lane, tone);
      }
      cwk_model_ram_write(1, tone * 4 + group, word);
    }
    for (line = 0; line < cwk_m.coef_words; line++) {
      svBitVecVal word[4] = {0, 0, 0, 0};
      cwk_model_ram_write(0, tone * cwk_m.coef_stride + line, word);
    }
    if (!start_ideal) {
      continue;
    }
    for (line = 0; line < RUN_LINES; line++) {
      int other;

      for (other = 0; other < RUN_LINES; other++) {
        svBitVecVal word[4];
        int address;

        if (other == line) {
          continue;
        }
        address = tone * cwk_m.coef_stride + cwk_m.pair_word[line][other];
        cwk_model_ram_read(0, address, word);
        word[line % 4] = (svBitVecVal)cwk_chan_ideal_coef(
            line, other, tone, (int)cwk_tone_scale(tone));
        cwk_model_ram_write(0, address, word);
      }
    }
  }
  if (rejoin != 0) {
    CHECK_EQ("run rejoin", cwk_model_apb_write(0x028, 0x10000 | rejoin, 0xF), 0);
  }
  cwk_chan_dbl_config_from_model();
}

static void model_setup(int seed, int start_ideal) {
  model_setup_lines(seed, start_ideal, 0, 0xFFFF);
}

/* Fold passes the model started, each also applied to the double run */
static int folds_seen;
static int fold_line_seen;
static int fold_active_seen;

/* One symbol of channel beats into the model, drained; returns the largest
   distance of an output part from the pilot on a sync symbol */
static int model_symbol(int symbol) {
  int sync = (symbol & 15) == 0;
  int walsh = (symbol >> 4) & 0xF;
  int worst = 0;
  int tone;
  int group;
  uint32_t state = cwk_m.pilot_seed;
  int amplitude = 1 << cwk_m.pilot_shift;

  for (tone = 0; tone < RUN_TONES; tone++) {
    for (group = 0; group < 4; group++) {
      svBitVecVal data[4];

      cwk_chan_beat(symbol, tone, group, sync, walsh, data);
      push(symbol, sync, 0xFFFF, tone, group,
           tone == RUN_TONES - 1 && group == 3, data);
    }
  }
  for (tone = 0; tone < RUN_TONES; tone++) {
    int q_re;
    int q_im;

    cwk_lfsr_pilot(&state, &q_re, &q_im);
    for (group = 0; group < 4; group++) {
      beat_t beat;
      int lane;

      CHECK_EQ("run pop", pop(cwk_model_epoch(), &beat), 1);
      for (lane = 0; lane < 4; lane++) {
        int sign = cwk_walsh(4 * group + lane, walsh);
        int distance_re = abs(sample_re(beat.data, lane) - sign * amplitude * q_re);
        int distance_im = abs(sample_im(beat.data, lane) - sign * amplitude * q_im);

        worst = distance_re > worst ? distance_re : worst;
        worst = distance_im > worst ? distance_im : worst;
      }
    }
  }
  if (cwk_model_pass_pending() && cwk_model_fold_line() >= 0) {
    folds_seen++;
    fold_line_seen = cwk_model_fold_line();
    fold_active_seen = cwk_model_fold_active();
    cwk_chan_dbl_fold(fold_line_seen, fold_active_seen);
  }
  if (cwk_model_pass_pending()) {
    cwk_model_pass_done();
  }
  return worst;
}

/* ============================================================================
 * Channel
 * ============================================================================ */

/* With two lines the zero-coefficient residual is the one coupling */
static void test_chan_levels(void) {
  double low = 0.0;
  double high = -100.0;
  double worst_step = 0.0;
  double previous = 0.0;
  int in_range = 0;
  int tone;
  int line;

  cwk_chan_init(3, 2, 256, -25.0, -45.0, -200.0, RUN_AMPLITUDE);
  for (line = 0; line < 2; line++) {
    for (tone = 0; tone < 256; tone++) {
      double level = cwk_chan_residual_db(CWK_CHAN_DESIGN, line, tone);

      in_range += level >= -45.01 && level <= -24.99;
      if (line == 0) {
        low = level < low ? level : low;
        high = level > high ? level : high;
        if (tone > 0 && fabs(level - previous) > worst_step) {
          worst_step = fabs(level - previous);
        }
        previous = level;
      }
    }
  }
  CHECK_EQ("coupling within -45 to -25 dB", in_range, 512);
  CHECK_RANGE("coupling varies over tones", high - low, 0.2, 20.0);
  CHECK_RANGE("coupling smooth", worst_step, 0.0, 0.5);

  /* sixteen lines: fifteen couplings add up */
  cwk_chan_init(4, 16, 64, -45.0, -25.0, -200.0, RUN_AMPLITUDE);
  in_range = 0;
  for (line = 0; line < 16; line++) {
    for (tone = 0; tone < 64; tone++) {
      double level = cwk_chan_residual_db(CWK_CHAN_DESIGN, line, tone);
      in_range += level >= -33.3 && level <= -13.2;
    }
  }
  CHECK_EQ("sixteen lines in range", in_range, 16 * 64);
  CHECK_RANGE("uncancelled below target", cwk_chan_fraction_below(CWK_CHAN_DESIGN, 45.0),
              0.0, 0.0);
  CHECK_RANGE("ideal meets target", cwk_chan_fraction_below(CWK_CHAN_IDEAL, 45.0),
              1.0, 1.0);
  CHECK_RANGE("ideal deep", cwk_chan_mean_residual_db(CWK_CHAN_IDEAL), -200.0,
              -60.0);
  cwk_chan_dbl_reset(CWK_CHAN_IDEAL);
  CHECK_RANGE("exact ideal deeper", cwk_chan_mean_residual_db(CWK_CHAN_DOUBLE),
              -400.0, -200.0);
}

/* Taps keep the most mantissa bits, and their inverse of the direct gain
   with the ideal coefficients returns the pilots bit for bit but rounding */
static void test_chan_taps(void) {
  int normalized = 0;
  int tone;
  int line;
  int worst;

  cwk_chan_init(5, RUN_LINES, RUN_TONES, -45.0, -25.0, -200.0, RUN_AMPLITUDE);
  for (tone = 0; tone < RUN_TONES; tone++) {
    for (line = 0; line < RUN_LINES; line++) {
      uint32_t tap = (uint32_t)cwk_chan_tap(line, tone);
      long mant_re = labs((long)cwk_sext(tap, 14));
      long mant_im = labs((long)cwk_sext(tap >> 14, 14));
      long peak = mant_re > mant_im ? mant_re : mant_im;

      normalized += peak >= 4096 && peak <= 8192;
    }
  }
  CHECK_EQ("taps normalized", normalized, RUN_TONES * RUN_LINES);

  model_setup(41, 1);
  worst = model_symbol(0);
  CHECK_RANGE("ideal output at the pilot", worst, 0, 3);
  CHECK_EQ("ideal run errors", cwk_model_error_count(), 0);

  model_setup(41, 0);
  worst = model_symbol(0);
  CHECK_RANGE("uncancelled output off the pilot", worst, 100, 40000);
}

/* ============================================================================
 * Impulses
 * ============================================================================ */

static void test_chan_impulse_hits(void) {
  int hits_on = 0;
  int hits_off = 0;
  int symbol;

  cwk_chan_init(6, 4, 16, -45.0, -25.0, -60.0, RUN_AMPLITUDE);
  cwk_chan_set_impulse(0x5, 0.1, -40.0);
  for (symbol = 0; symbol < 65536; symbol += 16) {
    hits_on += cwk_chan_impulse_hit(symbol, 2);
    hits_off += cwk_chan_impulse_hit(symbol, 1);
  }
  CHECK_RANGE("impulse fraction", hits_on, 4096 * 0.1 - 60, 4096 * 0.1 + 60);
  CHECK_EQ("impulse lines", hits_off, 0);
}

/* Two lines with taps from the direct paths: the first-order start is exact
   but for the taps' rounding, so a start 2 % short leaves 2 % of each
   coupling, 33.98 dB under it. A large amplitude keeps the rounding noise of
   the samples out of the figures. */
static void test_chan_first_order(void) {
  double worst_short = 0.0;
  double worst_whole = -400.0;
  int diagonal = 0;
  int tone;
  int line;

  cwk_chan_init(8, 2, 32, -35.0, -25.0, -200.0, 65536.0);
  cwk_chan_set_direct_taps(1);
  cwk_chan_set_scale(0, 4);
  cwk_chan_set_scale(1, 4);
  for (tone = 0; tone < 32; tone++) {
    svBitVecVal zero[CWK_WORD_U32] = {0, 0, 0, 0};
    svBitVecVal word[CWK_WORD_U32] = {0, 0, 0, 0};
    double coupling[2];

    for (line = 0; line < 2; line++) {
      coupling[line] = cwk_chan_residual_db(CWK_CHAN_DESIGN, line, tone);
      diagonal += cwk_chan_first_order_coef(line, line, tone, 4, 0.98) != 0;
    }

    word[0] = (svBitVecVal)cwk_chan_first_order_coef(0, 1, tone, 4, 0.98);
    word[1] = (svBitVecVal)cwk_chan_first_order_coef(1, 0, tone, 4, 0.98);
    cwk_chan_load_coef_word(tone, 0, word);
    for (line = 0; line < 2; line++) {
      double change = cwk_chan_residual_db(CWK_CHAN_DESIGN, line, tone) -
                      coupling[line] - 20.0 * log10(0.02);

      worst_short = fabs(change) > fabs(worst_short) ? change : worst_short;
    }

    word[0] = (svBitVecVal)cwk_chan_first_order_coef(0, 1, tone, 4, 1.0);
    word[1] = (svBitVecVal)cwk_chan_first_order_coef(1, 0, tone, 4, 1.0);
    cwk_chan_load_coef_word(tone, 0, word);
    for (line = 0; line < 2; line++) {
      double change =
          cwk_chan_residual_db(CWK_CHAN_DESIGN, line, tone) - coupling[line];

      worst_whole = change > worst_whole ? change : worst_whole;
    }
    cwk_chan_load_coef_word(tone, 0, zero);
  }
  CHECK_EQ("first-order diagonal", diagonal, 0);
  CHECK_RANGE("first-order start 2 % short, dB from 2 % of the coupling",
              worst_short, -0.1, 0.1);
  CHECK_RANGE("first-order start whole, dB under the coupling", worst_whole,
              -400.0, -55.0);
}

/* ============================================================================
 * Tracking, fixed point against double precision
 * ============================================================================ */

typedef struct {
  double fraction_model;
  double fraction_double;
  double mean_model;
  double mean_double;
  int    late_hits;
  int    late_hits_accepted;
  int    accepted_mismatch;
  double join_double;
  double error_floor_db;
  uint32_t gated;
} run_result_t;

/* Coefficients of the double run, quantized, into the model's RAM */
static void model_load_double(void) {
  int tone;
  int line;
  int other;

  for (tone = 0; tone < RUN_TONES; tone++) {
    for (line = 0; line < RUN_LINES; line++) {
      for (other = 0; other < RUN_LINES; other++) {
        svBitVecVal word[4];
        int address;

        if (other == line) {
          continue;
        }
        address = tone * cwk_m.coef_stride + cwk_m.pair_word[line][other];
        cwk_model_ram_read(0, address, word);
        word[line % 4] = (svBitVecVal)cwk_chan_dbl_coef(
            line, other, tone, (int)cwk_tone_scale(tone));
        cwk_model_ram_write(0, address, word);
      }
    }
  }
}

/* A join of every line in double precision, then the same tracking updates
   in the model and in double precision */
enum { IMPULSES_NONE, IMPULSES_LATE, IMPULSES_ALWAYS };

static double impulse_level_db;

static run_result_t tracking_run(int impulses) {
  run_result_t result;
  int first = RUN_SEEDING + RUN_JOIN + 1;
  int round;
  int line;

  memset(&result, 0, sizeof result);
  cwk_chan_init(7, RUN_LINES, RUN_TONES, -45.0, -25.0, -60.0, RUN_AMPLITUDE);
  if (impulses == IMPULSES_ALWAYS) {
    cwk_chan_set_impulse(0xFFFF, 0.1, impulse_level_db);
  }
  model_setup(43, 0);
  cwk_chan_dbl_reset(0);
  for (round = 1; round < first; round++) {
    cwk_chan_dbl_sync(16 * round, 0, 0xFFFF, 0);
  }
  result.join_double = cwk_chan_mean_residual_db(CWK_CHAN_DOUBLE);
  model_load_double();

  for (round = first; round < first + RUN_SEEDING + RUN_UPDATES; round++) {
    int symbol = 16 * round;
    int accepted;
    uint32_t before = cwk_m.accepted_count[0];

    if (impulses == IMPULSES_LATE &&
        round == first + RUN_SEEDING + RUN_UPDATES / 2) {
      cwk_chan_set_impulse(0xFFFF, 0.1, impulse_level_db);
    }
    accepted = cwk_chan_dbl_sync(symbol, 0xFFFF, 0, 0);

    model_symbol(symbol);
    if (round < first + RUN_SEEDING) {
      result.accepted_mismatch += accepted != 0;
      continue;
    }
    result.accepted_mismatch +=
        ((accepted & 1) != 0) != (cwk_m.accepted_count[0] != before);
    if (round >= first + RUN_SEEDING + RUN_UPDATES / 2) {
      for (line = 0; line < RUN_LINES; line++) {
        int hit = cwk_chan_impulse_hit(symbol, line);
        result.late_hits += hit;
        result.late_hits_accepted += hit && (accepted & (1 << line));
      }
    }
  }
  for (line = 0; line < RUN_LINES; line++) {
    result.gated += cwk_m.gated_count[line];
    result.error_floor_db += cwk_chan_dbl_energy_db(line) / RUN_LINES;
  }
  CHECK_EQ("image loads", cwk_chan_load_model_image(), 1);
  result.fraction_model = cwk_chan_fraction_below(CWK_CHAN_DESIGN, 45.0);
  result.fraction_double = cwk_chan_fraction_below(CWK_CHAN_DOUBLE, 45.0);
  result.mean_model = cwk_chan_mean_residual_db(CWK_CHAN_DESIGN);
  result.mean_double = cwk_chan_mean_residual_db(CWK_CHAN_DOUBLE);
  printf("tracking%s: error floor %.2f dB; join %.2f dB; model %.1f %% at -45 dB, mean %.2f dB; "
         "double %.1f %%, mean %.2f dB; gated rows %u\n",
         impulses == IMPULSES_NONE   ? ""
         : impulses == IMPULSES_LATE ? " with late impulses"
                                     : " with impulses throughout",
         result.error_floor_db, result.join_double,
         100.0 * result.fraction_model, result.mean_model,
         100.0 * result.fraction_double, result.mean_double,
         (unsigned)result.gated);
  return result;
}

static void test_chan_tracking(void) {
  double before_leave[RUN_LINES];
  double before_double[RUN_LINES];
  double worst_change = -100.0;
  double worst_double = -100.0;
  int leave_symbol = 16 * (2 * RUN_SEEDING + RUN_JOIN + RUN_UPDATES);
  int symbol;
  int round;
  int line;
  run_result_t clean = tracking_run(IMPULSES_NONE);
  run_result_t late;
  run_result_t always;

  CHECK_RANGE("join estimate short of -45 dB", clean.join_double, -45.0, -30.0);
  CHECK_RANGE("double meets -45 dB", clean.fraction_double, 0.95, 1.0);
  CHECK_RANGE("model meets -45 dB", clean.fraction_model, 0.95, 1.0);
  CHECK_RANGE("model within 1 dB of double", clean.mean_model - clean.mean_double,
              -1.0, 1.0);
  CHECK_EQ("verdicts agree", clean.accepted_mismatch, 0);
  CHECK_EQ("clean run gates nothing", clean.gated, 0);
  CHECK_EQ("clean run model errors", cwk_model_error_count(), 0);
  CHECK_RANGE("error floor near the noise", clean.error_floor_db, -62.0, -50.0);
  impulse_level_db = clean.error_floor_db + 20.0;

  /* Impulses 20 dB above the settled floor, from half-way through the
     tracking or from its start. An impulse accepted while the floor is still
     falling lifts the linear average by about 11 dB, after which the later
     ones sit inside the 12 dB margin. The model must agree with the double
     run; the robustness target itself is a shortfall of the gate rules. */
  late = tracking_run(IMPULSES_LATE);
  CHECK_RANGE("late impulses seen", late.late_hits, 1, 100000);
  CHECK_RANGE("late impulses gated in model", late.gated, 1, 100000);
  CHECK_RANGE("late impulse model within 1 dB of double",
              late.mean_model - late.mean_double, -1.0, 1.0);
  CHECK_EQ("late impulse run model errors", cwk_model_error_count(), 0);
  CHECK_SHORTFALL("late impulses accepted in double", late.late_hits_accepted,
                  0, 0);
  CHECK_SHORTFALL("late impulse run against clean, dB",
                  late.mean_model - clean.mean_model, -1.0, 1.0);

  always = tracking_run(IMPULSES_ALWAYS);
  CHECK_RANGE("impulse model within 1 dB of double",
              always.mean_model - always.mean_double, -1.0, 1.0);
  CHECK_EQ("impulse run model errors", cwk_model_error_count(), 0);
  CHECK_SHORTFALL("impulse run against clean, dB",
                  always.mean_model - clean.mean_model, -1.0, 1.0);

  /* a line that stops sending leaves in disorder on the next symbol, with
     the impulses of the last run stopped */
  cwk_chan_set_impulse(0, 0.0, 0.0);
  CHECK_EQ("before leave image", cwk_chan_load_model_image(), 1);
  for (line = 0; line < RUN_LINES; line++) {
    before_leave[line] = cwk_chan_line_residual_db(CWK_CHAN_DESIGN, line);
    before_double[line] = cwk_chan_line_residual_db(CWK_CHAN_DOUBLE, line);
  }
  folds_seen = 0;
  cwk_chan_set_silent(1 << 3);
  model_symbol(leave_symbol + 17);
  CHECK_EQ("silent line frozen", cwk_model_line_state(3), 3);
  CHECK_EQ("silent line event", reg_read(0x040) & 0x10, 0x10);
  CHECK_EQ("other lines stay", reg_read(0x02C), (int)(0xAAAAAAAAu ^ (1u << 6)));
  CHECK_EQ("silent line in the fold set", reg_read(0x03C), 0x8);
  CHECK_EQ("no fold before the boundary", folds_seen, 0);
  model_symbol(leave_symbol + 18);
  CHECK_EQ("silent line masked next", cwk_model_effective(), 0xFFF7);

  /* data symbols up to the fold boundary at offset 8 */
  for (symbol = leave_symbol + 19; symbol < leave_symbol + 24; symbol++) {
    model_symbol(symbol);
  }
  CHECK_EQ("no fold before the fold boundary", folds_seen, 0);
  model_symbol(leave_symbol + 24);
  CHECK_EQ("fold at the fold boundary", folds_seen, 1);
  CHECK_EQ("fold of the silent line", fold_line_seen, 3);
  CHECK_EQ("fold over the other lines", fold_active_seen, 0xFFF7);
  CHECK_EQ("fold set empty", reg_read(0x03C), 0);

  /* no other line degrades over the next 16 sync symbols */
  for (round = 1; round <= 16; round++) {
    symbol = leave_symbol + 16 * (1 + round);
    cwk_chan_dbl_sync(symbol, 0xFFF7, 0, 0);
    model_symbol(symbol);
  }
  CHECK_EQ("one fold only", folds_seen, 1);
  CHECK_EQ("leave model errors", cwk_model_error_count(), 0);
  CHECK_EQ("after leave image", cwk_chan_load_model_image(), 1);
  cwk_chan_set_effective(0xFFF7);
  for (line = 0; line < RUN_LINES; line++) {
    double change = cwk_chan_line_residual_db(CWK_CHAN_DESIGN, line) -
                    before_leave[line];
    double change_double = cwk_chan_line_residual_db(CWK_CHAN_DOUBLE, line) -
                           before_double[line];

    if (line != 3 && change > worst_change) {
      worst_change = change;
    }
    if (line != 3 && change_double > worst_double) {
      worst_double = change_double;
    }
  }
  cwk_chan_set_effective(0xFFFF);
  cwk_chan_set_silent(0);
  printf("disorderly leave with the fold: largest change of another line "
         "%.2f dB, double %.2f dB\n",
         worst_change, worst_double);
  CHECK_RANGE("other lines after a disorderly leave, dB", worst_change,
              -100.0, 3.0);
  CHECK_RANGE("other lines after a disorderly leave in double, dB",
              worst_double, -100.0, 3.0);
}

/* ============================================================================
 * Join in double precision
 * ============================================================================ */

static void test_chan_join(void) {
  int round;
  int finished;

  cwk_chan_init(9, RUN_LINES, RUN_TONES, -45.0, -25.0, -60.0, RUN_AMPLITUDE);
  model_setup(45, 0);
  cwk_chan_dbl_reset(CWK_CHAN_IDEAL);
  CHECK_RANGE("exact start meets target",
              cwk_chan_fraction_below(CWK_CHAN_DOUBLE, 45.0), 1.0, 1.0);

  /* lines 14 and 15 join beside 14 lines in service, from zero */
  for (round = 1; round <= RUN_SEEDING + RUN_JOIN; round++) {
    cwk_chan_dbl_sync(16 * round, 0x3FFF, 0xC000, 0);
  }
  finished = cwk_chan_dbl_coef(14, 0, 0, 0) != 0 && cwk_chan_dbl_coef(0, 15, 0, 0) != 0;
  CHECK_EQ("join entries written", finished, 1);
  CHECK_RANGE("joined line 14", cwk_chan_line_residual_db(CWK_CHAN_DOUBLE, 14),
              -45.0, -30.0);
  CHECK_RANGE("in-service line 0 beside the joiners",
              cwk_chan_line_residual_db(CWK_CHAN_DOUBLE, 0), -400.0, -45.0);

  /* the join estimate plus tracking of every line */
  for (round = RUN_SEEDING + RUN_JOIN + 1;
       round <= 2 * RUN_SEEDING + RUN_JOIN + RUN_UPDATES; round++) {
    cwk_chan_dbl_sync(16 * round, 0xFFFF, 0, 0);
  }
  CHECK_RANGE("joined and tracked", cwk_chan_fraction_below(CWK_CHAN_DOUBLE, 45.0),
              0.95, 1.0);
}

/* ============================================================================
 * Join acceptance: estimate plus tracking, bit-accurate against double
 * ============================================================================ */

typedef struct {
  double fraction_model;
  double fraction_double;
  double mean_model;
  double mean_double;
  double estimate_model;
  double estimate_double;
  double service_before;
  double service_during;
  int    join_rounds;
  int    accepted_mismatch;
} join_result_t;

static uint16_t model_joining(void) {
  uint16_t joining = 0;
  int line;

  for (line = 0; line < RUN_LINES; line++) {
    if (cwk_model_line_state(line) == 1) {
      joining |= (uint16_t)(1u << line);
    }
  }
  return joining;
}

/* One sync symbol into the model and into the double run, with the sets of
   the model's boundary */
static void join_round(int round, join_result_t *result) {
  uint32_t before = cwk_m.accepted_count[0];
  int accepted;

  model_symbol(16 * round);
  accepted = cwk_chan_dbl_sync(16 * round, cwk_model_effective(),
                               model_joining(), 0);
  result->accepted_mismatch +=
      ((accepted & 1) != 0) != (cwk_m.accepted_count[0] != before);
}

/* Residual of the in-service lines from the in-service lines only */
static double service_residual(uint16_t service) {
  double level;

  CHECK_EQ("service image", cwk_chan_load_model_image(), 1);
  cwk_chan_set_effective(service);
  cwk_chan_set_sources(service);
  level = cwk_chan_mean_residual_db(CWK_CHAN_DESIGN);
  cwk_chan_set_sources(0xFFFF);
  cwk_chan_set_effective(0xFFFF);
  return level;
}

/* The lines of joiners join beside the others, which start from the ideal
   coefficients and track first while the joiners are silent */
static join_result_t join_run(const char *name, int seed, double fext_min,
                              double fext_max, int scales, uint16_t joiners) {
  uint16_t service = (uint16_t)(0xFFFFu & ~joiners);
  join_result_t result;
  int round = 1;
  int limit;

  memset(&result, 0, sizeof result);
  cwk_chan_init(seed, RUN_LINES, RUN_TONES, fext_min, fext_max, -60.0,
                RUN_AMPLITUDE);
  if (scales == 0x7744) {
    cwk_chan_set_band_fext(32, 32, -50.0, -45.0);
  }
  model_setup_lines(seed + 100, service != 0, scales, service);
  cwk_chan_dbl_reset(service != 0 ? CWK_CHAN_IDEAL : 0);

  /* in-service lines settle while the joiners are silent */
  if (service != 0) {
    cwk_chan_set_silent(joiners);
    for (; round <= RUN_SEEDING + RUN_JOIN; round++) {
      join_round(round, &result);
    }
    result.service_before = service_residual(service);
    cwk_chan_set_silent(0);
  }

  /* the batch, until it becomes ACTIVE */
  CHECK_EQ("acceptance join", cwk_model_apb_write(0x028, joiners, 0xF), 0);
  CHECK_EQ("acceptance join refused", reg_read(0x040) & 0x2, 0);
  limit = round + 2 * (RUN_SEEDING + RUN_JOIN);
  while (round < limit && !cwk_m.batch_done) {
    join_round(round++, &result);
    result.join_rounds++;
    if (service != 0 && !cwk_m.batch_done) {
      result.service_during = service_residual(service);
    }
  }
  CHECK_EQ("acceptance batch completes", cwk_m.batch_done, 1);
  CHECK_EQ("acceptance image", cwk_chan_load_model_image(), 1);
  result.estimate_model = cwk_chan_mean_residual_db(CWK_CHAN_DESIGN);
  result.estimate_double = cwk_chan_mean_residual_db(CWK_CHAN_DOUBLE);

  /* seeding after the sets change, then the tracking updates */
  for (limit = round + RUN_SEEDING + RUN_UPDATES; round < limit; round++) {
    join_round(round, &result);
  }
  CHECK_EQ("acceptance all effective", cwk_model_effective(), 0xFFFF);
  CHECK_EQ("acceptance final image", cwk_chan_load_model_image(), 1);
  result.fraction_model = cwk_chan_fraction_below(CWK_CHAN_DESIGN, 45.0);
  result.fraction_double = cwk_chan_fraction_below(CWK_CHAN_DOUBLE, 45.0);
  result.mean_model = cwk_chan_mean_residual_db(CWK_CHAN_DESIGN);
  result.mean_double = cwk_chan_mean_residual_db(CWK_CHAN_DOUBLE);
  printf("join %s: %d join symbols; estimate model %.2f dB, double %.2f dB; "
         "after %d updates model %.1f %% at -45 dB, mean %.2f dB; double "
         "%.1f %%, mean %.2f dB",
         name, result.join_rounds, result.estimate_model,
         result.estimate_double, RUN_UPDATES, 100.0 * result.fraction_model,
         result.mean_model, 100.0 * result.fraction_double, result.mean_double);
  if (service != 0) {
    printf("; in service %.2f dB before, %.2f dB during", result.service_before,
           result.service_during);
  }
  printf("\n");
  return result;
}

/* Tracked taps: the double run's move from their exact start, and the
   model's stay near them */
static void tap_comparison(void) {
  int moved = 0;
  int worst = 0;
  int line;
  int tone;

  for (line = 0; line < RUN_LINES; line++) {
    for (tone = 0; tone < RUN_TONES; tone++) {
      uint32_t exact = (uint32_t)cwk_chan_tap(line, tone);
      uint32_t tracked = (uint32_t)cwk_chan_dbl_tap(line, tone);
      svBitVecVal word[4];
      uint32_t model;
      int distance;

      cwk_model_ram_read(1, tone * 4 + line / 4, word);
      model = word[line % 4];
      moved += tracked != exact;
      distance = abs((int)cwk_sext(model, 14) - (int)cwk_sext(tracked, 14)) +
                 abs((int)cwk_sext(model >> 14, 14) -
                     (int)cwk_sext(tracked >> 14, 14));
      if ((model >> 28) != (tracked >> 28)) {
        distance = 100000;
      }
      worst = distance > worst ? distance : worst;
    }
  }
  printf("tracked taps: %d of %d moved in double, model within %d LSB\n",
         moved, RUN_LINES * RUN_TONES, worst);
  CHECK_RANGE("double taps tracked", moved, RUN_LINES * RUN_TONES / 8,
              RUN_LINES * RUN_TONES);
  CHECK_RANGE("model taps near double", worst, 0, 8);
}

static void test_chan_join_acceptance(void) {
  join_result_t all;
  join_result_t beside;
  join_result_t strong;
  join_result_t alternating;

  /* every line joins; tones 0 to 31 at scale 4 with FEXT -25 to -45 dB,
     tones 32 to 63 at scale 7 with FEXT -45 to -50 dB */
  all = join_run("of 16 lines, scales 4 and 7", 11, -45.0, -25.0, 0x7744,
                 0xFFFF);
  CHECK_RANGE("join takes seeding and one period", all.join_rounds,
              RUN_SEEDING + RUN_JOIN, RUN_SEEDING + RUN_JOIN);
  CHECK_RANGE("join estimate model within 1 dB of double",
              all.estimate_model - all.estimate_double, -1.0, 1.0);
  CHECK_RANGE("joined model within 1 dB of double",
              all.mean_model - all.mean_double, -1.0, 1.0);
  CHECK_EQ("joined verdicts agree", all.accepted_mismatch, 0);
  CHECK_SHORTFALL("joined model share at -45 dB", all.fraction_model, 0.95,
                  1.0);
  tap_comparison();
  CHECK_EQ("join acceptance errors", cwk_model_error_count(), 0);

  /* two lines join beside fourteen in service, at scale 4 */
  beside = join_run("of 2 lines beside 14", 12, -45.0, -25.0, 0x4444, 0xC000);
  CHECK_RANGE("beside model within 1 dB of double",
              beside.mean_model - beside.mean_double, -1.0, 1.0);
  CHECK_EQ("beside verdicts agree", beside.accepted_mismatch, 0);
  CHECK_SHORTFALL("beside model share at -45 dB", beside.fraction_model, 0.95,
                  1.0);
  CHECK_SHORTFALL("in-service residual during the join, dB",
                  beside.service_during - beside.service_before, -1.0, 1.0);
  CHECK_EQ("beside acceptance errors", cwk_model_error_count(), 0);

  /* the same with every coupling at -25 dB */
  strong = join_run("of 2 lines beside 14, all at -25 dB", 12, -25.0, -25.0,
                    0x4444, 0xC000);
  CHECK_RANGE("strong model within 1 dB of double",
              strong.mean_model - strong.mean_double, -1.0, 1.0);
  CHECK_SHORTFALL("strong model share at -45 dB", strong.fraction_model, 0.95,
                  1.0);
  CHECK_SHORTFALL("strong in-service residual during the join, dB",
                  strong.service_during - strong.service_before, -1.0, 1.0);
  CHECK_EQ("strong acceptance errors", cwk_model_error_count(), 0);

  /* a channel whose joiners make in-service row 11 alternate 13 dB with
     the Walsh index: the batch completes by its records */
  alternating = join_run("of 2 lines beside 14, row 11 alternating", 501,
                         -25.0, -25.0, 0x4444, 0xC000);
  CHECK_RANGE("alternating batch within two Walsh periods",
              alternating.join_rounds, RUN_SEEDING + RUN_JOIN,
              RUN_SEEDING + 2 * RUN_JOIN);
  CHECK_EQ("alternating verdicts agree", alternating.accepted_mismatch, 0);
  CHECK_RANGE("alternating model within 1 dB of double",
              alternating.mean_model - alternating.mean_double, -1.0, 1.0);
  CHECK_SHORTFALL("alternating model share at -45 dB",
                  alternating.fraction_model, 0.95, 1.0);
  CHECK_EQ("alternating acceptance errors", cwk_model_error_count(), 0);
}

void test_channel(void) {
  test_chan_levels();
  test_chan_taps();
  test_chan_impulse_hits();
  test_chan_first_order();
  test_chan_tracking();
  test_chan_join();
  test_chan_join_acceptance();
}
