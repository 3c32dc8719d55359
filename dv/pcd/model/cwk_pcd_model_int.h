/* ============================================================================
 * cwk_pcd_model_int.h : precoder reference model state
 * ============================================================================ */

#ifndef CWK_PCD_MODEL_INT_H
#define CWK_PCD_MODEL_INT_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Sizes
 * ------------------------------------------------------------------------- */
#define PCD_MAX_LINES     16
#define PCD_LANES         4
#define PCD_MAX_BEATS     4
#define PCD_MAX_WB        37
#define PCD_MAX_WP        60
#define PCD_MAX_PKT       (PCD_MAX_WB + PCD_MAX_WP)
#define PCD_WORD_U32      4

#define PCD_SAMPLE_W      16
#define PCD_V_W           18
#define PCD_COEF_FRAC     15
#define PCD_MOD_BASE      8

/* register offsets */
#define PCD_REG_ID              0x000u
#define PCD_REG_BUILD           0x004u
#define PCD_REG_CTRL            0x008u
#define PCD_REG_COUNTER_CLEAR   0x00Cu
#define PCD_REG_TONE_COUNT      0x010u
#define PCD_REG_STATUS          0x014u
#define PCD_REG_TONE_COUNT_CUR  0x018u
#define PCD_REG_LINE_ENABLE     0x01Cu
#define PCD_REG_LINE_EFFECTIVE  0x020u
#define PCD_REG_EVENT_STATUS    0x040u
#define PCD_REG_EVENT_ENABLE    0x044u
#define PCD_REG_HOST_ADDR       0x060u
#define PCD_REG_HOST_CMD        0x064u
#define PCD_REG_HOST_STATUS     0x068u
#define PCD_REG_HOST_RDATA0     0x080u
#define PCD_REG_SYMBOL_COUNT    0x0A0u
#define PCD_REG_CYCLE_COUNT     0x0C0u

#define PCD_ID_VALUE            0x50434431u

/* events */
#define PCD_EVENT_MALFORMED     0x01u
#define PCD_EVENT_PACKET_DROP   0x02u
#define PCD_EVENT_OUTPUT_SAT    0x04u
#define PCD_EVENT_FILL_DONE     0x08u
#define PCD_EVENT_HOST_DONE     0x10u
#define PCD_EVENT_MASK          0x1Fu

/* counters, in register order from SYMBOL_COUNT */
enum {
  PCD_CNT_SYMBOL = 0,
  PCD_CNT_MALFORMED,
  PCD_CNT_PACKET,
  PCD_CNT_DROP,
  PCD_CNT_COMMIT,
  PCD_CNT_SAT,
  PCD_CNT_FF_BUSY,
  PCD_CNT_FB_BUSY,
  PCD_CNT_CYCLE,
  PCD_NUM_COUNTERS
};

/* ----------------------------------------------------------------------------
 * Records
 * ------------------------------------------------------------------------- */
typedef struct {
  uint32_t w[PCD_WORD_U32];
} pcd_word_t;

/* one expected egress beat */
typedef struct {
  uint32_t data[PCD_WORD_U32];
  uint32_t user[2];
  int      last;
  int      resolved;
} pcd_out_t;

/* decoded input sideband */
typedef struct {
  uint32_t symbol;
  int      sync;
  uint32_t line_valid;
  int      tone;
  int      group;
  uint32_t codes;
} pcd_fields_t;

/* coefficient set of one tone, decoded */
typedef struct {
  int     order[PCD_MAX_LINES];
  int     tag;
  int     scale_b;
  int     scale_p;
  int32_t b_re[PCD_MAX_LINES][PCD_MAX_LINES];
  int32_t b_im[PCD_MAX_LINES][PCD_MAX_LINES];
  int32_t p_re[PCD_MAX_LINES][PCD_MAX_LINES];
  int32_t p_im[PCD_MAX_LINES][PCD_MAX_LINES];
} pcd_set_t;

typedef struct {
  /* build */
  int num_lines;
  int max_tones;
  int beats;
  int wb;
  int sb;
  int wp;
  int sp;
  int pkt_beats;

  /* memory image as committed */
  pcd_word_t *fb;
  pcd_word_t *ff;

  /* registers */
  uint32_t ctrl;
  uint32_t tone_count;
  uint32_t tone_count_cur;
  uint32_t line_enable;
  uint32_t line_effective;
  uint32_t event_status;
  uint32_t event_enable;
  uint32_t host_addr;
  int      host_busy;
  int      host_done;
  uint32_t host_rdata[PCD_WORD_U32];
  int      host_rdata_known;
  uint32_t counters[PCD_NUM_COUNTERS];
  int      fill_busy;

  /* symbol */
  int      in_symbol;
  int      in_error;
  uint32_t sym_index;
  int      sym_sync;
  uint32_t sym_line_valid;
  int      sym_tones;
  int      sym_linear;
  uint32_t sym_effective;
  int      exp_tone;
  int      exp_group;

  /* tone in progress */
  int       tone_fill;
  int       tone_number;
  size_t    tone_first_out;
  pcd_set_t tone_set;
  uint32_t  tone_data[PCD_MAX_BEATS][PCD_WORD_U32];
  uint32_t  tone_codes[PCD_MAX_BEATS];
  int       started_tone;
  int       started_tag;
  int       set_deferred;

  /* expected egress beats */
  pcd_out_t *out;
  size_t     out_head;
  size_t     out_tail;
  size_t     out_size;

  /* coefficient packet intake */
  int        pkt_beat;
  int        pkt_bad;
  pcd_word_t pkt[PCD_MAX_PKT];
  int        outstanding;

  /* diagnostics */
  int  errors;
  char last_error[256];
} pcd_model_t;

extern pcd_model_t pcd_m;

/* ----------------------------------------------------------------------------
 * Internal calls
 * ------------------------------------------------------------------------- */
void     pcd_error(const char *format, ...);
void     pcd_regs_reset(void);
uint32_t pcd_bits(const uint32_t *vector, int low, int width);
void     pcd_identity_word(int ram, int tone, int word, uint32_t *out);
void     pcd_decode_set(int tone, pcd_set_t *set);
int      pcd_precode(const pcd_set_t *set, const int16_t *u_re,
                     const int16_t *u_im, const uint8_t *codes,
                     uint32_t effective, int linear, int16_t *x_re,
                     int16_t *x_im);
int64_t  pcd_round(int64_t value, int shift);
int64_t  pcd_sat(int64_t value, int width);
int64_t  pcd_wrap(int64_t value, int width);

#endif
