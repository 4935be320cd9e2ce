/* Compute hart: register-pair loads and stores (Zilsd LD and SD), as the compute pipeline
 * specification defines them ("Register-pair loads and stores"). The toolchain predates Zilsd,
 * so the instructions are written with .insn (LD: LOAD opcode, funct3 3; SD: STORE opcode,
 * funct3 3); the program is compared with the reference model only (QEMU has no Zilsd).
 *
 * Checks: the pair order (the even register holds the lower word), a consumer of rd and one
 * of rd + 1 right behind the load (scoreboard), a younger write of rd + 1 right behind the
 * load, SD data in rs2 and rs2 + 1 forwarded from the instructions just before (ALU and
 * late results), LD rd = x0 (no register written, x1 unchanged), SD rs2 = x0 (eight zero
 * bytes), odd rd and odd rs2 (illegal instruction, nothing written), 4-byte-aligned and
 * byte-aligned addresses (misaligned exception, mtval the address, nothing written),
 * access faults (unmapped, private DTCM window, peripheral register bus, SD to the ITCM,
 * poison in either word of a DTCM pair: no register written, nothing stored), LD and SD to
 * the memory window, the DTCM, the ITCM (LD only) and the device window, mixed with LW and SW
 * of the same words. The testbench marks the poisoned DTCM words with +poison= at
 * DTCM_SHARED + 0x7F0 and + 0x7FC (see the tests list). Every hart runs the program on its
 * own scratch areas. Registers t1/t2 (x6/x7) and a2-a5 are not used as pairs: t2 is the
 * CHECK scratch and the trap handler writes a3-a5. */
#include "idscp_test.h"

#define LD_PAIR(rd, off, base) .insn i 0x03, 3, rd, off(base)
#define SD_PAIR(rs2, off, base) .insn s 0x23, 3, rs2, off(base)
/* Reserved encodings: an odd rd of LD, an odd rs2 of SD. */
#define LD_ODD(rd, off, base) .insn i 0x03, 3, rd, off(base)
#define SD_ODD(rs2, off, base) .insn s 0x23, 3, rs2, off(base)

#define PAIR_LO 0x11223344
#define PAIR_HI 0x55667788

  .text
  .globl main
main:
  mv    s11, ra
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  SCRATCH(s0)

  /* 1: LD from the memory window, the pair order. */
  TEST_NUM(1)
  li    t3, PAIR_LO
  li    t4, PAIR_HI
  sw    t3, 0(s0)
  sw    t4, 4(s0)
  LD_PAIR(s2, 0, s0)
  CHECK(s2, PAIR_LO)
  TEST_NUM(2)
  CHECK(s3, PAIR_HI)

  /* 3, 4: a consumer of rd, then of rd + 1, right behind the load. */
  TEST_NUM(3)
  li    s4, 0
  li    s5, 0
  LD_PAIR(s4, 0, s0)
  addi  t5, s4, 1
  CHECK(t5, PAIR_LO + 1)
  TEST_NUM(4)
  li    s4, 0
  li    s5, 0
  LD_PAIR(s4, 0, s0)
  addi  t5, s5, 1
  CHECK(t5, PAIR_HI + 1)
  /* 5, 6: the consumers as branch operands (rs2) and as both sources of one instruction. */
  TEST_NUM(5)
  li    s6, 0
  li    s7, 0
  LD_PAIR(s6, 0, s0)
  bne   t4, s7, test_fail
  TEST_NUM(6)
  li    s6, 0
  li    s7, 0
  LD_PAIR(s6, 0, s0)
  sub   t5, s7, s6
  CHECK(t5, PAIR_HI - PAIR_LO)
  /* 7: a younger write of rd + 1 right behind the load wins. */
  TEST_NUM(7)
  LD_PAIR(s8, 0, s0)
  li    s9, 77
  CHECK(s9, 77)
  TEST_NUM(8)
  CHECK(s8, PAIR_LO)

  /* 9-12: SD with rs2 and rs2 + 1 forwarded from the instructions just before. */
  TEST_NUM(9)
  li    s6, 0x0a0b0c0d
  li    s7, 0x01020304
  SD_PAIR(s6, 8, s0)
  lw    t5, 8(s0)
  CHECK(t5, 0x0a0b0c0d)
  TEST_NUM(10)
  lw    t5, 12(s0)
  CHECK(t5, 0x01020304)
  TEST_NUM(11)
  li    s6, 5
  li    s7, 6
  addi  s6, s6, 10
  addi  s7, s7, 20
  SD_PAIR(s6, 16, s0)
  lw    t5, 16(s0)
  lw    t6, 20(s0)
  CHECK(t5, 15)
  TEST_NUM(12)
  CHECK(t6, 26)
  /* 13, 14: late results (multiply, load) as the store data. */
  TEST_NUM(13)
  li    t5, 9
  mul   s6, t5, t5
  mul   s7, s6, t5
  SD_PAIR(s6, 24, s0)
  lw    t5, 24(s0)
  CHECK(t5, 81)
  lw    t5, 28(s0)
  CHECK(t5, 729)
  TEST_NUM(14)
  LD_PAIR(s8, 0, s0)
  SD_PAIR(s8, 32, s0)
  lw    t5, 32(s0)
  lw    t6, 36(s0)
  CHECK(t5, PAIR_LO)
  CHECK(t6, PAIR_HI)
  /* 15: SD then LD of the same pair, back to back. */
  TEST_NUM(15)
  li    s4, 0x600d0001
  li    s5, 0x600d0002
  SD_PAIR(s4, 40, s0)
  LD_PAIR(s8, 40, s0)
  CHECK(s8, 0x600d0001)
  CHECK(s9, 0x600d0002)

  /* 16, 17: LD rd = x0 performs the access and writes neither x0 nor x1. */
  TEST_NUM(16)
  mv    t6, ra
  LD_PAIR(zero, 0, s0)
  CHECK_REG(ra, t6)
  TEST_NUM(17)
  bnez  zero, test_fail
  /* 18: SD rs2 = x0 stores eight zero bytes (x1 is not the upper word). */
  TEST_NUM(18)
  li    t5, -1
  sw    t5, 48(s0)
  sw    t5, 52(s0)
  SD_PAIR(zero, 48, s0)
  lw    t5, 48(s0)
  bnez  t5, test_fail
  lw    t5, 52(s0)
  bnez  t5, test_fail

  /* 19-22: odd rd of LD and odd rs2 of SD are illegal instructions: nothing written. */
  TEST_NUM(19)
  li    s1, 0
  li    s3, 0x33
  li    s4, 0x44
  LD_ODD(s3, 0, s0)
  CHECK(a3, 2)
  CHECK(s3, 0x33)
  TEST_NUM(20)
  CHECK(s4, 0x44)
  TEST_NUM(21)
  li    t5, 0x5a5a5a5a
  sw    t5, 56(s0)
  sw    t5, 60(s0)
  SD_ODD(s3, 56, s0)
  CHECK(a3, 2)
  lw    t5, 56(s0)
  CHECK(t5, 0x5a5a5a5a)
  lw    t5, 60(s0)
  CHECK(t5, 0x5a5a5a5a)
  TEST_NUM(22)
  CHECK(s1, 2)

  /* 23-27: a 4-byte-aligned but not 8-byte-aligned address, and a byte-aligned one: the
   * misaligned exception with mtval the address, nothing written. */
  TEST_NUM(23)
  li    s1, 0
  li    s2, 0x22
  li    s3, 0x33
  LD_PAIR(s2, 4, s0)
  CHECK(a3, 4)
  addi  t5, s0, 4
  CHECK_REG(a4, t5)
  TEST_NUM(24)
  CHECK(s2, 0x22)
  CHECK(s3, 0x33)
  TEST_NUM(25)
  li    s6, 0x0bad0001
  li    s7, 0x0bad0002
  SD_PAIR(s6, 60, s0)
  CHECK(a3, 6)
  addi  t5, s0, 60
  CHECK_REG(a4, t5)
  lw    t5, 60(s0)
  CHECK(t5, 0x5a5a5a5a)
  lw    t5, 64(s0)
  bnez  t5, test_fail
  TEST_NUM(26)
  LD_PAIR(s2, 3, s0)
  CHECK(a3, 4)
  addi  t5, s0, 3
  CHECK_REG(a4, t5)
  CHECK(s2, 0x22)
  TEST_NUM(27)
  CHECK(s1, 3)

  /* 28-31: access faults: unmapped, the control core's private DTCM window and the 32-bit
   * register bus (LD), the ITCM and unmapped (SD): nothing written, nothing stored. */
  TEST_NUM(28)
  li    s1, 0
  li    t3, 0x00200000
  li    s2, 0x22
  li    s3, 0x33
  LD_PAIR(s2, 0, t3)
  CHECK(a3, 5)
  CHECK_REG(a4, t3)
  CHECK(s2, 0x22)
  CHECK(s3, 0x33)
  TEST_NUM(29)
  li    t3, 0x00100000
  LD_PAIR(s2, 8, t3)
  CHECK(a3, 5)
  CHECK(s2, 0x22)
  CHECK(s3, 0x33)
  li    t3, IDSCP_TB_IRQ
  LD_PAIR(s2, 0, t3)
  CHECK(a3, 5)
  CHECK(s2, 0x22)
  CHECK(s3, 0x33)
  TEST_NUM(30)
  li    t3, 0x100
  lw    t5, 0(t3)
  lw    t6, 4(t3)
  li    s6, 0x0bad0003
  li    s7, 0x0bad0004
  SD_PAIR(s6, 0, t3)
  CHECK(a3, 7)
  CHECK_REG(a4, t3)
  lw    s4, 0(t3)
  lw    s5, 4(t3)
  CHECK_REG(s4, t5)
  CHECK_REG(s5, t6)
  TEST_NUM(31)
  li    t3, 0x00200000
  SD_PAIR(s6, 0, t3)
  CHECK(a3, 7)
  CHECK(s1, 5)

  /* 32: LD from the ITCM equals two LW of the same words. */
  TEST_NUM(32)
  li    t3, 0x100
  LD_PAIR(s8, 0, t3)
  lw    t5, 0(t3)
  lw    t6, 4(t3)
  CHECK_REG(s8, t5)
  CHECK_REG(s9, t6)

  /* 33-38: the DTCM outside the private window (this hart's 64 bytes at + 0x400). */
  TEST_NUM(33)
  DTCM_SHARED(s10)
  slli  t5, tp, 6
  add   s10, s10, t5
  addi  s10, s10, 0x400
  li    s4, 0x7cd00001
  li    s5, 0x7cd00002
  SD_PAIR(s4, 0, s10)
  lw    t5, 0(s10)
  lw    t6, 4(s10)
  CHECK(t5, 0x7cd00001)
  CHECK(t6, 0x7cd00002)
  TEST_NUM(34)
  li    t5, 0x7cd00003
  sw    t5, 4(s10)
  LD_PAIR(s8, 0, s10)
  CHECK(s8, 0x7cd00001)
  CHECK(s9, 0x7cd00003)
  TEST_NUM(35)
  li    t5, 0x7cd00004
  sw    t5, 0(s10)
  LD_PAIR(s8, 0, s10)
  addi  t5, s9, 0
  CHECK(s8, 0x7cd00004)
  CHECK(t5, 0x7cd00003)
  TEST_NUM(36)
  li    s4, 0x7cd00005
  li    s5, 0x7cd00006
  SD_PAIR(s4, 8, s10)
  sw    zero, 12(s10)
  LD_PAIR(s6, 8, s10)
  CHECK(s6, 0x7cd00005)
  bnez  s7, test_fail
  TEST_NUM(37)
  sh    s4, 10(s10)
  lw    t5, 8(s10)
  CHECK(t5, 0x00050005)
  TEST_NUM(38)
  DTCM_SHARED(t3)
  li    t5, 0x7f0
  add   t3, t3, t5
  li    s1, 0
  li    s2, 0x22
  li    s3, 0x33
  LD_PAIR(s2, 0, t3)
  CHECK(a3, 5)
  CHECK_REG(a4, t3)
  CHECK(s2, 0x22)
  CHECK(s3, 0x33)
  TEST_NUM(39)
  LD_PAIR(s2, 8, t3)
  CHECK(a3, 5)
  CHECK(s2, 0x22)
  CHECK(s3, 0x33)
  CHECK(s1, 2)

  /* 40-41: the device window: one 8-byte beat each way. */
  TEST_NUM(40)
  li    t3, 0x40001000
  slli  t5, tp, 4
  add   t3, t3, t5
  li    s4, 0x0dec0001
  li    s5, 0x0dec0002
  SD_PAIR(s4, 0, t3)
  LD_PAIR(s8, 0, t3)
  CHECK(s8, 0x0dec0001)
  TEST_NUM(41)
  CHECK(s9, 0x0dec0002)
  lw    t5, 4(t3)
  CHECK(t5, 0x0dec0002)

  /* 42: a loop of pair copies, each LD consumed by the next SD. */
  TEST_NUM(42)
  li    t5, 0
  li    t6, 8
1:
  slli  t3, t5, 3
  add   t3, t3, s0
  addi  s4, t5, 100
  addi  s5, t5, 200
  SD_PAIR(s4, 128, t3)
  addi  t5, t5, 1
  bne   t5, t6, 1b
  li    t5, 0
  li    s2, 0
1:
  slli  t3, t5, 3
  add   t3, t3, s0
  LD_PAIR(s8, 128, t3)
  add   s2, s2, s8
  add   s2, s2, s9
  addi  t5, t5, 1
  bne   t5, t6, 1b
  CHECK(s2, 8 * 300 + 2 * 28)

  mv    ra, s11
  li    a0, 0
  ret
#include "trap_skip.inc"
