/* ============================================================================
 * model_accuracy.c : full-band accuracy of the bit-accurate model
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cwk_pcd_chan.h"
#include "cwk_pcd_model.h"
#include "cwk_pcd_model_int.h"

#define RUN_LINES      16
#define RUN_TONES      2048
#define RUN_SYMBOLS    8
#define RUN_FEXT_LO_DB (-45.0)
#define RUN_FEXT_HI_DB (-25.0)
#define LIMIT_PAIRS    0.95
#define LIMIT_EXCESS   1.0

static int failures;

static void fail(const char *what) {
  printf("ERROR %s\n", what);
  failures++;
}

/* ============================================================================
 * Sets and symbols through the model's streams
 * ============================================================================ */
static void load_sets(pcd_chan *channel) {
  static unsigned words[PCD_MAX_PKT + 8][4];
  int tone;

  for (tone = 0; tone < RUN_TONES; tone++) {
    int beats = pcd_chan_packet(channel, tone, (unsigned)(tone % 255 + 1), words);
    int verdict = PCD_PKT_MORE;
    int beat;

    for (beat = 0; beat < beats; beat++) {
      verdict = pcd_model_coef_beat((const svBitVecVal *)words[beat], beat == beats - 1);
    }
    if (verdict != PCD_PKT_ACCEPTED) {
      char what[80];
      snprintf(what, sizeof what, "model refused the packet of tone %d", tone);
      fail(what);
    }
  }
  pcd_model_commits_done();
}

/* One symbol of every tone, each tone's outputs handed to the channel as the
   model completes it. */
static void run_symbol(pcd_chan *channel, int symbol) {
  int groups = (RUN_LINES + PCD_LANES - 1) / PCD_LANES;
  int tone;

  for (tone = 0; tone < RUN_TONES; tone++) {
    short u_re[PCD_MAX_LINES];
    short u_im[PCD_MAX_LINES];
    short x_re[PCD_MAX_LINES];
    short x_im[PCD_MAX_LINES];
    unsigned char code[PCD_MAX_LINES];
    int group;

    pcd_chan_points(channel, tone, u_re, u_im, code);
    for (group = 0; group < groups; group++) {
      uint32_t data[PCD_WORD_U32];
      uint32_t user[2] = {0u, 0u};
      uint32_t codes = 0u;
      int lane;

      for (lane = 0; lane < PCD_LANES; lane++) {
        int line = PCD_LANES * group + lane;
        data[lane] = ((uint32_t)(uint16_t)u_im[line] << 16) | (uint16_t)u_re[line];
        codes |= (uint32_t)(code[line] & 0xFu) << (4 * lane);
      }

      /* symbol [15:0], line_valid [32:17], tone [43:33], group [45:44],
         codes [61:46] */
      user[0] = (uint32_t)symbol & 0xFFFFu;
      user[0] |= 0xFFFFu << 17;
      user[1] = 1u;
      user[1] |= ((uint32_t)tone & 0x7FFu) << 1;
      user[1] |= (uint32_t)group << 12;
      user[1] |= codes << 14;
      pcd_model_data_beat(data, user, tone == RUN_TONES - 1 && group == groups - 1);
    }

    for (group = 0; group < groups; group++) {
      uint32_t data[PCD_WORD_U32];
      uint32_t user[2];
      int last;
      int lane;

      if (pcd_model_pop_beat(data, user, &last) != PCD_POP_BEAT || (user[1] >> 14) & 1u) {
        char what[80];
        snprintf(what, sizeof what, "tone %d of symbol %d left the model unprecoded", tone,
                 symbol);
        fail(what);
        return;
      }
      for (lane = 0; lane < PCD_LANES; lane++) {
        int line = PCD_LANES * group + lane;
        x_re[line] = (short)(int16_t)(data[lane] & 0xFFFFu);
        x_im[line] = (short)(int16_t)(data[lane] >> 16);
      }
    }
    pcd_chan_receive(channel, tone, x_re, x_im);
  }
}

/* ============================================================================
 * Run
 * ============================================================================ */
int main(int argc, char **argv) {
  unsigned seed = argc > 1 ? (unsigned)strtoul(argv[1], NULL, 0) : 1u;
  pcd_chan *channel;
  double pairs;
  double excess_mean;
  double excess_p95;
  double excess_worst;
  int symbol;

  printf("model accuracy: %d lines, %d tones, %d symbols, seed %u\n", RUN_LINES, RUN_TONES,
         RUN_SYMBOLS, seed);
  channel = pcd_chan_new(RUN_LINES, RUN_TONES, seed, RUN_FEXT_LO_DB, RUN_FEXT_HI_DB);
  if (channel == NULL) {
    fail("channel library refused the channel");
    return 1;
  }

  pcd_model_init(RUN_LINES, RUN_TONES);
  pcd_model_fill_done();
  if (pcd_model_apb_write(PCD_REG_LINE_ENABLE, 0xFFFF, 0xF) != PCD_APB_OK) {
    fail("LINE_ENABLE refused");
  }
  load_sets(channel);
  for (symbol = 0; symbol < RUN_SYMBOLS && failures == 0; symbol++) {
    run_symbol(channel, symbol);
  }
  if (pcd_model_error_count() != 0) fail(pcd_model_last_error());

  pcd_chan_result(channel, &pairs, &excess_mean, &excess_p95, &excess_worst);
  printf("RESULT model_accuracy_pairs_at_45db_percent %.2f\n", 100.0 * pairs);
  printf("RESULT model_accuracy_excess_db_mean %.3f\n", excess_mean);
  printf("RESULT model_accuracy_excess_db_p95 %.3f\n", excess_p95);
  printf("RESULT model_accuracy_excess_db_worst %.3f\n", excess_worst);
  if (pairs < LIMIT_PAIRS) fail("under 95 % of pairs at 45 dB");
  if (excess_mean > LIMIT_EXCESS) fail("mean excess over the double-precision precoder above 1 dB");
  if (excess_p95 > LIMIT_EXCESS) {
    fail("95th percentile of the excess over the double-precision precoder above 1 dB");
  }
  pcd_chan_free(channel);
  printf("%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
