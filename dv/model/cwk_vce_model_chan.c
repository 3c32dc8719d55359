/* ============================================================================
 * cwk_vce_model_chan.c : double-precision channel generator and LMS run
 * ============================================================================ */

#include "cwk_vce_model.h"
#include "cwk_vce_model_int.h"

#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#define CWK_CHAN_PI        3.14159265358979323846
#define CWK_CHAN_MAX_TONES 2048
#define CWK_CHAN_GROUPS    (CWK_CHAN_MAX_TONES / CWK_TONES_PER_SCALE)

typedef double complex cwk_cplx_t;

/* Random streams, each a pure function of (seed, stream, symbol, tone, line) */
enum {
  CWK_STREAM_DATA = 1,
  CWK_STREAM_NOISE = 2,
  CWK_STREAM_IMPULSE = 3,
  CWK_STREAM_HIT = 4
};

typedef struct {
  int      ready;
  uint64_t seed;
  int      lines;
  int      tones;
  double   fext_low;
  double   fext_high;
  double   noise_db;
  double   amplitude;
  int      qam_bits;
  int      direct_taps;
  uint16_t silent;
  uint16_t effective;
  uint16_t sources;

  /* pilots */
  uint32_t pilot_seed;
  int      pilot_shift;
  int      sync_log2;
  int8_t  *q_re;
  int8_t  *q_im;

  /* impulses */
  uint16_t impulse_lines;
  double   impulse_fraction;
  double   impulse_db;

  /* channel, quantized taps and zero-forcing coefficients */
  cwk_cplx_t *channel;
  cwk_cplx_t *feq_exact;
  uint32_t   *taps;
  uint32_t   *taps_design;
  cwk_cplx_t *ideal;

  /* coefficient image of the design, 16-bit parts */
  int16_t *design;
  uint8_t  scales[CWK_CHAN_GROUPS];

  /* double-precision run */
  cwk_cplx_t *coef;
  cwk_cplx_t *residual_error;
  cwk_cplx_t *join_sum;
  cwk_cplx_t *feq_double;
  uint16_t    join_record[CWK_LINES];
  int         batch_running;
  int         batch_passes;
  int         feq_track;
  int         feq_mu_shift;
  int         step_exp[CWK_LINES];
  int         batch_shift;
  int         leak_shift;
  int         clip_track;
  int         clip_join;
  uint32_t    gate;
  double      power[CWK_LINES];
  int         power_valid[CWK_LINES];
  double      energy[CWK_LINES];
  int         gate_avg[CWK_LINES];
  double      gate_seed_min[CWK_LINES];
  int         gate_seed_count[CWK_LINES];
  int         gate_seeded[CWK_LINES];
  int         gate_run[CWK_LINES];
  int         gate_prev_valid;
  uint16_t    gate_prev_effective;
  uint16_t    gate_prev_joining;
} cwk_chan_t;

static cwk_chan_t cwk_ch;

static size_t cwk_chan_index(int tone, int row, int column) {
  return ((size_t)tone * CWK_LINES + (size_t)row) * CWK_LINES + (size_t)column;
}

/* ============================================================================
 * Random numbers
 * ============================================================================ */

static uint64_t cwk_chan_mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

static uint64_t cwk_chan_key(int stream, int symbol, int tone, int line,
                             int draw) {
  uint64_t key = ((uint64_t)(stream & 0xFF) << 56) ^
                 ((uint64_t)(symbol & 0xFFFF) << 36) ^
                 ((uint64_t)(tone & 0xFFF) << 20) ^
                 ((uint64_t)(line & 0xFF) << 8) ^ (uint64_t)(draw & 0xFF);

  return cwk_chan_mix(cwk_ch.seed ^ cwk_chan_mix(key));
}

/* Uniform on (0, 1) */
static double cwk_chan_uniform(uint64_t bits) {
  return ((double)(bits >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

/* Complex Gaussian of unit power */
static cwk_cplx_t cwk_chan_gaussian(int stream, int symbol, int tone,
                                    int line) {
  double radius = sqrt(-log(cwk_chan_uniform(
      cwk_chan_key(stream, symbol, tone, line, 0))));
  double angle = 2.0 * CWK_CHAN_PI *
                 cwk_chan_uniform(cwk_chan_key(stream, symbol, tone, line, 1));

  return radius * cos(angle) + I * radius * sin(angle);
}

/* Sequential draws for the channel parameters */
static uint64_t cwk_chan_state;

static double cwk_chan_draw(double low, double high) {
  cwk_chan_state = cwk_chan_mix(cwk_chan_state);
  return low + (high - low) * cwk_chan_uniform(cwk_chan_state);
}

/* ============================================================================
 * Complex helpers
 * ============================================================================ */

static double cwk_chan_norm(cwk_cplx_t value) {
  return creal(value) * creal(value) + cimag(value) * cimag(value);
}

static double cwk_chan_clip_part(double value, double level) {
  if (value > level) {
    return level;
  }
  if (value < -level) {
    return -level;
  }
  return value;
}

static cwk_cplx_t cwk_chan_clip(cwk_cplx_t value, double level) {
  return cwk_chan_clip_part(creal(value), level) +
         I * cwk_chan_clip_part(cimag(value), level);
}

/* Inverse of an n by n matrix by Gauss-Jordan with partial pivoting */
static int cwk_chan_invert(cwk_cplx_t *matrix, cwk_cplx_t *inverse, int n) {
  cwk_cplx_t work[CWK_LINES][2 * CWK_LINES];
  int row;
  int column;
  int pivot;

  for (row = 0; row < n; row++) {
    for (column = 0; column < n; column++) {
      work[row][column] = matrix[row * CWK_LINES + column];
      work[row][n + column] = row == column ? 1.0 : 0.0;
    }
  }
  for (pivot = 0; pivot < n; pivot++) {
    int best = pivot;
    cwk_cplx_t scale;

    for (row = pivot + 1; row < n; row++) {
      if (cabs(work[row][pivot]) > cabs(work[best][pivot])) {
        best = row;
      }
    }
    if (cabs(work[best][pivot]) < 1e-300) {
      return 0;
    }
    if (best != pivot) {
      for (column = 0; column < 2 * n; column++) {
        cwk_cplx_t swap = work[pivot][column];
        work[pivot][column] = work[best][column];
        work[best][column] = swap;
      }
    }
    scale = 1.0 / work[pivot][pivot];
    for (column = 0; column < 2 * n; column++) {
      work[pivot][column] *= scale;
    }
    for (row = 0; row < n; row++) {
      cwk_cplx_t factor = work[row][pivot];

      if (row == pivot || factor == 0.0) {
        continue;
      }
      for (column = 0; column < 2 * n; column++) {
        work[row][column] -= factor * work[pivot][column];
      }
    }
  }
  for (row = 0; row < n; row++) {
    for (column = 0; column < n; column++) {
      inverse[row * CWK_LINES + column] = work[row][n + column];
    }
  }
  return 1;
}

/* ============================================================================
 * Formats
 * ============================================================================ */

static int cwk_chan_round_sat(double value, int width) {
  double high = ldexp(1.0, width - 1) - 1.0;
  double low = -ldexp(1.0, width - 1);
  double rounded = rint(value);

  if (rounded > high) {
    return (int)high;
  }
  if (rounded < low) {
    return (int)low;
  }
  return (int)rounded;
}

/* The smallest exponent whose mantissas fit keeps the most bits */
static uint32_t cwk_chan_tap_word(cwk_cplx_t value) {
  int exponent;

  for (exponent = 0; exponent < 16; exponent++) {
    double scale = ldexp(1.0, 24 - exponent);
    double mant_re = rint(creal(value) * scale);
    double mant_im = rint(cimag(value) * scale);

    if ((mant_re <= 8191.0 && mant_re >= -8192.0 && mant_im <= 8191.0 &&
         mant_im >= -8192.0) ||
        exponent == 15) {
      return ((uint32_t)cwk_chan_round_sat(mant_re, 14) & 0x3FFFu) |
             (((uint32_t)cwk_chan_round_sat(mant_im, 14) & 0x3FFFu) << 14) |
             ((uint32_t)exponent << 28);
    }
  }
  return 0;
}

static cwk_cplx_t cwk_chan_tap_value(uint32_t word) {
  double mant_re = (double)cwk_sext(word, 14);
  double mant_im = (double)cwk_sext(word >> 14, 14);
  int exponent = (int)(word >> 28);

  return ldexp(1.0, exponent - 24) * (mant_re + I * mant_im);
}

static uint32_t cwk_chan_coef_word(cwk_cplx_t value, int scale) {
  double units = ldexp(1.0, 15 + scale);

  return ((uint32_t)cwk_chan_round_sat(creal(value) * units, 16) & 0xFFFFu) |
         (((uint32_t)cwk_chan_round_sat(cimag(value) * units, 16) & 0xFFFFu)
          << 16);
}

static cwk_cplx_t cwk_chan_coef_value(int re, int im, int scale) {
  return ldexp(1.0, -(15 + scale)) * ((double)re + I * (double)im);
}

static int cwk_chan_scale(int tone) {
  return cwk_ch.scales[tone / CWK_TONES_PER_SCALE] & 7;
}

/* Reference power: a 4-QAM point with parts of the chosen amplitude */
static double cwk_chan_reference_power(void) {
  return 2.0 * cwk_ch.amplitude * cwk_ch.amplitude;
}

/* ============================================================================
 * Channel
 * ============================================================================ */

/* Zero forcing of one tone: C = G^-1 / diag(G^-1) - I, G = diag(F) H */
static void cwk_chan_zero_forcing(int tone, int quantized, cwk_cplx_t *out) {
  cwk_cplx_t matrix[CWK_LINES * CWK_LINES];
  cwk_cplx_t inverse[CWK_LINES * CWK_LINES];
  int lines = cwk_ch.lines;
  int row;
  int column;

  for (row = 0; row < lines; row++) {
    cwk_cplx_t feq =
        quantized ? cwk_chan_tap_value(cwk_ch.taps[tone * CWK_LINES + row])
                  : cwk_ch.feq_exact[tone * CWK_LINES + row];

    for (column = 0; column < lines; column++) {
      matrix[row * CWK_LINES + column] =
          feq * cwk_ch.channel[cwk_chan_index(tone, row, column)];
    }
  }
  memset(out, 0, CWK_LINES * CWK_LINES * sizeof *out);
  if (!cwk_chan_invert(matrix, inverse, lines)) {
    cwk_core_error("channel of tone %d is singular", tone);
    return;
  }
  for (row = 0; row < lines; row++) {
    for (column = 0; column < lines; column++) {
      if (row != column) {
        out[row * CWK_LINES + column] = inverse[row * CWK_LINES + column] /
                                        inverse[row * CWK_LINES + row];
      }
    }
  }
}

/* The FEQ that gives unit gain once the crosstalk is cancelled: with
   (I + C) diag(F) H = I and a unit diagonal of I + C, F_i = (H^-1)_ii */
static void cwk_chan_direct_inverse(int tone, cwk_cplx_t *feq) {
  cwk_cplx_t matrix[CWK_LINES * CWK_LINES];
  cwk_cplx_t inverse[CWK_LINES * CWK_LINES];
  int row;
  int column;

  for (row = 0; row < cwk_ch.lines; row++) {
    for (column = 0; column < cwk_ch.lines; column++) {
      matrix[row * CWK_LINES + column] =
          cwk_ch.channel[cwk_chan_index(tone, row, column)];
    }
  }
  if (!cwk_chan_invert(matrix, inverse, cwk_ch.lines)) {
    cwk_core_error("channel of tone %d is singular", tone);
    for (row = 0; row < cwk_ch.lines; row++) {
      feq[row] = 1.0;
    }
    return;
  }
  for (row = 0; row < cwk_ch.lines; row++) {
    feq[row] = inverse[row * CWK_LINES + row];
  }
}

static void cwk_chan_free(void) {
  free(cwk_ch.feq_exact);
  free(cwk_ch.q_re);
  free(cwk_ch.q_im);
  free(cwk_ch.channel);
  free(cwk_ch.taps);
  free(cwk_ch.taps_design);
  free(cwk_ch.feq_double);
  free(cwk_ch.ideal);
  free(cwk_ch.design);
  free(cwk_ch.coef);
  free(cwk_ch.residual_error);
  free(cwk_ch.join_sum);
}

/* FEQ taps and the coefficients that cancel with them */
static void cwk_chan_equalize(int first, int last) {
  int tone;
  int line;

  for (tone = first; tone < last; tone++) {
    cwk_chan_direct_inverse(tone, &cwk_ch.feq_exact[tone * CWK_LINES]);
    for (line = 0; cwk_ch.direct_taps && line < cwk_ch.lines; line++) {
      cwk_ch.feq_exact[tone * CWK_LINES + line] =
          1.0 / cwk_ch.channel[cwk_chan_index(tone, line, line)];
    }
    for (line = 0; line < cwk_ch.lines; line++) {
      cwk_ch.taps[tone * CWK_LINES + line] =
          cwk_chan_tap_word(cwk_ch.feq_exact[tone * CWK_LINES + line]);
      cwk_ch.taps_design[tone * CWK_LINES + line] =
          cwk_ch.taps[tone * CWK_LINES + line];
      cwk_ch.feq_double[tone * CWK_LINES + line] =
          cwk_ch.feq_exact[tone * CWK_LINES + line];
    }
    cwk_chan_zero_forcing(tone, 1,
                          &cwk_ch.ideal[cwk_chan_index(tone, 0, 0)]);
  }
}

static void cwk_chan_build(void) {
  int lines = cwk_ch.lines;
  int tones = cwk_ch.tones;
  int line;
  int other;
  int tone;

  /* direct paths: loss rising over the band, linear phase */
  for (line = 0; line < lines; line++) {
    double loss_low = cwk_chan_draw(0.0, 4.0);
    double loss_slope = cwk_chan_draw(0.0, 8.0);
    double phase = cwk_chan_draw(0.0, 2.0 * CWK_CHAN_PI);
    double delay = cwk_chan_draw(-20.0, 20.0);

    for (tone = 0; tone < tones; tone++) {
      double position = (double)tone / (double)tones;
      double gain = pow(10.0, -(loss_low + loss_slope * position) / 20.0);
      double angle = phase + 2.0 * CWK_CHAN_PI * delay * position;

      cwk_ch.channel[cwk_chan_index(tone, line, line)] =
          gain * (cos(angle) + I * sin(angle));
    }
  }

  /* couplings relative to the victim's direct path, smooth over tones */
  for (line = 0; line < lines; line++) {
    for (other = 0; other < lines; other++) {
      double level = cwk_chan_draw(cwk_ch.fext_low, cwk_ch.fext_high);
      double ripple = cwk_chan_draw(0.0, 3.0);
      double cycles = cwk_chan_draw(0.5, 2.0);
      double offset = cwk_chan_draw(0.0, 2.0 * CWK_CHAN_PI);
      double phase = cwk_chan_draw(0.0, 2.0 * CWK_CHAN_PI);
      double delay = cwk_chan_draw(-10.0, 10.0);

      if (line == other) {
        continue;
      }
      for (tone = 0; tone < tones; tone++) {
        double position = (double)tone / (double)tones;
        double db = level + ripple * cos(2.0 * CWK_CHAN_PI * cycles * position +
                                         offset);
        double angle = phase + 2.0 * CWK_CHAN_PI * delay * position;
        cwk_cplx_t coupling;

        if (db < cwk_ch.fext_low) {
          db = cwk_ch.fext_low;
        }
        if (db > cwk_ch.fext_high) {
          db = cwk_ch.fext_high;
        }
        coupling = pow(10.0, db / 20.0) * (cos(angle) + I * sin(angle));
        cwk_ch.channel[cwk_chan_index(tone, line, other)] =
            coupling * cwk_ch.channel[cwk_chan_index(tone, line, line)];
      }
    }
  }

  cwk_chan_equalize(0, tones);
}

void cwk_chan_set_pilot(int pilot_seed, int pilot_shift, int sync_log2) {
  uint32_t state = (uint32_t)pilot_seed & 0x7FFFFFu;
  int tone;

  cwk_ch.pilot_seed = state;
  cwk_ch.pilot_shift = pilot_shift;
  cwk_ch.sync_log2 = sync_log2;
  for (tone = 0; tone < cwk_ch.tones; tone++) {
    int q_re;
    int q_im;

    cwk_lfsr_pilot(&state, &q_re, &q_im);
    cwk_ch.q_re[tone] = (int8_t)q_re;
    cwk_ch.q_im[tone] = (int8_t)q_im;
  }
}

void cwk_chan_init(int seed, int num_lines, int tones, double fext_db_min,
                   double fext_db_max, double noise_db,
                   double signal_amplitude) {
  size_t cells;
  int group;

  cwk_chan_free();
  memset(&cwk_ch, 0, sizeof cwk_ch);
  if (num_lines < 1 || num_lines > CWK_LINES || tones < 1 ||
      tones > CWK_CHAN_MAX_TONES) {
    cwk_core_error("channel of %d lines and %d tones is out of range",
                   num_lines, tones);
    num_lines = num_lines < 1 ? 1 : (num_lines > CWK_LINES ? CWK_LINES : num_lines);
    tones = tones < 1 ? 1 : (tones > CWK_CHAN_MAX_TONES ? CWK_CHAN_MAX_TONES : tones);
  }
  cwk_ch.seed = cwk_chan_mix((uint64_t)(uint32_t)seed ^ 0x43574B43ull);
  cwk_ch.lines = num_lines;
  cwk_ch.tones = tones;
  cwk_ch.fext_low = fext_db_min < fext_db_max ? fext_db_min : fext_db_max;
  cwk_ch.fext_high = fext_db_min < fext_db_max ? fext_db_max : fext_db_min;
  cwk_ch.noise_db = noise_db;
  cwk_ch.amplitude = signal_amplitude;
  cwk_ch.qam_bits = 2;
  cwk_ch.effective = (uint16_t)((1u << num_lines) - 1u);
  cwk_ch.sources = 0xFFFFu;

  cells = (size_t)tones * CWK_LINES * CWK_LINES;
  cwk_ch.q_re = (int8_t *)calloc((size_t)tones, sizeof(int8_t));
  cwk_ch.q_im = (int8_t *)calloc((size_t)tones, sizeof(int8_t));
  cwk_ch.channel = (cwk_cplx_t *)calloc(cells, sizeof(cwk_cplx_t));
  cwk_ch.taps = (uint32_t *)calloc((size_t)tones * CWK_LINES, sizeof(uint32_t));
  cwk_ch.taps_design =
      (uint32_t *)calloc((size_t)tones * CWK_LINES, sizeof(uint32_t));
  cwk_ch.feq_double =
      (cwk_cplx_t *)calloc((size_t)tones * CWK_LINES, sizeof(cwk_cplx_t));
  cwk_ch.feq_exact =
      (cwk_cplx_t *)calloc((size_t)tones * CWK_LINES, sizeof(cwk_cplx_t));
  cwk_ch.ideal = (cwk_cplx_t *)calloc(cells, sizeof(cwk_cplx_t));
  cwk_ch.design = (int16_t *)calloc(cells * 2, sizeof(int16_t));
  cwk_ch.coef = (cwk_cplx_t *)calloc(cells, sizeof(cwk_cplx_t));
  cwk_ch.residual_error =
      (cwk_cplx_t *)calloc((size_t)tones * CWK_LINES, sizeof(cwk_cplx_t));
  cwk_ch.join_sum = (cwk_cplx_t *)calloc(cells, sizeof(cwk_cplx_t));

  cwk_chan_state = cwk_ch.seed;
  cwk_chan_build();

  /* register reset values until the run takes the model's */
  cwk_chan_set_pilot((int)CWK_VCE_PILOT_SEED_RESET,
                     (int)CWK_VCE_PILOT_SHIFT_RESET,
                     (int)CWK_VCE_SYNC_PERIOD_RESET);
  for (group = 0; group < CWK_LINES; group++) {
    cwk_ch.step_exp[group] = (int)(CWK_VCE_STEP_EXP_RESET & 0x1Fu);
  }
  cwk_ch.batch_shift = (int)(CWK_VCE_UPDATE_CTRL_RESET & 0xFu);
  cwk_ch.leak_shift = (int)((CWK_VCE_UPDATE_CTRL_RESET >> 8) & 0xFu);
  cwk_ch.clip_track = (int)CWK_VCE_CLIP_TRACK_RESET;
  cwk_ch.clip_join = (int)CWK_VCE_CLIP_JOIN_RESET;
  cwk_ch.gate = CWK_VCE_GATE_RESET;
  cwk_ch.ready = 1;
  cwk_chan_dbl_reset(0);
}

void cwk_chan_set_direct_taps(int direct) {
  cwk_ch.direct_taps = direct != 0;
  cwk_chan_equalize(0, cwk_ch.tones);
  cwk_chan_dbl_reset(0);
}

void cwk_chan_set_qam(int bits_per_symbol) {
  cwk_ch.qam_bits = bits_per_symbol == 4 ? 4 : 2;
}

void cwk_chan_set_silent(int line_mask) {
  cwk_ch.silent = (uint16_t)line_mask;
}

void cwk_chan_set_impulse(int line_mask, double fraction, double level_db) {
  cwk_ch.impulse_lines = (uint16_t)line_mask;
  cwk_ch.impulse_fraction = fraction;
  cwk_ch.impulse_db = level_db;
}

int cwk_chan_impulse_hit(int symbol, int line) {
  if (line < 0 || line >= cwk_ch.lines ||
      !(cwk_ch.impulse_lines & (1u << line))) {
    return 0;
  }
  return cwk_chan_uniform(cwk_chan_key(CWK_STREAM_HIT, symbol, 0, line, 0)) <
         cwk_ch.impulse_fraction;
}

int cwk_chan_tap(int line, int tone) {
  if (!cwk_ch.ready || line < 0 || line >= cwk_ch.lines || tone < 0 ||
      tone >= cwk_ch.tones) {
    return 0;
  }
  return (int)cwk_ch.taps[tone * CWK_LINES + line];
}

int cwk_chan_ideal_coef(int i, int j, int tone, int scale) {
  if (!cwk_ch.ready || i < 0 || i >= cwk_ch.lines || j < 0 ||
      j >= cwk_ch.lines || tone < 0 || tone >= cwk_ch.tones) {
    return 0;
  }
  return (int)cwk_chan_coef_word(cwk_ch.ideal[cwk_chan_index(tone, i, j)],
                                 scale & 7);
}

/* -fraction G_ij with G = diag(F) H, F the quantized taps as for the ideal */
int cwk_chan_first_order_coef(int i, int j, int tone, int scale,
                              double fraction) {
  cwk_cplx_t feq;

  if (!cwk_ch.ready || i < 0 || i >= cwk_ch.lines || j < 0 ||
      j >= cwk_ch.lines || tone < 0 || tone >= cwk_ch.tones || i == j) {
    return 0;
  }
  feq = cwk_chan_tap_value(cwk_ch.taps[tone * CWK_LINES + i]);
  return (int)cwk_chan_coef_word(
      -fraction * feq * cwk_ch.channel[cwk_chan_index(tone, i, j)], scale & 7);
}

/* ============================================================================
 * Samples
 * ============================================================================ */

static cwk_cplx_t cwk_chan_transmit(int symbol, int tone, int sync, int walsh,
                                    int line) {
  uint64_t bits;
  double level_re;
  double level_im;

  if (cwk_ch.silent & (1u << line)) {
    return 0.0;
  }
  if (sync) {
    double amplitude = ldexp(1.0, cwk_ch.pilot_shift) * cwk_walsh(line, walsh);

    return amplitude * ((double)cwk_ch.q_re[tone] + I * (double)cwk_ch.q_im[tone]);
  }
  bits = cwk_chan_key(CWK_STREAM_DATA, symbol, tone, line, 0);
  if (cwk_ch.qam_bits == 4) {
    level_re = (2.0 * (double)(bits & 3u) - 3.0) / 3.0;
    level_im = (2.0 * (double)((bits >> 2) & 3u) - 3.0) / 3.0;
  } else {
    level_re = (bits & 1u) ? -1.0 : 1.0;
    level_im = (bits & 2u) ? -1.0 : 1.0;
  }
  return cwk_ch.amplitude * (level_re + I * level_im);
}

/* Received samples before quantization, x = H s + n */
static void cwk_chan_received(int symbol, int tone, int sync, int walsh,
                              cwk_cplx_t *x) {
  cwk_cplx_t sent[CWK_LINES];
  double noise = sqrt(cwk_chan_reference_power() *
                      pow(10.0, cwk_ch.noise_db / 10.0));
  double impulse = sqrt(cwk_chan_reference_power() *
                        pow(10.0, cwk_ch.impulse_db / 10.0));
  int line;
  int other;

  for (line = 0; line < cwk_ch.lines; line++) {
    sent[line] = cwk_chan_transmit(symbol, tone, sync, walsh, line);
  }
  for (line = 0; line < cwk_ch.lines; line++) {
    cwk_cplx_t direct = cwk_ch.channel[cwk_chan_index(tone, line, line)];
    cwk_cplx_t sum = 0.0;

    for (other = 0; other < cwk_ch.lines; other++) {
      sum += cwk_ch.channel[cwk_chan_index(tone, line, other)] * sent[other];
    }

    /* noise is set relative to the direct signal after the FEQ */
    sum += direct * noise *
           cwk_chan_gaussian(CWK_STREAM_NOISE, symbol, tone, line);
    if (sync && cwk_chan_impulse_hit(symbol, line)) {
      sum += direct * impulse *
             cwk_chan_gaussian(CWK_STREAM_IMPULSE, symbol, tone, line);
    }
    x[line] = sum;
  }
}

int cwk_chan_beat(int symbol, int tone, int group, int sync, int k,
                  svBitVecVal *data) {
  cwk_cplx_t x[CWK_LINES];
  int clamped = 0;
  int lane;

  memset(data, 0, CWK_WORD_U32 * sizeof(svBitVecVal));
  if (!cwk_ch.ready || tone < 0 || tone >= cwk_ch.tones) {
    cwk_core_error("channel beat of tone %d outside the channel", tone);
    return 0;
  }
  cwk_chan_received(symbol, tone, sync, k & 0xF, x);
  for (lane = 0; lane < CWK_LANES; lane++) {
    int line = 4 * group + lane;
    int re;
    int im;

    if (line >= cwk_ch.lines) {
      continue;
    }
    re = cwk_chan_round_sat(creal(x[line]), 16);
    im = cwk_chan_round_sat(cimag(x[line]), 16);
    clamped += re != (int)rint(creal(x[line]));
    clamped += im != (int)rint(cimag(x[line]));
    cwk_word_set((uint32_t *)data, lane, re, im);
  }
  return clamped;
}

/* ============================================================================
 * Coefficient images and residual
 * ============================================================================ */

void cwk_chan_set_effective(int line_mask) {
  cwk_ch.effective = (uint16_t)line_mask;
}

void cwk_chan_set_sources(int line_mask) {
  cwk_ch.sources = (uint16_t)line_mask;
}

/* Couplings of tones first..first+count-1 move from the channel's FEXT range
   to [fext_db_min, fext_db_max], keeping their place within the range */
void cwk_chan_set_band_fext(int first, int count, double fext_db_min,
                            double fext_db_max) {
  double low = fext_db_min < fext_db_max ? fext_db_min : fext_db_max;
  double high = fext_db_min < fext_db_max ? fext_db_max : fext_db_min;
  double span = cwk_ch.fext_high - cwk_ch.fext_low;
  int last = first + count;
  int tone;
  int line;
  int other;

  if (!cwk_ch.ready || first < 0 || count < 1 || last > cwk_ch.tones) {
    cwk_core_error("band of %d tones from %d outside the channel", count,
                   first);
    return;
  }
  for (tone = first; tone < last; tone++) {
    for (line = 0; line < cwk_ch.lines; line++) {
      cwk_cplx_t direct = cwk_ch.channel[cwk_chan_index(tone, line, line)];

      for (other = 0; other < cwk_ch.lines; other++) {
        size_t index = cwk_chan_index(tone, line, other);
        double db;
        double place;

        if (other == line) {
          continue;
        }
        db = 20.0 * log10(cabs(cwk_ch.channel[index] / direct));
        place = span > 0.0 ? (db - cwk_ch.fext_low) / span : 0.0;
        cwk_ch.channel[index] *=
            pow(10.0, (low + place * (high - low) - db) / 20.0);
      }
    }
  }
  cwk_chan_equalize(first, last);
}

/* One tap RAM word of a tone: the design's taps of lines 4 group to
   4 group + 3 */
void cwk_chan_load_tap_word(int tone, int group, const svBitVecVal *data) {
  int lane;

  if (tone < 0 || tone >= cwk_ch.tones || group < 0 || group > 3) {
    return;
  }
  for (lane = 0; lane < CWK_LANES; lane++) {
    if (4 * group + lane < cwk_ch.lines) {
      cwk_ch.taps_design[tone * CWK_LINES + 4 * group + lane] =
          (uint32_t)data[lane];
    }
  }
}

void cwk_chan_set_scale(int group, int scale) {
  if (group >= 0 && group < CWK_CHAN_GROUPS) {
    cwk_ch.scales[group] = (uint8_t)(scale & 7);
  }
}

/* One RAM word of a tone, lane k applied in cycle c after beat b */
void cwk_chan_load_coef_word(int tone, int word, const svBitVecVal *data) {
  int groups = (cwk_ch.lines + CWK_LANES - 1) / CWK_LANES;
  int cycles = 4 * groups - 1;
  int beat = word / cycles;
  int cycle = word % cycles;
  int lane;

  if (tone < 0 || tone >= cwk_ch.tones || word < 0 || beat >= groups) {
    return;
  }
  for (lane = 0; lane < CWK_LANES; lane++) {
    int diagonal = 4 * beat + lane;
    int position = cycle < diagonal ? cycle : cycle + 1;
    int row = 4 * (position / 4) + lane;
    int column = 4 * beat + position % 4;
    int re;
    int im;

    if (row >= cwk_ch.lines || column >= cwk_ch.lines) {
      continue;
    }
    cwk_word_get((const uint32_t *)data, lane, &re, &im);
    cwk_ch.design[2 * cwk_chan_index(tone, row, column)] = (int16_t)re;
    cwk_ch.design[2 * cwk_chan_index(tone, row, column) + 1] = (int16_t)im;
  }
}

/* The bit-accurate model's newest image stands for the design's */
int cwk_chan_load_model_image(void) {
  int tone;
  int row;
  int column;

  if (cwk_m.num_lines != cwk_ch.lines || cwk_m.max_tones < cwk_ch.tones) {
    cwk_core_error("model of %d lines and %d tones does not fit the channel",
                   cwk_m.num_lines, cwk_m.max_tones);
    return 0;
  }
  for (tone = 0; tone < cwk_ch.tones; tone++) {
    int group;

    if (tone % CWK_TONES_PER_SCALE == 0) {
      cwk_chan_set_scale(tone / CWK_TONES_PER_SCALE, (int)cwk_tone_scale(tone));
    }
    for (group = 0; group < cwk_m.beats_per_tone; group++) {
      uint32_t word[CWK_WORD_U32];

      cwk_core_ram_read(1, tone * 4 + group, -1, word);
      cwk_chan_load_tap_word(tone, group, (const svBitVecVal *)word);
    }
    for (row = 0; row < cwk_ch.lines; row++) {
      for (column = 0; column < cwk_ch.lines; column++) {
        uint32_t word[CWK_WORD_U32];
        int re;
        int im;

        if (row == column) {
          continue;
        }
        cwk_core_ram_read(0,
                          tone * cwk_m.coef_stride + cwk_m.pair_word[row][column],
                          -1, word);
        cwk_word_get(word, row % 4, &re, &im);
        cwk_ch.design[2 * cwk_chan_index(tone, row, column)] = (int16_t)re;
        cwk_ch.design[2 * cwk_chan_index(tone, row, column) + 1] = (int16_t)im;
      }
    }
  }
  return 1;
}

static cwk_cplx_t cwk_chan_image_coef(int source, int tone, int row,
                                      int column) {
  size_t index = cwk_chan_index(tone, row, column);
  uint32_t word;

  switch (source) {
    case CWK_CHAN_DESIGN:
      return cwk_chan_coef_value(cwk_ch.design[2 * index],
                                 cwk_ch.design[2 * index + 1],
                                 cwk_chan_scale(tone));
    case CWK_CHAN_DOUBLE:
      return cwk_ch.coef[index];
    default:
      word = cwk_chan_coef_word(cwk_ch.ideal[index], cwk_chan_scale(tone));
      return cwk_chan_coef_value((int16_t)(word & 0xFFFFu),
                                 (int16_t)(word >> 16), cwk_chan_scale(tone));
  }
}

/* Crosstalk and quantization noise over the direct signal, in dB */
double cwk_chan_residual_db(int source, int line, int tone) {
  cwk_cplx_t row_coef[CWK_LINES];
  cwk_cplx_t feq[CWK_LINES];
  uint16_t sending = (uint16_t)(~cwk_ch.silent &
                                (cwk_ch.sources | (1u << line)));
  double direct;
  double crosstalk = 0.0;
  double quantization = 0.0;
  int column;
  int middle;

  if (!cwk_ch.ready || line < 0 || line >= cwk_ch.lines || tone < 0 ||
      tone >= cwk_ch.tones) {
    return 0.0;
  }

  /* row i of I + C over the effective pairs */
  for (column = 0; column < cwk_ch.lines; column++) {
    int pair = column != line && (cwk_ch.effective & (1u << line)) &&
               (cwk_ch.effective & (1u << column));

    row_coef[column] = column == line ? 1.0
                       : pair ? cwk_chan_image_coef(source, tone, line, column)
                              : 0.0;
    feq[column] =
        source == CWK_CHAN_DOUBLE
            ? cwk_ch.feq_double[tone * CWK_LINES + column]
        : source == CWK_CHAN_DESIGN
            ? cwk_chan_tap_value(cwk_ch.taps_design[tone * CWK_LINES + column])
            : cwk_chan_tap_value(cwk_ch.taps[tone * CWK_LINES + column]);
  }

  /* R = (I + C) diag(F) H */
  direct = 0.0;
  for (column = 0; column < cwk_ch.lines; column++) {
    cwk_cplx_t total = 0.0;

    if (!(sending & (1u << column))) {
      continue;
    }
    for (middle = 0; middle < cwk_ch.lines; middle++) {
      total += row_coef[middle] * feq[middle] *
               cwk_ch.channel[cwk_chan_index(tone, middle, column)];
    }
    if (column == line) {
      direct = cwk_chan_norm(total);
    } else {
      crosstalk += cwk_chan_norm(total);
    }
  }

  /* rounding of x, z and y, each 1/6 per complex sample */
  if (source != CWK_CHAN_DOUBLE) {
    for (middle = 0; middle < cwk_ch.lines; middle++) {
      quantization += cwk_chan_norm(row_coef[middle]) *
                      (cwk_chan_norm(feq[middle]) + 1.0);
    }
    quantization = (quantization + 1.0) / 6.0;
  }
  if (direct <= 0.0) {
    return 0.0;
  }
  return 10.0 * log10((crosstalk * cwk_chan_reference_power() + quantization) /
                      (direct * cwk_chan_reference_power()));
}

static uint16_t cwk_chan_measured(void) {
  return (uint16_t)(cwk_ch.effective & ~cwk_ch.silent &
                    ((1u << cwk_ch.lines) - 1u));
}

double cwk_chan_fraction_below(int source, double limit_db) {
  uint16_t lines = cwk_chan_measured();
  int pairs = 0;
  int below = 0;
  int line;
  int tone;

  for (line = 0; line < cwk_ch.lines; line++) {
    if (!(lines & (1u << line))) {
      continue;
    }
    for (tone = 0; tone < cwk_ch.tones; tone++) {
      pairs++;
      below += cwk_chan_residual_db(source, line, tone) <= -limit_db;
    }
  }
  return pairs == 0 ? 0.0 : (double)below / (double)pairs;
}

double cwk_chan_mean_residual_db(int source) {
  uint16_t lines = cwk_chan_measured();
  double sum = 0.0;
  int pairs = 0;
  int line;
  int tone;

  for (line = 0; line < cwk_ch.lines; line++) {
    if (!(lines & (1u << line))) {
      continue;
    }
    for (tone = 0; tone < cwk_ch.tones; tone++) {
      sum += pow(10.0, cwk_chan_residual_db(source, line, tone) / 10.0);
      pairs++;
    }
  }
  return pairs == 0 ? 0.0 : 10.0 * log10(sum / (double)pairs);
}

double cwk_chan_line_residual_db(int source, int line) {
  double sum = 0.0;
  int tone;

  if (line < 0 || line >= cwk_ch.lines) {
    return 0.0;
  }
  for (tone = 0; tone < cwk_ch.tones; tone++) {
    sum += pow(10.0, cwk_chan_residual_db(source, line, tone) / 10.0);
  }
  return 10.0 * log10(sum / (double)cwk_ch.tones);
}

/* ============================================================================
 * Double-precision sign-LMS run
 * ============================================================================ */

void cwk_chan_dbl_config_from_model(void) {
  int line;
  int group;

  for (line = 0; line < CWK_LINES; line++) {
    cwk_ch.step_exp[line] =
        (int)((cwk_m.step_exp[line / 4] >> (8 * (line % 4))) & 0x1Fu);
  }
  cwk_ch.batch_shift = (int)(cwk_m.update_ctrl & 0xFu);
  cwk_ch.leak_shift = (int)((cwk_m.update_ctrl >> 8) & 0xFu);
  cwk_ch.clip_track = (int)cwk_m.clip_track;
  cwk_ch.clip_join = (int)cwk_m.clip_join;
  cwk_ch.gate = cwk_m.gate;
  cwk_ch.feq_track = cwk_m.feq_track_en;
  cwk_ch.feq_mu_shift = (int)((cwk_m.update_ctrl >> CWK_VCE_FEQ_MU_SHIFT_SHIFT) &
                              CWK_VCE_UPDATE_SHIFT_MASK);
  for (group = 0; group < CWK_CHAN_GROUPS; group++) {
    cwk_ch.scales[group] =
        (uint8_t)cwk_tone_scale(group * CWK_TONES_PER_SCALE);
  }
  cwk_chan_set_pilot((int)cwk_m.pilot_seed, (int)cwk_m.pilot_shift,
                     (int)cwk_m.sync_log2);
}

static void cwk_chan_gate_restart(void) {
  int line;

  for (line = 0; line < CWK_LINES; line++) {
    cwk_ch.gate_avg[line] = 0;
    cwk_ch.gate_seed_min[line] = 0.0;
    cwk_ch.gate_seed_count[line] = 0;
    cwk_ch.gate_seeded[line] = 0;
    cwk_ch.gate_run[line] = 0;
  }
}

void cwk_chan_dbl_reset(int start) {
  size_t cells = (size_t)cwk_ch.tones * CWK_LINES * CWK_LINES;
  int tone;
  int row;
  int column;

  memset(cwk_ch.coef, 0, cells * sizeof(cwk_cplx_t));
  memset(cwk_ch.join_sum, 0, cells * sizeof(cwk_cplx_t));
  memset(cwk_ch.join_record, 0, sizeof cwk_ch.join_record);
  cwk_ch.batch_running = 0;
  cwk_ch.batch_passes = 0;
  memcpy(cwk_ch.feq_double, cwk_ch.feq_exact,
         (size_t)cwk_ch.tones * CWK_LINES * sizeof(cwk_cplx_t));
  memset(cwk_ch.power_valid, 0, sizeof cwk_ch.power_valid);
  cwk_chan_gate_restart();
  cwk_ch.gate_prev_valid = 0;

  for (tone = 0; tone < cwk_ch.tones; tone++) {
    if (start == CWK_CHAN_IDEAL) {
      cwk_chan_zero_forcing(tone, 0, &cwk_ch.coef[cwk_chan_index(tone, 0, 0)]);
      continue;
    }
    if (start != CWK_CHAN_DESIGN) {
      continue;
    }
    for (row = 0; row < cwk_ch.lines; row++) {
      for (column = 0; column < cwk_ch.lines; column++) {
        if (row != column) {
          cwk_ch.coef[cwk_chan_index(tone, row, column)] =
              cwk_chan_image_coef(CWK_CHAN_DESIGN, tone, row, column);
        }
      }
    }
  }
}

static int cwk_chan_log2_ceil(int value) {
  int bits = 0;

  while ((1 << bits) < value) {
    bits++;
  }
  return bits;
}

static cwk_cplx_t cwk_chan_saturate(cwk_cplx_t value, int scale) {
  double unit = ldexp(1.0, -(15 + scale));
  double re = creal(value);
  double im = cimag(value);

  re = re > 32767.0 * unit ? 32767.0 * unit : (re < -32768.0 * unit ? -32768.0 * unit : re);
  im = im > 32767.0 * unit ? 32767.0 * unit : (im < -32768.0 * unit ? -32768.0 * unit : im);
  return re + I * im;
}

/* Quarter-step log of a floating-point energy, as the monitor takes it */
static int cwk_chan_gate_log(double energy) {
  if (energy < 1.0) {
    return 0;
  }
  if (energy >= 18446744073709549568.0) {
    return cwk_gate_log(~0ull);
  }
  return cwk_gate_log((uint64_t)energy);
}

/* Impulse gate on the run's own energies, with the rule of the model */
static uint16_t cwk_chan_gate(uint16_t rows) {
  int margin = (int)(cwk_ch.gate & CWK_VCE_GATE_MARGIN_MASK);
  int persist = (int)((cwk_ch.gate >> CWK_VCE_GATE_PERSIST_SHIFT) &
                      CWK_VCE_GATE_PERSIST_MASK);
  uint16_t accepted = 0;
  int line;

  for (line = 0; line < cwk_ch.lines; line++) {
    double energy = cwk_ch.energy[line];
    int level = 8 * cwk_chan_gate_log(energy);

    if (!(rows & (1u << line))) {
      continue;
    }
    if (!cwk_ch.gate_seeded[line]) {
      if (cwk_ch.gate_seed_count[line] == 0 ||
          energy < cwk_ch.gate_seed_min[line]) {
        cwk_ch.gate_seed_min[line] = energy;
      }
      if (++cwk_ch.gate_seed_count[line] == 3) {
        cwk_ch.gate_avg[line] = 8 * cwk_chan_gate_log(cwk_ch.gate_seed_min[line]);
        cwk_ch.gate_seeded[line] = 1;
        cwk_ch.gate_run[line] = 0;
      }
      continue;
    }
    if (level > cwk_ch.gate_avg[line] + 8 * margin) {
      if (++cwk_ch.gate_run[line] >= persist) {
        cwk_ch.gate_avg[line] = level;
        cwk_ch.gate_run[line] = 0;
      } else {
        cwk_ch.gate_avg[line] += margin;
      }
      continue;
    }
    cwk_ch.gate_run[line] = 0;
    cwk_ch.gate_avg[line] +=
        (int)cwk_floor_shift(level - cwk_ch.gate_avg[line], 3);
    accepted |= (uint16_t)(1u << line);
  }
  return accepted;
}

/* Tracking, FEQ tracking and the joining estimator of one accepted sync
   symbol, on the stored errors */
static void cwk_chan_dbl_update(int walsh, uint16_t eff, uint16_t join,
                                uint16_t accepted) {
  uint16_t rows = eff | join;
  uint16_t contributing = 0;
  uint16_t completing = 0;
  uint16_t partial = 0;
  int completes = join != 0;
  int tone;
  int row;
  int column;

  /* rows of the joining estimator, and whether the batch completes */
  for (row = 0; join != 0 && row < cwk_ch.lines; row++) {
    uint16_t record = cwk_ch.join_record[row];

    if ((accepted & rows & (1u << row)) && !(record & (1u << walsh))) {
      contributing |= (uint16_t)(1u << row);
      record |= (uint16_t)(1u << walsh);
      completing |= record == 0xFFFFu ? (uint16_t)(1u << row) : 0u;
    }
    if ((rows & (1u << row)) && record != 0xFFFFu) {
      completes = 0;
    }
  }

  /* The run starts a pass only for accepted rows, so a pass that the clear
     set alone starts in the model is not counted here. */
  if (join != 0 && accepted != 0 && ++cwk_ch.batch_passes >= CWK_BATCH_PASSES) {
    completes = 1;
  }
  for (row = 0; completes && row < cwk_ch.lines; row++) {
    uint16_t record = cwk_ch.join_record[row];

    if (contributing & (1u << row)) {
      record |= (uint16_t)(1u << walsh);
    }
    if (record != 0xFFFFu) {
      partial |= (uint16_t)(1u << row);
    }
  }

  for (row = 0; row < cwk_ch.lines; row++) {
    double power = cwk_ch.power[row] >= 4294967295.0 ? 4294967295.0
                                                      : floor(cwk_ch.power[row]);
    int exponent = 1 - cwk_ch.step_exp[row] - cwk_lead((uint32_t)power) / 2 -
                   (join != 0 ? cwk_ch.batch_shift : 0);
    int tracked = (accepted & eff & (1u << row)) != 0;

    for (tone = 0; tone < cwk_ch.tones; tone++) {
      cwk_cplx_t error = cwk_ch.residual_error[tone * CWK_LINES + row];
      cwk_cplx_t clipped = cwk_chan_clip(error, cwk_ch.clip_track);

      for (column = 0; column < cwk_ch.lines; column++) {
        size_t index = cwk_chan_index(tone, row, column);
        int sign = cwk_walsh(column, walsh);
        int joining_entry = (join & (1u << row)) || (join & (1u << column));

        if (column == row) {
          continue;
        }
        if (tracked && (eff & (1u << column))) {
          cwk_cplx_t next = cwk_ch.coef[index];

          if (cwk_ch.leak_shift > 0) {
            next -= ldexp(1.0, -cwk_ch.leak_shift) * next;
          }
          next -= ldexp((double)sign, exponent) * clipped;
          cwk_ch.coef[index] = cwk_chan_saturate(next, cwk_chan_scale(tone));
        }
        if ((contributing & (1u << row)) && joining_entry) {
          cwk_ch.join_sum[index] += (double)sign * error;
          if (completing & (1u << row)) {
            cwk_ch.coef[index] = cwk_chan_saturate(
                -ldexp(1.0, -(5 + cwk_ch.pilot_shift)) * cwk_ch.join_sum[index],
                cwk_chan_scale(tone));
            cwk_ch.join_sum[index] = 0.0;
          }
        }
        if ((partial & (1u << row)) && joining_entry) {
          cwk_ch.coef[index] = 0.0;
          cwk_ch.join_sum[index] = 0.0;
        }
      }

      /* F <- F - F w_i(k) r_i 2^-(PILOT_SHIFT + 1 + FEQ_MU_SHIFT) */
      if (cwk_ch.feq_track && tracked) {
        cwk_cplx_t *feq = &cwk_ch.feq_double[tone * CWK_LINES + row];

        *feq -= *feq * (double)cwk_walsh(row, walsh) * error *
                ldexp(1.0, -(cwk_ch.pilot_shift + 1 + cwk_ch.feq_mu_shift));
      }
    }
  }
  for (row = 0; row < cwk_ch.lines; row++) {
    if (contributing & (1u << row)) {
      cwk_ch.join_record[row] |= (uint16_t)(1u << walsh);
    }
  }
}

/* Rows and columns of lines that left a batch, as the next pass clears them */
void cwk_chan_dbl_clear(int line_mask) {
  int tone;
  int row;
  int column;

  for (tone = 0; cwk_ch.ready && tone < cwk_ch.tones; tone++) {
    for (row = 0; row < cwk_ch.lines; row++) {
      for (column = 0; column < cwk_ch.lines; column++) {
        if (row != column &&
            ((line_mask >> row) & 1 || (line_mask >> column) & 1)) {
          cwk_ch.coef[cwk_chan_index(tone, row, column)] = 0.0;
          cwk_ch.join_sum[cwk_chan_index(tone, row, column)] = 0.0;
        }
      }
    }
  }
  for (row = 0; row < cwk_ch.lines; row++) {
    if ((line_mask >> row) & 1) {
      cwk_ch.join_record[row] = 0;
    }
  }
}

/* Rank-one downdate that takes line L out of the active set A, exact but
   for the saturation limits of the coefficient format */
void cwk_chan_dbl_fold(int line, int active_mask) {
  uint16_t active = (uint16_t)(active_mask & ((1 << cwk_ch.lines) - 1));
  int tone;
  int row;
  int column;

  if (!cwk_ch.ready || line < 0 || line >= cwk_ch.lines) {
    return;
  }
  active &= (uint16_t)~(1u << line);
  for (tone = 0; tone < cwk_ch.tones; tone++) {
    for (row = 0; row < cwk_ch.lines; row++) {
      cwk_cplx_t through = cwk_ch.coef[cwk_chan_index(tone, row, line)];

      if (!(active & (1u << row))) {
        continue;
      }
      for (column = 0; column < cwk_ch.lines; column++) {
        size_t index = cwk_chan_index(tone, row, column);

        if (column == row || !(active & (1u << column))) {
          continue;
        }
        cwk_ch.coef[index] = cwk_chan_saturate(
            cwk_ch.coef[index] -
                through * cwk_ch.coef[cwk_chan_index(tone, line, column)],
            cwk_chan_scale(tone));
      }
    }
  }
}

/* One sync symbol: errors, power estimate, verdict and the update of every
   tone; returns the accepted rows */
int cwk_chan_dbl_sync(int symbol, int effective, int joining, int overrun) {
  uint16_t eff = (uint16_t)(effective & ((1 << cwk_ch.lines) - 1));
  uint16_t join = (uint16_t)(joining & ((1 << cwk_ch.lines) - 1));
  uint16_t rows = eff | join;
  uint16_t accepted;
  double amplitude = ldexp(1.0, cwk_ch.pilot_shift);
  double clip = join != 0 ? cwk_ch.clip_join : cwk_ch.clip_track;
  double output_power[CWK_LINES];
  int walsh = (symbol >> cwk_ch.sync_log2) & 0xF;
  int shift = cwk_chan_log2_ceil(cwk_ch.tones);
  int tone;
  int row;
  int column;

  if (!cwk_ch.ready) {
    return 0;
  }
  memset(output_power, 0, sizeof output_power);
  memset(cwk_ch.energy, 0, sizeof cwk_ch.energy);

  /* error former */
  for (tone = 0; tone < cwk_ch.tones; tone++) {
    cwk_cplx_t x[CWK_LINES];
    cwk_cplx_t z[CWK_LINES];
    cwk_cplx_t q = (double)cwk_ch.q_re[tone] + I * (double)cwk_ch.q_im[tone];

    cwk_chan_received(symbol, tone, 1, walsh, x);
    for (row = 0; row < cwk_ch.lines; row++) {
      z[row] = x[row] * cwk_ch.feq_double[tone * CWK_LINES + row];
    }
    for (row = 0; row < cwk_ch.lines; row++) {
      cwk_cplx_t y = z[row];
      cwk_cplx_t error;

      if (eff & (1u << row)) {
        for (column = 0; column < cwk_ch.lines; column++) {
          if (column != row && (eff & (1u << column))) {
            y += cwk_ch.coef[cwk_chan_index(tone, row, column)] * z[column];
          }
        }
      }
      error = y - amplitude * cwk_walsh(row, walsh) * q;
      cwk_ch.energy[row] += cwk_chan_norm(error);
      output_power[row] += cwk_chan_norm(y);
      cwk_ch.residual_error[tone * CWK_LINES + row] =
          cwk_chan_clip(error * conj(q), clip);
    }
  }

  /* power estimate */
  for (row = 0; row < cwk_ch.lines; row++) {
    double mean = ldexp(output_power[row], -shift);

    if (!(rows & (1u << row))) {
      continue;
    }
    cwk_ch.power[row] = cwk_ch.power_valid[row]
                            ? cwk_ch.power[row] + (mean - cwk_ch.power[row]) / 8.0
                            : mean;
    cwk_ch.power_valid[row] = 1;
  }

  /* verdict */
  if (!cwk_ch.gate_prev_valid || eff != cwk_ch.gate_prev_effective ||
      join != cwk_ch.gate_prev_joining) {
    cwk_chan_gate_restart();
  }
  cwk_ch.gate_prev_valid = 1;
  cwk_ch.gate_prev_effective = eff;
  cwk_ch.gate_prev_joining = join;
  if (join != 0 && !cwk_ch.batch_running) {
    memset(cwk_ch.join_record, 0, sizeof cwk_ch.join_record);
    cwk_ch.batch_passes = 0;
    memset(cwk_ch.join_sum, 0,
           (size_t)cwk_ch.tones * CWK_LINES * CWK_LINES * sizeof(cwk_cplx_t));
  }
  cwk_ch.batch_running = join != 0;
  if (overrun) {
    return 0;
  }
  accepted = cwk_chan_gate(rows);
  cwk_chan_dbl_update(walsh, eff, join, accepted);
  return accepted;
}

int cwk_chan_dbl_tap(int line, int tone) {
  if (!cwk_ch.ready || line < 0 || line >= cwk_ch.lines || tone < 0 ||
      tone >= cwk_ch.tones) {
    return 0;
  }
  return (int)cwk_chan_tap_word(cwk_ch.feq_double[tone * CWK_LINES + line]);
}

int cwk_chan_dbl_coef(int i, int j, int tone, int scale) {
  if (!cwk_ch.ready || i < 0 || i >= cwk_ch.lines || j < 0 ||
      j >= cwk_ch.lines || tone < 0 || tone >= cwk_ch.tones) {
    return 0;
  }
  return (int)cwk_chan_coef_word(cwk_ch.coef[cwk_chan_index(tone, i, j)],
                                 scale & 7);
}

double cwk_chan_dbl_power(int line) {
  if (line < 0 || line >= CWK_LINES) {
    return 0.0;
  }
  return cwk_ch.power[line];
}

double cwk_chan_dbl_energy_db(int line) {
  if (line < 0 || line >= cwk_ch.lines || cwk_ch.energy[line] <= 0.0) {
    return -300.0;
  }
  return 10.0 * log10(cwk_ch.energy[line] /
                      ((double)cwk_ch.tones * cwk_chan_reference_power()));
}
