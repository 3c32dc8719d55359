/* ============================================================================
 * cwk_vce_model_dpi.c : DPI-C entry points of the reference model
 * ============================================================================ */

#include "cwk_vce_model.h"
#include "cwk_vce_model_int.h"

/* ============================================================================
 * Set-up and reset
 * ============================================================================ */

void cwk_model_init(int num_lines, int max_tones, int join_en,
                    int feq_track_en, int seed) {
  cwk_core_init(num_lines, max_tones, join_en, feq_track_en, seed);
}

void cwk_model_reset(void) {
  cwk_core_reset();
}

void cwk_model_set_join_built(int built) {
  cwk_m.join_built = built != 0;
}

void cwk_model_ram_init_word(int ram, int addr, svBitVecVal *word) {
  cwk_core_init_word(ram, addr, (uint32_t *)word);
}

/* ============================================================================
 * APB
 * ============================================================================ */

int cwk_model_apb_write(int addr, int data, int strb) {
  return cwk_core_apb_write((uint32_t)addr, (uint32_t)data, (uint32_t)strb);
}

void cwk_model_apb_write_outcome(int pslverr_seen) {
  cwk_core_apb_write_outcome(pslverr_seen);
}

int cwk_model_apb_read(int addr, int *data) {
  uint32_t value;
  uint32_t mask;
  int result = cwk_core_apb_read((uint32_t)addr, &value, &mask);

  *data = (int)value;
  return result;
}

int cwk_model_apb_read_mask(int addr, int *data, int *mask) {
  uint32_t value;
  uint32_t bits;
  int result = cwk_core_apb_read((uint32_t)addr, &value, &bits);

  *data = (int)value;
  *mask = (int)bits;
  return result;
}

int cwk_model_irq(void) {
  return cwk_core_irq();
}

/* ============================================================================
 * RAM backdoor
 * ============================================================================ */

void cwk_model_ram_write(int ram, int addr, const svBitVecVal *word) {
  cwk_core_ram_write(ram, addr, (const uint32_t *)word);
}

void cwk_model_ram_read(int ram, int addr, svBitVecVal *word) {
  cwk_core_ram_read(ram, addr, -1, (uint32_t *)word);
}

int cwk_model_ram_read_next(int ram, int addr, svBitVecVal *word) {
  if (!cwk_m.pass_pending) {
    return 0;
  }
  return cwk_core_ram_read(ram, addr, cwk_m.epoch + 1, (uint32_t *)word);
}

/* ============================================================================
 * Streams
 * ============================================================================ */

int cwk_model_push_beat(const svBitVecVal *data, const svBitVecVal *tuser,
                        int tlast) {
  return cwk_core_push((const uint32_t *)data, (const uint32_t *)tuser,
                       tlast);
}

int cwk_model_pop_beat(int epoch_seen, svBitVecVal *data, svBitVecVal *tuser,
                       int *tlast) {
  return cwk_core_pop(epoch_seen, (uint32_t *)data, (uint32_t *)tuser, tlast);
}

int cwk_model_pending_beats(void) {
  return (int)cwk_m.queue_count;
}

/* ============================================================================
 * Timing reports
 * ============================================================================ */

int cwk_model_pass_pending(void) {
  return cwk_m.pass_pending;
}

int cwk_model_pass_done(void) {
  return cwk_core_pass_done();
}

void cwk_model_ram_port_write(int ram, int addr, const svBitVecVal *word) {
  cwk_core_port_write(ram, (uint32_t)addr, (const uint32_t *)word);
}

void cwk_model_zero_fill_done(void) {
  cwk_core_zero_fill_done();
}

void cwk_model_host_done(void) {
  cwk_core_host_done();
}

void cwk_model_clock(void) {
  cwk_core_clock();
}

/* ============================================================================
 * Report accessors
 * ============================================================================ */

int cwk_model_epoch(void) {
  return cwk_m.epoch & 0xFF;
}

int cwk_model_effective(void) {
  return cwk_m.effective;
}

int cwk_model_line_state(int line) {
  if (line < 0 || line >= CWK_LINES) {
    return 0;
  }
  return cwk_m.line_state[line];
}

int cwk_model_lane_cycles(void) {
  return (int)cwk_m.lane_cycles;
}

int cwk_model_error_count(void) {
  return cwk_m.error_count;
}

const char *cwk_model_last_error(void) {
  return cwk_m.last_error;
}

int cwk_model_join_record(int line) {
  if (line < 0 || line >= CWK_LINES) {
    return 0;
  }
  return cwk_m.join_record[line];
}

int cwk_model_fold_set(void) {
  return cwk_m.fold_set;
}

int cwk_model_fold_line(void) {
  return cwk_m.fold_line;
}

int cwk_model_fold_active(void) {
  return cwk_m.fold_active;
}

int cwk_model_clear_set(void) {
  return cwk_m.clear_set;
}

int cwk_model_batch_runs(void) {
  return cwk_batch_runs();
}

int cwk_model_batch_passes(void) {
  return cwk_m.batch_passes;
}

double cwk_model_error_energy(int line) {
  if (line < 0 || line >= CWK_LINES) {
    return 0.0;
  }
  return (double)cwk_m.energy_full[line];
}
