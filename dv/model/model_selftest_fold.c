/* ============================================================================
 * model_selftest_fold.c : leave fold checks on hand-computed cases
 * ============================================================================ */

#include "model_selftest.h"

#include <string.h>

#define FOLD_MAX_TONES 64
#define FOLD_TONES     32

#define OP_JOIN   0x00000
#define OP_REJOIN 0x10000
#define OP_LEAVE  0x20000
#define OP_MASK   0x30000

#define REG_STATUS       0x014
#define REG_TONE_COUNT   0x010
#define REG_SYNC_PERIOD  0x01C
#define REG_LINE_CMD     0x028
#define REG_LINE_STATE   0x02C
#define REG_LINE_PENDING 0x038
#define REG_LINE_FOLD    0x03C
#define REG_EVENTS       0x040
#define REG_OVERRUNS     0x0A8
#define REG_PASSES       0x0AC
#define REG_EPOCH        0x0BC

#define EVENT_CMD_ERROR    0x02
#define EVENT_SYNC_OVERRUN 0x04
#define EVENT_EPOCH        0x08

/* ============================================================================
 * Helpers
 * ============================================================================ */

static int next_index;
static int period;
static int tones;

/* Four lines with zero coefficients, group 0 at scale 0 and group 1 at 7 */
static void fold_setup_period(int seed, int sync_log2) {
  svBitVecVal zero[4] = {0, 0, 0, 0};
  int address;

  cwk_model_init(4, FOLD_MAX_TONES, 1, 0, seed);
  for (address = 0; address < FOLD_MAX_TONES * cwk_m.coef_stride; address++) {
    cwk_model_ram_write(0, address, zero);
  }
  CHECK_EQ("fold period", cwk_model_apb_write(REG_SYNC_PERIOD, sync_log2, 0xF), 0);
  CHECK_EQ("fold tones", cwk_model_apb_write(REG_TONE_COUNT, FOLD_TONES, 0xF), 0);
  CHECK_EQ("fold tones applied", reg_read(0x018), FOLD_TONES);
  CHECK_EQ("fold scales", cwk_model_apb_write(0x100, 0x70, 0xF), 0);
  CHECK_EQ("fold feq", cwk_model_apb_write(0x008, 1, 0xF), 0);
  CHECK_EQ("fold no collapse", cwk_model_apb_write(0x0E0, 0, 0xF), 0);
  period = 1 << sync_log2;
  tones = FOLD_TONES;
  next_index = 1;
}

static void fold_setup(int seed) {
  fold_setup_period(seed, 4);
}

/* Returns 1 when the command was refused with CMD_ERROR */
static int command(int op, int lines) {
  int refused;

  cwk_model_apb_write(REG_EVENTS, EVENT_CMD_ERROR, 0xF);
  cwk_model_apb_write(REG_LINE_CMD, op | lines, 0xF);
  refused = (reg_read(REG_EVENTS) & EVENT_CMD_ERROR) != 0;
  cwk_model_apb_write(REG_EVENTS, EVENT_CMD_ERROR, 0xF);
  return refused;
}

/* Written from the rule, apart from the model's own test */
static int is_fold_boundary(int index) {
  int offset = index % period;

  return offset >= 8 && offset <= period - 8 && offset % 8 == 0;
}

/* One data symbol of zero samples, its boundary first, then drained */
static void data_symbol(void) {
  static const int zero[4] = {0, 0, 0, 0};

  if (next_index % period == 0) {
    next_index++;
  }
  push_symbol(next_index++, 0, 0xF, tones, 1, zero, zero);
  CHECK_EQ("fold drained", drain(), 0);
}

static void sync_symbol(void) {
  static const int zero[4] = {0, 0, 0, 0};

  next_index = (next_index + period - 1) / period * period;
  push_symbol(next_index++, 1, 0xF, tones, 1, zero, zero);
  CHECK_EQ("fold sync drained", drain(), 0);
}

/* Data symbols up to and including the next fold boundary; returns the
   folds that started before it */
static int to_fold_boundary(void) {
  int early = 0;
  int boundary;

  do {
    int idle = cwk_model_fold_line() < 0;

    if (next_index % period == 0) {
      next_index++;
    }
    boundary = is_fold_boundary(next_index);
    data_symbol();
    if (!boundary && idle && cwk_model_fold_line() >= 0) {
      early++;
    }
  } while (!boundary);
  return early;
}

static void end_pass(void) {
  CHECK_EQ("fold pass pending", cwk_model_pass_pending(), 1);
  CHECK_EQ("fold pass done", cwk_model_pass_done(), 0);
}

static int entry_address(int tone, int i, int j) {
  return tone * cwk_m.coef_stride + cwk_m.pair_word[i][j];
}

static void entry_set(int tone, int i, int j, int re, int im) {
  svBitVecVal word[4];

  cwk_model_ram_read(0, entry_address(tone, i, j), word);
  set_sample(word, i % 4, re, im);
  cwk_model_ram_write(0, entry_address(tone, i, j), word);
}

/* Entry of the image of the current epoch, as re * 65536 + im */
static long entry(int tone, int i, int j) {
  svBitVecVal word[4];

  cwk_model_ram_read(0, entry_address(tone, i, j), word);
  return (long)sample_re(word, i % 4) * 65536L + sample_im(word, i % 4);
}

#define PART(re, im) ((long)(re) * 65536L + (long)(im))

/* ============================================================================
 * Rounding, saturation and the entries left alone
 * ============================================================================ */

static void test_fold_arithmetic(void) {
  svBitVecVal tap_before[4];
  svBitVecVal tap_after[4];
  svBitVecVal error_before[4];
  svBitVecVal error_after[4];
  int epoch;

  fold_setup(51);
  CHECK_EQ("arith rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();
  CHECK_EQ("arith all active", reg_read(REG_LINE_STATE), 0xAA);

  /* tone 0, s = 0: ties at 15 bits and a plain product */
  entry_set(0, 0, 1, 128, 0);
  entry_set(0, 2, 1, 384, 0);
  entry_set(0, 3, 1, 0, 256);
  entry_set(0, 1, 0, 100, -50);
  entry_set(0, 1, 2, 128, 0);
  entry_set(0, 1, 3, -128, 0);
  entry_set(0, 0, 2, 1000, -1000);
  entry_set(0, 2, 3, 10, 20);
  entry_set(0, 0, 3, 5, 5);
  entry_set(0, 3, 0, 7, -7);
  entry_set(0, 3, 2, -3, 3);

  /* tone 1, s = 0: both parts saturate, with opposite signs */
  entry_set(1, 0, 1, 32767, -32768);
  entry_set(1, 1, 2, 32767, 0);
  entry_set(1, 0, 2, -32768, 32767);

  /* tone 2, s = 0: ties at 1.5 and 2.5 */
  entry_set(2, 0, 1, 384, 0);
  entry_set(2, 1, 2, 128, 0);
  entry_set(2, 2, 1, 640, 0);
  entry_set(2, 1, 0, 128, 0);

  /* tone 16, s = 7: ties at 22 bits */
  entry_set(16, 0, 1, 2048, 0);
  entry_set(16, 2, 1, 2048, 0);
  entry_set(16, 3, 1, 0, 2048);
  entry_set(16, 1, 0, 0, 3072);
  entry_set(16, 1, 2, 1024, 0);
  entry_set(16, 1, 3, 3072, 0);
  entry_set(16, 0, 2, 100, 100);

  /* tone 40 lies beyond the tone count of the pass */
  entry_set(40, 0, 1, 16384, 0);
  entry_set(40, 1, 2, 16384, 0);

  cwk_model_ram_read(1, 0, tap_before);
  cwk_model_ram_read(1, FOLD_MAX_TONES * 4, error_before);
  epoch = cwk_model_epoch();

  /* LEAVE acts at the next boundary, the fold waits for a fold boundary */
  CHECK_EQ("arith leave", command(OP_LEAVE, 0x2), 0);
  data_symbol();
  CHECK_EQ("arith waiting", reg_read(REG_LINE_FOLD), 0x2);
  CHECK_EQ("arith no fold yet", cwk_model_pass_pending(), 0);
  CHECK_EQ("arith no early fold", to_fold_boundary(), 0);
  CHECK_EQ("arith boundary offset", (next_index - 1) % period, 8);
  CHECK_EQ("arith fold line", cwk_model_fold_line(), 1);
  CHECK_EQ("arith fold set", cwk_model_fold_active(), 0xD);
  CHECK_EQ("arith fold set empty", reg_read(REG_LINE_FOLD), 0);
  CHECK_EQ("arith epoch held", cwk_model_epoch(), epoch);
  end_pass();
  CHECK_EQ("arith epoch", cwk_model_epoch(), (epoch + 1) & 0xFF);
  CHECK_EQ("arith epoch register", reg_read(REG_EPOCH), (epoch + 1) & 0xFF);
  CHECK_EQ("arith pass count", reg_read(REG_PASSES), 1);
  CHECK_EQ("arith epoch event", reg_read(REG_EVENTS) & EVENT_EPOCH, EVENT_EPOCH);
  CHECK_EQ("arith status idle", reg_read(REG_STATUS) & 0x2, 0);
  CHECK_EQ("arith no fold after", cwk_model_fold_line(), -1);

  CHECK_EQ("tie 0.5 to 0", entry(0, 0, 2), PART(1000, -1000));
  CHECK_EQ("tie -1.5 to -2", entry(0, 2, 3), PART(12, 20));
  CHECK_EQ("plain product", entry(0, 2, 0), PART(-1, 1));
  CHECK_EQ("tie -0.5 to 0", entry(0, 0, 3), PART(5, 5));
  CHECK_EQ("imaginary column", entry(0, 3, 0), PART(7, -8));
  CHECK_EQ("exact unit", entry(0, 3, 2), PART(-3, 2));
  CHECK_EQ("saturate both signs", entry(1, 0, 2), PART(-32768, 32767));
  CHECK_EQ("tie 1.5 to 2", entry(2, 0, 2), PART(-2, 0));
  CHECK_EQ("tie 2.5 to 2", entry(2, 2, 0), PART(-2, 0));
  CHECK_EQ("s7 tie 0.5", entry(16, 0, 2), PART(100, 100));
  CHECK_EQ("s7 tie 1.5", entry(16, 2, 3), PART(-2, 0));
  CHECK_EQ("s7 tie -1.5", entry(16, 3, 0), PART(2, 0));
  CHECK_EQ("s7 imaginary tie", entry(16, 2, 0), PART(0, -2));
  CHECK_EQ("s7 row", entry(16, 0, 3), PART(-2, 0));
  CHECK_EQ("s7 tie 0.5 imaginary", entry(16, 3, 2), PART(0, 0));

  /* the row and column of the leaving line, and tones past the count */
  CHECK_EQ("column kept 0", entry(0, 0, 1), PART(128, 0));
  CHECK_EQ("column kept 3", entry(0, 3, 1), PART(0, 256));
  CHECK_EQ("row kept 0", entry(0, 1, 0), PART(100, -50));
  CHECK_EQ("row kept 3", entry(0, 1, 3), PART(-128, 0));
  CHECK_EQ("saturating column kept", entry(1, 0, 1), PART(32767, -32768));
  CHECK_EQ("s7 row kept", entry(16, 1, 0), PART(0, 3072));
  CHECK_EQ("tone past the count", entry(40, 0, 2), PART(0, 0));
  CHECK_EQ("untouched tone", entry(5, 2, 3), PART(0, 0));

  cwk_model_ram_read(1, 0, tap_after);
  cwk_model_ram_read(1, FOLD_MAX_TONES * 4, error_after);
  CHECK_EQ("taps kept", memcmp(tap_before, tap_after, sizeof tap_after), 0);
  CHECK_EQ("errors kept", memcmp(error_before, error_after, sizeof error_after), 0);
  CHECK_EQ("arith model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Fold boundaries over whole sync periods
 * ============================================================================ */

/* Line 2 stays in the fold set throughout, and line 1 leaves again after
   every fold, so the set is never empty at a boundary */
static void fold_boundary_sweep(int sync_log2) {
  static const int zero[4] = {0, 0, 0, 0};
  int last = 0;
  int mismatches = 0;
  int expected = 0;
  int started = 0;
  int wrong_fold = 0;
  int refusals = 0;
  int rejoins = 0;
  int index;

  fold_setup_period(60 + sync_log2, sync_log2);
  CHECK_EQ("sweep rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();
  CHECK_EQ("sweep leave", command(OP_LEAVE, 0x6), 0);
  data_symbol();
  CHECK_EQ("sweep fold set", reg_read(REG_LINE_FOLD), 0x6);

  /* from the first boundary after the LEAVE to the end of the third period */
  for (index = next_index; index < 3 * period; index++) {
    int sync = index % period == 0;
    int idle = cwk_model_fold_line() < 0;
    int start;

    push_symbol(index, sync, 0xF, FOLD_TONES, 1, zero, zero);
    CHECK_EQ("sweep drained", drain(), 0);
    start = idle && cwk_model_fold_line() >= 0;
    expected += is_fold_boundary(index);
    started += start;
    mismatches += start != is_fold_boundary(index);
    if (start) {
      wrong_fold += cwk_model_fold_line() != 1 || cwk_model_fold_active() != 0xD;
      refusals += command(OP_REJOIN, 0x2) + command(OP_JOIN, 0x2) +
                  command(OP_REJOIN, 0x4) + command(OP_JOIN, 0x4);
      end_pass();
      rejoins += command(OP_REJOIN, 0x2) == 0;
      last = index;
    } else if (cwk_model_pass_pending()) {
      end_pass();
    }
    if (index == last + 1 && last != 0) {
      CHECK_EQ("sweep leave again", command(OP_LEAVE, 0x2), 0);
    }
  }
  next_index = index;
  CHECK_EQ("sweep starts only at fold boundaries", mismatches, 0);
  CHECK_EQ("sweep every boundary", started, expected);
  CHECK_EQ("sweep boundaries in three periods", expected, 3 * (period / 8 - 1));
  CHECK_EQ("sweep fold of the lowest line over A", wrong_fold, 0);
  CHECK_EQ("sweep JOIN and REJOIN refused", refusals, 4 * started);
  CHECK_EQ("sweep REJOIN after the pass", rejoins, started);
  CHECK_EQ("sweep line 2 waits", reg_read(REG_LINE_FOLD) & 0x4, 0x4);
  CHECK_EQ("sweep model errors", cwk_model_error_count(), 0);
}

static void test_fold_boundaries(void) {
  fold_boundary_sweep(4);
  fold_boundary_sweep(8);
}

/* ============================================================================
 * The set A: masked and FROZEN lines in, JOINING and IDLE lines out
 * ============================================================================ */

static void test_fold_set_a(void) {
  fold_setup(52);
  CHECK_EQ("set rejoin", command(OP_REJOIN, 0x7), 0);
  data_symbol();
  CHECK_EQ("set join", command(OP_JOIN, 0x8), 0);
  data_symbol();
  CHECK_EQ("set states", reg_read(REG_LINE_STATE), 0x6A);

  entry_set(0, 0, 1, 16384, 0);
  entry_set(0, 2, 1, 16384, 0);
  entry_set(0, 3, 1, 16384, 0);
  entry_set(0, 1, 0, 16384, 0);
  entry_set(0, 1, 2, 16384, 0);
  entry_set(0, 1, 3, 16384, 0);

  CHECK_EQ("set leave", command(OP_LEAVE, 0x2), 0);
  CHECK_EQ("set mask", command(OP_MASK, 0x4), 0);
  CHECK_EQ("set no early fold", to_fold_boundary(), 0);
  CHECK_EQ("set effective", cwk_model_effective(), 0x1);
  CHECK_EQ("set A", cwk_model_fold_active(), 0x5);
  end_pass();

  CHECK_EQ("masked line in A 0,2", entry(0, 0, 2), PART(-8192, 0));
  CHECK_EQ("masked line in A 2,0", entry(0, 2, 0), PART(-8192, 0));
  CHECK_EQ("joining line out 0,3", entry(0, 0, 3), PART(0, 0));
  CHECK_EQ("joining line out 3,0", entry(0, 3, 0), PART(0, 0));
  CHECK_EQ("joining line out 2,3", entry(0, 2, 3), PART(0, 0));
  CHECK_EQ("joining line out 3,2", entry(0, 3, 2), PART(0, 0));
  CHECK_EQ("set clear set", cwk_model_clear_set(), 0);
  CHECK_EQ("set record", cwk_model_join_record(3), 0);
  CHECK_EQ("set batch", cwk_model_batch_runs(), 1);
  CHECK_EQ("set model errors", cwk_model_error_count(), 0);

  /* a line folded earlier stays FROZEN and is folded with the others */
  fold_setup(58);
  CHECK_EQ("frozen rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();
  CHECK_EQ("frozen first leave", command(OP_LEAVE, 0x8), 0);
  CHECK_EQ("frozen first no early fold", to_fold_boundary(), 0);
  CHECK_EQ("frozen first A", cwk_model_fold_active(), 0x7);
  end_pass();

  entry_set(0, 0, 1, 16384, 0);
  entry_set(0, 2, 1, 16384, 0);
  entry_set(0, 3, 1, 0, 16384);
  entry_set(0, 1, 0, 16384, 0);
  entry_set(0, 1, 2, 16384, 0);
  entry_set(0, 1, 3, -16384, 0);

  CHECK_EQ("frozen second leave", command(OP_LEAVE, 0x2), 0);
  CHECK_EQ("frozen second no early fold", to_fold_boundary(), 0);
  CHECK_EQ("frozen second line", cwk_model_fold_line(), 1);
  CHECK_EQ("frozen line in A", cwk_model_fold_active(), 0xD);
  end_pass();
  CHECK_EQ("frozen 0,2", entry(0, 0, 2), PART(-8192, 0));
  CHECK_EQ("frozen 2,0", entry(0, 2, 0), PART(-8192, 0));
  CHECK_EQ("frozen 0,3", entry(0, 0, 3), PART(8192, 0));
  CHECK_EQ("frozen 2,3", entry(0, 2, 3), PART(8192, 0));
  CHECK_EQ("frozen 3,0", entry(0, 3, 0), PART(0, -8192));
  CHECK_EQ("frozen 3,2", entry(0, 3, 2), PART(0, -8192));
  CHECK_EQ("frozen column of L kept", entry(0, 3, 1), PART(0, 16384));
  CHECK_EQ("frozen row of L kept", entry(0, 1, 3), PART(-16384, 0));
  CHECK_EQ("frozen passes", reg_read(REG_PASSES), 2);
  CHECK_EQ("frozen model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Fewer than two lines in A
 * ============================================================================ */

static void test_fold_short_a(void) {
  int epoch;

  /* A = {0}, with lines 2 and 3 IDLE */
  fold_setup(59);
  CHECK_EQ("short rejoin", command(OP_REJOIN, 0x3), 0);
  data_symbol();
  CHECK_EQ("short states", reg_read(REG_LINE_STATE), 0x0A);
  entry_set(0, 0, 1, 16384, 0);
  entry_set(0, 1, 0, 16384, 0);
  epoch = cwk_model_epoch();

  CHECK_EQ("short leave", command(OP_LEAVE, 0x2), 0);
  data_symbol();
  CHECK_EQ("short waiting", reg_read(REG_LINE_FOLD), 0x2);
  CHECK_EQ("short refused while waiting", command(OP_REJOIN, 0x2), 1);
  CHECK_EQ("short no early fold", to_fold_boundary(), 0);
  CHECK_EQ("short left the set", reg_read(REG_LINE_FOLD), 0);
  CHECK_EQ("short no pass", cwk_model_pass_pending(), 0);
  CHECK_EQ("short no fold line", cwk_model_fold_line(), -1);
  CHECK_EQ("short status idle", reg_read(REG_STATUS) & 0x2, 0);
  CHECK_EQ("short epoch kept", cwk_model_epoch(), epoch);
  CHECK_EQ("short pass count", reg_read(REG_PASSES), 0);
  CHECK_EQ("short 0,1 kept", entry(0, 0, 1), PART(16384, 0));
  CHECK_EQ("short 1,0 kept", entry(0, 1, 0), PART(16384, 0));
  CHECK_EQ("short still frozen", reg_read(REG_LINE_STATE) & 0xC, 0xC);

  /* out of the set, the line may rejoin at once */
  CHECK_EQ("short rejoin after", command(OP_REJOIN, 0x2), 0);
  data_symbol();
  CHECK_EQ("short active again", reg_read(REG_LINE_STATE) & 0xC, 0x8);
  CHECK_EQ("short model errors", cwk_model_error_count(), 0);

  /* A empty: the only line in service leaves */
  fold_setup(60);
  CHECK_EQ("empty rejoin", command(OP_REJOIN, 0x4), 0);
  data_symbol();
  CHECK_EQ("empty leave", command(OP_LEAVE, 0x4), 0);
  data_symbol();
  CHECK_EQ("empty waiting", reg_read(REG_LINE_FOLD), 0x4);
  CHECK_EQ("empty no early fold", to_fold_boundary(), 0);
  CHECK_EQ("empty left the set", reg_read(REG_LINE_FOLD), 0);
  CHECK_EQ("empty no pass", cwk_model_pass_pending(), 0);
  CHECK_EQ("empty model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Two lines leave: two passes, lowest line first
 * ============================================================================ */

static void test_fold_two_lines(void) {
  fold_setup(53);
  CHECK_EQ("two rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();

  entry_set(0, 0, 1, 16384, 0);
  entry_set(0, 1, 2, 16384, 0);
  entry_set(0, 1, 3, 16384, 0);
  entry_set(0, 2, 1, 0, 16384);
  entry_set(0, 1, 0, 16384, 16384);
  entry_set(0, 0, 3, 16384, 0);
  entry_set(0, 3, 2, 8192, 0);
  entry_set(0, 2, 3, -16384, 0);
  entry_set(0, 3, 0, 16384, 0);

  /* the other leaving line is FROZEN, so it is in the first A */
  CHECK_EQ("two leave", command(OP_LEAVE, 0xA), 0);
  CHECK_EQ("two no early fold", to_fold_boundary(), 0);
  CHECK_EQ("two first line", cwk_model_fold_line(), 1);
  CHECK_EQ("two first A", cwk_model_fold_active(), 0xD);
  CHECK_EQ("two waiting", reg_read(REG_LINE_FOLD), 0x8);

  /* the second line waits while the first pass runs, past a fold boundary */
  CHECK_EQ("two busy boundary", to_fold_boundary(), 0);
  CHECK_EQ("two still first", cwk_model_fold_line(), 1);
  CHECK_EQ("two still waiting", reg_read(REG_LINE_FOLD), 0x8);
  end_pass();
  CHECK_EQ("two after first 0,2", entry(0, 0, 2), PART(-8192, 0));
  CHECK_EQ("two after first 2,0", entry(0, 2, 0), PART(8192, -8192));
  CHECK_EQ("two after first 0,3", entry(0, 0, 3), PART(8192, 0));
  CHECK_EQ("two after first 2,3", entry(0, 2, 3), PART(-16384, -8192));
  CHECK_EQ("two after first 3,0", entry(0, 3, 0), PART(16384, 0));
  CHECK_EQ("two after first 3,2", entry(0, 3, 2), PART(8192, 0));

  data_symbol();
  CHECK_EQ("two no fold off a boundary", cwk_model_pass_pending(), 0);
  CHECK_EQ("two no early second fold", to_fold_boundary(), 0);
  CHECK_EQ("two second line", cwk_model_fold_line(), 3);
  CHECK_EQ("two second A", cwk_model_fold_active(), 0x7);
  CHECK_EQ("two none waiting", reg_read(REG_LINE_FOLD), 0);
  end_pass();
  CHECK_EQ("two after second 0,2", entry(0, 0, 2), PART(-10240, 0));
  CHECK_EQ("two after second 2,0", entry(0, 2, 0), PART(16384, -4096));
  CHECK_EQ("two after second 1,0", entry(0, 1, 0), PART(8192, 16384));
  CHECK_EQ("two after second 1,2", entry(0, 1, 2), PART(12288, 0));
  CHECK_EQ("two after second 2,1", entry(0, 2, 1), PART(0, 16384));
  CHECK_EQ("two after second 0,1", entry(0, 0, 1), PART(16384, 0));
  CHECK_EQ("two second column kept", entry(0, 0, 3), PART(8192, 0));
  CHECK_EQ("two passes", reg_read(REG_PASSES), 2);

  to_fold_boundary();
  CHECK_EQ("two no third pass", cwk_model_pass_pending(), 0);
  CHECK_EQ("two model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * JOIN and REJOIN of a waiting or folded line
 * ============================================================================ */

static void test_fold_refusals(void) {
  fold_setup(54);
  CHECK_EQ("refuse rejoin", command(OP_REJOIN, 0x7), 0);
  data_symbol();

  /* waiting in the fold set: the whole command is refused */
  CHECK_EQ("refuse leave", command(OP_LEAVE, 0x2), 0);
  data_symbol();
  CHECK_EQ("refuse waiting", reg_read(REG_LINE_FOLD), 0x2);
  CHECK_EQ("refuse REJOIN waiting", command(OP_REJOIN, 0x2), 1);
  CHECK_EQ("refuse JOIN waiting", command(OP_JOIN, 0x2), 1);
  CHECK_EQ("refuse REJOIN with a legal line", command(OP_REJOIN, 0xA), 1);
  CHECK_EQ("refuse JOIN with a legal line", command(OP_JOIN, 0xA), 1);
  CHECK_EQ("refuse nothing pending", reg_read(REG_LINE_PENDING), 0);
  CHECK_EQ("refuse MASK accepted", command(OP_MASK, 0x2), 0);
  data_symbol();
  CHECK_EQ("refuse line 3 idle", reg_read(REG_LINE_STATE) & 0xC0, 0);
  CHECK_EQ("refuse still waiting", reg_read(REG_LINE_FOLD), 0x2);

  /* the line of the running fold pass */
  CHECK_EQ("refuse no early fold", to_fold_boundary(), 0);
  CHECK_EQ("refuse fold line", cwk_model_fold_line(), 1);
  CHECK_EQ("refuse REJOIN folded", command(OP_REJOIN, 0x2), 1);
  CHECK_EQ("refuse JOIN folded", command(OP_JOIN, 0x2), 1);
  CHECK_EQ("refuse REJOIN other line", command(OP_REJOIN, 0x8), 0);
  data_symbol();
  CHECK_EQ("refuse other line active", reg_read(REG_LINE_STATE) & 0xC0, 0x80);
  CHECK_EQ("refuse REJOIN still folded", command(OP_REJOIN, 0x2), 1);
  end_pass();

  /* accepted once the pass has ended */
  CHECK_EQ("refuse REJOIN after", command(OP_REJOIN, 0x2), 0);
  data_symbol();
  CHECK_EQ("refuse rejoined", reg_read(REG_LINE_STATE) & 0xC, 0x8);

  CHECK_EQ("refuse leave again", command(OP_LEAVE, 0x2), 0);
  CHECK_EQ("refuse no early second fold", to_fold_boundary(), 0);
  CHECK_EQ("refuse second fold", cwk_model_fold_line(), 1);
  CHECK_EQ("refuse JOIN folded again", command(OP_JOIN, 0x2), 1);
  end_pass();
  CHECK_EQ("refuse JOIN after", command(OP_JOIN, 0x2), 0);
  data_symbol();
  CHECK_EQ("refuse joining", reg_read(REG_LINE_STATE) & 0xC, 0x4);
  CHECK_EQ("refuse model errors", cwk_model_error_count(), 0);

  /* reset clears the set and drops the pass */
  fold_setup(57);
  CHECK_EQ("reset rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();
  CHECK_EQ("reset leave", command(OP_LEAVE, 0x3), 0);
  to_fold_boundary();
  CHECK_EQ("reset fold", cwk_model_fold_line(), 0);
  CHECK_EQ("reset waiting", reg_read(REG_LINE_FOLD), 0x2);
  cwk_model_reset();
  CHECK_EQ("reset clears the set", reg_read(REG_LINE_FOLD), 0);
  CHECK_EQ("reset drops the pass", cwk_model_fold_line(), -1);
  CHECK_EQ("reset no pass", cwk_model_pass_pending(), 0);
  CHECK_EQ("reset model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Sync overrun and the tone count of the pass
 * ============================================================================ */

static void test_fold_overrun(void) {
  fold_setup(55);
  CHECK_EQ("overrun rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();
  entry_set(20, 0, 1, 16384, 0);
  entry_set(20, 1, 2, 16384, 0);
  entry_set(10, 0, 1, 16384, 0);
  entry_set(10, 1, 2, 16384, 0);

  /* a sync symbol while the fold pass runs, and a lower count meanwhile */
  CHECK_EQ("overrun leave", command(OP_LEAVE, 0x2), 0);
  CHECK_EQ("overrun no early fold", to_fold_boundary(), 0);
  CHECK_EQ("overrun fold", cwk_model_fold_line(), 1);
  CHECK_EQ("overrun lower count", cwk_model_apb_write(REG_TONE_COUNT, 16, 0xF), 0);
  tones = 16;
  sync_symbol();
  CHECK_EQ("overrun counted", reg_read(REG_OVERRUNS), 1);
  CHECK_EQ("overrun event", reg_read(REG_EVENTS) & EVENT_SYNC_OVERRUN,
           EVENT_SYNC_OVERRUN);
  end_pass();
  CHECK_EQ("overrun s0 tone", entry(10, 0, 2), PART(-8192, 0));
  CHECK_EQ("overrun count of the boundary", entry(20, 0, 2), PART(-64, 0));

  /* a LEAVE that acts at a sync boundary folds at the next fold boundary */
  CHECK_EQ("sync leave", command(OP_LEAVE, 0x4), 0);
  sync_symbol();
  CHECK_EQ("sync boundary no fold", cwk_model_fold_line(), -1);
  CHECK_EQ("sync boundary waiting", reg_read(REG_LINE_FOLD), 0x4);
  if (cwk_model_pass_pending()) {
    end_pass();
  }
  CHECK_EQ("sync no early fold", to_fold_boundary(), 0);
  CHECK_EQ("sync fold", cwk_model_fold_line(), 2);
  end_pass();
  CHECK_EQ("sync no overrun", reg_read(REG_OVERRUNS), 1);
  CHECK_EQ("overrun model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Epoch tags of the tones after the fold starts
 * ============================================================================ */

static void test_fold_tags(void) {
  static const int zero[4] = {0, 0, 0, 0};
  beat_t beat;
  int epoch;
  int tone;
  int bad = 0;

  fold_setup(56);
  CHECK_EQ("tags rejoin", command(OP_REJOIN, 0xF), 0);
  data_symbol();
  entry_set(0, 0, 1, 16384, 0);
  entry_set(0, 1, 2, 16384, 0);
  epoch = cwk_model_epoch();

  /* symbols pushed before the fold cannot carry E+1 */
  push_symbol(6, 0, 0xF, FOLD_TONES, 1, zero, zero);
  CHECK_EQ("tags leave", command(OP_LEAVE, 0x2), 0);
  push_symbol(7, 0, 0xF, FOLD_TONES, 1, zero, zero);
  CHECK_EQ("tags no fold at 7", cwk_model_fold_line(), -1);
  push_symbol(8, 0, 0xF, FOLD_TONES, 1, zero, zero);
  next_index = 9;
  CHECK_EQ("tags fold", cwk_model_fold_line(), 1);
  CHECK_EQ("tags early tone", pop((epoch + 1) & 0xFF, &beat), -1);
  for (tone = 1; tone < 2 * FOLD_TONES; tone++) {
    bad += pop(epoch, &beat) != 1;
  }
  CHECK_EQ("tags early symbols", bad, 0);

  /* the symbol whose boundary started the fold: E, then E+1 from tone 4 */
  for (tone = 0; tone < FOLD_TONES; tone++) {
    bad += pop(tone < 4 ? epoch : (epoch + 1) & 0xFF, &beat) != 1;
  }
  CHECK_EQ("tags fold symbol", bad, 0);
  end_pass();
  CHECK_EQ("tags model errors", cwk_model_error_count(), 1);
}

void test_fold(void) {
  test_fold_arithmetic();
  test_fold_boundaries();
  test_fold_set_a();
  test_fold_short_a();
  test_fold_two_lines();
  test_fold_refusals();
  test_fold_overrun();
  test_fold_tags();
}
