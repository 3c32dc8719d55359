/* ============================================================================
 * cwk_vce_model.c : reference model arithmetic, RAM images and reset
 * ============================================================================ */

#include "cwk_vce_model_int.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

cwk_model_t cwk_m;

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

int64_t cwk_floor_shift(int64_t value, int shift) {
  if (shift <= 0) {
    return value;
  }
  if (shift > 62) {
    return value < 0 ? -1 : 0;
  }
  if (value >= 0) {
    return value >> shift;
  }
  return -(((-(value + 1)) >> shift) + 1);
}

/* Convergent rounding of value / 2^shift */
int64_t cwk_round(int64_t value, int shift) {
  int64_t quotient;
  int64_t rest;
  int64_t half;

  if (shift <= 0) {
    return value;
  }
  if (shift > 62) {
    return 0;
  }
  quotient = cwk_floor_shift(value, shift);
  rest = value - quotient * ((int64_t)1 << shift);
  half = (int64_t)1 << (shift - 1);
  if (rest > half || (rest == half && (quotient & 1))) {
    quotient += 1;
  }
  return quotient;
}

int64_t cwk_sat(int64_t value, int width, int *clamped) {
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));

  if (value > high) {
    if (clamped) {
      *clamped = 1;
    }
    return high;
  }
  if (value < low) {
    if (clamped) {
      *clamped = 1;
    }
    return low;
  }
  return value;
}

int64_t cwk_clip(int64_t value, int64_t level) {
  if (value > level) {
    return level;
  }
  if (value < -level) {
    return -level;
  }
  return value;
}

int cwk_lead(uint32_t value) {
  int position = 0;

  while (value > 1) {
    value >>= 1;
    position++;
  }
  return position;
}

int cwk_walsh(int line, int index) {
  unsigned bits = (unsigned)(line & index) & 0xFu;
  int parity = 0;

  while (bits != 0) {
    parity ^= (int)(bits & 1u);
    bits >>= 1;
  }
  return parity ? -1 : 1;
}

int64_t cwk_sext(uint32_t value, int width) {
  uint64_t field = value & (((uint64_t)1 << width) - 1);

  if (field & ((uint64_t)1 << (width - 1))) {
    return (int64_t)field - ((int64_t)1 << width);
  }
  return (int64_t)field;
}

void cwk_word_get(const uint32_t *word, int lane, int *re, int *im) {
  *re = (int)(int16_t)(word[lane] & 0xFFFFu);
  *im = (int)(int16_t)(word[lane] >> 16);
}

void cwk_word_set(uint32_t *word, int lane, int re, int im) {
  word[lane] = ((uint32_t)re & 0xFFFFu) | (((uint32_t)im & 0xFFFFu) << 16);
}

void cwk_core_error(const char *format, ...) {
  va_list args;

  va_start(args, format);
  vsnprintf(cwk_m.last_error, sizeof cwk_m.last_error, format, args);
  va_end(args);
  cwk_m.error_count++;
}

/* ============================================================================
 * RAM images
 * ============================================================================ */

static uint64_t cwk_mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

/* Untrusted start pattern, a pure function of seed, RAM and address */
void cwk_core_init_word(int ram, int addr, uint32_t *word) {
  uint64_t key = ((uint64_t)(uint32_t)cwk_m.seed << 32) ^
                 ((uint64_t)(ram & 1) << 24) ^ (uint64_t)(uint32_t)addr;
  uint64_t low = cwk_mix(key);
  uint64_t high = cwk_mix(key ^ 0xA5A5A5A5A5A5A5A5ull);

  word[0] = (uint32_t)low;
  word[1] = (uint32_t)(low >> 32);
  word[2] = (uint32_t)high;
  word[3] = (uint32_t)(high >> 32);
}

cwk_image_t *cwk_image(int epoch) {
  cwk_image_t *image = &cwk_m.images[epoch & (CWK_IMAGES - 1)];

  return image->epoch == epoch ? image : NULL;
}

/* A new image starts as a copy of the image of epoch base */
cwk_image_t *cwk_image_new(int epoch, int base) {
  cwk_image_t *image = &cwk_m.images[epoch & (CWK_IMAGES - 1)];
  cwk_image_t *from = cwk_image(base);
  size_t i;

  for (i = 0; i < cwk_m.queue_count; i++) {
    cwk_rec_t *rec = &cwk_m.queue[(cwk_m.queue_head + i) % cwk_m.queue_cap];
    if (image->epoch >= 0 && rec->epoch_lo <= image->epoch) {
      cwk_core_error("image of epoch %d still needed", image->epoch);
      break;
    }
  }
  if (from == NULL) {
    cwk_core_error("no image of epoch %d to start epoch %d", base, epoch);
    return NULL;
  }
  memcpy(image->coef, from->coef,
         (size_t)cwk_m.coef_depth * CWK_WORD_U32 * sizeof(uint32_t));
  memcpy(image->tap, from->tap,
         (size_t)cwk_m.max_tones * 4 * CWK_WORD_U32 * sizeof(uint32_t));
  image->epoch = epoch;
  return image;
}

static cwk_image_t *cwk_image_newest(void) {
  cwk_image_t *image = cwk_image(cwk_m.epoch);
  int epoch = cwk_m.epoch;

  while (image == NULL && epoch > cwk_m.epoch - CWK_IMAGES) {
    epoch--;
    image = cwk_image(epoch);
  }
  return image;
}

/* Host and backdoor writes reach every image from epoch E on */
void cwk_apply_host_write(int ram, uint32_t addr, const uint32_t *word) {
  int slot;

  if (ram == 1 && addr >= (uint32_t)cwk_m.max_tones * 4) {
    memcpy(&cwk_m.error_buf[(addr - (uint32_t)cwk_m.max_tones * 4) *
                            CWK_WORD_U32],
           word, CWK_WORD_U32 * sizeof(uint32_t));
    return;
  }
  for (slot = 0; slot < CWK_IMAGES; slot++) {
    cwk_image_t *image = &cwk_m.images[slot];
    int newest_old = cwk_image(cwk_m.epoch) == NULL;

    if (image->epoch < 0) {
      continue;
    }
    if (image->epoch < cwk_m.epoch && !newest_old) {
      continue;
    }
    if (ram == 0) {
      memcpy(&image->coef[addr * CWK_WORD_U32], word,
             CWK_WORD_U32 * sizeof(uint32_t));
    } else {
      memcpy(&image->tap[addr * CWK_WORD_U32], word,
             CWK_WORD_U32 * sizeof(uint32_t));
    }
  }
}

void cwk_core_ram_write(int ram, int addr, const uint32_t *word) {
  int depth = ram == 0 ? cwk_m.coef_depth : cwk_m.tap_depth;

  if (addr < 0 || addr >= depth) {
    cwk_core_error("backdoor write outside RAM %d at %d", ram, addr);
    return;
  }
  cwk_apply_host_write(ram, (uint32_t)addr, word);
}

/* Read the image of one epoch, or of E when epoch < 0 */
int cwk_core_ram_read(int ram, int addr, int epoch, uint32_t *word) {
  int depth = ram == 0 ? cwk_m.coef_depth : cwk_m.tap_depth;
  cwk_image_t *image;

  memset(word, 0, CWK_WORD_U32 * sizeof(uint32_t));
  if (addr < 0 || addr >= depth) {
    cwk_core_error("backdoor read outside RAM %d at %d", ram, addr);
    return 0;
  }
  if (ram == 1 && addr >= cwk_m.max_tones * 4) {
    memcpy(word, &cwk_m.error_buf[(addr - cwk_m.max_tones * 4) * CWK_WORD_U32],
           CWK_WORD_U32 * sizeof(uint32_t));
    return 1;
  }
  image = epoch < 0 ? cwk_image_newest() : cwk_image(epoch);
  if (image == NULL) {
    return 0;
  }
  memcpy(word,
         ram == 0 ? &image->coef[addr * CWK_WORD_U32]
                  : &image->tap[addr * CWK_WORD_U32],
         CWK_WORD_U32 * sizeof(uint32_t));
  return 1;
}

/* Tones from..to-1 get zero coefficient words in every live image */
void cwk_zero_fill(uint32_t from, uint32_t to) {
  static const uint32_t zero[CWK_WORD_U32] = {0, 0, 0, 0};
  uint32_t tone;
  int word;

  for (tone = from; tone < to; tone++) {
    for (word = 0; word < cwk_m.coef_words; word++) {
      cwk_apply_host_write(0, tone * (uint32_t)cwk_m.coef_stride + (uint32_t)word,
                           zero);
    }
  }
}

/* ============================================================================
 * Set-up and reset
 * ============================================================================ */

static int cwk_log2_ceil(int value) {
  int bits = 0;

  while ((1 << bits) < value) {
    bits++;
  }
  return bits;
}

/* Word of pair (i, j) in a tone, lane i mod 4 */
static void cwk_pair_table(void) {
  int groups = cwk_m.beats_per_tone;
  int i;
  int j;

  for (i = 0; i < CWK_LINES; i++) {
    for (j = 0; j < CWK_LINES; j++) {
      int beat = j / 4;
      int position = 4 * (i / 4) + (j % 4);
      int diagonal = 4 * beat + (i % 4);
      int cycle = position < diagonal ? position : position - 1;

      cwk_m.pair_word[i][j] = -1;
      if (i == j || i >= 4 * groups || j >= 4 * groups) {
        continue;
      }
      cwk_m.pair_word[i][j] = beat * (4 * groups - 1) + cycle;
    }
  }
}

static void cwk_free_all(void) {
  int slot;

  for (slot = 0; slot < CWK_IMAGES; slot++) {
    free(cwk_m.images[slot].coef);
    free(cwk_m.images[slot].tap);
  }
  free(cwk_m.error_buf);
  free(cwk_m.queue);
  free(cwk_m.syms);
}

void cwk_core_init(int num_lines, int max_tones, int join_en,
                   int feq_track_en, int seed) {
  int slot;
  int addr;

  cwk_free_all();
  memset(&cwk_m, 0, sizeof cwk_m);
  cwk_m.num_lines = num_lines;
  cwk_m.max_tones = max_tones;
  cwk_m.join_en = join_en;
  cwk_m.join_built = CWK_MODEL_JOIN_BUILT;
  cwk_m.feq_track_en = feq_track_en;
  cwk_m.seed = seed;
  cwk_m.beats_per_tone = (num_lines + CWK_LANES - 1) / CWK_LANES;
  cwk_m.coef_words = cwk_m.beats_per_tone * (4 * cwk_m.beats_per_tone - 1);
  cwk_m.coef_stride = 1 << cwk_log2_ceil(cwk_m.coef_words);
  cwk_m.coef_depth = max_tones * cwk_m.coef_stride;
  cwk_m.tap_depth = max_tones * 8;
  cwk_m.line_mask_all = (uint16_t)((1u << num_lines) - 1u);
  cwk_pair_table();

  for (slot = 0; slot < CWK_IMAGES; slot++) {
    cwk_m.images[slot].epoch = -1;
    cwk_m.images[slot].coef = (uint32_t *)calloc((size_t)cwk_m.coef_depth * CWK_WORD_U32, sizeof(uint32_t));
    cwk_m.images[slot].tap = (uint32_t *)calloc((size_t)max_tones * 4 * CWK_WORD_U32, sizeof(uint32_t));
  }
  cwk_m.error_buf = (uint32_t *)calloc((size_t)max_tones * 4 * CWK_WORD_U32,
                           sizeof(uint32_t));
  cwk_m.queue_cap = 256;
  cwk_m.queue = (cwk_rec_t *)calloc(cwk_m.queue_cap, sizeof(cwk_rec_t));
  cwk_m.sym_cap = 64;
  cwk_m.syms = (cwk_sym_t *)calloc(cwk_m.sym_cap, sizeof(cwk_sym_t));

  /* untrusted start pattern */
  cwk_m.images[0].epoch = 0;
  for (addr = 0; addr < cwk_m.coef_depth; addr++) {
    cwk_core_init_word(0, addr, &cwk_m.images[0].coef[addr * CWK_WORD_U32]);
  }
  for (addr = 0; addr < max_tones * 4; addr++) {
    cwk_core_init_word(1, addr, &cwk_m.images[0].tap[addr * CWK_WORD_U32]);
    cwk_core_init_word(1, addr + max_tones * 4,
                       &cwk_m.error_buf[addr * CWK_WORD_U32]);
  }
  cwk_core_reset();
}

void cwk_core_reset(void) {
  cwk_image_t *current = cwk_image_newest();
  int slot;
  int line;

  /* RAM contents stay, as the image of epoch 0 */
  if (current != NULL && current != &cwk_m.images[0]) {
    memcpy(cwk_m.images[0].coef, current->coef,
           (size_t)cwk_m.coef_depth * CWK_WORD_U32 * sizeof(uint32_t));
    memcpy(cwk_m.images[0].tap, current->tap,
           (size_t)cwk_m.max_tones * 4 * CWK_WORD_U32 * sizeof(uint32_t));
  }
  cwk_m.images[0].epoch = 0;
  for (slot = 1; slot < CWK_IMAGES; slot++) {
    cwk_m.images[slot].epoch = -1;
  }

  /* registers */
  cwk_m.ctrl = 0;
  cwk_m.tone_count = (uint32_t)cwk_m.max_tones;
  cwk_m.tone_count_cur = (uint32_t)cwk_m.max_tones;
  cwk_m.tone_count_use = (uint32_t)cwk_m.max_tones;
  cwk_m.sync_log2 = CWK_VCE_SYNC_PERIOD_RESET;
  cwk_m.sym_sync_log2 = CWK_VCE_SYNC_PERIOD_RESET;
  cwk_m.pilot_shift = CWK_VCE_PILOT_SHIFT_RESET;
  cwk_m.pilot_seed = CWK_VCE_PILOT_SEED_RESET;
  cwk_m.event_status = 0;
  cwk_m.event_enable = 0;
  cwk_m.host_addr = 0;
  memset(cwk_m.host_wdata, 0, sizeof cwk_m.host_wdata);
  memset(cwk_m.host_rdata, 0, sizeof cwk_m.host_rdata);
  cwk_m.host_done_bit = 0;
  for (slot = 0; slot < CWK_LANES; slot++) {
    cwk_m.step_exp[slot] = CWK_VCE_STEP_EXP_RESET;
  }
  cwk_m.update_ctrl = CWK_VCE_UPDATE_CTRL_RESET;
  cwk_m.clip_track = CWK_VCE_CLIP_TRACK_RESET;
  cwk_m.clip_join = CWK_VCE_CLIP_JOIN_RESET;
  cwk_m.gate = CWK_VCE_GATE_RESET;
  cwk_m.collapse_thresh = CWK_VCE_COLLAPSE_RESET;
  memset(cwk_m.tone_scale, 0, sizeof cwk_m.tone_scale);

  /* counters and statistics */
  cwk_m.symbol_count = 0;
  cwk_m.malformed_count = 0;
  cwk_m.overrun_count = 0;
  cwk_m.pass_count = 0;
  cwk_m.sat_count = 0;
  cwk_m.lane_cycles = 0;
  memset(cwk_m.energy_last, 0, sizeof cwk_m.energy_last);
  memset(cwk_m.energy_full, 0, sizeof cwk_m.energy_full);
  memset(cwk_m.accepted_count, 0, sizeof cwk_m.accepted_count);
  memset(cwk_m.power_est, 0, sizeof cwk_m.power_est);
  memset(cwk_m.power_valid, 0, sizeof cwk_m.power_valid);
  memset(cwk_m.gated_count, 0, sizeof cwk_m.gated_count);
  memset(cwk_m.collapse_count, 0, sizeof cwk_m.collapse_count);
  cwk_gate_reset();
  cwk_m.gate_prev_valid = 0;
  cwk_m.gate_prev_effective = 0;
  cwk_m.gate_prev_joining = 0;
  cwk_m.collapse_pending = 0;

  /* lines */
  for (line = 0; line < CWK_LINES; line++) {
    cwk_m.line_state[line] = CWK_VCE_LINE_IDLE;
    cwk_m.pend_state_op[line] = -1;
    cwk_m.pend_mask_op[line] = -1;
  }
  cwk_m.line_mask = 0;
  cwk_m.effective = 0;
  cwk_m.batch_flag = 0;
  memset(cwk_m.join_record, 0, sizeof cwk_m.join_record);
  cwk_m.clear_set = 0;
  cwk_m.clear_join = 0;
  cwk_m.pass_clear = 0;
  cwk_m.pass_completes = 0;
  cwk_m.batch_passes = 0;
  cwk_m.join_last_tones = 0;
  cwk_m.join_fill_seen = 0;
  cwk_m.activate_next = 0;
  cwk_m.batch_done = 0;
  cwk_m.fold_set = 0;
  cwk_m.fold_line = -1;
  cwk_m.fold_active = 0;
  cwk_m.fold_taken = 0;
  cwk_m.fold_taken_until = INT64_MIN / 2;

  /* epochs, passes and confirmations */
  cwk_m.epoch = 0;
  cwk_m.pass_pending = 0;
  cwk_m.pass_tones = 0;
  cwk_m.port_coef_valid = 0;
  cwk_m.pass_end_cycle = INT64_MIN / 2;
  cwk_m.mark_epoch = -1;
  cwk_m.mark_tone = 0;
  cwk_m.fill_unconfirmed = 0;
  cwk_m.host_unconfirmed = 0;
  cwk_m.host_rdata_unsure = 0;
  cwk_m.event_sticky_unsure = 0;
  cwk_m.cmd_error_raise = INT64_MIN;
  cwk_m.host_held = 0;
  cwk_m.cmd_error_shown = INT64_MIN;
  cwk_m.pass_count_unsure = 0;
  cwk_m.sat_count_unsure = 0;
  cwk_m.held_write = 0;

  /* streams: beats inside the block are lost */
  cwk_m.in_symbol = 0;
  cwk_m.in_error = 0;
  cwk_m.tone_fill = 0;
  cwk_m.queue_head = 0;
  cwk_m.queue_count = 0;
  memset(cwk_m.syms, 0, cwk_m.sym_cap * sizeof(cwk_sym_t));
}
