#ifndef PETRI_H
#define PETRI_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PETRI_CHANNELS 2
#define PETRI_RANKS    2
#define PETRI_BANKS    16
#define PETRI_GROUPS   4

/* PHY command codes, as cmd_type */
enum petri_command {
  PETRI_NOP,
  PETRI_ACT,
  PETRI_RD,
  PETRI_WR,
  PETRI_PRE,
  PETRI_PREA,
  PETRI_REFAB,
  PETRI_REFPB,
  PETRI_REFP2B,
  PETRI_PDE,
  PETRI_PDX,
  PETRI_SRE,
  PETRI_SRX,
  PETRI_MRW,
  PETRI_MRR,
  PETRI_COMMANDS
};

/* Bits of petri_rank_state */
#define PETRI_STATE_OPEN       1
#define PETRI_STATE_POWER_DOWN 2
#define PETRI_STATE_SELF_REF   4

/* PROTOCOL NET */
int petri_reset(int channel);
void petri_set_timing(int channel, const svBitVecVal *image);
int petri_fire(int channel, long long cycle, int slot, int type, int rank, int bank);
int petri_violations(int channel);
const char *petri_error(int channel);
int petri_rank_state(int channel, int rank);

/* REFRESH DEADLINE AND DEBT */
/* Ages and debt count from the last petri_refresh_start, the end of initialization.
   Until the first start after a reset they count from the reset release. */
void petri_refresh_start(int channel, long long cycle);
void petri_set_refresh_limits(int channel, int postpone);
void petri_set_refresh_pullin(int channel, int pullin);
int petri_refresh_debt(int channel, int rank);
int petri_refresh_overruns(int channel, int rank);
int petri_refresh_age(int channel, int rank, int bank);
void petri_set_refresh_rate(int channel, int rank, int code);
void petri_refresh_check(int channel, int enable);
void petri_refresh_clear(int channel);
int petri_advance(int channel, long long cycle);

/* OPERATING POINT */
void petri_set_tick(int channel, double tick_ns);
double petri_tick(int channel);
void petri_switch(int channel, long long cycle, const svBitVecVal *image, double tick_ns);
int petri_switches(int channel);

/* STATISTICS */
int petri_stat_commands(int channel, int type);
double petri_stat_refresh(int channel, int rank, int bank);
void petri_stat_clear(int channel);

#ifdef __cplusplus
}
#endif

#endif
