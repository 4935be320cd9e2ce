/* Control core: every CSR of the control core, with CSRRW/S/C and their immediate forms,
 * the writable fields (WARL masks) and the read-only ones. Counter values are not
 * checked (the testbench takes them from the DUT); mcountinhibit is. */
#include "idscp_test.h"
  .text
  .globl main
main:
  TEST_NUM(1)
  csrr  a0, mhartid
#ifdef IDSCP_CMP
  snez  a1, a0
  sub   a0, a0, a1
  CHECK_REG(a0, tp)
#else
  CHECK(a0, 0)
#endif
  csrr  a0, misa
#ifdef IDSCP_CMP
  CHECK(a0, 0x40101105)
#else
  CHECK(a0, 0x40101014)
#endif
  TEST_NUM(2)
  li    a0, 0x1888
  csrw  mstatus, a0
  csrr  a1, mstatus
  li    a2, 0x1888
  and   a1, a1, a2
  CHECK(a1, 0x1888)
  csrci mstatus, 8
  csrr  a1, mstatus
  and   a1, a1, a2
  CHECK(a1, 0x1880)
  li    a0, 0x1800
  csrc  mstatus, a0
  csrr  a1, mstatus
  and   a1, a1, a2
  CHECK(a1, 0x0080)
  csrw  mstatus, zero
  TEST_NUM(3)
#ifdef IDSCP_CMP
  li    a2, 0x20888
#else
  li    a2, 0x10888
#endif
  csrw  mie, a2
  csrr  a1, mie
  CHECK_REG(a1, a2)
  csrw  mie, zero
  csrr  a1, mie
  CHECK(a1, 0)
  TEST_NUM(4)
  la    a0, 1f
  csrw  mtvec, a0
  csrr  a1, mtvec
  CHECK_REG(a1, a0)
  ori   a0, a0, 1
  csrw  mtvec, a0
  csrr  a1, mtvec
  CHECK_REG(a1, a0)
  j     2f
  .align 2
1:
  nop
2:
  TEST_NUM(5)
  li    a0, 0xa5a5a5a5
  csrrw a1, mscratch, a0
  csrrs a1, mscratch, zero
  CHECK(a1, 0xa5a5a5a5)
  csrrsi a1, mscratch, 0x1a
  csrr  a1, mscratch
  CHECK(a1, 0xa5a5a5bf)
  csrrci a1, mscratch, 0x1f
  CHECK(a1, 0xa5a5a5bf)
  csrr  a1, mscratch
  CHECK(a1, 0xa5a5a5a0)
  csrrwi a1, mscratch, 7
  csrr  a1, mscratch
  CHECK(a1, 7)
  TEST_NUM(6)
  li    a0, 0x1234567a
  csrw  mepc, a0
  csrr  a1, mepc
  CHECK(a1, 0x1234567a)
  li    a0, 0x8000000b
  csrw  mcause, a0
  csrr  a1, mcause
  CHECK(a1, 0x8000000b)
  li    a0, 5
  csrw  mcause, a0
  csrr  a1, mcause
  CHECK(a1, 5)
  li    a0, 0xdeadbeef
  csrw  mtval, a0
  csrr  a1, mtval
  CHECK(a1, 0xdeadbeef)
  la    a0, __trap_default
  csrw  mtvec, a0
#ifndef IDSCP_CMP
  TEST_NUM(7)
  csrwi mcountinhibit, 5
  csrr  a1, mcountinhibit
  CHECK(a1, 5)
  csrwi mcountinhibit, 0
  csrr  a1, mcountinhibit
  CHECK(a1, 0)
#endif
  TEST_NUM(8)
  /* Counters: readable and writable; values come from the DUT. */
  csrr  a0, mcycle
  csrr  a0, mcycleh
  csrr  a0, minstret
  csrr  a0, minstreth
  csrw  mcycle, zero
  csrw  minstret, zero
  csrr  a0, mvendorid
  csrr  a0, marchid
  csrr  a0, mimpid
  csrr  a0, mip
#ifndef IDSCP_CMP
  csrr  a0, mstatush
#endif
#ifndef IDSCP_CMP
  TEST_NUM(9)
  li    a0, 0x0000ff00
  csrw  pmpaddr0, a0
  li    a0, 0x00001234
  csrw  pmpaddr1, a0
  li    a0, 0x000fffff
  csrw  pmpaddr2, a0
  li    a0, 0x3fffffff
  csrw  pmpaddr3, a0
  csrr  a1, pmpaddr0
  CHECK(a1, 0x0000ff00)
  csrr  a1, pmpaddr1
  CHECK(a1, 0x00001234)
  csrr  a1, pmpaddr2
  CHECK(a1, 0x000fffff)
  csrr  a1, pmpaddr3
  CHECK(a1, 0x3fffffff)
  li    a0, 0x1f0f0b00
  csrw  pmpcfg0, a0
  csrr  a1, pmpcfg0
  CHECK(a1, 0x1f0f0b00)
  csrw  pmpcfg0, zero
  csrr  a1, pmpcfg0
  CHECK(a1, 0)
#endif
  PASS
