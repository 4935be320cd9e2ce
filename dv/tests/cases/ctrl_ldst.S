/* Control core: loads and stores of every size and sign, in the DTCM (scratch area), reads
 * of read-only data in the ITCM, ITCM writes (control core only: a compute hart's ITCM store
 * faults, see cmp_firewall), store-to-load forwarding of partial words. */
#include "idscp_test.h"
  .section .rodata
  .align 2
ro_word:
  .word 0x8badf00d
  .word 0x01020304
  .text
  .globl main
main:
  SCRATCH(s0)
  li    a0, 0x89abcdef
  TEST_NUM(1)
  sw    a0, 0(s0)
  lw    a1, 0(s0)
  CHECK(a1, 0x89abcdef)
  lb    a1, 0(s0)
  CHECK(a1, 0xffffffef)
  lbu   a1, 0(s0)
  CHECK(a1, 0x000000ef)
  lb    a1, 1(s0)
  CHECK(a1, 0xffffffcd)
  lbu   a1, 2(s0)
  CHECK(a1, 0x000000ab)
  lb    a1, 3(s0)
  CHECK(a1, 0xffffff89)
  TEST_NUM(2)
  lh    a1, 0(s0)
  CHECK(a1, 0xffffcdef)
  lhu   a1, 0(s0)
  CHECK(a1, 0x0000cdef)
  lh    a1, 2(s0)
  CHECK(a1, 0xffff89ab)
  lhu   a1, 2(s0)
  CHECK(a1, 0x000089ab)
  TEST_NUM(3)
  li    a2, 0x11223344
  sb    a2, 1(s0)
  lw    a1, 0(s0)
  CHECK(a1, 0x89ab44ef)
  sh    a2, 2(s0)
  lw    a1, 0(s0)
  CHECK(a1, 0x334444ef)
  sb    a2, 0(s0)
  sh    a2, 4(s0)
  sb    zero, 6(s0)
  sb    a0, 7(s0)
  lw    a1, 4(s0)
  CHECK(a1, 0xef003344)
  lw    a1, 0(s0)
  CHECK(a1, 0x33444444)
  TEST_NUM(4)
  /* Positive byte and halfword values are not sign-extended. */
  li    a2, 0x7f7f
  sh    a2, 8(s0)
  lh    a1, 8(s0)
  CHECK(a1, 0x7f7f)
  lb    a1, 9(s0)
  CHECK(a1, 0x7f)
  TEST_NUM(5)
  /* Negative offsets and the top of the scratch area. */
  addi  s1, s0, 252
  sw    a0, 0(s1)
  lw    a1, -252(s1)
  CHECK(a1, 0x33444444)
  lw    a1, 0(s1)
  CHECK_REG(a1, a0)
  TEST_NUM(6)
  la    a3, ro_word
  lw    a1, 0(a3)
  CHECK(a1, 0x8badf00d)
  lhu   a1, 6(a3)
  CHECK(a1, 0x0102)
  lb    a1, 4(a3)
  CHECK(a1, 0x04)
#ifndef IDSCP_CMP
  TEST_NUM(7)
  /* The control core may write the ITCM. */
  la    a3, itcm_buf
  sw    a0, 0(a3)
  sh    a2, 4(a3)
  sb    a2, 7(a3)
  lw    a1, 0(a3)
  CHECK_REG(a1, a0)
  lw    a1, 4(a3)
  CHECK(a1, 0x7f007f7f)
#endif
  TEST_NUM(8)
  /* Load-use and store-after-load chains. */
  sw    s0, 12(s0)
  lw    a4, 12(s0)
  lw    a5, 0(a4)
  sw    a5, 16(a4)
  lw    a1, 16(s0)
  CHECK(a1, 0x33444444)
  PASS
#ifndef IDSCP_CMP
  .align 3
itcm_buf:
  .word 0, 0
#endif
