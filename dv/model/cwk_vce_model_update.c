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

/* Impulse gate of one well-formed sync symbol without overrun, with the
   average in 1/32 log2 steps */
static uint16_t cwk_gate(const cwk_sym_t *sym, uint16_t rows) {
  int margin = (int)((cwk_m.gate >> CWK_VCE_GATE_MARGIN_SHIFT) &
                     CWK_VCE_GATE_MARGIN_MASK);
  int persist = (int)((cwk_m.gate >> CWK_VCE_GATE_PERSIST_SHIFT) &
                      CWK_VCE_GATE_PERSIST_MASK);
  uint16_t accepted = 0;
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    uint64_t energy = sym->energy[line];
    int level = 8 * cwk_gate_log(energy);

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
        cwk_m.gate_avg[line] = 8 * cwk_gate_log(cwk_m.gate_seed_min[line]);
        cwk_m.gate_seeded[line] = 1;
        cwk_m.gate_run[line] = 0;
      }
      continue;
    }

    if (level > cwk_m.gate_avg[line] + 8 * margin) {
      cwk_m.gated_count[line]++;
      cwk_m.gate_run[line]++;
      if (cwk_m.gate_run[line] >= persist) {
        cwk_m.gate_avg[line] = level;
        cwk_m.gate_run[line] = 0;
      } else {
        cwk_m.gate_avg[line] += margin;
      }
      continue;
    }

    cwk_m.gate_run[line] = 0;
    accepted |= (uint16_t)(1u << line);
    cwk_m.gate_avg[line] +=
        (int)cwk_floor_shift(level - cwk_m.gate_avg[line], 3);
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

    cwk_m.energy_full[line] = sym->energy[line];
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
  cwk_pass_start(sym, sym->accepted);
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
      cwk_line_frozen(line);
      cwk_m.event_status |= CWK_VCE_EVENT_LEAVE_DISORDER;
      cwk_m.collapse_pending |= bit;
      sym->collapse_found |= bit;
    } else if (cwk_m.line_state[line] == CWK_VCE_LINE_JOINING) {
      cwk_line_departs(line);
      if (CWK_OPEN_DISORDER_EVENT_FOR_JOINING) {
        cwk_m.event_status |= CWK_VCE_EVENT_LEAVE_DISORDER;
      }
      cwk_m.collapse_pending |= bit;
      sym->collapse_found |= bit;
    }
  }
}

void cwk_symbol_pushed(cwk_sym_t *sym) {
  size_t slot;

  cwk_collapse_find(sym);
  if (!sym->sync) {
    return;
  }

  /* a malformed sync symbol starts only a clear of the clear set */
  if (sym->malformed) {
    if (!sym->overrun) {
      cwk_pass_start(sym, 0);
    }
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

  /* batch and cleared lines act at the next boundary */
  if (cwk_m.pass_completes) {
    cwk_m.batch_done = 1;
    cwk_m.pass_completes = 0;
  }
  cwk_m.clear_set &= (uint16_t)~cwk_m.pass_clear;
  cwk_m.activate_next |= (uint16_t)(cwk_m.clear_join & cwk_m.pass_clear);
  cwk_m.clear_join &= (uint16_t)~cwk_m.pass_clear;
  cwk_m.pass_clear = 0;
  cwk_m.fold_line = -1;
  cwk_m.fold_active = 0;
  return 0;
}

/* The pass ends with the write of word W-1 of its last tone, which follows
   the tone's word W-2 in the cycle before. A host write is a single word and
   never follows the commit burst it would have to interrupt. */
void cwk_core_port_write(int ram, uint32_t addr, const uint32_t *word) {
  uint32_t last;
  int burst;

  (void)word;
  if (ram != 0) {
    return;
  }
  if (cwk_m.pass_pending && cwk_m.pass_tones > 0) {
    last = (uint32_t)(cwk_m.pass_tones - 1) * (uint32_t)cwk_m.coef_stride +
           (uint32_t)cwk_m.coef_words - 1u;
    burst = cwk_m.port_coef_valid && cwk_m.port_coef_addr + 1u == addr &&
            cwk_m.port_coef_cycle + 1 == cwk_m.cycle;
    if (addr == last && burst) {
      if (cwk_m.fill_unconfirmed &&
          cwk_m.fill_target >= (uint32_t)cwk_m.pass_tones &&
          cwk_m.fill_from < (uint32_t)cwk_m.pass_tones) {
        cwk_core_error("pass end at cycle %lld not told from the zero fill",
                       (long long)cwk_m.cycle);
      }
      cwk_core_pass_done();
      cwk_m.pass_end_cycle = cwk_m.cycle;
    }
  }
  cwk_m.port_coef_valid = 1;
  cwk_m.port_coef_addr = addr;
  cwk_m.port_coef_cycle = cwk_m.cycle;
}

/* The counter step of a pass that has just ended is not placed to the cycle */
int cwk_pass_settling(void) {
  return cwk_m.pass_pending ||
         (cwk_m.clocked && cwk_m.cycle < cwk_m.pass_end_cycle + CWK_PASS_END_SETTLE);
}

static int64_t cwk_step(int64_t u, int shift) {
  if (shift >= 0) {
    return u * ((int64_t)1 << shift);
  }
  return cwk_round(u, -shift);
}

static uint32_t *cwk_entry(uint32_t *coef, int i, int j) {
  return &coef[(uint32_t)cwk_m.pair_word[i][j] * CWK_WORD_U32];
}

static void cwk_error_get(int tone, int line, int *re, int *im) {
  const uint32_t *word =
      &cwk_m.error_buf[((uint32_t)tone * 4u + (uint32_t)(line / 4)) *
                       CWK_WORD_U32];

  cwk_word_get(word, line % 4, re, im);
}

/* ============================================================================
 * Tracking step
 * ============================================================================ */

static void cwk_track_row(const cwk_sym_t *sym, uint32_t *coef, int tone,
                          int i) {
  int scale = sym->scales[tone / CWK_TONES_PER_SCALE];
  int r_re;
  int r_im;
  int shift;
  int j;

  cwk_error_get(tone, i, &r_re, &r_im);
  r_re = (int)cwk_clip(r_re, sym->clip_track);
  r_im = (int)cwk_clip(r_im, sym->clip_track);
  shift = 16 + scale - (int)sym->step_exp[i] -
          cwk_lead(cwk_m.power_est[i]) / 2 -
          (sym->batch ? sym->batch_shift : 0);

  for (j = 0; j < cwk_m.num_lines; j++) {
    uint32_t *word;
    int c_re;
    int c_im;
    int64_t next_re;
    int64_t next_im;

    if (j == i || !(sym->effective & (1u << j))) {
      continue;
    }
    word = cwk_entry(coef, i, j);
    cwk_word_get(word, i % 4, &c_re, &c_im);
    next_re = c_re - cwk_step((int64_t)cwk_walsh(j, sym->walsh) * r_re, shift);
    next_im = c_im - cwk_step((int64_t)cwk_walsh(j, sym->walsh) * r_im, shift);
    if (sym->leak_shift > 0) {
      next_re -= cwk_floor_shift(c_re, sym->leak_shift);
      next_im -= cwk_floor_shift(c_im, sym->leak_shift);
    }
    cwk_word_set(word, i % 4, (int)cwk_sat(next_re, 16, NULL),
                 (int)cwk_sat(next_im, 16, NULL));
  }
}

/* ============================================================================
 * Joining estimator
 * ============================================================================ */

/* Estimate of a completed sum: the negated sum in coefficient units */
static int cwk_join_estimate(int sum, int scale, int pilot_shift) {
  int shift = 10 + scale - pilot_shift;

  if (shift >= 0) {
    return (int)cwk_sat(-(int64_t)sum * ((int64_t)1 << shift), 16, NULL);
  }
  return (int)cwk_sat(cwk_round(-(int64_t)sum, -shift), 16, NULL);
}

/* Modular sums of row i's joining entries, or their estimates when the
   contribution completes the record */
static void cwk_join_row(const cwk_sym_t *sym, uint32_t *coef, int tone,
                         int i, int completing, int empty) {
  int scale = sym->scales[tone / CWK_TONES_PER_SCALE];
  int r_re;
  int r_im;
  int j;

  cwk_error_get(tone, i, &r_re, &r_im);
  for (j = 0; j < cwk_m.num_lines; j++) {
    uint32_t *word;
    int sum_re = 0;
    int sum_im = 0;
    int sign;

    if (j == i || !((sym->joining >> i) & 1u || (sym->joining >> j) & 1u)) {
      continue;
    }
    word = cwk_entry(coef, i, j);
    if (!empty) {
      cwk_word_get(word, i % 4, &sum_re, &sum_im);
    }
    sign = cwk_walsh(j, sym->walsh);
    sum_re = (int16_t)(uint16_t)(sum_re + sign * r_re);
    sum_im = (int16_t)(uint16_t)(sum_im + sign * r_im);
    if (completing) {
      sum_re = cwk_join_estimate(sum_re, scale, sym->pilot_shift);
      sum_im = cwk_join_estimate(sum_im, scale, sym->pilot_shift);
    }
    cwk_word_set(word, i % 4, sum_re, sum_im);
  }
}

/* ============================================================================
 * FEQ tracking
 * ============================================================================ */

static void cwk_feq_track(const cwk_sym_t *sym, uint32_t *taps, int tone,
                          int i) {
  uint32_t *word = &taps[((uint32_t)tone * 4u + (uint32_t)(i / 4)) *
                         CWK_WORD_U32];
  uint32_t tap = word[i % 4];
  int64_t mant_re = cwk_sext(tap, 14);
  int64_t mant_im = cwk_sext(tap >> 14, 14);
  int shift = sym->pilot_shift + 1 + sym->feq_mu_shift;
  int sign = cwk_walsh(i, sym->walsh);
  int r_re;
  int r_im;
  int64_t u_re;
  int64_t u_im;
  int64_t next_re;
  int64_t next_im;

  cwk_error_get(tone, i, &r_re, &r_im);
  u_re = (int64_t)sign * r_re;
  u_im = (int64_t)sign * r_im;
  next_re = mant_re - cwk_round(mant_re * u_re - mant_im * u_im, shift);
  next_im = mant_im - cwk_round(mant_re * u_im + mant_im * u_re, shift);
  next_re = cwk_sat(next_re, 14, NULL);
  next_im = cwk_sat(next_im, 14, NULL);
  word[i % 4] = ((uint32_t)next_re & 0x3FFFu) |
                (((uint32_t)next_im & 0x3FFFu) << 14) | (tap & 0xF0000000u);
}

/* ============================================================================
 * Update pass
 * ============================================================================ */

/* Lines JOINING now, which at a pass start is the end of its sync symbol */
static uint16_t cwk_joining_now(void) {
  uint16_t lines = 0;
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    if (cwk_m.line_state[line] == CWK_VCE_LINE_JOINING) {
      lines |= (uint16_t)(1u << line);
    }
  }
  return lines;
}

static int cwk_lines_joining(void) {
  return cwk_joining_now() != 0;
}

void cwk_pass_run(cwk_sym_t *sym, uint16_t accepted) {
  cwk_image_t *image = cwk_image_new(sym->epoch + 1, sym->epoch);
  uint16_t rows = (uint16_t)(sym->effective | sym->joining);
  uint16_t tracked = (uint16_t)(accepted & sym->effective);
  uint16_t clear = cwk_m.pass_clear;
  uint16_t contributing = 0;
  uint16_t completing = 0;
  uint16_t partial = 0;
  uint16_t joiners = 0;
  uint16_t records[CWK_LINES];
  uint16_t bit_k = (uint16_t)(1u << sym->walsh);
  int completes = 0;
  int tone;
  int i;
  int j;

  if (image == NULL) {
    return;
  }
  memcpy(records, cwk_m.join_record, sizeof records);

  /* rows of the joining estimator, and whether the batch completes. A line
     JOINING at the end of the sync symbol but left out of its line-valid
     mask keeps the batch running, and the symbol then adds to no record. */
  if (cwk_m.join_en && sym->batch && !sym->malformed && cwk_lines_joining()) {
    uint16_t needed;
    int recording;

    joiners = cwk_joining_now();
    needed = (uint16_t)(rows | joiners);
    recording = (joiners & (uint16_t)~sym->joining) == 0;

    /* A pass that adds to the records takes them as empty when the last
       adding pass of the batch had another tone count or a zero fill has
       run since that pass started. */
    if (recording) {
      if (cwk_m.join_last_tones != 0 &&
          (cwk_m.join_last_tones != sym->tone_count || cwk_m.join_fill_seen)) {
        memset(records, 0, sizeof records);
      }
      cwk_m.join_last_tones = sym->tone_count;
      cwk_m.join_fill_seen = cwk_m.fill_unconfirmed;
    }

    completes = 1;
    for (i = 0; i < cwk_m.num_lines; i++) {
      uint16_t record = records[i];

      if (recording && (accepted & rows & (1u << i)) && !(record & bit_k)) {
        contributing |= (uint16_t)(1u << i);
        record |= bit_k;
        if (record == 0xFFFFu) {
          completing |= (uint16_t)(1u << i);
        }
      }
      if ((needed & (1u << i)) && record != 0xFFFFu) {
        completes = 0;
      }
    }

    /* pass limit of a batch that some row never completes */
    if (accepted != 0 || CWK_OPEN_CLEAR_PASS_COUNTS_IN_BATCH) {
      cwk_m.batch_passes++;
    }
    if (cwk_m.batch_passes >= CWK_BATCH_PASSES) {
      completes = 1;
    }

    for (i = 0; completes && i < cwk_m.num_lines; i++) {
      uint16_t record = records[i];

      if (contributing & (1u << i)) {
        record |= bit_k;
      }
      if (record != 0xFFFFu) {
        partial |= (uint16_t)(1u << i);
      }
    }
  }

  for (tone = 0; tone < sym->tone_count; tone++) {
    uint32_t *coef =
        &image->coef[(uint32_t)tone * (uint32_t)cwk_m.coef_stride * CWK_WORD_U32];

    for (i = 0; i < cwk_m.num_lines; i++) {
      if (tracked & (1u << i)) {
        cwk_track_row(sym, coef, tone, i);
      }
      if (contributing & (1u << i)) {
        cwk_join_row(sym, coef, tone, i, (completing >> i) & 1u,
                     records[i] == 0);
      }
      if (cwk_m.feq_track_en && (tracked & (1u << i)) &&
          (CWK_OPEN_FEQ_TRACK_NEEDS_FEQ_EN == 0 || (cwk_m.ctrl & 1u))) {
        cwk_feq_track(sym, image->tap, tone, i);
      }
    }

    /* incomplete rows keep no partial sums and no older words */
    for (i = 0; i < cwk_m.num_lines; i++) {
      for (j = 0; j < cwk_m.num_lines; j++) {
        if (j != i && (partial & (1u << i)) &&
            ((joiners >> i) & 1u || (joiners >> j) & 1u)) {
          cwk_word_set(cwk_entry(coef, i, j), i % 4, 0, 0);
        }
      }
    }

    /* row and column clears */
    for (i = 0; i < cwk_m.num_lines; i++) {
      for (j = 0; j < cwk_m.num_lines; j++) {
        if (j != i && ((clear >> i) & 1u || (clear >> j) & 1u)) {
          cwk_word_set(cwk_entry(coef, i, j), i % 4, 0, 0);
        }
      }
    }
  }

  for (i = 0; i < cwk_m.num_lines; i++) {
    cwk_m.join_record[i] =
        (uint16_t)(records[i] | ((contributing & (1u << i)) ? bit_k : 0u));
  }
  cwk_m.pass_completes = completes;
}

/* A sync symbol starts a pass when a row is accepted or the clear set is
   not empty */
void cwk_pass_start(cwk_sym_t *sym, uint16_t accepted) {
  if (accepted == 0 && cwk_m.clear_set == 0) {
    return;
  }
  cwk_m.pass_clear = cwk_m.clear_set;
  cwk_m.pass_pending = 1;
  cwk_m.pass_tones = sym->tone_count;
  cwk_pass_run(sym, accepted);
}

/* ============================================================================
 * Leave fold
 * ============================================================================ */

/* An ACTIVE line that goes to FROZEN enters the fold set */
void cwk_line_frozen(int line) {
  if (cwk_m.line_state[line] == CWK_VCE_LINE_ACTIVE) {
    cwk_m.fold_set |= (uint16_t)(1u << line);
  }
  cwk_m.line_state[line] = CWK_VCE_LINE_FROZEN;
}

/* C_ij <- sat(C_ij - round(C_iL C_Lj, 15 + s), 16) over every pair of A */
static void cwk_fold_tone(uint32_t *coef, int fold, uint16_t active,
                          int scale) {
  int i;
  int j;

  for (i = 0; i < cwk_m.num_lines; i++) {
    int through_re;
    int through_im;

    if (i == fold || !(active & (1u << i))) {
      continue;
    }
    cwk_word_get(cwk_entry(coef, i, fold), i % 4, &through_re, &through_im);
    for (j = 0; j < cwk_m.num_lines; j++) {
      uint32_t *word;
      int onward_re;
      int onward_im;
      int c_re;
      int c_im;
      int64_t product_re;
      int64_t product_im;

      if (j == i || j == fold || !(active & (1u << j))) {
        continue;
      }
      cwk_word_get(cwk_entry(coef, fold, j), fold % 4, &onward_re,
                   &onward_im);
      product_re = (int64_t)through_re * onward_re -
                   (int64_t)through_im * onward_im;
      product_im = (int64_t)through_re * onward_im +
                   (int64_t)through_im * onward_re;
      word = cwk_entry(coef, i, j);
      cwk_word_get(word, i % 4, &c_re, &c_im);
      cwk_word_set(word, i % 4,
                   (int)cwk_sat(c_re - cwk_round(product_re, 15 + scale), 16,
                                NULL),
                   (int)cwk_sat(c_im - cwk_round(product_im, 15 + scale), 16,
                                NULL));
    }
  }
}

static int cwk_line_count(uint16_t lines) {
  int count = 0;

  for (; lines != 0; lines &= (uint16_t)(lines - 1u)) {
    count++;
  }
  return count;
}

/* Symbol index offsets 8, 16, ... up to the sync period less 8, which is
   the largest nonzero multiple of 8 below the period */
static int cwk_fold_boundary_index(int symbol) {
  int offset = symbol & ((1 << cwk_m.sym_sync_log2) - 1);

  return offset != 0 && offset % 8 == 0;
}

/* The line a fold boundary takes leaves LINE_FOLD up to a few cycles after
   the boundary, which lies after the first beat's acceptance and before its
   egress. Its bit is left unchecked from the acceptance to a few cycles
   after that egress. */
static void cwk_fold_taken(const cwk_sym_t *sym, int fold) {
  cwk_m.fold_taken = (uint16_t)(1u << fold);
  cwk_m.fold_taken_sym = sym->serial;
  cwk_m.fold_taken_until = INT64_MAX;
}

void cwk_fold_egress(unsigned serial) {
  if (cwk_m.fold_taken != 0 && cwk_m.fold_taken_sym == serial &&
      cwk_m.fold_taken_until == INT64_MAX) {
    cwk_m.fold_taken_until = cwk_m.cycle + CWK_FOLD_START_WINDOW + 1;
  }
}

/* At a fold boundary, after its operations: the fold pass of the lowest line
   of the fold set, unless a pass that comes before the symbol is still to
   end at the first beat's acceptance. A sync symbol's verdict is formed at
   its last beat, so a pass it starts is pending by then, and one that starts
   no pass does not hold the fold. */
void cwk_fold_boundary(cwk_sym_t *sym) {
  uint16_t active = 0;
  cwk_image_t *image;
  int fold;
  int line;
  int tone;

  if (cwk_m.fold_set == 0 || cwk_m.pass_pending ||
      !cwk_fold_boundary_index(sym->symbol)) {
    return;
  }
  fold = 0;
  while (!(cwk_m.fold_set & (1u << fold))) {
    fold++;
  }
  for (line = 0; line < cwk_m.num_lines; line++) {
    if (line != fold && (cwk_m.line_state[line] == CWK_VCE_LINE_ACTIVE ||
                         cwk_m.line_state[line] == CWK_VCE_LINE_FROZEN)) {
      active |= (uint16_t)(1u << line);
    }
  }

  /* fewer than two lines left: nothing to fold */
  cwk_fold_taken(sym, fold);
  if (cwk_line_count(active) < 2) {
    cwk_m.fold_set &= (uint16_t)~(1u << fold);
    return;
  }

  cwk_m.fold_set &= (uint16_t)~(1u << fold);
  cwk_m.fold_line = fold;
  cwk_m.fold_active = active;
  cwk_m.pass_pending = 1;
  cwk_m.pass_tones = sym->tone_count;
  cwk_m.pass_clear = 0;
  cwk_m.pass_completes = 0;

  /* The group scales are taken at the start, where the design reads them
     tone by tone. The two differ only when TONE_SCALE is written during the
     pass. Such a write is refused while a line is ACTIVE or JOINING, but a
     fold over FROZEN lines alone can meet it. */
  image = cwk_image_new(sym->epoch + 1, sym->epoch);
  if (image == NULL) {
    return;
  }
  for (tone = 0; tone < sym->tone_count; tone++) {
    cwk_fold_tone(
        &image->coef[(uint32_t)tone * (uint32_t)cwk_m.coef_stride * CWK_WORD_U32],
        fold, active, (int)cwk_tone_scale(tone));
  }
}
