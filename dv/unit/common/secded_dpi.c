#include <stdint.h>

/* columns of H, data bits first and then the eight check bits */
static uint8_t column[72];
static int16_t position[256];
static int built;

static int weight(unsigned value)
{
    int count = 0;
    for (; value; value >>= 1)
        count += value & 1;
    return count;
}

static void build(void)
{
    int index = 0;

    /* weight-3 columns in ascending order of their lowest, middle, top bit */
    for (int a = 0; a < 8; a++)
        for (int b = a + 1; b < 8; b++)
            for (int c = b + 1; c < 8; c++)
                column[index++] = (uint8_t)((1u << a) | (1u << b) | (1u << c));

    /* weight-5 columns, rotations of 0x1f */
    for (int r = 0; r < 8; r++)
        column[index++] = (uint8_t)(((0x1fu << r) | (0x1fu >> (8 - r))) & 0xffu);

    for (int i = 0; i < 8; i++)
        column[index++] = (uint8_t)(1u << i);

    for (int s = 0; s < 256; s++)
        position[s] = -1;
    for (int j = 0; j < 72; j++)
        position[column[j]] = (int16_t)j;
    built = 1;
}

/* returns 0 when H is a valid Hsiao matrix */
int ref_self_check(void)
{
    int row_weight[8] = {0};

    if (!built)
        build();
    for (int j = 0; j < 72; j++) {
        if (weight(column[j]) % 2 == 0)
            return 1;
        for (int k = 0; k < j; k++)
            if (column[k] == column[j])
                return 2;
        for (int i = 0; i < 8; i++)
            row_weight[i] += (column[j] >> i) & 1;
    }
    for (int i = 0; i < 8; i++)
        if (row_weight[i] != 27)
            return 3;
    return 0;
}

unsigned char ref_check_bits(uint64_t data)
{
    uint8_t check = 0;

    if (!built)
        build();
    for (int j = 0; j < 64; j++)
        if ((data >> j) & 1)
            check ^= column[j];
    return check;
}

/* 0 clean, 1 corrected, 2 uncorrectable */
int ref_decode(uint64_t data, unsigned char check, uint64_t *data_out)
{
    uint8_t syndrome = (uint8_t)(check ^ ref_check_bits(data));
    int j;

    *data_out = data;
    if (syndrome == 0)
        return 0;
    j = position[syndrome];
    if (j < 0)
        return 2;
    if (j < 64)
        *data_out = data ^ ((uint64_t)1 << j);
    return 1;
}
