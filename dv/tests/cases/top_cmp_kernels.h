/* Idaho-SCP whole-complex programs: per-hart compute kernels, selected by the hart index, so
 * that the harts of one run execute different code on different data at different addresses
 * (the multi-hart top-level tests, test plan section "Top-level retirement comparison").
 * Each kernel works on its own static buffer (bss of the compute image, one per hart) and
 * returns a 32-bit result whose expected value dv/tests/cases/top_expected.py computes
 * independently in Python (TOP_KERNEL_EXPECTED_<h>):
 *   hart 0  table-driven CRC32 over TOP_K0_LEN bytes, byte i = (i * 13 + 5) & 0xff;
 *   hart 1  Fletcher-32 over TOP_K1_WORDS 16-bit words, word i = (i * 0x9E37 + 0x1234);
 *   hart 2  a mix of multiply, divide, remainder, shifts and data-dependent branches driven
 *           by xorshift32 (seed TOP_K2_SEED) over a TOP_K2_WORDS-word array it fills;
 *   hart 3  bitwise CRC32 (no table) over TOP_K3_LEN bytes, byte i = (i * 29 + 77) & 0xff.
 * top_kernel_step() runs one unit of the kernel and returns 1 when it is done, so that a
 * program can count progress between units; top_kernel_run() runs the whole kernel a number of
 * times (each run from its initialisation) and returns the result, inverted when two runs
 * disagree so that it cannot match.
 */
#ifndef TOP_CMP_KERNELS_H
#define TOP_CMP_KERNELS_H

#include <stdint.h>
#include "top_common.h"
#include "top_expected.h"

static uint8_t  k0_buf[TOP_K0_LEN];
static uint32_t k0_table[256];
static uint16_t k1_buf[TOP_K1_WORDS];
static uint32_t k2_buf[TOP_K2_WORDS];
static uint8_t  k3_buf[TOP_K3_LEN];

struct top_kernel {
  uint32_t hart;
  uint32_t i;      /* next unit */
  uint32_t a;      /* running state */
  uint32_t b;
};

static void top_kernel_init(struct top_kernel *k, uint32_t hart) {
  k->hart = hart;
  k->i = 0;
  switch (hart) {
    case 0:
      top_crc32_table(k0_table);
      for (uint32_t i = 0; i < TOP_K0_LEN; i++) k0_buf[i] = (uint8_t)(i * 13u + 5u);
      k->a = 0xFFFFFFFFu;
      break;
    case 1:
      for (uint32_t i = 0; i < TOP_K1_WORDS; i++) k1_buf[i] = (uint16_t)(i * 0x9E37u + 0x1234u);
      k->a = 0xFFFFu;
      k->b = 0xFFFFu;
      break;
    case 2: {
      uint32_t x = TOP_K2_SEED;
      for (uint32_t i = 0; i < TOP_K2_WORDS; i++) {
        x ^= x << 13;
        x ^= x >> 17;
        x ^= x << 5;
        k2_buf[i] = x;
      }
      k->a = TOP_K2_SEED;
      k->b = 0;
      break;
    }
    default:
      for (uint32_t i = 0; i < TOP_K3_LEN; i++) k3_buf[i] = (uint8_t)(i * 29u + 77u);
      k->a = 0xFFFFFFFFu;
      break;
  }
}

/* One unit: a byte (CRC32), a word (Fletcher-32, the mix). Returns 1 when the kernel is done. */
static int top_kernel_step(struct top_kernel *k) {
  uint32_t i = k->i++;
  switch (k->hart) {
    case 0:
      k->a = k0_table[(k->a ^ k0_buf[i]) & 0xFFu] ^ (k->a >> 8);
      return k->i >= TOP_K0_LEN;
    case 1:
      k->a = (k->a + k1_buf[i]) % 65535u;
      k->b = (k->b + k->a) % 65535u;
      return k->i >= TOP_K1_WORDS;
    case 2: {
      uint32_t v = k2_buf[i];
      uint32_t d = (v >> 7) | 1u;
      uint32_t s = k->a;
      if (v & 1u) {
        s = s * 0x01000193u + (v / d);
      } else if (v & 2u) {
        s = (s ^ (v % d)) + (s << (v & 31u));
      } else {
        s = s - (uint32_t)((int32_t)v / (int32_t)(d | 0x100u)) + (s >> (v & 15u));
      }
      k->a = s;
      k->b += (uint32_t)(((uint64_t)v * s) >> 32);
      return k->i >= TOP_K2_WORDS;
    }
    default: {
      uint32_t c = k->a ^ k3_buf[i];
      for (int b = 0; b < 8; b++) c = (c & 1u) ? (0xEDB88320u ^ (c >> 1)) : (c >> 1);
      k->a = c;
      return k->i >= TOP_K3_LEN;
    }
  }
}

static uint32_t top_kernel_result(const struct top_kernel *k) {
  switch (k->hart) {
    case 0:  return ~k->a;
    case 1:  return (k->b << 16) | k->a;
    case 2:  return k->a ^ k->b;
    default: return ~k->a;
  }
}

static uint32_t __attribute__((noinline)) top_kernel_run(uint32_t hart, uint32_t runs) {
  struct top_kernel k;
  uint32_t          first = 0;
  uint32_t          diff = 0;
  for (uint32_t r = 0; r < runs; r++) {
    uint32_t v;
    top_kernel_init(&k, hart);
    while (!top_kernel_step(&k)) {
    }
    v = top_kernel_result(&k);
    if (r == 0) first = v;
    diff |= v ^ first;
  }
  return diff != 0 ? ~first : first;
}

#endif
