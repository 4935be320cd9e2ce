/* Compute harts: the table-driven CRC32 of ctrl_crc32.c (each hart with its own table and
 * message). */
#include "ctrl_crc32.c"
