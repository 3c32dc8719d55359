/* ============================================================================
 * cwk_pcd_model_regs.c : precoder registers, counters and events
 * ============================================================================ */

#include <string.h>

#include "cwk_pcd_model.h"
#include "cwk_pcd_model_int.h"

/* ============================================================================
 * Reset
 * ============================================================================ */

void pcd_regs_reset(void) {
  pcd_m.ctrl = 0;
  pcd_m.tone_count = (uint32_t)pcd_m.max_tones;
  pcd_m.tone_count_cur = (uint32_t)pcd_m.max_tones;
  pcd_m.line_enable = 0;
  pcd_m.line_effective = 0;
  pcd_m.event_status = 0;
  pcd_m.event_enable = 0;
  pcd_m.host_addr = 0;
  pcd_m.host_busy = 0;
  pcd_m.host_done = 0;
  memset(pcd_m.host_rdata, 0, sizeof pcd_m.host_rdata);
  pcd_m.host_rdata_known = 1;
  memset(pcd_m.counters, 0, sizeof pcd_m.counters);
  pcd_m.fill_busy = 1;
}

void pcd_model_fill_done(void) {
  if (pcd_m.fill_busy) {
    pcd_m.fill_busy = 0;
    pcd_m.event_status |= PCD_EVENT_FILL_DONE;
  }
}

/* ============================================================================
 * Decoding
 * ============================================================================ */

static uint32_t pcd_byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  int byte;

  for (byte = 0; byte < 4; byte++) {
    if ((strb >> byte) & 1u) {
      mask |= 0xFFu << (8 * byte);
    }
  }
  return mask;
}

static uint32_t pcd_merge(uint32_t old, uint32_t data, uint32_t strb) {
  uint32_t mask = pcd_byte_mask(strb);

  return (old & ~mask) | (data & mask);
}

static uint32_t pcd_built_mask(void) {
  return (uint32_t)((1u << pcd_m.num_lines) - 1u);
}

static uint32_t pcd_host_limit(int ff_ram) {
  return (uint32_t)pcd_m.max_tones *
         (uint32_t)(ff_ram ? pcd_m.sp : pcd_m.sb);
}

typedef enum { PCD_UNMAPPED, PCD_RO, PCD_RW, PCD_WO, PCD_W1C } pcd_access_t;

static pcd_access_t pcd_access(uint32_t addr) {
  if (addr & 3u) {
    return PCD_UNMAPPED;
  }
  switch (addr) {
    case PCD_REG_ID:
    case PCD_REG_BUILD:
    case PCD_REG_STATUS:
    case PCD_REG_TONE_COUNT_CUR:
    case PCD_REG_LINE_EFFECTIVE:
    case PCD_REG_HOST_STATUS:
      return PCD_RO;
    case PCD_REG_CTRL:
    case PCD_REG_TONE_COUNT:
    case PCD_REG_LINE_ENABLE:
    case PCD_REG_EVENT_ENABLE:
    case PCD_REG_HOST_ADDR:
      return PCD_RW;
    case PCD_REG_COUNTER_CLEAR:
    case PCD_REG_HOST_CMD:
      return PCD_WO;
    case PCD_REG_EVENT_STATUS:
      return PCD_W1C;
    default:
      break;
  }
  if (addr >= PCD_REG_HOST_RDATA0 && addr < PCD_REG_HOST_RDATA0 + 16u) {
    return PCD_RO;
  }
  if (addr >= PCD_REG_SYMBOL_COUNT && addr <= PCD_REG_CYCLE_COUNT) {
    return PCD_RO;
  }
  return PCD_UNMAPPED;
}

/* ============================================================================
 * Access
 * ============================================================================ */

int pcd_model_apb_write(int addr_in, int data_in, int strb_in) {
  uint32_t addr = (uint32_t)addr_in & 0xFFFu;
  uint32_t data = (uint32_t)data_in;
  uint32_t strb = (uint32_t)strb_in & 0xFu;
  uint32_t mask = pcd_byte_mask(strb);
  pcd_access_t access = pcd_access(addr);

  if (access == PCD_UNMAPPED || access == PCD_RO) {
    return PCD_APB_SLVERR;
  }
  switch (addr) {
    case PCD_REG_CTRL:
      pcd_m.ctrl = pcd_merge(pcd_m.ctrl, data, strb) & 1u;
      break;
    case PCD_REG_COUNTER_CLEAR:
      if (data & mask & 1u) {
        memset(pcd_m.counters, 0, sizeof pcd_m.counters);
      }
      break;
    case PCD_REG_TONE_COUNT: {
      uint32_t count = pcd_merge(pcd_m.tone_count, data, strb) & 0xFFFu;

      if (count == 0 || count > (uint32_t)pcd_m.max_tones) {
        return PCD_APB_SLVERR;
      }
      pcd_m.tone_count = count;
      break;
    }
    case PCD_REG_LINE_ENABLE:
      pcd_m.line_enable = pcd_merge(pcd_m.line_enable, data, strb) &
                          pcd_built_mask();
      break;
    case PCD_REG_EVENT_STATUS:
      pcd_m.event_status &= ~(data & mask);
      break;
    case PCD_REG_EVENT_ENABLE:
      pcd_m.event_enable = pcd_merge(pcd_m.event_enable, data, strb) &
                           PCD_EVENT_MASK;
      break;
    case PCD_REG_HOST_ADDR:
      pcd_m.host_addr = pcd_merge(pcd_m.host_addr, data, strb) &
                        0x8001FFFFu;
      break;
    case PCD_REG_HOST_CMD: {
      int ff_ram = (int)(pcd_m.host_addr >> 31);
      uint32_t word = pcd_m.host_addr & 0x1FFFFu;

      if (strb != 0xFu || pcd_m.host_busy || word >= pcd_host_limit(ff_ram)) {
        return PCD_APB_SLVERR;
      }
      pcd_m.host_busy = 1;
      pcd_m.host_done = 0;
      break;
    }
    default:
      break;
  }
  return PCD_APB_OK;
}

/* The read completes on the word of the image: a host read that races a
   commit of the same word is not checked by the tests. */
void pcd_model_host_done(void) {
  int ff_ram = (int)(pcd_m.host_addr >> 31);
  int word = (int)(pcd_m.host_addr & 0x1FFFFu);

  if (!pcd_m.host_busy) {
    pcd_error("host read completed with none started");
    return;
  }
  pcd_m.host_busy = 0;
  pcd_m.host_done = 1;
  pcd_m.host_rdata_known =
      pcd_model_image_word(ff_ram ? PCD_RAM_FF : PCD_RAM_FB, word,
                           pcd_m.host_rdata);
  pcd_m.event_status |= PCD_EVENT_HOST_DONE;
}

/* Bits the model cannot place in time come back with a zero mask. */
int pcd_model_apb_read(int addr_in, int *data, int *mask) {
  uint32_t addr = (uint32_t)addr_in & 0xFFFu;
  uint32_t value = 0;
  uint32_t known = 0xFFFFFFFFu;
  pcd_access_t access = pcd_access(addr);

  *data = 0;
  *mask = 0;
  if (access == PCD_UNMAPPED) {
    return PCD_APB_SLVERR;
  }
  switch (addr) {
    case PCD_REG_ID:
      value = PCD_ID_VALUE;
      break;
    case PCD_REG_BUILD:
      value = (uint32_t)pcd_m.num_lines | ((uint32_t)pcd_m.max_tones << 8);
      break;
    case PCD_REG_CTRL:
      value = pcd_m.ctrl;
      break;
    case PCD_REG_TONE_COUNT:
      value = pcd_m.tone_count;
      break;
    case PCD_REG_STATUS:
      value = (uint32_t)pcd_m.fill_busy | ((uint32_t)pcd_m.host_busy << 4);
      if (pcd_m.fill_busy) {
        known &= ~1u;
      }
      if (pcd_m.outstanding != 0) {
        known &= ~0xEu;
      }
      if (pcd_m.host_busy) {
        known &= ~0x10u;
      }
      break;
    case PCD_REG_TONE_COUNT_CUR:
      value = pcd_m.tone_count_cur;
      break;
    case PCD_REG_LINE_ENABLE:
      value = pcd_m.line_enable;
      break;
    case PCD_REG_LINE_EFFECTIVE:
      value = pcd_m.line_effective;
      break;
    case PCD_REG_EVENT_STATUS:
      value = pcd_m.event_status;
      if (pcd_m.fill_busy) {
        known &= ~PCD_EVENT_FILL_DONE;
      }
      if (pcd_m.host_busy) {
        known &= ~PCD_EVENT_HOST_DONE;
      }
      break;
    case PCD_REG_EVENT_ENABLE:
      value = pcd_m.event_enable;
      break;
    case PCD_REG_HOST_ADDR:
      value = pcd_m.host_addr;
      break;
    case PCD_REG_HOST_STATUS:
      value = (uint32_t)pcd_m.host_busy | ((uint32_t)pcd_m.host_done << 1);
      if (pcd_m.host_busy) {
        known = 0xFFFFFFFCu;
      }
      break;
    default:
      if (addr >= PCD_REG_HOST_RDATA0 && addr < PCD_REG_HOST_RDATA0 + 16u) {
        value = pcd_m.host_rdata[(addr - PCD_REG_HOST_RDATA0) / 4u];
        if (pcd_m.host_busy || !pcd_m.host_rdata_known) {
          known = 0;
        }
      } else if (addr >= PCD_REG_SYMBOL_COUNT && addr <= PCD_REG_CYCLE_COUNT) {
        int counter = (int)((addr - PCD_REG_SYMBOL_COUNT) / 4u);

        value = pcd_m.counters[counter];
        if (counter == PCD_CNT_FF_BUSY || counter == PCD_CNT_FB_BUSY ||
            counter == PCD_CNT_CYCLE ||
            (counter == PCD_CNT_COMMIT && pcd_m.outstanding != 0)) {
          known = 0;
        }
      }
      break;
  }
  *data = (int)value;
  *mask = (int)known;
  return PCD_APB_OK;
}

int pcd_model_irq(void) {
  return (pcd_m.event_status & pcd_m.event_enable) != 0;
}
