#include <stdint.h>
#include <zlib.h>

#define MESSAGE_MAX 4096

static unsigned char message[MESSAGE_MAX];
static unsigned message_len;

void crc_ref_reset(void) { message_len = 0; }

void crc_ref_byte(unsigned char value)
{
    if (message_len < MESSAGE_MAX)
        message[message_len++] = value;
}

unsigned crc_ref_value(void)
{
    return (unsigned)crc32(0L, message, message_len);
}
