/* zlib's crc32 over the bytes the testbench pushed. */
#include <stdint.h>
#include <zlib.h>

#define MAX_BYTES 4096

static unsigned char frame[MAX_BYTES];
static int length;

void ref_clear(void) { length = 0; }

void ref_push(int value) {
  if (length < MAX_BYTES) frame[length++] = (unsigned char)value;
}

uint32_t ref_crc(void) { return (uint32_t)crc32(crc32(0L, Z_NULL, 0), frame, length); }
