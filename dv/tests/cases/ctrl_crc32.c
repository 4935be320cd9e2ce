/* CRC32 (IEEE 802.3, reflected, table driven with a 256-entry table) over a CRC_LEN-byte
 * message, as in the benchmark of "A RISC-V Fault-Tolerant Soft-Processor Based on
 * Full/Partial Heterogeneous Dual-Core Protection", section V.C "Benchmark program setup".
 * The table and the message are built at run time; the expected value comes from Python's
 * zlib.crc32 at build time (crc32_expected.h, sw/lib/gen_crc32_expected.py). Runs on both
 * cores (cmp_crc32.c includes this file); each compute hart uses its own table and buffer. */
#include "crc32_expected.h"
#include "idscp_test.h"

#ifdef IDSCP_CMP
#define NUM_HARTS 4
#define CRC_SECTION ".bss"
#else
#define NUM_HARTS 1
#define CRC_SECTION ".shared"
#endif

#define CRC_POLY 0xEDB88320u

static unsigned int crc_table[NUM_HARTS][256] __attribute__((section(CRC_SECTION)));
static unsigned char crc_msg[NUM_HARTS][CRC_LEN] __attribute__((section(CRC_SECTION)));

static unsigned int hart_index(void) {
  unsigned int h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void crc_build_table(unsigned int *table) {
  for (unsigned int i = 0; i < 256; i++) {
    unsigned int c = i;
    for (int k = 0; k < 8; k++) c = (c & 1u) ? (CRC_POLY ^ (c >> 1)) : (c >> 1);
    table[i] = c;
  }
}

static unsigned int crc32(const unsigned int *table, const unsigned char *buf, unsigned int n) {
  unsigned int crc = 0xFFFFFFFFu;
  for (unsigned int i = 0; i < n; i++) crc = table[(crc ^ buf[i]) & 0xFFu] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

int main(void) {
  unsigned int h = hart_index();
  unsigned int *table = crc_table[h];
  unsigned char *msg = crc_msg[h];
  crc_build_table(table);
  for (unsigned int i = 0; i < CRC_LEN; i++) msg[i] = (unsigned char)(i * 7u + 3u);
  if (crc32(table, msg, 64) != CRC_EXPECTED_64) return 1;
  if (crc32(table, msg, CRC_LEN) != CRC_EXPECTED) return 2;
  return 0;
}
