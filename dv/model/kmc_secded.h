#ifndef KMC_SECDED_H
#define KMC_SECDED_H

#ifdef __cplusplus
extern "C" {
#endif

/* DECODE RESULTS */
#define KMC_SECDED_CLEAN 0
#define KMC_SECDED_CORRECTED 1
#define KMC_SECDED_UNCORRECTABLE 2

/* Syndrome of a poisoned word: check bits 1:0 inverted */
#define KMC_SECDED_POISON 0x03u

unsigned char kmc_secded_column(int bit);
unsigned char kmc_secded_encode(long long unsigned data);
int kmc_secded_decode(long long unsigned data, unsigned char check, long long unsigned *corrected);
int kmc_secded_syndrome(long long unsigned data, unsigned char check);

#ifdef __cplusplus
}
#endif

#endif
