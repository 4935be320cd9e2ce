/* Idaho-SCP driver: the units software sees, for control-core firmware.
 *
 * Built on the generated register header (sw/include/idscp_regs.h). Every function polls
 * with a bound and returns 0 on success or a negative IDSCP_DRV_E* code.
 *
 *   idscp_hart_release(h, pc)   set hart h's boot pc and take it out of reset with fetch
 *                               enabled (hart run controller)
 *   idscp_hart_hold(h)          quiesce hart h, wait until it is quiesced, hold it in reset
 *   idscp_hart_status(h)        hart h's status word (running, sleeping, quiesced, halted)
 *   idscp_icache_invalidate()   invalidate the instruction cache and wait for the sweep
 *   idscp_dcache_invalidate()   invalidate the data cache and wait for the sweep
 *   idscp_set_windows(dev, mem) AXI4 window bases (in units of 1 GB and 2 GB of the 40-bit
 *                               SoC address space)
 *   idscp_num_harts()           number of compute harts of this configuration
 */
#ifndef IDSCP_DRV_H
#define IDSCP_DRV_H

#include <stdint.h>

#define IDSCP_DRV_OK        0
#define IDSCP_DRV_EHART    -1  /* no such hart */
#define IDSCP_DRV_ETIMEOUT -2  /* the unit did not report completion in time */
#define IDSCP_DRV_EALIGN   -3  /* boot pc not 2-byte aligned */

#define IDSCP_DRV_POLL_LIMIT 100000u

uint32_t idscp_num_harts(void);
int idscp_hart_release(uint32_t hart, uint32_t boot_pc);
int idscp_hart_hold(uint32_t hart);
uint32_t idscp_hart_status(uint32_t hart);
int idscp_icache_invalidate(void);
int idscp_dcache_invalidate(void);
void idscp_set_windows(uint32_t dev_base_gb, uint32_t mem_base_2gb);

#endif
