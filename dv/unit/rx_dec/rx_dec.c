#include <stdint.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Running zlib CRC-32 over one more byte. Start from 0; every result is final. */
uint32_t rx_dec_crc32_byte(uint32_t crc, uint8_t data)
{
    return (uint32_t)crc32((uLong)crc, &data, 1);
}

#ifdef __cplusplus
}
#endif
