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

#ifdef __cplusplus
}
#endif
