/* Link cell reference checks */

#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Unpack one 128-bit beat, byte i from bits [8i+7:8i] */
static void beat_bytes(const svBitVecVal *beat, unsigned char *bytes)
{
  for (int i = 0; i < 16; i++) {
    bytes[i] = (unsigned char)((beat[i / 4] >> (8 * (i % 4))) & 0xff);
  }
}

/* Continue a zlib CRC-32 over one beat; start from zero */
unsigned int ref_crc32(unsigned int crc, const svBitVecVal *beat)
{
  unsigned char bytes[16];
  beat_bytes(beat, bytes);
  return (unsigned int)crc32((uLong)crc, bytes, 16);
}

/* CRC-16 CCITT over header bytes 2 to 15, most significant bit first */
unsigned int ref_hec(const svBitVecVal *beat)
{
  unsigned char bytes[16];
  unsigned int crc = 0xffff;
  beat_bytes(beat, bytes);
  for (int i = 2; i < 16; i++) {
    crc ^= (unsigned int)bytes[i] << 8;
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc & 0x8000) ? ((crc << 1) ^ 0x1021) : (crc << 1);
      crc &= 0xffff;
    }
  }
  return crc;
}

#ifdef __cplusplus
}
#endif
