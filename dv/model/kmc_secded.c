#include "kmc_secded.h"

static unsigned char column_table[64];
static int column_bit[256];
static int table_ready;

static int weight(unsigned value)
{
    int count = 0;

    while (value) {
        count += value & 1u;
        value >>= 1;
    }
    return count;
}

/* COLUMN TABLE */
static void build_table(void)
{
    int next = 0;
    unsigned value;

    for (value = 0; value < 256; value++)
        column_bit[value] = -1;
    for (value = 0; value < 256 && next < 56; value++)
        if (weight(value) == 3)
            column_table[next++] = (unsigned char)value;
    for (value = 0; value < 256 && next < 64; value++)
        if (weight(value) == 5)
            column_table[next++] = (unsigned char)value;
    for (next = 0; next < 64; next++)
        column_bit[column_table[next]] = next;
    table_ready = 1;
}

unsigned char kmc_secded_column(int bit)
{
    if (!table_ready)
        build_table();
    return column_table[bit & 63];
}

/* ENCODE */
unsigned char kmc_secded_encode(long long unsigned data)
{
    unsigned check = 0;
    int bit;

    if (!table_ready)
        build_table();
    for (bit = 0; bit < 64; bit++)
        if ((data >> bit) & 1u)
            check ^= column_table[bit];
    return (unsigned char)check;
}

int kmc_secded_syndrome(long long unsigned data, unsigned char check)
{
    return (kmc_secded_encode(data) ^ check) & 0xff;
}

/* DECODE */
int kmc_secded_decode(long long unsigned data, unsigned char check, long long unsigned *corrected)
{
    int syndrome = kmc_secded_syndrome(data, check);

    if (corrected)
        *corrected = data;
    if (syndrome == 0)
        return KMC_SECDED_CLEAN;
    if (weight((unsigned)syndrome) == 1)
        return KMC_SECDED_CORRECTED;
    if (column_bit[syndrome] >= 0) {
        if (corrected)
            *corrected = data ^ (1ull << column_bit[syndrome]);
        return KMC_SECDED_CORRECTED;
    }
    return KMC_SECDED_UNCORRECTABLE;
}
