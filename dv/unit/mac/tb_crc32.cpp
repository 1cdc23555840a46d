#include <zlib.h>

// one byte through zlib's CRC-32, seeded with 0 for the first byte of a frame
extern "C" unsigned int tb_crc32_byte(unsigned int crc, unsigned char value) {
  return static_cast<unsigned int>(crc32(crc, &value, 1));
}
