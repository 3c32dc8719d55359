/* ============================================================================
 * cwk_vce_model_regs.c : reference model registers and line commands
 * ============================================================================ */

#include "cwk_vce_model_int.h"

#include <string.h>

#define CWK_FULL_STROBE 0xFu

/* ============================================================================
 * Line commands
 * ============================================================================ */

static int cwk_cmd_is_mask(int op) {
  return op == CWK_VCE_OP_MASK || op == CWK_VCE_OP_UNMASK;
}

/* A batch runs from the boundary of its JOIN until it becomes ACTIVE */
int cwk_batch_runs(void) {
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    if (cwk_m.line_state[line] == CWK_VCE_LINE_JOINING) {
      return 1;
    }
    if (CWK_OPEN_PENDING_JOIN_IS_BATCH && cwk_m.join_en &&
        cwk_m.pend_state_op[line] == (int)CWK_VCE_OP_JOIN) {
      return 1;
    }
  }
  return 0;
}

/* A JOINING line that leaves or collapses goes to IDLE, and its row and
   column are cleared by the next pass */
void cwk_line_departs(int line) {
  cwk_m.line_state[line] = CWK_VCE_LINE_IDLE;
  cwk_m.clear_set |= (uint16_t)(1u << line);
}

static int cwk_cmd_legal(int op, int line) {
  int state = cwk_m.line_state[line];
  int idle_or_frozen =
      state == CWK_VCE_LINE_IDLE || state == CWK_VCE_LINE_FROZEN;
  /* a cleared JOIN line stays refused until the boundary that activates it */
  int clearing = ((cwk_m.clear_set | cwk_m.activate_next) >> line) & 1u;
  int folding = ((cwk_m.fold_set >> line) & 1u) ||
                (cwk_m.pass_pending && cwk_m.fold_line == line);

  if (cwk_cmd_is_mask(op)) {
    return cwk_m.pend_mask_op[line] < 0;
  }
  if (cwk_m.pend_state_op[line] >= 0) {
    return 0;
  }
  switch (op) {
    case CWK_VCE_OP_JOIN:
      return cwk_m.join_built && idle_or_frozen && !clearing && !folding &&
             (cwk_m.ctrl & CWK_VCE_CTRL_FEQ_EN) && !cwk_batch_runs();
    case CWK_VCE_OP_REJOIN:
      return idle_or_frozen && !clearing && !folding && !cwk_batch_runs();
    case CWK_VCE_OP_LEAVE:
      return state == CWK_VCE_LINE_ACTIVE ||
             (CWK_OPEN_LEAVE_FROM_JOINING && state == CWK_VCE_LINE_JOINING);
    default:
      return 0;
  }
}

static void cwk_line_command(uint32_t data) {
  uint16_t lines = (uint16_t)(data & cwk_m.line_mask_all);
  int op = (int)((data >> CWK_VCE_LINE_CMD_OP_SHIFT) & CWK_VCE_LINE_CMD_OP_MASK);
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    if ((lines & (1u << line)) && !cwk_cmd_legal(op, line)) {
      if (cwk_m.clocked && !(cwk_m.event_status & CWK_VCE_EVENT_CMD_ERROR)) {
        cwk_m.cmd_error_raise = cwk_m.cycle + CWK_CMD_ERROR_RAISE;
        cwk_m.cmd_error_shown = cwk_m.cycle + CWK_CMD_ERROR_RAISE + 2;
      }
      cwk_m.event_status |= CWK_VCE_EVENT_CMD_ERROR;
      return;
    }
  }
  for (line = 0; line < cwk_m.num_lines; line++) {
    if (!(lines & (1u << line))) {
      continue;
    }
    if (cwk_cmd_is_mask(op)) {
      cwk_m.pend_mask_op[line] = op;
    } else {
      cwk_m.pend_state_op[line] = op;
    }
  }
}

/* A finished batch, and lines whose JOIN clear has ended, become ACTIVE */
static void cwk_boundary_activate(void) {
  uint16_t activated = 0;
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    uint16_t bit = (uint16_t)(1u << line);

    if (cwk_m.batch_done && cwk_m.line_state[line] == CWK_VCE_LINE_JOINING) {
      cwk_m.line_state[line] = CWK_VCE_LINE_ACTIVE;
      activated |= bit;
    }
    if (cwk_m.activate_next & bit) {
      cwk_m.line_state[line] = CWK_VCE_LINE_ACTIVE;
      if (CWK_OPEN_JOIN_DONE_WITHOUT_ESTIMATOR) {
        activated |= bit;
      }
    }
  }
  if (activated != 0) {
    cwk_m.event_status |= CWK_VCE_EVENT_JOIN_DONE;
  }
  cwk_m.batch_done = 0;
  cwk_m.activate_next = 0;
}

static void cwk_boundary_pending(void) {
  int batch_before = cwk_batch_runs();
  int line;

  for (line = 0; line < CWK_LINES; line++) {
    uint16_t bit = (uint16_t)(1u << line);

    switch (cwk_m.pend_state_op[line]) {
      case CWK_VCE_OP_JOIN:
        if (cwk_m.join_en) {
          if (!batch_before) {
            /* A pass still running from before the batch completes
               nothing and leaves the records empty. */
            memset(cwk_m.join_record, 0, sizeof cwk_m.join_record);
            cwk_m.batch_passes = 0;
            cwk_m.join_last_tones = 0;
            cwk_m.pass_completes = 0;
            batch_before = 1;
          }
          cwk_m.line_state[line] = CWK_VCE_LINE_JOINING;
        } else {
          cwk_m.clear_set |= bit;
          cwk_m.clear_join |= bit;
        }
        break;
      case CWK_VCE_OP_REJOIN:
        cwk_m.line_state[line] = CWK_VCE_LINE_ACTIVE;
        break;
      case CWK_VCE_OP_LEAVE:
        if (cwk_m.line_state[line] == CWK_VCE_LINE_JOINING) {
          cwk_line_departs(line);
        } else {
          cwk_line_frozen(line);
        }
        break;
      default:
        break;
    }
    if (cwk_m.pend_mask_op[line] == CWK_VCE_OP_MASK) {
      cwk_m.line_mask |= bit;
    } else if (cwk_m.pend_mask_op[line] == CWK_VCE_OP_UNMASK) {
      cwk_m.line_mask &= (uint16_t)~bit;
    }
    cwk_m.pend_state_op[line] = -1;
    cwk_m.pend_mask_op[line] = -1;
  }
}

void cwk_boundary_commands(void) {
  if (CWK_OPEN_COMMANDS_BEFORE_ACTIVATION) {
    cwk_boundary_pending();
    cwk_boundary_activate();
  } else {
    cwk_boundary_activate();
    cwk_boundary_pending();
  }
}

/* ============================================================================
 * Host access and zero fill
 * ============================================================================ */

static uint32_t cwk_host_depth(void) {
  return (cwk_m.host_addr >> 31) ? (uint32_t)cwk_m.tap_depth
                                 : (uint32_t)cwk_m.coef_depth;
}

/* A host write to a coefficient or tap word waits while its tone is in
   flight, so the beats of that tone pushed before the write still use the
   old word. The write is held until they have left, and every beat pushed
   after it uses the new word. */
void cwk_host_write_held(int ram, uint32_t addr, const uint32_t *word) {
  int tone = -1;
  int held = 0;
  uint64_t after = 0;
  size_t i;

  if (cwk_m.host_held) {
    cwk_apply_host_write(cwk_m.host_held_ram, cwk_m.host_held_addr,
                         cwk_m.host_held_word);
    cwk_m.host_held = 0;
  }
  if (ram == 0) {
    tone = (int)(addr / (uint32_t)cwk_m.coef_stride);
  } else if (addr < (uint32_t)cwk_m.max_tones * 4) {
    tone = (int)(addr / 4);
  }
  if (tone >= 0) {
    for (i = 0; i < cwk_m.queue_count; i++) {
      const cwk_rec_t *rec =
          &cwk_m.queue[(cwk_m.queue_head + i) % cwk_m.queue_cap];

      if (!rec->bypass && rec->tone == tone) {
        held = 1;
        after = rec->seq + 1;
      }
    }
    if (cwk_m.in_symbol && !cwk_m.in_error && cwk_m.tone_fill > 0 &&
        cwk_m.exp_tone == tone) {
      held = 1;
      after = cwk_m.queue_seq + (uint64_t)cwk_m.beats_per_tone;
    }
  }
  if (!held) {
    cwk_apply_host_write(ram, addr, word);
    return;
  }
  cwk_m.host_held = 1;
  cwk_m.host_held_ram = ram;
  cwk_m.host_held_addr = addr;
  memcpy(cwk_m.host_held_word, word, sizeof cwk_m.host_held_word);
  cwk_m.host_held_seq = after;
}

void cwk_host_release(uint64_t popped_seq) {
  if (cwk_m.host_held && popped_seq + 1 >= cwk_m.host_held_seq) {
    cwk_apply_host_write(cwk_m.host_held_ram, cwk_m.host_held_addr,
                         cwk_m.host_held_word);
    cwk_m.host_held = 0;
  }
}

static void cwk_host_access(uint32_t data) {
  int ram = (int)(cwk_m.host_addr >> 31);
  uint32_t addr = cwk_m.host_addr & CWK_VCE_HOST_ADDR_WORD_MASK;

  if (data & CWK_VCE_HOST_CMD_WRITE) {
    cwk_host_write_held(ram, addr, cwk_m.host_wdata);
    cwk_m.host_rdata_unsure = 0;
  } else {
    uint32_t next[CWK_WORD_U32];

    cwk_core_ram_read(ram, (int)addr, -1, cwk_m.host_rdata);
    cwk_m.host_rdata_unsure = 0;
    if (cwk_m.host_held && cwk_m.host_held_ram == ram && cwk_m.host_held_addr == addr) {
      memcpy(cwk_m.host_rdata, cwk_m.host_held_word, sizeof cwk_m.host_rdata);
    }

    /* the design reads whichever side of a pending commit it meets */
    if (cwk_m.pass_pending && !(ram == 1 && addr >= (uint32_t)cwk_m.max_tones * 4)) {
      if (!cwk_core_ram_read(ram, (int)addr, cwk_m.epoch + 1, next) ||
          memcmp(next, cwk_m.host_rdata, sizeof next) != 0) {
        cwk_m.host_rdata_unsure = 1;
      }
    }
    if (ram == 1 && addr >= (uint32_t)cwk_m.max_tones * 4 && cwk_queue_has_sync()) {
      cwk_m.host_rdata_unsure = 1;
    }
    if (ram == 0 && cwk_m.fill_unconfirmed &&
        addr >= cwk_m.fill_from * (uint32_t)cwk_m.coef_stride &&
        addr < cwk_m.fill_target * (uint32_t)cwk_m.coef_stride) {
      cwk_m.host_rdata_unsure = 1;
    }
  }
  cwk_m.host_done_bit = 1;
  cwk_m.host_unconfirmed = 1;
  cwk_m.event_status |= CWK_VCE_EVENT_HOST_DONE;
}

void cwk_core_clock(void) {
  cwk_m.clocked = 1;
  cwk_m.cycle++;
}

void cwk_core_host_done(void) {
  cwk_m.host_unconfirmed = 0;
}

void cwk_core_zero_fill_done(void) {
  if (cwk_m.fill_unconfirmed) {
    cwk_m.fill_unconfirmed = 0;
    cwk_m.tone_count_cur = cwk_m.fill_target;
  }
}

/* Only a count above the one applied at the last boundary is zero-filled,
   from that count up, and not the count already offered. While the fill
   runs, a boundary applies no tone that it zeroes. Any other count is
   offered from the next cycle, so a first beat accepted after the access
   phase takes it on an idle block. */
static void cwk_tone_count_write(uint32_t value) {
  cwk_m.tone_count = value;
  if (value > cwk_m.tone_count_use && value != cwk_m.tone_count_cur) {
    cwk_zero_fill(cwk_m.tone_count_use, value);
    cwk_m.fill_unconfirmed = 1;
    cwk_m.join_fill_seen = 1;
    cwk_m.fill_from = cwk_m.tone_count_use;
    cwk_m.fill_target = value;
    if (cwk_m.tone_count_cur > cwk_m.tone_count_use) {
      cwk_m.tone_count_cur = cwk_m.tone_count_use;
    }
  } else {
    cwk_m.tone_count_cur = value;
  }
}

/* ============================================================================
 * Writes
 * ============================================================================ */

static uint32_t cwk_merge(uint32_t old, uint32_t data, uint32_t strb) {
  uint32_t bytes = 0;
  int lane;

  for (lane = 0; lane < 4; lane++) {
    if (strb & (1u << lane)) {
      bytes |= 0xFFu << (8 * lane);
    }
  }
  return (old & ~bytes) | (data & bytes);
}

static int cwk_any_in_service(void) {
  int line;

  for (line = 0; line < cwk_m.num_lines; line++) {
    if (cwk_m.line_state[line] == CWK_VCE_LINE_JOINING ||
        cwk_m.line_state[line] == CWK_VCE_LINE_ACTIVE) {
      return 1;
    }
  }
  return 0;
}

static int cwk_is_read_only(uint32_t addr) {
  switch (addr) {
    case CWK_VCE_ID:
    case CWK_VCE_BUILD:
    case CWK_VCE_STATUS:
    case CWK_VCE_TONE_COUNT_CUR:
    case CWK_VCE_LINE_STATE:
    case CWK_VCE_LINE_MASK:
    case CWK_VCE_LINE_EFFECTIVE:
    case CWK_VCE_LINE_PENDING:
    case CWK_VCE_LINE_FOLD:
    case CWK_VCE_HOST_STATUS:
    case CWK_VCE_SYMBOL_COUNT:
    case CWK_VCE_MALFORMED_COUNT:
    case CWK_VCE_OVERRUN_COUNT:
    case CWK_VCE_PASS_COUNT:
    case CWK_VCE_LANE_BUSY_COUNT:
    case CWK_VCE_CYCLE_COUNT:
    case CWK_VCE_SAT_COUNT:
    case CWK_VCE_EPOCH:
      return 1;
    default:
      break;
  }
  if (addr >= CWK_VCE_HOST_RDATA(0) && addr < CWK_VCE_HOST_RDATA(0) + 16) {
    return 1;
  }
  return addr >= CWK_VCE_LINE_STATS(0) &&
         addr < CWK_VCE_LINE_STATS(0) + CWK_LINES * CWK_STATS_STEP;
}

static int cwk_is_mapped(uint32_t addr) {
  uint32_t offset;

  if (cwk_is_read_only(addr)) {
    if (addr >= CWK_VCE_LINE_STATS(0)) {
      offset = (addr - CWK_VCE_LINE_STATS(0)) % CWK_STATS_STEP;
      return offset <= CWK_VCE_STATS_POWER_EST;
    }
    return 1;
  }
  switch (addr) {
    case CWK_VCE_CTRL:
    case CWK_VCE_COUNTER_CLEAR:
    case CWK_VCE_TONE_COUNT:
    case CWK_VCE_SYNC_PERIOD:
    case CWK_VCE_PILOT_SHIFT:
    case CWK_VCE_PILOT_SEED:
    case CWK_VCE_LINE_CMD:
    case CWK_VCE_EVENT_STATUS:
    case CWK_VCE_EVENT_ENABLE:
    case CWK_VCE_HOST_ADDR:
    case CWK_VCE_HOST_CMD:
    case CWK_VCE_UPDATE_CTRL:
    case CWK_VCE_CLIP_TRACK:
    case CWK_VCE_CLIP_JOIN:
    case CWK_VCE_GATE:
    case CWK_VCE_COLLAPSE_THRESH:
      return 1;
    default:
      break;
  }
  if (addr >= CWK_VCE_HOST_WDATA(0) && addr < CWK_VCE_HOST_WDATA(0) + 16) {
    return 1;
  }
  if (addr >= CWK_VCE_STEP_EXP(0) && addr < CWK_VCE_STEP_EXP(0) + 16) {
    return 1;
  }
  return addr >= CWK_VCE_TONE_SCALE(0) && addr < CWK_VCE_TONE_SCALE(0) + 64;
}

static uint32_t cwk_scale_field_mask(uint32_t index) {
  int groups = cwk_m.max_tones / CWK_TONES_PER_SCALE;
  uint32_t mask = 0;
  int field;

  if (groups < 1) {
    groups = 1;
  }
  for (field = 0; field < 8; field++) {
    if ((int)(index * 8 + (uint32_t)field) < groups) {
      mask |= 7u << (4 * field);
    }
  }
  return mask;
}

/* Fields of lines at or above NUM_LINES are reserved and read as 0 */
static uint32_t cwk_step_field_mask(uint32_t index) {
  uint32_t mask = 0;
  int field;

  for (field = 0; field < 4; field++) {
    if ((int)(index * 4 + (uint32_t)field) < cwk_m.num_lines) {
      mask |= 0x1Fu << (8 * field);
    }
  }
  return mask;
}

/* Apply a write whose outcome is known; returns PSLVERR */
static int cwk_write(uint32_t addr, uint32_t data, uint32_t strb) {
  uint32_t value;

  if (!cwk_is_mapped(addr) || cwk_is_read_only(addr)) {
    return 1;
  }

  switch (addr) {
    case CWK_VCE_CTRL:
      cwk_m.ctrl = cwk_merge(cwk_m.ctrl, data, strb) & CWK_VCE_CTRL_FEQ_EN;
      return 0;

    case CWK_VCE_COUNTER_CLEAR:
      if (cwk_merge(0, data, strb) & CWK_VCE_COUNTER_CLEAR_ALL) {
        cwk_m.symbol_count = 0;
        cwk_m.malformed_count = 0;
        cwk_m.overrun_count = 0;
        cwk_m.pass_count = 0;
        cwk_m.sat_count = 0;
        cwk_m.lane_cycles = 0;
        cwk_m.pass_count_unsure = cwk_pass_settling();
        cwk_m.sat_count_unsure = cwk_queue_has_cancelled();
      }
      return 0;

    case CWK_VCE_TONE_COUNT:
      value = cwk_merge(cwk_m.tone_count, data, strb) & CWK_VCE_TONE_COUNT_MASK;
      if (value == 0 || value > (uint32_t)cwk_m.max_tones) {
        return 1;
      }
      cwk_tone_count_write(value);
      return 0;

    case CWK_VCE_SYNC_PERIOD:
      value = cwk_merge(cwk_m.sync_log2, data, strb) & CWK_VCE_SYNC_LOG2_MASK;
      if (value < CWK_VCE_SYNC_LOG2_MIN || value > CWK_VCE_SYNC_LOG2_MAX) {
        return 1;
      }
      cwk_m.sync_log2 = value;
      return 0;

    case CWK_VCE_PILOT_SHIFT:
      value = cwk_merge(cwk_m.pilot_shift, data, strb) & CWK_VCE_PILOT_SHIFT_MASK;
      if (value > CWK_VCE_PILOT_SHIFT_MAX) {
        return 1;
      }
      cwk_m.pilot_shift = value;
      return 0;

    case CWK_VCE_PILOT_SEED:
      value = cwk_merge(cwk_m.pilot_seed, data, strb) & CWK_VCE_PILOT_SEED_MASK;
      if (value == 0) {
        return 1;
      }
      cwk_m.pilot_seed = value;
      return 0;

    case CWK_VCE_LINE_CMD:
      if (strb != CWK_FULL_STROBE || ((data >> CWK_VCE_LINE_CMD_OP_SHIFT) & CWK_VCE_LINE_CMD_OP_MASK) > CWK_VCE_OP_UNMASK) {
        return 1;
      }
      cwk_line_command(data);
      return 0;

    case CWK_VCE_EVENT_STATUS: {
      uint32_t clear = cwk_merge(0, data, strb) & CWK_VCE_EVENT_ALL;
      uint32_t unsure = 0;

      if (cwk_pass_settling()) {
        unsure |= CWK_VCE_EVENT_EPOCH;
      }
      if (cwk_m.host_unconfirmed) {
        unsure |= CWK_VCE_EVENT_HOST_DONE;
      }
      if (cwk_queue_has_cancelled()) {
        unsure |= CWK_VCE_EVENT_OUTPUT_SAT;
      }
      if (cwk_m.collapse_pending) {
        unsure |= CWK_VCE_EVENT_LEAVE_DISORDER;
      }
      cwk_m.event_sticky_unsure =
          (cwk_m.event_sticky_unsure & ~clear) | (clear & unsure);
      /* a clear up to the raise cycle leaves the raised bit set */
      if (cwk_m.clocked && cwk_m.cycle <= cwk_m.cmd_error_raise) {
        clear &= ~CWK_VCE_EVENT_CMD_ERROR;
      }
      cwk_m.event_status &= ~clear;
      return 0;
    }

    case CWK_VCE_EVENT_ENABLE:
      cwk_m.event_enable = cwk_merge(cwk_m.event_enable, data, strb) & CWK_VCE_EVENT_ALL;
      return 0;

    case CWK_VCE_HOST_ADDR:
      cwk_m.host_addr = cwk_merge(cwk_m.host_addr, data, strb) &
                      (CWK_VCE_HOST_ADDR_TAP_RAM | CWK_VCE_HOST_ADDR_WORD_MASK);
      return 0;

    case CWK_VCE_HOST_CMD:
      if (strb != CWK_FULL_STROBE ||
          (cwk_m.host_addr & CWK_VCE_HOST_ADDR_WORD_MASK) >= cwk_host_depth()) {
        return 1;
      }
      cwk_host_access(data);
      return 0;

    case CWK_VCE_UPDATE_CTRL:
      cwk_m.update_ctrl = cwk_merge(cwk_m.update_ctrl, data, strb) & 0x000F0F0Fu;
      return 0;

    case CWK_VCE_CLIP_TRACK:
      cwk_m.clip_track = cwk_merge(cwk_m.clip_track, data, strb) & CWK_VCE_CLIP_MASK;
      return 0;

    case CWK_VCE_CLIP_JOIN:
      cwk_m.clip_join = cwk_merge(cwk_m.clip_join, data, strb) & CWK_VCE_CLIP_MASK;
      return 0;

    case CWK_VCE_GATE:
      value = cwk_merge(cwk_m.gate, data, strb) & 0xFFFu;
      if (((value >> CWK_VCE_GATE_PERSIST_SHIFT) & CWK_VCE_GATE_PERSIST_MASK) == 0) {
        return 1;
      }
      cwk_m.gate = value;
      return 0;

    case CWK_VCE_COLLAPSE_THRESH:
      cwk_m.collapse_thresh = cwk_merge(cwk_m.collapse_thresh, data, strb);
      return 0;

    default:
      break;
  }

  if (addr >= CWK_VCE_HOST_WDATA(0) && addr < CWK_VCE_HOST_WDATA(0) + 16) {
    uint32_t index = (addr - CWK_VCE_HOST_WDATA(0)) / 4;
    cwk_m.host_wdata[index] = cwk_merge(cwk_m.host_wdata[index], data, strb);
    return 0;
  }
  if (addr >= CWK_VCE_STEP_EXP(0) && addr < CWK_VCE_STEP_EXP(0) + 16) {
    uint32_t index = (addr - CWK_VCE_STEP_EXP(0)) / 4;
    cwk_m.step_exp[index] = cwk_merge(cwk_m.step_exp[index], data, strb) &
                            cwk_step_field_mask(index);
    return 0;
  }
  if (addr >= CWK_VCE_TONE_SCALE(0) && addr < CWK_VCE_TONE_SCALE(0) + 64) {
    uint32_t index = (addr - CWK_VCE_TONE_SCALE(0)) / 4;
    if (cwk_any_in_service()) {
      return 1;
    }
    cwk_m.tone_scale[index] = cwk_merge(cwk_m.tone_scale[index], data, strb) &
                              cwk_scale_field_mask(index);
    return 0;
  }
  return 1;
}

int cwk_core_apb_write(uint32_t addr, uint32_t data, uint32_t strb) {
  addr &= 0xFFFu;
  strb &= CWK_FULL_STROBE;
  if (cwk_m.held_write) {
    cwk_core_error("write to 0x%03x before the outcome of 0x%03x", addr,
                   cwk_m.held_addr);
    cwk_m.held_write = 0;
  }

  /* an address off the word grid is unmapped */
  if (addr & 3u) {
    return 1;
  }

  /* outcomes that depend on the design's timing */
  if (addr == CWK_VCE_HOST_CMD && cwk_m.host_unconfirmed &&
      strb == CWK_FULL_STROBE &&
      (cwk_m.host_addr & CWK_VCE_HOST_ADDR_WORD_MASK) < cwk_host_depth()) {
    cwk_m.held_write = 1;
  }
  if (addr == CWK_VCE_TONE_COUNT && cwk_m.fill_unconfirmed) {
    uint32_t value = cwk_merge(cwk_m.tone_count, data, strb) & CWK_VCE_TONE_COUNT_MASK;
    if (value != 0 && value <= (uint32_t)cwk_m.max_tones) {
      cwk_m.held_write = 1;
    }
  }
  if (cwk_m.held_write) {
    cwk_m.held_addr = addr;
    cwk_m.held_data = data;
    cwk_m.held_strb = strb;
    return 2;
  }
  return cwk_write(addr, data, strb);
}

void cwk_core_apb_write_outcome(int pslverr_seen) {
  if (!cwk_m.held_write) {
    cwk_core_error("write outcome given with no write held");
    return;
  }
  cwk_m.held_write = 0;
  if (pslverr_seen) {
    return;
  }
  if (cwk_m.held_addr == CWK_VCE_HOST_CMD) {
    cwk_core_host_done();
  } else {
    cwk_core_zero_fill_done();
  }
  if (cwk_write(cwk_m.held_addr, cwk_m.held_data, cwk_m.held_strb)) {
    cwk_core_error("held write to 0x%03x refused after its outcome",
                   cwk_m.held_addr);
  }
}

/* ============================================================================
 * Reads
 * ============================================================================ */

static uint32_t cwk_event_unsure(void) {
  uint32_t unsure = cwk_m.event_sticky_unsure;

  if (cwk_m.collapse_pending) {
    unsure |= CWK_VCE_EVENT_LEAVE_DISORDER;
  }

  if (cwk_pass_settling()) {
    unsure |= CWK_VCE_EVENT_EPOCH;
  }
  if (cwk_m.host_unconfirmed) {
    unsure |= CWK_VCE_EVENT_HOST_DONE;
  }
  if (cwk_queue_has_cancelled()) {
    unsure |= CWK_VCE_EVENT_OUTPUT_SAT;
  }
  return unsure;
}

static uint32_t cwk_line_stat(int line, uint32_t offset, uint32_t *mask) {
  int unsure = cwk_queue_has_sync();

  if (line >= cwk_m.num_lines) {
    return 0;
  }
  switch (offset) {
    case CWK_VCE_STATS_ENERGY_LAST:
      *mask = unsure ? 0 : 0xFFFFFFFFu;
      return cwk_m.energy_last[line];
    case CWK_VCE_STATS_ENERGY_AVG:
      *mask = unsure ? 0 : 0xFFFFFFFFu;
      return (uint32_t)cwk_m.gate_avg[line] & 0x7FFu;
    case CWK_VCE_STATS_GATED_COUNT:
      *mask = unsure ? 0 : 0xFFFFFFFFu;
      return cwk_m.gated_count[line];
    case CWK_VCE_STATS_ACCEPTED_COUNT:
      *mask = unsure ? 0 : 0xFFFFFFFFu;
      return cwk_m.accepted_count[line];
    case CWK_VCE_STATS_COLLAPSE_COUNT:
      *mask = cwk_m.queue_count != 0 ? 0 : 0xFFFFFFFFu;
      return cwk_m.collapse_count[line];
    case CWK_VCE_STATS_POWER_EST:
      *mask = unsure ? 0 : 0xFFFFFFFFu;
      return cwk_m.power_est[line];
    default:
      return 0;
  }
}

int cwk_core_apb_read(uint32_t addr, uint32_t *data, uint32_t *mask) {
  uint32_t value = 0;
  int line;

  addr &= 0xFFFu;
  *mask = 0xFFFFFFFFu;
  *data = 0;
  if ((addr & 3u) || !cwk_is_mapped(addr)) {
    return 1;
  }

  switch (addr) {
    case CWK_VCE_ID:
      value = CWK_VCE_ID_VALUE;
      break;
    case CWK_VCE_BUILD:
      value = ((uint32_t)cwk_m.num_lines & 0x1Fu) |
              (((uint32_t)cwk_m.max_tones & 0x1FFFu) << 8) |
              ((uint32_t)(cwk_m.join_en != 0) << 24) |
              ((uint32_t)(cwk_m.feq_track_en != 0) << 25);
      break;
    case CWK_VCE_CTRL:
      value = cwk_m.ctrl;
      break;
    case CWK_VCE_TONE_COUNT:
      value = cwk_m.tone_count;
      break;
    case CWK_VCE_STATUS:
      if (cwk_m.fill_unconfirmed) {
        *mask &= ~CWK_VCE_STATUS_ZERO_FILL;
      }
      if (cwk_pass_settling()) {
        *mask &= ~CWK_VCE_STATUS_PASS;
      }
      if (cwk_m.host_unconfirmed) {
        *mask &= ~CWK_VCE_STATUS_HOST_BUSY;
      }
      /* The flag holds from its boundary, so the collapse of the last
         joiner leaves it set until the next boundary. */
      if (cwk_m.batch_flag) {
        value |= CWK_VCE_STATUS_JOIN_BATCH;
      }
      break;
    case CWK_VCE_TONE_COUNT_CUR:
      value = cwk_m.tone_count_cur;
      if (cwk_m.fill_unconfirmed) {
        *mask = 0;
      }
      break;
    case CWK_VCE_SYNC_PERIOD:
      value = cwk_m.sync_log2;
      break;
    case CWK_VCE_PILOT_SHIFT:
      value = cwk_m.pilot_shift;
      break;
    case CWK_VCE_PILOT_SEED:
      value = cwk_m.pilot_seed;
      break;
    case CWK_VCE_LINE_STATE:
      for (line = 0; line < CWK_LINES; line++) {
        value |= (uint32_t)cwk_m.line_state[line] << (2 * line);
        if (cwk_m.collapse_pending & (1u << line)) {
          *mask &= ~(3u << (2 * line));
        }
      }
      break;
    case CWK_VCE_LINE_MASK:
      value = cwk_m.line_mask;
      break;
    case CWK_VCE_LINE_EFFECTIVE:
      value = cwk_m.effective;
      break;
    case CWK_VCE_LINE_PENDING:
      for (line = 0; line < CWK_LINES; line++) {
        if (cwk_m.pend_state_op[line] >= 0 || cwk_m.pend_mask_op[line] >= 0) {
          value |= 1u << line;
        }
        if (CWK_OPEN_CLEAR_SET_IS_PENDING && (cwk_m.clear_join & (1u << line))) {
          value |= 1u << line;
        }
      }
      break;
    case CWK_VCE_LINE_FOLD:
      value = cwk_m.fold_set;
      *mask &= ~(uint32_t)cwk_m.collapse_pending;
      if (cwk_m.clocked && cwk_m.cycle <= cwk_m.fold_taken_until) {
        *mask &= ~(uint32_t)cwk_m.fold_taken;
      }
      break;
    case CWK_VCE_EVENT_STATUS:
      value = cwk_m.event_status;
      if (cwk_m.clocked && cwk_m.cycle < cwk_m.cmd_error_shown) {
        value &= ~CWK_VCE_EVENT_CMD_ERROR;
      }
      *mask = ~cwk_event_unsure();
      break;
    case CWK_VCE_EVENT_ENABLE:
      value = cwk_m.event_enable;
      break;
    case CWK_VCE_HOST_ADDR:
      value = cwk_m.host_addr;
      break;
    case CWK_VCE_HOST_STATUS:
      value = cwk_m.host_done_bit ? CWK_VCE_HOST_STATUS_DONE : 0u;
      if (cwk_m.host_unconfirmed) {
        *mask &= ~(CWK_VCE_HOST_STATUS_BUSY | CWK_VCE_HOST_STATUS_DONE);
      }
      break;
    case CWK_VCE_SYMBOL_COUNT:
      value = cwk_m.symbol_count;
      break;
    case CWK_VCE_MALFORMED_COUNT:
      value = cwk_m.malformed_count;
      break;
    case CWK_VCE_OVERRUN_COUNT:
      value = cwk_m.overrun_count;
      break;
    case CWK_VCE_PASS_COUNT:
      value = cwk_m.pass_count;
      if (cwk_pass_settling() || cwk_m.pass_count_unsure) {
        *mask = 0;
      }
      break;
    case CWK_VCE_LANE_BUSY_COUNT:
    case CWK_VCE_CYCLE_COUNT:
      *mask = 0;
      break;
    case CWK_VCE_SAT_COUNT:
      value = cwk_m.sat_count;
      if (cwk_queue_has_cancelled() || cwk_m.sat_count_unsure) {
        *mask = 0;
      }
      break;
    case CWK_VCE_EPOCH:
      value = (uint32_t)cwk_m.epoch & 0xFFu;
      if (cwk_pass_settling()) {
        *mask = 0;
      }
      break;
    case CWK_VCE_UPDATE_CTRL:
      value = cwk_m.update_ctrl;
      break;
    case CWK_VCE_CLIP_TRACK:
      value = cwk_m.clip_track;
      break;
    case CWK_VCE_CLIP_JOIN:
      value = cwk_m.clip_join;
      break;
    case CWK_VCE_GATE:
      value = cwk_m.gate;
      break;
    case CWK_VCE_COLLAPSE_THRESH:
      value = cwk_m.collapse_thresh;
      break;
    default:
      break;
  }

  if (addr >= CWK_VCE_HOST_WDATA(0) && addr < CWK_VCE_HOST_WDATA(0) + 16) {
    value = cwk_m.host_wdata[(addr - CWK_VCE_HOST_WDATA(0)) / 4];
  }
  if (addr >= CWK_VCE_HOST_RDATA(0) && addr < CWK_VCE_HOST_RDATA(0) + 16) {
    value = cwk_m.host_rdata[(addr - CWK_VCE_HOST_RDATA(0)) / 4];
    if (cwk_m.host_unconfirmed || cwk_m.host_rdata_unsure) {
      *mask = 0;
    }
  }
  if (addr >= CWK_VCE_STEP_EXP(0) && addr < CWK_VCE_STEP_EXP(0) + 16) {
    uint32_t index = (addr - CWK_VCE_STEP_EXP(0)) / 4;
    value = cwk_m.step_exp[index] & cwk_step_field_mask(index);
  }
  if (addr >= CWK_VCE_TONE_SCALE(0) && addr < CWK_VCE_TONE_SCALE(0) + 64) {
    value = cwk_m.tone_scale[(addr - CWK_VCE_TONE_SCALE(0)) / 4];
  }
  if (addr >= CWK_VCE_LINE_STATS(0)) {
    uint32_t relative = addr - CWK_VCE_LINE_STATS(0);
    value = cwk_line_stat((int)(relative / CWK_STATS_STEP),
                          relative % CWK_STATS_STEP, mask);
  }

  *data = value;
  return *mask == 0xFFFFFFFFu ? 0 : 2;
}

int cwk_core_irq(void) {
  uint32_t unsure = cwk_event_unsure();

  if (cwk_m.event_status & cwk_m.event_enable & ~unsure) {
    return 1;
  }
  if (unsure & cwk_m.event_enable) {
    return -1;
  }
  return 0;
}
