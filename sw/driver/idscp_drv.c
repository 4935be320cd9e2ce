/* Idaho-SCP driver (see idscp_drv.h). Register accesses are 32-bit volatile loads and
 * stores through the control core's private peripheral port. */
#include "idscp_drv.h"
#include "idscp_regs.h"

static inline void reg_wr(uint32_t addr, uint32_t value) {
  *(volatile uint32_t *)addr = value;
}

static inline uint32_t reg_rd(uint32_t addr) {
  return *(volatile uint32_t *)addr;
}

#define SYSCTRL(off) (IDSCP_SYSCTRL_BASE + (off))
#define HRC(off)     (IDSCP_HRC_BASE + (off))

uint32_t idscp_num_harts(void) {
  uint32_t cfg = reg_rd(SYSCTRL(IDSCP_SYSCTRL_CONFIG_OFFSET));
  return (cfg & IDSCP_SYSCTRL_CONFIG_HARTS_MASK) >> IDSCP_SYSCTRL_CONFIG_HARTS_SHIFT;
}

int idscp_hart_release(uint32_t hart, uint32_t boot_pc) {
  if (hart >= idscp_num_harts()) return IDSCP_DRV_EHART;
  if (boot_pc & 1u) return IDSCP_DRV_EALIGN;
  /* The boot pc is taken when the hart leaves reset: write it while the hart is held. */
  reg_wr(HRC(IDSCP_HRC_HART_CTRL_OFFSET(hart)), IDSCP_HRC_HART_CTRL_RST_MASK);
  reg_wr(HRC(IDSCP_HRC_HART_BOOT_PC_OFFSET(hart)), boot_pc & IDSCP_HRC_HART_BOOT_PC_PC_MASK);
  reg_wr(HRC(IDSCP_HRC_HART_CTRL_OFFSET(hart)), IDSCP_HRC_HART_CTRL_FETCH_EN_MASK);
  for (uint32_t i = 0; i < IDSCP_DRV_POLL_LIMIT; i++) {
    if (reg_rd(HRC(IDSCP_HRC_HART_STATUS_OFFSET(hart))) & IDSCP_HRC_HART_STATUS_RUNNING_MASK) {
      return IDSCP_DRV_OK;
    }
  }
  return IDSCP_DRV_ETIMEOUT;
}

int idscp_hart_hold(uint32_t hart) {
  if (hart >= idscp_num_harts()) return IDSCP_DRV_EHART;
  reg_wr(HRC(IDSCP_HRC_HART_CTRL_OFFSET(hart)),
         IDSCP_HRC_HART_CTRL_QUIESCE_MASK | IDSCP_HRC_HART_CTRL_FETCH_EN_MASK);
  for (uint32_t i = 0; i < IDSCP_DRV_POLL_LIMIT; i++) {
    if (reg_rd(HRC(IDSCP_HRC_HART_STATUS_OFFSET(hart))) & IDSCP_HRC_HART_STATUS_QUIESCED_MASK) {
      reg_wr(HRC(IDSCP_HRC_HART_CTRL_OFFSET(hart)), IDSCP_HRC_HART_CTRL_RST_MASK);
      return IDSCP_DRV_OK;
    }
  }
  return IDSCP_DRV_ETIMEOUT;
}

uint32_t idscp_hart_status(uint32_t hart) {
  return reg_rd(HRC(IDSCP_HRC_HART_STATUS_OFFSET(hart)));
}

/* Starts an invalidation sweep (INV) and waits until BUSY clears. */
static int cache_invalidate(uint32_t ctrl, uint32_t inv_mask, uint32_t busy_mask) {
  reg_wr(ctrl, inv_mask);
  for (uint32_t i = 0; i < IDSCP_DRV_POLL_LIMIT; i++) {
    if (!(reg_rd(ctrl) & busy_mask)) return IDSCP_DRV_OK;
  }
  return IDSCP_DRV_ETIMEOUT;
}

int idscp_icache_invalidate(void) {
  return cache_invalidate(SYSCTRL(IDSCP_SYSCTRL_ICACHE_CTRL_OFFSET),
                          IDSCP_SYSCTRL_ICACHE_CTRL_INV_MASK, IDSCP_SYSCTRL_ICACHE_CTRL_BUSY_MASK);
}

int idscp_dcache_invalidate(void) {
  return cache_invalidate(SYSCTRL(IDSCP_SYSCTRL_DCACHE_CTRL_OFFSET),
                          IDSCP_SYSCTRL_DCACHE_CTRL_INV_MASK, IDSCP_SYSCTRL_DCACHE_CTRL_BUSY_MASK);
}

void idscp_set_windows(uint32_t dev_base_gb, uint32_t mem_base_2gb) {
  reg_wr(SYSCTRL(IDSCP_SYSCTRL_DEV_WIN_BASE_OFFSET),
         (dev_base_gb << IDSCP_SYSCTRL_DEV_WIN_BASE_BASE_SHIFT) &
             IDSCP_SYSCTRL_DEV_WIN_BASE_BASE_MASK);
  reg_wr(SYSCTRL(IDSCP_SYSCTRL_MEM_WIN_BASE_OFFSET),
         (mem_base_2gb << IDSCP_SYSCTRL_MEM_WIN_BASE_BASE_SHIFT) &
             IDSCP_SYSCTRL_MEM_WIN_BASE_BASE_MASK);
}
