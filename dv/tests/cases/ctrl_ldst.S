/* Control core: loads and stores of every size and sign, in the DTCM (scratch area), reads
 * of read-only data in the ITCM, ITCM writes (control core only: a compute hart's ITCM store
 * faults, see cmp_firewall), store-to-load forwarding of partial words. Tests 9 to 13 load
 * every byte and halfword of words whose sign bit differs from the bit below each byte
 * boundary (0x807f807f, 0x7f807f80, 0x80007fff, 0x7fff8000), with every load size and sign,
 * from memory, right after the store, and from read-only data. The expected values follow
 * from the ISA definitions of LB/LH (sign-extend bit 7/15) and LBU/LHU (zero-extend). */
#include "idscp_test.h"
  .section .rodata
  .align 2
ro_word:
  .word 0x8badf00d
  .word 0x01020304
ro_sign:
  .word 0x807f807f
  .word 0x7f807f80
  .word 0x80007fff
  .word 0x7fff8000

/* a1 = load from (base + off), checked against exp. A mismatch branches to the local ld_fail
 * (one not-taken branch; a branch to test_fail in crt0 is expanded into a taken branch over a
 * jump), so that the checks run as one straight-line stream. */
  .macro LDCHK op, off, base, exp
  \op    a1, \off(\base)
  li    t2, \exp
  bne   a1, t2, ld_fail
  .endm

/* Every load of the word w at (base + off): lw, lb/lbu of each byte, lh/lhu of each halfword.
 * b0 to b3 are its bytes, least significant first, and sb0 to sb3 their sign-extended values;
 * h0 and h2 its halfwords, sh0 and sh2 their sign-extended values. */
  .macro LDWORD base, off, w, b0, b1, b2, b3, sb0, sb1, sb2, sb3, h0, h2, sh0, sh2
  LDCHK lw,  \off, \base, \w
  LDCHK lb,  (\off + 1), \base, \sb1
  LDCHK lb,  \off, \base, \sb0
  LDCHK lb,  (\off + 3), \base, \sb3
  LDCHK lb,  (\off + 2), \base, \sb2
  LDCHK lbu, \off, \base, \b0
  LDCHK lbu, (\off + 1), \base, \b1
  LDCHK lbu, (\off + 2), \base, \b2
  LDCHK lbu, (\off + 3), \base, \b3
  LDCHK lh,  \off, \base, \sh0
  LDCHK lh,  (\off + 2), \base, \sh2
  LDCHK lhu, \off, \base, \h0
  LDCHK lhu, (\off + 2), \base, \h2
  .endm

/* The four sign-pattern words at (base + off), in the order of ro_sign. */
  .macro LDSIGN base, off
  LDWORD \base, \off, 0x807f807f, 0x7f, 0x80, 0x7f, 0x80, \
         0x7f, 0xffffff80, 0x7f, 0xffffff80, 0x807f, 0x807f, 0xffff807f, 0xffff807f
  LDWORD \base, (\off + 4), 0x7f807f80, 0x80, 0x7f, 0x80, 0x7f, \
         0xffffff80, 0x7f, 0xffffff80, 0x7f, 0x7f80, 0x7f80, 0x7f80, 0x7f80
  LDWORD \base, (\off + 8), 0x80007fff, 0xff, 0x7f, 0x00, 0x80, \
         0xffffffff, 0x7f, 0x00, 0xffffff80, 0x7fff, 0x8000, 0x7fff, 0xffff8000
  LDWORD \base, (\off + 12), 0x7fff8000, 0x00, 0x80, 0xff, 0x7f, \
         0x00, 0xffffff80, 0xffffffff, 0x7f, 0x8000, 0x7fff, 0xffff8000, 0x7fff
  .endm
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
  TEST_NUM(9)
  /* Sign patterns written with word stores to 32(s0)..47(s0), read back from memory. */
  li    a2, 0x807f807f
  sw    a2, 32(s0)
  li    a2, 0x7f807f80
  sw    a2, 36(s0)
  li    a2, 0x80007fff
  sw    a2, 40(s0)
  li    a2, 0x7fff8000
  sw    a2, 44(s0)
  /* Unrelated accesses in between, so that the loads below read the memory. */
  sw    zero, 64(s0)
  lw    a1, 64(s0)
  CHECK(a1, 0)
  LDSIGN s0, 32
  TEST_NUM(10)
  /* The same patterns built from byte and halfword stores at 48(s0)..63(s0). */
  li    a2, 0x7f
  sb    a2, 48(s0)
  sb    a2, 50(s0)
  sb    a2, 53(s0)
  sb    a2, 55(s0)
  li    a2, 0x80
  sb    a2, 49(s0)
  sb    a2, 51(s0)
  sb    a2, 52(s0)
  sb    a2, 54(s0)
  li    a2, 0x7fff
  sh    a2, 56(s0)
  sh    a2, 62(s0)
  li    a2, 0x8000
  sh    a2, 58(s0)
  sh    a2, 60(s0)
  sw    zero, 64(s0)
  LDSIGN s0, 48
  TEST_NUM(11)
  /* Each load directly after the store that wrote its data (store-to-load forwarding). */
  li    a2, 0x807f807f
  sw    a2, 68(s0)
  LDCHK lh,  70, s0, 0xffff807f
  sw    a2, 68(s0)
  LDCHK lb,  69, s0, 0xffffff80
  sw    a2, 68(s0)
  LDCHK lhu, 68, s0, 0x807f
  li    a2, 0x7f807f80
  sw    a2, 68(s0)
  LDCHK lh,  68, s0, 0x7f80
  sw    a2, 68(s0)
  LDCHK lb,  70, s0, 0xffffff80
  sw    a2, 68(s0)
  LDCHK lbu, 71, s0, 0x7f
  li    a2, 0x80007fff
  sw    a2, 68(s0)
  LDCHK lh,  70, s0, 0xffff8000
  sw    a2, 68(s0)
  LDCHK lh,  68, s0, 0x7fff
  sh    a2, 70(s0)
  LDCHK lh,  70, s0, 0x7fff
  sb    a2, 71(s0)
  LDCHK lb,  71, s0, 0xffffffff
  li    a2, 0x807f
  sh    a2, 72(s0)
  LDCHK lh,  72, s0, 0xffff807f
  li    a2, 0x7f80
  sh    a2, 74(s0)
  LDCHK lh,  74, s0, 0x7f80
  LDCHK lhu, 74, s0, 0x7f80
  LDCHK lw,  72, s0, 0x7f80807f
  li    a2, 0x80
  sb    a2, 76(s0)
  LDCHK lb,  76, s0, 0xffffff80
  LDCHK lbu, 76, s0, 0x80
  li    a2, 0x7f
  sb    a2, 77(s0)
  LDCHK lb,  77, s0, 0x7f
  LDCHK lh,  76, s0, 0x7f80
  TEST_NUM(12)
  /* The patterns from read-only data (ITCM for the control core). */
  la    a3, ro_sign
  LDSIGN a3, 0
  TEST_NUM(13)
  /* Loads feeding a branch and an add directly: the branches fall through only on the
   * ISA-defined values (lh 32: 0xffff807f, lb 36: 0xffffff80, lhu 32: 0x807f). */
  lh    a1, 32(s0)
  bgez  a1, 1f
  lb    a1, 36(s0)
  bgez  a1, 1f
  lhu   a1, 32(s0)
  bltz  a1, 1f
  lb    a1, 33(s0)
  add   a1, a1, a1
  CHECK(a1, 0xffffff00)
  j     2f
1:
  FAIL
2:
  PASS
ld_fail:
  FAIL
#ifndef IDSCP_CMP
  .align 3
itcm_buf:
  .word 0, 0
#endif
