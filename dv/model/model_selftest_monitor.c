/* ============================================================================
 * model_selftest_monitor.c : impulse gate and collapse checks
 * ============================================================================ */

#include "model_selftest.h"

#include <string.h>

#define GATE_TONES 16

/* ============================================================================
 * Helpers
 * ============================================================================ */

/* Sync symbol whose error on line i is exactly (error_re[i], error_im[i]) on
   every tone, with the FEQ off, pilot shift 0 and no pair applied */
static void push_sync_error(int symbol, unsigned line_valid,
                            const int *error_re, const int *error_im) {
  uint32_t state = cwk_m.pilot_seed;
  int walsh = (symbol >> cwk_m.sync_log2) & 0xF;
  int tone;

  for (tone = 0; tone < GATE_TONES; tone++) {
    svBitVecVal data[4];
    int q_re;
    int q_im;
    int lane;

    cwk_lfsr_pilot(&state, &q_re, &q_im);
    for (lane = 0; lane < 4; lane++) {
      int sign = cwk_walsh(lane, walsh);
      set_sample(data, lane, sign * q_re + error_re[lane],
                 sign * q_im + error_im[lane]);
    }
    push(symbol, 1, line_valid, tone, 0, tone == GATE_TONES - 1, data);
  }
}

/* One sync symbol with error (size, 0) on line 0, drained, pass ended */
static int gate_step(int symbol, int size) {
  int error_re[4] = {0, 0, 0, 0};
  int error_im[4] = {0, 0, 0, 0};
  int pending;

  error_re[0] = size;
  push_sync_error(symbol, 0xF, error_re, error_im);
  pending = cwk_model_pass_pending();
  CHECK_EQ("gate drained", drain(), 0);
  if (pending) {
    cwk_model_pass_done();
  }
  return pending;
}

static void gate_setup(int rejoin) {
  svBitVecVal zero[4] = {0, 0, 0, 0};
  int address;

  cwk_model_init(4, GATE_TONES, 0, 0, 31);
  for (address = 0; address < 4 * GATE_TONES; address++) {
    cwk_model_ram_write(0, address, zero);
  }
  CHECK_EQ("gate period", cwk_model_apb_write(0x01C, 4, 0xF), 0);
  CHECK_EQ("gate tones", cwk_model_apb_write(0x010, GATE_TONES, 0xF), 0);
  CHECK_EQ("gate pilot", cwk_model_apb_write(0x020, 0, 0xF), 0);
  CHECK_EQ("gate no collapse", cwk_model_apb_write(0x0E0, 0, 0xF), 0);
  CHECK_EQ("gate rejoin", cwk_model_apb_write(0x028, 0x10000 | rejoin, 0xF), 0);
}

/* ============================================================================
 * Quarter-step log
 * ============================================================================ */

static void test_gate_log(void) {
  CHECK_EQ("L(0)", cwk_gate_log(0), 0);
  CHECK_EQ("L(1)", cwk_gate_log(1), 0);
  CHECK_EQ("L(3)", cwk_gate_log(3), 4);
  CHECK_EQ("L(4)", cwk_gate_log(4), 8);
  CHECK_EQ("L(7)", cwk_gate_log(7), 11);
  CHECK_EQ("L(0x30000)", cwk_gate_log(0x30000), 70);
  CHECK_EQ("L(0x2B08000)", cwk_gate_log(0x2B08000), 101);
  CHECK_EQ("L(2^47 + 2^46)", cwk_gate_log(0xC00000000000ull), 190);
}

/* ============================================================================
 * Impulse gate
 * ============================================================================ */

/* Energies are 16 D^2 for an error of D on every tone */
static void test_gate(void) {
  int error_re[4] = {0, 0, 0, 0};
  int error_im[4] = {0, 0, 0, 0};
  int mask = 0;
  int data = 0;

  gate_setup(0x1);

  /* seeding: 16 x 1024^2, 16 x 960^2, 16 x 1100^2 have L = 96, 95, 96; the
     lowest energy is kept and A = 8 x 95 */
  CHECK_EQ("seed 1 no pass", gate_step(256, 1024), 0);
  CHECK_EQ("seed 1 average", reg_read(0x204), 0);
  CHECK_EQ("seed 2 no pass", gate_step(512, 960), 0);
  CHECK_EQ("seed 3 no pass", gate_step(768, 1100), 0);
  CHECK_EQ("seeded average", reg_read(0x204), 760);
  CHECK_EQ("seeding accepted", reg_read(0x20C), 0);
  CHECK_EQ("seeding gated", reg_read(0x208), 0);
  CHECK_EQ("last energy", reg_read(0x200), 19360000 >> 16);

  /* 8 L = 768 against 760 + 128: accepted, A = 760 + 8 / 8 */
  CHECK_EQ("accepted pass", gate_step(0, 1024), 1);
  CHECK_EQ("accepted count", reg_read(0x20C), 1);
  CHECK_EQ("average moved", reg_read(0x204), 761);
  CHECK_EQ("idle line never counted", reg_read(0x22C), 0);

  /* 8 L = 960 against 761 + 128: gated, no pass, A = 761 + MARGIN */
  CHECK_EQ("impulse no pass", gate_step(16, 8192), 0);
  CHECK_EQ("impulse gated", reg_read(0x208), 1);
  CHECK_EQ("impulse average lifted", reg_read(0x204), 777);
  CHECK_EQ("impulse energy", reg_read(0x200), (16 << 26) >> 16);

  /* 8 L = 904 is one unit under the margin: accepted, A = 777 + 127 / 8 */
  CHECK_EQ("margin pass", gate_step(32, 4800), 1);
  CHECK_EQ("margin accepted", reg_read(0x20C), 2);
  CHECK_EQ("margin average", reg_read(0x204), 792);

  /* persistence 2: the first gated symbol lifts A by MARGIN, the second
     takes its energy as average */
  CHECK_EQ("persist write", cwk_model_apb_write(0x0DC, 0x210, 0xF), 0);
  CHECK_EQ("persist first", gate_step(48, 30000), 0);
  CHECK_EQ("persist average lifted", reg_read(0x204), 808);
  CHECK_EQ("persist second", gate_step(64, 30000), 0);
  CHECK_EQ("persist gated", reg_read(0x208), 3);
  CHECK_EQ("persist average", reg_read(0x204), 8 * 134);
  CHECK_EQ("after persist", gate_step(80, 30000), 1);
  CHECK_EQ("after persist accepted", reg_read(0x20C), 3);

  /* 16 x 32000^2 has 8 L = 1080: at A + 8 MARGIN with margin 1 it is
     accepted (A = 1073), above it with margin 0 it is gated */
  CHECK_EQ("margin 1 write", cwk_model_apb_write(0x0DC, 0x201, 0xF), 0);
  CHECK_EQ("at margin", gate_step(80, 32000), 1);
  CHECK_EQ("at margin average", reg_read(0x204), 1073);
  CHECK_EQ("margin 0 write", cwk_model_apb_write(0x0DC, 0x200, 0xF), 0);
  CHECK_EQ("over margin", gate_step(80, 32000), 0);
  CHECK_EQ("over margin gated", reg_read(0x208), 4);
  CHECK_EQ("gate restore", cwk_model_apb_write(0x0DC, 0x210, 0xF), 0);

  /* an overrun sync symbol leaves the gate alone */
  error_re[0] = 8192;
  push_sync_error(96, 0xF, error_re, error_im);
  CHECK_EQ("pending before overrun", cwk_model_pass_pending(), 1);
  push_sync_error(112, 0xF, error_re, error_im);
  CHECK_EQ("overran", reg_read(0x0A8), 1);
  CHECK_EQ("overrun drained", drain(), 0);
  cwk_model_pass_done();
  CHECK_EQ("overrun not gated", reg_read(0x208), 4);
  CHECK_EQ("overrun not accepted", reg_read(0x20C), 5);

  /* statistics read while a sync symbol is queued are not checkable */
  push_sync_error(128, 0xF, error_re, error_im);
  CHECK_EQ("gated unsure", cwk_model_apb_read_mask(0x208, &data, &mask), 2);
  CHECK_EQ("gated unsure mask", mask, 0);
  CHECK_EQ("unsure drained", drain(), 0);
  if (cwk_model_pass_pending()) {
    cwk_model_pass_done();
  }

  /* a new effective set restarts every average */
  CHECK_EQ("rejoin line 1", cwk_model_apb_write(0x028, 0x10002, 0xF), 0);
  CHECK_EQ("restart 1", gate_step(144, 1024), 0);
  CHECK_EQ("restart average", reg_read(0x204), 0);
  CHECK_EQ("restart 2", gate_step(160, 1024), 0);
  CHECK_EQ("restart 3", gate_step(176, 1024), 0);
  CHECK_EQ("line 1 seeded too", reg_read(0x224), 0);
  CHECK_EQ("restart accepted", gate_step(192, 1024), 1);
  CHECK_EQ("restart line 0 rows", reg_read(0x20C), 7);
  CHECK_EQ("restart line 1 rows", reg_read(0x22C), 1);
  CHECK_EQ("gate model errors", cwk_model_error_count(), 0);

  /* reset clears the statistics and unseeds every line */
  cwk_model_reset();
  CHECK_EQ("reset gated", reg_read(0x208), 0);
  CHECK_EQ("reset average", reg_read(0x204), 0);
  gate_setup(0x1);
  CHECK_EQ("reset seeds again", gate_step(256, 1024), 0);
}

/* An in-service row whose energy alternates 13 dB with the Walsh index is
   followed: each refusal lifts A by MARGIN, so the high rows pass the gate
   after one refusal while a run of 20 dB impulses is still refused */
static void test_gate_alternation(void) {
  static const struct {
    int size;
    int pass;
    int average;
    int gated;
  } steps[] = {
      {5000, 0, 784, 1},  /* 8 L = 904 over 768 + 128 */
      {1024, 1, 782, 1},  /* 768, A + (768 - 784) / 8 */
      {5000, 1, 797, 1},  /* 904 under 782 + 128 */
      {1024, 1, 793, 1},
      {16384, 0, 809, 2}, /* 8 L = 1024, r = 1 */
      {16384, 0, 825, 3}, /* r = 2 */
      {16384, 0, 841, 4}, /* r = 3 */
      {16384, 0, 1024, 5}, /* r + 1 = PERSIST takes 8 L */
      {1024, 1, 992, 5},
  };
  int n;

  gate_setup(0x1);
  for (n = 0; n < 3; n++) {
    CHECK_EQ("alternation seeding", gate_step(256 + 16 * n, 1024), 0);
  }
  CHECK_EQ("alternation seeded", reg_read(0x204), 768);
  for (n = 0; n < (int)(sizeof steps / sizeof steps[0]); n++) {
    CHECK_EQ("alternation pass", gate_step(304 + 16 * n, steps[n].size),
             steps[n].pass);
    CHECK_EQ("alternation average", reg_read(0x204), steps[n].average);
    CHECK_EQ("alternation gated", reg_read(0x208), steps[n].gated);
  }
  CHECK_EQ("alternation model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Collapse
 * ============================================================================ */

/* Line 1 gets small samples on the first small_tones tones and 256 (power
   exactly at the threshold, so not below it) on two more */
static void push_collapse_symbol(int symbol, int small_tones) {
  int tone;

  for (tone = 0; tone < GATE_TONES; tone++) {
    svBitVecVal data[4];
    int line1 = tone < small_tones ? 255 : (tone < small_tones + 2 ? 256 : 3000);

    set_sample(data, 0, 1000, 0);
    set_sample(data, 1, line1, 0);
    set_sample(data, 2, 0, 0);
    set_sample(data, 3, 0, 0);
    push(symbol, 0, 0xF, tone, 0, tone == GATE_TONES - 1, data);
  }
}

static void test_collapse(void) {
  svBitVecVal zero[4] = {0, 0, 0, 0};
  int data = 0;
  int mask = 0;
  int tone;
  int word;

  cwk_model_init(4, GATE_TONES, 0, 0, 33);
  cwk_model_apb_write(0x010, GATE_TONES, 0xF);
  for (tone = 0; tone < GATE_TONES; tone++) {
    for (word = 0; word < 3; word++) {
      cwk_model_ram_write(0, tone * 4 + word, zero);
    }
  }
  CHECK_EQ("collapse rejoin", cwk_model_apb_write(0x028, 0x10003, 0xF), 0);

  /* 3 of 16 tones below: 12 < 16, no finding */
  push_collapse_symbol(1, 3);
  CHECK_EQ("three drained", drain(), 0);
  CHECK_EQ("three count", reg_read(0x230), 3);
  CHECK_EQ("strong line count", reg_read(0x210), 0);
  CHECK_EQ("three state", reg_read(0x02C), 0xA);
  CHECK_EQ("three no event", reg_read(0x040) & 0x10, 0);

  /* 4 of 16: a quarter, the line leaves in disorder */
  push_collapse_symbol(2, 4);
  CHECK_EQ("frozen in model", cwk_model_line_state(1), 3);
  CHECK_EQ("state unsure", cwk_model_apb_read_mask(0x02C, &data, &mask), 2);
  CHECK_EQ("state unsure bits", mask & 0xF, 0x3);
  CHECK_EQ("event unsure", cwk_model_apb_read_mask(0x040, &data, &mask), 2);
  CHECK_EQ("event unsure bit", mask & 0x10, 0);
  CHECK_EQ("count unsure", cwk_model_apb_read_mask(0x230, &data, &mask), 2);
  CHECK_EQ("four drained", drain(), 0);
  CHECK_EQ("four count", reg_read(0x230), 4);
  CHECK_EQ("four state", reg_read(0x02C), 0xE);
  CHECK_EQ("four event", reg_read(0x040) & 0x10, 0x10);
  CHECK_EQ("mask bit kept", reg_read(0x030), 0);

  /* a LEAVE of the frozen line is refused */
  cwk_model_apb_write(0x040, 0xFF, 0xF);
  CHECK_EQ("leave frozen", cwk_model_apb_write(0x028, 0x20002, 0xF), 0);
  CHECK_EQ("leave refused", reg_read(0x040) & 0x2, 0x2);

  /* from the next symbol the line is neither applied nor counted */
  push_collapse_symbol(3, 16);
  CHECK_EQ("next effective", cwk_model_effective(), 0x1);
  CHECK_EQ("next drained", drain(), 0);
  CHECK_EQ("uncounted line", reg_read(0x230), 0);
  CHECK_EQ("no second event", reg_read(0x040) & 0x10, 0);
  CHECK_EQ("collapse model errors", cwk_model_error_count(), 0);
}

/* A line silent on a sync symbol (zero samples) is not joining, so only its
   effective state counts; a threshold of 0 finds nothing */
static void test_collapse_threshold(void) {
  static const int zero[4] = {0, 0, 0, 0};

  cwk_model_init(4, GATE_TONES, 0, 0, 35);
  cwk_model_apb_write(0x010, GATE_TONES, 0xF);
  cwk_model_apb_write(0x0E0, 0, 0xF);
  cwk_model_apb_write(0x028, 0x10001, 0xF);
  push_symbol(1, 0, 0xF, GATE_TONES, 1, zero, zero);
  CHECK_EQ("zero threshold drained", drain(), 0);
  CHECK_EQ("zero threshold count", reg_read(0x210), 0);
  CHECK_EQ("zero threshold state", reg_read(0x02C), 0x2);

  cwk_model_apb_write(0x0E0, 1, 0xF);
  push_symbol(2, 0, 0xF, GATE_TONES, 1, zero, zero);
  CHECK_EQ("one threshold drained", drain(), 0);
  CHECK_EQ("one threshold count", reg_read(0x210), GATE_TONES);
  CHECK_EQ("one threshold state", reg_read(0x02C), 0x3);
}

void test_monitor(void) {
  test_gate_log();
  test_gate();
  test_gate_alternation();
  test_collapse();
  test_collapse_threshold();
}
