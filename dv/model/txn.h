#ifndef KMC_TXN_H
#define KMC_TXN_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* CONFIGURATION */
void txn_seed(int seed);
unsigned int txn_rand(void);
void txn_configure(const svBitVecVal *map, int num_ports, int num_channels, int ecc_enable);
void txn_set_unwritten(int mode, int value);
void txn_clear(void);

/* ADDRESS MAP */
int txn_decode(long long addr, int *channel, int *rank, int *bank, int *row, int *lcol);
long long txn_encode(int channel, int rank, int bank, int row, int lcol);

/* WRITES */
int txn_write_new(int port, int id, long long addr, int len, int size, int burst, int strb_mode);
void txn_write_beat(int handle, int beat, svBitVecVal *data, svBitVecVal *strb);
void txn_aw_accept(int handle, long long cycle);
int txn_aw_done(int handle);
int txn_write_done(int handle);
void txn_w_accept(int handle, int beat, long long cycle);
int txn_b(int port, int id, int resp, long long cycle);

/* READS */
int txn_read_new(int port, int id, long long addr, int len, int size, int burst);
void txn_ar_accept(int handle, long long cycle);
int txn_r(int port, int id, const svBitVecVal *data, int resp, int last, long long cycle);

/* ECC ERRORS: kinds of an injected error */
#define TXN_ECC_CORRECTABLE 0
#define TXN_ECC_UNCORRECTABLE 1
#define TXN_ECC_MAYBE 2
int txn_ecc_inject(long long addr, int word, int kind, long long cycle);
int txn_ecc_word_clean(long long addr, int word);

/* TESTBENCH EXPORT: word of the PHY model's fill for a never-written line */
int tb_unwritten_word(int rank, int bank, int row, int lcol, int word);

/* STATUS */
int txn_outstanding(int port);
long long txn_oldest(int port, int print);
long long txn_checked(void);
int txn_errors(void);
long long txn_lines(int kind);
void txn_report(void);

#ifdef __cplusplus
}
#endif

#endif
