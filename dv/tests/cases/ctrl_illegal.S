/* Control core: illegal encodings: reserved and floating-point encodings (32-bit and
 * compressed), unimplemented and read-only CSRs, MRET and M-mode CSRs from user mode. Each
 * must trap with cause 2 and mtval = the instruction. The RV32E register limit is in
 * ctrl_rve.S (QEMU does not check it). */
#include "idscp_test.h"
#define ILL32(w_)      \
  .word w_;            \
  CHECK(a3, 2);        \
  CHECK(a4, w_);       \
  addi s0, s0, 1
#define ILL16(h_)      \
  .half h_;            \
  CHECK(a3, 2);        \
  CHECK(a4, h_);       \
  addi s0, s0, 1
  .text
  .globl main
main:
  mv    s0, ra
  sw    s0, -4(sp)
  la    a0, trap_skip
  csrw  mtvec, a0
  li    s1, 0
  li    s0, 0
  TEST_NUM(3)
  ILL16(0x0000)       /* all-zero halfword */
  ILL32(0x00000053)   /* OP-FP fadd.s f0, f0, f0 */
  ILL16(0x2000)       /* c.fld */
  ILL16(0x6000)       /* c.flw */
  ILL16(0x6002)       /* c.flwsp */
  TEST_NUM(4)
  ILL16(0x4002)       /* c.lwsp x0 (reserved) */
  ILL16(0x8002)       /* c.jr x0 (reserved) */
  ILL16(0x6101)       /* c.addi16sp 0 (reserved) */
  ILL16(0x6281)       /* c.lui t0, 0 (reserved) */
  ILL16(0x9c01)       /* c.subw (RV64) */
  ILL16(0x9005)       /* c.srli with shamt[5] = 1 */
  ILL16(0x1506)       /* c.slli a0 with shamt[5] = 1 */
  ILL16(0x8000)       /* reserved: quadrant 0, funct3 100 */
  TEST_NUM(5)
  ILL32(0x0000707f)   /* custom/unused opcode */
  ILL32(0x00002063)   /* branch funct3 010 */
#ifdef IDSCP_CMP
  /* The compute harts implement Zilsd: only an odd rd of LD or an odd rs2 of SD is reserved
   * (RV32 QEMU, without Zilsd, also traps these). */
  ILL32(0x00003083)   /* ld x1 (odd rd) */
  ILL32(0x00103023)   /* sd x1 (odd rs2) */
#else
  ILL32(0x00003003)   /* load funct3 011 (ld) */
  ILL32(0x00003023)   /* store funct3 011 (sd) */
#endif
  ILL32(0x40001013)   /* slli with funct7 0100000 */
  ILL32(0x20005013)   /* srli with funct7 0010000 */
  ILL32(0x40007033)   /* and with funct7 0100000 */
  ILL32(0x00001067)   /* jalr funct3 001 */
  ILL32(0x10200073)   /* sret */
  ILL32(0x00004073)   /* SYSTEM funct3 100 */
  ILL32(0x7b200073)   /* dret */
  TEST_NUM(6)
  ILL32(0x7c302573)   /* csrr a0, 0x7c3 (unimplemented custom) */
  ILL32(0x18002573)   /* csrr a0, satp */
  ILL32(0xf1451073)   /* csrw mhartid, a0 (read-only) */
  ILL32(0xf1156073)   /* csrrsi zero, mvendorid, 10 (read-only) */
  TEST_NUM(7)
  PMP_ALLOW_ALL
  /* User mode: MRET and M-mode CSRs are illegal. */
  la    a0, 1f
  csrw  mepc, a0
  li    a0, 0x1800
  csrc  mstatus, a0
  mret
1:
  ILL32(0x30200073)   /* mret */
  ILL32(0x34002573)   /* csrr a0, mscratch */
  ILL32(0x30029073)   /* csrw mstatus, t0 */
  ecall
  CHECK(a3, 8)
  TEST_NUM(8)
  addi  s0, s0, 1
  CHECK_REG(s1, s0)
  lw    ra, -4(sp)
  li    a0, 0
  ret
#include "trap_skip.inc"
