/* Idaho-SCP whole-complex error tests (top_err_*): compute-hart helpers. A trap recorder
 * that keeps each hart's trap count, last mcause and mtval and resumes after the faulting
 * instruction; the hart's result block in the DTCM (struct err_res, beside the mailboxes,
 * read by the control core); the CRC32 of the hart's buffer as in top_cmp_crc.h.
 *
 * QEMU comparison of the CRC32 (top_err_cache, top_err_poison): err_crc_start runs err_crc on
 * a stack place fixed per hart (__stack_top - 4 KB * hart - ERR_CRC_SP_OFF) between
 * err_crc_main and err_crc_done, and then reports. A variant top_<name>_q<k>_cmp.c defines
 * TOP_QEMU_HART k before including the program: the image is the same, code and data at the
 * same addresses, except the initial value of qemu_hart, which main reads at run time to run
 * hart k's CRC32 alone; err_crc_done then ends the program through tohost (0 when the result
 * is TOP_CRC_EXPECTED_<k>). dv/scripts/qemu_compare.py compares each hart's records from
 * err_crc_main to err_crc_done with QEMU's.
 */
#ifndef TOP_ERR_CMP_H
#define TOP_ERR_CMP_H

#include <stdint.h>
#include "top_common.h"
#include "top_err_common.h"
#include "top_expected.h"

volatile uint32_t err_cmp_trap[4][4];  /* per hart: count, mcause, mtval, unused */

__asm__(
    "  .text\n"
    "  .align 6\n"
    "err_cmp_trap_entry:\n"
    "  addi sp, sp, -16\n"
    "  sw   t0, 0(sp)\n"
    "  sw   t1, 4(sp)\n"
    "  la   t1, err_cmp_trap\n"
    "  slli t0, tp, 4\n"
    "  add  t1, t1, t0\n"
    "  lw   t0, 0(t1)\n"
    "  addi t0, t0, 1\n"
    "  sw   t0, 0(t1)\n"
    "  csrr t0, mcause\n"
    "  sw   t0, 4(t1)\n"
    "  csrr t0, mtval\n"
    "  sw   t0, 8(t1)\n"
    "  csrr t0, mepc\n"
    "  lhu  t1, 0(t0)\n"
    "  andi t1, t1, 3\n"
    "  xori t1, t1, 3\n"
    "  addi t0, t0, 2\n"
    "  bnez t1, 1f\n"
    "  addi t0, t0, 2\n"
    "1:\n"
    "  csrw mepc, t0\n"
    "  lw   t0, 0(sp)\n"
    "  lw   t1, 4(sp)\n"
    "  addi sp, sp, 16\n"
    "  mret\n");

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((noreturn)) park(void) {
  for (;;) __asm__ volatile("wfi");
}

#define ERR_CRC_SP_OFF 256u
#define TOP_QEMU_NONE  0xFFFFFFFFu
#ifndef TOP_QEMU_HART
#define TOP_QEMU_HART TOP_QEMU_NONE
#endif

extern char __stack_top[];
extern void test_exit(uint32_t code) __attribute__((noreturn));

/* Read at run time, so that the DUT image and its QEMU variants differ in this word only. */
static volatile const uint32_t qemu_hart = TOP_QEMU_HART;

static void err_cmp_trap_install(void) {
  extern char err_cmp_trap_entry[];
  uint32_t h = hart_index();
  err_cmp_trap[h][0] = 0;
  __asm__ volatile("csrw mtvec, %0" : : "r"(err_cmp_trap_entry));
}

static inline uint32_t err_lw(uint32_t addr) {
  uint32_t v;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(addr) : "memory");
  return v;
}

static inline void err_sw(uint32_t addr, uint32_t v) {
  __asm__ volatile("sw %0, 0(%1)" : : "r"(v), "r"(addr) : "memory");
}

static uint32_t __attribute__((noinline, noipa)) err_crc(uint32_t h, uint32_t len) {
  uint32_t table[256];
  uint8_t  buf[TOP_CRC_LEN];
  if (len > TOP_CRC_LEN) len = TOP_CRC_LEN;
  top_crc32_table(table);
  top_fill(buf, len, h);
  return top_crc32(table, buf, len);
}

/* Copies the trap record into the result block, then reports result and done. */
static void __attribute__((noreturn)) err_report(const volatile struct top_args *a, uint32_t h,
                                                 uint32_t result, uint32_t value);

/* The value each hart reports beside its CRC32 (a load result of the error round), kept in
 * memory from before the compared window to after it, so that no register inside the window
 * holds a value that QEMU's run cannot have. */
static volatile uint32_t err_value[4];

static void __attribute__((noinline, noipa, noreturn, used)) err_crc_done(uint32_t h,
                                                                          uint32_t crc) {
  static const uint32_t expected[4] = {
    TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
  };
  if (qemu_hart != TOP_QEMU_NONE) test_exit(crc == expected[h & 3u] ? 0u : 1u);
  err_report((const volatile struct top_args *)TOP_ARGS, h, crc, err_value[h & 3u]);
}

static void __attribute__((noinline, noipa, noreturn, used)) err_crc_main(uint32_t h,
                                                                          uint32_t len) {
  err_crc_done(h, err_crc(h, len));
}

/* Runs err_crc(h, len) on the hart's fixed stack place and reports the result with value
 * (err_report); does not return. */
static inline void __attribute__((noreturn)) err_crc_start(uint32_t h, uint32_t len,
                                                           uint32_t value) {
  register uint32_t a0 __asm__("a0") = h;
  register uint32_t a1 __asm__("a1") = len;
  uint32_t          sp = (uint32_t)(uintptr_t)__stack_top - (h << 12) - ERR_CRC_SP_OFF;
  err_value[h & 3u] = value;
  __asm__ volatile("mv sp, %2\n\tj err_crc_main" : : "r"(a0), "r"(a1), "r"(sp) : "memory");
  __builtin_unreachable();
}

static void err_report(const volatile struct top_args *a, uint32_t h, uint32_t result,
                       uint32_t value) {
  struct top_mbox *mb = (struct top_mbox *)a->mbox + h;
  volatile struct err_res *r = (volatile struct err_res *)(a->mbox + ERR_RES_OFF) + h;
  r->traps  = err_cmp_trap[h][0];
  r->mcause = err_cmp_trap[h][1];
  r->mtval  = err_cmp_trap[h][2];
  r->value  = value;
  mb->result = result;
  mb->done   = TOP_DONE(h);
  park();
}

#endif
