/* ============================================================================
 * chan_selftest.c : self-test of the double-precision channel library
 * ============================================================================ */

/* The library is included whole so the test can reach its exact precoder. */
#include "cwk_pcd_chan.c"

#include <stdio.h>

#define TEST_MAX_BEATS  128
#define CHAN_BAND_TONES 2048

static int failures;

static void check(int ok, const char *what) {
  printf("%s %s\n", ok ? "ok  " : "FAIL", what);
  if (!ok) failures++;
}

/* ============================================================================
 * Fixed-point precoder from the packet words
 * ============================================================================ */
static long long round_even(long long value, int shift) {
  long long quotient = value >> shift;
  long long remainder = value - (quotient << shift);
  long long half = 1LL << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) quotient++;
  return quotient;
}

static long long wrap_bits(long long value, int width) {
  long long span = 1LL << width;
  long long low = value & (span - 1);
  return (low >= span / 2) ? low - span : low;
}

static long long sat_bits(long long value, int width) {
  long long top = (1LL << (width - 1)) - 1;
  if (value > top) return top;
  if (value < -top - 1) return -top - 1;
  return value;
}

static long long part(unsigned word, int high) {
  return (long long)(short)(unsigned short)(high ? word >> 16 : word & 0xFFFFu);
}

/* Every line effective and no tone linear, as in the accuracy run. */
static void block_precode(int lines, unsigned words[][4], const short u_re[16],
                          const short u_im[16], const unsigned char code[16], short x_re[16],
                          short x_im[16]) {
  int groups = (lines + 3) / 4;
  int cycles = 4 * groups - 1;
  int fb_words = 1;
  int order[16];
  int scale_b = (int)((words[0][2] >> 8) & 7u);
  int scale_p = (int)((words[0][2] >> 12) & 7u);
  long long v_re[16];
  long long v_im[16];
  long long p_re[16][16];
  long long p_im[16][16];
  int k;
  int m;
  int i;
  int w;

  for (k = 1; k < lines; k++) fb_words += (k + 3) / 4;
  for (k = 0; k < 16; k++) order[k] = (int)((words[0][k / 8] >> (4 * (k % 8))) & 15u);

  /* feedback rows */
  for (k = 0; k < lines; k++) {
    int line = order[k];
    int base = 1;
    long long s_re = 0;
    long long s_im = 0;
    long long w_re;
    long long w_im;
    for (m = 1; m < k; m++) base += (m + 3) / 4;
    for (m = 0; m < k; m++) {
      unsigned word = words[base + m / 4][m % 4];
      long long c_re = part(word, 0);
      long long c_im = part(word, 1);
      int other = order[m];
      s_re += c_re * v_re[other] - c_im * v_im[other];
      s_im += c_re * v_im[other] + c_im * v_re[other];
    }
    w_re = 4LL * u_re[line] - round_even(s_re, 15 + scale_b);
    w_im = 4LL * u_im[line] - round_even(s_im, 15 + scale_b);
    v_re[line] = wrap_bits(w_re, (code[line] + 1) / 2 + 9);
    v_im[line] = wrap_bits(w_im, code[line] / 2 + 9);
  }

  /* P from the lane schedule */
  memset(p_re, 0, sizeof(p_re));
  memset(p_im, 0, sizeof(p_im));
  for (w = 0; w < groups * cycles; w++) {
    int b = w / cycles;
    int cyc = w % cycles;
    int lane;
    for (lane = 0; lane < 4; lane++) {
      int d = 4 * b + lane;
      int p = (cyc < d) ? cyc : cyc + 1;
      int out = 4 * (p / 4) + lane;
      int in = 4 * b + p % 4;
      if (out >= lines || in >= lines) continue;
      p_re[out][in] = part(words[fb_words + w][lane], 0);
      p_im[out][in] = part(words[fb_words + w][lane], 1);
    }
  }

  /* feedforward outputs */
  for (i = 0; i < 16; i++) {
    long long a_re = 0;
    long long a_im = 0;
    if (i >= lines) {
      x_re[i] = 0;
      x_im[i] = 0;
      continue;
    }
    for (m = 0; m < lines; m++) {
      if (m == i) continue;
      a_re += p_re[i][m] * v_re[m] - p_im[i][m] * v_im[m];
      a_im += p_re[i][m] * v_im[m] + p_im[i][m] * v_re[m];
    }
    a_re += v_re[i] * (1LL << (15 + scale_p));
    a_im += v_im[i] * (1LL << (15 + scale_p));
    x_re[i] = (short)sat_bits(round_even(a_re, 17 + scale_p), 16);
    x_im[i] = (short)sat_bits(round_even(a_im, 17 + scale_p), 16);
  }
}

/* ============================================================================
 * Checks of one channel
 * ============================================================================ */
static void run_channel(int lines, int tones, int symbols, unsigned seed) {
  pcd_chan *c = pcd_chan_new(lines, tones, seed, -45.0, -25.0);
  unsigned words[TEST_MAX_BEATS][4];
  char what[200];
  double level_lo = 1e9;
  double level_hi = -1e9;
  double step_sum = 0.0;
  double step_worst = 0.0;
  long steps = 0;
  double exact_worst = -1e9;
  double snr_min[16];
  double snr_sum[16];
  int loading_pairs[16];
  int loading_good[16];
  double pairs;
  double excess_mean;
  double excess_p95;
  double excess_worst;
  int scale_count[2][8];
  int beats = 0;
  int t;
  int s;
  int i;
  int j;

  printf("channel: %d lines, %d tones, %d symbols, seed %u\n", lines, tones, symbols, seed);
  check(c != NULL, "channel built");
  if (c == NULL) return;

  /* FEXT levels and smoothness over tones */
  for (t = 0; t < tones; t++) {
    for (i = 0; i < lines; i++) {
      for (j = 0; j < lines; j++) {
        cplx ratio;
        double level;
        if (i == j) continue;
        ratio = cx_div(c->h[mat_at(t, i, j)], c->h[mat_at(t, i, i)]);
        level = 10.0 * log10(cx_abs2(ratio));
        if (level < level_lo) level_lo = level;
        if (level > level_hi) level_hi = level;
        if (t + 1 < tones) {
          cplx next = c->h[mat_at(t + 1, i, j)];
          double step = sqrt(cx_abs2(cx_sub(next, c->h[mat_at(t, i, j)])) /
                             cx_abs2(c->h[mat_at(t, i, j)]));
          step_sum += step;
          if (step > step_worst) step_worst = step;
          steps++;
        }
      }
    }
  }
  printf("  FEXT from %.2f to %.2f dB of the direct gain\n", level_lo, level_hi);
  check(lines < 2 || (level_lo >= -45.0 - 1e-9 && level_hi <= -25.0 + 1e-9),
        "FEXT within -45 to -25 dB");
  if (steps > 0 && tones == CHAN_BAND_TONES) {
    printf("  coupling change between neighbouring tones: mean %.4f, worst %.4f\n",
           step_sum / (double)steps, step_worst);
    check(step_sum / (double)steps < 0.1,
          "couplings correlated across neighbouring tones");
  } else if (steps > 0) {
    printf("  tones spread over the band, %d apart: smoothness is checked on the full band\n",
           CHAN_BAND_TONES / tones);
  }

  /* scales and packets */
  memset(scale_count, 0, sizeof(scale_count));
  for (t = 0; t < tones; t++) {
    scale_count[0][c->scale_b[t]]++;
    scale_count[1][c->scale_p[t]]++;
  }
  printf("  scale_b histogram:");
  for (s = 0; s < 8; s++) printf(" %d", scale_count[0][s]);
  printf("\n  scale_p histogram:");
  for (s = 0; s < 8; s++) printf(" %d", scale_count[1][s]);
  printf("\n");

  /* exact precoder and receivers */
  for (t = 0; t < tones; t++) {
    short u_re[16];
    short u_im[16];
    unsigned char code[16];
    cplx x[CHAN_LINES];
    cplx error[CHAN_LINES];
    for (s = 0; s < 2; s++) {
      pcd_chan_points(c, t, u_re, u_im, code);
      precode_double(c, t, 0, 0, x);
      receive(c, t, x, error);
      for (i = 0; i < lines; i++) {
        double ratio = 10.0 * log10((cx_abs2(error[i]) + 1e-300) /
                                    cx_abs2(cx(u_re[i], u_im[i])));
        if (ratio > exact_worst) exact_worst = ratio;
      }
    }
  }
  printf("  exact coefficients, unrounded output: worst residual %.1f dB\n", exact_worst);
  check(exact_worst < -200.0, "exact precoder leaves no residual");

  /* fixed-point precoder from the packets */
  for (t = 0; t < tones; t++) {
    beats = pcd_chan_packet(c, t, (unsigned)t & 0xFFu, words);
    for (s = 0; s < symbols; s++) {
      short u_re[16];
      short u_im[16];
      short x_re[16];
      short x_im[16];
      unsigned char code[16];
      pcd_chan_points(c, t, u_re, u_im, code);
      block_precode(lines, words, u_re, u_im, code, x_re, x_im);
      pcd_chan_receive(c, t, x_re, x_im);
    }
  }
  sprintf(what, "packet of %d beats", beats);
  check(beats == c->fb_words + c->ff_words, what);

  for (s = 0; s < 16; s++) {
    snr_min[s] = 1e9;
    snr_sum[s] = 0.0;
    loading_pairs[s] = 0;
    loading_good[s] = 0;
  }
  for (t = 0; t < tones; t++) {
    for (i = 0; i < lines; i++) {
      size_t at = vec_at(t, i);
      double snr = 10.0 * log10(c->signal[at] / (c->residual[at] + 1e-300));
      int b = c->code[at];
      if (snr < snr_min[b]) snr_min[b] = snr;
      snr_sum[b] += snr;
      loading_pairs[b]++;
      if (snr >= 45.0) loading_good[b]++;
    }
  }
  printf("  residual below the signal by bit loading (lowest, mean, pairs at 45 dB):\n");
  for (s = 2; s < 16; s++) {
    if (loading_pairs[s] == 0) continue;
    printf("    %2d bits %6.1f dB %6.1f dB %6.1f %%\n", s, snr_min[s],
           snr_sum[s] / loading_pairs[s], 100.0 * loading_good[s] / loading_pairs[s]);
  }

  pcd_chan_result(c, &pairs, &excess_mean, &excess_p95, &excess_worst);
  printf("  pairs at 45 dB: %.2f %%, excess over the double-precision precoder: mean %.3f dB, "
         "95th percentile %.3f dB, worst %.3f dB\n",
         100.0 * pairs, excess_mean, excess_p95, excess_worst);
  check(pairs >= 0.95, "at least 45 dB on 95 % of (line, tone) pairs");
  check(excess_mean <= 1.0, "mean excess within 1 dB of the double-precision precoder");
  pcd_chan_free(c);
}

int main(void) {
  run_channel(16, 2048, 8, 1);
  run_channel(16, 64, 64, 2);
  run_channel(8, 256, 16, 3);
  run_channel(4, 128, 16, 5);
  run_channel(2, 64, 32, 4);
  printf("%s: %d failed checks\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
