/* ============================================================================
 * cwk_pcd_model_chan.c : channel library calls for the testbench
 * ============================================================================ */

#include <string.h>

#include "cwk_pcd_chan.h"
#include "cwk_pcd_model.h"
#include "cwk_pcd_model_int.h"

/* ============================================================================
 * State
 * ============================================================================ */

/* One channel at a time, with the packet of the last tone asked for */
static pcd_chan *pcd_channel;
static int       pcd_packet_tone = -1;
static int       pcd_packet_tag = -1;
static int       pcd_packet_beats;
static unsigned  pcd_packet_words[PCD_MAX_PKT + 8][4];

int pcd_dpi_chan_new(int num_lines, int tones, int seed, double fext_lo_db,
                     double fext_hi_db) {
  pcd_dpi_chan_free();
  pcd_channel = pcd_chan_new(num_lines, tones, (unsigned)seed, fext_lo_db,
                             fext_hi_db);
  pcd_packet_tone = -1;
  return pcd_channel != NULL;
}

void pcd_dpi_chan_free(void) {
  if (pcd_channel != NULL) {
    pcd_chan_free(pcd_channel);
    pcd_channel = NULL;
  }
}

/* ============================================================================
 * Packets, points and outputs
 * ============================================================================ */

/* Returns the packet's beat count, and its beat number beat in word */
int pcd_dpi_chan_packet(int tone, int tag, int beat, svBitVecVal *word) {
  if (tone != pcd_packet_tone || tag != pcd_packet_tag) {
    pcd_packet_beats = pcd_chan_packet(pcd_channel, tone, (unsigned)tag,
                                       pcd_packet_words);
    pcd_packet_tone = tone;
    pcd_packet_tag = tag;
  }
  memset(word, 0, PCD_WORD_U32 * sizeof(uint32_t));
  if (beat >= 0 && beat < pcd_packet_beats) {
    int k;

    for (k = 0; k < 4; k++) {
      word[k] = pcd_packet_words[beat][k];
    }
  }
  return pcd_packet_beats;
}

/* Line i in bits [32i+31:32i] of data, its code in [4i+3:4i] of codes */
void pcd_dpi_chan_points(int tone, svBitVecVal *data, svBitVecVal *codes) {
  short u_re[PCD_MAX_LINES];
  short u_im[PCD_MAX_LINES];
  unsigned char code[PCD_MAX_LINES];
  int line;

  memset(u_re, 0, sizeof u_re);
  memset(u_im, 0, sizeof u_im);
  memset(code, 0, sizeof code);
  pcd_chan_points(pcd_channel, tone, u_re, u_im, code);
  codes[0] = 0;
  codes[1] = 0;
  for (line = 0; line < PCD_MAX_LINES; line++) {
    data[line] = ((uint32_t)(uint16_t)u_im[line] << 16) |
                 (uint32_t)(uint16_t)u_re[line];
    codes[line / 8] |= (uint32_t)(code[line] & 0xFu) << (4 * (line % 8));
  }
}

void pcd_dpi_chan_receive(int tone, const svBitVecVal *data) {
  short x_re[PCD_MAX_LINES];
  short x_im[PCD_MAX_LINES];
  int line;

  for (line = 0; line < PCD_MAX_LINES; line++) {
    x_re[line] = (short)(int16_t)(data[line] & 0xFFFFu);
    x_im[line] = (short)(int16_t)(data[line] >> 16);
  }
  pcd_chan_receive(pcd_channel, tone, x_re, x_im);
}

void pcd_dpi_chan_result(double *pairs_at_45db, double *excess_db_mean,
                         double *excess_db_p95, double *excess_db_worst) {
  pcd_chan_result(pcd_channel, pairs_at_45db, excess_db_mean, excess_db_p95,
                  excess_db_worst);
}
