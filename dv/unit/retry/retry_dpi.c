#include <zlib.h>

#define FLIT_CRC_BYTES 124

static unsigned char flit[FLIT_CRC_BYTES];
static unsigned flit_len;

void retry_crc_reset(void) { flit_len = 0; }

void retry_crc_byte(unsigned char value)
{
    if (flit_len < FLIT_CRC_BYTES)
        flit[flit_len++] = value;
}

unsigned retry_crc_value(void)
{
    return (unsigned)crc32(0L, flit, flit_len);
}
