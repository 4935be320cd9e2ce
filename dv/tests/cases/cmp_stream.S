/* Compute hart: streaming-load kernel for the load bandwidth measurement. Each hart sums
 * STREAM_WORDS words of its own 16 KB block of the memory window with eight independent
 * loads per iteration. The block holds word i = i * 0x9e3779b9 (assembled into the image);
 * the expected sum K * n * (n - 1) / 2 is computed by the program with a multiply, which is
 * independent of the load path. */
#include "idscp_test.h"
#define STREAM_WORDS 4096
#define STREAM_K 0x9e3779b9
  .section .data
  .align 6
stream_buf:
  .set i, 0
  .rept STREAM_WORDS
  .word (i * STREAM_K) & 0xffffffff
  .set i, i + 1
  .endr
  .text
  .globl main
main:
  la    a0, stream_buf
  li    a1, STREAM_WORDS
  li    a2, 0
1:
  lw    t0, 0(a0)
  lw    t1, 4(a0)
  lw    t2, 8(a0)
  lw    t3, 12(a0)
  lw    t4, 16(a0)
  lw    t5, 20(a0)
  lw    t6, 24(a0)
  lw    a3, 28(a0)
  add   a2, a2, t0
  add   a2, a2, t1
  add   a2, a2, t2
  add   a2, a2, t3
  add   a2, a2, t4
  add   a2, a2, t5
  add   a2, a2, t6
  add   a2, a2, a3
  addi  a0, a0, 32
  addi  a1, a1, -8
  bnez  a1, 1b
  TEST_NUM(1)
  li    a4, STREAM_WORDS
  addi  a5, a4, -1
  mul   a4, a4, a5
  srli  a4, a4, 1
  li    a5, STREAM_K
  mul   a4, a4, a5
  CHECK_REG(a2, a4)
  PASS
