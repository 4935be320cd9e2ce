/* Compute hart: branch-heavy code. A 32-bit LFSR drives data-dependent branches in a nested
 * loop; the number of taken paths is counted with branches and, independently, computed
 * without branches (bit extraction and addition). Recursive calls exercise the return
 * address stack beyond its depth. */
#include "idscp_test.h"
  .text
  .globl main
main:
  addi  sp, sp, -16
  sw    ra, 12(sp)
  TEST_NUM(1)
  li    s0, 0xace1ace1
  li    s1, 0
  li    a5, 0
  li    a4, 200
1:
  /* LFSR step (taps 32, 22, 2, 1). */
  srli  t0, s0, 0
  srli  t1, s0, 10
  xor   t0, t0, t1
  srli  t1, s0, 30
  xor   t0, t0, t1
  srli  t1, s0, 31
  xor   t0, t0, t1
  andi  t0, t0, 1
  slli  s0, s0, 1
  or    s0, s0, t0
  /* Branchy count of bits 0, 3 and 7. */
  andi  t1, s0, 1
  beqz  t1, 2f
  addi  s1, s1, 1
2:
  andi  t1, s0, 8
  bnez  t1, 3f
  j     4f
3:
  addi  s1, s1, 1
4:
  andi  t1, s0, 0x80
  beq   t1, zero, 5f
  addi  s1, s1, 1
5:
  /* Branchless count. */
  andi  t1, s0, 1
  add   a5, a5, t1
  srli  t1, s0, 3
  andi  t1, t1, 1
  add   a5, a5, t1
  srli  t1, s0, 7
  andi  t1, t1, 1
  add   a5, a5, t1
  addi  a4, a4, -1
  bnez  a4, 1b
  CHECK_REG(s1, a5)
  TEST_NUM(2)
  li    a0, 12
  call  fib
  CHECK(a0, 144)
  TEST_NUM(3)
  li    a0, 6
  call  depth
  CHECK(a0, 21)
  lw    ra, 12(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

/* fib(n), recursive. */
fib:
  li    t0, 2
  blt   a0, t0, 9f
  addi  sp, sp, -16
  sw    ra, 12(sp)
  sw    s0, 8(sp)
  sw    a0, 4(sp)
  addi  a0, a0, -1
  call  fib
  mv    s0, a0
  lw    a0, 4(sp)
  addi  a0, a0, -2
  call  fib
  add   a0, a0, s0
  lw    s0, 8(sp)
  lw    ra, 12(sp)
  addi  sp, sp, 16
9:
  ret

/* depth(n) = n + depth(n - 1), depth(0) = 0: six nested calls. */
depth:
  beqz  a0, 8f
  addi  sp, sp, -16
  sw    ra, 12(sp)
  sw    a0, 8(sp)
  addi  a0, a0, -1
  call  depth
  lw    t0, 8(sp)
  add   a0, a0, t0
  lw    ra, 12(sp)
  addi  sp, sp, 16
8:
  ret
