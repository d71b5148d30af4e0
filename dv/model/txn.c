#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "txn.h"

#define MAX_PORTS 4
#define NUM_IDS 256
#define LINE_BYTES 64
#define BUS_BYTES 32
#define WORD_BYTES 8
#define NEVER LLONG_MAX
#define MAX_MESSAGES 30

enum { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2 };
enum { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum { UNWRITTEN_ANY = 0, UNWRITTEN_CONSTANT = 1, UNWRITTEN_PATTERN = 2 };

enum { STRB_FULL = 0, STRB_RANDOM = 1, STRB_SPARSE = 2, STRB_MIXED = 3, STRB_LANE_SET = 16, STRB_HOLE = 64 };
enum { STAT_READ_BEATS, STAT_WRITE_BEATS, STAT_READ_DECERR, STAT_WRITE_DECERR, STAT_ECC_SLVERR,
       STAT_READS, STAT_WRITES, STAT_ECC_INJECTED, STAT_ECC_SLVERR_SURE, STAT_ECC_SLVERR_MAYBE,
       STAT_ECC_OKAY_MAYBE, STAT_COUNT };

/* ECC word states, as sets: bit 0 clean or corrected, bit 1 uncorrectable */
enum { WORD_CLEAN = 1, WORD_BAD = 2, WORD_EITHER = 3 };

/* ADDRESS MAP */
static struct {
    int channel_pos, rank_pos, bg0_pos, bg1_pos, ba0_pos, ba1_pos, row_pos, lcol_pos;
    int row_bits, cap_log2;
    unsigned hash_channel, hash_bg0, hash_bg1, hash_ba0, hash_ba1;
} map;
static int num_ports = MAX_PORTS;
static int num_channels = 2;
static int ecc_enable;
static int unwritten_mode = UNWRITTEN_ANY;
static int unwritten_value;
static svScope tb_scope;

/* RANDOM NUMBERS */
static unsigned long long rng_state = 0x9E3779B97F4A7C15ull;

void txn_seed(int seed) {
    rng_state = 0x9E3779B97F4A7C15ull ^ ((unsigned long long)(unsigned)seed * 0xD1B54A32D192ED03ull);
    if (rng_state == 0) rng_state = 1;
    for (int i = 0; i < 8; i++) txn_rand();
}

unsigned int txn_rand(void) {
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return (unsigned int)((rng_state * 0x2545F4914F6CDD1Dull) >> 32);
}

/* RECORDS */
typedef struct {
    int port, id, len, size, burst;
    unsigned long long addr;
    unsigned long long seq;
    long long aw_cycle;
    long long b_cycle;
    long long *w_cycle;
    unsigned char *data;
    unsigned *strb;
    int beats_in;
    int decerr;
    int may_poison;
    int next;
    int done;
    unsigned long long request_line;
    unsigned char request_mask[LINE_BYTES / WORD_BYTES];
} write_rec;

typedef struct {
    int port, id, len, size, burst;
    unsigned long long addr;
    unsigned long long serial;
    long long ar_cycle;
    int beats;
    int next;
    int used;
} read_rec;

typedef struct {
    int write;
    unsigned short beat;
    unsigned char value;
    long long visible;
} hist_entry;

typedef struct {
    hist_entry *entry;
    int count, capacity;
} byte_hist;

/* The last error injected into a word, and the full-word writes accepted since */
typedef struct {
    int write;
    long long visible;
} full_write;

typedef struct {
    long long cycle;
    int kind;
    full_write *full;
    int full_count, full_capacity;
} word_error;

typedef struct {
    unsigned long long key;
    int clean_write[LINE_BYTES / WORD_BYTES];
    byte_hist byte[LINE_BYTES];
    word_error error[LINE_BYTES / WORD_BYTES];
} line_rec;

static write_rec *writes;
static int write_count, write_capacity;
static unsigned long long write_seq;

static read_rec *reads;
static int read_capacity, read_free = -1;
static unsigned long long read_serial;

static int rd_head[MAX_PORTS][NUM_IDS], rd_tail[MAX_PORTS][NUM_IDS];
static int wr_head[MAX_PORTS][NUM_IDS], wr_tail[MAX_PORTS][NUM_IDS];
static int outstanding[MAX_PORTS];

/* accepted reads in AR order, for the pruning horizon */
typedef struct {
    int handle;
    unsigned long long serial;
} ar_slot;
static ar_slot *ar_order;
static int ar_head, ar_tail, ar_capacity;

static line_rec **lines;
static int line_slots, line_used;

static long long now;
static long long checked;
static int errors;
static long long stats[STAT_COUNT];

/* MESSAGES */
static void fail(long long cycle, const char *text) {
    errors++;
    if (errors <= MAX_MESSAGES) printf("[%lld] TXN ERROR %s\n", cycle, text);
    if (errors == MAX_MESSAGES) printf("[%lld] TXN further errors not printed\n", cycle);
    fflush(stdout);
}

static void *grow(void *base, int *capacity, int needed, size_t size) {
    if (needed <= *capacity) return base;
    int n = *capacity ? *capacity : 64;
    while (n < needed) n *= 2;
    void *p = realloc(base, (size_t)n * size);
    if (!p) {
        fprintf(stderr, "txn: out of memory\n");
        exit(2);
    }
    *capacity = n;
    return p;
}

/* MAP DECODE */
static int addr_bit(unsigned long long a, int pos) { return (int)((a >> pos) & 1u); }

static int hash_bit(unsigned long long a, unsigned mask) {
    return __builtin_parityll((a >> 8) & (unsigned long long)mask);
}

static unsigned field(const svBitVecVal *words, int low, int width) {
    unsigned w = words[low / 32] >> (low % 32);
    return width == 32 ? w : (w & ((1u << width) - 1));
}

void txn_configure(const svBitVecVal *m, int ports, int channels, int ecc) {
    map.channel_pos = field(m, 0, 6);
    map.rank_pos = field(m, 8, 6);
    map.bg0_pos = field(m, 16, 6);
    map.bg1_pos = field(m, 24, 6);
    map.ba0_pos = field(m, 32, 6);
    map.ba1_pos = field(m, 40, 6);
    map.row_pos = field(m, 48, 6);
    map.lcol_pos = field(m, 56, 6);
    map.row_bits = field(m, 64, 5);
    map.cap_log2 = field(m, 72, 6);
    map.hash_channel = field(m, 96, 32);
    map.hash_bg0 = field(m, 128, 32);
    map.hash_bg1 = field(m, 160, 32);
    map.hash_ba0 = field(m, 192, 32);
    map.hash_ba1 = field(m, 224, 32);
    num_ports = ports;
    num_channels = channels;
    ecc_enable = ecc;
    tb_scope = svGetScope();
}

void txn_set_unwritten(int mode, int value) {
    unwritten_mode = mode;
    unwritten_value = value & 0xff;
}

static int line_decerr(unsigned long long a) {
    int lcol = (int)((a >> map.lcol_pos) & 31u);
    if (map.cap_log2 < 40 && (a >> map.cap_log2) != 0) return 1;
    return ecc_enable && lcol >= 28;
}

int txn_decode(long long addr, int *channel, int *rank, int *bank, int *row, int *lcol) {
    unsigned long long a = (unsigned long long)addr & ((1ull << 40) - 1);
    int bg0 = addr_bit(a, map.bg0_pos) ^ hash_bit(a, map.hash_bg0);
    int bg1 = addr_bit(a, map.bg1_pos) ^ hash_bit(a, map.hash_bg1);
    int ba0 = addr_bit(a, map.ba0_pos) ^ hash_bit(a, map.hash_ba0);
    int ba1 = addr_bit(a, map.ba1_pos) ^ hash_bit(a, map.hash_ba1);
    *channel = num_channels > 1 ? (addr_bit(a, map.channel_pos) ^ hash_bit(a, map.hash_channel)) : 0;
    *rank = addr_bit(a, map.rank_pos);
    *bank = (bg1 << 3) | (bg0 << 2) | (ba1 << 1) | ba0;
    *row = (int)((a >> map.row_pos) & ((1ull << map.row_bits) - 1));
    *lcol = (int)((a >> map.lcol_pos) & 31u);
    return line_decerr(a);
}

/* The hash masks are expected to leave out the hashed positions, so each hashed bit can be solved alone. */
long long txn_encode(int channel, int rank, int bank, int row, int lcol) {
    unsigned long long a = 0;
    a |= ((unsigned long long)row & ((1ull << map.row_bits) - 1)) << map.row_pos;
    a |= ((unsigned long long)lcol & 31u) << map.lcol_pos;
    a |= ((unsigned long long)rank & 1u) << map.rank_pos;
    int want[5] = {channel & 1, (bank >> 2) & 1, (bank >> 3) & 1, bank & 1, (bank >> 1) & 1};
    int pos[5] = {map.channel_pos, map.bg0_pos, map.bg1_pos, map.ba0_pos, map.ba1_pos};
    unsigned mask[5] = {map.hash_channel, map.hash_bg0, map.hash_bg1, map.hash_ba0, map.hash_ba1};
    for (int f = num_channels > 1 ? 0 : 1; f < 5; f++)
        a |= (unsigned long long)(want[f] ^ hash_bit(a, mask[f])) << pos[f];
    int c, r, b, ro, lc;
    txn_decode((long long)a, &c, &r, &b, &ro, &lc);
    if (c != (channel & (num_channels > 1 ? 1 : 0)) || r != rank || b != bank || lc != lcol ||
        ro != (int)(row & ((1 << map.row_bits) - 1))) {
        char text[160];
        snprintf(text, sizeof text, "map encode is not invertible for ch %d rank %d bank %d row %d lcol %d",
                 channel, rank, bank, row, lcol);
        fail(now, text);
    }
    return (long long)a;
}

/* BURST GEOMETRY */
static unsigned long long beat_addr(unsigned long long addr, int len, int size, int burst, int beat) {
    unsigned long long bytes = 1ull << size;
    unsigned long long aligned = addr & ~(bytes - 1);
    if (burst == BURST_FIXED || beat == 0) return addr;
    if (burst == BURST_WRAP) {
        unsigned long long span = bytes * (unsigned long long)len;
        unsigned long long lower = addr & ~(span - 1);
        return lower + ((addr - lower + (unsigned long long)beat * bytes) % span);
    }
    return aligned + (unsigned long long)beat * bytes;
}

static unsigned beat_lanes(unsigned long long a, int size) {
    unsigned bytes = 1u << size;
    unsigned low = (unsigned)(a % BUS_BYTES);
    unsigned high = (unsigned)((a & ~(unsigned long long)(bytes - 1)) % BUS_BYTES) + bytes - 1;
    unsigned lanes = 0;
    for (unsigned j = low; j <= high; j++) lanes |= 1u << j;
    return lanes;
}

/* LINE STORE */
static unsigned long long line_hash(unsigned long long key) {
    key ^= key >> 33;
    key *= 0xff51afd7ed558ccdull;
    key ^= key >> 33;
    return key;
}

static line_rec *find_line(unsigned long long key, int create) {
    if (line_slots == 0 || (create && 2 * (line_used + 1) > line_slots)) {
        if (!create && line_slots == 0) return NULL;
        int old_slots = line_slots;
        line_rec **old = lines;
        line_slots = old_slots ? old_slots * 2 : 4096;
        lines = (line_rec **)calloc((size_t)line_slots, sizeof(line_rec *));
        for (int i = 0; i < old_slots; i++) {
            if (!old[i]) continue;
            unsigned long long h = line_hash(old[i]->key) & (unsigned long long)(line_slots - 1);
            while (lines[h]) h = (h + 1) & (unsigned long long)(line_slots - 1);
            lines[h] = old[i];
        }
        free(old);
    }
    unsigned long long h = line_hash(key) & (unsigned long long)(line_slots - 1);
    while (lines[h]) {
        if (lines[h]->key == key) return lines[h];
        h = (h + 1) & (unsigned long long)(line_slots - 1);
    }
    if (!create) return NULL;
    line_rec *line = (line_rec *)calloc(1, sizeof(line_rec));
    line->key = key;
    for (int w = 0; w < LINE_BYTES / WORD_BYTES; w++) {
        line->clean_write[w] = -1;
        line->error[w].cycle = -1;
    }
    lines[h] = line;
    line_used++;
    return line;
}

/* ORDERING RULES */
static int newer(const hist_entry *f, const hist_entry *e) {
    if (f->write == e->write) return f->beat > e->beat;
    const write_rec *wf = &writes[f->write];
    const write_rec *we = &writes[e->write];
    if (we->b_cycle != NEVER && wf->aw_cycle > we->b_cycle) return 1;
    return wf->port == we->port && wf->id == we->id && wf->seq > we->seq;
}

static long long horizon(void) {
    while (ar_head != ar_tail) {
        int h = ar_order[ar_head].handle;
        if (reads[h].used && reads[h].serial == ar_order[ar_head].serial) return reads[h].ar_cycle;
        ar_head = (ar_head + 1) % ar_capacity;
    }
    return now;
}

/* Drop entries that no read accepted from the horizon on may still return. */
static void prune(byte_hist *h, long long limit) {
    int kept = 0;
    for (int i = 0; i < h->count; i++) {
        int dead = 0;
        for (int j = 0; j < h->count && !dead; j++)
            if (j != i && writes[h->entry[j].write].b_cycle < limit && newer(&h->entry[j], &h->entry[i])) dead = 1;
        if (!dead) h->entry[kept++] = h->entry[i];
    }
    h->count = kept;
}

static void add_entry(byte_hist *h, int write, int beat, unsigned char value, long long visible) {
    if (h->count == h->capacity) {
        h->capacity = h->capacity ? 2 * h->capacity : 2;
        h->entry = (hist_entry *)realloc(h->entry, (size_t)h->capacity * sizeof(hist_entry));
    }
    hist_entry *e = &h->entry[h->count++];
    e->write = write;
    e->beat = (unsigned short)beat;
    e->value = value;
    e->visible = visible;
    if (h->count > 3) prune(h, horizon());
}

/* A defined fill is a valid codeword, so only the any-value mode leaves words without check bytes. */
static int word_clean(const line_rec *line, int word, long long ar_cycle) {
    if (unwritten_mode != UNWRITTEN_ANY) return 1;
    if (!line || line->clean_write[word] < 0) return 0;
    return writes[line->clean_write[word]].b_cycle < ar_cycle;
}


/* ECC ERRORS
 * Errors are injected only while no transaction is open. A word keeps an
 * uncorrectable error, poisoned or not, until a full-word write, and the
 * commit order of writes is known only from B-before-AW and per-ID order, so
 * the model keeps the set of states a word can be in. */
static int write_before(const write_rec *f, const write_rec *w) {
    if (f->b_cycle != NEVER && f->b_cycle < w->aw_cycle) return 1;
    return f->port == w->port && f->id == w->id && f->seq < w->seq;
}

static int write_after(const write_rec *f, const write_rec *w) {
    return f->port == w->port && f->id == w->id && f->seq > w->seq;
}

static int word_states_write(const line_rec *line, int word, int handle) {
    const write_rec *w = &writes[handle];
    if (!line || line->error[word].cycle < 0 || line->error[word].cycle > w->aw_cycle) return WORD_CLEAN;
    const word_error *e = &line->error[word];
    int states = e->kind;
    for (int i = 0; i < e->full_count; i++) {
        const write_rec *f = &writes[e->full[i].write];
        if (e->full[i].write == handle || write_after(f, w)) continue;
        if (write_before(f, w)) return WORD_CLEAN;
        states |= WORD_CLEAN;
    }
    return states;
}

static int word_states_read(const line_rec *line, int word, const read_rec *r, long long r_cycle) {
    if (!line || line->error[word].cycle < 0 || line->error[word].cycle > r->ar_cycle) return WORD_CLEAN;
    const word_error *e = &line->error[word];
    int states = e->kind;
    for (int i = 0; i < e->full_count; i++) {
        const write_rec *f = &writes[e->full[i].write];
        if (f->b_cycle != NEVER && f->b_cycle < r->ar_cycle) return WORD_CLEAN;
        if (e->full[i].visible < r_cycle) states |= WORD_CLEAN;
    }
    return states;
}

static void note_full_write(line_rec *line, int word, int handle, long long visible) {
    word_error *e = &line->error[word];
    if (e->cycle < 0) return;
    if (e->full_count == e->full_capacity) {
        e->full_capacity = e->full_capacity ? 2 * e->full_capacity : 4;
        e->full = (full_write *)realloc(e->full, (size_t)e->full_capacity * sizeof(full_write));
    }
    e->full[e->full_count].write = handle;
    e->full[e->full_count].visible = visible;
    e->full_count++;
}

static int any_open(void) {
    for (int p = 0; p < MAX_PORTS; p++)
        if (outstanding[p]) return 1;
    return 0;
}

int txn_ecc_word_clean(long long addr, int word) {
    const line_rec *line = find_line(((unsigned long long)addr & ((1ull << 40) - 1)) >> 6, 0);
    if (!line || line->error[word & 7].cycle < 0) return 1;
    return line->error[word & 7].full_count > 0;
}

int txn_ecc_inject(long long addr, int word, int kind, long long cycle) {
    char text[160];
    now = cycle;
    if (any_open()) {
        snprintf(text, sizeof text, "ECC error injected at 0x%010llx word %d while transactions are open",
                 (unsigned long long)addr, word);
        fail(cycle, text);
        return 1;
    }
    if (!txn_ecc_word_clean(addr, word)) {
        snprintf(text, sizeof text, "ECC error injected at 0x%010llx word %d over an earlier one",
                 (unsigned long long)addr, word);
        fail(cycle, text);
        return 1;
    }
    stats[STAT_ECC_INJECTED]++;
    if (kind != TXN_ECC_UNCORRECTABLE && kind != TXN_ECC_MAYBE) return 0;
    line_rec *line = find_line(((unsigned long long)addr & ((1ull << 40) - 1)) >> 6, 1);
    word_error *e = &line->error[word & 7];
    e->cycle = cycle;
    e->kind = kind == TXN_ECC_UNCORRECTABLE ? WORD_BAD : WORD_EITHER;
    e->full_count = 0;
    return 0;
}

/* B outcome of the ECC words: bit 0 SLVERR allowed, bit 1 SLVERR required.
 * Each line request is judged in beat order, with the words the write itself
 * covered in an earlier request counted as clean. */
static int write_ecc_outcome(int handle) {
    const write_rec *w = &writes[handle];
    unsigned char mask[LINE_BYTES / WORD_BYTES];
    unsigned char own_full[LINE_BYTES / WORD_BYTES];
    unsigned long long current = ~0ull, own_line = ~0ull;
    int outcome = 0;
    memset(mask, 0, sizeof mask);
    memset(own_full, 0, sizeof own_full);
    for (int beat = 0; beat <= w->len; beat++) {
        unsigned long long base = ~0ull;
        unsigned long long a = 0;
        if (beat < w->len) {
            a = beat_addr(w->addr, w->len, w->size, w->burst, beat);
            base = a & ~(unsigned long long)(LINE_BYTES - 1);
        }
        if (current != ~0ull && (base != current || w->burst == BURST_FIXED || beat == w->len)) {
            const line_rec *line = find_line(current >> 6, 0);
            if (current != own_line) memset(own_full, 0, sizeof own_full);
            own_line = current;
            for (int word = 0; word < LINE_BYTES / WORD_BYTES; word++) {
                if (mask[word] == 0xffu) own_full[word] = 1;
                if (mask[word] == 0 || mask[word] == 0xffu || own_full[word] || line_decerr(current)) continue;
                int states = word_states_write(line, word, handle);
                if (states & WORD_BAD) outcome |= 1;
                if (states == WORD_BAD) outcome |= 2;
            }
            memset(mask, 0, sizeof mask);
        }
        if (beat == w->len) break;
        current = base;
        unsigned half = (unsigned)(a & BUS_BYTES);
        for (int k = 0; k < BUS_BYTES / WORD_BYTES; k++)
            mask[half / WORD_BYTES + k] |= (unsigned char)(w->strb[beat] >> (k * WORD_BYTES));
    }
    return outcome;
}

/* WRITES */
int txn_write_new(int port, int id, long long addr, int len, int size, int burst, int strb_mode) {
    writes = (write_rec *)grow(writes, &write_capacity, write_count + 1, sizeof(write_rec));
    int handle = write_count++;
    write_rec *w = &writes[handle];
    memset(w, 0, sizeof *w);
    w->port = port;
    w->id = id;
    w->addr = (unsigned long long)addr & ((1ull << 40) - 1);
    w->len = len;
    w->size = size;
    w->burst = burst;
    w->seq = write_seq++;
    w->aw_cycle = -1;
    w->b_cycle = NEVER;
    w->next = -1;
    w->request_line = ~0ull;
    w->data = (unsigned char *)malloc((size_t)len * BUS_BYTES);
    w->strb = (unsigned *)malloc((size_t)len * sizeof(unsigned));
    w->w_cycle = (long long *)malloc((size_t)len * sizeof(long long));
    for (int i = 0; i < len; i++) {
        unsigned long long a = beat_addr(w->addr, len, size, burst, i);
        unsigned lanes = beat_lanes(a, size);
        unsigned pick;
        int mode = strb_mode == STRB_MIXED ? (int)(txn_rand() % 3) : strb_mode;
        if (mode == STRB_RANDOM) pick = txn_rand();
        else if (mode == STRB_SPARSE) pick = txn_rand() & txn_rand() & txn_rand();
        else if (mode >= STRB_HOLE && (a & BUS_BYTES) == ((unsigned)(mode - STRB_HOLE) & BUS_BYTES))
            pick = ~(1u << ((mode - STRB_HOLE) % BUS_BYTES));
        else if (mode >= STRB_HOLE) pick = ~0u;
        else if (mode >= STRB_LANE_SET) pick = 0x11111111u << (mode - STRB_LANE_SET) % 4;
        else pick = ~0u;
        w->strb[i] = lanes & pick;
        w->w_cycle[i] = -1;
        for (int j = 0; j < BUS_BYTES; j++) w->data[i * BUS_BYTES + j] = (unsigned char)txn_rand();
        if (line_decerr(a & ~(unsigned long long)(LINE_BYTES - 1))) w->decerr = 1;
    }
    outstanding[port]++;
    stats[STAT_WRITES]++;
    return handle;
}

void txn_write_beat(int handle, int beat, svBitVecVal *data, svBitVecVal *strb) {
    const write_rec *w = &writes[handle];
    for (int k = 0; k < BUS_BYTES / 4; k++) {
        const unsigned char *b = &w->data[beat * BUS_BYTES + 4 * k];
        data[k] = (svBitVecVal)b[0] | ((svBitVecVal)b[1] << 8) | ((svBitVecVal)b[2] << 16) |
                  ((svBitVecVal)b[3] << 24);
    }
    strb[0] = w->strb[beat];
}

static void apply_beat(int handle, int beat) {
    write_rec *w = &writes[handle];
    unsigned long long a = beat_addr(w->addr, w->len, w->size, w->burst, beat);
    unsigned long long base = a & ~(unsigned long long)(LINE_BYTES - 1);
    long long visible = w->aw_cycle > w->w_cycle[beat] ? w->aw_cycle : w->w_cycle[beat];
    stats[STAT_WRITE_BEATS]++;
    if (line_decerr(base)) {
        stats[STAT_WRITE_DECERR]++;
        return;
    }
    line_rec *line = find_line(base >> 6, 1);
    unsigned half = (unsigned)(a & BUS_BYTES);
    unsigned strb = w->strb[beat];
    for (int j = 0; j < BUS_BYTES; j++)
        if ((strb >> j) & 1u) add_entry(&line->byte[half + j], handle, beat, w->data[beat * BUS_BYTES + j], visible);
    if (base != w->request_line || w->burst == BURST_FIXED) {
        w->request_line = base;
        memset(w->request_mask, 0, sizeof w->request_mask);
    }
    for (int k = 0; k < BUS_BYTES / WORD_BYTES; k++) {
        unsigned word_strb = (strb >> (k * WORD_BYTES)) & 0xffu;
        int word = (int)(half / WORD_BYTES) + k;
        unsigned char before = w->request_mask[word];
        w->request_mask[word] |= (unsigned char)word_strb;
        if (before != 0xffu && w->request_mask[word] == 0xffu) note_full_write(line, word, handle, visible);
        if (word_strb == 0xffu) line->clean_write[word] = handle;
        else if (word_strb != 0 && line->clean_write[word] < 0 && unwritten_mode == UNWRITTEN_ANY) w->may_poison = 1;
    }
}

void txn_aw_accept(int handle, long long cycle) {
    write_rec *w = &writes[handle];
    now = cycle;
    w->aw_cycle = cycle;
    if (wr_head[w->port][w->id] < 0) wr_head[w->port][w->id] = handle;
    else writes[wr_tail[w->port][w->id]].next = handle;
    wr_tail[w->port][w->id] = handle;
    for (int i = 0; i < w->len; i++)
        if (w->w_cycle[i] >= 0) apply_beat(handle, i);
}

int txn_aw_done(int handle) { return writes[handle].aw_cycle >= 0; }

int txn_write_done(int handle) { return writes[handle].done; }

void txn_w_accept(int handle, int beat, long long cycle) {
    write_rec *w = &writes[handle];
    now = cycle;
    if (beat != w->beats_in) {
        char text[120];
        snprintf(text, sizeof text, "port %d W beat %d sent out of order (expected %d)", w->port, beat, w->beats_in);
        fail(cycle, text);
    }
    w->w_cycle[beat] = cycle;
    w->beats_in++;
    if (w->aw_cycle >= 0) apply_beat(handle, beat);
}

static const char *resp_name(int resp) {
    static const char *names[4] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
    return names[resp & 3];
}

int txn_b(int port, int id, int resp, long long cycle) {
    char text[240];
    int before = errors;
    now = cycle;
    int handle = (port < MAX_PORTS && id < NUM_IDS) ? wr_head[port][id] : -1;
    if (handle < 0) {
        snprintf(text, sizeof text, "port %d B id 0x%02x %s with no outstanding write", port, id, resp_name(resp));
        fail(cycle, text);
        return errors - before;
    }
    write_rec *w = &writes[handle];
    if (w->beats_in != w->len) {
        snprintf(text, sizeof text, "port %d B id 0x%02x before its last W beat (%d of %d beats)", port, id,
                 w->beats_in, w->len);
        fail(cycle, text);
    }
    int ecc = ecc_enable && !w->decerr ? write_ecc_outcome(handle) : 0;
    int expect = w->decerr ? RESP_DECERR : (ecc & 2) ? RESP_SLVERR : RESP_OKAY;
    int allowed = resp == expect ||
                  (expect == RESP_OKAY && resp == RESP_SLVERR && ecc_enable && (w->may_poison || (ecc & 1)));
    if (!allowed) {
        snprintf(text, sizeof text, "port %d B id 0x%02x addr 0x%010llx len %d size %d burst %d: expected %s, seen %s",
                 port, id, w->addr, w->len, w->size, w->burst, resp_name(expect), resp_name(resp));
        fail(cycle, text);
    }
    if (resp == RESP_SLVERR && allowed) stats[STAT_ECC_SLVERR]++;
    if (allowed && (ecc & 2)) stats[STAT_ECC_SLVERR_SURE]++;
    else if (allowed && (ecc & 1)) stats[resp == RESP_SLVERR ? STAT_ECC_SLVERR_MAYBE : STAT_ECC_OKAY_MAYBE]++;
    w->b_cycle = cycle;
    w->done = 1;
    wr_head[port][id] = w->next;
    if (w->next < 0) wr_tail[port][id] = -1;
    free(w->data);
    free(w->strb);
    free(w->w_cycle);
    w->data = NULL;
    w->strb = NULL;
    w->w_cycle = NULL;
    outstanding[port]--;
    checked++;
    return errors - before;
}

/* READS */
int txn_read_new(int port, int id, long long addr, int len, int size, int burst) {
    int handle;
    if (read_free >= 0) {
        handle = read_free;
        read_free = reads[handle].next;
    } else {
        int old = read_capacity;
        reads = (read_rec *)grow(reads, &read_capacity, old + 1, sizeof(read_rec));
        for (int i = old + 1; i < read_capacity; i++) {
            reads[i].used = 0;
            reads[i].next = i + 1 < read_capacity ? i + 1 : read_free;
        }
        read_free = old + 1 < read_capacity ? old + 1 : read_free;
        handle = old;
    }
    read_rec *r = &reads[handle];
    memset(r, 0, sizeof *r);
    r->port = port;
    r->id = id;
    r->addr = (unsigned long long)addr & ((1ull << 40) - 1);
    r->len = len;
    r->size = size;
    r->burst = burst;
    r->ar_cycle = -1;
    r->next = -1;
    r->used = 1;
    r->serial = ++read_serial;
    outstanding[port]++;
    stats[STAT_READS]++;
    return handle;
}

void txn_ar_accept(int handle, long long cycle) {
    read_rec *r = &reads[handle];
    now = cycle;
    r->ar_cycle = cycle;
    if (rd_head[r->port][r->id] < 0) rd_head[r->port][r->id] = handle;
    else reads[rd_tail[r->port][r->id]].next = handle;
    rd_tail[r->port][r->id] = handle;
    if ((ar_tail + 1) % (ar_capacity ? ar_capacity : 1) == ar_head || ar_capacity == 0) {
        int old = ar_capacity;
        int n = old ? 2 * old : 1024;
        ar_slot *p = (ar_slot *)malloc((size_t)n * sizeof(ar_slot));
        int count = 0;
        for (int i = ar_head; old && i != ar_tail; i = (i + 1) % old) p[count++] = ar_order[i];
        free(ar_order);
        ar_order = p;
        ar_capacity = n;
        ar_head = 0;
        ar_tail = count;
    }
    ar_order[ar_tail].handle = handle;
    ar_order[ar_tail].serial = r->serial;
    ar_tail = (ar_tail + 1) % ar_capacity;
}

static int unwritten_byte(unsigned long long addr) {
    int channel, rank, bank, row, lcol;
    if (unwritten_mode == UNWRITTEN_CONSTANT) return unwritten_value;
    txn_decode((long long)addr, &channel, &rank, &bank, &row, &lcol);
    svScope caller = svSetScope(tb_scope);
    unsigned word = (unsigned)tb_unwritten_word(rank, bank, row, lcol, (int)(addr & 63u) / 4);
    svSetScope(caller);
    return (int)((word >> (8 * (addr & 3u))) & 0xffu);
}

/* Returns 1 when the byte value is one the ordering rules allow for this read. */
static int byte_allowed(const line_rec *line, unsigned long long addr, unsigned char seen, long long ar_cycle,
                        long long r_cycle, char *allowed_text, size_t text_size) {
    int offset = (int)(addr & (LINE_BYTES - 1));
    int any_before = 0;
    size_t used = 0;
    allowed_text[0] = 0;
    const byte_hist *h = line ? &line->byte[offset] : NULL;
    int n = h ? h->count : 0;
    for (int j = 0; j < n; j++)
        if (writes[h->entry[j].write].b_cycle < ar_cycle) any_before = 1;
    for (int i = 0; i < n; i++) {
        const hist_entry *e = &h->entry[i];
        if (e->visible >= r_cycle) continue;
        int dominated = 0;
        for (int j = 0; j < n && !dominated; j++)
            if (j != i && writes[h->entry[j].write].b_cycle < ar_cycle && newer(&h->entry[j], e)) dominated = 1;
        if (dominated) continue;
        if (e->value == seen) return 1;
        if (used + 32 < text_size)
            used += (size_t)snprintf(allowed_text + used, text_size - used, " 0x%02x(w%d)", e->value, e->write);
    }
    if (!any_before) {
        int fill = unwritten_mode == UNWRITTEN_ANY ? seen : unwritten_byte(addr);
        if (fill == seen) return 1;
        if (used + 32 < text_size) snprintf(allowed_text + used, text_size - used, " 0x%02x(unwritten)", fill);
    }
    return 0;
}

int txn_r(int port, int id, const svBitVecVal *data, int resp, int last, long long cycle) {
    char text[400], allowed[200];
    int before = errors;
    now = cycle;
    int handle = (port < MAX_PORTS && id < NUM_IDS) ? rd_head[port][id] : -1;
    if (handle < 0) {
        snprintf(text, sizeof text, "port %d R id 0x%02x with no outstanding read", port, id);
        fail(cycle, text);
        return errors - before;
    }
    read_rec *r = &reads[handle];
    int beat = r->beats;
    unsigned long long a = beat_addr(r->addr, r->len, r->size, r->burst, beat);
    unsigned long long base = a & ~(unsigned long long)(LINE_BYTES - 1);
    unsigned half = (unsigned)(a & BUS_BYTES);
    int decerr = line_decerr(base);
    int expect_last = beat == r->len - 1;
    stats[STAT_READ_BEATS]++;
    if (decerr) stats[STAT_READ_DECERR]++;
    if ((last != 0) != expect_last) {
        snprintf(text, sizeof text, "port %d R id 0x%02x addr 0x%010llx beat %d of %d: RLAST %d", port, id, r->addr,
                 beat, r->len, last);
        fail(cycle, text);
    }
    const line_rec *line = find_line(base >> 6, 0);
    unsigned lanes = beat_lanes(a, r->size);
    int ecc_doubt = 0;
    int ecc_sure = 0;
    int word_states[BUS_BYTES / WORD_BYTES];
    for (int k = 0; k < BUS_BYTES / WORD_BYTES; k++) {
        int word = (int)(half / WORD_BYTES) + k;
        word_states[k] = ecc_enable ? word_states_read(line, word, r, cycle) : WORD_CLEAN;
        if (!word_clean(line, word, r->ar_cycle) || (word_states[k] & WORD_BAD)) ecc_doubt = 1;
        if (word_states[k] == WORD_BAD && ((lanes >> (k * WORD_BYTES)) & 0xffu)) ecc_sure = 1;
    }
    int expect = decerr ? RESP_DECERR : ecc_sure ? RESP_SLVERR : RESP_OKAY;
    int resp_ok = resp == expect || (!decerr && resp == RESP_SLVERR && ecc_enable && ecc_doubt);
    if (!resp_ok) {
        snprintf(text, sizeof text,
                 "port %d R id 0x%02x addr 0x%010llx len %d size %d burst %d beat %d (0x%010llx): expected %s, seen %s",
                 port, id, r->addr, r->len, r->size, r->burst, beat, a, resp_name(expect), resp_name(resp));
        fail(cycle, text);
    }
    if (resp == RESP_SLVERR && resp_ok) stats[STAT_ECC_SLVERR]++;
    if (resp_ok && ecc_sure) stats[STAT_ECC_SLVERR_SURE]++;
    else if (resp_ok && !decerr && ecc_doubt) stats[resp == RESP_SLVERR ? STAT_ECC_SLVERR_MAYBE : STAT_ECC_OKAY_MAYBE]++;
    if (!decerr && resp_ok) {
        int reported = 0;
        for (int j = 0; j < BUS_BYTES; j++) {
            if (!((lanes >> j) & 1u)) continue;
            int word = (int)(half + (unsigned)j) / WORD_BYTES;
            if (resp == RESP_SLVERR &&
                (!word_clean(line, word, r->ar_cycle) || (word_states[j / WORD_BYTES] & WORD_BAD)))
                continue;
            unsigned char seen = (unsigned char)(data[j / 4] >> (8 * (j % 4)));
            if (byte_allowed(line, base + half + (unsigned)j, seen, r->ar_cycle, cycle, allowed, sizeof allowed)) continue;
            if (!reported) {
                snprintf(text, sizeof text,
                         "port %d R id 0x%02x addr 0x%010llx len %d size %d burst %d beat %d: byte 0x%010llx "
                         "seen 0x%02x, allowed%s (AR at %lld)",
                         port, id, r->addr, r->len, r->size, r->burst, beat, base + half + (unsigned)j, seen,
                         allowed[0] ? allowed : " nothing", r->ar_cycle);
                fail(cycle, text);
                reported = 1;
            }
        }
    }
    checked++;
    r->beats++;
    if (expect_last || last) {
        rd_head[port][id] = r->next;
        if (r->next < 0) rd_tail[port][id] = -1;
        r->used = 0;
        r->next = read_free;
        read_free = handle;
        outstanding[port]--;
    }
    return errors - before;
}

/* STATUS */
int txn_outstanding(int port) { return outstanding[port]; }

/* Accept cycle of the port's oldest open transaction, or -1; printed when asked. */
long long txn_oldest(int port, int print) {
    long long oldest = -1;
    int kind = 0, which = -1;
    for (int id = 0; id < NUM_IDS; id++) {
        int r = rd_head[port][id], w = wr_head[port][id];
        if (r >= 0 && reads[r].ar_cycle >= 0 && (oldest < 0 || reads[r].ar_cycle < oldest)) {
            oldest = reads[r].ar_cycle;
            kind = 0;
            which = r;
        }
        if (w >= 0 && writes[w].aw_cycle >= 0 && (oldest < 0 || writes[w].aw_cycle < oldest)) {
            oldest = writes[w].aw_cycle;
            kind = 1;
            which = w;
        }
    }
    if (print && which >= 0) {
        if (kind == 0)
            printf("[%lld] TXN port %d oldest open read: id 0x%02x addr 0x%010llx len %d size %d burst %d, "
                   "AR at %lld, %d beats returned\n",
                   now, port, reads[which].id, reads[which].addr, reads[which].len, reads[which].size,
                   reads[which].burst, reads[which].ar_cycle, reads[which].beats);
        else
            printf("[%lld] TXN port %d oldest open write: id 0x%02x addr 0x%010llx len %d size %d burst %d, "
                   "AW at %lld, %d W beats\n",
                   now, port, writes[which].id, writes[which].addr, writes[which].len, writes[which].size,
                   writes[which].burst, writes[which].aw_cycle, writes[which].beats_in);
        fflush(stdout);
    }
    return oldest;
}

long long txn_checked(void) { return checked; }

int txn_errors(void) { return errors; }

long long txn_lines(int kind) { return kind >= 0 && kind < STAT_COUNT ? stats[kind] : 0; }

void txn_report(void) {
    printf("TXN reads %lld (%lld beats, %lld decode errors), writes %lld (%lld beats, %lld decode errors), "
           "ECC SLVERR accepted %lld, responses checked %lld, errors %d\n",
           stats[STAT_READS], stats[STAT_READ_BEATS], stats[STAT_READ_DECERR], stats[STAT_WRITES],
           stats[STAT_WRITE_BEATS], stats[STAT_WRITE_DECERR], stats[STAT_ECC_SLVERR], checked, errors);
    if (stats[STAT_ECC_INJECTED])
        printf("TXN ECC errors injected %lld, responses that had to be SLVERR %lld, either way %lld SLVERR and "
               "%lld OKAY\n",
               stats[STAT_ECC_INJECTED], stats[STAT_ECC_SLVERR_SURE], stats[STAT_ECC_SLVERR_MAYBE],
               stats[STAT_ECC_OKAY_MAYBE]);
    for (int p = 0; p < MAX_PORTS; p++)
        for (int id = 0; id < NUM_IDS; id++) {
            if (rd_head[p][id] >= 0) {
                const read_rec *r = &reads[rd_head[p][id]];
                printf("TXN port %d read id 0x%02x addr 0x%010llx len %d still open (%d beats, AR at %lld)\n", p, id,
                       r->addr, r->len, r->beats, r->ar_cycle);
            }
            if (wr_head[p][id] >= 0) {
                const write_rec *w = &writes[wr_head[p][id]];
                printf("TXN port %d write id 0x%02x addr 0x%010llx len %d still open (AW at %lld, %d W beats)\n", p,
                       id, w->addr, w->len, w->aw_cycle, w->beats_in);
            }
        }
    fflush(stdout);
}

/* Forget every transaction and the memory contents, as a reset does. */
void txn_clear(void) {
    for (int i = 0; i < line_slots; i++) {
        if (!lines[i]) continue;
        for (int j = 0; j < LINE_BYTES; j++) free(lines[i]->byte[j].entry);
        for (int w = 0; w < LINE_BYTES / WORD_BYTES; w++) free(lines[i]->error[w].full);
        free(lines[i]);
    }
    free(lines);
    lines = NULL;
    line_slots = line_used = 0;
    for (int i = 0; i < write_count; i++) {
        free(writes[i].data);
        free(writes[i].strb);
        free(writes[i].w_cycle);
    }
    write_count = 0;
    for (int i = 0; i < read_capacity; i++) {
        reads[i].used = 0;
        reads[i].next = i + 1 < read_capacity ? i + 1 : -1;
    }
    read_free = read_capacity ? 0 : -1;
    ar_head = ar_tail = 0;
    for (int p = 0; p < MAX_PORTS; p++) {
        outstanding[p] = 0;
        for (int id = 0; id < NUM_IDS; id++) rd_head[p][id] = rd_tail[p][id] = wr_head[p][id] = wr_tail[p][id] = -1;
    }
}

__attribute__((constructor)) static void txn_startup(void) {
    for (int p = 0; p < MAX_PORTS; p++)
        for (int id = 0; id < NUM_IDS; id++) rd_head[p][id] = rd_tail[p][id] = wr_head[p][id] = wr_tail[p][id] = -1;
}
