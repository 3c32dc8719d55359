/* ============================================================================
 * cwk_pcd_model.c : precoder streams, packets and arithmetic
 * ============================================================================ */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cwk_pcd_model.h"
#include "cwk_pcd_model_int.h"

pcd_model_t pcd_m;

/* ============================================================================
 * Helpers
 * ============================================================================ */

void pcd_error(const char *format, ...) {
  va_list args;

  va_start(args, format);
  vsnprintf(pcd_m.last_error, sizeof pcd_m.last_error, format, args);
  va_end(args);
  pcd_m.errors++;
}

uint32_t pcd_bits(const uint32_t *vector, int low, int width) {
  uint32_t value = 0;
  int bit;

  for (bit = 0; bit < width; bit++) {
    int index = low + bit;

    value |= ((vector[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}

static void pcd_set_bits(uint32_t *vector, int low, int width,
                         uint32_t value) {
  int bit;

  for (bit = 0; bit < width; bit++) {
    int index = low + bit;
    uint32_t one = 1u << (index % 32);

    if ((value >> bit) & 1u) {
      vector[index / 32] |= one;
    } else {
      vector[index / 32] &= ~one;
    }
  }
}

static int pcd_ceil_div(int a, int b) {
  return (a + b - 1) / b;
}

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

/* convergent rounding of value / 2^shift */
int64_t pcd_round(int64_t value, int shift) {
  int64_t quotient;
  int64_t remainder;
  int64_t half;

  if (shift == 0) {
    return value;
  }
  quotient = value >> shift;
  remainder = value - quotient * ((int64_t)1 << shift);
  half = (int64_t)1 << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) {
    quotient++;
  }
  return quotient;
}

int64_t pcd_sat(int64_t value, int width) {
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));

  if (value > high) {
    return high;
  }
  if (value < low) {
    return low;
  }
  return value;
}

int64_t pcd_wrap(int64_t value, int width) {
  uint64_t mask = ((uint64_t)1 << width) - 1;
  int64_t low = (int64_t)((uint64_t)value & mask);

  if (low >= ((int64_t)1 << (width - 1))) {
    low -= (int64_t)1 << width;
  }
  return low;
}

static int32_t pcd_half(uint32_t word, int high) {
  return (int32_t)(int16_t)(high ? (word >> 16) : (word & 0xFFFFu));
}

/* Feedback rows in order positions, then the feedforward in line
   coordinates. Returns the number of saturated output samples. */
int pcd_precode(const pcd_set_t *set, const int16_t *u_re,
                const int16_t *u_im, const uint8_t *codes,
                uint32_t effective, int linear, int16_t *x_re,
                int16_t *x_im) {
  int lines = pcd_m.num_lines;
  int64_t v_re[PCD_MAX_LINES];
  int64_t v_im[PCD_MAX_LINES];
  int saturated = 0;
  int k;
  int i;

  /* feedback */
  for (k = 0; k < lines; k++) {
    int line = set->order[k];
    int64_t s_re = 0;
    int64_t s_im = 0;
    int64_t w_re;
    int64_t w_im;
    int m;

    if (!((effective >> line) & 1u)) {
      v_re[line] = 4 * (int64_t)u_re[line];
      v_im[line] = 4 * (int64_t)u_im[line];
      continue;
    }
    for (m = 0; m < k; m++) {
      int source = set->order[m];
      int64_t c_re = set->b_re[k][m];
      int64_t c_im = set->b_im[k][m];

      if (!((effective >> source) & 1u)) {
        continue;
      }
      s_re += c_re * v_re[source] - c_im * v_im[source];
      s_im += c_re * v_im[source] + c_im * v_re[source];
    }
    w_re = 4 * (int64_t)u_re[line] - pcd_round(s_re, PCD_COEF_FRAC + set->scale_b);
    w_im = 4 * (int64_t)u_im[line] - pcd_round(s_im, PCD_COEF_FRAC + set->scale_b);
    if (linear || codes[line] < 2) {
      v_re[line] = pcd_sat(w_re, PCD_V_W);
      v_im[line] = pcd_sat(w_im, PCD_V_W);
    } else {
      int bits = codes[line];
      int n_re = (bits + 1) / 2;
      int n_im = bits / 2;

      v_re[line] = pcd_wrap(w_re, n_re + PCD_MOD_BASE + 1);
      v_im[line] = pcd_wrap(w_im, n_im + PCD_MOD_BASE + 1);
    }
  }

  /* feedforward */
  for (i = 0; i < lines; i++) {
    int shift = PCD_COEF_FRAC + set->scale_p;
    int64_t a_re = v_re[i] * ((int64_t)1 << shift);
    int64_t a_im = v_im[i] * ((int64_t)1 << shift);
    int64_t r_re;
    int64_t r_im;
    int j;

    if ((effective >> i) & 1u) {
      for (j = 0; j < lines; j++) {
        int64_t c_re = set->p_re[i][j];
        int64_t c_im = set->p_im[i][j];

        if (j == i || !((effective >> j) & 1u)) {
          continue;
        }
        a_re += c_re * v_re[j] - c_im * v_im[j];
        a_im += c_re * v_im[j] + c_im * v_re[j];
      }
    }
    r_re = pcd_round(a_re, shift + 2);
    r_im = pcd_round(a_im, shift + 2);
    x_re[i] = (int16_t)pcd_sat(r_re, PCD_SAMPLE_W);
    x_im[i] = (int16_t)pcd_sat(r_im, PCD_SAMPLE_W);
    if (x_re[i] != r_re || x_im[i] != r_im) {
      saturated++;
    }
  }
  return saturated;
}

/* ============================================================================
 * Memories
 * ============================================================================ */

void pcd_identity_word(int ram, int tone, int word, uint32_t *out) {
  int k;

  memset(out, 0, PCD_WORD_U32 * sizeof(uint32_t));
  if (ram == PCD_RAM_FB && word == 0) {
    for (k = 0; k < PCD_MAX_LINES; k++) {
      pcd_set_bits(out, 4 * k, 4, (uint32_t)k);
    }
    pcd_set_bits(out, 80, 16, (uint32_t)tone);
  }
}

static void pcd_fill_image(void) {
  int tone;
  int word;

  for (tone = 0; tone < pcd_m.max_tones; tone++) {
    for (word = 0; word < pcd_m.sb; word++) {
      pcd_identity_word(PCD_RAM_FB, tone, word,
                        pcd_m.fb[tone * pcd_m.sb + word].w);
    }
    for (word = 0; word < pcd_m.sp; word++) {
      pcd_identity_word(PCD_RAM_FF, tone, word,
                        pcd_m.ff[tone * pcd_m.sp + word].w);
    }
  }
}

/* Returns 1 for a word the block uses, with its committed value */
int pcd_model_image_word(int ram, int addr, svBitVecVal *word) {
  int stride = ram == PCD_RAM_FB ? pcd_m.sb : pcd_m.sp;
  int used = ram == PCD_RAM_FB ? pcd_m.wb : pcd_m.wp;
  int tone = addr / stride;
  const pcd_word_t *image = ram == PCD_RAM_FB ? pcd_m.fb : pcd_m.ff;

  memset(word, 0, PCD_WORD_U32 * sizeof(uint32_t));
  if (addr < 0 || tone >= pcd_m.max_tones || addr % stride >= used) {
    return 0;
  }
  memcpy(word, image[addr].w, PCD_WORD_U32 * sizeof(uint32_t));
  return 1;
}

/* B of row k in order positions and P in line coordinates, from the words */
void pcd_decode_set(int tone, pcd_set_t *set) {
  const pcd_word_t *fb = &pcd_m.fb[tone * pcd_m.sb];
  const pcd_word_t *ff = &pcd_m.ff[tone * pcd_m.sp];
  int lines = pcd_m.num_lines;
  int groups = pcd_m.beats;
  int cycles = 4 * groups - 1;
  int base = 1;
  int k;
  int w;

  memset(set, 0, sizeof *set);
  for (k = 0; k < PCD_MAX_LINES; k++) {
    set->order[k] = (int)pcd_bits(fb[0].w, 4 * k, 4);
  }
  set->tag = (int)pcd_bits(fb[0].w, 64, 8);
  set->scale_b = (int)pcd_bits(fb[0].w, 72, 3);
  set->scale_p = (int)pcd_bits(fb[0].w, 76, 3);

  for (k = 1; k < lines; k++) {
    int words = pcd_ceil_div(k, 4);
    int j;

    for (j = 0; j < words; j++) {
      int lane;

      for (lane = 0; lane < PCD_LANES; lane++) {
        int m = 4 * j + lane;
        uint32_t part = fb[base + j].w[lane];

        if (m < k) {
          set->b_re[k][m] = pcd_half(part, 0);
          set->b_im[k][m] = pcd_half(part, 1);
        }
      }
    }
    base += words;
  }

  for (w = 0; w < pcd_m.wp; w++) {
    int group = w / cycles;
    int cycle = w % cycles;
    int lane;

    for (lane = 0; lane < PCD_LANES; lane++) {
      int diagonal = 4 * group + lane;
      int p = cycle < diagonal ? cycle : cycle + 1;
      int out_line = 4 * (p / 4) + lane;
      int in_line = 4 * group + (p % 4);
      uint32_t part = ff[w].w[lane];

      if (out_line < lines && in_line < PCD_MAX_LINES) {
        set->p_re[out_line][in_line] = pcd_half(part, 0);
        set->p_im[out_line][in_line] = pcd_half(part, 1);
      }
    }
  }
}

/* ============================================================================
 * Set-up and reset
 * ============================================================================ */

void pcd_model_init(int num_lines, int max_tones) {
  free(pcd_m.fb);
  free(pcd_m.ff);
  free(pcd_m.out);
  memset(&pcd_m, 0, sizeof pcd_m);

  pcd_m.num_lines = num_lines;
  pcd_m.max_tones = max_tones;
  pcd_m.beats = pcd_ceil_div(num_lines, 4);
  pcd_m.wb = 1;
  {
    int k;

    for (k = 1; k < num_lines; k++) {
      pcd_m.wb += pcd_ceil_div(k, 4);
    }
  }
  pcd_m.sb = pcd_ceil_div(pcd_m.wb, 8) * 8;
  pcd_m.wp = pcd_m.beats * (4 * pcd_m.beats - 1);
  pcd_m.sp = 1;
  while (pcd_m.sp < pcd_m.wp) {
    pcd_m.sp *= 2;
  }
  pcd_m.pkt_beats = pcd_m.wb + pcd_m.wp;

  pcd_m.fb = calloc((size_t)max_tones * (size_t)pcd_m.sb, sizeof(pcd_word_t));
  pcd_m.ff = calloc((size_t)max_tones * (size_t)pcd_m.sp, sizeof(pcd_word_t));
  pcd_m.out_size = 4096;
  pcd_m.out = calloc(pcd_m.out_size, sizeof(pcd_out_t));
  if (pcd_m.fb == NULL || pcd_m.ff == NULL || pcd_m.out == NULL) {
    fprintf(stderr, "pcd model: out of memory\n");
    exit(2);
  }
  pcd_model_reset();
}

void pcd_model_reset(void) {
  pcd_fill_image();
  pcd_regs_reset();
  pcd_m.in_symbol = 0;
  pcd_m.in_error = 0;
  pcd_m.tone_fill = 0;
  pcd_m.out_head = 0;
  pcd_m.out_tail = 0;
  pcd_m.pkt_beat = 0;
  pcd_m.pkt_bad = 0;
  pcd_m.outstanding = 0;
  pcd_m.started_tone = -1;
  pcd_m.started_tag = 0;
  pcd_m.set_deferred = 0;
}

int pcd_model_size(int what) {
  switch (what) {
    case 0:  return pcd_m.beats;
    case 1:  return pcd_m.wb;
    case 2:  return pcd_m.sb;
    case 3:  return pcd_m.wp;
    case 4:  return pcd_m.sp;
    default: return pcd_m.pkt_beats;
  }
}

/* ============================================================================
 * Expected egress beats
 * ============================================================================ */

static pcd_out_t *pcd_out_at(size_t index) {
  return &pcd_m.out[index % pcd_m.out_size];
}

static size_t pcd_out_push(const uint32_t *data, const uint32_t *tuser,
                           int tlast) {
  pcd_out_t *entry;

  if (pcd_m.out_tail - pcd_m.out_head == pcd_m.out_size) {
    size_t old_size = pcd_m.out_size;
    pcd_out_t *grown = calloc(2 * old_size, sizeof(pcd_out_t));
    size_t n;

    if (grown == NULL) {
      fprintf(stderr, "pcd model: out of memory\n");
      exit(2);
    }
    for (n = pcd_m.out_head; n != pcd_m.out_tail; n++) {
      grown[n % (2 * old_size)] = pcd_m.out[n % old_size];
    }
    free(pcd_m.out);
    pcd_m.out = grown;
    pcd_m.out_size = 2 * old_size;
  }
  entry = pcd_out_at(pcd_m.out_tail);
  memcpy(entry->data, data, sizeof entry->data);
  entry->user[0] = tuser[0];
  entry->user[1] = tuser[1] & 0x3FFFu;
  entry->last = tlast != 0;
  entry->resolved = 0;
  return pcd_m.out_tail++;
}

static void pcd_out_bypass(size_t index) {
  pcd_out_t *entry = pcd_out_at(index);

  pcd_set_bits(entry->user, 46, 9, 1u);
  entry->resolved = 1;
}

int pcd_model_pop_beat(svBitVecVal *data, svBitVecVal *tuser, int *tlast) {
  pcd_out_t *entry;

  if (pcd_m.out_head == pcd_m.out_tail) {
    return PCD_POP_EMPTY;
  }
  entry = pcd_out_at(pcd_m.out_head);
  memcpy(data, entry->data, sizeof entry->data);
  tuser[0] = entry->user[0];
  tuser[1] = entry->user[1];
  *tlast = entry->last;
  if (!entry->resolved) {
    return PCD_POP_UNRESOLVED;
  }
  pcd_m.out_head++;
  return PCD_POP_BEAT;
}

int pcd_model_pending_beats(void) {
  return (int)(pcd_m.out_tail - pcd_m.out_head);
}

/* ============================================================================
 * Data stream
 * ============================================================================ */

static pcd_fields_t pcd_fields(const uint32_t *tuser) {
  pcd_fields_t fields;

  fields.symbol = pcd_bits(tuser, 0, 16);
  fields.sync = (int)pcd_bits(tuser, 16, 1);
  fields.line_valid = pcd_bits(tuser, 17, 16);
  fields.tone = (int)pcd_bits(tuser, 33, 11);
  fields.group = (int)pcd_bits(tuser, 44, 2);
  fields.codes = pcd_bits(tuser, 46, 16);
  return fields;
}

/* The tone in progress at a framing error leaves unprecoded. */
static int pcd_abort_tone(void) {
  size_t index;

  if (pcd_m.tone_fill == 0) {
    return 0;
  }
  for (index = pcd_m.tone_first_out;
       index < pcd_m.tone_first_out + (size_t)pcd_m.tone_fill; index++) {
    pcd_out_bypass(index);
  }
  pcd_m.tone_fill = 0;
  pcd_m.set_deferred = 0;
  return PCD_BEAT_ABORT;
}

static int pcd_mark_malformed(void) {
  if (pcd_m.in_error) {
    return 0;
  }
  pcd_m.in_error = 1;
  pcd_m.counters[PCD_CNT_MALFORMED]++;
  pcd_m.event_status |= PCD_EVENT_MALFORMED;
  return PCD_BEAT_MALFORMED;
}

static void pcd_start_symbol(const pcd_fields_t *fields) {
  uint32_t built = (uint32_t)((1u << pcd_m.num_lines) - 1u);

  pcd_m.in_symbol = 1;
  pcd_m.in_error = 0;
  pcd_m.sym_index = fields->symbol;
  pcd_m.sym_sync = fields->sync;
  pcd_m.sym_line_valid = fields->line_valid;
  pcd_m.sym_tones = (int)pcd_m.tone_count;
  pcd_m.sym_linear = fields->sync || (pcd_m.ctrl & 1u);
  pcd_m.sym_effective = pcd_m.line_enable & fields->line_valid & built;
  pcd_m.exp_tone = 0;
  pcd_m.exp_group = 0;
  pcd_m.tone_fill = 0;
  pcd_m.tone_count_cur = pcd_m.tone_count;
  pcd_m.line_effective = pcd_m.sym_effective;
  pcd_m.counters[PCD_CNT_SYMBOL]++;
}

static void pcd_emit_tone(void) {
  int16_t u_re[PCD_MAX_LINES];
  int16_t u_im[PCD_MAX_LINES];
  int16_t x_re[PCD_MAX_LINES];
  int16_t x_im[PCD_MAX_LINES];
  uint8_t codes[PCD_MAX_LINES];
  int lines = pcd_m.num_lines;
  int saturated;
  int group;
  int lane;

  memset(u_re, 0, sizeof u_re);
  memset(u_im, 0, sizeof u_im);
  memset(codes, 0, sizeof codes);
  for (group = 0; group < pcd_m.beats; group++) {
    for (lane = 0; lane < PCD_LANES; lane++) {
      int line = 4 * group + lane;

      if (line >= lines) {
        continue;
      }
      u_re[line] = (int16_t)pcd_half(pcd_m.tone_data[group][lane], 0);
      u_im[line] = (int16_t)pcd_half(pcd_m.tone_data[group][lane], 1);
      codes[line] = (uint8_t)((pcd_m.tone_codes[group] >> (4 * lane)) & 0xFu);
    }
  }

  saturated = pcd_precode(&pcd_m.tone_set, u_re, u_im, codes,
                          pcd_m.sym_effective, pcd_m.sym_linear, x_re, x_im);
  if (saturated != 0) {
    pcd_m.counters[PCD_CNT_SAT] += (uint32_t)saturated;
    pcd_m.event_status |= PCD_EVENT_OUTPUT_SAT;
  }
  pcd_m.counters[PCD_CNT_FF_BUSY] += (uint32_t)pcd_m.wp;

  for (group = 0; group < pcd_m.beats; group++) {
    pcd_out_t *entry = pcd_out_at(pcd_m.tone_first_out + (size_t)group);

    for (lane = 0; lane < PCD_LANES; lane++) {
      int line = 4 * group + lane;

      entry->data[lane] = 0;
      if (line < lines) {
        entry->data[lane] = ((uint32_t)(uint16_t)x_im[line] << 16) |
                            (uint32_t)(uint16_t)x_re[line];
      }
    }
    pcd_set_bits(entry->user, 46, 1, 0u);
    pcd_set_bits(entry->user, 47, 8, (uint32_t)pcd_m.tone_set.tag);
    entry->resolved = 1;
  }
  pcd_m.tone_fill = 0;
}

/* A held first beat takes its set once it has left the holding entry, which
   the testbench sees as the tone's header read or the next accepted beat. */
static void pcd_resolve_set(void) {
  pcd_decode_set(pcd_m.tone_number, &pcd_m.tone_set);
  pcd_m.started_tag = pcd_m.tone_set.tag;
  pcd_m.set_deferred = 0;
  if (pcd_m.tone_fill == pcd_m.beats) {
    pcd_emit_tone();
  }
}

int pcd_model_header_read(int tone) {
  if (!pcd_m.set_deferred || tone != pcd_m.tone_number) {
    return 0;
  }
  pcd_resolve_set();
  return 1;
}

int pcd_model_data_beat(const svBitVecVal *data, const svBitVecVal *tuser,
                        int tlast) {
  pcd_fields_t fields = pcd_fields((const uint32_t *)tuser);
  int groups = pcd_m.beats;
  int flags = 0;
  int held = 0;
  size_t index;

  pcd_m.started_tone = -1;
  if (pcd_m.set_deferred) {
    pcd_resolve_set();
  }

  /* a new index at tone 0 group 0 closes the open symbol, and while a tone
     is open the beat waits in the holding entry */
  if (pcd_m.in_symbol && fields.tone == 0 && fields.group == 0 &&
      fields.symbol != pcd_m.sym_index) {
    held = pcd_abort_tone() != 0;
    flags |= held ? PCD_BEAT_ABORT : 0;
    flags |= pcd_mark_malformed();
    pcd_m.in_symbol = 0;
  }
  if (!pcd_m.in_symbol) {
    pcd_start_symbol(&fields);
    flags |= PCD_BEAT_SYMBOL;
  }

  /* framing checks */
  if (!pcd_m.in_error) {
    int expected_last = pcd_m.exp_tone == pcd_m.sym_tones - 1 &&
                        pcd_m.exp_group == groups - 1;

    if (fields.tone != pcd_m.exp_tone || fields.group != pcd_m.exp_group ||
        (tlast != 0) != expected_last || fields.symbol != pcd_m.sym_index ||
        fields.sync != pcd_m.sym_sync ||
        fields.line_valid != pcd_m.sym_line_valid) {
      flags |= pcd_abort_tone();
      flags |= pcd_mark_malformed();
    }
  }

  index = pcd_out_push((const uint32_t *)data, (const uint32_t *)tuser, tlast);
  if (pcd_m.in_error) {
    pcd_out_bypass(index);
  } else {
    /* the set is taken when the first beat is admitted */
    if (pcd_m.tone_fill == 0) {
      pcd_m.tone_number = fields.tone;
      pcd_m.tone_first_out = index;
      pcd_m.started_tone = fields.tone;
      pcd_m.set_deferred = held;
      if (!held) {
        pcd_decode_set(fields.tone, &pcd_m.tone_set);
        pcd_m.started_tag = pcd_m.tone_set.tag;
      }
      flags |= PCD_BEAT_START;
    }
    memcpy(pcd_m.tone_data[pcd_m.tone_fill], data,
           PCD_WORD_U32 * sizeof(uint32_t));
    pcd_m.tone_codes[pcd_m.tone_fill] = fields.codes;
    pcd_m.tone_fill++;
    if (pcd_m.tone_fill == groups && !pcd_m.set_deferred) {
      pcd_emit_tone();
    }
    pcd_m.exp_group++;
    if (pcd_m.exp_group == groups) {
      pcd_m.exp_group = 0;
      pcd_m.exp_tone++;
    }
  }

  if (tlast) {
    pcd_m.in_symbol = 0;
  }
  return flags;
}

int pcd_model_started_tone(void) {
  return pcd_m.started_tone;
}

int pcd_model_started_tag(void) {
  return pcd_m.started_tag;
}

/* ============================================================================
 * Coefficient stream
 * ============================================================================ */

static int pcd_packet_checks(void) {
  const uint32_t *header = pcd_m.pkt[0].w;
  uint32_t seen = 0;
  int k;

  if ((int)pcd_bits(header, 80, 16) >= pcd_m.max_tones) {
    return 0;
  }
  for (k = 0; k < pcd_m.num_lines; k++) {
    int line = (int)pcd_bits(header, 4 * k, 4);

    if (line >= pcd_m.num_lines || ((seen >> line) & 1u)) {
      return 0;
    }
    seen |= 1u << line;
  }
  return 1;
}

static void pcd_commit(void) {
  int tone = (int)pcd_bits(pcd_m.pkt[0].w, 80, 16);
  int word;

  for (word = 0; word < pcd_m.wb; word++) {
    pcd_m.fb[tone * pcd_m.sb + word] = pcd_m.pkt[word];
  }
  for (word = 0; word < pcd_m.wp; word++) {
    pcd_m.ff[tone * pcd_m.sp + word] = pcd_m.pkt[pcd_m.wb + word];
  }
}

/* A packet joins the image when its last beat is accepted: a first beat of
   its tone accepted later waits for the commit. */
int pcd_model_coef_beat(const svBitVecVal *word, int tlast) {
  int beat = pcd_m.pkt_beat;
  int result = PCD_PKT_MORE;

  if (beat < PCD_MAX_PKT) {
    memcpy(pcd_m.pkt[beat].w, word, PCD_WORD_U32 * sizeof(uint32_t));
  }
  if (beat != pcd_m.pkt_beats - 1 && tlast) {
    pcd_m.pkt_bad = 1;
  }
  if (beat == pcd_m.pkt_beats - 1 && !tlast) {
    pcd_m.pkt_bad = 1;
  }
  pcd_m.pkt_beat++;
  if (!tlast) {
    return result;
  }

  if (!pcd_m.pkt_bad && pcd_packet_checks()) {
    pcd_commit();
    pcd_m.counters[PCD_CNT_PACKET]++;
    pcd_m.outstanding++;
    result = PCD_PKT_ACCEPTED;
  } else {
    pcd_m.counters[PCD_CNT_DROP]++;
    pcd_m.event_status |= PCD_EVENT_PACKET_DROP;
    result = PCD_PKT_DROPPED;
  }
  pcd_m.pkt_beat = 0;
  pcd_m.pkt_bad = 0;
  return result;
}

int pcd_model_outstanding_packets(void) {
  return pcd_m.outstanding;
}

/* The testbench has seen COMMIT_COUNT reach the accepted packets. */
void pcd_model_commits_done(void) {
  pcd_m.counters[PCD_CNT_COMMIT] += (uint32_t)pcd_m.outstanding;
  pcd_m.outstanding = 0;
}

/* ============================================================================
 * Diagnostics
 * ============================================================================ */

int pcd_model_error_count(void) {
  return pcd_m.errors;
}

const char *pcd_model_last_error(void) {
  return pcd_m.last_error;
}
