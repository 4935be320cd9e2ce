/* Control core: RV32E register limit. Every use of x16-x31 as rd, rs1 or rs2 in each
 * instruction format, and the compressed forms with a full 5-bit register field, must trap
 * with cause 2 and mtval = the instruction. (Not compared with QEMU, which does not check
 * the limit.) */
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
  TEST_NUM(1)
  ILL32(0x00000813)   /* addi x16, x0, 0 */
  ILL32(0x00080513)   /* addi a0, x16, 0 */
  ILL32(0x01150533)   /* add a0, a0, x17 */
  ILL32(0x00f80933)   /* add x18, x16, x15 */
  ILL32(0x000829b7)   /* lui x19, 0x82 */
  ILL32(0x00000a17)   /* auipc x20, 0 */
  ILL32(0x00000aef)   /* jal x21, 0 */
  ILL32(0x000b0067)   /* jalr x0, 0(x22) */
  ILL32(0x01f50463)   /* beq a0, x31, +8 */
  ILL32(0x000c2503)   /* lw a0, 0(x24) */
  ILL32(0x01952023)   /* sw x25, 0(a0) */
  ILL32(0x02ad0533)   /* mul a0, x26, a0 */
  ILL32(0x34002df3)   /* csrr x27, mscratch */
  ILL32(0x340e1073)   /* csrw mscratch, x28 */
  TEST_NUM(2)
  ILL16(0x4841)       /* c.li x16, 16 */
  ILL16(0x08c1)       /* c.addi x17, 16 */
  ILL16(0x8946)       /* c.mv x18, x17 */
  ILL16(0x99c6)       /* c.add x19, x17 */
  ILL16(0x4a02)       /* c.lwsp x20, 0(sp) */
  ILL16(0xc056)       /* c.swsp x21, 0(sp) */
  ILL16(0x0b06)       /* c.slli x22, 1 */
  ILL16(0x8b82)       /* c.jr x23 */
  ILL16(0x6c05)       /* c.lui x24, 1 */
  TEST_NUM(3)
  CHECK_REG(s1, s0)
  lw    ra, -4(sp)
  li    a0, 0
  ret
#include "trap_skip.inc"
