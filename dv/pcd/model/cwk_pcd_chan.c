/* ============================================================================
 * cwk_pcd_chan.c : double-precision downstream channel and receivers
 * ============================================================================ */

#include "cwk_pcd_chan.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define CHAN_LINES     16
#define CHAN_LANES     4
#define CHAN_GRID      64
#define CHAN_COEF_FRAC 15
#define CHAN_MAX_SCALE 7
#define CHAN_TARGET_DB 45.0
#define CHAN_PI        3.14159265358979323846

/* ============================================================================
 * Complex helpers
 * ============================================================================ */
typedef struct {
  double re;
  double im;
} cplx;

static cplx cx(double re, double im) {
  cplx z;
  z.re = re;
  z.im = im;
  return z;
}

static cplx cx_add(cplx a, cplx b) { return cx(a.re + b.re, a.im + b.im); }
static cplx cx_sub(cplx a, cplx b) { return cx(a.re - b.re, a.im - b.im); }
static cplx cx_conj(cplx a) { return cx(a.re, -a.im); }
static double cx_abs2(cplx a) { return a.re * a.re + a.im * a.im; }
static cplx cx_scale(cplx a, double s) { return cx(a.re * s, a.im * s); }

static cplx cx_mul(cplx a, cplx b) {
  return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static cplx cx_div(cplx a, cplx b) {
  double d = cx_abs2(b);
  return cx((a.re * b.re + a.im * b.im) / d, (a.im * b.re - a.re * b.im) / d);
}

static cplx cx_polar(double mag, double phase) { return cx(mag * cos(phase), mag * sin(phase)); }

/* ============================================================================
 * Channel state
 * ============================================================================ */
struct pcd_chan {
  int lines;
  int tones;
  int groups;
  int fb_words;
  int ff_words;
  unsigned long long rng;

  /* per tone, matrices row-major [tone][row][column] */
  cplx *h;           /* channel, receiver i from transmitter j */
  int *order;        /* line of order position k */
  cplx *b_exact;     /* B in order positions */
  cplx *p_exact;     /* P in line coordinates */
  cplx *feq;         /* per line: y times feq gives v plus the feedback sum */
  short *b_re;       /* quantized B parts in order positions */
  short *b_im;
  short *p_re;       /* quantized P parts in line coordinates */
  short *p_im;
  int *scale_b;
  int *scale_p;
  unsigned char *code;

  /* last points and accumulated figures per (tone, line) */
  short *u_re;
  short *u_im;
  double *signal;
  double *residual;
  double *residual_ref;
  int *symbols;
};

static size_t mat_at(int tone, int row, int col) {
  return ((size_t)tone * CHAN_LINES + (size_t)row) * CHAN_LINES + (size_t)col;
}

static size_t vec_at(int tone, int line) { return (size_t)tone * CHAN_LINES + (size_t)line; }

/* ============================================================================
 * Random numbers
 * ============================================================================ */
static unsigned long long rng_next(pcd_chan *c) {
  unsigned long long z;
  c->rng += 0x9E3779B97F4A7C15ULL;
  z = c->rng;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static double rng_uniform(pcd_chan *c, double low, double high) {
  return low + (high - low) * ((double)(rng_next(c) >> 11) / 9007199254740992.0);
}

static int rng_int(pcd_chan *c, int low, int high) {
  return low + (int)(rng_next(c) % (unsigned long long)(high - low + 1));
}

/* ============================================================================
 * Modulo and quantization
 * ============================================================================ */
static int bits_re(int code) { return (code + 1) / 2; }
static int bits_im(int code) { return code / 2; }

static double wrap_range(double value, double half) {
  return value - 2.0 * half * floor((value + half) / (2.0 * half));
}

static cplx modulo(cplx z, int code) {
  if (code < 2) return z;
  return cx(wrap_range(z.re, (double)(CHAN_GRID << bits_re(code))),
            wrap_range(z.im, (double)(CHAN_GRID << bits_im(code))));
}

static short sat16(double value) {
  if (value > 32767.0) return 32767;
  if (value < -32768.0) return -32768;
  return (short)value;
}

/* The finest scale that holds the largest part, so the smallest range. */
static int pick_scale(double largest) {
  int scale;
  for (scale = CHAN_MAX_SCALE; scale > 0; scale--) {
    if (floor(largest * ldexp(1.0, CHAN_COEF_FRAC + scale) + 0.5) <= 32767.0) break;
  }
  return scale;
}

static short quantize(double part, int scale) {
  return sat16(floor(part * ldexp(1.0, CHAN_COEF_FRAC + scale) + 0.5));
}

/* ============================================================================
 * Channel of one tone
 * ============================================================================ */
typedef struct {
  double gain;
  double gain_slope;
  double phase;
  double delay;
} direct_t;

typedef struct {
  double level_db;
  double ripple_db;
  double ripple_cycles;
  double ripple_phase;
  double phase;
  double delay;
} coupling_t;

/* Gains and couplings vary slowly over the band: level ripples of a few dB and
   linear phase, so neighbouring tones see nearly the same matrix. */
static void draw_paths(pcd_chan *c, direct_t *direct, coupling_t *coupling, double lo_db,
                       double hi_db) {
  int i;
  int j;
  for (i = 0; i < c->lines; i++) {
    direct[i].gain = rng_uniform(c, 0.4, 1.0);
    direct[i].gain_slope = rng_uniform(c, -0.3, 0.0);
    direct[i].phase = rng_uniform(c, 0.0, 2.0 * CHAN_PI);
    direct[i].delay = rng_uniform(c, 2.0, 12.0);
    for (j = 0; j < c->lines; j++) {
      coupling_t *p = &coupling[i * CHAN_LINES + j];
      p->level_db = rng_uniform(c, lo_db, hi_db);
      p->ripple_db = rng_uniform(c, 0.0, 3.0);
      p->ripple_cycles = rng_uniform(c, 0.5, 3.0);
      p->ripple_phase = rng_uniform(c, 0.0, 2.0 * CHAN_PI);
      p->phase = rng_uniform(c, 0.0, 2.0 * CHAN_PI);
      p->delay = rng_uniform(c, 1.0, 12.0);
    }
  }
}

/* The tones of a channel are spread evenly over the band, so tone t sits at
   the fraction t / tones of it whatever the tone count. */
static void make_tone_channel(pcd_chan *c, int tone, const direct_t *direct,
                              const coupling_t *coupling, double lo_db, double hi_db) {
  double f = (double)tone / (double)(c->tones > 1 ? c->tones : 1);
  int i;
  int j;
  for (i = 0; i < CHAN_LINES; i++) {
    for (j = 0; j < CHAN_LINES; j++) {
      c->h[mat_at(tone, i, j)] = cx(0.0, 0.0);
    }
  }
  for (i = 0; i < c->lines; i++) {
    cplx hii = cx_polar(direct[i].gain * (1.0 + direct[i].gain_slope * f),
                        direct[i].phase - 2.0 * CHAN_PI * direct[i].delay * f);
    c->h[mat_at(tone, i, i)] = hii;
    for (j = 0; j < c->lines; j++) {
      const coupling_t *p = &coupling[i * CHAN_LINES + j];
      double level;
      if (j == i) continue;
      level = p->level_db +
              p->ripple_db * sin(2.0 * CHAN_PI * p->ripple_cycles * f + p->ripple_phase);
      if (level > hi_db) level = hi_db;
      if (level < lo_db) level = lo_db;
      c->h[mat_at(tone, i, j)] =
          cx_mul(hii, cx_polar(pow(10.0, level / 20.0),
                               p->phase - 2.0 * CHAN_PI * p->delay * f));
    }
  }
}

/* ============================================================================
 * Precoder of one tone
 * ============================================================================ */
/* The permuted channel is factored as Hp = L Q by a QR decomposition of its
   conjugate transpose, A = Hp^H = Q' R, so L = R^H and the transmit vector is
   Q' times v / diag(Q'). Receiver k then sees (L_kk / q_k) times v_k plus the
   earlier rows with B_km = L_km q_k / (L_kk q_m). */
static void make_tone_precoder(pcd_chan *c, int tone) {
  cplx a[CHAN_LINES][CHAN_LINES];
  cplx r[CHAN_LINES][CHAN_LINES];
  cplx q[CHAN_LINES];
  int *order = &c->order[vec_at(tone, 0)];
  int n = c->lines;
  double largest;
  int k;
  int m;
  int i;
  int pass;

  /* order: a random permutation per tone */
  for (k = 0; k < CHAN_LINES; k++) order[k] = k;
  for (k = n - 1; k > 0; k--) {
    int pick = rng_int(c, 0, k);
    int swap = order[k];
    order[k] = order[pick];
    order[pick] = swap;
  }

  /* A = Hp^H, column m of A is row m of Hp conjugated */
  for (k = 0; k < n; k++) {
    for (m = 0; m < n; m++) {
      a[k][m] = cx_conj(c->h[mat_at(tone, order[m], order[k])]);
      r[k][m] = cx(0.0, 0.0);
    }
  }

  /* modified Gram-Schmidt, two passes */
  for (m = 0; m < n; m++) {
    double norm = 0.0;
    for (pass = 0; pass < 2; pass++) {
      for (k = 0; k < m; k++) {
        cplx dot = cx(0.0, 0.0);
        for (i = 0; i < n; i++) dot = cx_add(dot, cx_mul(cx_conj(a[i][k]), a[i][m]));
        r[k][m] = cx_add(r[k][m], dot);
        for (i = 0; i < n; i++) a[i][m] = cx_sub(a[i][m], cx_mul(dot, a[i][k]));
      }
    }
    for (i = 0; i < n; i++) norm += cx_abs2(a[i][m]);
    norm = sqrt(norm);
    r[m][m] = cx(norm, 0.0);
    for (i = 0; i < n; i++) a[i][m] = cx_scale(a[i][m], 1.0 / norm);
  }
  for (k = 0; k < n; k++) q[k] = a[k][k];

  /* B in order positions, P in line coordinates, FEQ per line */
  for (k = 0; k < CHAN_LINES; k++) {
    for (m = 0; m < CHAN_LINES; m++) {
      c->b_exact[mat_at(tone, k, m)] = cx(0.0, 0.0);
      c->p_exact[mat_at(tone, k, m)] = cx(0.0, 0.0);
    }
  }
  for (k = 0; k < n; k++) {
    double lkk = r[k][k].re;
    for (m = 0; m < k; m++) {
      cplx lkm = cx_conj(r[m][k]);
      c->b_exact[mat_at(tone, k, m)] = cx_div(cx_mul(lkm, q[k]), cx_mul(cx(lkk, 0.0), q[m]));
    }
    for (m = 0; m < n; m++) {
      c->p_exact[mat_at(tone, order[k], order[m])] = cx_div(a[k][m], q[m]);
    }
    c->feq[vec_at(tone, order[k])] = cx_div(q[k], cx(lkk, 0.0));
  }

  /* quantization with one scale for B and one for P */
  largest = 0.0;
  for (k = 0; k < n; k++) {
    for (m = 0; m < k; m++) {
      cplx b = c->b_exact[mat_at(tone, k, m)];
      if (fabs(b.re) > largest) largest = fabs(b.re);
      if (fabs(b.im) > largest) largest = fabs(b.im);
    }
  }
  c->scale_b[tone] = pick_scale(largest);
  largest = 0.0;
  for (i = 0; i < n; i++) {
    for (m = 0; m < n; m++) {
      cplx p = c->p_exact[mat_at(tone, i, m)];
      if (i == m) continue;
      if (fabs(p.re) > largest) largest = fabs(p.re);
      if (fabs(p.im) > largest) largest = fabs(p.im);
    }
  }
  c->scale_p[tone] = pick_scale(largest);
  for (k = 0; k < CHAN_LINES; k++) {
    for (m = 0; m < CHAN_LINES; m++) {
      size_t at = mat_at(tone, k, m);
      int is_b = k < n && m < k;
      int is_p = k < n && m < n && k != m;
      c->b_re[at] = is_b ? quantize(c->b_exact[at].re, c->scale_b[tone]) : 0;
      c->b_im[at] = is_b ? quantize(c->b_exact[at].im, c->scale_b[tone]) : 0;
      c->p_re[at] = is_p ? quantize(c->p_exact[at].re, c->scale_p[tone]) : 0;
      c->p_im[at] = is_p ? quantize(c->p_exact[at].im, c->scale_p[tone]) : 0;
    }
  }
}

/* ============================================================================
 * Construction
 * ============================================================================ */
pcd_chan *pcd_chan_new(int num_lines, int tones, unsigned seed, double fext_lo_db,
                       double fext_hi_db) {
  pcd_chan *c;
  direct_t direct[CHAN_LINES];
  coupling_t *coupling;
  size_t mats;
  size_t vecs;
  int t;
  int i;

  if (num_lines < 1 || num_lines > CHAN_LINES || tones < 1) return NULL;
  if (fext_lo_db > fext_hi_db) {
    double swap = fext_lo_db;
    fext_lo_db = fext_hi_db;
    fext_hi_db = swap;
  }
  c = (pcd_chan *)calloc(1, sizeof(pcd_chan));
  if (c == NULL) return NULL;
  c->lines = num_lines;
  c->tones = tones;
  c->groups = (num_lines + CHAN_LANES - 1) / CHAN_LANES;
  c->fb_words = 1;
  for (i = 1; i < num_lines; i++) c->fb_words += (i + CHAN_LANES - 1) / CHAN_LANES;
  c->ff_words = c->groups * (CHAN_LANES * c->groups - 1);
  c->rng = 0x243F6A8885A308D3ULL ^ ((unsigned long long)seed << 17) ^ seed;

  mats = (size_t)tones * CHAN_LINES * CHAN_LINES;
  vecs = (size_t)tones * CHAN_LINES;
  c->h = (cplx *)calloc(mats, sizeof(cplx));
  c->b_exact = (cplx *)calloc(mats, sizeof(cplx));
  c->p_exact = (cplx *)calloc(mats, sizeof(cplx));
  c->b_re = (short *)calloc(mats, sizeof(short));
  c->b_im = (short *)calloc(mats, sizeof(short));
  c->p_re = (short *)calloc(mats, sizeof(short));
  c->p_im = (short *)calloc(mats, sizeof(short));
  c->order = (int *)calloc(vecs, sizeof(int));
  c->feq = (cplx *)calloc(vecs, sizeof(cplx));
  c->code = (unsigned char *)calloc(vecs, 1);
  c->u_re = (short *)calloc(vecs, sizeof(short));
  c->u_im = (short *)calloc(vecs, sizeof(short));
  c->signal = (double *)calloc(vecs, sizeof(double));
  c->residual = (double *)calloc(vecs, sizeof(double));
  c->residual_ref = (double *)calloc(vecs, sizeof(double));
  c->scale_b = (int *)calloc((size_t)tones, sizeof(int));
  c->scale_p = (int *)calloc((size_t)tones, sizeof(int));
  c->symbols = (int *)calloc((size_t)tones, sizeof(int));
  coupling = (coupling_t *)calloc(CHAN_LINES * CHAN_LINES, sizeof(coupling_t));
  if (!c->h || !c->b_exact || !c->p_exact || !c->b_re || !c->b_im || !c->p_re || !c->p_im ||
      !c->order || !c->feq || !c->code || !c->u_re || !c->u_im || !c->signal || !c->residual ||
      !c->residual_ref || !c->scale_b || !c->scale_p || !c->symbols || !coupling) {
    free(coupling);
    pcd_chan_free(c);
    return NULL;
  }

  draw_paths(c, direct, coupling, fext_lo_db, fext_hi_db);
  for (t = 0; t < tones; t++) {
    make_tone_channel(c, t, direct, coupling, fext_lo_db, fext_hi_db);
    make_tone_precoder(c, t);
    for (i = 0; i < num_lines; i++) c->code[vec_at(t, i)] = (unsigned char)rng_int(c, 2, 15);
  }
  free(coupling);
  return c;
}

void pcd_chan_free(pcd_chan *c) {
  if (c == NULL) return;
  free(c->h);
  free(c->b_exact);
  free(c->p_exact);
  free(c->b_re);
  free(c->b_im);
  free(c->p_re);
  free(c->p_im);
  free(c->order);
  free(c->feq);
  free(c->code);
  free(c->u_re);
  free(c->u_im);
  free(c->signal);
  free(c->residual);
  free(c->residual_ref);
  free(c->scale_b);
  free(c->scale_p);
  free(c->symbols);
  free(c);
}

/* ============================================================================
 * Coefficient packet
 * ============================================================================ */
static unsigned pack_parts(short re, short im) {
  return (unsigned)(unsigned short)re | ((unsigned)(unsigned short)im << 16);
}

int pcd_chan_packet(pcd_chan *c, int tone, unsigned tag, unsigned words[][4]) {
  int n = c->lines;
  int g = c->groups;
  int cycles = CHAN_LANES * g - 1;
  int beat = 0;
  int k;
  int j;
  int lane;
  int w;

  /* header: order, tag, scales, tone */
  memset(words[0], 0, sizeof(words[0]));
  for (k = 0; k < CHAN_LINES; k++) {
    unsigned line = (unsigned)(k < n ? c->order[vec_at(tone, k)] : k);
    words[0][k / 8] |= line << (4 * (k % 8));
  }
  words[0][2] = (tag & 0xFFu) | ((unsigned)c->scale_b[tone] << 8) |
                ((unsigned)c->scale_p[tone] << 12) | (((unsigned)tone & 0xFFFFu) << 16);
  beat++;

  /* B rows 1 to L-1, a row never shares a word */
  for (k = 1; k < n; k++) {
    for (j = 0; j < (k + CHAN_LANES - 1) / CHAN_LANES; j++) {
      for (lane = 0; lane < CHAN_LANES; lane++) {
        int m = CHAN_LANES * j + lane;
        size_t at = mat_at(tone, k, m);
        words[beat][lane] = (m < k) ? pack_parts(c->b_re[at], c->b_im[at]) : 0u;
      }
      beat++;
    }
  }

  /* P in the feedforward lane schedule */
  for (w = 0; w < c->ff_words; w++) {
    int b = w / cycles;
    int cyc = w % cycles;
    for (lane = 0; lane < CHAN_LANES; lane++) {
      int d = CHAN_LANES * b + lane;
      int p = (cyc < d) ? cyc : cyc + 1;
      int out = CHAN_LANES * (p / CHAN_LANES) + lane;
      int in = CHAN_LANES * b + (p % CHAN_LANES);
      size_t at = mat_at(tone, out < CHAN_LINES ? out : 0, in < CHAN_LINES ? in : 0);
      words[beat][lane] = (out < n && in < n) ? pack_parts(c->p_re[at], c->p_im[at]) : 0u;
    }
    beat++;
  }
  return beat;
}

/* ============================================================================
 * Points
 * ============================================================================ */
static short grid_point(pcd_chan *c, int bits) {
  int half = 1 << bits;
  return (short)((2 * rng_int(c, 0, half - 1) + 1) * CHAN_GRID - half * CHAN_GRID);
}

void pcd_chan_points(pcd_chan *c, int tone, short u_re[16], short u_im[16],
                     unsigned char code[16]) {
  int i;
  for (i = 0; i < CHAN_LINES; i++) {
    if (i < c->lines) {
      int b = c->code[vec_at(tone, i)];
      u_re[i] = grid_point(c, bits_re(b));
      u_im[i] = grid_point(c, bits_im(b));
      code[i] = (unsigned char)b;
    } else {
      u_re[i] = 0;
      u_im[i] = 0;
      code[i] = 0;
    }
    c->u_re[vec_at(tone, i)] = u_re[i];
    c->u_im[vec_at(tone, i)] = u_im[i];
  }
}

/* ============================================================================
 * Precoders and receivers
 * ============================================================================ */
/* Double-precision precoder of the last points, with the quantized or the
   exact coefficients, and its output rounded to the port's 16 bits or not. */
static void precode_double(const pcd_chan *c, int tone, int quantized, int round_output,
                           cplx x[CHAN_LINES]) {
  cplx v[CHAN_LINES];
  double unit_b = ldexp(1.0, -(CHAN_COEF_FRAC + c->scale_b[tone]));
  double unit_p = ldexp(1.0, -(CHAN_COEF_FRAC + c->scale_p[tone]));
  int n = c->lines;
  int k;
  int m;
  int i;

  for (i = 0; i < CHAN_LINES; i++) {
    v[i] = cx(0.0, 0.0);
    x[i] = cx(0.0, 0.0);
  }
  for (k = 0; k < n; k++) {
    int line = c->order[vec_at(tone, k)];
    cplx w = cx(c->u_re[vec_at(tone, line)], c->u_im[vec_at(tone, line)]);
    for (m = 0; m < k; m++) {
      size_t at = mat_at(tone, k, m);
      cplx b = quantized ? cx(c->b_re[at] * unit_b, c->b_im[at] * unit_b) : c->b_exact[at];
      w = cx_sub(w, cx_mul(b, v[c->order[vec_at(tone, m)]]));
    }
    v[line] = modulo(w, c->code[vec_at(tone, line)]);
  }
  for (i = 0; i < n; i++) {
    cplx sum = v[i];
    for (m = 0; m < n; m++) {
      size_t at = mat_at(tone, i, m);
      cplx p;
      if (m == i) continue;
      p = quantized ? cx(c->p_re[at] * unit_p, c->p_im[at] * unit_p) : c->p_exact[at];
      sum = cx_add(sum, cx_mul(p, v[m]));
    }
    if (round_output) {
      sum = cx(sat16(nearbyint(sum.re)), sat16(nearbyint(sum.im)));
    }
    x[i] = sum;
  }
}

/* Channel, FEQ and modulo of every receiver; the error against the points. */
static void receive(const pcd_chan *c, int tone, const cplx x[CHAN_LINES],
                    cplx error[CHAN_LINES]) {
  int n = c->lines;
  int i;
  int j;
  for (i = 0; i < CHAN_LINES; i++) error[i] = cx(0.0, 0.0);
  for (i = 0; i < n; i++) {
    cplx y = cx(0.0, 0.0);
    cplx u = cx(c->u_re[vec_at(tone, i)], c->u_im[vec_at(tone, i)]);
    for (j = 0; j < n; j++) y = cx_add(y, cx_mul(c->h[mat_at(tone, i, j)], x[j]));
    y = modulo(cx_mul(y, c->feq[vec_at(tone, i)]), c->code[vec_at(tone, i)]);
    error[i] = cx_sub(y, u);
  }
}

void pcd_chan_receive(pcd_chan *c, int tone, const short x_re[16], const short x_im[16]) {
  cplx x[CHAN_LINES];
  cplx error[CHAN_LINES];
  int i;

  for (i = 0; i < CHAN_LINES; i++) x[i] = cx(x_re[i], x_im[i]);
  receive(c, tone, x, error);
  for (i = 0; i < c->lines; i++) {
    size_t at = vec_at(tone, i);
    c->residual[at] += cx_abs2(error[i]);
    c->signal[at] += cx_abs2(cx(c->u_re[at], c->u_im[at]));
  }

  precode_double(c, tone, 1, 1, x);
  receive(c, tone, x, error);
  for (i = 0; i < c->lines; i++) c->residual_ref[vec_at(tone, i)] += cx_abs2(error[i]);
  c->symbols[tone]++;
}

/* ============================================================================
 * Figures
 * ============================================================================ */
static int compare_double(const void *a, const void *b) {
  double x = *(const double *)a;
  double y = *(const double *)b;
  return (x > y) - (x < y);
}

/* The 95th percentile is the nearest-rank value, the smallest excess that at
   least 95 % of the pairs do not exceed. */
void pcd_chan_result(const pcd_chan *c, double *pairs_at_45db, double *excess_db_mean,
                     double *excess_db_p95, double *excess_db_worst) {
  double *excess = (double *)malloc((size_t)c->tones * CHAN_LINES * sizeof(double));
  int pairs = 0;
  int good = 0;
  double excess_sum = 0.0;
  int t;
  int i;

  *pairs_at_45db = 0.0;
  *excess_db_mean = 0.0;
  *excess_db_p95 = 0.0;
  *excess_db_worst = 0.0;
  if (excess == NULL) return;
  for (t = 0; t < c->tones; t++) {
    if (c->symbols[t] == 0) continue;
    for (i = 0; i < c->lines; i++) {
      size_t at = vec_at(t, i);
      double floor_power = c->signal[at] * 1e-30;
      excess[pairs] = 10.0 * log10((c->residual[at] + floor_power) /
                                   (c->residual_ref[at] + floor_power));
      if (c->residual[at] * pow(10.0, CHAN_TARGET_DB / 10.0) <= c->signal[at]) good++;
      excess_sum += excess[pairs];
      pairs++;
    }
  }
  if (pairs > 0) {
    int rank = (95 * pairs + 99) / 100;
    qsort(excess, (size_t)pairs, sizeof(double), compare_double);
    *pairs_at_45db = (double)good / (double)pairs;
    *excess_db_mean = excess_sum / (double)pairs;
    *excess_db_p95 = excess[rank - 1];
    *excess_db_worst = excess[pairs - 1];
  }
  free(excess);
}
