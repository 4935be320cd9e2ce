/* Compute hart: the RV32I/M/C checks of ctrl_branch.S, run on a compute hart, after branches
 * whose rs2 is a late result right behind its producer (checks 200 to 205). */
#include "idscp_test.h"
#include "cmp_late_rs2.inc"
#define main ctrl_branch_main
#include "ctrl_branch.S"
#undef main
  .text
  .globl main
main:
  LATE_RS2_BRANCHES
  j     ctrl_branch_main
