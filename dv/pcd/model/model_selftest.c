/* ============================================================================
 * model_selftest.c : self-test of the precoder reference model
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cwk_pcd_model.h"
#include "cwk_pcd_model_int.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    checks++;                                             \
    if (!(cond)) {                                        \
      failures++;                                         \
      printf("ERROR %s:%d: ", __FILE__, __LINE__);        \
      printf(__VA_ARGS__);                                \
      printf("\n");                                       \
    }                                                     \
  } while (0)

/* ============================================================================
 * Stimulus helpers
 * ============================================================================ */

static uint32_t rng_state = 12345u;

static uint32_t rng(void) {
  rng_state = rng_state * 1664525u + 1013904223u;
  return rng_state >> 8;
}

static void make_user(uint32_t *user, unsigned symbol, int sync,
                      unsigned valid, int tone, int group, unsigned codes) {
  uint64_t value = (uint64_t)(symbol & 0xFFFFu) | ((uint64_t)sync << 16) |
                   ((uint64_t)(valid & 0xFFFFu) << 17) |
                   ((uint64_t)(tone & 0x7FF) << 33) |
                   ((uint64_t)(group & 3) << 44) |
                   ((uint64_t)(codes & 0xFFFFu) << 46);

  user[0] = (uint32_t)value;
  user[1] = (uint32_t)(value >> 32);
}

static uint32_t point(int re, int im) {
  return ((uint32_t)(uint16_t)im << 16) | (uint32_t)(uint16_t)re;
}

/* odd multiple of 64 inside the range of code b (real or imaginary half) */
static int grid_point(int half_bits) {
  int steps = 1 << half_bits;
  int index = (int)(rng() % (uint32_t)steps);

  return (2 * index - steps + 1) * 64;
}

static void pop_all(int *bypassed, int *precoded) {
  uint32_t data[4];
  uint32_t user[2];
  int last;

  *bypassed = 0;
  *precoded = 0;
  while (pcd_model_pop_beat(data, user, &last) == PCD_POP_BEAT) {
    if (pcd_bits(user, 46, 1)) {
      (*bypassed)++;
    } else {
      (*precoded)++;
    }
  }
}

static void send_packet(int tone, int tag, int beats, int last_at,
                        const uint32_t *order_words) {
  uint32_t word[4];
  int beat;

  for (beat = 0; beat < beats; beat++) {
    memset(word, 0, sizeof word);
    if (beat == 0) {
      word[0] = order_words[0];
      word[1] = order_words[1];
      word[2] = (uint32_t)(tag & 0xFF);
      word[2] |= (uint32_t)tone << 16;
    } else {
      word[0] = rng();
      word[1] = rng();
      word[2] = rng();
      word[3] = rng();
    }
    pcd_model_coef_beat(word, beat == last_at);
  }
}

/* ============================================================================
 * Arithmetic
 * ============================================================================ */

static void test_primitives(void) {
  CHECK(pcd_round(5, 1) == 2, "round 2.5 to even");
  CHECK(pcd_round(7, 1) == 4, "round 3.5 to even");
  CHECK(pcd_round(-5, 1) == -2, "round -2.5 to even");
  CHECK(pcd_round(-7, 1) == -4, "round -3.5 to even");
  CHECK(pcd_round(-6, 2) == -2, "round -1.5 to even");
  CHECK(pcd_round(9, 2) == 2, "round 2.25 down");
  CHECK(pcd_round(11, 2) == 3, "round 2.75 up");
  CHECK(pcd_sat(40000, 16) == 32767, "sat high");
  CHECK(pcd_sat(-40000, 16) == -32768, "sat low");
  CHECK(pcd_wrap(512, 10) == -512, "wrap top");
  CHECK(pcd_wrap(-513, 10) == 511, "wrap bottom");
  CHECK(pcd_wrap(100, 10) == 100, "wrap inside");
}

/* Identity sets give x = u for every line, with or without modulo. */
static void test_identity(int lines) {
  uint32_t data[4];
  uint32_t user[2];
  uint32_t expected[4][4];
  int beats;
  int tone;
  int g;

  pcd_model_init(lines, 8);
  pcd_model_fill_done();
  pcd_model_apb_write(PCD_REG_LINE_ENABLE, 0xFFFF, 0xF);
  pcd_model_apb_write(PCD_REG_TONE_COUNT, 8, 0xF);
  beats = pcd_model_size(0);
  for (tone = 0; tone < 8; tone++) {
    for (g = 0; g < beats; g++) {
      unsigned codes = 0;
      int k;

      for (k = 0; k < 4; k++) {
        int code = 2 + (int)(rng() % 14u);

        codes |= (unsigned)code << (4 * k);
        data[k] = point(grid_point((code + 1) / 2), grid_point(code / 2));
        expected[g][k] = 4 * g + k < lines ? data[k] : 0;
      }
      make_user(user, 7, 0, 0xFFFF, tone, g, codes);
      pcd_model_data_beat(data, user, tone == 7 && g == beats - 1);
    }
    for (g = 0; g < beats; g++) {
      int last;
      int result = pcd_model_pop_beat(data, user, &last);

      CHECK(result == PCD_POP_BEAT, "identity pop");
      CHECK(memcmp(data, expected[g], sizeof data[0] * 4) == 0,
            "identity x = u, lines %d tone %d group %d", lines, tone, g);
      CHECK(pcd_bits(user, 46, 9) == 0, "identity bypass and tag clear");
    }
  }
}

/* Two lines, order (1, 0), B_10 = 1/2, P_01 = 1/4, P_10 = 0 */
static void test_two_lines(void) {
  pcd_set_t set;
  int16_t u_re[16] = {0};
  int16_t u_im[16] = {0};
  int16_t x_re[16];
  int16_t x_im[16];
  uint8_t codes[16] = {0};
  int saturated;

  pcd_model_init(2, 4);
  memset(&set, 0, sizeof set);
  set.order[0] = 1;
  set.order[1] = 0;
  set.b_re[1][0] = 16384;
  set.p_re[0][1] = 8192;
  u_re[0] = 1000;
  u_im[0] = -300;
  u_re[1] = 2001;
  u_im[1] = 7;

  /* linear: v1 = 4 u1, v0 = 4 u0 - round(v1 / 2), x0 = (v0 + v1 / 4) / 4 */
  saturated = pcd_precode(&set, u_re, u_im, codes, 0x3, 1, x_re, x_im);
  CHECK(saturated == 0, "no saturation");
  CHECK(x_re[1] == 2001 && x_im[1] == 7, "line 1 first in order keeps u");
  /* v0 = 4000 - 4002 = -2; x0 = round((-2 * 32768 + 8192 * 8004) / 131072) */
  CHECK(x_re[0] == (int16_t)pcd_round(-2 * 32768 + 8192 * 8004, 17),
        "line 0 real %d", x_re[0]);
  /* v0 im = -1200 - 14 = -1214; x0 im = round((-1214 * 32768 + 8192 * 28) / 2^17) */
  CHECK(x_im[0] == (int16_t)pcd_round(-1214 * 32768 + 8192 * 28, 17),
        "line 0 imaginary %d", x_im[0]);

  /* line 1 not effective: line 0 sees no feedback or feedforward */
  pcd_precode(&set, u_re, u_im, codes, 0x1, 1, x_re, x_im);
  CHECK(x_re[0] == 1000 && x_im[0] == -300, "lone line keeps u");
  CHECK(x_re[1] == 2001 && x_im[1] == 7, "ineffective line keeps u");

  /* modulo code 2 on line 0: v0 wraps into [-512, 512) */
  codes[0] = 2;
  u_re[0] = 96;
  u_im[0] = -96;
  u_re[1] = 1000;
  u_im[1] = 0;
  set.p_re[0][1] = 0;
  pcd_precode(&set, u_re, u_im, codes, 0x3, 0, x_re, x_im);
  /* w = 384 - 2000 = -1616 -> wrap 10 bits -> -1616 + 2048 = 432 -> x = 108 */
  CHECK(x_re[0] == 108, "modulo real %d", x_re[0]);
  CHECK(x_im[0] == -96, "modulo imaginary %d", x_im[0]);

  /* the same symbol linear saturates v to 18 bits instead */
  pcd_precode(&set, u_re, u_im, codes, 0x3, 1, x_re, x_im);
  CHECK(x_re[0] == -404, "linear real %d", x_re[0]);

  /* output saturation */
  set.p_re[0][1] = 32767;
  u_re[0] = 30000;
  u_re[1] = 30000;
  saturated = pcd_precode(&set, u_re, u_im, codes, 0x3, 1, x_re, x_im);
  CHECK(saturated >= 1, "output saturates");
}

/* Feedforward and feedback word layouts at 16 lines */
static void test_layout(void) {
  pcd_set_t set;
  int word;
  int lane;

  pcd_model_init(16, 4);
  for (word = 0; word < 60; word++) {
    for (lane = 0; lane < 4; lane++) {
      pcd_m.ff[1 * 64 + word].w[lane] = (uint32_t)(word * 4 + lane + 1);
    }
  }
  for (word = 1; word < 37; word++) {
    for (lane = 0; lane < 4; lane++) {
      pcd_m.fb[1 * 40 + word].w[lane] = (uint32_t)(word * 4 + lane + 1);
    }
  }
  pcd_decode_set(1, &set);
  CHECK(set.p_re[0][1] == 1 && set.p_re[1][0] == 2 && set.p_re[2][0] == 3 &&
            set.p_re[3][0] == 4,
        "word 0 holds P01 P10 P20 P30");
  {
    int seen[16][16];
    int i;
    int j;
    int ok = 1;

    memset(seen, 0, sizeof seen);
    for (i = 0; i < 16; i++) {
      for (j = 0; j < 16; j++) {
        if (i != j && set.p_re[i][j] == 0) {
          ok = 0;
        }
      }
    }
    CHECK(ok, "every off-diagonal P pair is loaded");
    CHECK(set.p_re[5][5] == 0, "diagonal stays empty");
  }
  /* row 1 takes word 1 lane 0, row 5 starts at word 1+1+1+1+1 = 5 */
  CHECK(set.b_re[1][0] == 5, "B10 in word 1 lane 0, %d", set.b_re[1][0]);
  CHECK(set.b_re[1][1] == 0, "lane slots at or above the row are ignored");
  CHECK(set.b_re[5][4] == 5 * 4 + 4 + 1, "B54 in word 6 lane 0");
  /* row 15 starts at word 1 + 4 x 1 + 4 x 2 + 4 x 3 + 2 x 4 = 33 */
  CHECK(set.b_re[15][14] == (33 + 3) * 4 + 2 + 1,
        "B15,14 in the last word lane 2, %d", set.b_re[15][14]);
}

/* ============================================================================
 * Framing
 * ============================================================================ */

/* A wrong group at beat position p of a 16-line symbol of 4 tones */
static void test_framing(void) {
  uint32_t data[4] = {point(64, 64), point(64, 64), point(64, 64),
                      point(64, 64)};
  uint32_t user[2];
  int position;

  for (position = 0; position < 16; position++) {
    int bypassed;
    int precoded;
    int n;
    uint32_t value;
    int mask;

    pcd_model_init(16, 4);
    pcd_model_fill_done();
    for (n = 0; n < 16; n++) {
      int tone = n / 4;
      int group = n % 4;
      int flags;

      if (n == position) {
        group = (group + 1) % 4;
      }
      make_user(user, 3, 0, 0xFFFF, tone, group, 0);
      flags = pcd_model_data_beat(data, user, n == 15);
      if (n == position) {
        CHECK(((flags & PCD_BEAT_ABORT) != 0) == (position % 4 != 0),
              "abort flag at position %d", position);
        CHECK((flags & PCD_BEAT_MALFORMED) != 0, "malformed at %d", position);
      }
    }
    pop_all(&bypassed, &precoded);
    CHECK(precoded == 4 * (position / 4), "precoded beats before tone of %d",
          position);
    CHECK(bypassed == 16 - 4 * (position / 4), "bypassed from tone of %d",
          position);
    pcd_model_apb_read(PCD_REG_SYMBOL_COUNT + 4, (int *)&value, &mask);
    CHECK(value == 1, "malformed counted once");
  }

  /* a new index at tone 0 closes the open symbol, the next is clean */
  {
    int bypassed;
    int precoded;
    int n;
    uint32_t value;
    int mask;

    pcd_model_init(16, 4);
    for (n = 0; n < 6; n++) {
      make_user(user, 3, 0, 0xFFFF, n / 4, n % 4, 0);
      pcd_model_data_beat(data, user, 0);
    }
    for (n = 0; n < 16; n++) {
      make_user(user, 4, 0, 0xFFFF, n / 4, n % 4, 0);
      pcd_model_data_beat(data, user, n == 15);
    }
    pop_all(&bypassed, &precoded);
    CHECK(bypassed == 2 && precoded == 20, "restart: %d bypassed %d precoded",
          bypassed, precoded);
    pcd_model_apb_read(PCD_REG_SYMBOL_COUNT, (int *)&value, &mask);
    CHECK(value == 2, "two symbols started");
  }

  /* a symbol that starts at tone 1 is malformed from its first beat */
  {
    int bypassed;
    int precoded;
    int n;

    pcd_model_init(8, 4);
    for (n = 0; n < 6; n++) {
      make_user(user, 9, 0, 0xFF, 1 + n / 2, n % 2, 0);
      pcd_model_data_beat(data, user, n == 5);
    }
    pop_all(&bypassed, &precoded);
    CHECK(bypassed == 6 && precoded == 0, "late start bypassed");
  }
}

/* ============================================================================
 * Packets and registers
 * ============================================================================ */

static void test_packets(void) {
  uint32_t identity[2] = {0x76543210u, 0xFEDCBA98u};
  uint32_t repeated[2] = {0x76543211u, 0xFEDCBA98u};
  uint32_t word[4];
  uint32_t value;
  int mask;

  pcd_model_init(16, 4);
  pcd_model_fill_done();

  send_packet(2, 0x5A, 97, 96, identity);
  CHECK(pcd_model_outstanding_packets() == 1, "packet accepted");
  pcd_model_image_word(PCD_RAM_FB, 2 * 40, word);
  CHECK(pcd_bits(word, 64, 8) == 0x5A, "header committed to the image");

  send_packet(2, 0x11, 50, 49, identity);
  send_packet(2, 0x12, 97, 200, identity);
  send_packet(2, 0x13, 20, 19, identity);
  send_packet(4, 0x14, 97, 96, identity);
  send_packet(3, 0x15, 97, 96, repeated);
  pcd_model_image_word(PCD_RAM_FB, 2 * 40, word);
  CHECK(pcd_bits(word, 64, 8) == 0x5A, "dropped packets move nothing");
  pcd_model_apb_read(PCD_REG_SYMBOL_COUNT + 12, (int *)&value, &mask);
  CHECK(value == 4, "four drops counted, %u", value);
  pcd_model_apb_read(PCD_REG_EVENT_STATUS, (int *)&value, &mask);
  CHECK((value & PCD_EVENT_PACKET_DROP) != 0, "drop event");

  send_packet(3, 0x21, 97, 96, identity);
  send_packet(3, 0x22, 97, 96, identity);
  pcd_model_image_word(PCD_RAM_FB, 3 * 40, word);
  CHECK(pcd_bits(word, 64, 8) == 0x22, "later packet stays");
  pcd_model_apb_read(PCD_REG_SYMBOL_COUNT + 8, (int *)&value, &mask);
  CHECK(value == 3, "three packets accepted, %u", value);
  pcd_model_apb_read(PCD_REG_SYMBOL_COUNT + 16, (int *)&value, &mask);
  CHECK(mask == 0, "commit count unknown while packets wait");
  pcd_model_commits_done();
  pcd_model_apb_read(PCD_REG_SYMBOL_COUNT + 16, (int *)&value, &mask);
  CHECK(mask == -1 && value == 3, "commit count after commits");
}

static void test_registers(void) {
  uint32_t value;
  int mask;

  pcd_model_init(8, 64);
  CHECK(pcd_model_apb_read(PCD_REG_ID, (int *)&value, &mask) == PCD_APB_OK &&
            value == PCD_ID_VALUE,
        "ID");
  pcd_model_apb_read(PCD_REG_BUILD, (int *)&value, &mask);
  CHECK(value == (8u | (64u << 8)), "BUILD 0x%08x", value);
  CHECK(pcd_model_apb_write(PCD_REG_ID, 0, 0xF) == PCD_APB_SLVERR, "RO write");
  CHECK(pcd_model_apb_write(0x100, 0, 0xF) == PCD_APB_SLVERR, "unmapped");
  CHECK(pcd_model_apb_read(0x102, (int *)&value, &mask) == PCD_APB_SLVERR,
        "unaligned");
  CHECK(pcd_model_apb_write(PCD_REG_TONE_COUNT, 0, 0xF) == PCD_APB_SLVERR,
        "tone count 0");
  CHECK(pcd_model_apb_write(PCD_REG_TONE_COUNT, 65, 0xF) == PCD_APB_SLVERR,
        "tone count above build");
  CHECK(pcd_model_apb_write(PCD_REG_TONE_COUNT, 0x120, 0x1) == PCD_APB_OK,
        "strobe merges to 0x020");
  pcd_model_apb_read(PCD_REG_TONE_COUNT, (int *)&value, &mask);
  CHECK(value == 0x20, "tone count 0x%x", value);
  CHECK(pcd_model_apb_write(PCD_REG_HOST_CMD, 1, 0x7) == PCD_APB_SLVERR,
        "host command with a strobe low");
  pcd_model_apb_write(PCD_REG_HOST_ADDR, 64 * 16, 0xF);
  CHECK(pcd_model_apb_write(PCD_REG_HOST_CMD, 1, 0xF) == PCD_APB_SLVERR,
        "host address past the RAM");
  pcd_model_apb_write(PCD_REG_HOST_ADDR, 0x80000000u | 5u, 0xF);
  CHECK(pcd_model_apb_write(PCD_REG_HOST_CMD, 1, 0xF) == PCD_APB_OK,
        "host read starts");
  CHECK(pcd_model_apb_write(PCD_REG_HOST_CMD, 1, 0xF) == PCD_APB_SLVERR,
        "host read while busy");
  pcd_model_host_done();
  pcd_model_apb_read(PCD_REG_HOST_STATUS, (int *)&value, &mask);
  CHECK(value == 2, "host done");
  pcd_model_apb_write(PCD_REG_LINE_ENABLE, 0xFFFF, 0xF);
  pcd_model_apb_read(PCD_REG_LINE_ENABLE, (int *)&value, &mask);
  CHECK(value == 0xFF, "lines above the build are reserved");
  pcd_model_apb_write(PCD_REG_EVENT_ENABLE, 0x10, 0xF);
  CHECK(pcd_model_irq() == 1, "host done raises irq");
  pcd_model_apb_write(PCD_REG_EVENT_STATUS, 0x10, 0xE);
  CHECK(pcd_model_irq() == 1, "clear with its byte disabled does nothing");
  pcd_model_apb_write(PCD_REG_EVENT_STATUS, 0x10, 0x1);
  CHECK(pcd_model_irq() == 0, "clear");
}

int main(void) {
  test_primitives();
  test_identity(16);
  test_identity(8);
  test_identity(2);
  test_two_lines();
  test_layout();
  test_framing();
  test_packets();
  test_registers();
  printf("model self-test: %d checks, %d failed\n", checks, failures);
  return failures != 0;
}
