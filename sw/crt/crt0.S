/* Idaho-SCP start-up code for test programs, both cores.
 *
 * Built for the control core (rv32emc/ilp32e, IDSCP_CTRL) or a compute hart (rv32imac/ilp32,
 * IDSCP_CMP). Sets gp, a default trap vector, the stack and tp (the hart index: 0 on the
 * control core, mhartid - 1 on a compute hart), clears bss (control core, compute hart 0),
 * then calls main. On the compute core the other harts wait for hart 0's bss clear (a flag
 * in .data), so that it cannot overwrite their data. main's return value is the test
 * result: 0 passes, any other value fails with that code.
 *
 * End of test (HTIF convention): the value (code << 1) | 1 is written to the 8-byte tohost
 * word, low word first, then the high word; QEMU's spike machine exits with code, and the
 * testbenches watch stores to tohost's fixed address. The hart then waits in WFI with
 * interrupts disabled.
 *
 * The hart index is computed without a branch, as mhartid - (mhartid != 0), so that the
 * instruction stream is the same on a compute hart 0 (mhartid 1) and in QEMU (mhartid 0).
 */
#include "idscp_test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  .option push
  .option norelax
  la    gp, __global_pointer$
  .option pop
  la    t0, __trap_default
  csrw  mtvec, t0
  la    sp, __stack_top
#ifdef IDSCP_CMP
  csrr  t0, mhartid
  snez  t1, t0
  sub   tp, t0, t1
  slli  t0, tp, 12
  sub   sp, sp, t0
  /* Harts other than hart 0 wait until hart 0 has cleared bss. */
  beqz  tp, 0f
  la    t0, __bss_done
4:
  lw    t1, 0(t0)
  beqz  t1, 4b
  j     3f
0:
#else
  li    tp, 0
#endif
  la    t0, __bss_start
  la    t1, __bss_end
1:
  bgeu  t0, t1, 2f
  sw    zero, 0(t0)
  addi  t0, t0, 4
  j     1b
2:
#ifdef IDSCP_CMP
  la    t0, __bss_done
  li    t1, 1
  sw    t1, 0(t0)
#endif
3:
  call  main
  j     test_exit

/* Unexpected trap: fail with code 0x400 + (mcause & 0x3ff). */
  .align 2
  .weak __trap_default
__trap_default:
  csrr  a0, mcause
  andi  a0, a0, 0x3ff
  ori   a0, a0, 0x400
  j     test_exit

  .globl test_pass
test_pass:
  li    a0, 0
  j     test_exit

/* Fail with the test number in gp (0 becomes 0x7ff so that a failure never reads as pass). */
  .globl test_fail
test_fail:
  mv    a0, gp
  bnez  a0, test_exit
  li    a0, 0x7ff

/* a0: result code. */
  .globl test_exit
test_exit:
  csrci mstatus, 8
  slli  t0, a0, 1
  ori   t0, t0, 1
  la    t1, tohost
  sw    t0, 0(t1)
  sw    zero, 4(t1)
2:
  wfi
  j     2b

#ifdef IDSCP_CMP
  .section .data
  .align 2
__bss_done:
  .word 0
#endif

  .section .bss
  .align 4
  .globl test_scratch
test_scratch:
#ifdef IDSCP_CMP
  .space 256 * 4
#else
  .space 256
#endif

  .section .tohost, "aw", @progbits
  .align 3
  .globl tohost
tohost:
  .dword 0
  .size tohost, 8
  .globl fromhost
fromhost:
  .dword 0
  .size fromhost, 8
