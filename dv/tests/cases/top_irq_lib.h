/* Idaho-SCP whole-complex interrupt programs (top_irq_ctrl.c, top_irq_cmp.c): layout shared by
 * the control-core part, the compute part and the testbench (dv/tb/top/tb_top_irq_dbg.svh).
 *
 * Interrupt logs (DTCM, outside the control core's private window, TOP_IRQ_LOG_OFF bytes past
 * the mailboxes, one struct irq_log per compute hart): each hart's handler appends every
 * source it claims to ids[] and counts its timer and software interrupts.
 * Latency markers (memory window, stores seen by the testbench in the retirement trace):
 *   TOP_IRQ_BENCH_CMP   compute hart 0 stores its handler's address
 *   TOP_IRQ_BENCH_CTRL  the control core stores its handler's address
 *   TOP_IRQ_BENCH_ARM   the control core stores (context << 8) | source just before the raise
 *                       whose pin-to-handler latency the testbench measures
 */
#ifndef TOP_IRQ_LIB_H
#define TOP_IRQ_LIB_H

#include <stdint.h>
#include "idscp_regs.h"
#include "top_common.h"

#define TOP_IRQ_LOG_OFF     0x100u
#define TOP_IRQ_LOG_IDS     56u
#define TOP_IRQ_BENCH_CMP   0x80040200u
#define TOP_IRQ_BENCH_CTRL  0x80040204u
#define TOP_IRQ_BENCH_ARM   0x80040208u

#define MCAUSE_MEI 0x8000000Bu
#define MCAUSE_MTI 0x80000007u
#define MCAUSE_MSI 0x80000003u
#define MIE_BITS   ((1u << 11) | (1u << 7) | (1u << 3))
#define MIP_MTIP   (1u << 7)
#define MIP_MSIP   (1u << 3)

struct irq_log {
  volatile uint32_t ready;   /* 1: the hart's interrupts are enabled */
  volatile uint32_t count;   /* sources claimed */
  volatile uint32_t mti;     /* timer interrupts */
  volatile uint32_t msi;     /* software interrupts */
  volatile uint32_t other;   /* last unexpected mcause, 0 if none */
  volatile uint32_t zero;    /* claims that returned nothing */
  volatile uint32_t pad[2];
  volatile uint32_t ids[TOP_IRQ_LOG_IDS];
};

#define INTC_REG(off) (IDSCP_INTC_BASE + (off))

static inline uint32_t csr_mip(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, mip" : "=r"(v));
  return v;
}

static inline uint32_t csr_mcause(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, mcause" : "=r"(v));
  return v;
}

static inline void irq_enable(void (*handler)(void)) {
  __asm__ volatile("csrw mtvec, %0" : : "r"(handler));
  __asm__ volatile("csrw mie, %0" : : "r"(MIE_BITS));
  __asm__ volatile("csrsi mstatus, 8");
}

static inline void irq_spin(uint32_t n) {
  for (volatile uint32_t i = 0; i < n; i++) {
  }
}

/* The handler body of context ctx: claims until nothing is eligible (each source acknowledged
 * at the testbench's agent, then completed once the acknowledged level has had time to pass
 * the synchronizer), or clears its timer or software interrupt and waits until mip shows it
 * low, so that it is not taken twice. */
static inline void irq_service(uint32_t ctx, struct irq_log *lg) {
  uint32_t cause = csr_mcause();
  if (cause == MCAUSE_MEI) {
    for (;;) {
      uint32_t c = top_rd32(INTC_REG(IDSCP_INTC_CLAIM_OFFSET(ctx)));
      uint32_t id = c & IDSCP_INTC_CLAIM_ID_MASK;
      uint32_t n = lg->count;
      if ((c & IDSCP_INTC_CLAIM_VALID_MASK) == 0) {
        lg->zero++;
        break;
      }
      if (n < TOP_IRQ_LOG_IDS) lg->ids[n] = id;
      lg->count = n + 1;
      top_wr32(TOP_IRQ_ACK, id);
      irq_spin(24);
      top_wr32(INTC_REG(IDSCP_INTC_CLAIM_OFFSET(ctx)), id);
    }
  } else if (cause == MCAUSE_MTI) {
    top_wr32(INTC_REG(IDSCP_INTC_MTIMECMP_LO_OFFSET(ctx)), 0xFFFFFFFFu);
    top_wr32(INTC_REG(IDSCP_INTC_MTIMECMP_HI_OFFSET(ctx)), 0xFFFFFFFFu);
    while (csr_mip() & MIP_MTIP) {
    }
    lg->mti++;
  } else if (cause == MCAUSE_MSI) {
    top_wr32(INTC_REG(IDSCP_INTC_MSIP_OFFSET(ctx)), 0);
    while (csr_mip() & MIP_MSIP) {
    }
    lg->msi++;
  } else {
    lg->other = cause;
  }
}

#endif
