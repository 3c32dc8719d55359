/* ============================================================================
 * cwk_vce_model_update.c : error former, monitor and update pass
 * ============================================================================ */

#include "cwk_vce_model_int.h"

#include <string.h>

/* ============================================================================
 * Pilots
 * ============================================================================ */

static int cwk_lfsr_step(uint32_t *state) {
  uint32_t bit = ((*state >> 22) ^ (*state >> 17)) & 1u;

  *state = ((*state << 1) | bit) & 0x7FFFFFu;
  return (int)bit;
}

/* Two steps a tone: real sign, then imaginary sign */
void cwk_lfsr_pilot(uint32_t *state, int *q_re, int *q_im) {
  *q_re = cwk_lfsr_step(state) ? -1 : 1;
  *q_im = cwk_lfsr_step(state) ? -1 : 1;
}

/* ============================================================================
 * Error former
 * ============================================================================ */

void cwk_sync_tone(cwk_sym_t *sym, int tone, int group, const int32_t *y_re,
                   const int32_t *y_im) {
  uint32_t word[CWK_WORD_U32] = {0, 0, 0, 0};
  int64_t amplitude = (int64_t)1 << sym->pilot_shift;
  int lane;

  while (sym->lfsr_tone < tone) {
    cwk_lfsr_pilot(&sym->lfsr, &sym->q_re, &sym->q_im);
    sym->lfsr_tone++;
  }

  for (lane = 0; lane < CWK_LANES; lane++) {
    int line = 4 * group + lane;
    int64_t pilot_re;
    int64_t pilot_im;
    int64_t error_re;
    int64_t error_im;
    int64_t r_re;
    int64_t r_im;

    if (line >= cwk_m.num_lines) {
      continue;
    }
    pilot_re = amplitude * cwk_walsh(line, sym->walsh) * sym->q_re;
    pilot_im = amplitude * cwk_walsh(line, sym->walsh) * sym->q_im;
    error_re = y_re[lane] - pilot_re;
    error_im = y_im[lane] - pilot_im;
    sym->energy[line] += (uint64_t)(error_re * error_re + error_im * error_im);
    sym->power[line] +=
        (uint64_t)((int64_t)y_re[lane] * y_re[lane] +
                   (int64_t)y_im[lane] * y_im[lane]);

    /* remove the common pilot pattern, then clip */
    r_re = cwk_clip(error_re * sym->q_re + error_im * sym->q_im, sym->clip);
    r_im = cwk_clip(error_im * sym->q_re - error_re * sym->q_im, sym->clip);
    cwk_word_set(word, lane, (int)r_re, (int)r_im);
  }

  if (!sym->overrun) {
    memcpy(&cwk_m.error_buf[((uint32_t)tone * 4u + (uint32_t)group) *
                            CWK_WORD_U32],
           word, sizeof word);
  }
}

/* ============================================================================
 * Monitor
 * ============================================================================ */

static int cwk_log2_ceil(int value) {
  int bits = 0;

  while ((1 << bits) < value) {
    bits++;
  }
  return bits;
}

void cwk_symbol_end(cwk_sym_t *sym) {
  uint16_t rows = sym->effective | sym->joining;
  uint16_t accepted = 0;
  int shift = cwk_log2_ceil(sym->tone_count);
  int line;

  if (!sym->sync || sym->malformed) {
    if (sym->pass_predicted) {
      cwk_core_error("pass predicted for symbol %d without a verdict",
                     sym->symbol);
    }
    sym->used = 0;
    return;
  }

  for (line = 0; line < cwk_m.num_lines; line++) {
    uint64_t energy = sym->energy[line] >> 16;

    cwk_m.energy_last[line] =
        energy > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)energy;
  }

  /* power estimate */
  for (line = 0; line < cwk_m.num_lines; line++) {
    int64_t mean;
    int64_t estimate;

    if (!(rows & (1u << line))) {
      continue;
    }
    mean = (int64_t)(sym->power[line] >> shift);
    if (!cwk_m.power_valid[line]) {
      estimate = mean;
      cwk_m.power_valid[line] = 1;
    } else {
      estimate = (int64_t)cwk_m.power_est[line] +
                 cwk_floor_shift(mean - (int64_t)cwk_m.power_est[line], 3);
    }
    if (estimate < 0) {
      estimate = 0;
    }
    if (estimate > 0xFFFFFFFFll) {
      estimate = 0xFFFFFFFFll;
    }
    cwk_m.power_est[line] = (uint32_t)estimate;
  }

  /* verdict */
  if (!sym->overrun) {
    accepted = rows;
  }
  for (line = 0; line < cwk_m.num_lines; line++) {
    if (accepted & (1u << line)) {
      cwk_m.accepted_count[line]++;
    }
  }
  if (accepted != 0) {
    if (!sym->pass_predicted) {
      cwk_core_error("pass of symbol %d was not predicted", sym->symbol);
    }
    cwk_pass_run(sym, accepted);
  } else if (sym->pass_predicted) {
    cwk_core_error("pass of symbol %d predicted, no row accepted",
                   sym->symbol);
  }
  sym->used = 0;
}

/* ============================================================================
 * Update pass
 * ============================================================================ */

int cwk_core_pass_done(void) {
  if (!cwk_m.pass_pending) {
    cwk_core_error("pass end reported with no pass pending");
    return -1;
  }
  cwk_m.pass_pending = 0;
  cwk_m.epoch++;
  cwk_m.pass_count++;
  cwk_m.event_status |= CWK_VCE_EVENT_EPOCH;
  return 0;
}

static int64_t cwk_step(int64_t u, int shift) {
  if (shift >= 0) {
    return u * ((int64_t)1 << shift);
  }
  return cwk_round(u, -shift);
}

void cwk_pass_run(cwk_sym_t *sym, uint16_t accepted) {
  cwk_image_t *image = cwk_image_new(sym->epoch + 1, sym->epoch);
  uint16_t effective = sym->effective;
  int tone;
  int i;
  int j;

  if (image == NULL) {
    return;
  }

  for (tone = 0; tone < sym->tone_count; tone++) {
    int scale = sym->scales[tone / CWK_TONES_PER_SCALE];
    uint32_t *coef =
        &image->coef[(uint32_t)tone * (uint32_t)cwk_m.coef_stride * CWK_WORD_U32];

    for (i = 0; i < cwk_m.num_lines; i++) {
      const uint32_t *error_word;
      int r_re;
      int r_im;
      int shift;

      if (!(accepted & effective & (1u << i))) {
        continue;
      }
      error_word =
          &cwk_m.error_buf[((uint32_t)tone * 4u + (uint32_t)(i / 4)) *
                           CWK_WORD_U32];
      cwk_word_get(error_word, i % 4, &r_re, &r_im);
      r_re = (int)cwk_clip(r_re, sym->clip_track);
      r_im = (int)cwk_clip(r_im, sym->clip_track);
      shift = 16 + scale - (int)sym->step_exp[i] -
              cwk_lead(cwk_m.power_est[i]) / 2 -
              (sym->batch ? sym->batch_shift : 0);

      for (j = 0; j < cwk_m.num_lines; j++) {
        uint32_t *word;
        int c_re;
        int c_im;
        int64_t delta_re;
        int64_t delta_im;
        int64_t next_re;
        int64_t next_im;

        if (j == i || !(effective & (1u << j))) {
          continue;
        }
        word = &coef[(uint32_t)cwk_m.pair_word[i][j] * CWK_WORD_U32];
        cwk_word_get(word, i % 4, &c_re, &c_im);
        delta_re = cwk_step((int64_t)cwk_walsh(j, sym->walsh) * r_re, shift);
        delta_im = cwk_step((int64_t)cwk_walsh(j, sym->walsh) * r_im, shift);
        next_re = c_re - delta_re;
        next_im = c_im - delta_im;
        if (sym->leak_shift > 0) {
          next_re -= cwk_floor_shift(c_re, sym->leak_shift);
          next_im -= cwk_floor_shift(c_im, sym->leak_shift);
        }
        cwk_word_set(word, i % 4, (int)cwk_sat(next_re, 16, NULL),
                     (int)cwk_sat(next_im, 16, NULL));
      }
    }
  }
}
