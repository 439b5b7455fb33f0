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

static unsigned int be16(const unsigned char *bytes, unsigned int at)
{
    return ((unsigned int)bytes[at] << 8) | bytes[at + 1];
}

/* A receiver's check of a UDP or TCP checksum. The IP header starts at byte ip, and
   everything else is read from the frame's own headers. Returns the folded sum over the
   pseudo-header and the segment with its checksum field, which is 0xFFFF when the checksum
   holds, -2 for UDP over IPv4 without a checksum, and -1 for a frame that carries neither
   transport or whose lengths do not fit it. */
int tb_transport_sum(const svOpenArrayHandle data, unsigned int length, unsigned int ip)
{
    const unsigned char *bytes = (const unsigned char *)svGetArrayPtr(data);
    unsigned int segment_at, segment_length, protocol, version;
    unsigned long sum = 0;
    unsigned int i;

    if (ip + 20 > length)
        return -1;
    version = bytes[ip] >> 4;
    if (version == 4) {
        unsigned int header = 4 * (bytes[ip] & 15);
        if (header < 20 || ip + header > length || be16(bytes, ip + 2) < header)
            return -1;
        protocol = bytes[ip + 9];
        segment_at = ip + header;
        segment_length = be16(bytes, ip + 2) - header;
        for (i = 12; i < 20; i += 2)
            sum += be16(bytes, ip + i);
    } else if (version == 6 && ip + 40 <= length) {
        protocol = bytes[ip + 6];
        segment_at = ip + 40;
        segment_length = be16(bytes, ip + 4);
        for (i = 8; i < 40; i += 2)
            sum += be16(bytes, ip + i);
    } else {
        return -1;
    }

    if (protocol == 17) {
        if (segment_at + 8 > length)
            return -1;
        if (version == 4 && be16(bytes, segment_at + 6) == 0)
            return -2;
        /* the UDP length bounds the segment */
        if (be16(bytes, segment_at + 4) > segment_length || be16(bytes, segment_at + 4) < 8)
            return -1;
        segment_length = be16(bytes, segment_at + 4);
    } else if (protocol != 6 || segment_length < 20) {
        return -1;
    }
    if (segment_at + segment_length > length)
        return -1;

    sum += protocol + segment_length;
    for (i = 0; i + 1 < segment_length; i += 2)
        sum += be16(bytes, segment_at + i);
    if (segment_length & 1)
        sum += (unsigned int)bytes[segment_at + segment_length - 1] << 8;
    while (sum >> 16)
        sum = (sum & 0xffff) + (sum >> 16);
    return (int)sum;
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
