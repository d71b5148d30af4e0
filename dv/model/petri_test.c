#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "petri.h"

/* TEST TIMING SET */
enum {
  TRCD = 9, TRPPB = 10, TRPAB = 12, TRAS = 20, TRC = 34, TRRD = 4, TFAW = 24, TRTP = 7,
  TCCDS = 4, TCCDL = 8, TWTRS = 6, TWTRL = 10, TWR = 15, TRTW = 6, TCCDR = 6, TMRD = 8,
  TMRW = 10, TMRR = 6, TXP = 6, TCKE = 4, TRFCAB = 100, TRFCPB = 50, TXSR = 110, TSR = 30,
  TPBR2PBR = 20, TPBR2ACT = 8, WL = 4, RL = 6, TREFI = 1000, TREFIPB = 100, TREFIP2B = 200,
  GRAN_ALL_BANK = 0, GRAN_PER_BANK = 1, GRAN_PER_2_BANK = 2
};

enum {
  ACT = PETRI_ACT, RD = PETRI_RD, WR = PETRI_WR, PRE = PETRI_PRE, PREA = PETRI_PREA,
  REFAB = PETRI_REFAB, REFPB = PETRI_REFPB, REFP2B = PETRI_REFP2B, PDE = PETRI_PDE,
  PDX = PETRI_PDX, SRE = PETRI_SRE, SRX = PETRI_SRX, MRW = PETRI_MRW, MRR = PETRI_MRR
};

static svBitVecVal image[16];
static int checks;
static int failures;

static void put(int lsb, int width, unsigned value) {
  int bit;

  for (bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    image[position >> 5] &= ~(1u << (position & 31));
    image[position >> 5] |= ((value >> bit) & 1u) << (position & 31);
  }
}

static void build_timing(int granularity) {
  memset(image, 0, sizeof(image));
  put(0, 8, TRCD);
  put(8, 8, TRPPB);
  put(16, 8, TRPAB);
  put(24, 8, TRAS);
  put(32, 8, TRC);
  put(40, 8, TRRD);
  put(48, 8, TFAW);
  put(56, 8, TRTP);
  put(64, 8, TCCDS);
  put(72, 8, TCCDL);
  put(80, 8, TWTRS);
  put(88, 8, TWTRL);
  put(96, 8, TWR);
  put(104, 8, TRTW);
  put(112, 8, TCCDR);
  put(120, 8, TMRD);
  put(128, 8, TMRW);
  put(136, 8, TMRR);
  put(144, 8, TXP);
  put(152, 8, TCKE);
  put(160, 12, TRFCAB);
  put(176, 12, TRFCPB);
  put(192, 12, TXSR);
  put(208, 12, TSR);
  put(224, 8, TPBR2PBR);
  put(232, 8, TPBR2ACT);
  put(240, 8, WL);
  put(248, 8, RL);
  put(256, 16, TREFI);
  put(272, 16, TREFIPB);
  put(288, 16, TREFIP2B);
  put(304, 2, (unsigned)granularity);
}

static void load_timing_gran(int granularity) {
  build_timing(granularity);
  petri_set_timing(0, image);
}

static void load_timing(void) { load_timing_gran(GRAN_PER_BANK); }

static void check(int condition, const char *format, const char *name, const char *detail) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL %s: ", name);
  printf(format, detail);
  printf("\n");
}

/* SEQUENCES */
struct step {
  long long tick;
  int type;
  int rank;
  int bank;
};

#define SEQ(...) \
  (const struct step[]){__VA_ARGS__}, \
      (int)(sizeof((const struct step[]){__VA_ARGS__}) / sizeof(struct step))

static int fire(const struct step *s) {
  return petri_fire(0, s->tick >> 1, (int)(s->tick & 1), s->type, s->rank, s->bank);
}

/* Every step but the last must be accepted. The last is accepted when relation is NULL,
   otherwise it must be refused by that relation alone. */
static void run(const char *name, const struct step *steps, int count, const char *relation) {
  char expected[64];
  int i, disabled;

  petri_reset(0);
  for (i = 0; i < count - 1; i++) {
    if (fire(&steps[i])) {
      check(0, "setup refused: %s", name, petri_error(0));
      return;
    }
  }
  disabled = fire(&steps[count - 1]);
  if (relation == NULL) {
    check(!disabled, "legal command refused: %s", name, petri_error(0));
    return;
  }
  snprintf(expected, sizeof(expected), "disabled by %s:", relation);
  check(disabled, "illegal command accepted (%s)", name, relation);
  if (!disabled) return;
  check(strstr(petri_error(0), expected) != NULL && strstr(petri_error(0), "; also") == NULL,
        "wrong or extra relation: %s", name, petri_error(0));
}

/* The same sequence with its last command at a legal tick and at an illegal one */
static void pair(const char *relation, long long legal, long long illegal, int type, int rank,
                 int bank, const struct step *setup, int count) {
  struct step steps[16];
  char name[64];

  memcpy(steps, setup, count * sizeof(struct step));
  steps[count].type = type;
  steps[count].rank = rank;
  steps[count].bank = bank;
  steps[count].tick = legal;
  snprintf(name, sizeof(name), "%s legal", relation);
  run(name, steps, count + 1, NULL);
  steps[count].tick = illegal;
  snprintf(name, sizeof(name), "%s illegal", relation);
  run(name, steps, count + 1, relation);
}

#define PAIR(relation, legal, illegal, type, rank, bank, ...) \
  pair(relation, legal, illegal, type, rank, bank, SEQ(__VA_ARGS__))

/* TIMED ARCS */
static void test_timing(void) {
  PAIR("tRCD", 9, 7, RD, 0, 0, {0, ACT, 0, 0});
  PAIR("tRCD", 9, 7, WR, 0, 0, {0, ACT, 0, 0});
  PAIR("tRAS", 20, 18, PRE, 0, 0, {0, ACT, 0, 0});
  PAIR("tRC", 34, 32, ACT, 0, 0, {0, ACT, 0, 0}, {20, PRE, 0, 0});
  PAIR("tRPpb", 50, 48, ACT, 0, 0, {0, ACT, 0, 0}, {40, PRE, 0, 0});
  PAIR("tRPpb", 50, 48, REFPB, 0, 0, {0, ACT, 0, 0}, {40, PRE, 0, 0});
  PAIR("tRPpb", 50, 48, REFP2B, 0, 0, {0, ACT, 0, 8}, {40, PRE, 0, 8});
  PAIR("tRPpb", 50, 48, REFAB, 0, 0, {0, ACT, 0, 3}, {40, PRE, 0, 3});
  PAIR("tRPab", 52, 50, ACT, 0, 5, {0, ACT, 0, 0}, {40, PREA, 0, 0});
  PAIR("tRPab", 52, 50, REFPB, 0, 5, {0, ACT, 0, 0}, {40, PREA, 0, 0});
  PAIR("tRPab", 52, 50, REFP2B, 0, 5, {0, ACT, 0, 0}, {40, PREA, 0, 0});
  PAIR("tRPab", 52, 50, REFAB, 0, 0, {0, ACT, 0, 0}, {40, PREA, 0, 0});
  PAIR("tRTP", 28, 26, PRE, 0, 0, {0, ACT, 0, 0}, {21, RD, 0, 0});
  PAIR("tRTP", 28, 26, PREA, 0, 0, {0, ACT, 0, 0}, {21, RD, 0, 0});
  PAIR("tWR", 36, 34, PRE, 0, 0, {0, ACT, 0, 0}, {21, WR, 0, 0});
  PAIR("tWR", 36, 34, PREA, 0, 0, {0, ACT, 0, 0}, {21, WR, 0, 0});
  PAIR("tRRD", 4, 2, ACT, 0, 1, {0, ACT, 0, 0});
  PAIR("tFAW", 24, 22, ACT, 0, 4, {0, ACT, 0, 0}, {4, ACT, 0, 1}, {8, ACT, 0, 2},
       {12, ACT, 0, 3});
  PAIR("tRRD", 4, 2, REFPB, 0, 1, {0, ACT, 0, 0});
  PAIR("tRRD", 4, 2, REFP2B, 0, 1, {0, ACT, 0, 0});
  PAIR("tCCD_L", 21, 19, RD, 0, 1, {0, ACT, 0, 0}, {4, ACT, 0, 1}, {13, RD, 0, 0});
  PAIR("tCCD_L", 21, 19, WR, 0, 1, {0, ACT, 0, 0}, {4, ACT, 0, 1}, {13, WR, 0, 0});
  PAIR("tCCD_S", 17, 15, RD, 0, 4, {0, ACT, 0, 0}, {4, ACT, 0, 4}, {13, RD, 0, 0});
  PAIR("tCCD_S", 17, 15, WR, 0, 4, {0, ACT, 0, 0}, {4, ACT, 0, 4}, {13, WR, 0, 0});
  PAIR("tRTW", 19, 17, WR, 0, 0, {0, ACT, 0, 0}, {13, RD, 0, 0});
  PAIR("tWTR_L", 23, 21, RD, 0, 1, {0, ACT, 0, 0}, {4, ACT, 0, 1}, {13, WR, 0, 0});
  PAIR("tWTR_S", 19, 17, RD, 0, 4, {0, ACT, 0, 0}, {4, ACT, 0, 4}, {13, WR, 0, 0});
  PAIR("tWTR_L", 24, 22, MRR, 0, 0, {0, ACT, 0, 0}, {4, ACT, 0, 4}, {13, WR, 0, 4});
  PAIR("tCCD_R", 19, 17, RD, 1, 0, {0, ACT, 0, 0}, {2, ACT, 1, 0}, {13, RD, 0, 0});
  PAIR("tCCD_R", 19, 17, WR, 1, 0, {0, ACT, 0, 0}, {2, ACT, 1, 0}, {13, WR, 0, 0});
  PAIR("tCCD_R", 20, 18, MRR, 1, 0, {0, ACT, 0, 0}, {13, WR, 0, 0});
  PAIR("tRFCab", 100, 98, ACT, 0, 0, {0, REFAB, 0, 0});
  PAIR("tRFCab", 100, 98, MRW, 0, 0, {0, REFAB, 0, 0});
  PAIR("tRFCpb", 50, 48, ACT, 0, 3, {0, REFPB, 0, 3});
  PAIR("tRFCpb", 50, 48, ACT, 0, 11, {0, REFP2B, 0, 3});
  PAIR("tpbR2act", 8, 6, ACT, 0, 4, {0, REFPB, 0, 3});
  PAIR("tpbR2pbR", 20, 18, REFPB, 0, 4, {0, REFPB, 0, 3});
  PAIR("tpbR2pbR", 20, 18, REFP2B, 0, 4, {0, REFP2B, 0, 3});
  PAIR("tMRW", 10, 8, MRW, 0, 0, {0, MRW, 0, 0});
  PAIR("tMRD", 8, 6, ACT, 0, 0, {0, MRW, 0, 0});
  PAIR("tMRD", 8, 6, MRR, 0, 0, {0, MRW, 0, 0});
  PAIR("tMRR", 6, 4, ACT, 0, 0, {0, MRR, 0, 0});
  PAIR("tMRR", 6, 4, REFAB, 0, 0, {0, MRR, 0, 0});
  PAIR("tCKE", 4, 2, PDX, 0, 0, {0, PDE, 0, 0});
  PAIR("tXP", 10, 8, ACT, 0, 0, {0, PDE, 0, 0}, {4, PDX, 0, 0});
  PAIR("tSR", 30, 28, SRX, 0, 0, {0, SRE, 0, 0});
  PAIR("tXSR", 140, 138, ACT, 0, 0, {0, SRE, 0, 0}, {30, SRX, 0, 0});
  PAIR("tXSR", 140, 138, REFAB, 0, 0, {0, SRE, 0, 0}, {30, SRX, 0, 0});
}

/* Relations that share their ticks with another one. The other one is shortened so that
   only the relation under test can refuse the command. */
static void test_overlapping(void) {
  put(136, 8, 2);
  petri_set_timing(0, image);
  PAIR("tRTW", 19, 17, WR, 0, 0, {0, ACT, 0, 0}, {12, MRR, 0, 0});
  load_timing();

  put(112, 8, 2);
  petri_set_timing(0, image);
  PAIR("tRTW", 19, 17, WR, 1, 0, {0, ACT, 0, 0}, {2, ACT, 1, 0}, {13, RD, 0, 0});
  load_timing();
}

/* STATE ARCS */
static void test_state(void) {
  run("ACT to an open bank", SEQ({0, ACT, 0, 0}, {40, ACT, 0, 0}), "act_bank_closed");
  run("ACT after PRE of another bank",
      SEQ({0, ACT, 0, 0}, {4, ACT, 0, 1}, {40, PRE, 0, 1}, {50, ACT, 0, 0}), "act_bank_closed");
  run("PRE resets ACTIVE", SEQ({0, ACT, 0, 0}, {20, PRE, 0, 0}, {34, ACT, 0, 0}), NULL);
  run("PREA resets every ACTIVE",
      SEQ({0, ACT, 0, 0}, {4, ACT, 0, 1}, {40, PREA, 0, 0}, {52, ACT, 0, 0}, {56, ACT, 0, 1}), NULL);
  run("PREA leaves the other rank",
      SEQ({0, ACT, 1, 0}, {40, PREA, 0, 0}, {80, ACT, 1, 0}), "act_bank_closed");
  run("RD to a closed bank", SEQ({1, RD, 0, 0}), "col_bank_open");
  run("WR to a closed bank", SEQ({1, WR, 0, 0}), "col_bank_open");
  run("RD after PRE", SEQ({0, ACT, 0, 0}, {20, PRE, 0, 0}, {41, RD, 0, 0}), "col_bank_open");
  run("RD to an open bank", SEQ({0, ACT, 0, 0}, {41, RD, 0, 0}), NULL);
  run("PRE to a closed bank", SEQ({0, PRE, 0, 0}), "pre_bank_open");
  run("REFAB with a bank open", SEQ({0, ACT, 0, 0}, {200, REFAB, 0, 0}), "rank_closed");
  run("REFAB with the banks closed", SEQ({0, ACT, 0, 0}, {20, PRE, 0, 0}, {30, REFAB, 0, 0}), NULL);
  run("REFAB with the other rank open", SEQ({0, ACT, 1, 0}, {200, REFAB, 0, 0}), NULL);
  run("PDE with a bank open", SEQ({0, ACT, 0, 5}, {200, PDE, 0, 0}), "rank_closed");
  run("SRE with a bank open", SEQ({0, ACT, 0, 15}, {200, SRE, 0, 0}), "rank_closed");
  run("PDE with the banks closed", SEQ({0, ACT, 0, 5}, {20, PRE, 0, 5}, {200, PDE, 0, 0}), NULL);
  run("REFPB to an open bank", SEQ({0, ACT, 0, 3}, {200, REFPB, 0, 3}), "ref_bank_closed");
  run("REFPB beside an open bank", SEQ({0, ACT, 0, 3}, {200, REFPB, 0, 4}), NULL);
  run("REFP2B with its upper bank open", SEQ({0, ACT, 0, 11}, {200, REFP2B, 0, 3}),
      "ref_bank_closed");
  run("REFP2B with its lower bank open", SEQ({0, ACT, 0, 3}, {200, REFP2B, 0, 3}),
      "ref_bank_closed");
  run("REFP2B beside open banks", SEQ({0, ACT, 0, 4}, {4, ACT, 0, 12}, {200, REFP2B, 0, 3}), NULL);
  run("ACT in power-down", SEQ({0, PDE, 0, 0}, {10, ACT, 0, 0}), "in_power_down");
  run("MRW in power-down", SEQ({0, PDE, 0, 0}, {10, MRW, 0, 0}), "in_power_down");
  run("ACT to the other rank in power-down", SEQ({0, PDE, 0, 0}, {10, ACT, 1, 0}), NULL);
  run("PDE twice", SEQ({0, PDE, 0, 0}, {10, PDE, 0, 0}), "in_power_down");
  run("PDX without PDE", SEQ({0, PDX, 0, 0}), "pdx_needs_pd");
  run("PDX after PDX", SEQ({0, PDE, 0, 0}, {10, PDX, 0, 0}, {40, PDX, 0, 0}), "pdx_needs_pd");
  run("ACT in self-refresh", SEQ({0, SRE, 0, 0}, {200, ACT, 0, 0}), "in_self_refresh");
  run("PDE in self-refresh", SEQ({0, SRE, 0, 0}, {40, PDE, 0, 0}), "in_self_refresh");
  run("REFAB in self-refresh", SEQ({0, SRE, 0, 0}, {40, REFAB, 0, 0}), "in_self_refresh");
  run("SRX without SRE", SEQ({0, SRX, 0, 0}), "srx_needs_sr");
  run("ACT after SRX", SEQ({0, SRE, 0, 0}, {40, SRX, 0, 0}, {200, ACT, 0, 0}), NULL);
}

/* COMMAND BUS */
static void test_bus(void) {
  run("ACT in slot 1", SEQ({1, ACT, 0, 0}), "slot");
  run("RD in slot 0", SEQ({0, ACT, 0, 0}, {40, RD, 0, 0}), "slot");
  run("MRW in slot 1", SEQ({1, MRW, 0, 0}), "slot");
  run("RD beside an ACT", SEQ({0, ACT, 1, 0}, {20, ACT, 0, 0}, {21, RD, 1, 0}), "bus_act");
  run("RD after an ACT cycle", SEQ({0, ACT, 1, 0}, {20, ACT, 0, 0}, {23, RD, 1, 0}), NULL);
  run("two commands in one tick", SEQ({0, MRW, 0, 0}, {0, MRW, 1, 0}), "bus_tick");
  run("RD and PRE in one cycle", SEQ({0, ACT, 0, 0}, {40, PRE, 0, 0}, {41, RD, 0, 0}),
      "col_bank_open");
  run("PRE and RD in one cycle", SEQ({0, ACT, 0, 0}, {4, ACT, 0, 1}, {40, PRE, 0, 1}, {41, RD, 0, 0}),
      NULL);
}

/* TIMING SET CHANGES */
static void expect_fire(long long tick, int type, int rank, int bank, const char *relation,
                        const char *name) {
  int disabled = petri_fire(0, tick >> 1, (int)(tick & 1), type, rank, bank);
  char expected[64];

  snprintf(expected, sizeof(expected), "disabled by %s:", relation ? relation : "");
  if (relation == NULL)
    check(!disabled, "legal command refused: %s", name, petri_error(0));
  else
    check(disabled && strstr(petri_error(0), expected) != NULL &&
              strstr(petri_error(0), "; also") == NULL,
          "illegal command accepted or refused by another relation: %s", name,
          disabled ? petri_error(0) : "no error");
}

/* A switch at the cycle to the test set of point 1 with one field changed */
static void switch_field(long long cycle, int lsb, int width, unsigned value) {
  build_timing(GRAN_PER_BANK);
  put(lsb, width, value);
  put(320, 2, 1);
  petri_switch(0, cycle, image, 1.0);
}

static void test_timing_change(void) {
  static const struct step act = {0, ACT, 0, 0};
  int disabled;

  /* A new set applies to every later command, whatever set its earlier command saw */
  petri_reset(0);
  fire(&act);
  put(0, 8, 12);
  petri_set_timing(0, image);
  expect_fire(11, RD, 0, 0, "tRCD", "RD before a longer tRCD set after its ACT");
  load_timing();
  petri_reset(0);
  fire(&act);
  put(0, 8, 12);
  petri_set_timing(0, image);
  expect_fire(13, RD, 0, 0, NULL, "RD at a longer tRCD set after its ACT");
  load_timing();
  petri_reset(0);
  fire(&act);
  put(0, 8, 5);
  petri_set_timing(0, image);
  expect_fire(3, RD, 0, 0, "tRCD", "RD before a shorter tRCD set after its ACT");
  load_timing();
  petri_reset(0);
  fire(&act);
  put(0, 8, 5);
  petri_set_timing(0, image);
  expect_fire(5, RD, 0, 0, NULL, "RD at a shorter tRCD set after its ACT, before the old one");
  load_timing();

  /* REFAB under set 0, SRE once its tRFCab has run out, then a switch to a three times
     longer tRFCab. The SRX is judged by the tRFCab of set 1. */
  petri_reset(0);
  expect_fire(0, REFAB, 0, 0, NULL, "REFAB under set 0");
  expect_fire(TRFCAB, SRE, 0, 0, NULL, "SRE at tRFCab of set 0");
  switch_field(TRFCAB / 2 + 10, 160, 12, 3 * TRFCAB);
  expect_fire(TRFCAB + TSR, SRX, 0, 0, "tRFCab",
              "SRX after tRFCab of set 0, before the longer tRFCab of set 1");
  load_timing();
  petri_reset(0);
  expect_fire(0, REFAB, 0, 0, NULL, "REFAB under set 0");
  expect_fire(TRFCAB, SRE, 0, 0, NULL, "SRE at tRFCab of set 0");
  switch_field(TRFCAB / 2 + 10, 160, 12, 3 * TRFCAB);
  expect_fire(3 * TRFCAB, SRX, 0, 0, NULL, "SRX at tRFCab of set 1");
  expect_fire(3 * TRFCAB + TXSR, ACT, 0, 0, NULL, "ACT at tXSR after that SRX");
  load_timing();

  /* SRX to SRX across a switch to a longer tXSR */
  petri_reset(0);
  expect_fire(0, SRE, 0, 0, NULL, "SRE under set 0");
  expect_fire(TSR, SRX, 0, 0, NULL, "SRX at tSR");
  expect_fire(TSR + TXSR, SRE, 0, 0, NULL, "SRE at tXSR of set 0");
  switch_field((TSR + TXSR) / 2 + 5, 192, 12, 3 * TXSR);
  expect_fire(2 * TSR + TXSR + 20, SRX, 0, 0, "tXSR",
              "SRX after tXSR of set 0, before the longer tXSR of set 1");
  load_timing();
  petri_reset(0);
  expect_fire(0, SRE, 0, 0, NULL, "SRE under set 0");
  expect_fire(TSR, SRX, 0, 0, NULL, "SRX at tSR");
  expect_fire(TSR + TXSR, SRE, 0, 0, NULL, "SRE at tXSR of set 0");
  switch_field((TSR + TXSR) / 2 + 5, 192, 12, 3 * TXSR);
  expect_fire(TSR + 3 * TXSR, SRX, 0, 0, NULL, "SRX at tXSR of set 1");
  load_timing();

  /* SRE to SRX across a switch to a longer tSR */
  petri_reset(0);
  expect_fire(0, SRE, 0, 0, NULL, "SRE under set 0");
  switch_field(5, 208, 12, 3 * TSR);
  expect_fire(TSR + 10, SRX, 0, 0, "tSR", "SRX after tSR of set 0, before the longer tSR of set 1");
  load_timing();
  petri_reset(0);
  expect_fire(0, SRE, 0, 0, NULL, "SRE under set 0");
  switch_field(5, 208, 12, 3 * TSR);
  expect_fire(3 * TSR, SRX, 0, 0, NULL, "SRX at tSR of set 1");
  load_timing();

  /* A switch to a shorter interval. A command that meets the new value but not the old one
     is legal. */
  petri_reset(0);
  expect_fire(0, SRE, 0, 0, NULL, "SRE under set 0");
  switch_field(2, 208, 12, TSR / 3);
  expect_fire(TSR / 3 - 2, SRX, 0, 0, "tSR", "SRX before the shorter tSR of set 1");
  load_timing();
  petri_reset(0);
  expect_fire(0, SRE, 0, 0, NULL, "SRE under set 0");
  switch_field(2, 208, 12, TSR / 3);
  expect_fire(TSR / 3, SRX, 0, 0, NULL, "SRX at the shorter tSR of set 1, before tSR of set 0");
  load_timing();
  petri_reset(0);
  expect_fire(0, REFAB, 0, 0, NULL, "REFAB under set 0");
  switch_field(TRFCAB / 4, 160, 12, 3 * TRFCAB / 5);
  expect_fire(3 * TRFCAB / 5 - 4, ACT, 0, 0, "tRFCab", "ACT before the shorter tRFCab of set 1");
  load_timing();
  petri_reset(0);
  expect_fire(0, REFAB, 0, 0, NULL, "REFAB under set 0");
  switch_field(TRFCAB / 4, 160, 12, 3 * TRFCAB / 5);
  expect_fire(3 * TRFCAB / 5, ACT, 0, 0, NULL,
              "ACT at the shorter tRFCab of set 1, before tRFCab of set 0");
  load_timing();

  petri_reset(0);
  fire(&act);
  disabled = petri_fire(0, 3, 0, ACT, 0, 16);
  check(disabled, "out of range bank accepted%s", "bad bank", "");
  petri_fire(0, 10, 0, ACT, 0, 1);
  disabled = petri_fire(0, 2, 0, ACT, 0, 2);
  check(disabled && strstr(petri_error(0), "earlier") != NULL, "time going back accepted: %s",
        "time order", petri_error(0));
}

/* REFRESH DEADLINE */
static long long advance_to(long long from, long long to, int *overdue) {
  long long cycle;

  *overdue = 0;
  for (cycle = from; cycle <= to; cycle++) *overdue += petri_advance(0, cycle);
  return to + 1;
}

static void expect_overdue(const char *name, int got, int expected) {
  char detail[96];

  snprintf(detail, sizeof(detail), "%d banks overdue, expected %d (%s)", got, expected,
           petri_error(0));
  check(got == expected, "%s", name, detail);
}

static void test_refresh(void) {
  const long long deadline_cycle = 3 * 16 * TREFIPB / 2; /* P = 2, one rotation 1600 ticks */
  int overdue, r, b;
  long long cycle;
  double worst = 0.0;

  petri_set_refresh_limits(0, 2);

  petri_reset(0);
  advance_to(0, deadline_cycle - 1, &overdue);
  expect_overdue("no refresh before the deadline", overdue, 0);
  advance_to(deadline_cycle, deadline_cycle, &overdue);
  expect_overdue("no refresh at the deadline", overdue, 2 * PETRI_BANKS);
  advance_to(deadline_cycle + 1, deadline_cycle + 10, &overdue);
  expect_overdue("deadline reported once", overdue, 0);

  petri_reset(0);
  petri_stat_clear(0);
  overdue = 0;
  for (cycle = 0; cycle < 20000; cycle++) {
    overdue += petri_advance(0, cycle);
    if (cycle % (TREFIPB / 2) == 0) {
      int bank = (int)(cycle / (TREFIPB / 2)) % PETRI_BANKS;
      overdue += petri_fire(0, cycle, 0, REFPB, 0, bank);
      overdue += petri_fire(0, cycle + 1, 0, REFPB, 1, bank);
    }
  }
  expect_overdue("per-bank rotation on time", overdue, 0);
  for (r = 0; r < PETRI_RANKS; r++)
    for (b = 0; b < PETRI_BANKS; b++)
      if (petri_stat_refresh(0, r, b) > worst) worst = petri_stat_refresh(0, r, b);
  check(worst > 0.33 && worst < 0.34, "worst age fraction %s", "refresh statistics",
        worst > 0.34 ? "too high" : "too low");
  check(petri_stat_commands(0, REFPB) == 800, "REFPB count %s", "command statistics",
        "wrong");

  petri_reset(0);
  petri_set_refresh_rate(0, 0, 2);
  advance_to(0, deadline_cycle / 4 - 1, &overdue);
  expect_overdue("4x rate before the deadline", overdue, 0);
  advance_to(deadline_cycle / 4, deadline_cycle / 4, &overdue);
  expect_overdue("4x rate at the deadline", overdue, PETRI_BANKS);
  petri_set_refresh_rate(0, 0, 0);

  petri_reset(0);
  advance_to(0, 999, &overdue);
  petri_set_refresh_rate(0, 0, 3);
  advance_to(1000, 1349, &overdue);
  expect_overdue("rate change keeps the past", overdue, 0);
  advance_to(1350, 1350, &overdue);
  expect_overdue("rate change reaches the deadline", overdue, PETRI_BANKS);
  petri_set_refresh_rate(0, 0, 1);
  petri_reset(0);
  advance_to(0, deadline_cycle / 2 - 1, &overdue);
  expect_overdue("2x rate before the deadline", overdue, 0);
  advance_to(deadline_cycle / 2, deadline_cycle / 2, &overdue);
  expect_overdue("2x rate at the deadline", overdue, PETRI_BANKS);
  petri_set_refresh_rate(0, 0, 0);

  petri_reset(0);
  petri_advance(0, 0);
  petri_fire(0, 1, 0, SRE, 0, 0);
  advance_to(1, 10000, &overdue);
  expect_overdue("ages frozen in self-refresh", overdue, PETRI_BANKS);
  petri_fire(0, 10000, 0, SRX, 0, 0);
  advance_to(10001, 12398, &overdue);
  expect_overdue("ages resume after SRX", overdue, 0);
  advance_to(12399, 12399, &overdue);
  expect_overdue("deadline after self-refresh", overdue, PETRI_BANKS);

  petri_reset(0);
  advance_to(0, 1999, &overdue);
  petri_fire(0, 2000, 0, REFAB, 0, 0);
  petri_fire(0, 2001, 0, REFP2B, 1, 3);
  advance_to(2000, deadline_cycle, &overdue);
  expect_overdue("REFAB and REFP2B restart their banks", overdue, PETRI_BANKS - 2);

  petri_reset(0);
  petri_refresh_check(0, 0);
  advance_to(0, 5000, &overdue);
  expect_overdue("deadline check off", overdue, 0);
  petri_refresh_check(0, 1);
  advance_to(5001, 5001, &overdue);
  expect_overdue("ages run while the check is off", overdue, 2 * PETRI_BANKS);

  /* Ages restart at the end of initialization, whatever passed before */
  petri_reset(0);
  advance_to(0, deadline_cycle - 100, &overdue);
  petri_refresh_start(0, deadline_cycle - 100);
  advance_to(deadline_cycle - 99, 2 * deadline_cycle - 101, &overdue);
  expect_overdue("ages count from the start", overdue, 0);
  advance_to(2 * deadline_cycle - 100, 2 * deadline_cycle - 100, &overdue);
  expect_overdue("deadline from the start", overdue, 2 * PETRI_BANKS);

  petri_reset(0);
  petri_advance(0, 0);
  petri_fire(0, 100, 0, REFPB, 0, 7);
  check(petri_stat_commands(0, REFPB) == 801, "REFPB count %s after reset", "statistics", "lost");
  check(petri_rank_state(0, 0) == 0, "rank state %s", "state", "not idle");
  petri_fire(0, 200, 0, ACT, 0, 7);
  petri_fire(0, 201, 0, ACT, 1, 7);
  petri_fire(0, 215, 0, PRE, 1, 7);
  petri_fire(0, 220, 0, SRE, 1, 0);
  check(petri_rank_state(0, 0) == PETRI_STATE_OPEN, "rank 0 state %s", "state", "wrong");
  check(petri_rank_state(0, 1) == PETRI_STATE_SELF_REF, "rank 1 state %s", "state", "wrong");
}

/* REFRESH DEBT */
static void expect_debt(const char *name, int rank, int expected) {
  char detail[96];

  snprintf(detail, sizeof(detail), "rank %d debt %d, expected %d", rank, petri_refresh_debt(0, rank),
           expected);
  check(petri_refresh_debt(0, rank) == expected, "%s", name, detail);
}

static void expect_ages(const char *name, int rank, int expected) {
  char detail[96];
  int b, wrong = 0;

  for (b = 0; b < PETRI_BANKS; b++)
    if (petri_refresh_age(0, rank, b) != expected) wrong++;
  snprintf(detail, sizeof(detail), "%d banks of rank %d not at age %d (bank 0 at %d)", wrong, rank,
           expected, petri_refresh_age(0, rank, 0));
  check(wrong == 0, "%s", name, detail);
}

/* Intervals run out every TREFIPB / 2 cycles in per-bank mode, TREFIP2B / 2 in per-2-bank
   mode and TREFI / 2 in all-bank mode, so debt at a cycle is the count of whole intervals. */
static void test_refresh_debt(void) {
  const long long deadline_cycle = 3 * 16 * TREFIPB / 2;
  int overdue;

  petri_set_refresh_limits(0, 2);
  petri_set_refresh_pullin(0, 4);

  /* Per-bank: one REFPB pays one interval, a REFAB a whole rotation */
  load_timing_gran(GRAN_PER_BANK);
  petri_reset(0);
  advance_to(0, 275, &overdue);
  expect_debt("per-bank intervals", 0, 5);
  expect_ages("per-bank ages", 0, 5);
  check(!petri_fire(0, 276, 0, REFPB, 0, 3), "REFPB refused: %s", "per-bank REFPB", petri_error(0));
  expect_debt("per-bank REFPB pays one", 0, 4);
  check(petri_refresh_age(0, 0, 3) == 0 && petri_refresh_age(0, 0, 4) == 5, "%s",
        "per-bank REFPB restarts its bank alone", "wrong ages");
  petri_set_refresh_pullin(0, 15);
  check(!petri_fire(0, 290, 0, REFAB, 0, 0), "REFAB refused: %s", "per-bank REFAB", petri_error(0));
  expect_debt("per-bank REFAB pays a rotation", 0, 4 - 16 < -15 ? -15 : 4 - 16);
  expect_ages("per-bank REFAB restarts every bank", 0, 0);
  expect_debt("per-bank REFAB leaves the other rank", 1, 5);
  expect_ages("per-bank REFAB leaves the other rank's ages", 1, 5);
  advance_to(291, 290 + deadline_cycle - 1, &overdue);
  expect_overdue("per-bank REFAB, rank 1 alone overdue first", overdue, PETRI_BANKS);
  advance_to(290 + deadline_cycle, 290 + deadline_cycle, &overdue);
  expect_overdue("per-bank REFAB deadline of rank 0", overdue, PETRI_BANKS);

  /* Per-bank floor: debt 5 less 16 stops at -L */
  petri_set_refresh_pullin(0, 4);
  petri_reset(0);
  advance_to(0, 275, &overdue);
  petri_fire(0, 280, 0, REFAB, 1, 0);
  expect_debt("per-bank REFAB floored at -L", 1, -4);
  expect_ages("per-bank floored REFAB still restarts every bank", 1, 0);
  advance_to(281, 300, &overdue);
  expect_debt("per-bank interval after the floor", 1, -3);
  petri_fire(0, 301, 0, REFAB, 1, 0);
  expect_debt("per-bank REFAB at -L stays at -L", 1, -4);
  petri_set_refresh_pullin(0, 0);
  advance_to(302, 600, &overdue);
  expect_debt("per-bank intervals after the floor", 1, 2);
  petri_fire(0, 601, 0, REFAB, 1, 0);
  expect_debt("per-bank REFAB with L = 0", 1, 0);

  /* Per-2-bank: a REFP2B restarts its pair, a REFAB pays 8 */
  petri_set_refresh_pullin(0, 15);
  load_timing_gran(GRAN_PER_2_BANK);
  petri_reset(0);
  advance_to(0, 1150, &overdue);
  expect_debt("per-2-bank intervals", 0, 11);
  check(!petri_fire(0, 1151, 0, REFP2B, 0, 2), "REFP2B refused: %s", "per-2-bank REFP2B",
        petri_error(0));
  expect_debt("per-2-bank REFP2B pays one", 0, 10);
  check(petri_refresh_age(0, 0, 2) == 0 && petri_refresh_age(0, 0, 10) == 0 &&
            petri_refresh_age(0, 0, 3) == 11,
        "%s", "per-2-bank REFP2B restarts its pair", "wrong ages");
  check(!petri_fire(0, 1170, 0, REFAB, 0, 0), "REFAB refused: %s", "per-2-bank REFAB", petri_error(0));
  expect_debt("per-2-bank REFAB pays a rotation", 0, 2);
  expect_ages("per-2-bank REFAB restarts every bank", 0, 0);
  petri_fire(0, 1190, 0, REFAB, 0, 0);
  expect_debt("per-2-bank second REFAB", 0, -6);
  petri_set_refresh_pullin(0, 3);
  petri_fire(0, 1195, 0, REFAB, 0, 0);
  expect_debt("per-2-bank REFAB below a lowered -L keeps debt", 0, -6);
  petri_fire(0, 1196, 0, REFAB, 1, 0);
  expect_debt("per-2-bank REFAB of rank 1", 1, 3);
  petri_fire(0, 1197, 0, REFAB, 1, 0);
  expect_debt("per-2-bank REFAB floored at -L", 1, -3);

  /* All-bank: a REFAB pays one interval */
  petri_set_refresh_pullin(0, 2);
  load_timing_gran(GRAN_ALL_BANK);
  petri_reset(0);
  advance_to(0, 1600, &overdue);
  expect_debt("all-bank intervals", 0, 3);
  petri_fire(0, 1601, 0, REFAB, 0, 0);
  expect_debt("all-bank REFAB pays one", 0, 2);
  petri_fire(0, 1700, 0, REFAB, 0, 0);
  petri_fire(0, 1750, 0, REFAB, 0, 0);
  petri_fire(0, 1800, 0, REFAB, 0, 0);
  petri_fire(0, 1850, 0, REFAB, 0, 0);
  expect_debt("all-bank REFAB down to -L", 0, -2);
  petri_fire(0, 1900, 0, REFAB, 0, 0);
  expect_debt("all-bank REFAB floored at -L", 0, -2);

  /* Debt saturates at +31 and later intervals are overruns */
  load_timing_gran(GRAN_PER_BANK);
  petri_reset(0);
  advance_to(0, 33 * TREFIPB / 2, &overdue);
  expect_debt("debt saturates", 0, 31);
  check(petri_refresh_overruns(0, 0) == 2, "%s", "overruns beyond +31", "wrong count");
  petri_fire(0, 33 * TREFIPB / 2 + 1, 0, REFAB, 0, 0);
  expect_debt("REFAB at +31", 0, 15);

  /* A switch from all-bank to per-bank converts ages and debt. Ages 3 x 16 plus the part
     interval, 40 of 1000 ticks, as ceil(15 x 0.04) = 1. Debt is 49 - P x 15 + 1. */
  petri_set_refresh_limits(0, 1);
  load_timing_gran(GRAN_ALL_BANK);
  petri_reset(0);
  advance_to(0, 3 * TREFI / 2 + 10, &overdue);
  expect_debt("all-bank before the switch", 0, 3);
  build_timing(GRAN_PER_BANK);
  petri_switch(0, 3 * TREFI / 2 + 20, image, 1.0);
  expect_debt("per-bank debt after the switch limited to +31", 0, 31);
  expect_ages("per-bank ages after the switch", 0, 49);
  petri_fire(0, 3 * TREFI / 2 + 30, 0, REFAB, 0, 0);
  expect_debt("per-bank REFAB after the switch", 0, 15);

  petri_set_refresh_limits(0, 8);
  load_timing_gran(GRAN_ALL_BANK);
  petri_reset(0);
  advance_to(0, 3 * TREFI / 2 + 10, &overdue);
  build_timing(GRAN_PER_BANK);
  petri_switch(0, 3 * TREFI / 2 + 20, image, 1.0);
  expect_debt("per-bank debt after the switch at P = 8 floored at -L", 0, -2);
  petri_fire(0, 3 * TREFI / 2 + 30, 0, REFPB, 0, 0);
  expect_debt("per-bank REFPB below -L", 0, -3);

  load_timing();
  petri_set_refresh_limits(0, 2);
  petri_set_refresh_pullin(0, 0);
}

int main(void) {
  load_timing();
  test_timing();
  test_overlapping();
  test_state();
  test_bus();
  test_timing_change();
  test_refresh();
  test_refresh_debt();

  printf("%d checks, %d failures\n", checks, failures);
  if (failures != 0 || checks == 0) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
