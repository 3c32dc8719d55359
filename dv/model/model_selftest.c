/* ============================================================================
 * model_selftest.c : hand-computed checks of the reference model
 * ============================================================================ */

#include "model_selftest.h"

#include <stdio.h>
#include <string.h>

int failures;
int checks;
int shortfalls;

/* Three sync symbols with the Walsh index of symbol, so the gate is seeded */
static void seed_gate(int symbol, unsigned line_valid, int tones, int groups,
                      const int *re, const int *im) {
  int round;

  for (round = 1; round <= 3; round++) {
    push_symbol(symbol + 256 * round, 1, line_valid, tones, groups, re, im);
    CHECK_EQ("seeding starts no pass", cwk_model_pass_pending(), 0);
    CHECK_EQ("seeding drained", drain(), 0);
  }
}

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

static void test_rounding(void) {
  CHECK_EQ("round 2.5", cwk_round(5, 1), 2);
  CHECK_EQ("round 3.5", cwk_round(7, 1), 4);
  CHECK_EQ("round -2.5", cwk_round(-5, 1), -2);
  CHECK_EQ("round -3.5", cwk_round(-7, 1), -4);
  CHECK_EQ("round 1.5", cwk_round(6, 2), 2);
  CHECK_EQ("round 2.5 by 4", cwk_round(10, 2), 2);
  CHECK_EQ("round -1.5", cwk_round(-6, 2), -2);
  CHECK_EQ("round 2.75", cwk_round(11, 2), 3);
  CHECK_EQ("round 2.25", cwk_round(9, 2), 2);
  CHECK_EQ("round -2.25", cwk_round(-9, 2), -2);
  CHECK_EQ("round -2.75", cwk_round(-11, 2), -3);
  CHECK_EQ("round by 0", cwk_round(-11, 0), -11);
  CHECK_EQ("floor -1/8", cwk_floor_shift(-1, 3), -1);
  CHECK_EQ("floor -1000/8", cwk_floor_shift(-1000, 3), -125);
  CHECK_EQ("sat high", cwk_sat(40000, 16, NULL), 32767);
  CHECK_EQ("sat low", cwk_sat(-40000, 16, NULL), -32768);
  CHECK_EQ("sat 17", cwk_sat(-65536, 17, NULL), -65536);
  CHECK_EQ("lead 0", cwk_lead(0), 0);
  CHECK_EQ("lead 10000", cwk_lead(10000), 13);
  CHECK_EQ("walsh 3,5", cwk_walsh(3, 5), -1);
  CHECK_EQ("walsh 3,3", cwk_walsh(3, 3), 1);
  CHECK_EQ("walsh 7,11", cwk_walsh(7, 11), 1);
}

/* Seed 1: steps 1 to 17 give 0 and step 18 gives 1, so tone 8 has qi = -1 */
static void test_lfsr(void) {
  uint32_t state = 1;
  int q_re;
  int q_im;
  int tone;

  for (tone = 0; tone < 8; tone++) {
    cwk_lfsr_pilot(&state, &q_re, &q_im);
    CHECK_EQ("lfsr qr", q_re, 1);
    CHECK_EQ("lfsr qi", q_im, 1);
  }
  cwk_lfsr_pilot(&state, &q_re, &q_im);
  CHECK_EQ("lfsr tone 8 qr", q_re, 1);
  CHECK_EQ("lfsr tone 8 qi", q_im, -1);
  CHECK_EQ("lfsr state after 18", state, (1u << 18) | 1u);

  /* all ones: step 19 is the first 1 */
  state = 0x7FFFFFu;
  for (tone = 0; tone < 9; tone++) {
    cwk_lfsr_pilot(&state, &q_re, &q_im);
    CHECK_EQ("lfsr ones qr", q_re, 1);
    CHECK_EQ("lfsr ones qi", q_im, 1);
  }
  cwk_lfsr_pilot(&state, &q_re, &q_im);
  CHECK_EQ("lfsr ones tone 9 qr", q_re, -1);
}

/* ============================================================================
 * Registers
 * ============================================================================ */

static void test_registers(void) {
  int data;

  cwk_model_init(16, 2048, 1, 1, 7);
  CHECK_EQ("ID", reg_read(0x000), 0x56434531);
  CHECK_EQ("BUILD", reg_read(0x004), 16 | (2048 << 8) | (1 << 24) | (1 << 25));
  CHECK_EQ("TONE_COUNT", reg_read(0x010), 2048);
  CHECK_EQ("SYNC_PERIOD", reg_read(0x01C), 8);
  CHECK_EQ("PILOT_SEED", reg_read(0x024), 0x7FFFFF);
  CHECK_EQ("STEP_EXP2", reg_read(0x0C8), 0x14141414);
  CHECK_EQ("CLIP_JOIN", reg_read(0x0D8), 0x3FFF);
  CHECK_EQ("GATE", reg_read(0x0DC), 0x410);
  CHECK_EQ("unmapped read", cwk_model_apb_read(0x048, &data), 1);
  CHECK_EQ("LINE_FOLD", cwk_model_apb_read(0x03C, &data), 0);
  CHECK_EQ("LINE_FOLD reset", data, 0);
  CHECK_EQ("LINE_FOLD read-only", cwk_model_apb_write(0x03C, 1, 0xF), 1);
  CHECK_EQ("stats gap", cwk_model_apb_read(0x218, &data), 1);
  CHECK_EQ("write RO", cwk_model_apb_write(0x000, 0, 0xF), 1);
  CHECK_EQ("sync period 3", cwk_model_apb_write(0x01C, 3, 0xF), 1);
  CHECK_EQ("sync period 13", cwk_model_apb_write(0x01C, 13, 0xF), 1);
  CHECK_EQ("sync period 4", cwk_model_apb_write(0x01C, 4, 0xF), 0);
  CHECK_EQ("pilot shift 15", cwk_model_apb_write(0x020, 15, 0xF), 1);
  CHECK_EQ("seed 0", cwk_model_apb_write(0x024, 0, 0xF), 1);
  CHECK_EQ("tone count 0", cwk_model_apb_write(0x010, 0, 0xF), 1);
  CHECK_EQ("tone count 2049", cwk_model_apb_write(0x010, 2049, 0xF), 1);
  CHECK_EQ("gate persistence 0", cwk_model_apb_write(0x0DC, 0x010, 0xF), 1);
  CHECK_EQ("line cmd op 5", cwk_model_apb_write(0x028, 0x50001, 0xF), 1);
  CHECK_EQ("line cmd strobe", cwk_model_apb_write(0x028, 0x10001, 0x7), 1);

  /* byte strobes */
  CHECK_EQ("seed byte", cwk_model_apb_write(0x024, 0x00000012, 0x1), 0);
  CHECK_EQ("seed merged", reg_read(0x024), 0x7FFF12);

  /* unaligned addresses and the step fields of absent lines */
  CHECK_EQ("unaligned read", cwk_model_apb_read(0x009, &data), 1);
  CHECK_EQ("unaligned write", cwk_model_apb_write(0x10E, 0, 0xF), 1);
  CHECK_EQ("unaligned write changes nothing", reg_read(0x10C), 0);
  CHECK_EQ("unaligned control write", cwk_model_apb_write(0x009, 1, 0xF), 1);
  CHECK_EQ("control after unaligned write", reg_read(0x008), 0);

  /* a release without join batches refuses every JOIN, even with FEQ_EN set */
  cwk_model_set_join_built(0);
  CHECK_EQ("feq on", cwk_model_apb_write(0x008, 1, 0xF), 0);
  CHECK_EQ("join unbuilt", cwk_model_apb_write(0x028, 0x00001, 0xF), 0);
  CHECK_EQ("join unbuilt refused", reg_read(0x040) & 2, 2);
  CHECK_EQ("join unbuilt pending", reg_read(0x038), 0);
  CHECK_EQ("w1c unbuilt", cwk_model_apb_write(0x040, 2, 0xF), 0);
  CHECK_EQ("feq off", cwk_model_apb_write(0x008, 0, 0xF), 0);
  cwk_model_set_join_built(1);

  /* JOIN is refused while FEQ_EN is 0, a second REJOIN before a boundary too */
  CHECK_EQ("join", cwk_model_apb_write(0x028, 0x00001, 0xF), 0);
  CHECK_EQ("cmd error", reg_read(0x040) & 2, 2);
  CHECK_EQ("w1c", cwk_model_apb_write(0x040, 2, 0xF), 0);
  CHECK_EQ("cmd error cleared", reg_read(0x040), 0);
  CHECK_EQ("rejoin", cwk_model_apb_write(0x028, 0x10003, 0xF), 0);
  CHECK_EQ("pending", reg_read(0x038), 3);
  CHECK_EQ("no error", reg_read(0x040), 0);
  CHECK_EQ("rejoin again", cwk_model_apb_write(0x028, 0x10002, 0xF), 0);
  CHECK_EQ("cmd error again", reg_read(0x040), 2);
  CHECK_EQ("mask beside rejoin", cwk_model_apb_write(0x028, 0x30001, 0xF), 0);
  CHECK_EQ("pending kept", reg_read(0x038), 3);
  CHECK_EQ("state still idle", reg_read(0x02C), 0);

  /* scales are refused while a line is in service */
  CHECK_EQ("scale while idle", cwk_model_apb_write(0x100, 0x77777777, 0xF), 0);
  CHECK_EQ("scale value", reg_read(0x100), 0x77777777);

  /* step fields of lines at or above NUM_LINES read 0 */
  cwk_model_init(2, 4, 0, 0, 7);
  CHECK_EQ("STEP_EXP0 of two lines", reg_read(0x0C0), 0x00001414);
  CHECK_EQ("STEP_EXP1 of two lines", reg_read(0x0C4), 0);
  CHECK_EQ("STEP_EXP1 write", cwk_model_apb_write(0x0C4, 0x0F0F0F0F, 0xF), 0);
  CHECK_EQ("STEP_EXP1 after write", reg_read(0x0C4), 0);
  CHECK_EQ("STEP_EXP0 write", cwk_model_apb_write(0x0C0, 0x0F0F0F0F, 0xF), 0);
  CHECK_EQ("STEP_EXP0 after write", reg_read(0x0C0), 0x00000F0F);
}

/* ============================================================================
 * FEQ
 * ============================================================================ */

static void test_feq(void) {
  svBitVecVal word[4];
  svBitVecVal data[4];
  beat_t beat;
  int tone;

  cwk_model_init(4, 4, 0, 0, 11);
  cwk_model_apb_write(0x008, 1, 0xF);

  /* tone 0 unity, tone 1 two, tone 2 0.5+0.25j, tone 3 0.5 */
  for (tone = 0; tone < 4; tone++) {
    int lane;
    for (lane = 0; lane < 4; lane++) {
      static const int mant_re[4] = {4096, 4096, 2048, 2048};
      static const int mant_im[4] = {0, 0, 1024, 0};
      static const int exponent[4] = {12, 13, 12, 12};
      word[lane] = tap_word(mant_re[tone], mant_im[tone], exponent[tone]);
    }
    cwk_model_ram_write(1, tone * 4, word);
  }

  set_sample(data, 0, 1234, -567);
  set_sample(data, 1, 32767, -32768);
  set_sample(data, 2, -1, 1);
  set_sample(data, 3, 0, 0);
  push(1, 0, 0xFFFF, 0, 0, 0, data);
  set_sample(data, 0, 1234, -567);
  set_sample(data, 1, 32767, -32768);
  set_sample(data, 2, 16383, -16384);
  set_sample(data, 3, 0, 0);
  push(1, 0, 0xFFFF, 1, 0, 0, data);
  set_sample(data, 0, 1000, -2000);
  set_sample(data, 1, 0, 0);
  set_sample(data, 2, 0, 0);
  set_sample(data, 3, 0, 0);
  push(1, 0, 0xFFFF, 2, 0, 0, data);
  set_sample(data, 0, 3, 5);
  set_sample(data, 1, -3, -5);
  set_sample(data, 2, 1, 7);
  set_sample(data, 3, 0, 0);
  push(1, 0, 0xFFFF, 3, 0, 1, data);

  CHECK_EQ("pop unity", pop(0, &beat), 1);
  CHECK_EQ("unity re", sample_re(beat.data, 0), 1234);
  CHECK_EQ("unity im", sample_im(beat.data, 0), -567);
  CHECK_EQ("unity full scale", sample_re(beat.data, 1), 32767);
  CHECK_EQ("unity bypass", beat_bypass(&beat), 0);

  CHECK_EQ("pop two", pop(0, &beat), 1);
  CHECK_EQ("two re", sample_re(beat.data, 0), 2468);
  CHECK_EQ("two im", sample_im(beat.data, 0), -1134);
  CHECK_EQ("two sat high", sample_re(beat.data, 1), 32767);
  CHECK_EQ("two sat low", sample_im(beat.data, 1), -32768);
  CHECK_EQ("two 16383", sample_re(beat.data, 2), 32766);
  CHECK_EQ("two -16384", sample_im(beat.data, 2), -32768);

  CHECK_EQ("pop complex", pop(0, &beat), 1);
  CHECK_EQ("complex re", sample_re(beat.data, 0), 1000);
  CHECK_EQ("complex im", sample_im(beat.data, 0), -750);

  /* 1.5 -> 2, 2.5 -> 2, -1.5 -> -2, -2.5 -> -2, 0.5 -> 0, 3.5 -> 4 */
  CHECK_EQ("pop ties", pop(0, &beat), 1);
  CHECK_EQ("tie 1.5", sample_re(beat.data, 0), 2);
  CHECK_EQ("tie 2.5", sample_im(beat.data, 0), 2);
  CHECK_EQ("tie -1.5", sample_re(beat.data, 1), -2);
  CHECK_EQ("tie -2.5", sample_im(beat.data, 1), -2);
  CHECK_EQ("tie 0.5", sample_re(beat.data, 2), 0);
  CHECK_EQ("tie 3.5", sample_im(beat.data, 2), 4);

  /* only tone 1 lane 1 clamps, -32768 fits */
  CHECK_EQ("sat count", reg_read(0x0B8), 1);
  CHECK_EQ("sat event", reg_read(0x040) & 0x80, 0x80);
  CHECK_EQ("symbols", reg_read(0x0A0), 1);
  CHECK_EQ("model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Canceller
 * ============================================================================ */

static void test_canceller(void) {
  svBitVecVal word[4];
  svBitVecVal data[4];
  beat_t beat;

  cwk_model_init(4, 4, 0, 0, 3);
  cwk_model_apb_write(0x0E0, 0, 0xF);
  cwk_model_apb_write(0x100, 0x00000000, 0xF);
  cwk_model_apb_write(0x028, 0x10003, 0xF);

  /* word 0 of a tone holds C01, C10, C20, C30 */
  cwk_model_ram_read(0, 0, word);
  set_sample(word, 0, 16384, 0);
  set_sample(word, 1, 0, -8192);
  cwk_model_ram_write(0, 0, word);
  cwk_model_ram_read(0, 4, word);
  set_sample(word, 0, 3, 0);
  set_sample(word, 1, 1, 0);
  cwk_model_ram_write(0, 4, word);

  set_sample(data, 0, 1000, 200);
  set_sample(data, 1, -400, 600);
  set_sample(data, 2, 111, 222);
  set_sample(data, 3, -333, 444);
  push(2, 0, 0x0007, 0, 0, 0, data);
  set_sample(data, 0, 10, 20);
  set_sample(data, 1, 16384, 16384);
  set_sample(data, 2, 5, 6);
  set_sample(data, 3, 7, 8);
  push(2, 0, 0x0007, 1, 0, 0, data);
  set_sample(data, 0, 0, 0);
  push(2, 0, 0x0007, 2, 0, 0, data);
  push(2, 0, 0x0007, 3, 0, 1, data);

  CHECK_EQ("effective", cwk_model_effective(), 3);
  CHECK_EQ("line state", reg_read(0x02C), 0xA);

  CHECK_EQ("pop tone 0", pop(0, &beat), 1);
  CHECK_EQ("y0 re", sample_re(beat.data, 0), 800);
  CHECK_EQ("y0 im", sample_im(beat.data, 0), 500);
  CHECK_EQ("y1 re", sample_re(beat.data, 1), -350);
  CHECK_EQ("y1 im", sample_im(beat.data, 1), 350);
  CHECK_EQ("y2 passes", sample_re(beat.data, 2), 111);
  CHECK_EQ("y3 passes", sample_im(beat.data, 3), 444);

  /* 3 x 16384 / 2^15 = 1.5 -> 2, 1 x 10 / 2^15 -> 0 */
  CHECK_EQ("pop tone 1", pop(0, &beat), 1);
  CHECK_EQ("tie y0 re", sample_re(beat.data, 0), 12);
  CHECK_EQ("tie y0 im", sample_im(beat.data, 0), 22);
  CHECK_EQ("tie y1 re", sample_re(beat.data, 1), 16384);
  CHECK_EQ("bad tag", pop(1, &beat), CWK_MODEL_POP_BAD_TAG);
  CHECK_EQ("pop tone 3", pop(0, &beat), 1);
  CHECK_EQ("tlast", beat.tlast, 1);
  CHECK_EQ("empty", pop(0, &beat), 0);
  CHECK_EQ("model errors", cwk_model_error_count(), 1);

  CHECK_EQ("scale refused", cwk_model_apb_write(0x100, 1, 0xF), 1);
}

/* Word and lane of a few pairs at 16 lines, from the mapping formula */
static void test_pair_map(void) {
  svBitVecVal word[4];
  svBitVecVal data[4];
  beat_t beat;
  int group;

  cwk_model_init(16, 16, 1, 1, 4);
  CHECK_EQ("C0,1", cwk_m.pair_word[0][1], 0);
  CHECK_EQ("C1,0", cwk_m.pair_word[1][0], 0);
  CHECK_EQ("C3,0", cwk_m.pair_word[3][0], 0);
  CHECK_EQ("C4,0", cwk_m.pair_word[4][0], 3);
  CHECK_EQ("C5,12", cwk_m.pair_word[5][12], 49);
  CHECK_EQ("C0,15", cwk_m.pair_word[0][15], 48);
  CHECK_EQ("C14,15", cwk_m.pair_word[14][15], 59);
  CHECK_EQ("C15,14", cwk_m.pair_word[15][14], 59);
  CHECK_EQ("diagonal", cwk_m.pair_word[7][7], -1);

  /* scale 1 on group 0: y5 = x5 + C5,12 x12 / 2^16 */
  cwk_model_apb_write(0x100, 1, 0xF);
  cwk_model_apb_write(0x028, 0x11020, 0xF);
  cwk_model_ram_read(0, 49, word);
  set_sample(word, 1, 16384, 0);
  cwk_model_ram_write(0, 49, word);
  cwk_model_ram_read(0, 27, word);
  set_sample(word, 0, 0, 0);
  cwk_model_ram_write(0, 27, word);
  for (group = 0; group < 4; group++) {
    set_sample(data, 0, 1000 * group, 0);
    set_sample(data, 1, 1000 * group + 100, 0);
    set_sample(data, 2, 0, 0);
    set_sample(data, 3, 0, 0);
    push(3, 0, 0xFFFF, 0, group, 0, data);
  }
  CHECK_EQ("pop group 0", pop(0, &beat), 1);
  CHECK_EQ("pop group 1", pop(0, &beat), 1);
  CHECK_EQ("y5", sample_re(beat.data, 1), 1100 + 750);
  CHECK_EQ("y4 untouched", sample_re(beat.data, 0), 1000);
  CHECK_EQ("pop group 2", pop(0, &beat), 1);
  CHECK_EQ("pop group 3", pop(0, &beat), 1);
  CHECK_EQ("y12 untouched", sample_re(beat.data, 0), 3000);
}

/* Full scale with taps of two: z keeps its guard bit into the lanes */
static void test_guard_bit(void) {
  svBitVecVal word[4];
  svBitVecVal data[4];
  beat_t beat;
  int lane;

  cwk_model_init(4, 4, 0, 0, 8);
  cwk_model_apb_write(0x008, 1, 0xF);
  cwk_model_apb_write(0x028, 0x10003, 0xF);
  for (lane = 0; lane < 4; lane++) {
    word[lane] = tap_word(4096, 0, 13);
  }
  cwk_model_ram_write(1, 0, word);
  cwk_model_ram_write(1, 4, word);
  for (lane = 0; lane < 2; lane++) {
    cwk_model_ram_read(0, 4 * lane, word);
    set_sample(word, 0, 16384, 0);
    set_sample(word, 1, 0, 0);
    cwk_model_ram_write(0, 4 * lane, word);
  }

  set_sample(data, 0, 0, 0);
  set_sample(data, 1, 32767, -32768);
  set_sample(data, 2, 0, 0);
  set_sample(data, 3, 0, 0);
  push(4, 0, 0xF, 0, 0, 0, data);
  CHECK_EQ("pop guard", pop(0, &beat), 1);
  CHECK_EQ("y0 from z1 65534", sample_re(beat.data, 0), 32767);
  CHECK_EQ("y0 im from z1 -65536", sample_im(beat.data, 0), -32768);
  CHECK_EQ("y1 saturates", sample_re(beat.data, 1), 32767);

  /* 0.5 x 65534 = 32767, 0.5 x 32767 would round to 16384 */
  set_sample(data, 1, 16383, 0);
  push(4, 0, 0xF, 1, 0, 0, data);
  CHECK_EQ("pop half", pop(0, &beat), 1);
  CHECK_EQ("y0 half of 32766", sample_re(beat.data, 0), 16383);
  CHECK_EQ("sat count", reg_read(0x0B8), 1);
}

/* ============================================================================
 * Framing
 * ============================================================================ */

static void set_all(svBitVecVal *data, int value) {
  int lane;

  for (lane = 0; lane < 4; lane++) {
    set_sample(data, lane, value, -value);
  }
}

/* Taps of two on every tone, so cancelled and bypassed beats differ */
static void framing_setup(int lines, int tones) {
  svBitVecVal word[4];
  int addr;
  int lane;

  cwk_model_init(lines, tones, 0, 0, 5);
  cwk_model_apb_write(0x008, 1, 0xF);
  for (lane = 0; lane < 4; lane++) {
    word[lane] = tap_word(4096, 0, 13);
  }
  for (addr = 0; addr < tones * 4; addr++) {
    cwk_model_ram_write(1, addr, word);
  }
}

/* Pops count beats and records bypass flags as a bit string */
static unsigned pop_bypass(int count) {
  unsigned flags = 0;
  beat_t beat;
  int index;

  for (index = 0; index < count; index++) {
    if (pop(0, &beat) != 1) {
      return 0xDEAD;
    }
    flags |= (unsigned)beat_bypass(&beat) << index;
    if (!beat_bypass(&beat) && sample_re(beat.data, 0) != 200) {
      return 0xBEEF;
    }
    if (beat_bypass(&beat) && sample_re(beat.data, 0) != 100) {
      return 0xFEED;
    }
  }
  return flags;
}

static void test_framing(void) {
  svBitVecVal data[4];
  beat_t beat;

  set_all(data, 100);

  /* wrong tone: tones 0 1 cancelled, the rest bypassed */
  framing_setup(4, 4);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(1, 0, 0xF, 1, 0, 0, data);
  push(1, 0, 0xF, 3, 0, 0, data);
  push(1, 0, 0xF, 3, 0, 1, data);
  push(2, 0, 0xF, 0, 0, 0, data);
  push(2, 0, 0xF, 1, 0, 0, data);
  push(2, 0, 0xF, 2, 0, 0, data);
  push(2, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("wrong tone", pop_bypass(8), 0x0C);
  CHECK_EQ("wrong tone count", reg_read(0x0A4), 1);
  CHECK_EQ("wrong tone event", reg_read(0x040), 1);

  /* early TLAST on tone 1 ends the symbol */
  framing_setup(4, 4);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(1, 0, 0xF, 1, 0, 1, data);
  push(2, 0, 0xF, 0, 0, 0, data);
  push(2, 0, 0xF, 1, 0, 0, data);
  push(2, 0, 0xF, 2, 0, 0, data);
  push(2, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("early tlast", pop_bypass(6), 0x02);
  CHECK_EQ("early tlast count", reg_read(0x0A4), 1);
  CHECK_EQ("early tlast symbols", reg_read(0x0A0), 2);

  /* missing TLAST: the last tone and the stray beat are bypassed */
  framing_setup(4, 4);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(1, 0, 0xF, 1, 0, 0, data);
  push(1, 0, 0xF, 2, 0, 0, data);
  push(1, 0, 0xF, 3, 0, 0, data);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(2, 0, 0xF, 0, 0, 0, data);
  push(2, 0, 0xF, 1, 0, 0, data);
  push(2, 0, 0xF, 2, 0, 0, data);
  push(2, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("missing tlast", pop_bypass(9), 0x18);
  CHECK_EQ("missing tlast count", reg_read(0x0A4), 1);

  /* line-valid mask changes within the symbol */
  framing_setup(4, 4);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(1, 0, 0xF, 1, 0, 0, data);
  push(1, 0, 0x7, 2, 0, 0, data);
  push(1, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("mask change", pop_bypass(4), 0x0C);

  /* symbol index changes within the symbol (not at tone 0) */
  framing_setup(4, 4);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(3, 0, 0xF, 1, 0, 0, data);
  push(1, 0, 0xF, 2, 0, 0, data);
  push(1, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("index change", pop_bypass(4), 0x0E);

  /* sync flag false for the index: malformed from the first beat */
  framing_setup(4, 4);
  push(5, 1, 0xF, 0, 0, 0, data);
  push(5, 1, 0xF, 1, 0, 0, data);
  push(5, 1, 0xF, 2, 0, 0, data);
  push(5, 1, 0xF, 3, 0, 1, data);
  push(256, 0, 0xF, 0, 0, 0, data);
  push(256, 0, 0xF, 1, 0, 0, data);
  push(256, 0, 0xF, 2, 0, 0, data);
  push(256, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("false sync", pop_bypass(8), 0xFF);
  CHECK_EQ("false sync count", reg_read(0x0A4), 2);

  /* first beat not tone 0 */
  framing_setup(4, 4);
  push(1, 0, 0xF, 1, 0, 0, data);
  push(1, 0, 0xF, 2, 0, 0, data);
  push(1, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("late start", pop_bypass(3), 0x07);

  /* missing beat: a new index at tone 0 closes the symbol */
  framing_setup(4, 4);
  push(1, 0, 0xF, 0, 0, 0, data);
  push(1, 0, 0xF, 1, 0, 0, data);
  push(2, 0, 0xF, 0, 0, 0, data);
  push(2, 0, 0xF, 1, 0, 0, data);
  push(2, 0, 0xF, 2, 0, 0, data);
  push(2, 0, 0xF, 3, 0, 1, data);
  CHECK_EQ("short symbol", pop_bypass(6), 0x00);
  CHECK_EQ("short symbol count", reg_read(0x0A4), 1);
  CHECK_EQ("short symbol symbols", reg_read(0x0A0), 2);

  /* 8 lines: an error on group 1 bypasses group 0 of the same tone */
  framing_setup(8, 4);
  push(1, 0, 0xFF, 0, 0, 0, data);
  push(1, 0, 0xFF, 0, 1, 0, data);
  push(1, 0, 0xFF, 1, 0, 0, data);
  push(1, 0, 0xFF, 1, 0, 0, data);
  push(1, 0, 0xFF, 2, 0, 0, data);
  CHECK_EQ("tone in progress", pop_bypass(5), 0x1C);
  CHECK_EQ("tone in progress count", reg_read(0x0A4), 1);
  CHECK_EQ("nothing left", pop(0, &beat), 0);

  /* 2 lines: missing positions leave as zero */
  framing_setup(2, 4);
  push(1, 0, 0x3, 0, 0, 0, data);
  CHECK_EQ("pending", cwk_model_pending_beats(), 1);
  CHECK_EQ("pop 2 lines", pop(0, &beat), 1);
  CHECK_EQ("line 1 doubled", sample_im(beat.data, 1), -200);
  CHECK_EQ("line 2 zero", (int)beat.data[2], 0);
  CHECK_EQ("line 3 zero", (int)beat.data[3], 0);
  CHECK_EQ("model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Sync symbol, error buffer and one update
 * ============================================================================ */

static void test_update(void) {
  static const int x_re[4] = {100, 0, 0, 0};
  static const int x_im[4] = {0, 0, 0, 0};
  svBitVecVal word[4];
  svBitVecVal data[4];
  beat_t beat;
  int tone;

  cwk_model_init(4, 16, 0, 0, 9);
  CHECK_EQ("period", cwk_model_apb_write(0x01C, 4, 0xF), 0);
  CHECK_EQ("tones", cwk_model_apb_write(0x010, 16, 0xF), 0);
  CHECK_EQ("pilot shift", cwk_model_apb_write(0x020, 0, 0xF), 0);
  CHECK_EQ("seed", cwk_model_apb_write(0x024, 1, 0xF), 0);
  CHECK_EQ("step", cwk_model_apb_write(0x0C0, 0x1414140C, 0xF), 0);
  CHECK_EQ("leak", cwk_model_apb_write(0x0D0, 0x00000304, 0xF), 0);
  CHECK_EQ("rejoin", cwk_model_apb_write(0x028, 0x10003, 0xF), 0);
  CHECK_EQ("no collapse", cwk_model_apb_write(0x0E0, 0, 0xF), 0);

  /* C01 = 1000 - 1000j and C10 = 0 on every tone */
  for (tone = 0; tone < 16; tone++) {
    cwk_model_ram_read(0, tone * 4, word);
    set_sample(word, 0, 1000, -1000);
    set_sample(word, 1, 0, 0);
    cwk_model_ram_write(0, tone * 4, word);
  }

  seed_gate(0, 0x3, 16, 1, x_re, x_im);
  /* 16 tones of (100 - qr)^2 + 1 lie in [2^17, 1.25 x 2^17), so L = 68 */
  CHECK_EQ("seeded average", reg_read(0x200 + 0x04), 8 * 68);
  CHECK_EQ("accepted while seeding", reg_read(0x200 + 0x0C), 0);
  push_symbol(0, 1, 0x3, 16, 1, x_re, x_im);
  CHECK_EQ("pass pending", cwk_model_pass_pending(), 1);
  for (tone = 0; tone < 16; tone++) {
    CHECK_EQ("sync pop", pop(0, &beat), 1);
  }

  /* r0 = (100 qr - 2, -100 qi), tone 8 has q = 1 - j */
  cwk_model_ram_read(1, 16 * 4 + 0, word);
  CHECK_EQ("r0 tone 0 re", sample_re(word, 0), 98);
  CHECK_EQ("r0 tone 0 im", sample_im(word, 0), -100);
  CHECK_EQ("r1 tone 0 re", sample_re(word, 1), -2);
  CHECK_EQ("r1 tone 0 im", sample_im(word, 1), 0);
  cwk_model_ram_read(1, 16 * 4 + 8 * 4, word);
  CHECK_EQ("r0 tone 8 re", sample_re(word, 0), 98);
  CHECK_EQ("r0 tone 8 im", sample_im(word, 0), 100);

  /* P0 = 16 x 100^2 / 16, lead 13; n = 16 - 12 - 6 = -2 */
  CHECK_EQ("power 0", reg_read(0x200 + 0x14), 10000);
  CHECK_EQ("power 1", reg_read(0x220 + 0x14), 0);
  CHECK_EQ("accepted 0", reg_read(0x200 + 0x0C), 1);
  CHECK_EQ("accepted 2", reg_read(0x240 + 0x0C), 0);

  /* C01: 1000 - 125 - round(98/4) = 851, -1000 + 125 + 25 = -850 */
  CHECK_EQ("next image", cwk_model_ram_read_next(0, 0, word), 1);
  CHECK_EQ("C01 re", sample_re(word, 0), 851);
  CHECK_EQ("C01 im", sample_im(word, 0), -850);
  CHECK_EQ("C10 re", sample_re(word, 1), 0);
  cwk_model_ram_read_next(0, 8 * 4, word);
  CHECK_EQ("C01 tone 8 im", sample_im(word, 0), -1000 + 125 - 25);
  cwk_model_ram_read(0, 0, word);
  CHECK_EQ("current C01 kept", sample_re(word, 0), 1000);

  /* data symbol during the pass: tags E or E+1 */
  set_sample(data, 0, 100, 0);
  set_sample(data, 1, 4096, 0);
  set_sample(data, 2, 0, 0);
  set_sample(data, 3, 0, 0);
  for (tone = 0; tone < 16; tone++) {
    push(1, 0, 0x3, tone, 0, tone == 15, data);
  }
  for (tone = 0; tone < 16; tone++) {
    push(2, 0, 0x3, tone, 0, tone == 15, data);
  }
  CHECK_EQ("tone 0 next", pop(1, &beat), 1);
  CHECK_EQ("tone 0 next re", sample_re(beat.data, 0), 100 + 106);
  CHECK_EQ("tone 0 next im", sample_im(beat.data, 0), -106);
  CHECK_EQ("tone 0 tag", beat_epoch(&beat), 1);
  CHECK_EQ("tone 1 old", pop(0, &beat), 1);
  CHECK_EQ("tone 1 old re", sample_re(beat.data, 0), 100 + 125);
  CHECK_EQ("tone 1 old im", sample_im(beat.data, 0), -125);
  for (tone = 2; tone < 16; tone++) {
    pop(0, &beat);
  }
  CHECK_EQ("back to old after next", pop(0, &beat), CWK_MODEL_POP_BAD_TAG);
  CHECK_EQ("tone of bad tag", beat_tone(&beat), 0);
  CHECK_EQ("errors", cwk_model_error_count(), 1);
  for (tone = 1; tone < 16; tone++) {
    pop(1, &beat);
  }
  CHECK_EQ("pass done", cwk_model_pass_done(), 0);
  CHECK_EQ("epoch", reg_read(0x0BC), 1);
  CHECK_EQ("pass count", reg_read(0x0AC), 1);
  CHECK_EQ("epoch event", reg_read(0x040) & 8, 8);
  cwk_model_ram_read(0, 0, word);
  CHECK_EQ("committed C01", sample_re(word, 0), 851);
  CHECK_EQ("second done", cwk_model_pass_done(), -1);

  /* a sync symbol during a pass overruns */
  push_symbol(16, 1, 0x3, 16, 1, x_re, x_im);
  push_symbol(32, 1, 0x3, 16, 1, x_re, x_im);
  CHECK_EQ("overruns", reg_read(0x0A8), 1);
  CHECK_EQ("overrun event", reg_read(0x040) & 4, 4);
}

/* ============================================================================
 * Host access and tone count
 * ============================================================================ */

static void test_host(void) {
  static const int zero[16] = {0};
  svBitVecVal word[4];
  svBitVecVal kept[4];
  int data;

  cwk_model_init(16, 64, 1, 1, 21);
  cwk_model_apb_write(0x070, 0x11111111, 0xF);
  cwk_model_apb_write(0x074, 0x22222222, 0xF);
  cwk_model_apb_write(0x078, 0x33333333, 0xF);
  cwk_model_apb_write(0x07C, 0x44444444, 0xF);
  cwk_model_apb_write(0x060, 5, 0xF);
  CHECK_EQ("host write", cwk_model_apb_write(0x064, 1, 0xF), 0);
  CHECK_EQ("host busy unknown", cwk_model_apb_read(0x068, &data), 2);
  cwk_model_ram_read(0, 5, word);
  CHECK_EQ("host word", (int)word[3], 0x44444444);
  CHECK_EQ("host cmd held", cwk_model_apb_write(0x064, 0, 0xF), 2);
  cwk_model_apb_write_outcome(0);
  cwk_model_host_done();
  CHECK_EQ("host status", reg_read(0x068), 2);
  CHECK_EQ("host rdata", reg_read(0x084), 0x22222222);
  cwk_model_apb_write(0x060, 64 * 64, 0xF);
  CHECK_EQ("host outside", cwk_model_apb_write(0x064, 0, 0xF), 1);
  cwk_model_apb_write(0x060, 0x80000000u | (64 * 8 - 1), 0xF);
  CHECK_EQ("host tap last", cwk_model_apb_write(0x064, 0, 0xF), 0);
  cwk_model_host_done();

  /* lower, a boundary, then raise: the added tones are zeroed */
  CHECK_EQ("lower", cwk_model_apb_write(0x010, 32, 0xF), 0);
  CHECK_EQ("cur lower", reg_read(0x018), 32);
  push_symbol(1, 0, 0xFFFF, 32, 4, zero, zero);
  CHECK_EQ("lower drained", drain(), 0);
  CHECK_EQ("raise", cwk_model_apb_write(0x010, 40, 0xF), 0);
  CHECK_EQ("cur unknown", cwk_model_apb_read(0x018, &data), 2);
  CHECK_EQ("raise held", cwk_model_apb_write(0x010, 48, 0xF), 2);
  cwk_model_apb_write_outcome(1);
  cwk_model_zero_fill_done();
  CHECK_EQ("cur raised", reg_read(0x018), 40);
  cwk_model_ram_read(0, 32 * 64 + 59, word);
  CHECK_EQ("zeroed", (int)(word[0] | word[1] | word[2] | word[3]), 0);
  cwk_model_ram_read(0, 32 * 64 + 60, word);
  CHECK_EQ("beyond W kept", (word[0] | word[1]) != 0, 1);
  cwk_model_ram_read(0, 31 * 64, word);
  CHECK_EQ("below kept", (word[0] | word[1]) != 0, 1);

  /* lower and raise with no boundary between: 32 stays in use, no fill */
  cwk_model_ram_read(0, 20 * 64, kept);
  CHECK_EQ("lower again", cwk_model_apb_write(0x010, 16, 0xF), 0);
  CHECK_EQ("raise within use", cwk_model_apb_write(0x010, 24, 0xF), 0);
  CHECK_EQ("cur within use", reg_read(0x018), 24);
  CHECK_EQ("no fill", reg_read(0x014) & 1, 0);
  cwk_model_ram_read(0, 20 * 64, word);
  CHECK_EQ("tone in use kept", memcmp(word, kept, sizeof word), 0);
  CHECK_EQ("model errors", cwk_model_error_count(), 0);
}

/* ============================================================================
 * Error energy, clip, and a pass that ends before its sync symbol leaves
 * ============================================================================ */

/* One coefficient RAM port write in a cycle of its own */
static void port_write(int address) {
  svBitVecVal word[4] = {0, 0, 0, 0};

  cwk_model_clock();
  cwk_model_ram_port_write(0, address, word);
}

static void test_energy(void) {
  static const int zero[4] = {0, 0, 0, 0};
  svBitVecVal word[4];
  beat_t beat;
  int tone;
  int line;

  cwk_model_init(4, 16, 0, 0, 13);
  cwk_model_apb_write(0x01C, 4, 0xF);
  cwk_model_apb_write(0x028, 0x10001, 0xF);
  cwk_model_apb_write(0x0E0, 0, 0xF);

  /* symbol 48 has Walsh index 3, so lines 1 and 2 see w = -1 */
  seed_gate(48, 0xF, 16, 1, zero, zero);
  push_symbol(48, 1, 0xF, 16, 1, zero, zero);
  CHECK_EQ("early done", cwk_model_pass_done(), 0);
  CHECK_EQ("epoch stepped", cwk_model_epoch(), 1);
  push_symbol(49, 0, 0xF, 16, 1, zero, zero);
  for (tone = 0; tone < 16; tone++) {
    CHECK_EQ("sync pop", pop(0, &beat), 1);
  }

  /* e = -p, |e|^2 = 2 x 2^24 a tone, 16 tones, bits [47:16] */
  for (line = 0; line < 4; line++) {
    CHECK_EQ("energy", reg_read(0x200 + 0x20 * line), 8192);
  }
  CHECK_EQ("power", reg_read(0x214), 0);
  CHECK_EQ("accepted line 0", reg_read(0x20C), 1);
  CHECK_EQ("accepted line 1", reg_read(0x22C), 0);

  /* r = -2 A w, clipped to 1024 */
  cwk_model_ram_read(1, 64 + 5 * 4, word);
  CHECK_EQ("r0 clipped", sample_re(word, 0), -1024);
  CHECK_EQ("r0 imaginary", sample_im(word, 0), 0);
  CHECK_EQ("r1 clipped", sample_re(word, 1), 1024);
  CHECK_EQ("r2 clipped", sample_re(word, 2), 1024);
  CHECK_EQ("r3 clipped", sample_re(word, 3), -1024);

  /* the symbol after the early end carries the new epoch only */
  CHECK_EQ("after end", pop(1, &beat), 1);
  CHECK_EQ("old tag refused", pop(0, &beat), CWK_MODEL_POP_BAD_TAG);
  for (tone = 2; tone < 16; tone++) {
    pop(1, &beat);
  }
  CHECK_EQ("one error", cwk_model_error_count(), 1);

  /* the last commit write of the pass, word 2 of tone 15, in the cycle
     before the next sync symbol's first beat: no overrun */
  push_symbol(64, 1, 0xF, 16, 1, zero, zero);
  CHECK_EQ("pending again", cwk_model_pass_pending(), 1);
  port_write(62);
  CHECK_EQ("single write ends nothing", cwk_model_pass_pending(), 1);
  port_write(60);
  port_write(61);
  port_write(62);
  CHECK_EQ("commit burst ends the pass", cwk_model_pass_pending(), 0);
  cwk_model_clock();
  push_symbol(80, 1, 0xF, 16, 1, zero, zero);
  CHECK_EQ("no overrun", reg_read(0x0A8), 0);
  CHECK_EQ("epoch 2", cwk_model_epoch(), 2);
  for (tone = 0; tone < 16; tone++) {
    pop(1, &beat);
  }
  for (tone = 0; tone < 16; tone++) {
    CHECK_EQ("second sync at 2", pop(2, &beat), 1);
  }
  CHECK_EQ("passes", reg_read(0x0AC), 2);
  CHECK_EQ("third pending", cwk_model_pass_pending(), 1);

  /* the last commit write in the acceptance cycle of the first beat */
  port_write(60);
  port_write(61);
  cwk_model_clock();
  push_symbol(96, 1, 0xF, 16, 1, zero, zero);
  cwk_model_ram_port_write(0, 62, word);
  CHECK_EQ("overrun in the same cycle", reg_read(0x0A8), 1);
  CHECK_EQ("epoch 3", cwk_model_epoch(), 3);
  CHECK_EQ("nothing pending after the overrun", cwk_model_pass_pending(), 0);
  CHECK_EQ("overrun drained", drain(), 0);
  CHECK_EQ("errors", cwk_model_error_count(), 1);
}

/* ============================================================================
 * Random framing: every beat leaves once, in order, with its sideband
 * ============================================================================ */

static uint32_t random_state = 12345u;

static uint32_t random_next(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static void test_random_framing(void) {
  enum { BEATS = 20000 };
  static svBitVecVal sent_data[BEATS][4];
  static svBitVecVal sent_user[BEATS][2];
  static int sent_last[BEATS];
  int lines_list[4] = {2, 4, 8, 16};
  int lost = 0;
  int changed = 0;
  int count = 0;
  int popped = 0;
  int symbol = 0;
  beat_t beat;

  cwk_model_init(lines_list[random_next() % 4], 8, 1, 1, 17);
  cwk_model_apb_write(0x008, 1, 0xF);
  cwk_model_apb_write(0x028, 0x1FFFF, 0xF);
  while (count < BEATS - 64) {
    int groups = (cwk_m.num_lines + 3) / 4;
    int tone;
    int group;

    symbol++;
    for (tone = 0; tone < 8 && count < BEATS; tone++) {
      for (group = 0; group < groups && count < BEATS; group++) {
        uint32_t fault = random_next() % 64;
        int lane;

        for (lane = 0; lane < 4; lane++) {
          sent_data[count][lane] = random_next();
        }
        make_tuser(sent_user[count], symbol,
                   (symbol & 0xFF) == 0 ? 1 : 0, 0xFFFF,
                   fault == 1 ? tone + 1 : tone, fault == 2 ? group ^ 1 : group);
        sent_last[count] = (tone == 7 && group == groups - 1) ? fault != 3
                                                              : fault == 4;
        cwk_model_push_beat(sent_data[count], sent_user[count],
                            sent_last[count]);
        count++;
        if (fault == 5) {
          tone = 8;
          break;
        }
      }
    }
    while (random_next() % 4 == 0 && popped < count) {
      int result = pop(0, &beat);
      if (result != 1 || beat.tuser[0] != sent_user[popped][0] ||
          (beat.tuser[1] & 0x3FFFu) != sent_user[popped][1] ||
          beat.tlast != sent_last[popped]) {
        lost++;
      }
      if (beat_bypass(&beat) &&
          memcmp(beat.data, sent_data[popped], sizeof beat.data) != 0) {
        changed++;
      }
      popped++;
    }
  }
  while (popped < count) {
    int result = pop(0, &beat);
    if (result != 1 || beat.tuser[0] != sent_user[popped][0] ||
        beat.tlast != sent_last[popped]) {
      lost++;
    }
    if (beat_bypass(&beat) &&
        memcmp(beat.data, sent_data[popped], sizeof beat.data) != 0) {
      changed++;
    }
    popped++;
  }
  CHECK_EQ("random beats lost or reordered", lost, 0);
  CHECK_EQ("random bypass changed", changed, 0);
  CHECK_EQ("random extra beats", pop(0, &beat), 0);
  CHECK_EQ("random malformed seen", reg_read(0x0A4) > 0, 1);
  CHECK_EQ("random model errors", cwk_model_error_count(), 0);
}

int main(void) {
  test_rounding();
  test_lfsr();
  test_registers();
  test_feq();
  test_canceller();
  test_pair_map();
  test_guard_bit();
  test_framing();
  test_update();
  test_host();
  test_energy();
  test_random_framing();
  test_monitor();
  test_join();
  test_fold();
  test_channel();
  printf("%d checks, %d failed, %d acceptance shortfalls\n", checks, failures,
         shortfalls);
  return failures != 0;
}
