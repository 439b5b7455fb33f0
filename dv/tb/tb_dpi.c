#include <stdio.h>
#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static FILE *pcap_file;

unsigned int tb_zlib_crc32(const svOpenArrayHandle data, unsigned int length)
{
    const unsigned char *bytes = (const unsigned char *)svGetArrayPtr(data);
    return (unsigned int)crc32(0L, bytes, length);
}

static void put_u32(uint32_t value)
{
    fwrite(&value, 4, 1, pcap_file);
}

/* Nanosecond pcap, link type Ethernet; records hold the frame without its FCS. */
int tb_pcap_open(const char *path)
{
    pcap_file = fopen(path, "wb");
    if (!pcap_file)
        return 0;
    put_u32(0xa1b23c4du);
    fputc(2, pcap_file);
    fputc(0, pcap_file);
    fputc(4, pcap_file);
    fputc(0, pcap_file);
    put_u32(0);
    put_u32(0);
    put_u32(65535);
    put_u32(1);
    return 1;
}

void tb_pcap_write(const svOpenArrayHandle data, unsigned int length, unsigned int sec,
                   unsigned int nsec)
{
    const unsigned char *bytes = (const unsigned char *)svGetArrayPtr(data);
    if (!pcap_file)
        return;
    put_u32(sec);
    put_u32(nsec);
    put_u32(length);
    put_u32(length);
    fwrite(bytes, 1, length, pcap_file);
}

void tb_pcap_close(void)
{
    if (pcap_file)
        fclose(pcap_file);
    pcap_file = NULL;
}

#ifdef __cplusplus
}
#endif
