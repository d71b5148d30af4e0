#include <stdio.h>

#include "kmc_secded.h"

static unsigned long long state = 0x9e3779b97f4a7c15ull;

static unsigned long long next_random(void)
{
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
}

/* Flip bit 0..63 of the data or bit 64..71 of the check byte */
static void flip(unsigned long long *data, unsigned char *check, int bit)
{
    if (bit < 64)
        *data ^= 1ull << bit;
    else
        *check ^= (unsigned char)(1u << (bit - 64));
}

int main(void)
{
    static const unsigned long long fixed[] = {0, ~0ull, 0x0123456789abcdefull, 0x8000000000000001ull};
    long errors = 0;
    long cases = 0;
    int sample;
    int first;
    int second;

    /* COLUMNS */
    for (first = 0; first < 64; first++) {
        unsigned char column = kmc_secded_column(first);
        int ones = __builtin_popcount(column);

        if ((first < 56 && ones != 3) || (first >= 56 && ones != 5) ||
            (first > 0 && first != 56 && column <= kmc_secded_column(first - 1))) {
            printf("ERROR column %d = 0x%02x\n", first, column);
            errors++;
        }
        if (kmc_secded_encode(1ull << first) != column) {
            printf("ERROR encode of bit %d\n", first);
            errors++;
        }
    }
    if (kmc_secded_column(0) != 0x07 || kmc_secded_column(55) != 0xe0 ||
        kmc_secded_column(56) != 0x1f || kmc_secded_column(63) != 0x57) {
        printf("ERROR column table ends\n");
        errors++;
    }

    for (sample = 0; sample < 36; sample++) {
        unsigned long long data = sample < 4 ? fixed[sample] : next_random();
        unsigned char check = kmc_secded_encode(data);
        unsigned long long result;

        /* CLEAN WORD */
        cases++;
        if (kmc_secded_decode(data, check, &result) != KMC_SECDED_CLEAN || result != data) {
            printf("ERROR clean word %016llx\n", (unsigned long long)data);
            errors++;
        }

        /* SINGLE-BIT ERRORS */
        for (first = 0; first < 72; first++) {
            unsigned long long bad_data = data;
            unsigned char bad_check = check;

            flip(&bad_data, &bad_check, first);
            cases++;
            if (kmc_secded_decode(bad_data, bad_check, &result) != KMC_SECDED_CORRECTED ||
                result != data) {
                printf("ERROR single bit %d of %016llx\n", first, (unsigned long long)data);
                errors++;
            }
        }

        /* DOUBLE-BIT ERRORS */
        for (first = 0; first < 72; first++)
            for (second = first + 1; second < 72; second++) {
                unsigned long long bad_data = data;
                unsigned char bad_check = check;

                flip(&bad_data, &bad_check, first);
                flip(&bad_data, &bad_check, second);
                cases++;
                if (kmc_secded_decode(bad_data, bad_check, &result) != KMC_SECDED_UNCORRECTABLE) {
                    printf("ERROR double bit %d,%d of %016llx\n", first, second,
                           (unsigned long long)data);
                    errors++;
                }
            }

        /* POISON */
        cases++;
        if (kmc_secded_decode(data, check ^ KMC_SECDED_POISON, &result) !=
            KMC_SECDED_UNCORRECTABLE) {
            printf("ERROR poison of %016llx\n", (unsigned long long)data);
            errors++;
        }
    }

    printf("%ld cases, %ld errors\n", cases, errors);
    if (errors)
        return 1;
    printf("TEST PASSED\n");
    return 0;
}
