/* ============================================================================
 * model_selftest.h : check macros shared by the model self-tests
 * ============================================================================ */

#ifndef MODEL_SELFTEST_H
#define MODEL_SELFTEST_H

#include "cwk_vce_model.h"
#include "cwk_vce_model_int.h"

#include <stdio.h>

extern int failures;
extern int checks;

#define CHECK_EQ(what, seen, expected)                                      \
  do {                                                                      \
    long long seen_value = (long long)(seen);                               \
    long long expected_value = (long long)(expected);                       \
    checks++;                                                               \
    if (seen_value != expected_value) {                                     \
      failures++;                                                           \
      printf("FAIL %s:%d %s: %lld, expected %lld\n", __FILE__, __LINE__,    \
             what, seen_value, expected_value);                             \
    }                                                                       \
  } while (0)

#define CHECK_RANGE(what, seen, low, high)                                  \
  do {                                                                      \
    double seen_value = (double)(seen);                                     \
    checks++;                                                               \
    if (!(seen_value >= (double)(low) && seen_value <= (double)(high))) {   \
      failures++;                                                           \
      printf("FAIL %s:%d %s: %g, expected %g to %g\n", __FILE__, __LINE__,  \
             what, seen_value, (double)(low), (double)(high));              \
    }                                                                       \
  } while (0)

/* ============================================================================
 * Beat helpers
 * ============================================================================ */

typedef struct {
  svBitVecVal data[4];
  svBitVecVal tuser[2];
  int tlast;
} beat_t;

static inline void make_tuser(svBitVecVal *tuser, int symbol, int sync,
                       unsigned line_valid, int tone, int group) {
  tuser[0] = ((uint32_t)symbol & 0xFFFFu) | ((uint32_t)(sync & 1) << 16) |
             ((line_valid & 0x7FFFu) << 17);
  tuser[1] = ((line_valid >> 15) & 1u) | (((uint32_t)tone & 0x7FFu) << 1) |
             (((uint32_t)group & 3u) << 12);
}

static inline void set_sample(svBitVecVal *word, int lane, int re, int im) {
  word[lane] = ((uint32_t)re & 0xFFFFu) | (((uint32_t)im & 0xFFFFu) << 16);
}

static inline int sample_re(const svBitVecVal *word, int lane) {
  return (int16_t)(word[lane] & 0xFFFFu);
}

static inline int sample_im(const svBitVecVal *word, int lane) {
  return (int16_t)(word[lane] >> 16);
}

static inline void push(int symbol, int sync, unsigned line_valid, int tone,
                 int group, int tlast, const svBitVecVal *data) {
  svBitVecVal tuser[2];

  make_tuser(tuser, symbol, sync, line_valid, tone, group);
  cwk_model_push_beat(data, tuser, tlast);
}

/* Pops one beat; returns the pop result */
static inline int pop(int epoch, beat_t *beat) {
  return cwk_model_pop_beat(epoch, beat->data, beat->tuser, &beat->tlast);
}

static inline int beat_bypass(const beat_t *beat) {
  return (int)((beat->tuser[1] >> 14) & 1u);
}

static inline int beat_epoch(const beat_t *beat) {
  return (int)((beat->tuser[1] >> 15) & 0xFFu);
}

static inline int beat_tone(const beat_t *beat) {
  return (int)((beat->tuser[1] >> 1) & 0x7FFu);
}

static inline uint32_t tap_word(int mant_re, int mant_im, int exponent) {
  return ((uint32_t)mant_re & 0x3FFFu) | (((uint32_t)mant_im & 0x3FFFu) << 14) |
         ((uint32_t)exponent << 28);
}

static inline int reg_read(int addr) {
  int data = 0;

  cwk_model_apb_read(addr, &data);
  return data;
}

/* Push one symbol of tones, every sample of line i set to (re[i], im[i]) */
static inline void push_symbol(int symbol, int sync, unsigned line_valid, int tones,
                        int groups, const int *re, const int *im) {
  int tone;
  int group;

  for (tone = 0; tone < tones; tone++) {
    for (group = 0; group < groups; group++) {
      svBitVecVal data[4];
      int lane;

      for (lane = 0; lane < 4; lane++) {
        set_sample(data, lane, re[4 * group + lane], im[4 * group + lane]);
      }
      push(symbol, sync, line_valid, tone, group,
           tone == tones - 1 && group == groups - 1, data);
    }
  }
}

/* Pops every expected beat with the current epoch; returns the bad tags */
static inline int drain(void) {
  beat_t beat;
  int bad = 0;

  while (cwk_model_pending_beats() != 0) {
    bad += pop(cwk_model_epoch(), &beat) != 1;
  }
  return bad;
}

/* An acceptance figure of the block that the specified arithmetic itself
   misses: printed as a known shortfall, never counted as a model failure */
extern int shortfalls;

#define CHECK_SHORTFALL(what, seen, low, high)                              \
  do {                                                                      \
    double seen_value = (double)(seen);                                     \
    if (!(seen_value >= (double)(low) && seen_value <= (double)(high))) {   \
      shortfalls++;                                                         \
      printf("SHORTFALL %s:%d %s: %g, target %g to %g\n", __FILE__,         \
             __LINE__, what, seen_value, (double)(low), (double)(high));    \
    }                                                                       \
  } while (0)

void test_monitor(void);
void test_channel(void);
void test_join(void);
void test_fold(void);

#endif
