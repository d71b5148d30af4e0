#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "petri.h"

/* TIMING SET FIELDS */
enum field {
  F_RCD, F_RPPB, F_RPAB, F_RAS, F_RC, F_RRD, F_FAW, F_RTP,
  F_CCDS, F_CCDL, F_WTRS, F_WTRL, F_WR, F_RTW, F_CCDR, F_MRD,
  F_MRW, F_MRR, F_XP, F_CKE, F_RFCAB, F_RFCPB, F_XSR, F_SR,
  F_PBR2PBR, F_PBR2ACT, F_WL, F_RL, F_REFI, F_REFIPB, F_REFIP2B, F_REFGRAN,
  F_POINT, F_ONE, F_TWO, F_COUNT
};

static const struct {
  int lsb;
  int width;
} layout[F_ONE] = {
  {0, 8},     {8, 8},     {16, 8},    {24, 8},    {32, 8},    {40, 8},
  {48, 8},    {56, 8},    {64, 8},    {72, 8},    {80, 8},    {88, 8},
  {96, 8},    {104, 8},   {112, 8},   {120, 8},   {128, 8},   {136, 8},
  {144, 8},   {152, 8},   {160, 12},  {176, 12},  {192, 12},  {208, 12},
  {224, 8},   {232, 8},   {240, 8},   {248, 8},   {256, 16},  {272, 16},
  {288, 16},  {304, 2},   {320, 2},
};

enum granularity { GRAN_ALL_BANK, GRAN_PER_BANK, GRAN_PER_2_BANK };

static const char *const command_name[PETRI_COMMANDS] = {
  "NOP", "ACT", "RD", "WR", "PRE", "PREA", "REFAB", "REFPB",
  "REFP2B", "PDE", "PDX", "SRE", "SRX", "MRW", "MRR",
};

/* NET STRUCTURE */
enum arc_kind { ARC_IN, ARC_OUT, ARC_TEST, ARC_INHIBIT, ARC_RESET, ARC_TIMED };

#define MAX_TOKENS 4
#define NAME_LENGTH 24
#define ERROR_LENGTH 1024

struct place {
  char name[NAME_LENGTH];
  int capacity;
  int count;
  long long birth[MAX_TOKENS]; /* oldest first */
};

struct arc {
  int sequence;
  int transition;
  int place;
  int kind;
  int field;
  int weight;
  const char *relation;
};

struct transition {
  int type;
  int rank;
  int bank;
  int first_arc;
  int arc_count;
};

/* Refresh time is kept in nanoseconds once a tick length is given, else in ticks. */
struct refresh {
  int postpone;
  int pullin;
  int check;
  int rate[PETRI_RANKS];
  int started;
  long long tick;
  double tick_ns;
  double clock[PETRI_RANKS];
  double last[PETRI_RANKS][PETRI_BANKS];
  int overdue[PETRI_RANKS][PETRI_BANKS];
  double max_fraction[PETRI_RANKS][PETRI_BANKS];
  double phase[PETRI_RANKS];                /* refresh time into the current interval */
  int debt[PETRI_RANKS];
  int overruns[PETRI_RANKS];
  int intervals[PETRI_RANKS][PETRI_BANKS]; /* age in whole intervals */
};

struct net {
  int built;
  struct place *places;
  int place_count;
  int place_alloc;
  struct transition *transitions;
  int transition_count;
  int transition_alloc;
  struct arc *arcs;
  int arc_count;
  int arc_alloc;
  int index[PETRI_COMMANDS][PETRI_RANKS][PETRI_BANKS];

  int active[PETRI_RANKS][PETRI_BANKS];
  int power_down[PETRI_RANKS];
  int self_refresh[PETRI_RANKS];
  int slot[2];

  unsigned timing[F_COUNT];
  long long last_tick;
  long long switch_tick;
  int switches;
  int violations;
  char error[ERROR_LENGTH];
  struct refresh refresh;
  long long commands[PETRI_COMMANDS];
};

static struct net nets[PETRI_CHANNELS];

/* CONSTRUCTION */
static int add_place(struct net *n, int capacity, const char *format, ...) {
  va_list args;
  struct place *p;

  if (n->place_count == n->place_alloc) {
    n->place_alloc = n->place_alloc ? 2 * n->place_alloc : 256;
    n->places = (struct place *)realloc(n->places, n->place_alloc * sizeof(struct place));
  }
  p = &n->places[n->place_count];
  memset(p, 0, sizeof(*p));
  p->capacity = capacity;
  va_start(args, format);
  vsnprintf(p->name, NAME_LENGTH, format, args);
  va_end(args);
  return n->place_count++;
}

static int add_transition(struct net *n, int type, int rank, int bank) {
  struct transition *t;

  if (n->transition_count == n->transition_alloc) {
    n->transition_alloc = n->transition_alloc ? 2 * n->transition_alloc : 256;
    n->transitions = (struct transition *)realloc(
        n->transitions, n->transition_alloc * sizeof(struct transition));
  }
  t = &n->transitions[n->transition_count];
  memset(t, 0, sizeof(*t));
  t->type = type;
  t->rank = rank;
  t->bank = bank;
  n->index[type][rank][bank] = n->transition_count;
  return n->transition_count++;
}

static void add_arc(struct net *n, int transition, int place, int kind, int field, int weight,
                    const char *relation) {
  struct arc *a;

  if (n->arc_count == n->arc_alloc) {
    n->arc_alloc = n->arc_alloc ? 2 * n->arc_alloc : 4096;
    n->arcs = (struct arc *)realloc(n->arcs, n->arc_alloc * sizeof(struct arc));
  }
  a = &n->arcs[n->arc_count];
  a->sequence = n->arc_count++;
  a->transition = transition;
  a->place = place;
  a->kind = kind;
  a->field = field;
  a->weight = weight;
  a->relation = relation;
}

static void timed(struct net *n, int transition, int place, int field, const char *relation) {
  add_arc(n, transition, place, ARC_TIMED, field, 1, relation);
}

static void out(struct net *n, int transition, int place) {
  add_arc(n, transition, place, ARC_OUT, F_ONE, 1, "");
}

static int banks_of(int type) {
  switch (type) {
    case PETRI_ACT:
    case PETRI_RD:
    case PETRI_WR:
    case PETRI_PRE:
    case PETRI_REFPB:
      return PETRI_BANKS;
    case PETRI_REFP2B:
      return PETRI_BANKS / 2;
    default:
      return 1;
  }
}

static int group_of(int bank) { return bank >> 2; }

static int compare_arcs(const void *left, const void *right) {
  const struct arc *a = (const struct arc *)left;
  const struct arc *b = (const struct arc *)right;

  if (a->transition != b->transition) return a->transition - b->transition;
  return a->sequence - b->sequence;
}

/*
 * The net follows "DRAMPyML: A Formal Description of DRAM Protocols with
 * Timed Petri Nets" (section on places and arcs). A stamp place holds the
 * tokens of the commands that start a timing relation, and a timed arc
 * blocks its transition while the stamp's token is younger than the
 * relation. Stamp places keep only their youngest tokens, which are the
 * ones that bind.
 */
static void build(struct net *n) {
  int act_stamp[PETRI_RANKS][PETRI_BANKS], pre_stamp[PETRI_RANKS][PETRI_BANKS];
  int rd_stamp[PETRI_RANKS][PETRI_BANKS], wr_stamp[PETRI_RANKS][PETRI_BANKS];
  int ref_stamp[PETRI_RANKS][PETRI_BANKS];
  int prea[PETRI_RANKS], pre_rank[PETRI_RANKS], act_rank[PETRI_RANKS], faw[PETRI_RANKS];
  int rd_group[PETRI_RANKS][PETRI_GROUPS], wr_group[PETRI_RANKS][PETRI_GROUPS];
  int column[PETRI_RANKS], refab[PETRI_RANKS], refpb[PETRI_RANKS], mrw[PETRI_RANKS];
  int mrr[PETRI_RANKS], pde[PETRI_RANKS], pdx[PETRI_RANKS], sre[PETRI_RANKS], srx[PETRI_RANKS];
  int read_any, bus, bus_act;
  int r, b, g, type, t, i, other;

  /* Places */
  for (r = 0; r < PETRI_RANKS; r++) {
    for (b = 0; b < PETRI_BANKS; b++) {
      n->active[r][b] = add_place(n, 1, "ACTIVE r%d b%d", r, b);
      act_stamp[r][b] = add_place(n, 1, "ACT r%d b%d", r, b);
      pre_stamp[r][b] = add_place(n, 1, "PRE r%d b%d", r, b);
      rd_stamp[r][b] = add_place(n, 1, "RD r%d b%d", r, b);
      wr_stamp[r][b] = add_place(n, 1, "WR r%d b%d", r, b);
      ref_stamp[r][b] = add_place(n, 1, "REFPB r%d b%d", r, b);
    }
    n->power_down[r] = add_place(n, 1, "POWER_DOWN r%d", r);
    n->self_refresh[r] = add_place(n, 1, "SELF_REFRESH r%d", r);
    prea[r] = add_place(n, 1, "PREA r%d", r);
    pre_rank[r] = add_place(n, 1, "PRE r%d", r);
    act_rank[r] = add_place(n, 1, "ACT r%d", r);
    faw[r] = add_place(n, MAX_TOKENS, "ACT_WINDOW r%d", r);
    for (g = 0; g < PETRI_GROUPS; g++) {
      rd_group[r][g] = add_place(n, 1, "RD r%d bg%d", r, g);
      wr_group[r][g] = add_place(n, 1, "WR r%d bg%d", r, g);
    }
    column[r] = add_place(n, 1, "COLUMN r%d", r);
    refab[r] = add_place(n, 1, "REFAB r%d", r);
    refpb[r] = add_place(n, 1, "REFPB r%d", r);
    mrw[r] = add_place(n, 1, "MRW r%d", r);
    mrr[r] = add_place(n, 1, "MRR r%d", r);
    pde[r] = add_place(n, 1, "PDE r%d", r);
    pdx[r] = add_place(n, 1, "PDX r%d", r);
    sre[r] = add_place(n, 1, "SRE r%d", r);
    srx[r] = add_place(n, 1, "SRX r%d", r);
  }
  read_any = add_place(n, 1, "READ");
  bus = add_place(n, 1, "BUS");
  bus_act = add_place(n, 1, "BUS_ACT");
  n->slot[0] = add_place(n, 1, "SLOT0");
  n->slot[1] = add_place(n, 1, "SLOT1");

  /* Transitions */
  for (type = PETRI_ACT; type < PETRI_COMMANDS; type++)
    for (r = 0; r < PETRI_RANKS; r++)
      for (b = 0; b < banks_of(type); b++) add_transition(n, type, r, b);

  /* Command bus and rank-wide arcs */
  for (t = 0; t < n->transition_count; t++) {
    type = n->transitions[t].type;
    r = n->transitions[t].rank;

    timed(n, t, bus, F_ONE, "bus_tick");
    timed(n, t, bus_act, F_TWO, "bus_act");
    add_arc(n, t, n->slot[(type == PETRI_RD || type == PETRI_WR) ? 1 : 0], ARC_TEST, F_ONE, 1,
            "slot");
    out(n, t, bus);

    if (type != PETRI_PDX) add_arc(n, t, n->power_down[r], ARC_INHIBIT, F_ONE, 1, "in_power_down");
    if (type != PETRI_SRX)
      add_arc(n, t, n->self_refresh[r], ARC_INHIBIT, F_ONE, 1, "in_self_refresh");
    timed(n, t, refab[r], F_RFCAB, "tRFCab");
    timed(n, t, mrr[r], F_MRR, "tMRR");
    timed(n, t, pdx[r], F_XP, "tXP");
    timed(n, t, srx[r], F_XSR, "tXSR");
    if (type == PETRI_MRW)
      timed(n, t, mrw[r], F_MRW, "tMRW");
    else
      timed(n, t, mrw[r], F_MRD, "tMRD");
  }

  for (r = 0; r < PETRI_RANKS; r++) {
    /* Bank commands */
    for (b = 0; b < PETRI_BANKS; b++) {
      g = group_of(b);

      t = n->index[PETRI_ACT][r][b];
      add_arc(n, t, n->active[r][b], ARC_INHIBIT, F_ONE, 1, "act_bank_closed");
      timed(n, t, act_stamp[r][b], F_RC, "tRC");
      for (other = 0; other < PETRI_BANKS; other++)
        if (other != b) timed(n, t, act_stamp[r][other], F_RRD, "tRRD");
      add_arc(n, t, faw[r], ARC_TIMED, F_FAW, MAX_TOKENS, "tFAW");
      timed(n, t, pre_stamp[r][b], F_RPPB, "tRPpb");
      timed(n, t, prea[r], F_RPAB, "tRPab");
      timed(n, t, ref_stamp[r][b], F_RFCPB, "tRFCpb");
      for (other = 0; other < PETRI_BANKS; other++)
        if (other != b) timed(n, t, ref_stamp[r][other], F_PBR2ACT, "tpbR2act");
      out(n, t, n->active[r][b]);
      out(n, t, act_stamp[r][b]);
      out(n, t, act_rank[r]);
      out(n, t, faw[r]);
      out(n, t, bus_act);

      t = n->index[PETRI_RD][r][b];
      add_arc(n, t, n->active[r][b], ARC_TEST, F_ONE, 1, "col_bank_open");
      timed(n, t, act_stamp[r][b], F_RCD, "tRCD");
      for (i = 0; i < PETRI_GROUPS; i++) {
        timed(n, t, rd_group[r][i], i == g ? F_CCDL : F_CCDS, i == g ? "tCCD_L" : "tCCD_S");
        timed(n, t, wr_group[r][i], i == g ? F_WTRL : F_WTRS, i == g ? "tWTR_L" : "tWTR_S");
      }
      for (other = 0; other < PETRI_RANKS; other++)
        if (other != r) timed(n, t, column[other], F_CCDR, "tCCD_R");
      out(n, t, rd_stamp[r][b]);
      out(n, t, rd_group[r][g]);
      out(n, t, column[r]);
      out(n, t, read_any);

      t = n->index[PETRI_WR][r][b];
      add_arc(n, t, n->active[r][b], ARC_TEST, F_ONE, 1, "col_bank_open");
      timed(n, t, act_stamp[r][b], F_RCD, "tRCD");
      for (i = 0; i < PETRI_GROUPS; i++)
        timed(n, t, wr_group[r][i], i == g ? F_CCDL : F_CCDS, i == g ? "tCCD_L" : "tCCD_S");
      timed(n, t, read_any, F_RTW, "tRTW");
      for (other = 0; other < PETRI_RANKS; other++)
        if (other != r) timed(n, t, column[other], F_CCDR, "tCCD_R");
      out(n, t, wr_stamp[r][b]);
      out(n, t, wr_group[r][g]);
      out(n, t, column[r]);

      t = n->index[PETRI_PRE][r][b];
      add_arc(n, t, n->active[r][b], ARC_TEST, F_ONE, 1, "pre_bank_open");
      timed(n, t, act_stamp[r][b], F_RAS, "tRAS");
      timed(n, t, rd_stamp[r][b], F_RTP, "tRTP");
      timed(n, t, wr_stamp[r][b], F_WR, "tWR");
      add_arc(n, t, n->active[r][b], ARC_RESET, F_ONE, 1, "");
      out(n, t, pre_stamp[r][b]);
      out(n, t, pre_rank[r]);

      t = n->index[PETRI_REFPB][r][b];
      add_arc(n, t, n->active[r][b], ARC_INHIBIT, F_ONE, 1, "ref_bank_closed");
      timed(n, t, pre_stamp[r][b], F_RPPB, "tRPpb");
      timed(n, t, prea[r], F_RPAB, "tRPab");
      timed(n, t, act_rank[r], F_RRD, "tRRD");
      timed(n, t, refpb[r], F_PBR2PBR, "tpbR2pbR");
      out(n, t, ref_stamp[r][b]);
      out(n, t, refpb[r]);
    }

    /* Per-2-bank refresh of banks p and p + 8 */
    for (b = 0; b < PETRI_BANKS / 2; b++) {
      t = n->index[PETRI_REFP2B][r][b];
      for (i = b; i < PETRI_BANKS; i += PETRI_BANKS / 2) {
        add_arc(n, t, n->active[r][i], ARC_INHIBIT, F_ONE, 1, "ref_bank_closed");
        timed(n, t, pre_stamp[r][i], F_RPPB, "tRPpb");
        out(n, t, ref_stamp[r][i]);
      }
      timed(n, t, prea[r], F_RPAB, "tRPab");
      timed(n, t, act_rank[r], F_RRD, "tRRD");
      timed(n, t, refpb[r], F_PBR2PBR, "tpbR2pbR");
      out(n, t, refpb[r]);
    }

    /* Rank commands */
    t = n->index[PETRI_PREA][r][0];
    for (b = 0; b < PETRI_BANKS; b++) {
      timed(n, t, act_stamp[r][b], F_RAS, "tRAS");
      timed(n, t, rd_stamp[r][b], F_RTP, "tRTP");
      timed(n, t, wr_stamp[r][b], F_WR, "tWR");
      add_arc(n, t, n->active[r][b], ARC_RESET, F_ONE, 1, "");
    }
    out(n, t, prea[r]);

    t = n->index[PETRI_REFAB][r][0];
    for (b = 0; b < PETRI_BANKS; b++)
      add_arc(n, t, n->active[r][b], ARC_INHIBIT, F_ONE, 1, "rank_closed");
    timed(n, t, pre_rank[r], F_RPPB, "tRPpb");
    timed(n, t, prea[r], F_RPAB, "tRPab");
    out(n, t, refab[r]);

    t = n->index[PETRI_PDE][r][0];
    for (b = 0; b < PETRI_BANKS; b++)
      add_arc(n, t, n->active[r][b], ARC_INHIBIT, F_ONE, 1, "rank_closed");
    out(n, t, n->power_down[r]);
    out(n, t, pde[r]);

    t = n->index[PETRI_PDX][r][0];
    add_arc(n, t, n->power_down[r], ARC_IN, F_ONE, 1, "pdx_needs_pd");
    timed(n, t, pde[r], F_CKE, "tCKE");
    out(n, t, pdx[r]);

    t = n->index[PETRI_SRE][r][0];
    for (b = 0; b < PETRI_BANKS; b++)
      add_arc(n, t, n->active[r][b], ARC_INHIBIT, F_ONE, 1, "rank_closed");
    out(n, t, n->self_refresh[r]);
    out(n, t, sre[r]);

    t = n->index[PETRI_SRX][r][0];
    add_arc(n, t, n->self_refresh[r], ARC_IN, F_ONE, 1, "srx_needs_sr");
    timed(n, t, sre[r], F_SR, "tSR");
    out(n, t, srx[r]);

    t = n->index[PETRI_MRW][r][0];
    out(n, t, mrw[r]);

    /* An MRR counts as a read in every bank group of its rank. */
    t = n->index[PETRI_MRR][r][0];
    for (i = 0; i < PETRI_GROUPS; i++) {
      timed(n, t, rd_group[r][i], F_CCDL, "tCCD_L");
      timed(n, t, wr_group[r][i], F_WTRL, "tWTR_L");
      out(n, t, rd_group[r][i]);
    }
    for (other = 0; other < PETRI_RANKS; other++)
      if (other != r) timed(n, t, column[other], F_CCDR, "tCCD_R");
    out(n, t, mrr[r]);
    out(n, t, column[r]);
    out(n, t, read_any);
  }

  /* Group the arcs by transition */
  qsort(n->arcs, n->arc_count, sizeof(struct arc), compare_arcs);
  for (i = 0; i < n->arc_count; i++) {
    t = n->arcs[i].transition;
    if (n->transitions[t].arc_count == 0) n->transitions[t].first_arc = i;
    n->transitions[t].arc_count++;
  }
  n->built = 1;
}

/* TOKENS */
static void add_token(struct place *p, long long tick) {
  if (p->count == p->capacity) {
    /* The oldest token can no longer bind any arc of this place. */
    memmove(&p->birth[0], &p->birth[1], (p->count - 1) * sizeof(long long));
    p->count--;
  }
  p->birth[p->count++] = tick;
}

static void remove_tokens(struct place *p, int weight) {
  if (weight > p->count) weight = p->count;
  memmove(&p->birth[0], &p->birth[weight], (p->count - weight) * sizeof(long long));
  p->count -= weight;
}

static void clear_marking(struct net *n) {
  int i;

  for (i = 0; i < n->place_count; i++) n->places[i].count = 0;
}

static void set_slot_marking(struct net *n, long long tick) {
  n->places[n->slot[0]].count = (tick & 1) == 0;
  n->places[n->slot[1]].count = (tick & 1) == 1;
  n->places[n->slot[0]].birth[0] = tick;
  n->places[n->slot[1]].birth[0] = tick;
}

/* ENABLING RULE */
/* A timed arc takes its interval from the set in force at the later command, so a token
   placed before a switch is judged by the new set. */
static int arc_enabled(const struct net *n, const struct arc *a, long long tick, long long *age) {
  const struct place *p = &n->places[a->place];

  *age = 0;
  switch (a->kind) {
    case ARC_IN:
    case ARC_TEST:
      return p->count >= a->weight;
    case ARC_INHIBIT:
      return p->count < a->weight;
    case ARC_TIMED:
      if (p->count < a->weight) return 1;
      *age = tick - p->birth[p->count - a->weight];
      return *age >= (long long)n->timing[a->field];
    default:
      return 1;
  }
}

static struct net *net_of(int channel) {
  struct net *n;

  if (channel < 0 || channel >= PETRI_CHANNELS) return NULL;
  n = &nets[channel];
  if (!n->built) {
    build(n);
    n->timing[F_ONE] = 1;
    n->timing[F_TWO] = 2;
    n->last_tick = -1;
    n->switch_tick = -1;
    n->refresh.check = 1;
    n->refresh.tick_ns = 1.0;
  }
  return n;
}

static void describe(struct net *n, const struct transition *t, long long tick, const struct arc *a,
                     long long age) {
  const struct place *p = &n->places[a->place];
  int length;

  length = snprintf(n->error, ERROR_LENGTH, "%s r%d", command_name[t->type], t->rank);
  if (banks_of(t->type) > 1) length += snprintf(n->error + length, ERROR_LENGTH - length, " b%d", t->bank);
  length += snprintf(n->error + length, ERROR_LENGTH - length,
                     " at tick %lld (cycle %lld slot %d) is disabled by %s: ", tick, tick >> 1,
                     (int)(tick & 1), a->relation);
  if (a->kind == ARC_TIMED)
    snprintf(n->error + length, ERROR_LENGTH - length, "%s token age %lld, needs %u", p->name, age,
             n->timing[a->field]);
  else if (a->kind == ARC_INHIBIT)
    snprintf(n->error + length, ERROR_LENGTH - length, "%s is marked", p->name);
  else
    snprintf(n->error + length, ERROR_LENGTH - length, "%s is empty", p->name);
  if (a->kind == ARC_TIMED && n->switches > 0) {
    length = (int)strlen(n->error);
    snprintf(n->error + length, ERROR_LENGTH - length, " (timing set of point %u since tick %lld)",
             n->timing[F_POINT], n->switch_tick);
  }
}

#define MAX_LISTED 8

static void append_relations(struct net *n, const char *const *relations, int count) {
  size_t length;
  int i;

  for (i = 1; i < count; i++) {
    length = strlen(n->error);
    snprintf(n->error + length, ERROR_LENGTH - length, i == 1 ? "; also %s" : ", %s", relations[i]);
  }
}

static void refresh_integrate(struct net *n, long long tick);
static void refresh_paid(struct net *n, int type, int rank, int bank);

/* A disabled transition still fires, so the net follows the device after an error. */
int petri_fire(int channel, long long cycle, int slot, int type, int rank, int bank) {
  struct net *n = net_of(channel);
  const struct transition *t;
  const struct arc *a;
  const char *relations[MAX_LISTED];
  long long tick, age;
  int i, j, listed = 0;

  if (n == NULL) return -1;
  n->violations = 0;
  n->error[0] = 0;
  tick = 2 * cycle + slot;
  if (type > PETRI_NOP && type < PETRI_COMMANDS && banks_of(type) == 1) bank = 0;
  if (type <= PETRI_NOP || type >= PETRI_COMMANDS || rank < 0 || rank >= PETRI_RANKS || bank < 0 ||
      bank >= banks_of(type) || slot < 0 || slot > 1) {
    snprintf(n->error, ERROR_LENGTH,
             "command %d r%d b%d at tick %lld (cycle %lld slot %d) is disabled by bad_command: "
             "no such transition",
             type, rank, bank, tick, cycle, slot);
    n->violations = 1;
    return 1;
  }
  if (tick < n->last_tick) {
    snprintf(n->error, ERROR_LENGTH, "%s at tick %lld is earlier than tick %lld", command_name[type],
             tick, n->last_tick);
    n->violations = 1;
    return 1;
  }
  n->last_tick = tick;
  refresh_integrate(n, tick);
  set_slot_marking(n, tick);
  n->commands[type]++;

  t = &n->transitions[n->index[type][rank][bank]];
  for (i = 0; i < t->arc_count; i++) {
    a = &n->arcs[t->first_arc + i];
    if (arc_enabled(n, a, tick, &age)) continue;
    if (n->violations++ == 0) describe(n, t, tick, a, age);
    for (j = 0; j < listed && strcmp(relations[j], a->relation) != 0; j++) {
    }
    if (j == listed && listed < MAX_LISTED) relations[listed++] = a->relation;
  }
  append_relations(n, relations, listed);

  for (i = 0; i < t->arc_count; i++) {
    a = &n->arcs[t->first_arc + i];
    if (a->kind == ARC_RESET) n->places[a->place].count = 0;
    if (a->kind == ARC_IN) remove_tokens(&n->places[a->place], a->weight);
  }
  for (i = 0; i < t->arc_count; i++) {
    a = &n->arcs[t->first_arc + i];
    if (a->kind == ARC_OUT) add_token(&n->places[a->place], tick);
  }

  if (type == PETRI_REFAB || type == PETRI_REFPB || type == PETRI_REFP2B)
    refresh_paid(n, type, rank, bank);

  return n->violations != 0;
}

int petri_violations(int channel) {
  struct net *n = net_of(channel);

  return n ? n->violations : 0;
}

const char *petri_error(int channel) {
  struct net *n = net_of(channel);

  return n ? n->error : "no such channel";
}

int petri_rank_state(int channel, int rank) {
  struct net *n = net_of(channel);
  int state = 0;
  int b;

  if (n == NULL || rank < 0 || rank >= PETRI_RANKS) return 0;
  for (b = 0; b < PETRI_BANKS; b++)
    if (n->places[n->active[rank][b]].count) state |= PETRI_STATE_OPEN;
  if (n->places[n->power_down[rank]].count) state |= PETRI_STATE_POWER_DOWN;
  if (n->places[n->self_refresh[rank]].count) state |= PETRI_STATE_SELF_REF;
  return state;
}

void petri_set_timing(int channel, const svBitVecVal *image) {
  struct net *n = net_of(channel);
  int f, bit;
  unsigned value;

  if (n == NULL) return;
  for (f = 0; f < F_ONE; f++) {
    value = 0;
    for (bit = layout[f].width - 1; bit >= 0; bit--) {
      int position = layout[f].lsb + bit;
      value = (value << 1) | ((image[position >> 5] >> (position & 31)) & 1u);
    }
    n->timing[f] = value;
  }
}

static void refresh_restart(struct refresh *state);

int petri_reset(int channel) {
  struct net *n = net_of(channel);
  struct refresh *state;

  if (n == NULL) return -1;
  clear_marking(n);
  n->last_tick = -1;
  n->violations = 0;
  n->error[0] = 0;

  /* Limits, rates and the worst ages seen outlive a DRAM reset */
  state = &n->refresh;
  state->started = 0;
  refresh_restart(state);
  return 0;
}

/* REFRESH DEADLINE AND DEBT */

#define DEBT_LIMIT 31
#define DEBT_FLOOR (-32)
#define AGE_LIMIT 4095

static long long interval(const struct net *n) {
  switch (n->timing[F_REFGRAN]) {
    case GRAN_ALL_BANK:
      return n->timing[F_REFI];
    case GRAN_PER_BANK:
      return n->timing[F_REFIPB];
    case GRAN_PER_2_BANK:
      return n->timing[F_REFIP2B];
    default:
      return 0;
  }
}

static int targets_of(unsigned granularity) {
  switch (granularity) {
    case GRAN_PER_BANK:
      return PETRI_BANKS;
    case GRAN_PER_2_BANK:
      return PETRI_BANKS / 2;
    default:
      return 1;
  }
}

static long long rotation(const struct net *n) {
  return (long long)targets_of(n->timing[F_REFGRAN]) * interval(n);
}

static void refresh_restart(struct refresh *state) {
  int r, b;

  for (r = 0; r < PETRI_RANKS; r++) {
    state->clock[r] = 0;
    state->phase[r] = 0;
    state->debt[r] = 0;
    state->overruns[r] = 0;
    for (b = 0; b < PETRI_BANKS; b++) {
      state->last[r][b] = 0;
      state->overdue[r][b] = 0;
      state->intervals[r][b] = 0;
    }
  }
}

/* One refresh interval of a rank: debt rises, saturating at +31, and every bank ages. */
static void refresh_carry(struct refresh *state, int rank) {
  int b;

  if (state->debt[rank] < DEBT_LIMIT)
    state->debt[rank]++;
  else
    state->overruns[rank]++;
  for (b = 0; b < PETRI_BANKS; b++)
    if (state->intervals[rank][b] < AGE_LIMIT) state->intervals[rank][b]++;
}

/* Refresh time advances with the MR4 rate and stands still in self-refresh. */
static void refresh_integrate(struct net *n, long long tick) {
  struct refresh *state = &n->refresh;
  static const int scale[4] = {1, 2, 4, 4};
  long long delta;
  double step, length;
  int r;

  if (!state->started) {
    state->started = 1;
    state->tick = tick;
    return;
  }
  delta = tick - state->tick;
  if (delta <= 0) return;
  length = (double)interval(n) * state->tick_ns;
  for (r = 0; r < PETRI_RANKS; r++) {
    if (n->places[n->self_refresh[r]].count != 0) continue;
    step = (double)delta * state->tick_ns * scale[state->rate[r] & 3];
    state->clock[r] += step;
    if (length <= 0.0) continue;
    state->phase[r] += step;
    while (state->phase[r] >= length) {
      state->phase[r] -= length;
      refresh_carry(state, r);
    }
  }
  state->tick = tick;
}

/*
 * A REFAB counts as one full rotation of the granularity in force: every bank
 * of the rank restarts its age and debt falls by the targets per rotation, but
 * never below -L. A REFPB or REFP2B pays one interval of its own target.
 */
static void refresh_paid(struct net *n, int type, int rank, int bank) {
  struct refresh *state = &n->refresh;
  int i;

  for (i = 0; i < PETRI_BANKS; i++)
    if (type == PETRI_REFAB || (type == PETRI_REFPB && i == bank) ||
        (type == PETRI_REFP2B && (i & (PETRI_BANKS / 2 - 1)) == bank)) {
      state->last[rank][i] = state->clock[rank];
      state->overdue[rank][i] = 0;
      state->intervals[rank][i] = 0;
    }
  /* A REFAB never raises debt that a lowered L has left below -L */
  if (type == PETRI_REFAB) {
    if (state->debt[rank] - targets_of(n->timing[F_REFGRAN]) >= -state->pullin)
      state->debt[rank] -= targets_of(n->timing[F_REFGRAN]);
    else if (state->debt[rank] > -state->pullin)
      state->debt[rank] = -state->pullin;
  } else if (state->debt[rank] > DEBT_FLOOR) {
    state->debt[rank]--;
  }
}

/*
 * A new granularity converts the refresh state of each rank once. A target
 * takes the largest whole age of its banks, rescaled to the new targets per
 * rotation. Going to more targets, the part interval since the last tick is
 * added in new intervals, rounded up; going to fewer, the age is rounded up.
 * Debt becomes the largest new age less P times one less than the new
 * targets per rotation, plus one, no lower than -L and no higher than +31.
 * The phase has already been scaled to the new interval.
 */
static void refresh_convert(struct net *n, unsigned from, unsigned to) {
  struct refresh *state = &n->refresh;
  int old_targets = targets_of(from);
  int new_targets = targets_of(to);
  double length = (double)interval(n) * state->tick_ns;
  int r, i, target, oldest, age, largest, part;

  for (r = 0; r < PETRI_RANKS; r++) {
    largest = 0;
    part = 0;
    if (new_targets > old_targets && length > 0.0) {
      double share = state->phase[r] / length * (double)(new_targets / old_targets - 1);
      part = (int)share;
      if ((double)part < share - 1e-9) part++;
    }
    for (target = 0; target < new_targets; target++) {
      oldest = 0;
      for (i = 0; i < PETRI_BANKS / new_targets; i++) {
        int b = target + i * new_targets;
        if (state->intervals[r][b] > oldest) oldest = state->intervals[r][b];
      }
      if (new_targets >= old_targets)
        age = oldest * (new_targets / old_targets) + part;
      else
        age = (oldest + old_targets / new_targets - 1) / (old_targets / new_targets);
      if (age > AGE_LIMIT) age = AGE_LIMIT;
      for (i = 0; i < PETRI_BANKS / new_targets; i++) state->intervals[r][target + i * new_targets] = age;
      if (age > largest) largest = age;
    }
    state->debt[r] = largest - state->postpone * (new_targets - 1) + 1;
    if (state->debt[r] > DEBT_LIMIT) state->debt[r] = DEBT_LIMIT;
    if (state->debt[r] < -state->pullin) state->debt[r] = -state->pullin;
  }
}

static double deadline_of(const struct net *n) {
  return (double)(n->refresh.postpone + 1) * (double)rotation(n) * n->refresh.tick_ns;
}

void petri_refresh_start(int channel, long long cycle) {
  struct net *n = net_of(channel);

  if (n == NULL) return;
  n->refresh.started = 1;
  n->refresh.tick = 2 * cycle;
  refresh_restart(&n->refresh);
}

void petri_set_refresh_limits(int channel, int postpone) {
  struct net *n = net_of(channel);

  if (n) n->refresh.postpone = postpone;
}

void petri_set_refresh_pullin(int channel, int pullin) {
  struct net *n = net_of(channel);

  if (n) n->refresh.pullin = pullin;
}

int petri_refresh_debt(int channel, int rank) {
  struct net *n = net_of(channel);

  if (n == NULL || rank < 0 || rank >= PETRI_RANKS) return 0;
  return n->refresh.debt[rank];
}

int petri_refresh_overruns(int channel, int rank) {
  struct net *n = net_of(channel);

  if (n == NULL || rank < 0 || rank >= PETRI_RANKS) return 0;
  return n->refresh.overruns[rank];
}

int petri_refresh_age(int channel, int rank, int bank) {
  struct net *n = net_of(channel);

  if (n == NULL || rank < 0 || rank >= PETRI_RANKS || bank < 0 || bank >= PETRI_BANKS) return 0;
  return n->refresh.intervals[rank][bank];
}

void petri_set_refresh_rate(int channel, int rank, int code) {
  struct net *n = net_of(channel);

  if (n && rank >= 0 && rank < PETRI_RANKS) n->refresh.rate[rank] = code & 3;
}

void petri_refresh_check(int channel, int enable) {
  struct net *n = net_of(channel);

  if (n) n->refresh.check = enable != 0;
}

void petri_refresh_clear(int channel) {
  struct net *n = net_of(channel);
  int r, b;

  if (n == NULL) return;
  for (r = 0; r < PETRI_RANKS; r++)
    for (b = 0; b < PETRI_BANKS; b++) {
      n->refresh.last[r][b] = n->refresh.clock[r];
      n->refresh.overdue[r][b] = 0;
      n->refresh.intervals[r][b] = 0;
    }
}

/* OPERATING POINT */
void petri_set_tick(int channel, double tick_ns) {
  struct net *n = net_of(channel);

  if (n && tick_ns > 0.0) n->refresh.tick_ns = tick_ns;
}

double petri_tick(int channel) {
  struct net *n = net_of(channel);

  return n ? n->refresh.tick_ns : 0.0;
}

/*
 * A switch takes the new timing set and tick length in the cycle of the clock
 * change, when every rank of every channel is in self-refresh. Refresh time before it is counted at the old tick
 * length. An age keeps its share of the rotation interval, because the
 * specification holds ages as whole intervals, so a change of granularity
 * moves the deadline with the age. The interval phase keeps its fraction.
 */
void petri_switch(int channel, long long cycle, const svBitVecVal *image, double tick_ns) {
  struct net *n = net_of(channel);
  struct refresh *state;
  double before, after, age, old_interval, new_interval;
  unsigned old_granularity;
  int r, b;

  if (n == NULL || tick_ns <= 0.0) return;
  state = &n->refresh;
  refresh_integrate(n, 2 * cycle);
  before = (double)rotation(n) * state->tick_ns;
  old_interval = (double)interval(n) * state->tick_ns;
  old_granularity = n->timing[F_REFGRAN];
  petri_set_timing(channel, image);
  state->tick_ns = tick_ns;
  after = (double)rotation(n) * state->tick_ns;
  new_interval = (double)interval(n) * state->tick_ns;
  if (before > 0.0 && after > 0.0 && before != after)
    for (r = 0; r < PETRI_RANKS; r++)
      for (b = 0; b < PETRI_BANKS; b++) {
        age = state->clock[r] - state->last[r][b];
        state->last[r][b] = state->clock[r] - age * after / before;
      }
  if (old_interval > 0.0 && new_interval > 0.0)
    for (r = 0; r < PETRI_RANKS; r++) state->phase[r] *= new_interval / old_interval;
  if (old_granularity != n->timing[F_REFGRAN])
    refresh_convert(n, old_granularity, n->timing[F_REFGRAN]);
  n->switch_tick = 2 * cycle;
  n->switches++;
}

int petri_switches(int channel) {
  struct net *n = net_of(channel);

  return n ? n->switches : 0;
}

int petri_advance(int channel, long long cycle) {
  struct net *n = net_of(channel);
  struct refresh *state;
  double deadline, age;
  long long tick;
  int r, b, overdue = 0, length;

  if (n == NULL) return -1;
  state = &n->refresh;
  tick = 2 * cycle;
  refresh_integrate(n, tick);
  deadline = deadline_of(n);
  if (deadline <= 0.0) return 0;

  for (r = 0; r < PETRI_RANKS; r++)
    for (b = 0; b < PETRI_BANKS; b++) {
      age = state->clock[r] - state->last[r][b];
      if (age / deadline > state->max_fraction[r][b]) state->max_fraction[r][b] = age / deadline;
      if (!state->check || age < deadline || state->overdue[r][b]) continue;
      state->overdue[r][b] = 1;
      if (overdue++ == 0) {
        length = snprintf(n->error, ERROR_LENGTH,
                          "refresh deadline at tick %lld (cycle %lld): r%d b%d age %.0f reached %.0f%s",
                          tick, cycle, r, b, age, deadline,
                          state->tick_ns == 1.0 ? " ticks" : " ns");
        n->error[length] = 0;
      }
    }
  if (overdue > 1) {
    length = (int)strlen(n->error);
    snprintf(n->error + length, ERROR_LENGTH - length, "; %d banks in all", overdue);
  }
  return overdue;
}

/* STATISTICS */
int petri_stat_commands(int channel, int type) {
  struct net *n = net_of(channel);

  if (n == NULL || type < 0 || type >= PETRI_COMMANDS) return 0;
  return (int)n->commands[type];
}

double petri_stat_refresh(int channel, int rank, int bank) {
  struct net *n = net_of(channel);

  if (n == NULL || rank < 0 || rank >= PETRI_RANKS || bank < 0 || bank >= PETRI_BANKS) return 0.0;
  return n->refresh.max_fraction[rank][bank];
}

void petri_stat_clear(int channel) {
  struct net *n = net_of(channel);

  if (n == NULL) return;
  memset(n->commands, 0, sizeof(n->commands));
  memset(n->refresh.max_fraction, 0, sizeof(n->refresh.max_fraction));
}
