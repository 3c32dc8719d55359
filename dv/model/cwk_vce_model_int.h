/* ============================================================================
 * cwk_vce_model_int.h : reference model state and internal calls
 * ============================================================================ */

#ifndef CWK_VCE_MODEL_INT_H
#define CWK_VCE_MODEL_INT_H

#include <stddef.h>
#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Sizes and formats
 * ---------------------------------------------------------------------------- */
#define CWK_LINES           16
#define CWK_LANES           4
#define CWK_WORD_U32        4
#define CWK_TUSER_U32       2
#define CWK_IMAGES          4
#define CWK_TONES_PER_SCALE 16
#define CWK_SCALE_GROUPS    128
#define CWK_BATCH_PASSES    48

/* Register map, field values and reset values */
#include "../../sw/cwk_vce_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CWK_STATS_STEP (CWK_VCE_LINE_STATS(1) - CWK_VCE_LINE_STATS(0))

/* Cycles from a refused LINE_CMD access phase to the cycle that raises
   CMD_ERROR, whose bit a read set up in the next cycle returns */
#define CWK_CMD_ERROR_RAISE 2

/* Cycles after a fold boundary in which the fold can still be starting, so
   LINE_FOLD may still show the line it takes */
#define CWK_FOLD_START_WINDOW 5

/* Cycles after a pass's last commit write in which EPOCH, PASS_COUNT, the
   pass status bit and the EPOCH event are not checked, because the interface
   specification does not place the counter step to the cycle */
#define CWK_PASS_END_SETTLE 8

/* ----------------------------------------------------------------------------
 * Readings of the specification where it leaves a case open
 * ----------------------------------------------------------------------------
 * Each value is the reading the model takes; 1 selects the first wording. */

/* A JOIN that is pending but not yet at its boundary does not count as a
   running batch, so a second JOIN before that boundary joins the same batch
   and a REJOIN beside it is legal. */
#define CWK_OPEN_PENDING_JOIN_IS_BATCH      0

/* LEAVE is legal for a JOINING line, which goes to IDLE and to the clear set
   (Join Batches and Row Clears), although the command table lists ACTIVE. */
#define CWK_OPEN_LEAVE_FROM_JOINING         1

/* A JOINING line found collapsed goes to IDLE without LEAVE_DISORDER, which
   the event table gives for ACTIVE lines only. */
#define CWK_OPEN_DISORDER_EVENT_FOR_JOINING 0

/* Without the joining estimator, a JOIN's lines becoming ACTIVE after their
   clear raise JOIN_DONE as a batch does. */
#define CWK_OPEN_JOIN_DONE_WITHOUT_ESTIMATOR 1

/* A line waiting in the clear set shows no LINE_PENDING bit. */
#define CWK_OPEN_CLEAR_SET_IS_PENDING       0

/* FEQ tracking moves the taps whether FEQ_EN is set or not. */
#define CWK_OPEN_FEQ_TRACK_NEEDS_FEQ_EN     0

/* At a boundary the pending commands act before a finished batch or a
   cleared JOIN becomes ACTIVE, so a LEAVE checked against JOINING sends the
   line to IDLE. */
#define CWK_OPEN_COMMANDS_BEFORE_ACTIVATION 1

/* A pass that a nonempty clear set starts without an accepted row counts
   towards the pass limit of a running batch like any other pass of a
   well-formed sync symbol with a line still JOINING at its end. */
#define CWK_OPEN_CLEAR_PASS_COUNTS_IN_BATCH 1

/* JOIN is accepted as Join Batches and Row Clears specifies. The release
   of the design without join batches refuses every JOIN with CMD_ERROR, so
   the model starts refusing and a run that has them sets this with
   cwk_model_set_join_built. */
#define CWK_MODEL_JOIN_BUILT                1

/* ----------------------------------------------------------------------------
 * Expected egress beats
 * ---------------------------------------------------------------------------- */
typedef struct {
  uint32_t data[CWK_WORD_U32];
  uint32_t tuser[CWK_TUSER_U32];
  int      tlast;
  int      bypass;
  int      epoch_lo;       /* unbounded epoch in force at the tone's check */
  int      may_next;       /* epoch_lo + 1 is legal too */
  int      pass_tones;     /* tones of the pending pass */
  int      tone;
  int      group;
  int      first_of_tone;
  int      last_of_tone;
  unsigned sym;            /* serial of the symbol */
  uint64_t seq;            /* order of the record in the queue */
  uint16_t effective;
  int      feq_en;
  int      scale;
  int16_t  x_re[CWK_LINES];
  int16_t  x_im[CWK_LINES];
} cwk_rec_t;

/* Symbol context, alive until its last expected beat has left */
typedef struct {
  unsigned serial;
  int      used;
  int      symbol;
  int      sync;
  int      overrun;
  int      malformed;
  int      ended;
  int      records_left;
  int      tone_count;
  uint16_t effective;
  uint16_t joining;
  int      batch;
  int      walsh;
  int      epoch;            /* unbounded epoch at the boundary */
  /* pilot and clip settings at the boundary */
  uint32_t pilot_seed;
  int      pilot_shift;
  int      clip;
  uint32_t lfsr;
  int      lfsr_tone;
  int      q_re;
  int      q_im;
  /* pass settings at the symbol end */
  uint32_t step_exp[CWK_LINES];
  int      batch_shift;
  int      leak_shift;
  int      clip_track;
  int      feq_mu_shift;
  uint8_t  scales[CWK_SCALE_GROUPS];
  /* sums of the error former */
  uint64_t energy[CWK_LINES];
  uint64_t power[CWK_LINES];
  int      formed_at_push;   /* error former ran as the tones were pushed */
  uint16_t accepted;
  /* collapse counts: under every legal tag, then under the tags seen */
  uint32_t collapse_thresh;
  uint16_t collapse_counted;
  uint16_t collapse_found;
  int      collapse_low[CWK_LINES];
  int      collapse_seen[CWK_LINES];
} cwk_sym_t;

typedef struct {
  int       epoch;            /* unbounded epoch, -1 when free */
  uint32_t *coef;
  uint32_t *tap;              /* region 0 only */
} cwk_image_t;

/* ----------------------------------------------------------------------------
 * Model state
 * ---------------------------------------------------------------------------- */
typedef struct {
  /* build */
  int num_lines;
  int max_tones;
  int join_en;
  int join_built;              /* JOIN accepted at all */
  int feq_track_en;
  int seed;
  int beats_per_tone;          /* G */
  int coef_words;              /* W */
  int coef_stride;             /* S */
  int coef_depth;
  int tap_depth;
  uint16_t line_mask_all;
  int pair_word[CWK_LINES][CWK_LINES];

  /* RAM images */
  cwk_image_t images[CWK_IMAGES];
  uint32_t   *error_buf;       /* tap RAM region 1 */

  /* registers */
  uint32_t ctrl;
  uint32_t tone_count;
  uint32_t tone_count_cur;
  uint32_t tone_count_use;     /* applied at the last boundary */
  uint32_t sync_log2;
  uint32_t pilot_shift;
  uint32_t pilot_seed;
  uint32_t event_status;
  uint32_t event_enable;
  uint32_t host_addr;
  uint32_t host_wdata[CWK_WORD_U32];
  uint32_t host_rdata[CWK_WORD_U32];
  int      host_done_bit;
  uint32_t step_exp[CWK_LANES];
  uint32_t update_ctrl;
  uint32_t clip_track;
  uint32_t clip_join;
  uint32_t gate;
  uint32_t collapse_thresh;
  uint32_t tone_scale[CWK_SCALE_GROUPS / 8];

  /* counters */
  uint32_t symbol_count;
  uint32_t malformed_count;
  uint32_t overrun_count;
  uint32_t pass_count;
  uint32_t sat_count;
  uint32_t lane_cycles;

  /* line statistics */
  uint32_t energy_last[CWK_LINES];
  uint64_t energy_full[CWK_LINES];
  uint32_t accepted_count[CWK_LINES];
  uint32_t power_est[CWK_LINES];
  int      power_valid[CWK_LINES];
  uint32_t gated_count[CWK_LINES];
  uint32_t collapse_count[CWK_LINES];

  /* impulse gate, averages in 1/32 log2 steps */
  int      gate_avg[CWK_LINES];
  uint64_t gate_seed_min[CWK_LINES];
  int      gate_seed_count[CWK_LINES];
  int      gate_seeded[CWK_LINES];
  int      gate_run[CWK_LINES];
  int      gate_prev_valid;
  uint16_t gate_prev_effective;
  uint16_t gate_prev_joining;

  /* lines found collapsed whose symbol has not yet left */
  uint16_t collapse_pending;

  /* lines */
  int      line_state[CWK_LINES];
  uint16_t line_mask;
  uint16_t effective;
  int      pend_state_op[CWK_LINES];  /* -1 none */
  int      pend_mask_op[CWK_LINES];   /* -1 none */

  /* join batch, Walsh records and row clears */
  uint16_t join_record[CWK_LINES];
  uint16_t clear_set;          /* rows and columns the next pass zeroes */
  uint16_t clear_join;         /* of those, lines a JOIN makes ACTIVE */
  uint16_t pass_clear;         /* lines the pending pass zeroes */
  int      pass_completes;     /* the pending pass completes the batch */
  int      batch_passes;       /* record-updating passes of the batch */
  int      join_last_tones;    /* tones of the last adding pass, 0 if none */
  int      join_fill_seen;     /* a zero fill ran since that pass started */
  uint16_t activate_next;      /* lines ACTIVE at the next boundary */
  int      batch_done;         /* the batch is ACTIVE at the next boundary */
  int      batch_flag;         /* formed at the last boundary, for STATUS */

  /* leave fold */
  uint16_t fold_set;
  int      fold_line;          /* line the pending pass folds, -1 if none */
  uint16_t fold_active;        /* set A latched by that pass */
  uint16_t fold_taken;         /* line the last fold boundary took */
  unsigned fold_taken_sym;     /* serial of that boundary's symbol */
  int64_t  fold_taken_until;   /* last cycle LINE_FOLD may still show it */

  /* epochs and passes */
  int epoch;                   /* unbounded */
  int pass_pending;
  int pass_tones;
  /* coefficient RAM port: the last write seen, and the cycle a pass ended */
  int      port_coef_valid;
  uint32_t port_coef_addr;
  int64_t  port_coef_cycle;
  int64_t  pass_end_cycle;
  int mark_epoch;
  int mark_tone;
  int pop_tone_tag;

  /* timing confirmations */
  int fill_unconfirmed;
  uint32_t fill_from;
  uint32_t fill_target;
  int host_unconfirmed;
  int host_rdata_unsure;
  uint32_t event_sticky_unsure;
  /* Cycle count from cwk_model_clock, and the cycles of the last refusal
     that raised CMD_ERROR from clear: raised and first readable */
  int      clocked;
  int64_t  cycle;
  int64_t  cmd_error_raise;
  int64_t  cmd_error_shown;
  int pass_count_unsure;
  int sat_count_unsure;
  int held_write;
  uint32_t held_addr;
  uint32_t held_data;
  uint32_t held_strb;

  /* ingress */
  int      in_symbol;
  int      in_error;
  unsigned cur_sym;
  int      cur_symbol_index;
  int      cur_sync;
  uint16_t cur_line_valid;
  int      exp_tone;
  int      exp_group;
  int      sym_tone_count;
  uint32_t sym_sync_log2;      /* SYNC_LOG2 at the first beat's acceptance */
  int      sym_feq_en;
  uint16_t sym_effective;
  int      tone_fill;
  uint32_t tone_data[4][CWK_WORD_U32];
  uint32_t tone_tuser[4][CWK_TUSER_U32];
  int      tone_tlast[4];
  int      tone_epoch_lo;
  int      tone_may_next;
  int      tone_pass_tones;

  /* expected beats */
  cwk_rec_t *queue;
  size_t     queue_cap;
  size_t     queue_head;
  size_t     queue_count;
  uint64_t   queue_seq;        /* sequence number of the next record */
  /* A host RAM write held until the beats of its tone that were pushed
     before it have left, applied after the pop of record apply_seq - 1 */
  int        host_held;
  int        host_held_ram;
  uint32_t   host_held_addr;
  uint32_t   host_held_word[CWK_WORD_U32];
  uint64_t   host_held_seq;

  /* symbol contexts */
  cwk_sym_t *syms;
  size_t     sym_cap;
  unsigned   next_sym;

  /* errors */
  int  error_count;
  char last_error[256];
} cwk_model_t;

extern cwk_model_t cwk_m;

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ---------------------------------------------------------------------------- */
int64_t cwk_floor_shift(int64_t value, int shift);
int64_t cwk_round(int64_t value, int shift);
int64_t cwk_sat(int64_t value, int width, int *clamped);
int64_t cwk_clip(int64_t value, int64_t level);
int     cwk_lead(uint32_t value);
int     cwk_walsh(int line, int index);
int64_t cwk_sext(uint32_t value, int width);

/* ----------------------------------------------------------------------------
 * Core calls
 * ---------------------------------------------------------------------------- */
void cwk_core_init(int num_lines, int max_tones, int join_en,
                   int feq_track_en, int seed);
void cwk_core_reset(void);
void cwk_core_init_word(int ram, int addr, uint32_t *word);
void cwk_core_ram_write(int ram, int addr, const uint32_t *word);
int  cwk_core_ram_read(int ram, int addr, int epoch, uint32_t *word);
int  cwk_core_push(const uint32_t *data, const uint32_t *tuser, int tlast);
int  cwk_core_pop(int epoch_seen, uint32_t *data, uint32_t *tuser,
                  int *tlast);
int  cwk_core_apb_write(uint32_t addr, uint32_t data, uint32_t strb);
void cwk_core_apb_write_outcome(int pslverr_seen);
int  cwk_core_apb_read(uint32_t addr, uint32_t *data, uint32_t *mask);
int  cwk_core_irq(void);
int  cwk_core_pass_done(void);
void cwk_core_port_write(int ram, uint32_t addr, const uint32_t *word);
int  cwk_pass_settling(void);
void cwk_core_zero_fill_done(void);
void cwk_core_host_done(void);
void cwk_core_clock(void);
void cwk_host_write_held(int ram, uint32_t addr, const uint32_t *word);
void cwk_host_release(uint64_t popped_seq);
void cwk_core_error(const char *format, ...);

/* Shared between the units of the model */
cwk_image_t *cwk_image(int epoch);
cwk_image_t *cwk_image_new(int epoch, int base);
cwk_sym_t   *cwk_sym(unsigned serial);
void         cwk_boundary_commands(void);
int          cwk_batch_runs(void);
void         cwk_line_departs(int line);
void         cwk_apply_host_write(int ram, uint32_t addr, const uint32_t *word);
void         cwk_zero_fill(uint32_t from, uint32_t to);
int          cwk_queue_has_sync(void);
int          cwk_queue_has_cancelled(void);
uint32_t     cwk_tone_scale(int tone);

/* Error former, monitor and update pass */
void cwk_sync_tone(cwk_sym_t *sym, int tone, int group,
                   const int32_t *y_re, const int32_t *y_im);
void cwk_symbol_pushed(cwk_sym_t *sym);
void cwk_symbol_end(cwk_sym_t *sym);
int  cwk_gate_log(uint64_t energy);
void cwk_gate_reset(void);
int  cwk_cancel_beat(const cwk_rec_t *rec, int epoch, int32_t *y_re,
                     int32_t *y_im, uint32_t *data);
void cwk_pass_run(cwk_sym_t *sym, uint16_t accepted);
void cwk_pass_start(cwk_sym_t *sym, uint16_t accepted);
void cwk_fold_boundary(cwk_sym_t *sym);
void cwk_fold_egress(unsigned serial);
void cwk_line_frozen(int line);
void cwk_lfsr_pilot(uint32_t *state, int *q_re, int *q_im);

/* Tap and coefficient fields */
void cwk_word_get(const uint32_t *word, int lane, int *re, int *im);
void cwk_word_set(uint32_t *word, int lane, int re, int im);

#ifdef __cplusplus
}
#endif

#endif
