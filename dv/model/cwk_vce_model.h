/* ============================================================================
 * cwk_vce_model.h : reference model DPI interface
 * ============================================================================ */

#ifndef CWK_VCE_MODEL_H
#define CWK_VCE_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Words
 * ----------------------------------------------------------------------------
 * A 128-bit RAM word or beat is svBitVecVal[4], bits [31:0] in element 0.
 * Ingress TUSER (46 bits) and egress TUSER (55 bits) are svBitVecVal[2].
 * RAM numbers: 0 is the coefficient RAM, 1 the tap RAM (both regions). */

#define CWK_MODEL_RAM_COEF 0
#define CWK_MODEL_RAM_TAP  1

/* Return values of the register calls */
#define CWK_MODEL_OK        0
#define CWK_MODEL_SLVERR    1
#define CWK_MODEL_UNCHECKED 2

/* Return values of cwk_model_pop_beat */
#define CWK_MODEL_POP_EMPTY   0
#define CWK_MODEL_POP_BEAT    1
#define CWK_MODEL_POP_BAD_TAG (-1)

/* ----------------------------------------------------------------------------
 * Set-up and reset
 * ----------------------------------------------------------------------------
 * cwk_model_init sizes the model and resets it. Both RAM images start with
 * a pseudo-random pattern that is a pure function of (seed, ram, address),
 * never zero-filled, so the testbench RAMs must start with the words that
 * cwk_model_ram_init_word returns. cwk_model_reset is the block reset: the
 * registers, lines, epoch and expected beats are cleared, the RAMs are kept. */

void cwk_model_init(int num_lines, int max_tones, int join_en,
                    int feq_track_en, int seed);
void cwk_model_reset(void);

/* Whether JOIN is accepted (join batches and row clears built), 0 after
   cwk_model_init for this release, which refuses every JOIN. Kept across
   cwk_model_reset. */
void cwk_model_set_join_built(int built);
void cwk_model_ram_init_word(int ram, int addr, svBitVecVal *word);

/* ----------------------------------------------------------------------------
 * APB
 * ----------------------------------------------------------------------------
 * cwk_model_apb_write returns the expected PSLVERR and applies the write in
 * model time. It returns CWK_MODEL_UNCHECKED when the outcome depends on the
 * design's timing (HOST_CMD while the last host access is not yet known to
 * be done, TONE_COUNT while a zero fill is not yet known to be done). The
 * write is then held, and the testbench must call
 * cwk_model_apb_write_outcome with the PSLVERR it saw before its next
 * register write.
 *
 * cwk_model_apb_read returns the expected PSLVERR and data, or
 * CWK_MODEL_UNCHECKED when some bits depend on timing. The _mask form also
 * gives the bits that may be compared (all ones when checkable). */

int  cwk_model_apb_write(int addr, int data, int strb);
void cwk_model_apb_write_outcome(int pslverr_seen);
int  cwk_model_apb_read(int addr, int *data);
int  cwk_model_apb_read_mask(int addr, int *data, int *mask);

/* Expected irq level, or -1 while an enabled event bit is not checkable */
int  cwk_model_irq(void);

/* ----------------------------------------------------------------------------
 * RAM backdoor
 * ----------------------------------------------------------------------------
 * A write goes to every coefficient and tap image the model holds, as a
 * host write that stays. A read returns the image of the current epoch E. */

void cwk_model_ram_write(int ram, int addr, const svBitVecVal *word);
void cwk_model_ram_read(int ram, int addr, svBitVecVal *word);

/* Image of epoch E+1 while a pass is pending; returns 0 if none exists */
int  cwk_model_ram_read_next(int ram, int addr, svBitVecVal *word);

/* ----------------------------------------------------------------------------
 * Streams
 * ----------------------------------------------------------------------------
 * cwk_model_push_beat takes every accepted ingress beat in order, at its
 * acceptance. Framing, symbol boundaries and the line commands are decided
 * here. A symbol boundary in the model is the push of a symbol's first beat,
 * which the design reaches a few cycles later, so a test writes LINE_CMD,
 * CTRL and TONE_COUNT only while no symbol's first beat is between
 * acceptance and its boundary (while the ingress is idle, say). SYNC_PERIOD
 * is taken at the first beat's acceptance in the design too, so a write
 * reaches the model before the push of a first beat accepted after its
 * access phase, and after the push of one accepted in that cycle.
 * Host writes to coefficients or taps are applied at once in model time.
 * A test makes them while the tones concerned are not in use by effective
 * lines or by a pending pass.
 *
 * cwk_model_pop_beat takes the epoch tag seen on the egress beat and gives
 * the expected beat. Outputs, the error former, the monitor and the update
 * pass run here, in stream order, with the coefficients and taps of the tag
 * seen. A tag is legal when it is the E in force when the tone was pushed,
 * or E+1 when a pass was pending then, and every beat of a tone has the same
 * tag. Within one pass, once tone t has left with E+1, every later tone at
 * or below t must carry E+1 too. Tones of a sync symbol that did not
 * overrun must carry E. On an illegal tag the call returns
 * CWK_MODEL_POP_BAD_TAG and the beat computed with the lowest legal tag. */

int  cwk_model_push_beat(const svBitVecVal *data, const svBitVecVal *tuser,
                         int tlast);
int  cwk_model_pop_beat(int epoch_seen, svBitVecVal *data,
                        svBitVecVal *tuser, int *tlast);
int  cwk_model_pending_beats(void);

/* ----------------------------------------------------------------------------
 * Timing reports from the testbench
 * ----------------------------------------------------------------------------
 * A pass is pending from the push of the last beat of a sync symbol that
 * starts one, or of the first beat of a symbol whose boundary starts a fold
 * pass, until it ends. The testbench reports every write of the block's
 * coefficient RAM port with cwk_model_ram_port_write in the cycle it is
 * made, after the ingress beat accepted in that cycle. A pass ends with its
 * last commit write, word W-1 of tone N-1 in the cycle after word W-2, and
 * the model then steps E, PASS_COUNT and the EPOCH event. Without the RAM
 * port (the model's own self-test) cwk_model_pass_done ends the pending
 * pass, and returns -1 when none was pending.
 *
 * Sync overrun: a sync symbol overruns when its first beat is pushed while a
 * pass is pending, which is the rule of the interface specification: the
 * last commit write of an earlier pass comes in or after the acceptance
 * cycle of the first beat, or that pass has not yet started.
 *
 * A join batch, or a JOIN without the joining estimator, becomes ACTIVE at
 * the first boundary pushed after the end of the pass that completed or
 * cleared it.
 *
 * Fold pass: at a fold boundary (symbol index modulo the sync period a
 * nonzero multiple of 8 and at most the period less 8), after its commands,
 * the model takes the lowest line of the fold set when no pass is pending.
 * The set A holds the other lines that are ACTIVE or FROZEN. With fewer
 * than two lines in A the line only leaves the fold set. Otherwise a fold
 * pass starts. Its tones carry E or E+1 as those of any pass, and it ends
 * as any pass does. A fold pass still pending at the next sync symbol makes
 * it overrun. JOIN and REJOIN of the folded line are refused until the pass
 * ends, so a test writes them only after that. A test writes TONE_SCALE only
 * while no pass is pending, because the model applies the scales of the
 * pass start. cwk_model_fold_line gives the line of the pending fold pass
 * (-1 when the pending pass is no fold) and cwk_model_fold_active the set A
 * it latched, which the testbench passes to cwk_chan_dbl_fold.
 *
 * cwk_model_clock is called once in every cycle, between clock edges. Once
 * it has been called, a refused LINE_CMD raises CMD_ERROR in the cycle two
 * after its access phase, as the interface specification places it, so a
 * read of EVENT_STATUS shows the bit only when set up after that cycle and a
 * clear with its access phase up to that cycle leaves it set. Without it
 * the bit is set at the write.
 *
 * cwk_model_zero_fill_done is called when STATUS shows the zero fill ended,
 * cwk_model_host_done when HOST_STATUS shows the access done. Until then the
 * bits that depend on them are not checkable, and the new tone count is not
 * applied at a boundary.
 *
 * After a reset in mid-pass the RAMs hold a mix of two epochs, so the
 * testbench copies the words it relies on into the model with
 * cwk_model_ram_write, or rewrites them through the host. */

int  cwk_model_pass_pending(void);
int  cwk_model_pass_done(void);
void cwk_model_clock(void);
void cwk_model_ram_port_write(int ram, int addr, const svBitVecVal *word);
void cwk_model_zero_fill_done(void);
void cwk_model_host_done(void);

/* ----------------------------------------------------------------------------
 * Report accessors
 * ----------------------------------------------------------------------------
 * cwk_model_lane_cycles counts the lane cycles of every beat sent to the
 * lanes (4G-1 a beat), for the lane busy figure once egress has drained.
 * cwk_model_error_count counts illegal tags and misuse of this interface,
 * and cwk_model_last_error describes the latest. */

int         cwk_model_epoch(void);
int         cwk_model_effective(void);
int         cwk_model_line_state(int line);
int         cwk_model_lane_cycles(void);

/* Walsh record of a row, the clear set, whether a join batch runs, and
   the passes of the batch that updated the records */
int         cwk_model_join_record(int line);
int         cwk_model_clear_set(void);
int         cwk_model_fold_set(void);
int         cwk_model_fold_line(void);
int         cwk_model_fold_active(void);
int         cwk_model_batch_runs(void);
int         cwk_model_batch_passes(void);

/* Error energy E_i of the last well-formed sync symbol, all 48 bits */
double      cwk_model_error_energy(int line);
int         cwk_model_error_count(void);
const char *cwk_model_last_error(void);

/* ----------------------------------------------------------------------------
 * Channel generator
 * ----------------------------------------------------------------------------
 * A synthetic channel in double precision. Each line has a direct path whose
 * loss rises over the band, and every other line couples into it at a level
 * between fext_db_min and fext_db_max relative to its own direct signal,
 * with random phase, both smooth over tones. Data symbols carry 4-QAM (or
 * QAM-16) with parts up to signal_amplitude. Sync symbols carry the pilots
 * A w_j(k) q(t) of the settings given to cwk_chan_set_pilot (or taken from
 * the model by cwk_chan_dbl_config_from_model). Noise is complex Gaussian at
 * noise_db relative to 2 x signal_amplitude^2, measured after the FEQ.
 * Samples, noise and impulses are pure functions of the seed, the 16-bit
 * symbol index, the tone and the line, so a beat can be fetched again.
 *
 * cwk_chan_beat returns the number of parts clamped to 16 bits.
 * cwk_chan_tap is the FEQ tap that gives unit gain on a line once the
 * crosstalk is cancelled, (H^-1)_ii, which is the inverse of the direct gain
 * to within the square of the couplings, in the tap format. After
 * cwk_chan_set_direct_taps(1) it is the inverse of the direct gain itself,
 * 1 / H_ii, which is what software can load before a join, and the ideal
 * coefficients and the double-precision run's taps follow it.
 * cwk_chan_ideal_coef is the coefficient word, at the given group scale,
 * that cancels the crosstalk exactly in the domain of the quantized taps
 * (zero forcing of diag(F) H, normalized to a unit diagonal).
 * cwk_chan_first_order_coef is the first-order estimate of that
 * coefficient, -fraction G_ij for i != j with G = diag(F) H in the same
 * domain, rounded to nearest at the given group scale. It leaves the
 * products of two couplings uncancelled, so with two lines and the taps of
 * cwk_chan_set_direct_taps(1) it cancels all but 1 - fraction of the
 * coupling.
 *
 * Impulses hit a sync symbol on a line of line_mask with probability
 * fraction, as Gaussian noise on every tone at level_db relative to
 * 2 x signal_amplitude^2 after the FEQ, the reference of
 * cwk_chan_dbl_energy_db. An impulse 20 dB above the error floor is thus
 * cwk_chan_dbl_energy_db of a converged clean run plus 20.
 * cwk_chan_set_silent stops lines sending (a line that leaves in disorder). */

void   cwk_chan_init(int seed, int num_lines, int tones, double fext_db_min,
                     double fext_db_max, double noise_db,
                     double signal_amplitude);
void   cwk_chan_set_pilot(int pilot_seed, int pilot_shift, int sync_log2);
void   cwk_chan_set_qam(int bits_per_symbol);
void   cwk_chan_set_direct_taps(int direct);
void   cwk_chan_set_silent(int line_mask);
void   cwk_chan_set_impulse(int line_mask, double fraction, double level_db);
int    cwk_chan_impulse_hit(int symbol, int line);
int    cwk_chan_tap(int line, int tone);
int    cwk_chan_beat(int symbol, int tone, int group, int sync, int k,
                     svBitVecVal *data);
int    cwk_chan_ideal_coef(int i, int j, int tone, int scale);
int    cwk_chan_first_order_coef(int i, int j, int tone, int scale,
                                 double fraction);

/* ----------------------------------------------------------------------------
 * Residual measure
 * ----------------------------------------------------------------------------
 * Sources: the design's image (loaded word by word from the testbench RAM,
 * or from the model's newest image), the double-precision run, and the
 * ideal coefficients quantized at the group scales. The residual of
 * (line, tone) is the crosstalk of every sending line through
 * (I + C) diag(F) H, plus the rounding noise of x, z and y for the
 * quantized sources, over the direct signal, in dB. Only pairs of lines in
 * the effective set are applied, and only effective, sending lines are
 * measured. Group scales come from cwk_chan_set_scale, or from the model's
 * registers by cwk_chan_load_model_image and cwk_chan_dbl_config_from_model.
 * The design's taps are the channel's quantized taps until they are loaded
 * with cwk_chan_load_tap_word (or from the model's image), so a run with FEQ
 * tracking measures the taps in use. cwk_chan_set_sources limits the lines
 * whose crosstalk is counted (all by default), to measure the residual among
 * in-service lines while others join. cwk_chan_set_band_fext moves the
 * couplings of a band of tones into another FEXT range, for tone groups at
 * a larger scale, and recomputes its taps and ideal coefficients. */

#define CWK_CHAN_DESIGN 0
#define CWK_CHAN_DOUBLE 1
#define CWK_CHAN_IDEAL  2

void   cwk_chan_set_effective(int line_mask);
void   cwk_chan_set_sources(int line_mask);
void   cwk_chan_set_band_fext(int first_tone, int tone_count,
                              double fext_db_min, double fext_db_max);
void   cwk_chan_load_tap_word(int tone, int group, const svBitVecVal *data);
void   cwk_chan_set_scale(int group, int scale);
void   cwk_chan_load_coef_word(int tone, int word, const svBitVecVal *data);
int    cwk_chan_load_model_image(void);
double cwk_chan_residual_db(int source, int line, int tone);
double cwk_chan_fraction_below(int source, double limit_db);
double cwk_chan_mean_residual_db(int source);
double cwk_chan_line_residual_db(int source, int line);

/* ----------------------------------------------------------------------------
 * Double-precision sign-LMS run
 * ----------------------------------------------------------------------------
 * The update of the coefficient updates section in floating point: exact
 * FEQ, no rounding, the same clips, leakage, step shifts, batch shift,
 * saturation limits, power estimate and impulse gate, and the join sums of
 * a batch written when a row's Walsh record completes. The testbench calls
 * cwk_chan_dbl_sync once for every well-formed sync symbol it sends, with
 * the effective and joining sets of that symbol, and overrun set when the
 * symbol overran. It returns the accepted rows. cwk_chan_dbl_reset starts
 * from zero, from the ideal coefficients (exact taps) or from the design's
 * loaded image. cwk_chan_dbl_energy_db is the last error energy of a line
 * per tone over 2 x signal_amplitude^2. With FEQ tracking in the model's
 * build the run tracks its exact taps by the same rule. The Walsh records
 * are cleared when a batch starts (a joining set after none), and
 * cwk_chan_dbl_clear zeroes the rows and columns of lines that left it.
 * The 48th sync symbol of a batch with an accepted row completes it as the
 * model's 48th record-updating pass does, and zeroes the joining entries
 * of the rows whose record is not complete.
 * cwk_chan_dbl_fold applies the fold of a line over the pairs of
 * active_mask (the line itself taken out) in exact arithmetic, within the
 * saturation limits. The testbench calls it when the model starts a fold
 * pass, with cwk_model_fold_line and cwk_model_fold_active, in order with
 * the calls of cwk_chan_dbl_sync. */

void   cwk_chan_dbl_config_from_model(void);
void   cwk_chan_dbl_reset(int start);
int    cwk_chan_dbl_sync(int symbol, int effective, int joining, int overrun);
int    cwk_chan_dbl_coef(int i, int j, int tone, int scale);
int    cwk_chan_dbl_tap(int line, int tone);
double cwk_chan_dbl_power(int line);
double cwk_chan_dbl_energy_db(int line);
void   cwk_chan_dbl_clear(int line_mask);
void   cwk_chan_dbl_fold(int line, int active_mask);

#ifdef __cplusplus
}
#endif

#endif
