/* Idaho-SCP whole-complex programs (top_*): conventions shared by the control-core part
 * (top_<name>_ctrl.c), the compute part (top_<name>_cmp.c) and the top-level testbench
 * (dv/tb/top). See doc/testplan.rst, section "Top level".
 *
 * Testbench devices in the device window (stores only; the testbench sees them in the
 * retirement trace by their hart address, the store itself goes out on the AXI4 manager):
 *   TOP_CONSOLE       control core: sb of one character; '\n' ends a line, which the
 *                     testbench prints as "CONSOLE: <line>"
 *   TOP_IRQ_RAISE     any core: the interrupt agent raises a source after a delay
 *   TOP_IRQ_ACK       any core: acknowledges a source (a level source drops)
 * Benchmark markers (compute harts, cacheable stores into the memory window):
 *   TOP_MARK(h)       hart h: sw of TOP_MARK_CRC_BEGIN / _END around the measured CRC32
 *                     passes, TOP_MARK_STREAM_BEGIN / _END around the streaming loads
 * Argument block (memory window, written by the control core through its uncached AXI4 path
 * before it releases any hart, read by the harts through the data cache): struct top_args.
 * Mailboxes (DTCM, first word past the control core's private window, one per hart):
 *   struct top_mbox: the hart writes result, then done = TOP_DONE(h).
 * AXI windows: the control core maps the memory window to SoC address 0x10_8000_0000 and the
 * device window to 0x10_4000_0000 (the testbench preloads the compute image there:
 * +mem_win_base=1080000000).
 */
#ifndef TOP_COMMON_H
#define TOP_COMMON_H

#define TOP_CONSOLE          0x40000000u
#define TOP_IRQ_RAISE        0x40000010u  /* sw (delay << 8) | (edge << 7) | source */
#define TOP_IRQ_ACK          0x40000014u  /* sw source: acknowledge (a level source drops) */
#define TOP_MEM_WIN_FIELD    0x021u  /* MEM_WIN_BASE.BASE: 0x21 * 2 GB = 0x10_8000_0000 */
#define TOP_DEV_WIN_FIELD    0x041u  /* DEV_WIN_BASE.BASE: 0x41 * 1 GB = 0x10_4000_0000 */

#define TOP_CMP_ENTRY        0x80000000u  /* _start of every compute image (sw/link/cmp.ld) */
#define TOP_ARGS             0x80040000u  /* just above the compute stacks */
#define TOP_MARK_BASE        0x80040100u
#define TOP_MARK(h)          (TOP_MARK_BASE + 4u * (unsigned)(h))
#define TOP_MARK_CRC_BEGIN   1u
#define TOP_MARK_CRC_END     2u
#define TOP_MARK_STREAM_BEGIN 3u
#define TOP_MARK_STREAM_END  4u

#define TOP_DONE(h)          (0x600D0000u | (unsigned)(h))

/* CRC32 buffers: hart h uses byte i = (i * 7 + 3 + h) & 0xff, TOP_CRC_LEN bytes (the
 * expected values TOP_CRC_EXPECTED_<h> come from dv/tests/cases/top_expected.py). */
#define TOP_CRC_PASSES       3  /* one warm-up pass, then TOP_CRC_PASSES - 1 measured ones */

/* Streaming loads: hart h sums the 32-bit words of
 * [TOP_STREAM_BASE + h * TOP_STREAM_STRIDE, + TOP_STREAM_BYTES). The regions are 4 KB apart
 * beyond their size, so that harts streaming in step do not fall into the same cache sets. */
#define TOP_STREAM_BASE      0x80100000u
#define TOP_STREAM_BYTES     0x10000u  /* 64 KB per hart: four times the largest data cache */
#define TOP_STREAM_STRIDE    0x11000u

/* Control-core exit codes (tohost code; 0 passes). */
#define TOP_ERR_ID           1  /* SYSCTRL_ID reads wrong */
#define TOP_ERR_CONFIG       2  /* SYSCTRL_CONFIG is no shipped configuration */
#define TOP_ERR_WINDOW       3  /* a window register does not read back */
#define TOP_ERR_HRC          4  /* a hart run controller register reads wrong */
#define TOP_ERR_ARGS         5  /* the argument block does not read back over AXI4 */
#define TOP_ERR_TIMEOUT      6  /* a hart did not report within the polling limit */
#define TOP_ERR_RESULT       7  /* a hart's result is wrong */
#define TOP_ERR_DTCM         8  /* a DTCM word does not read back */
#define TOP_ERR_CRC          9  /* the control core's own CRC32 is wrong */

#ifndef __ASSEMBLER__
#include <stdint.h>

struct top_args {
  uint32_t mbox;    /* address of the mailbox array (DTCM) */
  uint32_t nharts;  /* harts released */
  uint32_t len;     /* CRC32 buffer length in bytes */
  uint32_t magic;   /* TOP_ARGS_MAGIC: the block was written */
};
#define TOP_ARGS_MAGIC 0xA5C3F00Du

struct top_mbox {
  volatile uint32_t done;
  volatile uint32_t result;
  uint32_t          pad[2];
};

static inline void top_wr32(uint32_t addr, uint32_t value) {
  *(volatile uint32_t *)addr = value;
}

static inline uint32_t top_rd32(uint32_t addr) {
  return *(volatile uint32_t *)addr;
}

/* Table-driven CRC32 (IEEE 802.3, reflected polynomial 0xEDB88320). */
static inline void top_crc32_table(uint32_t table[256]) {
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int k = 0; k < 8; k++) c = (c & 1u) ? (0xEDB88320u ^ (c >> 1)) : (c >> 1);
    table[i] = c;
  }
}

static inline uint32_t top_crc32(const uint32_t table[256], const uint8_t *buf, uint32_t len) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint32_t i = 0; i < len; i++) crc = table[(crc ^ buf[i]) & 0xFFu] ^ (crc >> 8);
  return ~crc;
}

static inline void top_fill(uint8_t *buf, uint32_t len, uint32_t hart) {
  for (uint32_t i = 0; i < len; i++) buf[i] = (uint8_t)(i * 7u + 3u + hart);
}
#endif
#endif
