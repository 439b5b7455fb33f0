#include <stdint.h>
#include <zlib.h>

/* Some simulators build this file as C++, so keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* Running zlib CRC-32, one byte per call. Start with 0; the result is final. */
uint32_t vt_zlib_crc32_byte(uint32_t crc, uint8_t data)
{
    return (uint32_t)crc32((uLong)crc, &data, 1);
}

#ifdef __cplusplus
}
#endif
