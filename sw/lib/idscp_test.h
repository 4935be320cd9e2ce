/* Idaho-SCP test-program support, for assembly (.S) and C.
 *
 * Assembly tests number their checks in gp and branch to test_fail on a mismatch; crt0 writes
 * the number to tohost. The macros use only x0-x15 (RV32E) and t2 as scratch, so a test must
 * not keep a live value in t2 across a CHECK.
 *
 *   TEST_NUM(n)          set the current check number (1 to 2047)
 *   CHECK(reg, value)    fail unless reg == value (any 32-bit constant)
 *   CHECK_REG(ra, rb)    fail unless ra == rb
 *   PASS / FAIL          end the test
 *   PMP_ALLOW_ALL        control core: PMP entry 3 (the lowest priority) grants RWX over the
 *                        whole address space, so that user mode can run; no-op on compute
 *   DTCM_SHARED(reg)     compute hart: reg = the first DTCM byte outside the control core's
 *                        private window (0x0010_0400 in bringup-min, 0x0010_8000 in
 *                        server-main), found by probing with a load: needs trap_skip.inc as
 *                        the trap handler; clobbers a3
 *   SCRATCH(reg)         reg = this hart's 256-byte scratch area (test_scratch + 256 * tp),
 *                        so that harts running the same program never share data
 *
 * Fixed addresses shared with the testbenches:
 *   IDSCP_TOHOST_CTRL  tohost of control-core images (start of the private DTCM window)
 *   IDSCP_TOHOST_CMP   tohost of compute images (memory window)
 *   IDSCP_TB_IRQ       testbench interrupt register (core testbenches only, not in QEMU):
 *                      write bit 0 meip, 1 mtip, 2 msip, 3 ferr (control core) or
 *                      handover (compute), bits 15:8 the delay in cycles before the lines
 *                      change; compute harts write their own lines at IDSCP_TB_IRQ + 4 * hart.
 */
#ifndef IDSCP_TEST_H
#define IDSCP_TEST_H

#define IDSCP_TOHOST_CTRL 0x00100000
#define IDSCP_TOHOST_CMP  0x80010000
#define IDSCP_TB_IRQ      0x02007000
#define IDSCP_TB_IRQ_MEIP 0x1
#define IDSCP_TB_IRQ_MTIP 0x2
#define IDSCP_TB_IRQ_MSIP 0x4
#define IDSCP_TB_IRQ_FERR 0x8
#define IDSCP_TB_IRQ_HOVR 0x8

/* Addresses the ECC and bus-error tests use; the testbench marks them with +poison= and
 * +axierr= (see the tests.list entries). */
#define IDSCP_POISON_DTCM0 0x00100380
#define IDSCP_POISON_DTCM1 0x00100388
#define IDSCP_POISON_ITCM  0x00000f00
#define IDSCP_AXIERR_ADDR  0x80000100
#define IDSCP_AXIERR_ADDR_CMP 0x80020100

#ifdef __ASSEMBLER__

#define TEST_NUM(n) li gp, n
#define CHECK(reg, value) \
  li t2, value;           \
  bne reg, t2, test_fail
#define CHECK_REG(ra, rb) bne ra, rb, test_fail
#define SCRATCH(reg) \
  la reg, test_scratch;  \
  slli t2, tp, 8;        \
  add reg, reg, t2
#ifdef IDSCP_CMP
#define PMP_ALLOW_ALL
#else
#define PMP_ALLOW_ALL       \
  li t2, -1;                \
  csrw pmpaddr3, t2;        \
  li t2, 0x1f000000;        \
  csrw pmpcfg0, t2
#endif
#define DTCM_SHARED(reg)    \
  li a3, 0;                 \
  li reg, 0x00100400;       \
  lw zero, 0(reg);          \
  beqz a3, 1001f;           \
  li reg, 0x00108000;       \
1001:                       \
  li a3, 0
#define PASS j test_pass
#define FAIL j test_fail

#else

void test_exit(int code) __attribute__((noreturn));

#endif
#endif
