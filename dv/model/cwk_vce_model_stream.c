/* ============================================================================
 * cwk_vce_model_stream.c : reference model framing, outputs and epoch tags
 * ============================================================================ */

#include "cwk_vce_model_int.h"

#include <stdlib.h>
#include <string.h>

/* ============================================================================
 * Queue and symbol contexts
 * ============================================================================ */

static cwk_rec_t *cwk_queue_push(void) {
  cwk_rec_t *rec;

  if (cwk_m.queue_count == cwk_m.queue_cap) {
    size_t cap = cwk_m.queue_cap * 2;
    cwk_rec_t *grown = (cwk_rec_t *)calloc(cap, sizeof(cwk_rec_t));
    size_t i;

    for (i = 0; i < cwk_m.queue_count; i++) {
      grown[i] = cwk_m.queue[(cwk_m.queue_head + i) % cwk_m.queue_cap];
    }
    free(cwk_m.queue);
    cwk_m.queue = grown;
    cwk_m.queue_cap = cap;
    cwk_m.queue_head = 0;
  }
  rec = &cwk_m.queue[(cwk_m.queue_head + cwk_m.queue_count) % cwk_m.queue_cap];
  cwk_m.queue_count++;
  memset(rec, 0, sizeof *rec);
  rec->seq = cwk_m.queue_seq++;
  return rec;
}

cwk_sym_t *cwk_sym(unsigned serial) {
  cwk_sym_t *sym = &cwk_m.syms[serial % cwk_m.sym_cap];

  return (sym->used && sym->serial == serial) ? sym : NULL;
}

static cwk_sym_t *cwk_sym_new(void) {
  unsigned serial = cwk_m.next_sym++;
  cwk_sym_t *sym = &cwk_m.syms[serial % cwk_m.sym_cap];

  if (sym->used) {
    size_t cap = cwk_m.sym_cap * 2;
    cwk_sym_t *grown = (cwk_sym_t *)calloc(cap, sizeof(cwk_sym_t));
    size_t i;

    for (i = 0; i < cwk_m.sym_cap; i++) {
      if (cwk_m.syms[i].used) {
        grown[cwk_m.syms[i].serial % cap] = cwk_m.syms[i];
      }
    }
    free(cwk_m.syms);
    cwk_m.syms = grown;
    cwk_m.sym_cap = cap;
    sym = &cwk_m.syms[serial % cap];
  }
  memset(sym, 0, sizeof *sym);
  sym->used = 1;
  sym->serial = serial;
  return sym;
}

int cwk_queue_has_sync(void) {
  size_t i;

  for (i = 0; i < cwk_m.queue_count; i++) {
    cwk_rec_t *rec = &cwk_m.queue[(cwk_m.queue_head + i) % cwk_m.queue_cap];
    cwk_sym_t *sym = cwk_sym(rec->sym);
    if (sym != NULL && sym->sync) {
      return 1;
    }
  }
  return 0;
}

int cwk_queue_has_cancelled(void) {
  size_t i;

  for (i = 0; i < cwk_m.queue_count; i++) {
    if (!cwk_m.queue[(cwk_m.queue_head + i) % cwk_m.queue_cap].bypass) {
      return 1;
    }
  }
  return 0;
}

uint32_t cwk_tone_scale(int tone) {
  int group = tone / CWK_TONES_PER_SCALE;

  return (cwk_m.tone_scale[group / 8] >> (4 * (group % 8))) & 7u;
}

/* ============================================================================
 * Ingress
 * ============================================================================ */

typedef struct {
  int      symbol;
  int      sync;
  uint16_t line_valid;
  int      tone;
  int      group;
} cwk_fields_t;

static cwk_fields_t cwk_fields(const uint32_t *tuser) {
  cwk_fields_t fields;

  fields.symbol = (int)(tuser[0] & 0xFFFFu);
  fields.sync = (int)((tuser[0] >> 16) & 1u);
  fields.line_valid =
      (uint16_t)(((tuser[0] >> 17) & 0x7FFFu) | ((tuser[1] & 1u) << 15));
  fields.tone = (int)((tuser[1] >> 1) & 0x7FFu);
  fields.group = (int)((tuser[1] >> 12) & 3u);
  return fields;
}

static void cwk_bypass_record(const uint32_t *data, const uint32_t *tuser,
                              int tlast, int epoch_lo, int may_next,
                              int pass_tones) {
  cwk_rec_t *rec = cwk_queue_push();
  cwk_sym_t *sym = cwk_sym(cwk_m.cur_sym);

  memcpy(rec->data, data, sizeof rec->data);
  rec->tuser[0] = tuser[0];
  rec->tuser[1] = tuser[1] & 0x3FFFu;
  rec->tlast = tlast;
  rec->bypass = 1;
  rec->epoch_lo = epoch_lo;
  rec->may_next = may_next;
  rec->pass_tones = pass_tones;
  rec->tone = -1;
  rec->sym = cwk_m.cur_sym;
  if (sym != NULL) {
    sym->records_left++;
  }
}

/* The tone in progress leaves unchanged */
static void cwk_flush_tone(void) {
  int beat;

  for (beat = 0; beat < cwk_m.tone_fill; beat++) {
    cwk_bypass_record(cwk_m.tone_data[beat], cwk_m.tone_tuser[beat],
                      cwk_m.tone_tlast[beat], cwk_m.tone_epoch_lo,
                      cwk_m.tone_may_next, cwk_m.tone_pass_tones);
  }
  cwk_m.tone_fill = 0;
}

static void cwk_tone_predict(cwk_sym_t *sym, const cwk_rec_t *recs,
                             int groups);

static void cwk_emit_tone(int tone) {
  int groups = cwk_m.beats_per_tone;
  cwk_sym_t *sym = cwk_sym(cwk_m.cur_sym);
  cwk_rec_t made[4];
  int16_t x_re[CWK_LINES];
  int16_t x_im[CWK_LINES];
  int beat;
  int lane;

  memset(made, 0, sizeof made);
  memset(x_re, 0, sizeof x_re);
  memset(x_im, 0, sizeof x_im);
  for (beat = 0; beat < groups; beat++) {
    for (lane = 0; lane < CWK_LANES; lane++) {
      int re;
      int im;
      cwk_word_get(cwk_m.tone_data[beat], lane, &re, &im);
      x_re[4 * beat + lane] = (int16_t)re;
      x_im[4 * beat + lane] = (int16_t)im;
    }
  }
  for (beat = 0; beat < groups; beat++) {
    cwk_rec_t *rec = cwk_queue_push();

    memcpy(rec->data, cwk_m.tone_data[beat], sizeof rec->data);
    rec->tuser[0] = cwk_m.tone_tuser[beat][0];
    rec->tuser[1] = cwk_m.tone_tuser[beat][1] & 0x3FFFu;
    rec->tlast = cwk_m.tone_tlast[beat];
    rec->bypass = 0;
    rec->epoch_lo = cwk_m.tone_epoch_lo;
    rec->may_next = cwk_m.tone_may_next;
    rec->pass_tones = cwk_m.tone_pass_tones;
    rec->tone = tone;
    rec->group = beat;
    rec->first_of_tone = beat == 0;
    rec->last_of_tone = beat == groups - 1;
    rec->sym = cwk_m.cur_sym;
    rec->effective = cwk_m.sym_effective;
    rec->feq_en = cwk_m.sym_feq_en;
    rec->scale = (int)cwk_tone_scale(tone);
    memcpy(rec->x_re, x_re, sizeof x_re);
    memcpy(rec->x_im, x_im, sizeof x_im);
    made[beat] = *rec;
    if (sym != NULL) {
      sym->records_left++;
    }
  }
  cwk_m.tone_fill = 0;
  if (sym != NULL) {
    cwk_tone_predict(sym, made, groups);
  }
}

static void cwk_mark_malformed(void) {
  cwk_sym_t *sym = cwk_sym(cwk_m.cur_sym);

  if (sym != NULL && !sym->malformed) {
    sym->malformed = 1;
    cwk_m.malformed_count++;
    cwk_m.event_status |= CWK_VCE_EVENT_MALFORMED;
  }
}

static void cwk_end_symbol(void) {
  cwk_sym_t *sym = cwk_sym(cwk_m.cur_sym);

  cwk_m.in_symbol = 0;
  cwk_m.in_error = 0;
  if (sym == NULL) {
    return;
  }
  sym->ended = 1;

  /* pass settings at the symbol end */
  if (sym->sync) {
    int group;
    int line;

    for (line = 0; line < CWK_LINES; line++) {
      sym->step_exp[line] = (cwk_m.step_exp[line / 4] >> (8 * (line % 4))) &
                            0x1Fu;
    }
    sym->batch_shift = (int)(cwk_m.update_ctrl & 0xFu);
    sym->leak_shift = (int)((cwk_m.update_ctrl >> 8) & 0xFu);
    sym->clip_track = (int)cwk_m.clip_track;
    sym->feq_mu_shift = (int)((cwk_m.update_ctrl >> CWK_VCE_FEQ_MU_SHIFT_SHIFT) &
                              CWK_VCE_UPDATE_SHIFT_MASK);
    for (group = 0; group < CWK_SCALE_GROUPS; group++) {
      sym->scales[group] = (uint8_t)cwk_tone_scale(group * CWK_TONES_PER_SCALE);
    }
  }

  cwk_symbol_pushed(sym);
  if (sym->records_left == 0) {
    cwk_symbol_end(sym);
  }
}

static void cwk_start_symbol(const cwk_fields_t *fields) {
  cwk_sym_t *sym = cwk_sym_new();
  uint16_t valid = fields->line_valid & cwk_m.line_mask_all;
  uint16_t joining = 0;
  uint16_t active = 0;
  int line;

  cwk_boundary_commands();
  for (line = 0; line < cwk_m.num_lines; line++) {
    if (cwk_m.line_state[line] == CWK_VCE_LINE_ACTIVE) {
      active |= (uint16_t)(1u << line);
    }
    if (cwk_m.line_state[line] == CWK_VCE_LINE_JOINING) {
      joining |= (uint16_t)(1u << line);
    }
  }
  cwk_m.effective = active & (uint16_t)~cwk_m.line_mask & valid;

  cwk_m.in_symbol = 1;
  cwk_m.in_error = 0;
  cwk_m.cur_sym = sym->serial;
  cwk_m.cur_symbol_index = fields->symbol;
  cwk_m.cur_sync = fields->sync;
  cwk_m.cur_line_valid = fields->line_valid;
  cwk_m.exp_tone = 0;
  cwk_m.exp_group = 0;
  cwk_m.sym_tone_count = (int)cwk_m.tone_count_cur;
  cwk_m.tone_count_use = cwk_m.tone_count_cur;
  cwk_m.sym_sync_log2 = cwk_m.sync_log2;
  cwk_m.sym_feq_en = (int)(cwk_m.ctrl & 1u);
  cwk_m.sym_effective = cwk_m.effective;
  cwk_m.tone_fill = 0;
  cwk_m.symbol_count++;

  sym->symbol = fields->symbol;
  sym->sync = fields->sync;
  sym->tone_count = cwk_m.sym_tone_count;
  sym->effective = cwk_m.effective;
  sym->joining = joining & valid;
  sym->batch = joining != 0;
  cwk_m.batch_flag = sym->batch;
  sym->walsh = (fields->symbol >> cwk_m.sym_sync_log2) & 0xF;
  sym->epoch = cwk_m.epoch;
  sym->pilot_seed = cwk_m.pilot_seed;
  sym->pilot_shift = (int)cwk_m.pilot_shift;
  sym->clip = (int)(sym->batch ? cwk_m.clip_join : cwk_m.clip_track);
  sym->lfsr = cwk_m.pilot_seed;
  sym->lfsr_tone = -1;

  sym->collapse_thresh = cwk_m.collapse_thresh;
  sym->collapse_counted =
      (uint16_t)(sym->effective | (sym->sync ? sym->joining : 0u));

  cwk_fold_boundary(sym);

  /* Sync overrun: a pass whose last commit write comes in or after the
     acceptance cycle of this first beat, or that has not yet started */
  if (sym->sync && cwk_m.pass_pending) {
    sym->overrun = 1;
    cwk_m.overrun_count++;
    cwk_m.event_status |= CWK_VCE_EVENT_SYNC_OVERRUN;
  }

  /* Without an overrun every tone carries the epoch of the boundary, so the
     error former and the verdict run as the beats are pushed. */
  sym->formed_at_push = sym->sync && !sym->overrun;
}

int cwk_core_push(const uint32_t *data, const uint32_t *tuser, int tlast) {
  cwk_fields_t fields = cwk_fields(tuser);
  int groups = cwk_m.beats_per_tone;
  int error = 0;
  int expected_last;

  /* a new index at tone 0 group 0 closes the open symbol */
  if (cwk_m.in_symbol && fields.tone == 0 && fields.group == 0 &&
      fields.symbol != cwk_m.cur_symbol_index) {
    cwk_flush_tone();
    cwk_mark_malformed();
    cwk_end_symbol();
  }
  if (!cwk_m.in_symbol) {
    cwk_start_symbol(&fields);
  }

  /* framing checks */
  expected_last = cwk_m.exp_tone == cwk_m.sym_tone_count - 1 &&
                  cwk_m.exp_group == groups - 1;
  if (!cwk_m.in_error) {
    int sync_expected =
        (fields.symbol & ((1 << cwk_m.sym_sync_log2) - 1)) == 0;

    if (fields.tone != cwk_m.exp_tone || fields.group != cwk_m.exp_group) {
      error = 1;
    }
    if ((tlast != 0) != expected_last) {
      error = 1;
    }
    if (fields.symbol != cwk_m.cur_symbol_index ||
        fields.sync != cwk_m.cur_sync ||
        fields.line_valid != cwk_m.cur_line_valid) {
      error = 1;
    }
    if (fields.sync != sync_expected) {
      error = 1;
    }
    if (error) {
      cwk_m.in_error = 1;
      cwk_flush_tone();
      cwk_mark_malformed();
    }
  }

  if (cwk_m.in_error) {
    cwk_bypass_record(data, tuser, tlast, cwk_m.epoch, cwk_m.pass_pending,
                      cwk_m.pass_tones);
  } else {
    /* the tag is fixed at the tone's first beat */
    if (cwk_m.tone_fill == 0) {
      cwk_m.tone_epoch_lo = cwk_m.epoch;
      cwk_m.tone_may_next = cwk_m.pass_pending;
      cwk_m.tone_pass_tones = cwk_m.pass_tones;
    }
    memcpy(cwk_m.tone_data[cwk_m.tone_fill], data,
           CWK_WORD_U32 * sizeof(uint32_t));
    cwk_m.tone_tuser[cwk_m.tone_fill][0] = tuser[0];
    cwk_m.tone_tuser[cwk_m.tone_fill][1] = tuser[1];
    cwk_m.tone_tlast[cwk_m.tone_fill] = tlast;
    cwk_m.tone_fill++;
    cwk_m.lane_cycles += (uint32_t)(4 * groups - 1);
    if (cwk_m.tone_fill == groups) {
      cwk_emit_tone(cwk_m.exp_tone);
    }
    cwk_m.exp_group++;
    if (cwk_m.exp_group == groups) {
      cwk_m.exp_group = 0;
      cwk_m.exp_tone++;
    }
  }

  if (tlast) {
    cwk_flush_tone();
    cwk_end_symbol();
  }
  return 0;
}

/* ============================================================================
 * Egress
 * ============================================================================ */

static int cwk_tag_legal(const cwk_rec_t *rec, int epoch_seen, int *epoch) {
  int low = rec->epoch_lo & 0xFF;
  int high = (rec->epoch_lo + 1) & 0xFF;
  cwk_sym_t *sym = cwk_sym(rec->sym);

  *epoch = rec->epoch_lo;
  if (epoch_seen == low) {
    if (rec->may_next && !rec->bypass && cwk_m.mark_epoch == rec->epoch_lo + 1 &&
        rec->tone < cwk_m.mark_tone) {
      cwk_core_error("tone %d tagged %d after a lower tone left with %d",
                     rec->tone, low, high);
      return 0;
    }
    return 1;
  }
  if (epoch_seen == high && rec->may_next) {
    if (sym != NULL && sym->sync && !sym->overrun) {
      cwk_core_error("sync tone %d tagged %d, expected %d", rec->tone, high,
                     low);
      return 0;
    }
    if (!rec->bypass && rec->tone >= rec->pass_tones) {
      cwk_core_error("tone %d tagged %d beyond the pass of %d tones",
                     rec->tone, high, rec->pass_tones);
      return 0;
    }
    if (!rec->bypass && cwk_image(rec->epoch_lo + 1) == NULL) {
      cwk_core_error("tone %d tagged %d but no pass ran", rec->tone, high);
      return 0;
    }
    *epoch = rec->epoch_lo + 1;
    return 1;
  }
  cwk_core_error("tone %d tagged %d, legal %d%s", rec->tone, epoch_seen, low,
                 rec->may_next ? " or next" : "");
  return 0;
}

/* FEQ of one sample, 17-bit parts */
static void cwk_feq(int x_re, int x_im, const uint32_t *tap_word, int lane,
                    int64_t *z_re, int64_t *z_im) {
  uint32_t tap = tap_word[lane];
  int64_t mant_re = cwk_sext(tap, 14);
  int64_t mant_im = cwk_sext(tap >> 14, 14);
  int exponent = (int)(tap >> 28);
  int64_t product_re = (int64_t)x_re * mant_re - (int64_t)x_im * mant_im;
  int64_t product_im = (int64_t)x_re * mant_im + (int64_t)x_im * mant_re;

  *z_re = cwk_sat(cwk_round(product_re, 24 - exponent), 17, NULL);
  *z_im = cwk_sat(cwk_round(product_im, 24 - exponent), 17, NULL);
}

/* Outputs of one beat of a cancelled tone with the given epoch */
int cwk_cancel_beat(const cwk_rec_t *rec, int epoch, int32_t *y_re,
                    int32_t *y_im, uint32_t *data) {
  cwk_image_t *image = cwk_image(epoch);
  int64_t z_re[CWK_LINES];
  int64_t z_im[CWK_LINES];
  int lines = cwk_m.num_lines;
  int saturated = 0;
  int line;
  int lane;

  memset(data, 0, CWK_WORD_U32 * sizeof(uint32_t));
  if (image == NULL) {
    cwk_core_error("no image for epoch %d", epoch);
    return 0;
  }

  /* FEQ */
  for (line = 0; line < lines; line++) {
    if (rec->feq_en) {
      const uint32_t *tap = &image->tap[((uint32_t)rec->tone * 4u +
                                         (uint32_t)(line / 4)) *
                                        CWK_WORD_U32];
      cwk_feq(rec->x_re[line], rec->x_im[line], tap, line % 4, &z_re[line],
              &z_im[line]);
    } else {
      z_re[line] = rec->x_re[line];
      z_im[line] = rec->x_im[line];
    }
  }

  /* canceller */
  for (lane = 0; lane < CWK_LANES; lane++) {
    int i = 4 * rec->group + lane;
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    int clamped = 0;
    int j;

    y_re[lane] = 0;
    y_im[lane] = 0;
    if (i >= lines) {
      continue;
    }
    if (rec->effective & (1u << i)) {
      for (j = 0; j < lines; j++) {
        const uint32_t *word;
        int c_re;
        int c_im;

        if (j == i || !(rec->effective & (1u << j))) {
          continue;
        }
        word = &image->coef[((uint32_t)rec->tone * (uint32_t)cwk_m.coef_stride +
                             (uint32_t)cwk_m.pair_word[i][j]) *
                            CWK_WORD_U32];
        cwk_word_get(word, i % 4, &c_re, &c_im);
        acc_re += (int64_t)c_re * z_re[j] - (int64_t)c_im * z_im[j];
        acc_im += (int64_t)c_re * z_im[j] + (int64_t)c_im * z_re[j];
      }
    }
    y_re[lane] = (int32_t)cwk_sat(z_re[i] + cwk_round(acc_re, 15 + rec->scale),
                                  16, &clamped);
    y_im[lane] = (int32_t)cwk_sat(z_im[i] + cwk_round(acc_im, 15 + rec->scale),
                                  16, &clamped);
    saturated += clamped;
    cwk_word_set(data, lane, y_re[lane], y_im[lane]);
  }
  return saturated;
}

static uint32_t cwk_power(int32_t re, int32_t im) {
  return (uint32_t)((int64_t)re * re + (int64_t)im * im);
}

/* Tones under the collapse threshold whatever the legal tag, and the error former of a sync
   symbol without overrun, as a tone is pushed */
static void cwk_tone_predict(cwk_sym_t *sym, const cwk_rec_t *recs,
                             int groups) {
  int epochs[2];
  int candidates = 1;
  int beat;

  epochs[0] = recs[0].epoch_lo;
  if (recs[0].may_next && cwk_image(recs[0].epoch_lo + 1) != NULL) {
    epochs[1] = recs[0].epoch_lo + 1;
    candidates = 2;
  }

  for (beat = 0; beat < groups; beat++) {
    int32_t y_re[2][CWK_LANES];
    int32_t y_im[2][CWK_LANES];
    uint32_t data[CWK_WORD_U32];
    int candidate;
    int lane;

    for (candidate = 0; candidate < candidates; candidate++) {
      cwk_cancel_beat(&recs[beat], epochs[candidate], y_re[candidate],
                      y_im[candidate], data);
    }
    for (lane = 0; lane < CWK_LANES; lane++) {
      int line = 4 * beat + lane;
      int below_low;
      int below_high;

      if (line >= cwk_m.num_lines || !(sym->collapse_counted & (1u << line))) {
        continue;
      }
      below_low = cwk_power(y_re[0][lane], y_im[0][lane]) < sym->collapse_thresh;
      below_high = below_low;
      if (candidates == 2) {
        below_high =
            cwk_power(y_re[1][lane], y_im[1][lane]) < sym->collapse_thresh;
      }
      sym->collapse_low[line] += below_low && below_high;
    }
    if (sym->formed_at_push) {
      if (candidates != 1) {
        cwk_core_error("sync tone %d may carry two epochs", recs[beat].tone);
      }
      cwk_sync_tone(sym, recs[beat].tone, beat, y_re[0], y_im[0]);
    }
  }
}

int cwk_core_pop(int epoch_seen, uint32_t *data, uint32_t *tuser,
                 int *tlast) {
  cwk_rec_t rec;
  cwk_sym_t *sym;
  int epoch;
  int legal;

  if (cwk_m.queue_count == 0) {
    return 0;
  }
  rec = cwk_m.queue[cwk_m.queue_head];
  cwk_m.queue_head = (cwk_m.queue_head + 1) % cwk_m.queue_cap;
  cwk_m.queue_count--;
  sym = cwk_sym(rec.sym);

  legal = cwk_tag_legal(&rec, epoch_seen & 0xFF, &epoch);

  /* every beat of a tone carries one tag */
  if (!rec.bypass) {
    if (rec.first_of_tone) {
      cwk_m.pop_tone_tag = epoch_seen & 0xFF;
    } else if ((epoch_seen & 0xFF) != cwk_m.pop_tone_tag) {
      cwk_core_error("tone %d group %d tagged %d, its first beat %d",
                     rec.tone, rec.group, epoch_seen & 0xFF,
                     cwk_m.pop_tone_tag);
      legal = 0;
    }
  }

  if (rec.bypass) {
    memcpy(data, rec.data, CWK_WORD_U32 * sizeof(uint32_t));
  } else {
    int32_t y_re[CWK_LANES];
    int32_t y_im[CWK_LANES];
    int saturated = cwk_cancel_beat(&rec, epoch, y_re, y_im, data);

    if (saturated) {
      cwk_m.sat_count += (uint32_t)saturated;
      cwk_m.event_status |= CWK_VCE_EVENT_OUTPUT_SAT;
    }
    if (legal && rec.may_next && epoch == rec.epoch_lo + 1) {
      if (cwk_m.mark_epoch != epoch) {
        cwk_m.mark_epoch = epoch;
        cwk_m.mark_tone = 0;
      }
      if (rec.tone + 1 > cwk_m.mark_tone) {
        cwk_m.mark_tone = rec.tone + 1;
      }
    }
    if (sym != NULL) {
      int lane;

      for (lane = 0; lane < CWK_LANES; lane++) {
        int line = 4 * rec.group + lane;

        if (line < cwk_m.num_lines && (sym->collapse_counted & (1u << line)) &&
            cwk_power(y_re[lane], y_im[lane]) < sym->collapse_thresh) {
          sym->collapse_seen[line]++;
        }
      }
      if (sym->sync && !sym->formed_at_push) {
        cwk_sync_tone(sym, rec.tone, rec.group, y_re, y_im);
      }
    }
  }

  cwk_host_release(rec.seq);
  cwk_fold_egress(rec.sym);

  tuser[0] = rec.tuser[0];
  tuser[1] = (rec.tuser[1] & 0x3FFFu) | ((uint32_t)rec.bypass << 14) |
             ((uint32_t)(epoch & 0xFF) << 15);
  *tlast = rec.tlast;

  if (sym != NULL) {
    sym->records_left--;
    if (sym->ended && sym->records_left == 0) {
      cwk_symbol_end(sym);
    }
  }
  return legal ? 1 : -1;
}
