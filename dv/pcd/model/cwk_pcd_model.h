/* ============================================================================
 * cwk_pcd_model.h : precoder reference model, DPI-C entry points
 * ============================================================================ */

#ifndef CWK_PCD_MODEL_H
#define CWK_PCD_MODEL_H

#include <stdint.h>
#include "svdpi.h"

/* ----------------------------------------------------------------------------
 * Codes shared with the testbench
 * ------------------------------------------------------------------------- */
#define PCD_RAM_FB            0
#define PCD_RAM_FF            1

#define PCD_APB_OK            0
#define PCD_APB_SLVERR        1

#define PCD_POP_EMPTY         0
#define PCD_POP_BEAT          1
#define PCD_POP_UNRESOLVED    (-1)

#define PCD_BEAT_START        0x1
#define PCD_BEAT_ABORT        0x2
#define PCD_BEAT_SYMBOL       0x4
#define PCD_BEAT_MALFORMED    0x8

#define PCD_PKT_MORE          0
#define PCD_PKT_ACCEPTED      1
#define PCD_PKT_DROPPED       2

/* ----------------------------------------------------------------------------
 * Set-up, reset and memories
 * ------------------------------------------------------------------------- */
void pcd_model_init(int num_lines, int max_tones);
void pcd_model_reset(void);
void pcd_model_fill_done(void);
int  pcd_model_size(int what);
int  pcd_model_image_word(int ram, int addr, svBitVecVal *word);

/* ----------------------------------------------------------------------------
 * Streams
 * ------------------------------------------------------------------------- */
int  pcd_model_data_beat(const svBitVecVal *data, const svBitVecVal *tuser,
                         int tlast);
int  pcd_model_started_tone(void);
int  pcd_model_started_tag(void);
int  pcd_model_header_read(int tone);
int  pcd_model_coef_beat(const svBitVecVal *word, int tlast);
int  pcd_model_pop_beat(svBitVecVal *data, svBitVecVal *tuser, int *tlast);
int  pcd_model_pending_beats(void);
int  pcd_model_outstanding_packets(void);
void pcd_model_commits_done(void);

/* ----------------------------------------------------------------------------
 * Registers
 * ------------------------------------------------------------------------- */
int  pcd_model_apb_write(int addr, int data, int strb);
int  pcd_model_apb_read(int addr, int *data, int *mask);
int  pcd_model_irq(void);
void pcd_model_host_done(void);

/* ----------------------------------------------------------------------------
 * Diagnostics
 * ------------------------------------------------------------------------- */
int         pcd_model_error_count(void);
const char *pcd_model_last_error(void);

/* ----------------------------------------------------------------------------
 * Double-precision channel, through the channel library
 * ------------------------------------------------------------------------- */
int  pcd_dpi_chan_new(int num_lines, int tones, int seed, double fext_lo_db,
                      double fext_hi_db);
void pcd_dpi_chan_free(void);
int  pcd_dpi_chan_packet(int tone, int tag, int beat, svBitVecVal *word);
void pcd_dpi_chan_points(int tone, svBitVecVal *data, svBitVecVal *codes);
void pcd_dpi_chan_receive(int tone, const svBitVecVal *data);
void pcd_dpi_chan_result(double *pairs_at_45db, double *excess_db_mean,
                         double *excess_db_p95, double *excess_db_worst);

#endif
