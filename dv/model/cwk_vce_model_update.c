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

/* Quarter steps of log2: four times the leading-one position plus the two
   bits below it */
int cwk_gate_log(uint64_t energy) {
  int position = 0;
  uint64_t rest = energy;

  if (energy == 0) {
    return 0;
  }
  while (rest > 1) {
    rest >>= 1;
    position++;
  }
  if (position < 2) {
    return 4 * position;
  }
  return 4 * position + (int)((energy >> (position - 2)) & 3u);
}

void cwk_gate_reset(void) {
  int line;

  for (line = 0; line < CWK_LINES; line++) {
    cwk_m.gate_avg[line] = 0;
    cwk_m.gate_seed_min[line] = 0;
    cwk_m.gate_seed_count[line] = 0;
    cwk_m.gate_seeded[line] = 0;
    cwk_m.gate_run[line] = 0;
  }
}

/* Every average restarts when the latched sets change */
static void cwk_gate_sets(const cwk_sym_t *sym) {
  if (!cwk_m.gate_prev_valid || sym->effective != cwk_m.gate_prev_effective ||
      sym->joining != cwk_m.gate_prev_joining) {
    cwk_gate_reset();
  }
  cwk_m.gate_prev_valid = 1;
  cwk_m.gate_prev_effective = sym->effective;
  cwk_m.gate_prev_joining = sym->joining;
}

/* Impulse gate of one well-formed sync symbol without overrun */
static uint16_t cwk_gate(const cwk_sym_t *sym, uint16_t rows) {
  int margin = (int)((cwk_m.gate >> CWK_VCE_GATE_MARGIN_SHIFT) &
                     CWK_VCE_GATE_MARGIN_MASK);
  int persist = (int)((cwk_m.gate >> CWK_VCE_GATE_PERSIST_SHIFT) &
                      CWK_VCE_GATE_PERSIST_MASK);
  uint16_t accepted = 0;
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    uint64_t energy = sym->energy[line];

    if (!(rows & (1u << line))) {
      continue;
    }

    /* seeding: the lowest of the first three energies */
    if (!cwk_m.gate_seeded[line]) {
      if (cwk_m.gate_seed_count[line] == 0 ||
          energy < cwk_m.gate_seed_min[line]) {
        cwk_m.gate_seed_min[line] = energy;
      }
      cwk_m.gate_seed_count[line]++;
      if (cwk_m.gate_seed_count[line] == 3) {
        cwk_m.gate_avg[line] = cwk_m.gate_seed_min[line];
        cwk_m.gate_seeded[line] = 1;
        cwk_m.gate_run[line] = 0;
      }
      continue;
    }

    if (cwk_gate_log(energy) > cwk_gate_log(cwk_m.gate_avg[line]) + margin) {
      cwk_m.gated_count[line]++;
      cwk_m.gate_run[line]++;
      if (cwk_m.gate_run[line] >= persist) {
        cwk_m.gate_avg[line] = energy;
        cwk_m.gate_run[line] = 0;
      }
      continue;
    }

    cwk_m.gate_run[line] = 0;
    accepted |= (uint16_t)(1u << line);
    cwk_m.gate_avg[line] = (uint64_t)((int64_t)cwk_m.gate_avg[line] +
                                      cwk_floor_shift((int64_t)energy -
                                                      (int64_t)cwk_m.gate_avg[line],
                                                      3));
  }
  return accepted;
}

/* Statistics, power estimate, verdict and pass of a well-formed sync symbol */
static void cwk_monitor_sync(cwk_sym_t *sym) {
  uint16_t rows = sym->effective | sym->joining;
  int shift = cwk_log2_ceil(sym->tone_count);
  int line;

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
  if (sym->overrun) {
    return;
  }
  sym->accepted = cwk_gate(sym, rows);
  for (line = 0; line < cwk_m.num_lines; line++) {
    if (sym->accepted & (1u << line)) {
      cwk_m.accepted_count[line]++;
    }
  }
  if (sym->accepted != 0) {
    cwk_m.pass_pending = 1;
    cwk_m.pass_tones = sym->tone_count;
    cwk_pass_run(sym, sym->accepted);
  }
}

/* Collapse findings as the symbol's last beat is pushed */
static void cwk_collapse_find(cwk_sym_t *sym) {
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    uint16_t bit = (uint16_t)(1u << line);

    if (!(sym->collapse_counted & bit)) {
      continue;
    }
    if (4 * sym->collapse_low[line] < sym->tone_count) {
      continue;
    }
    if (cwk_m.line_state[line] == CWK_VCE_LINE_ACTIVE) {
      cwk_m.line_state[line] = CWK_VCE_LINE_FROZEN;
      cwk_m.event_status |= CWK_VCE_EVENT_LEAVE_DISORDER;
      cwk_m.collapse_pending |= bit;
      sym->collapse_found |= bit;
    }
  }
}

void cwk_symbol_pushed(cwk_sym_t *sym) {
  size_t slot;

  cwk_collapse_find(sym);
  if (!sym->sync || sym->malformed) {
    return;
  }
  cwk_gate_sets(sym);
  if (!sym->formed_at_push) {
    return;
  }

  /* an overrun sync symbol updates P_i as it leaves, so it must be gone */
  for (slot = 0; slot < cwk_m.sym_cap; slot++) {
    cwk_sym_t *earlier = &cwk_m.syms[slot];

    if (earlier->used && earlier != sym && earlier->sync &&
        earlier->overrun && !earlier->malformed) {
      cwk_core_error("sync symbol %d ended before sync symbol %d left",
                     sym->symbol, earlier->symbol);
    }
  }
  cwk_monitor_sync(sym);
}

/* The symbol's last expected beat has left */
void cwk_symbol_end(cwk_sym_t *sym) {
  int line;

  for (line = 0; line < CWK_LINES; line++) {
    uint16_t bit = (uint16_t)(1u << line);
    int found = 4 * sym->collapse_seen[line] >= sym->tone_count;

    if (!(sym->collapse_counted & bit)) {
      cwk_m.collapse_count[line] = 0;
      continue;
    }
    cwk_m.collapse_count[line] = (uint32_t)sym->collapse_seen[line];
    if (found != (4 * sym->collapse_low[line] >= sym->tone_count)) {
      cwk_core_error("collapse of line %d in symbol %d depended on the epoch "
                     "tags",
                     line, sym->symbol);
    }
  }
  cwk_m.collapse_pending &= (uint16_t)~sym->collapse_found;

  if (sym->sync && !sym->malformed && !sym->formed_at_push) {
    cwk_monitor_sync(sym);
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
