/* TAGE-SC reference model */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"

#define TABLES 4
#define ROWS 1024
#define SLOTS 2
#define SC_TABLES 4
#define SC_ROWS 128
#define INIT_ROWS 256
#define RESET_PERIOD 16384
#define BANKS 4
#define BANK_ROWS 256
#define WORDS 128
#define RECENT 8
#define THETA_RESET 24
#define TC_LIMIT 32

/* Coverage events, numbered as in the testbench */
enum {
    EV_LOOKUP,
    EV_S3,
    EV_HIT,
    EV_PROVIDER0,
    EV_PROVIDER1,
    EV_PROVIDER2,
    EV_PROVIDER3,
    EV_ALT_HIT,
    EV_ALT_USED,
    EV_WEAK_OWN,
    EV_ALLOC0,
    EV_ALLOC1,
    EV_ALLOC2,
    EV_ALLOC3,
    EV_ALLOC_SECOND,
    EV_ALLOC_NONE_FREE,
    EV_ALLOC_AGED,
    EV_USEFUL_UP,
    EV_USEFUL_DOWN,
    EV_USE_ALT_UP,
    EV_USE_ALT_DOWN,
    EV_USE_ALT_NEGATIVE,
    EV_USEFUL_RESET,
    EV_SC_CONFIDENT,
    EV_SC_OVERRIDE,
    EV_SC_TRAIN,
    EV_THETA_UP,
    EV_THETA_DOWN,
    EV_SAME_CYCLE_WRITE,
    EV_LAST_CYCLE_WRITE,
    EV_STALE_META,
    EV_WAIT_WRITE,
    EV_PACKET,
    EV_TRAINED_SLOT,
    EV_CFG_OFF,
    EV_CFG_TAGE_ONLY,
    EV_CFG_BOTH,
    EV_FINAL_DIFFERS_BASE,
    EV_BOTH_SLOTS_ONE_TABLE,
    EV_USE_ALT_TWICE,
    EV_USE_ALT_SATURATED,
    EV_SC_TWICE,
    EV_SC_SATURATED,
    EV_COUNT
};

typedef struct {
    int valid;
    int tag;
    int ctr;
} entry_t;

typedef struct {
    unsigned path;
    unsigned t0;
    unsigned index[TABLES];
    unsigned tag[TABLES];
    unsigned alt_tag[TABLES];
} hist_t;

/* One pending RAM write: a tagged entry, a useful counter or an SC counter */
typedef struct {
    int sc;
    int is_useful;
    int table;
    int row;
    int slot;
    int dir;
    entry_t entry;
    int counter;
} write_t;

typedef struct {
    int valid;
    int id;
    int row[TABLES];
    int tag[TABLES];
    entry_t read[TABLES][SLOTS];
    int useful_read[TABLES][SLOTS];
    int sc_row[SC_TABLES];
    int sc_read[SC_TABLES][SLOTS][2];
    int base;
    int lookup_cycle;
    int waited_write;
} block_t;

/* Tables and state */
static entry_t tagged[TABLES][ROWS][SLOTS];
static int useful[TABLES][ROWS][SLOTS];
static int aged[TABLES][ROWS][SLOTS];
static int sc_table[SC_TABLES][SC_ROWS][SLOTS][2];
static int tagged_known[TABLES][ROWS];
static int sc_known[SC_ROWS];
static int use_alt;
static int theta;
static int tc;
static unsigned lfsr;
static int reset_count;
static int reset_phase;
static int flops_known;

/* Recent list of useful writes of each table */
typedef struct {
    int valid;
    int row;
    int known[SLOTS];
    int u[SLOTS];
} recent_t;

static recent_t recent[TABLES][RECENT];
static int recent_ptr[TABLES];

/* Aging walk: current word and the banks that have aged it */
static int age_active;
static int age_word;
static int age_done[TABLES][BANKS];

static write_t pending[2 * (TABLES + SC_TABLES) * SLOTS];
static int pending_count;
static write_t landed[2 * (TABLES + SC_TABLES) * SLOTS];
static int landed_count;

static block_t s1;
static block_t s2;
static int cycle;
static int model_errors;
static char message[512];
static long coverage[EV_COUNT];

/* Last s3 result, for messages */
static int last_use_alt;
static int last_theta;
static int last_total[SLOTS];
static int last_rows[TABLES];

static unsigned bits(uint64_t value, int high, int low)
{
    return (unsigned)((value >> low) & ((1ull << (high - low + 1)) - 1));
}

static unsigned vec_bits(const svBitVecVal *vec, int low, int width)
{
    unsigned value = 0;
    for (int i = 0; i < width; i++) {
        int bit = low + i;
        value |= ((vec[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
}

static int sign_extend(unsigned value, int width)
{
    int shift = 32 - width;
    return (int)(value << shift) >> shift;
}

static int step(int value, int up, int low, int high)
{
    if (up)
        return value < high ? value + 1 : value;
    return value > low ? value - 1 : value;
}

static void model_error(const char *text)
{
    model_errors++;
    snprintf(message, sizeof message, "cycle %d: %s", cycle, text);
}

/* Unpack hist_state_t: ghist_ptr, path_hist, then t3, t2, t1 folds and t0 */
static hist_t unpack_hist(const svBitVecVal *vec)
{
    hist_t hist;
    memset(&hist, 0, sizeof hist);
    hist.t0 = vec_bits(vec, 0, 8);
    for (int j = 1; j < TABLES; j++) {
        int low = 8 + 27 * (j - 1);
        hist.alt_tag[j] = vec_bits(vec, low, 8);
        hist.tag[j] = vec_bits(vec, low + 8, 9);
        hist.index[j] = vec_bits(vec, low + 17, 10);
    }
    hist.path = vec_bits(vec, 89, 16);
    return hist;
}

/* Index and tag hashes of the tagged tables */
static int tagged_index(uint64_t pc, const hist_t *hist, int table)
{
    unsigned fold = 0;
    unsigned path = 0;
    switch (table) {
    case 0:
        fold = hist->t0;
        break;
    case 1:
        fold = hist->index[1];
        path = bits(hist->path, 9, 0);
        break;
    case 2:
        fold = hist->index[2];
        path = bits(hist->path, 15, 6);
        break;
    default:
        fold = hist->index[3];
        path = (bits(hist->path, 4, 0) << 5) | bits(hist->path, 15, 11);
        break;
    }
    return (int)((bits(pc, 10, 1) ^ bits(pc, 20, 11) ^ fold ^ path) & 0x3ff);
}

static int tagged_tag(uint64_t pc, const hist_t *hist, int table)
{
    unsigned fold = 0;
    if (table == 0) {
        for (int i = 0; i < 8; i++)
            fold |= ((hist->t0 >> (7 - i)) & 1u) << i;
    } else {
        fold = hist->tag[table] ^ (hist->alt_tag[table] << 1);
    }
    return (int)((bits(pc, 9, 1) ^ bits(pc, 29, 21) ^ fold) & 0x1ff);
}

static int sc_index(uint64_t pc, const hist_t *hist, int table)
{
    unsigned s = bits(pc, 7, 1) ^ bits(pc, 14, 8);
    switch (table) {
    case 0:
        return (int)s;
    case 1:
        return (int)(s ^ (hist->t0 & 0xf));
    case 2:
        return (int)(s ^ (hist->t0 & 0x7f) ^ ((hist->t0 >> 7) & 1));
    default:
        return (int)(s ^ (hist->index[1] & 0x7f) ^ ((hist->index[1] >> 7) & 7));
    }
}

/* Whether a pending write lands on a row that this lookup reads */
static int pending_hits(const block_t *block)
{
    for (int i = 0; i < pending_count; i++) {
        const write_t *w = &pending[i];
        if (w->sc ? block->sc_row[w->table] == w->row : block->row[w->table] == w->row)
            return 1;
    }
    return 0;
}

static void lookup(uint64_t pc, const hist_t *hist, int id, block_t *block)
{
    memset(block, 0, sizeof *block);
    block->valid = 1;
    block->id = id;
    block->lookup_cycle = cycle;
    for (int j = 0; j < TABLES; j++) {
        block->row[j] = tagged_index(pc, hist, j);
        block->tag[j] = tagged_tag(pc, hist, j);
        if (!tagged_known[j][block->row[j]])
            model_error("lookup of a tagged row that no walk has cleared since reset");
        for (int k = 0; k < SLOTS; k++) {
            block->read[j][k] = tagged[j][block->row[j]][k];
            block->useful_read[j][k] = useful[j][block->row[j]][k];
        }
    }
    for (int i = 0; i < SC_TABLES; i++) {
        block->sc_row[i] = sc_index(pc, hist, i);
        if (!sc_known[block->sc_row[i]])
            model_error("lookup of an SC row that no walk has cleared since reset");
        for (int k = 0; k < SLOTS; k++)
            for (int d = 0; d < 2; d++)
                block->sc_read[i][k][d] = sc_table[i][block->sc_row[i]][k][d];
    }
    coverage[EV_LOOKUP]++;

    /* The write of the previous cycle's packet lands now and is not seen */
    if (pending_count && pending_hits(block))
        coverage[EV_SAME_CYCLE_WRITE]++;

    /* The write that landed in the previous cycle is seen first now */
    for (int i = 0; i < landed_count; i++) {
        const write_t *w = &landed[i];
        if (w->sc ? block->sc_row[w->table] == w->row : block->row[w->table] == w->row) {
            coverage[EV_LAST_CYCLE_WRITE]++;
            break;
        }
    }
}

/* s2 and s3: provider, alternate, SC sum and final direction */
static void resolve(const block_t *block, int cfg_tage, int cfg_sc, int *taken, int *tage_meta,
                    uint64_t *sc_meta)
{
    *taken = 0;
    *tage_meta = 0;
    *sc_meta = 0;
    last_use_alt = use_alt;
    last_theta = theta;
    for (int j = 0; j < TABLES; j++)
        last_rows[j] = block->row[j];
    for (int k = 0; k < SLOTS; k++) {
        int base = (block->base >> k) & 1;
        int provider = -1;
        int alt_table = -1;
        for (int j = TABLES - 1; j >= 0; j--) {
            const entry_t *e = &block->read[j][k];
            if (e->valid && e->tag == block->tag[j]) {
                if (provider < 0)
                    provider = j;
                else if (alt_table < 0)
                    alt_table = j;
            }
        }
        int hit = provider >= 0;
        int ctr = hit ? block->read[provider][k].ctr : 0;
        int alt_taken = alt_table >= 0 ? block->read[alt_table][k].ctr >= 0 : base;
        int weak = ctr == -1 || ctr == 0;
        int tage_taken;
        if (!hit)
            tage_taken = base;
        else if (weak && use_alt >= 0)
            tage_taken = alt_taken;
        else
            tage_taken = ctr >= 0;

        int total = 8 * (2 * ctr + 1);
        unsigned sc_bits = 0;
        for (int i = 0; i < SC_TABLES; i++) {
            int c = block->sc_read[i][k][tage_taken];
            total += 2 * c + 1;
            sc_bits |= ((unsigned)c & 0x3f) << (6 * i);
        }
        int sc_taken = total >= 0;
        int magnitude = total < 0 ? -total : total;
        int confident = hit && magnitude >= theta;
        last_total[k] = total;

        int final;
        if (!cfg_tage)
            final = base;
        else if (cfg_sc && confident)
            final = sc_taken;
        else
            final = tage_taken;

        *taken |= final << k;
        unsigned half = ((unsigned)hit << 7) | ((unsigned)(hit ? provider : 0) << 5) |
                        (((unsigned)ctr & 7) << 2) | ((unsigned)alt_taken << 1) | (unsigned)tage_taken;
        for (int j = 0; j < TABLES; j++)
            half |= ((unsigned)block->useful_read[j][k] & 3) << (8 + 2 * j);
        *tage_meta |= (int)(half << (16 * k));
        *sc_meta |= (uint64_t)sc_bits << (24 * k);

        if (hit) {
            coverage[EV_HIT]++;
            coverage[EV_PROVIDER0 + provider]++;
            if (alt_table >= 0)
                coverage[EV_ALT_HIT]++;
            if (weak && use_alt >= 0 && alt_taken != (ctr >= 0))
                coverage[EV_ALT_USED]++;
            if (weak && use_alt < 0 && alt_taken != (ctr >= 0))
                coverage[EV_WEAK_OWN]++;
        }
        if (confident)
            coverage[EV_SC_CONFIDENT]++;
        if (cfg_tage && cfg_sc && confident && sc_taken != tage_taken)
            coverage[EV_SC_OVERRIDE]++;
        if (final != base)
            coverage[EV_FINAL_DIFFERS_BASE]++;
    }
    coverage[EV_S3]++;
    coverage[!cfg_tage ? EV_CFG_OFF : cfg_sc ? EV_CFG_BOTH : EV_CFG_TAGE_ONLY]++;
    if (use_alt < 0)
        coverage[EV_USE_ALT_NEGATIVE]++;
    if (block->waited_write)
        coverage[EV_WAIT_WRITE]++;
}

static void add_tagged_write(int table, int row, int slot, entry_t entry)
{
    write_t *w = &pending[pending_count++];
    memset(w, 0, sizeof *w);
    w->table = table;
    w->row = row;
    w->slot = slot;
    w->entry = entry;
}

static void add_useful_write(int table, int row, int slot, int value)
{
    write_t *w = &pending[pending_count++];
    memset(w, 0, sizeof *w);
    w->is_useful = 1;
    w->table = table;
    w->row = row;
    w->slot = slot;
    w->counter = value;
}

static void add_sc_write(int table, int row, int slot, int dir, int counter)
{
    write_t *w = &pending[pending_count++];
    memset(w, 0, sizeof *w);
    w->sc = 1;
    w->table = table;
    w->row = row;
    w->slot = slot;
    w->dir = dir;
    w->counter = counter;
}

/* Cycle of the last packet that wrote each tagged row, for coverage */
static int row_written_cycle[TABLES][ROWS];

static void recent_clear(void)
{
    memset(recent, 0, sizeof recent);
    memset(recent_ptr, 0, sizeof recent_ptr);
}

/* Entry of a table's recent list that holds a row, or -1 */
static int recent_find(int table, int row)
{
    for (int e = 0; e < RECENT; e++)
        if (recent[table][e].valid && recent[table][e].row == row)
            return e;
    return -1;
}

static void train(uint64_t pc, const hist_t *hist, int br_valid, int br_taken, int tage_meta,
                  uint64_t sc_meta, int meta_cycle, int walk_running)
{
    int rows[TABLES];
    int tags[TABLES];
    int sc_rows[SC_TABLES];
    int theta_now = theta;
    int steps = 0;
    int any = br_valid & 3;
    int use_alt_steps = 0;
    int sc_slots = 0;

    if (!flops_known)
        model_error("training before reset");
    for (int j = 0; j < TABLES; j++) {
        rows[j] = tagged_index(pc, hist, j);
        tags[j] = tagged_tag(pc, hist, j);
        if (!tagged_known[j][rows[j]] && any)
            model_error("training of a tagged row that no walk has cleared since reset");
    }
    for (int i = 0; i < SC_TABLES; i++)
        sc_rows[i] = sc_index(pc, hist, i);

    coverage[EV_PACKET]++;
    if (meta_cycle >= 0) {
        for (int j = 0; j < TABLES; j++)
            if (any && row_written_cycle[j][rows[j]] >= meta_cycle - 1)
                coverage[EV_STALE_META]++;
    }

    for (int k = 0; k < SLOTS; k++) {
        if (!((br_valid >> k) & 1))
            continue;
        int o = (br_taken >> k) & 1;
        unsigned half = ((unsigned)tage_meta >> (16 * k)) & 0xffff;
        unsigned byte = half & 0xff;
        int u[TABLES];
        for (int j = 0; j < TABLES; j++) {
            int e = recent_find(j, rows[j]);
            if (e >= 0 && recent[j][e].known[k])
                u[j] = recent[j][e].u[k];
            else
                u[j] = (int)((half >> (8 + 2 * j)) & 3);
        }
        int hit = (byte >> 7) & 1;
        int provider = (byte >> 5) & 3;
        int ctr = sign_extend((byte >> 2) & 7, 3);
        int alt_taken = (byte >> 1) & 1;
        int tage_taken = byte & 1;
        int provider_taken = ctr >= 0;
        coverage[EV_TRAINED_SLOT]++;

        /* Provider counter */
        if (hit) {
            entry_t e = { 1, tags[provider], step(ctr, o, -4, 3) };
            add_tagged_write(provider, rows[provider], k, e);
        }

        /* Provider's useful counter */
        if (hit && provider_taken != alt_taken) {
            int up = provider_taken == o;
            add_useful_write(provider, rows[provider], k, step(u[provider], up, 0, 3));
            coverage[up ? EV_USEFUL_UP : EV_USEFUL_DOWN]++;
        }

        /* Alternate-prediction counter, slot 0 first */
        if (hit && (ctr == -1 || ctr == 0) && provider_taken != alt_taken) {
            int up = alt_taken == o;
            if (use_alt == (up ? 7 : -8))
                coverage[EV_USE_ALT_SATURATED]++;
            use_alt = step(use_alt, up, -8, 7);
            coverage[up ? EV_USE_ALT_UP : EV_USE_ALT_DOWN]++;
            use_alt_steps++;
        }

        /* Allocation above the provider */
        if (tage_taken != o && !(hit && provider == TABLES - 1)) {
            int first = hit ? provider + 1 : 0;
            int free_low = -1;
            int free_second = -1;
            for (int j = first; j < TABLES; j++) {
                if (u[j] == 0) {
                    if (free_low < 0)
                        free_low = j;
                    else if (free_second < 0)
                        free_second = j;
                }
            }
            if (free_low < 0) {
                for (int j = first; j < TABLES; j++)
                    add_useful_write(j, rows[j], k, u[j] - 1);
                coverage[EV_ALLOC_NONE_FREE]++;
            } else {
                int chosen = free_low;
                if (free_second >= 0 && ((lfsr >> k) & 1)) {
                    chosen = free_second;
                    coverage[EV_ALLOC_SECOND]++;
                }
                entry_t e = { 1, tags[chosen], o ? 0 : -1 };
                add_tagged_write(chosen, rows[chosen], k, e);
                add_useful_write(chosen, rows[chosen], k, 0);
                coverage[EV_ALLOC0 + chosen]++;
                if (aged[chosen][rows[chosen]][k])
                    coverage[EV_ALLOC_AGED]++;
            }
        }

        /* Statistical corrector */
        if (hit) {
            int c[SC_TABLES];
            int total = 8 * (2 * ctr + 1);
            for (int i = 0; i < SC_TABLES; i++) {
                c[i] = sign_extend((unsigned)(sc_meta >> (24 * k + 6 * i)) & 0x3f, 6);
                total += 2 * c[i] + 1;
            }
            int sc_taken = total >= 0;
            int magnitude = total < 0 ? -total : total;
            if (sc_taken != o || magnitude < theta_now) {
                for (int i = 0; i < SC_TABLES; i++) {
                    if (c[i] == (o ? 31 : -32))
                        coverage[EV_SC_SATURATED]++;
                    add_sc_write(i, sc_rows[i], k, tage_taken, step(c[i], o, -32, 31));
                }
                steps += sc_taken != o ? 1 : -1;
                coverage[EV_SC_TRAIN]++;
                sc_slots++;
            }
        }
    }

    if (use_alt_steps == 2)
        coverage[EV_USE_ALT_TWICE]++;
    if (sc_slots == 2)
        coverage[EV_SC_TWICE]++;
    for (int i = 0; i < pending_count; i++)
        for (int j = i + 1; j < pending_count; j++)
            if (!pending[i].sc && !pending[j].sc && pending[i].table == pending[j].table &&
                pending[i].slot != pending[j].slot) {
                coverage[EV_BOTH_SLOTS_ONE_TABLE]++;
                i = j = pending_count;
            }

    /* Recent lists take this packet's useful writes, unless a walk runs */
    if (!walk_running) {
        for (int j = 0; j < TABLES; j++) {
            int written[SLOTS] = { 0, 0 };
            int value[SLOTS] = { 0, 0 };
            int any_written = 0;
            for (int i = 0; i < pending_count; i++) {
                const write_t *w = &pending[i];
                if (w->is_useful && w->table == j) {
                    written[w->slot] = 1;
                    value[w->slot] = w->counter;
                    any_written = 1;
                }
            }
            if (!any_written)
                continue;
            int e = recent_find(j, rows[j]);
            if (e < 0) {
                e = recent_ptr[j];
                recent_ptr[j] = (recent_ptr[j] + 1) % RECENT;
                memset(&recent[j][e], 0, sizeof recent[j][e]);
                recent[j][e].valid = 1;
                recent[j][e].row = rows[j];
            }
            for (int k = 0; k < SLOTS; k++) {
                if (written[k]) {
                    recent[j][e].known[k] = 1;
                    recent[j][e].u[k] = value[k];
                }
            }
        }
    }

    /* Threshold */
    if (steps) {
        int result = tc + steps;
        if (result >= TC_LIMIT) {
            theta = theta < 255 ? theta + 1 : theta;
            tc = 0;
            coverage[EV_THETA_UP]++;
        } else if (result <= -TC_LIMIT) {
            theta = theta > 0 ? theta - 1 : theta;
            tc = 0;
            coverage[EV_THETA_DOWN]++;
        } else {
            tc = result;
        }
    }

    if (any) {
        /* Allocation LFSR */
        lfsr = (lfsr >> 1) ^ ((lfsr & 1) ? 0xB400u : 0);

        /* Graceful useful reset: the aging walk starts again next cycle */
        if (reset_count == RESET_PERIOD - 1) {
            reset_count = 0;
            reset_phase ^= 1;
            age_active = 1;
            age_word = 0;
            memset(age_done, 0, sizeof age_done);
            recent_clear();
            coverage[EV_USEFUL_RESET]++;
        } else {
            reset_count++;
        }
        for (int i = 0; i < pending_count; i++)
            if (!pending[i].sc)
                row_written_cycle[pending[i].table][pending[i].row] = cycle;
    }
}

static void apply_pending(void)
{
    memcpy(landed, pending, sizeof pending);
    landed_count = pending_count;
    for (int i = 0; i < pending_count; i++) {
        const write_t *w = &pending[i];
        if (w->sc) {
            sc_table[w->table][w->row][w->slot][w->dir] = w->counter;
        } else if (w->is_useful) {
            if (useful[w->table][w->row][w->slot] != w->counter)
                aged[w->table][w->row][w->slot] = 0;
            useful[w->table][w->row][w->slot] = w->counter;
        } else {
            tagged[w->table][w->row][w->slot] = w->entry;
        }
    }
    pending_count = 0;
}

/*
 * One cycle of the aging walk. A bank ages the current word when it has not
 * yet and neither the landing packet write nor the array walk uses its write
 * port. Call before the landing writes leave the pending list.
 */
static void age_step(int init_valid)
{
    int busy[TABLES][BANKS];
    int all_done = 1;
    int mask = reset_phase ? ~2 : ~1;

    if (!age_active)
        return;
    memset(busy, 0, sizeof busy);
    for (int i = 0; i < pending_count; i++)
        if (!pending[i].sc)
            busy[pending[i].table][pending[i].row / BANK_ROWS] = 1;
    for (int j = 0; j < TABLES; j++) {
        for (int b = 0; b < BANKS; b++) {
            if (age_done[j][b])
                continue;
            if (init_valid || busy[j][b]) {
                all_done = 0;
                continue;
            }
            for (int half = 0; half < 2; half++) {
                int r = b * BANK_ROWS + 2 * age_word + half;
                for (int k = 0; k < SLOTS; k++) {
                    int before = useful[j][r][k];
                    useful[j][r][k] &= mask;
                    if (before && !useful[j][r][k])
                        aged[j][r][k] = 1;
                }
            }
            age_done[j][b] = 1;
        }
    }
    if (all_done) {
        memset(age_done, 0, sizeof age_done);
        if (age_word == WORDS - 1)
            age_active = 0;
        age_word = (age_word + 1) % WORDS;
    }
}

/* One walk cycle: below row 128, the RAM word of that number (two rows with
   their useful counters) in every bank and the SC row */
static void walk_row(int row)
{
    if (row >= SC_ROWS)
        return;
    for (int bank = 0; bank < BANKS; bank++) {
        for (int half = 0; half < 2; half++) {
            int r = bank * BANK_ROWS + 2 * row + half;
            for (int j = 0; j < TABLES; j++) {
                memset(tagged[j][r], 0, sizeof tagged[j][r]);
                for (int k = 0; k < SLOTS; k++) {
                    useful[j][r][k] = 0;
                    aged[j][r][k] = 0;
                }
                tagged_known[j][r] = 1;
            }
        }
    }
    for (int i = 0; i < SC_TABLES; i++)
        memset(sc_table[i][row], 0, sizeof sc_table[i][row]);
    sc_known[row] = 1;
}

/* ------------------------------------------------------------------------- */
/* DPI entry points                                                          */
/* ------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif

void lvf_tage_ref_power_up(void)
{
    memset(tagged_known, 0, sizeof tagged_known);
    memset(sc_known, 0, sizeof sc_known);
    memset(coverage, 0, sizeof coverage);
    flops_known = 0;
    age_active = 0;
    recent_clear();
    pending_count = 0;
    landed_count = 0;
    for (int j = 0; j < TABLES; j++)
        for (int r = 0; r < ROWS; r++)
            row_written_cycle[j][r] = -100;
    s1.valid = 0;
    s2.valid = 0;
    cycle = 0;
    model_errors = 0;
    message[0] = 0;
}

/*
 * One clock cycle. The inputs are those of the cycle that ends at this edge,
 * and the outputs are the ones expected in the next cycle.
 */
void lvf_tage_ref_cycle(int rst_n, int init_valid, int init_row, int cfg_tage, int cfg_sc,
                        int s0_valid, int s0_id, long long s0_pc, const svBitVecVal *s0_hist,
                        int s1_advance, int base_taken, int train_valid, long long train_pc,
                        const svBitVecVal *train_hist, int br_valid, int br_taken,
                        int train_tage_meta, long long train_sc_meta, int train_meta_cycle,
                        int *out_valid, int *out_id, int *out_taken, int *out_tage_meta,
                        long long *out_sc_meta)
{
    block_t next_s1 = s1;
    block_t next_s2;
    uint64_t sc_meta = 0;

    *out_valid = 0;
    *out_id = 0;
    *out_taken = 0;
    *out_tage_meta = 0;
    *out_sc_meta = 0;
    memset(&next_s2, 0, sizeof next_s2);

    if (!rst_n) {
        use_alt = 0;
        tc = 0;
        reset_count = 0;
        reset_phase = 0;
        theta = THETA_RESET;
        lfsr = 1;
        flops_known = 1;
        pending_count = 0;
        landed_count = 0;
        memset(tagged_known, 0, sizeof tagged_known);
        memset(sc_known, 0, sizeof sc_known);
        age_active = 0;
        recent_clear();
        s1.valid = 0;
        s2.valid = 0;
        cycle++;
        return;
    }

    if (init_valid && (s0_valid || train_valid))
        model_error("lookup or packet during the array walk");

    /* s2 block: its result shows in the next cycle */
    if (s2.valid) {
        resolve(&s2, cfg_tage, cfg_sc, out_taken, out_tage_meta, &sc_meta);
        *out_valid = 1;
        *out_id = s2.id;
        *out_sc_meta = (long long)sc_meta;
    }

    /* s1 block moves on, or waits while writes land */
    if (s1_advance) {
        if (!s1.valid)
            model_error("s1_advance without a block in s1");
        next_s2 = s1;
        next_s2.base = base_taken & 3;
        next_s1.valid = 0;
    }
    if (s1.valid && !s1_advance && pending_count && pending_hits(&s1))
        next_s1.waited_write = 1;

    /* s0 lookup, which sees none of the write that lands in this cycle */
    if (s0_valid) {
        hist_t hist = unpack_hist(s0_hist);
        lookup((uint64_t)s0_pc, &hist, s0_id, &next_s1);
    }

    /* Last cycle's packet reaches the RAMs, and the aging walk takes the idle
       write ports */
    int walk_running = age_active;
    age_step(init_valid);
    apply_pending();

    /* This cycle's packet */
    if (train_valid) {
        hist_t hist = unpack_hist(train_hist);
        train((uint64_t)train_pc, &hist, br_valid, br_taken, train_tage_meta,
              (uint64_t)train_sc_meta, train_meta_cycle, walk_running);
    }

    if (init_valid) {
        walk_row(init_row & 0xff);
        recent_clear();
    }

    s1 = next_s1;
    s2 = next_s2;
    cycle++;
}

int lvf_tage_ref_errors(void)
{
    return model_errors;
}

const char *lvf_tage_ref_message(void)
{
    return message;
}

long long lvf_tage_ref_coverage(int event)
{
    if (event < 0 || event >= EV_COUNT)
        return -1;
    return coverage[event];
}

/* State for messages: 0 use_alt, 1 theta, 2 tc, 3 lfsr, 4 reset count */
int lvf_tage_ref_state(int which)
{
    switch (which) {
    case 0:
        return use_alt;
    case 1:
        return theta;
    case 2:
        return tc;
    case 3:
        return (int)lfsr;
    default:
        return reset_count;
    }
}

/* Details of the last s3 result */
const char *lvf_tage_ref_last(void)
{
    static char text[256];
    snprintf(text, sizeof text,
             "rows %03x %03x %03x %03x, use_alt %d, theta %d, SC totals %d %d", last_rows[0],
             last_rows[1], last_rows[2], last_rows[3], last_use_alt, last_theta, last_total[0],
             last_total[1]);
    return text;
}

/* Useful counter that a block's row holds in one table, to steer directed tests */
int lvf_tage_ref_useful_at(long long pc, const svBitVecVal *hist_vec, int table, int slot)
{
    hist_t hist = unpack_hist(hist_vec);
    return useful[table & 3][tagged_index((uint64_t)pc, &hist, table & 3)][slot & 1];
}

#ifdef __cplusplus
}
#endif
