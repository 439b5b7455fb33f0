#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef uLong (*crc32_fn)(uLong, const Bytef *, uInt);

/* zlib is opened at run time, so the simulator needs no link option. */
static crc32_fn zlib_crc32(void)
{
    static crc32_fn fn = NULL;
    if (fn == NULL) {
        void *lib = dlopen("libz.so.1", RTLD_NOW);
        if (lib != NULL) {
            fn = (crc32_fn)dlsym(lib, "crc32");
        }
        if (fn == NULL) {
            fprintf(stderr, "tx_enc.c: zlib crc32 not found\n");
            exit(1);
        }
    }
    return fn;
}

/* Running zlib CRC-32 over up to eight bytes, byte 0 in bits 7:0. */
uint32_t tb_tx_crc32(uint32_t crc, uint64_t data, int32_t nbytes)
{
    uint8_t bytes[8];
    for (int index = 0; index < 8; index++) {
        bytes[index] = (uint8_t)(data >> (8 * index));
    }
    return (uint32_t)zlib_crc32()((uLong)crc, bytes, (uInt)nbytes);
}

/* Adds the big-endian 16-bit words of up to eight bytes to a running sum.
   Byte 0 is in bits 7:0 and is the high byte of the first word. A last odd
   byte is the high byte of a word whose low byte is zero. */
uint32_t tb_tx_sum16(uint32_t sum, uint64_t data, int32_t nbytes)
{
    for (int index = 0; index < nbytes; index += 2) {
        uint32_t high = (uint32_t)(data >> (8 * index)) & 0xFFu;
        uint32_t low = 0;
        if (index + 1 < nbytes) {
            low = (uint32_t)(data >> (8 * (index + 1))) & 0xFFu;
        }
        sum += (high << 8) | low;
    }
    return sum;
}

/* Folds the carries of a running sum back into 16 bits. */
uint32_t tb_tx_fold16(uint32_t sum)
{
    while (sum > 0xFFFFu) {
        sum = (sum & 0xFFFFu) + (sum >> 16);
    }
    return sum;
}

#ifdef __cplusplus
}
#endif
