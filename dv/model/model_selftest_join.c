/* ============================================================================
 * model_selftest_join.c : join batch, row clear and FEQ tracking checks
 * ============================================================================ */

#include "model_selftest.h"

#include <string.h>

#define JOIN_LINES 4
#define OP_JOIN    0x00000
#define OP_REJOIN  0x10000
#define OP_LEAVE   0x20000
#define OP_MASK    0x30000

/* Passes of a batch that update the records, from the joining estimator
   section of the interface specification */
#define BOUND_PASSES 48

/* Sync-symbol crosstalk of line i as amplitude x w_m(k) q(t) for Walsh row
   m, which need not be a line, plus a fixed error on every tone */
static int pattern[JOIN_LINES][16];
static int fixed_re[JOIN_LINES];
static int fixed_im[JOIN_LINES];
static unsigned silent_lines;
static unsigned valid_lines;
static int join_tones;
static int rotate_tone = -1;

/* ============================================================================
 * Helpers
 * ============================================================================ */

static void push_pattern(int symbol, int sync) {
  uint32_t state = cwk_m.pilot_seed;
  int walsh = (symbol >> cwk_m.sync_log2) & 0xF;
  int amplitude = 1 << cwk_m.pilot_shift;
  int tone;

  for (tone = 0; tone < join_tones; tone++) {
    svBitVecVal data[4];
    int q_re = 1;
    int q_im = 1;
    int line;

    if (sync) {
      cwk_lfsr_pilot(&state, &q_re, &q_im);
    }
    for (line = 0; line < JOIN_LINES; line++) {
      int re = 1000;
      int im = 0;
      int row;

      if (sync) {
        re = amplitude * cwk_walsh(line, walsh) * q_re + fixed_re[line];
        im = amplitude * cwk_walsh(line, walsh) * q_im + fixed_im[line];
        for (row = 0; row < 16; row++) {
          re += pattern[line][row] * cwk_walsh(row, walsh) * q_re;
          im += pattern[line][row] * cwk_walsh(row, walsh) * q_im;
        }
      }
      /* line 0 of rotate_tone has the tap j, so it is sent times -j */
      if (line == 0 && tone == rotate_tone) {
        int swap = re;

        re = im;
        im = -swap;
      }
      if (silent_lines & (1u << line)) {
        re = 0;
        im = 0;
      }
      set_sample(data, line, re, im);
    }
    push(symbol, sync, valid_lines, tone, 0, tone == join_tones - 1, data);
  }
}

/* One symbol, drained; returns whether a pass started */
static int join_symbol(int symbol, int sync) {
  int pending;

  push_pattern(symbol, sync);
  pending = cwk_model_pass_pending();
  CHECK_EQ("join drained", drain(), 0);
  return pending;
}

static void finish_pass(void) {
  if (cwk_model_pass_pending()) {
    cwk_model_pass_done();
  }
}

/* Part of entry (i, j) on a tone, in image E (next 0) or E+1 (next 1) */
static int entry(int i, int j, int tone, int next, int imaginary) {
  svBitVecVal word[4];
  int address = tone * cwk_m.coef_stride + cwk_m.pair_word[i][j];

  if (next) {
    if (!cwk_model_ram_read_next(0, address, word)) {
      return 0x7FFFFFFF;
    }
  } else {
    cwk_model_ram_read(0, address, word);
  }
  return imaginary ? sample_im(word, i % 4) : sample_re(word, i % 4);
}

static uint32_t tap_of(int line, int tone, int next) {
  svBitVecVal word[4];

  if (next) {
    if (!cwk_model_ram_read_next(1, tone * 4, word)) {
      return 0xFFFFFFFFu;
    }
  } else {
    cwk_model_ram_read(1, tone * 4, word);
  }
  return word[line];
}

static void tap_set(int line, int tone, uint32_t tap) {
  svBitVecVal word[4];

  cwk_model_ram_read(1, tone * 4, word);
  word[line] = tap;
  cwk_model_ram_write(1, tone * 4, word);
}

static int command(int op, int lines) {
  int error;

  cwk_model_apb_write(0x040, 0xFF, 0xF);
  CHECK_EQ("command write", cwk_model_apb_write(0x028, op | lines, 0xF), 0);
  error = (reg_read(0x040) & 0x2) != 0;
  cwk_model_apb_write(0x040, 0xFF, 0xF);
  return error;
}

static void join_registers(void) {
  CHECK_EQ("join period", cwk_model_apb_write(0x01C, 4, 0xF), 0);
  CHECK_EQ("join tones", cwk_model_apb_write(0x010, join_tones, 0xF), 0);
  CHECK_EQ("join pilot", cwk_model_apb_write(0x020, 12, 0xF), 0);
  CHECK_EQ("join seed", cwk_model_apb_write(0x024, 1, 0xF), 0);
  CHECK_EQ("join collapse", cwk_model_apb_write(0x0E0, 0, 0xF), 0);
  CHECK_EQ("join feq", cwk_model_apb_write(0x008, 1, 0xF), 0);
  CHECK_EQ("join scales", cwk_model_apb_write(0x100, 0x702, 0xF), 0);
}

/* Four lines, unity taps, pilot shift 12, seed 1, group scales 2, 0, 7 */
static void join_setup(int join_en, int feq_track, int tones, int zero_coef) {
  svBitVecVal unity[4];
  svBitVecVal zero[4] = {0, 0, 0, 0};
  int tone;
  int word;

  cwk_model_init(JOIN_LINES, 64, join_en, feq_track, 51);
  cwk_model_set_join_built(1);
  memset(pattern, 0, sizeof pattern);
  memset(fixed_re, 0, sizeof fixed_re);
  memset(fixed_im, 0, sizeof fixed_im);
  silent_lines = 0;
  valid_lines = 0xF;
  rotate_tone = -1;
  join_tones = tones;
  join_registers();
  for (word = 0; word < 4; word++) {
    unity[word] = tap_word(4096, 0, 12);
  }
  for (tone = 0; tone < 64; tone++) {
    cwk_model_ram_write(1, tone * 4, unity);
    for (word = 0; zero_coef && word < cwk_m.coef_words; word++) {
      cwk_model_ram_write(0, tone * cwk_m.coef_stride + word, zero);
    }
  }
}

/* ============================================================================
 * Estimates, modular sums and batch completion
 * ============================================================================ */

/* Row 2 carries 250 w_0 + 2000 w_5, so with the w_5 = +1 indices first its
   sum with line 0 runs to 8 x 4500 = 36000, which wraps, before it ends at
   16 x 500 = 8000. Row 0 carries 5 w_2, row 3 carries 7 w_0. */
static void test_join_estimate(void) {
  static const int order[16] = {0, 2, 5, 7, 8, 10, 13, 15,
                                1, 3, 4, 6, 9, 11, 12, 14};
  static const int tones[3] = {0, 20, 40};
  static const int c20[3] = {-8000, -2000, -32768};
  static const int c02[3] = {-160, -40, -5120};
  static const int c30[3] = {-224, -56, -7168};
  int kept_10;
  int n;
  int g;

  join_setup(1, 0, 48, 0);
  pattern[0][2] = 5;
  pattern[2][0] = 250;
  pattern[2][5] = 2000;
  pattern[3][0] = 7;
  kept_10 = entry(1, 0, 0, 0, 0);

  /* refusals before the batch */
  CHECK_EQ("feq off", cwk_model_apb_write(0x008, 0, 0xF), 0);
  CHECK_EQ("join without feq refused", command(OP_JOIN, 0x4), 1);
  CHECK_EQ("nothing pending", reg_read(0x038), 0);
  CHECK_EQ("feq on", cwk_model_apb_write(0x008, 1, 0xF), 0);
  CHECK_EQ("leave idle refused", command(OP_LEAVE, 0x2), 1);
  CHECK_EQ("rejoin 0", command(OP_REJOIN, 0x1), 0);
  CHECK_EQ("join 2", command(OP_JOIN, 0x4), 0);
  CHECK_EQ("second join before boundary", command(OP_JOIN, 0x8), 0);
  CHECK_EQ("join pending", reg_read(0x038), 0xD);
  CHECK_EQ("no batch yet", reg_read(0x014) & 0x8, 0);

  /* seeding after the batch starts */
  for (n = 0; n < 3; n++) {
    CHECK_EQ("join seeding", join_symbol(4096 + 16 * n, 1), 0);
  }
  CHECK_EQ("joining states", reg_read(0x02C), 0x52);
  CHECK_EQ("batch status", reg_read(0x014) & 0x8, 0x8);
  CHECK_EQ("effective during batch", cwk_model_effective(), 0x1);
  CHECK_EQ("join during batch", command(OP_JOIN, 0x2), 1);
  CHECK_EQ("rejoin during batch", command(OP_REJOIN, 0x2), 1);

  for (n = 0; n < 16; n++) {
    CHECK_EQ("join pass", join_symbol(8192 + 16 * order[n], 1), 1);
    if (n == 7) {
      CHECK_EQ("wrapped sum re", entry(2, 0, 0, 1, 0), 36000 - 65536);
      CHECK_EQ("wrapped sum im", entry(2, 0, 0, 1, 1), 0);
      CHECK_EQ("raw sum at scale 7", entry(2, 0, 40, 1, 0), 36000 - 65536);
      CHECK_EQ("partial column sum", entry(0, 2, 0, 1, 0), 80);
      CHECK_EQ("cancelled partial", entry(2, 1, 0, 1, 0), 0);
      CHECK_EQ("record after 8", cwk_model_join_record(2), 0xA5A5);
    }
    CHECK_EQ("estimate batch passes", cwk_model_batch_passes(), n + 1);
    if (n == 15) {
      CHECK_EQ("batch until activation", reg_read(0x02C), 0x52);
      for (g = 0; g < 3; g++) {
        CHECK_EQ("estimate 2,0", entry(2, 0, tones[g], 1, 0), c20[g]);
        CHECK_EQ("estimate 0,2", entry(0, 2, tones[g], 1, 0), c02[g]);
        CHECK_EQ("estimate 3,0", entry(3, 0, tones[g], 1, 0), c30[g]);
        CHECK_EQ("estimate 3,0 im", entry(3, 0, tones[g], 1, 1), 0);
        CHECK_EQ("estimate 2,1", entry(2, 1, tones[g], 1, 0), 0);
        CHECK_EQ("estimate 2,3", entry(2, 3, tones[g], 1, 0), 0);
        CHECK_EQ("estimate 0,3", entry(0, 3, tones[g], 1, 0), 0);
        CHECK_EQ("estimate 3,2", entry(3, 2, tones[g], 1, 1), 0);
      }
      CHECK_EQ("idle row kept", entry(1, 0, 0, 1, 0), kept_10);
    }
    finish_pass();
  }

  /* the batch becomes ACTIVE at the next boundary */
  CHECK_EQ("joined before boundary", reg_read(0x040) & 0x20, 0);
  join_symbol(8193, 0);
  CHECK_EQ("joined states", reg_read(0x02C), 0xA2);
  CHECK_EQ("join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("batch over", reg_read(0x014) & 0x8, 0);
  CHECK_EQ("joined effective", cwk_model_effective(), 0xD);
  CHECK_EQ("estimate committed", entry(2, 0, 0, 0, 0), -8000);
  CHECK_EQ("join after batch", command(OP_JOIN, 0x2), 0);
  CHECK_EQ("records before next batch", cwk_model_join_record(0), 0xFFFF);
  join_symbol(8194, 0);
  CHECK_EQ("next batch runs", cwk_model_batch_runs(), 1);
  CHECK_EQ("records cleared at batch start", cwk_model_join_record(0), 0);
  CHECK_EQ("count cleared at batch start", cwk_model_batch_passes(), 0);
  CHECK_EQ("estimate model errors", cwk_model_error_count(), 0);
}

/* Three seeding sync symbols, then four passes that record indices 0 to 3 */
static void record_four_indices(const char *seeding, const char *pass) {
  int n;

  for (n = 0; n < 3; n++) {
    CHECK_EQ(seeding, join_symbol(4096 + 256 * n, 1), 0);
  }
  for (n = 0; n < 4; n++) {
    CHECK_EQ(pass, join_symbol(16 * n, 1), 1);
    finish_pass();
  }
}

/* ============================================================================
 * A joining line leaves, an effective row leaves the sets
 * ============================================================================ */

static void test_join_leave(void) {
  static const int rest[12] = {7, 8, 9, 10, 11, 12, 13, 14, 15, 4, 5, 6};
  int partial;
  int tone;
  int n;

  join_setup(1, 0, 16, 1);
  pattern[0][2] = 5;
  pattern[1][3] = 6;
  pattern[2][0] = 40;
  pattern[3][1] = 30;
  CHECK_EQ("leave rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("leave join", command(OP_JOIN, 0xC), 0);
  record_four_indices("leave seeding", "leave pass");
  CHECK_EQ("row 0 record", cwk_model_join_record(0), 0xF);
  partial = entry(0, 2, 0, 0, 0);
  CHECK_RANGE("row 0 partial sum", partial, 30, 50);

  /* MASK line 0 and LEAVE joining line 3 at the next boundary */
  CHECK_EQ("mask 0", command(OP_MASK, 0x1), 0);
  CHECK_EQ("leave joining 3", command(OP_LEAVE, 0x8), 0);
  CHECK_EQ("clear pass", join_symbol(16 * 4, 1), 1);
  CHECK_EQ("left line idle", reg_read(0x02C), 0x1A);
  CHECK_EQ("clear set", cwk_model_clear_set(), 0x8);
  CHECK_EQ("batch still runs", reg_read(0x014) & 0x8, 0x8);
  CHECK_EQ("masked effective", cwk_model_effective(), 0x2);
  for (tone = 0; tone < 16; tone++) {
    CHECK_EQ("row 3 cleared", entry(3, 0, tone, 1, 0) | entry(3, 1, tone, 1, 1) |
                                  entry(3, 2, tone, 1, 0),
             0);
    CHECK_EQ("column 3 cleared", entry(0, 3, tone, 1, 0) |
                                     entry(1, 3, tone, 1, 1) |
                                     entry(2, 3, tone, 1, 0),
             0);
  }
  CHECK_EQ("clear moves nothing else", entry(0, 2, 0, 1, 0), partial);
  CHECK_EQ("clear keeps row 2", entry(2, 0, 5, 1, 0), entry(2, 0, 5, 0, 0));
  CHECK_EQ("clear set held", cwk_model_clear_set(), 0x8);
  finish_pass();
  CHECK_EQ("clear set emptied", cwk_model_clear_set(), 0);

  /* rows 1 and 2 finish their records; row 0 is no longer in the sets */
  CHECK_EQ("leave reseed 2", join_symbol(16 * 5 + 4096, 1), 0);
  CHECK_EQ("leave reseed 3", join_symbol(16 * 6 + 4096, 1), 0);
  for (n = 0; n < 12; n++) {
    CHECK_EQ("leave rest pass", join_symbol(16 * rest[n], 1), 1);
    if (n == 11) {
      CHECK_EQ("stale partial before", entry(0, 2, 0, 0, 0), partial);
      CHECK_EQ("stale partial zeroed", entry(0, 2, 3, 1, 0) | entry(0, 2, 3, 1, 1),
               0);
      CHECK_EQ("row 2 estimate", entry(2, 0, 3, 1, 0), -16 * 80);
      CHECK_EQ("column 2 estimate", entry(1, 2, 3, 1, 0), 0);
    }
    finish_pass();
  }
  join_symbol(16 * 7 + 1, 0);
  CHECK_EQ("left batch states", reg_read(0x02C), 0x2A);
  CHECK_EQ("left batch done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("leave model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * A pass that only clears beside a joiner outside the line-valid mask
 * ============================================================================ */

/* Lines 2 and 3 join and record four indices. LEAVE takes 3 to the clear
   set at the boundary of a sync symbol whose mask holds line 3 only, so its
   effective and joining sets are empty and its pass only clears. Line 2 is
   still JOINING with an incomplete record, so the batch runs on until the
   record is full. */
static void test_join_outside_mask(void) {
  static const int rest[12] = {4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  int partial;
  int passes;
  int n;

  join_setup(1, 0, 4, 1);
  pattern[0][2] = 5;
  pattern[2][0] = 40;
  pattern[3][1] = 30;
  CHECK_EQ("outside rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("outside join", command(OP_JOIN, 0xC), 0);
  record_four_indices("outside seeding", "outside pass");
  CHECK_EQ("outside record", cwk_model_join_record(2), 0xF);
  partial = entry(2, 0, 1, 0, 0);
  passes = cwk_model_batch_passes();

  CHECK_EQ("outside leave", command(OP_LEAVE, 0x8), 0);
  valid_lines = 0x8;
  CHECK_EQ("clear only pass", join_symbol(4096 + 16 * 4, 1), 1);
  CHECK_EQ("clear only sets", cwk_model_effective(), 0);
  finish_pass();
  valid_lines = 0xF;
  join_symbol(16 * 4 + 1, 0);
  CHECK_EQ("joiner outside mask stays", reg_read(0x02C), 0x1A);
  CHECK_EQ("no join done", reg_read(0x040) & 0x20, 0);
  CHECK_EQ("clear pass counted", cwk_model_batch_passes(), passes + 1);
  CHECK_EQ("partial sum kept", entry(2, 0, 1, 0, 0), partial);
  CHECK_EQ("clear of the leaver", entry(2, 3, 1, 0, 0) | entry(3, 2, 1, 0, 1), 0);

  /* the sets changed, so three seeding rows, then the rest of the record */
  for (n = 0; n < 3; n++) {
    CHECK_EQ("outside reseed", join_symbol(4096 + 256 * (n + 3), 1), 0);
  }
  for (n = 0; n < 12; n++) {
    CHECK_EQ("outside rest pass", join_symbol(16 * rest[n], 1), 1);
    finish_pass();
    if (n < 11) {
      CHECK_EQ("outside batch runs", cwk_model_batch_runs(), 1);
    }
  }
  join_symbol(16 * 16 + 1, 0);
  CHECK_EQ("outside batch states", reg_read(0x02C), 0x2A);
  CHECK_EQ("outside batch done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("outside estimate", entry(2, 0, 1, 0, 0), -16 * 80);
  CHECK_EQ("outside model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * A joining line collapses on a sync symbol
 * ============================================================================ */

static void test_join_collapse(void) {
  int before;

  join_setup(1, 0, 16, 0);
  CHECK_EQ("flag after reset", reg_read(0x014) & 0x8, 0);
  CHECK_EQ("collapse threshold", cwk_model_apb_write(0x0E0, 0x10000, 0xF), 0);
  CHECK_EQ("collapse rejoin", command(OP_REJOIN, 0x1), 0);
  CHECK_EQ("collapse join", command(OP_JOIN, 0x4), 0);
  CHECK_EQ("flag before first boundary", reg_read(0x014) & 0x8, 0);
  before = entry(0, 2, 1, 0, 1);

  /* silent on a data symbol: joining lines are judged on sync symbols */
  silent_lines = 0x4;
  CHECK_EQ("data no pass", join_symbol(1, 0), 0);
  CHECK_EQ("silent data joining", reg_read(0x02C), 0x12);
  CHECK_EQ("silent data uncounted", reg_read(0x250), 0);
  CHECK_EQ("flag from join boundary", reg_read(0x014) & 0x8, 0x8);

  /* silent on a sync symbol: IDLE, cleared by the pass the clear set starts */
  push_pattern(16, 1);
  CHECK_EQ("collapse clear pass", cwk_model_pass_pending(), 1);
  CHECK_EQ("collapse drained", drain(), 0);
  CHECK_EQ("collapsed idle", reg_read(0x02C), 0x02);
  CHECK_EQ("collapse count", reg_read(0x250), 16);
  CHECK_EQ("no disorder event", reg_read(0x040) & 0x10, 0);
  CHECK_EQ("collapse clear set", cwk_model_clear_set(), 0x4);
  CHECK_EQ("batch ended", cwk_model_batch_runs(), 0);
  CHECK_EQ("flag held past collapse", reg_read(0x014) & 0x8, 0x8);
  CHECK_EQ("collapse row", entry(2, 0, 1, 1, 0) | entry(2, 1, 1, 1, 1), 0);
  CHECK_EQ("collapse column", entry(0, 2, 1, 1, 1) | entry(3, 2, 1, 1, 0), 0);
  CHECK_EQ("collapse column before", before != 0, 1);
  CHECK_EQ("join while clearing", command(OP_JOIN, 0x4), 1);
  CHECK_EQ("rejoin while clearing", command(OP_REJOIN, 0x4), 1);
  finish_pass();
  CHECK_EQ("flag held past clear", reg_read(0x014) & 0x8, 0x8);
  CHECK_EQ("join after clear", command(OP_JOIN, 0x4), 0);
  CHECK_EQ("flag until boundary", reg_read(0x014) & 0x8, 0x8);

  /* the next boundary forms the flag again, here with a JOINING line */
  silent_lines = 0;
  join_symbol(2, 0);
  CHECK_EQ("rejoined batch", reg_read(0x02C), 0x12);
  CHECK_EQ("flag of rejoined batch", reg_read(0x014) & 0x8, 0x8);

  /* a LEAVE of the last joiner acts before the boundary forms the flag */
  CHECK_EQ("leave last joiner", command(OP_LEAVE, 0x4), 0);
  CHECK_EQ("flag before leave boundary", reg_read(0x014) & 0x8, 0x8);
  join_symbol(3, 0);
  CHECK_EQ("left joiner idle", reg_read(0x02C), 0x02);
  CHECK_EQ("flag after leave boundary", reg_read(0x014) & 0x8, 0);

  /* reset clears the flag */
  CHECK_EQ("clear after leave", join_symbol(32, 1), 1);
  finish_pass();
  CHECK_EQ("join again", command(OP_JOIN, 0x4), 0);
  join_symbol(4, 0);
  CHECK_EQ("flag before reset", reg_read(0x014) & 0x8, 0x8);
  cwk_model_reset();
  CHECK_EQ("flag after mid-run reset", reg_read(0x014) & 0x8, 0);
  CHECK_EQ("collapse model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * JOIN without the joining estimator
 * ============================================================================ */

static void test_join_minimal(void) {
  svBitVecVal data[4];
  int kept;
  int tone;

  join_setup(0, 0, 16, 0);
  kept = entry(0, 2, 3, 0, 0);
  CHECK_EQ("minimal join", command(OP_JOIN, 0x2), 0);
  CHECK_EQ("minimal pending", reg_read(0x038), 0x2);
  CHECK_EQ("minimal data", join_symbol(1, 0), 0);
  CHECK_EQ("minimal stays idle", reg_read(0x02C), 0);
  CHECK_EQ("minimal clear set", cwk_model_clear_set(), 0x2);
  CHECK_EQ("minimal not pending", reg_read(0x038), 0);
  CHECK_EQ("minimal no batch", reg_read(0x014) & 0x8, 0);
  CHECK_EQ("minimal rejoin refused", command(OP_REJOIN, 0x2), 1);
  CHECK_EQ("minimal join refused", command(OP_JOIN, 0x2), 1);
  CHECK_EQ("minimal rejoin other", command(OP_REJOIN, 0x1), 0);

  /* a sync symbol with no accepted row clears line 1 */
  CHECK_EQ("minimal clear pass", join_symbol(16, 1), 1);
  for (tone = 0; tone < 16; tone++) {
    CHECK_EQ("minimal row", entry(1, 0, tone, 1, 0) | entry(1, 3, tone, 1, 1), 0);
    CHECK_EQ("minimal column", entry(0, 1, tone, 1, 0) | entry(2, 1, tone, 1, 1),
             0);
  }
  CHECK_EQ("minimal others kept", entry(0, 2, 3, 1, 0), kept);
  CHECK_EQ("minimal pass still pending", join_symbol(2, 0), 1);
  CHECK_EQ("minimal idle state", reg_read(0x02C), 0x2);
  finish_pass();

  /* cleared but not yet ACTIVE: JOIN and REJOIN still refused */
  CHECK_EQ("minimal clear set left", cwk_model_clear_set(), 0);
  CHECK_EQ("minimal rejoin before activation", command(OP_REJOIN, 0x2), 1);
  CHECK_EQ("minimal join before activation", command(OP_JOIN, 0x2), 1);
  CHECK_EQ("minimal nothing pending", reg_read(0x038), 0);
  join_symbol(3, 0);
  CHECK_EQ("minimal active", reg_read(0x02C), 0xA);
  CHECK_EQ("minimal join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("minimal effective", cwk_model_effective(), 0x3);

  /* a malformed sync symbol still starts the clear */
  CHECK_EQ("minimal join 2", command(OP_JOIN, 0x4), 0);
  join_symbol(4, 0);
  set_sample(data, 0, 1, 0);
  set_sample(data, 1, 1, 0);
  set_sample(data, 2, 1, 0);
  set_sample(data, 3, 1, 0);
  push(32, 1, 0xF, 0, 0, 0, data);
  push(32, 1, 0xF, 2, 0, 0, data);
  for (tone = 3; tone < 16; tone++) {
    push(32, 1, 0xF, tone, 0, tone == 15, data);
  }
  CHECK_EQ("malformed counted", reg_read(0x0A4), 1);
  CHECK_EQ("malformed clear pass", cwk_model_pass_pending(), 1);
  CHECK_EQ("malformed drained", drain(), 0);
  CHECK_EQ("malformed row", entry(2, 0, 7, 1, 0) | entry(2, 1, 7, 1, 1), 0);
  CHECK_EQ("malformed column", entry(0, 2, 7, 1, 0) | entry(3, 2, 7, 1, 1), 0);
  finish_pass();
  join_symbol(5, 0);
  CHECK_EQ("malformed joined", reg_read(0x02C), 0x2A);
  CHECK_EQ("minimal model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Pass limit of a batch
 * ============================================================================ */

/* Line 1 is in service beside the joiners. Its error carries
   400 (w_0 - w_1), which is 0 on even Walsh indices and 800 on odd ones,
   over a floor of 10 and the crosstalk 30 w_2 of joiner 2. The odd rows are
   about 28 dB above the even ones. Each refusal lifts the average by
   MARGIN and each accepted even row takes an eighth of the gap back, so the
   average settles about 10.5 dB above the even rows and the gate still
   refuses row 1 on every odd index, with its run count back at 0 in
   between. */
static void bound_pattern(void) {
  pattern[0][2] = 5;
  pattern[1][0] = 400;
  pattern[1][1] = -400;
  pattern[1][2] = 30;
  pattern[2][0] = 250;
  pattern[3][0] = 7;
  fixed_re[1] = 10;
}

static void push_malformed_sync(int symbol) {
  svBitVecVal data[4];
  int tone;

  set_sample(data, 0, 1, 0);
  set_sample(data, 1, 1, 0);
  set_sample(data, 2, 1, 0);
  set_sample(data, 3, 1, 0);
  for (tone = 0; tone < join_tones; tone++) {
    if (tone != 1) {
      push(symbol, 1, 0xF, tone, 0, tone == join_tones - 1, data);
    }
  }
}

static int stat_of(int line, int field) {
  return reg_read(0x200 + 0x20 * line + field);
}

/* Lines 0 and 1 in service, lines 2 and 3 join. Rows 0, 2 and 3 complete in
   the 16th pass, row 1 stops at 0x5555, and the 48th pass ends the batch. */
static void test_batch_bound(void) {
  static const int tones[3] = {0, 20, 40};
  static const int c20[3] = {-8000, -2000, -32768};
  static const int c30[3] = {-224, -56, -7168};
  int estimate_02[3];
  int sync = 0;
  int tone;
  int n;
  int g;

  join_setup(1, 0, 48, 1);
  bound_pattern();
  CHECK_EQ("bound rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("bound join", command(OP_JOIN, 0xC), 0);
  for (n = 0; n < 3; n++, sync++) {
    CHECK_EQ("bound seeding", join_symbol(16 * sync, 1), 0);
  }
  CHECK_EQ("bound seeding count", cwk_model_batch_passes(), 0);

  for (n = 1; n <= BOUND_PASSES; n++, sync++) {
    CHECK_EQ("bound pass", join_symbol(16 * sync, 1), 1);
    CHECK_EQ("bound still joining", reg_read(0x02C), 0x5A);
    CHECK_EQ("bound count", cwk_model_batch_passes(), n);
    CHECK_EQ("bound completes", cwk_m.pass_completes, n == BOUND_PASSES);

    if (n == 16) {
      CHECK_EQ("bound record 0", cwk_model_join_record(0), 0xFFFF);
      CHECK_EQ("bound record 1", cwk_model_join_record(1), 0x5555);
      CHECK_EQ("bound record 2", cwk_model_join_record(2), 0xFFFF);
      CHECK_EQ("bound record 3", cwk_model_join_record(3), 0xFFFF);
      CHECK_RANGE("bound row 1 partial sum", entry(1, 2, 0, 1, 0), 400, 560);
      for (g = 0; g < 3; g++) {
        estimate_02[g] = entry(0, 2, tones[g], 1, 0);
        CHECK_EQ("bound estimate 2,0", entry(2, 0, tones[g], 1, 0), c20[g]);
        CHECK_EQ("bound estimate 3,0", entry(3, 0, tones[g], 1, 0), c30[g]);
      }
      CHECK_RANGE("bound estimate 0,2", estimate_02[0], -200, -120);
    }

    if (n == BOUND_PASSES) {
      CHECK_EQ("bound last record 1", cwk_model_join_record(1), 0x5555);
      for (tone = 0; tone < join_tones; tone++) {
        CHECK_EQ("bound row 1 zeroed", entry(1, 2, tone, 1, 0) |
                                           entry(1, 2, tone, 1, 1) |
                                           entry(1, 3, tone, 1, 0) |
                                           entry(1, 3, tone, 1, 1),
                 0);
      }
      for (g = 0; g < 3; g++) {
        CHECK_EQ("bound kept 2,0", entry(2, 0, tones[g], 1, 0), c20[g]);
        CHECK_EQ("bound kept 3,0", entry(3, 0, tones[g], 1, 0), c30[g]);
        CHECK_EQ("bound kept 0,2", entry(0, 2, tones[g], 1, 0), estimate_02[g]);
      }
    }
    finish_pass();
  }

  /* the batch becomes ACTIVE at the next boundary */
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("bound joined", reg_read(0x02C), 0xAA);
  CHECK_EQ("bound join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("bound batch over", cwk_model_batch_runs(), 0);
  CHECK_EQ("bound effective", cwk_model_effective(), 0xF);
  CHECK_EQ("bound committed zero", entry(1, 3, 5, 0, 0), 0);
  CHECK_EQ("bound committed estimate", entry(2, 0, 0, 0, 0), -8000);
  CHECK_EQ("bound gated line 1", stat_of(1, 0x08), BOUND_PASSES / 2);
  CHECK_EQ("bound gated line 0", stat_of(0, 0x08), 0);
  CHECK_EQ("bound gated line 2", stat_of(2, 0x08), 0);
  CHECK_EQ("bound model errors", cwk_model_error_count(), 0);
}

/* Batch A of line 2 ends by LEAVE while its pass runs, and batch B of line 3
   starts before that pass ends. The count restarts with B, the old pass
   completes nothing, and the malformed clear pass of line 2 is not counted. */
static void test_batch_bound_restart(void) {
  int sync = 0;
  int line;
  int n;

  join_setup(1, 0, 16, 1);
  bound_pattern();
  CHECK_EQ("restart rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("restart join 2", command(OP_JOIN, 0x4), 0);
  for (n = 0; n < 3; n++, sync++) {
    CHECK_EQ("restart seeding", join_symbol(16 * sync, 1), 0);
  }
  for (n = 1; n <= 6; n++, sync++) {
    CHECK_EQ("restart pass", join_symbol(16 * sync, 1), 1);
    if (n < 6) {
      finish_pass();
    }
  }
  CHECK_EQ("restart count of A", cwk_model_batch_passes(), 6);

  /* batch A ends, batch B starts, the pass of A still runs */
  CHECK_EQ("restart leave 2", command(OP_LEAVE, 0x4), 0);
  CHECK_EQ("restart pass runs", join_symbol(16 * sync + 1, 0), 1);
  CHECK_EQ("restart A over", reg_read(0x02C), 0x0A);
  CHECK_EQ("restart clear set", cwk_model_clear_set(), 0x4);
  CHECK_EQ("restart join 3", command(OP_JOIN, 0x8), 0);
  CHECK_EQ("restart pass still runs", join_symbol(16 * sync + 2, 0), 1);
  CHECK_EQ("restart B runs", reg_read(0x02C), 0x4A);
  CHECK_EQ("restart count of B", cwk_model_batch_passes(), 0);
  CHECK_EQ("restart old pass completes nothing", cwk_m.pass_completes, 0);
  finish_pass();
  for (line = 0; line < JOIN_LINES; line++) {
    CHECK_EQ("restart records empty", cwk_model_join_record(line), 0);
  }

  /* the clear of line 2 on a malformed sync symbol */
  push_malformed_sync(16 * sync);
  sync++;
  CHECK_EQ("restart malformed clear pass", cwk_model_pass_pending(), 1);
  CHECK_EQ("restart malformed drained", drain(), 0);
  CHECK_EQ("restart malformed not counted", cwk_model_batch_passes(), 0);
  finish_pass();
  CHECK_EQ("restart clear set emptied", cwk_model_clear_set(), 0);

  for (n = 0; n < 3; n++, sync++) {
    CHECK_EQ("restart reseeding", join_symbol(16 * sync, 1), 0);
  }
  for (n = 1; n <= BOUND_PASSES; n++, sync++) {
    CHECK_EQ("restart B pass", join_symbol(16 * sync, 1), 1);
    CHECK_EQ("restart B joining", reg_read(0x02C), 0x4A);
    CHECK_EQ("restart B count", cwk_model_batch_passes(), n);
    if (n == BOUND_PASSES) {
      CHECK_EQ("restart B record 1", cwk_model_join_record(1), 0x5555);
      CHECK_EQ("restart B record 3", cwk_model_join_record(3), 0xFFFF);
      CHECK_EQ("restart B row 1 zeroed",
               entry(1, 3, 0, 1, 0) | entry(1, 3, 9, 1, 1), 0);
      CHECK_EQ("restart B estimate 3,0", entry(3, 0, 0, 1, 0), -224);
    }
    finish_pass();
  }
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("restart B joined", reg_read(0x02C), 0x8A);
  CHECK_EQ("restart B join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("restart model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Records only on sync symbols whose mask holds every joiner
 * ============================================================================ */

#define OLD_PART 8000

static void entry_set(int i, int j, int tone, int re, int im) {
  svBitVecVal word[4];
  int address = tone * cwk_m.coef_stride + cwk_m.pair_word[i][j];

  cwk_model_ram_read(0, address, word);
  set_sample(word, i % 4, re, im);
  cwk_model_ram_write(0, address, word);
}

/* Words from before the batch in the rows and columns of lines */
static void old_words(unsigned lines) {
  int tone;
  int i;
  int j;

  for (tone = 0; tone < join_tones; tone++) {
    for (i = 0; i < JOIN_LINES; i++) {
      for (j = 0; j < JOIN_LINES; j++) {
        if (i != j && ((lines >> i) & 1u || (lines >> j) & 1u)) {
          entry_set(i, j, tone, OLD_PART - 7 * tone - i, -OLD_PART + 5 * j);
        }
      }
    }
  }
}

/* Entries of rows and columns of lines in image E+1 that are not zero */
static int joiner_entries_left(unsigned lines) {
  int left = 0;
  int tone;
  int i;
  int j;

  for (tone = 0; tone < join_tones; tone++) {
    for (i = 0; i < JOIN_LINES; i++) {
      for (j = 0; j < JOIN_LINES; j++) {
        if (i != j && ((lines >> i) & 1u || (lines >> j) & 1u)) {
          left += entry(i, j, tone, 1, 0) != 0 || entry(i, j, tone, 1, 1) != 0;
        }
      }
    }
  }
  return left;
}

/* Line 3 is left out of the mask of the first five sync symbols of its
   batch with line 2. Their passes count, but add to no record and leave the
   old words of line 3's column, so the records start empty on the first
   sync symbol that holds both joiners and every estimate is formed from
   zero. */
static void test_join_late_joiner(void) {
  int sync = 0;
  int line;
  int n;

  join_setup(1, 0, 16, 1);
  pattern[0][3] = 5;
  pattern[2][0] = 250;
  pattern[3][1] = 30;
  old_words(0xC);
  CHECK_EQ("late rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("late join", command(OP_JOIN, 0xC), 0);

  valid_lines = 0x7;
  for (n = 0; n < 3; n++, sync++) {
    CHECK_EQ("late seeding", join_symbol(16 * sync, 1), 0);
  }
  for (n = 1; n <= 2; n++, sync++) {
    CHECK_EQ("late pass outside", join_symbol(16 * sync, 1), 1);
    CHECK_EQ("late passes counted", cwk_model_batch_passes(), n);
    for (line = 0; line < JOIN_LINES; line++) {
      CHECK_EQ("late no record", cwk_model_join_record(line), 0);
    }
    CHECK_EQ("late old column", entry(0, 3, 5, 1, 0), OLD_PART - 35);
    CHECK_EQ("late old row 2", entry(2, 0, 5, 1, 1), -OLD_PART);
    CHECK_EQ("late no completion", cwk_m.pass_completes, 0);
    finish_pass();
  }

  /* both joiners in the mask: new sets, three seeding rows, one period */
  valid_lines = 0xF;
  for (n = 0; n < 3; n++, sync++) {
    CHECK_EQ("late reseeding", join_symbol(16 * sync, 1), 0);
  }
  for (n = 1; n <= 16; n++, sync++) {
    CHECK_EQ("late pass", join_symbol(16 * sync, 1), 1);
    if (n == 1) {
      CHECK_EQ("late first sum from zero", entry(0, 3, 5, 1, 0),
               2 * 5 * cwk_walsh(3, sync & 15) * cwk_walsh(3, sync & 15));
      CHECK_EQ("late first record", cwk_model_join_record(0), 1 << (sync & 15));
    }
    CHECK_EQ("late completes", cwk_m.pass_completes, n == 16);
    finish_pass();
  }
  CHECK_EQ("late count", cwk_model_batch_passes(), 18);
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("late joined", reg_read(0x02C), 0xAA);
  CHECK_EQ("late join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("late estimate 0,3", entry(0, 3, 5, 0, 0), -160);
  CHECK_EQ("late estimate 0,3 im", entry(0, 3, 5, 0, 1), 0);
  CHECK_EQ("late estimate 2,0", entry(2, 0, 0, 0, 0), -8000);
  CHECK_EQ("late estimate 3,1", entry(3, 1, 9, 0, 0), -960);
  CHECK_EQ("late estimate 1,3", entry(1, 3, 9, 0, 0) | entry(1, 3, 9, 0, 1), 0);
  CHECK_EQ("late estimate 2,3", entry(2, 3, 2, 0, 0) | entry(3, 2, 2, 0, 1), 0);
  CHECK_EQ("late model errors", cwk_model_error_count(), 0);
}

/* Line 3 joins beside lines 0 to 2 and is outside every mask, so no sync
   symbol records and the 48th pass completes the batch. It writes zero to
   every entry of line 3's row and column, which held old words. */
static void test_join_never_in_mask(void) {
  int kept_01;
  int sync = 0;
  int n;

  join_setup(1, 0, 16, 1);
  pattern[0][3] = 5;
  pattern[3][1] = 30;
  old_words(0x8);
  entry_set(0, 1, 4, 123, -45);
  kept_01 = entry(0, 1, 4, 0, 0);
  CHECK_EQ("never rejoin", command(OP_REJOIN, 0x7), 0);
  CHECK_EQ("never join", command(OP_JOIN, 0x8), 0);
  valid_lines = 0x7;
  for (n = 0; n < 3; n++, sync++) {
    CHECK_EQ("never seeding", join_symbol(16 * sync, 1), 0);
  }
  for (n = 1; n <= BOUND_PASSES; n++, sync++) {
    CHECK_EQ("never pass", join_symbol(16 * sync, 1), 1);
    CHECK_EQ("never count", cwk_model_batch_passes(), n);
    CHECK_EQ("never record", cwk_model_join_record(0) | cwk_model_join_record(3), 0);
    CHECK_EQ("never completes", cwk_m.pass_completes, n == BOUND_PASSES);
    if (n == BOUND_PASSES - 1) {
      CHECK_EQ("never old words kept", joiner_entries_left(0x8), 6 * join_tones);
    }
    if (n == BOUND_PASSES) {
      CHECK_EQ("never zeroed", joiner_entries_left(0x8), 0);
      CHECK_EQ("never others kept", entry(0, 1, 4, 1, 0), kept_01);
    }
    finish_pass();
  }
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("never joined", reg_read(0x02C), 0xAA);
  CHECK_EQ("never join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("never effective", cwk_model_effective(), 0x7);
  CHECK_EQ("never model errors", cwk_model_error_count(), 0);
}

/* Lines 2 and 3 record four indices, then line 2 leaves and the mask of
   every later sync symbol holds lines 0 and 1 only. The pass that clears
   line 2 and the later passes count, and the 48th completes the batch with
   zero in every entry of line 3's row and column, where rows 0, 1 and 3
   held partial sums. */
static void test_join_partial_outside(void) {
  int sync;
  int passes;
  int n;

  join_setup(1, 0, 16, 1);
  pattern[0][3] = 5;
  pattern[1][3] = -9;
  pattern[2][0] = 40;
  pattern[3][1] = 30;
  CHECK_EQ("partial rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("partial join", command(OP_JOIN, 0xC), 0);
  record_four_indices("partial seeding", "partial pass");
  CHECK_EQ("partial record 3", cwk_model_join_record(3), 0xF);
  CHECK_EQ("partial sum 0,3", entry(0, 3, 1, 0, 0), 4 * 2 * 5);
  CHECK_EQ("partial sum 3,1", entry(3, 1, 1, 0, 0), 4 * 2 * 30);

  CHECK_EQ("partial leave 2", command(OP_LEAVE, 0x4), 0);
  valid_lines = 0x3;
  sync = 4;
  CHECK_EQ("partial clear pass", join_symbol(16 * sync++, 1), 1);
  CHECK_EQ("partial clear counted", cwk_model_batch_passes(), 5);
  CHECK_EQ("partial records kept", cwk_model_join_record(0), 0xF);
  CHECK_EQ("partial sum kept", entry(0, 3, 1, 1, 0), 4 * 2 * 5);
  finish_pass();
  for (n = 0; n < 2; n++) {
    CHECK_EQ("partial reseeding", join_symbol(16 * sync++, 1), 0);
  }
  passes = cwk_model_batch_passes();
  for (n = passes + 1; n <= BOUND_PASSES; n++) {
    CHECK_EQ("partial outside pass", join_symbol(16 * sync++, 1), 1);
    CHECK_EQ("partial outside count", cwk_model_batch_passes(), n);
    CHECK_EQ("partial no record", cwk_model_join_record(1), 0xF);
    if (n == BOUND_PASSES) {
      CHECK_EQ("partial zeroed", joiner_entries_left(0x8), 0);
      CHECK_EQ("partial cleared leaver", joiner_entries_left(0x4), 0);
    } else {
      CHECK_EQ("partial sum held", entry(1, 3, 1, 1, 0), -4 * 2 * 9);
    }
    finish_pass();
  }
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("partial joined", reg_read(0x02C), 0x8A);
  CHECK_EQ("partial join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("partial model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * A pass of another tone count, or after a zero fill, restarts the batch
 * ============================================================================ */

/* Seeding rows of the new sets, then one pass of Walsh index sync */
static void reseed_then_pass(int *sync, const char *what) {
  int n;

  for (n = 0; n < 3; n++) {
    CHECK_EQ("restart reseeding", join_symbol(16 * (*sync)++ + 4096, 1), 0);
  }
  CHECK_EQ(what, join_symbol(16 * (*sync)++, 1), 1);
}

/* Four indices are recorded at 16 tones. A pass at 8 tones whose mask
   leaves out line 2 adds nothing and is not the last adding pass, so the
   next adding pass at 8 tones restarts the records and sums from zero. The
   first pass at 16 tones after the raise restarts them again, a write of the
   count in use does not, and a lower count and a raise between two passes
   at 16 tones restarts them through the zero fill alone. The pass count runs
   on from the batch start, and a count changed while the completing pass
   runs does not stop it. */
static void test_join_tone_count(void) {
  int sync = 4;
  int n;

  join_setup(1, 0, 16, 1);
  pattern[2][0] = 250;
  pattern[3][1] = 30;
  CHECK_EQ("count rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("count join", command(OP_JOIN, 0xC), 0);
  record_four_indices("count seeding", "count pass");
  CHECK_EQ("count four records", cwk_model_join_record(2), 0xF);

  /* lowered, with a pass that adds to no record */
  CHECK_EQ("count lower", cwk_model_apb_write(0x010, 8, 0xF), 0);
  join_tones = 8;
  valid_lines = 0xB;
  reseed_then_pass(&sync, "count outside pass");
  CHECK_EQ("count outside records", cwk_model_join_record(2), 0xF);
  CHECK_EQ("count outside sum kept", entry(2, 0, 3, 1, 0), 4 * 2 * 250);
  finish_pass();

  /* an adding pass at 8 tones restarts */
  valid_lines = 0xF;
  reseed_then_pass(&sync, "count low pass");
  CHECK_EQ("count restarted", cwk_model_join_record(2), 1 << ((sync - 1) & 15));
  CHECK_EQ("count sum from zero", entry(2, 0, 3, 1, 0), 2 * 250);
  CHECK_EQ("count passes run on", cwk_model_batch_passes(), 6);
  finish_pass();
  CHECK_EQ("count low pass 2", join_symbol(16 * sync++, 1), 1);
  CHECK_EQ("count low sums", entry(2, 0, 3, 1, 0), 2 * 2 * 250);
  finish_pass();

  /* the raise restarts at the next pass, not at the boundary */
  CHECK_EQ("count raise", cwk_model_apb_write(0x010, 16, 0xF), 0);
  cwk_model_zero_fill_done();
  join_tones = 16;
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("count raised records kept", cwk_model_join_record(2),
           (1 << ((sync - 1) & 15)) | (1 << ((sync - 2) & 15)));
  CHECK_EQ("count raised pass", join_symbol(16 * sync++, 1), 1);
  CHECK_EQ("count raised restart", cwk_model_join_record(2), 1 << ((sync - 1) & 15));
  CHECK_EQ("count raised sum low", entry(2, 0, 3, 1, 0), 2 * 250);
  CHECK_EQ("count raised sum high", entry(2, 0, 12, 1, 0), 2 * 250);
  finish_pass();

  /* a write of the count in use fills nothing and restarts nothing */
  CHECK_EQ("count same value", cwk_model_apb_write(0x010, 16, 0xF), 0);
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("count same pass", join_symbol(16 * sync++, 1), 1);
  CHECK_EQ("count same kept", entry(2, 0, 12, 1, 0), 2 * 2 * 250);
  finish_pass();

  /* lowered and raised between two passes at 16 tones: the fill restarts */
  CHECK_EQ("count lower between", cwk_model_apb_write(0x010, 8, 0xF), 0);
  join_tones = 8;
  join_symbol(16 * sync + 1, 0);
  CHECK_EQ("count raise between", cwk_model_apb_write(0x010, 16, 0xF), 0);
  cwk_model_zero_fill_done();
  join_tones = 16;
  join_symbol(16 * sync + 2, 0);
  CHECK_EQ("count fill pass", join_symbol(16 * sync++, 1), 1);
  CHECK_EQ("count fill restart", cwk_model_join_record(2), 1 << ((sync - 1) & 15));
  CHECK_EQ("count fill sum", entry(2, 0, 3, 1, 0), 2 * 250);
  CHECK_EQ("count passes from start", cwk_model_batch_passes(), 10);
  finish_pass();

  /* one whole period at 16 tones; the count drops while the last pass runs */
  for (n = 2; n <= 16; n++) {
    CHECK_EQ("count period", join_symbol(16 * sync++, 1), 1);
    CHECK_EQ("count period completes", cwk_m.pass_completes, n == 16);
    if (n < 16) {
      finish_pass();
    }
  }
  CHECK_EQ("count completing estimate", entry(2, 0, 12, 1, 0), -8000);
  CHECK_EQ("count lower at the end", cwk_model_apb_write(0x010, 8, 0xF), 0);
  join_tones = 8;
  CHECK_EQ("count pass at boundary", join_symbol(16 * sync + 1, 0), 1);
  CHECK_EQ("count still completes", cwk_m.pass_completes, 1);
  finish_pass();
  join_symbol(16 * sync + 2, 0);
  CHECK_EQ("count joined", reg_read(0x02C), 0xAA);
  CHECK_EQ("count join done", reg_read(0x040) & 0x20, 0x20);
  CHECK_EQ("count estimate low", entry(2, 0, 3, 0, 0), -8000);
  CHECK_EQ("count estimate high", entry(2, 0, 12, 0, 0), -8000);
  CHECK_EQ("count estimate 3,1", entry(3, 1, 9, 0, 0), -960);
  CHECK_EQ("count passes", cwk_model_batch_passes(), 25);
  CHECK_EQ("count model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Block reset drops the clear set, the records and pending activations
 * ============================================================================ */

static void test_join_reset(void) {
  int line;
  int n;

  /* with the estimator: a clear pending and a batch under way */
  join_setup(1, 0, 16, 1);
  bound_pattern();
  CHECK_EQ("reset rejoin", command(OP_REJOIN, 0x3), 0);
  CHECK_EQ("reset join", command(OP_JOIN, 0xC), 0);
  for (n = 0; n < 3; n++) {
    CHECK_EQ("reset seeding", join_symbol(16 * n, 1), 0);
  }
  for (n = 3; n < 7; n++) {
    CHECK_EQ("reset pass", join_symbol(16 * n, 1), 1);
    finish_pass();
  }
  CHECK_EQ("reset leave 3", command(OP_LEAVE, 0x8), 0);
  join_symbol(16 * 7 + 1, 0);
  CHECK_EQ("reset clear pass", join_symbol(16 * 7, 1), 1);
  CHECK_EQ("reset clear set before", cwk_model_clear_set(), 0x8);
  CHECK_EQ("reset pass clear before", cwk_m.pass_clear, 0x8);
  CHECK_EQ("reset count before", cwk_model_batch_passes(), 5);
  CHECK_EQ("reset record before", cwk_model_join_record(0) != 0, 1);

  cwk_model_reset();
  CHECK_EQ("reset clear set", cwk_model_clear_set(), 0);
  CHECK_EQ("reset pass clear", cwk_m.pass_clear, 0);
  CHECK_EQ("reset clear join", cwk_m.clear_join, 0);
  CHECK_EQ("reset activation", cwk_m.activate_next, 0);
  CHECK_EQ("reset batch done", cwk_m.batch_done, 0);
  CHECK_EQ("reset completes", cwk_m.pass_completes, 0);
  CHECK_EQ("reset count", cwk_model_batch_passes(), 0);
  CHECK_EQ("reset no pass", cwk_model_pass_pending(), 0);
  CHECK_EQ("reset states", reg_read(0x02C), 0);
  for (line = 0; line < JOIN_LINES; line++) {
    CHECK_EQ("reset record", cwk_model_join_record(line), 0);
  }

  /* line 3 may join at once, and a sync symbol with no accepted row starts
     no pass */
  join_registers();
  CHECK_EQ("reset join after", command(OP_JOIN, 0x8), 0);
  CHECK_EQ("reset data", join_symbol(1, 0), 0);
  CHECK_EQ("reset joining", reg_read(0x02C), 0x40);
  CHECK_EQ("reset sync starts no pass", join_symbol(16 * 8, 1), 0);
  CHECK_EQ("reset estimator model errors", cwk_model_error_count(), 0);

  /* without the estimator: a cleared JOIN waiting for its boundary */
  join_setup(0, 0, 16, 0);
  CHECK_EQ("reset minimal join", command(OP_JOIN, 0x2), 0);
  join_symbol(1, 0);
  CHECK_EQ("reset minimal clear pass", join_symbol(16, 1), 1);
  finish_pass();
  CHECK_EQ("reset minimal activation before", cwk_m.activate_next, 0x2);

  cwk_model_reset();
  CHECK_EQ("reset minimal activation", cwk_m.activate_next, 0);
  join_registers();
  CHECK_EQ("reset minimal events clear", reg_read(0x040) & 0x20, 0);
  join_symbol(2, 0);
  CHECK_EQ("reset minimal stays idle", reg_read(0x02C), 0);
  CHECK_EQ("reset minimal no join done", reg_read(0x040) & 0x20, 0);
  CHECK_EQ("reset minimal join again", command(OP_JOIN, 0x2), 0);
  CHECK_EQ("reset minimal model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * FEQ tracking
 * ============================================================================ */

/* Pilot shift 4 and FEQ_MU_SHIFT 0 divide m u by 32. Line 0 has the error
   3 + j on every tone, line 1 has -40, line 2 (not effective) 7 + 7j. */
static void test_feq_track(int feq_track_en) {
  svBitVecVal data[4];
  beat_t beat;
  int n;

  join_setup(0, feq_track_en, 16, 1);
  CHECK_EQ("track pilot", cwk_model_apb_write(0x020, 4, 0xF), 0);
  CHECK_EQ("track mu", cwk_model_apb_write(0x0D0, 0x00000004, 0xF), 0);
  CHECK_EQ("track rejoin", command(OP_REJOIN, 0x3), 0);
  fixed_re[0] = 3;
  fixed_im[0] = 1;
  fixed_re[1] = -40;
  fixed_re[2] = 7;
  fixed_im[2] = 7;
  rotate_tone = 1;
  tap_set(0, 1, tap_word(0, 4096, 12));
  for (n = 0; n < 3; n++) {
    CHECK_EQ("track seeding", join_symbol(256 * (n + 1), 1), 0);
  }
  CHECK_EQ("track pass", join_symbol(0, 1), 1);

  if (!feq_track_en) {
    CHECK_EQ("untracked tap", tap_of(0, 0, 1), tap_word(4096, 0, 12));
    CHECK_EQ("untracked tap 1", tap_of(1, 8, 1), tap_word(4096, 0, 12));
    finish_pass();
    return;
  }

  /* tone 0 has q = 1 + j: r0 = 4 - 2j, r1 = -40 + 40j */
  CHECK_EQ("tracked tap", tap_of(0, 0, 1), tap_word(3584, 256, 12));
  CHECK_EQ("tracked tap saturates", tap_of(1, 0, 1), tap_word(8191, -5120, 12));
  /* tone 8 has q = 1 - j: r0 = 2 + 4j */
  CHECK_EQ("tracked tap tone 8", tap_of(0, 8, 1), tap_word(3840, -512, 12));
  /* tone 1 has the tap j and r0 = 4 - 2j: m u = 8192 + 16384j */
  if (feq_track_en) {
    CHECK_EQ("tracked complex tap", tap_of(0, 1, 1), tap_word(-256, 3584, 12));
  }
  CHECK_EQ("idle tap kept", tap_of(2, 0, 1), tap_word(4096, 0, 12));
  CHECK_EQ("current tap kept", tap_of(0, 0, 0), tap_word(4096, 0, 12));

  /* outputs tagged E+1 use the new taps, those tagged E the old */
  set_sample(data, 0, 100, 0);
  set_sample(data, 1, 0, 0);
  set_sample(data, 2, 0, 0);
  set_sample(data, 3, 0, 0);
  for (n = 0; n < 16; n++) {
    push(1, 0, 0xF, n, 0, n == 15, data);
  }
  CHECK_EQ("new taps pop", pop(1, &beat), 1);
  CHECK_EQ("new taps re", sample_re(beat.data, 0), 88);
  CHECK_EQ("new taps im", sample_im(beat.data, 0), 6);
  CHECK_EQ("old taps pop", pop(0, &beat), 1);
  CHECK_EQ("old tap j re", sample_re(beat.data, 0), 0);
  CHECK_EQ("old tap j im", sample_im(beat.data, 0), 100);
  for (n = 2; n < 16; n++) {
    pop(1, &beat);
  }
  finish_pass();
  CHECK_EQ("committed tap", tap_of(0, 0, 0), tap_word(3584, 256, 12));
  CHECK_EQ("track model errors", cwk_model_error_count(), 0);
}

void test_join(void) {
  test_join_estimate();
  test_join_leave();
  test_join_outside_mask();
  test_join_collapse();
  test_join_minimal();
  test_batch_bound();
  test_batch_bound_restart();
  test_join_late_joiner();
  test_join_never_in_mask();
  test_join_partial_outside();
  test_join_tone_count();
  test_join_reset();
  test_feq_track(1);
  test_feq_track(0);
}
