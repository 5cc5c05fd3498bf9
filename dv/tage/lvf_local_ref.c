/* Local history reference model */

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include "svdpi.h"

#define ENTRIES 32
#define BUF_BITS 64
#define PTR_MASK 63
#define LT_ROWS 1024
#define STALL_AT 45
#define TRAIN_BELOW 4
#define CHOICE_MIN -8
#define CHOICE_MAX 7
#define CFI_BRANCH 0
#define META_SLOT_BITS 34

/* Coverage events, numbered as in the testbench */
enum {
    LEV_LOOKUP_HIT,
    LEV_USED,
    LEV_NOT_USED_CHOICE,
    LEV_SAME_ENTRY_BOTH_SLOTS,
    LEV_APPEND_TWO_ONE_ENTRY,
    LEV_RESTART,
    LEV_RESTART_TWO_BITS,
    LEV_RESTART_CFI_BIT,
    LEV_OVERRIDE,
    LEV_OVERRIDE_CHANGED_BITS,
    LEV_FULL,
    LEV_WRAP,
    LEV_ALLOC,
    LEV_ALLOC_TWO,
    LEV_ALLOC_SAME_TAG,
    LEV_ALLOC_OVER_CHOICE,
    LEV_CHOICE_UP,
    LEV_CHOICE_DOWN,
    LEV_LT_SAME_ROW,
    LEV_TRAIN_SAME_CYCLE_LOOKUP,
    LEV_LT_STEP,
    LEV_USEFUL_SET,
    LEV_TRY_USEFUL,
    LEV_KEPT_BITS,
    LEV_KEPT_DROPPED,
    LEV_SLOT_MISMATCH,
    LEV_LT_BYPASS,
    LEV_COUNT
};

typedef struct {
    int valid;
    unsigned tag;
    int choice;
    int useful;
    uint64_t buf;
    unsigned spec_ptr;
    unsigned commit_ptr;
} entry_t;

/* One slot of an FTB entry as the unit sees it */
typedef struct {
    int valid;
    int offset;
    int kind;
    int always_taken;
} slot_t;

/* The s2 lookup, registered for s3 */
typedef struct {
    int valid;
    uint64_t pc;
    slot_t slot[2];
    int matched[2];
    int appended[ENTRIES];
    int hit[2];
    int index0[2];
    int index1[2];
    int local_taken[2];
    int confident[2];
    int use[2];
    int dir;
} lookup_t;

static entry_t entry[ENTRIES];
static int lt0[LT_ROWS];
static int lt1[LT_ROWS];
static unsigned victim;

/* Counter writes of the last packet, which land at the end of this cycle */
typedef struct {
    int table;
    int row;
    int value;
} lt_write_t;
static lt_write_t lt_pending[4];
static int lt_pending_count;

/* Restart bits kept for the cycle after the restart */
static int kept_count;
static int kept_entry[2];
static int kept_bit[2];
static lookup_t s3;
static int cycle;
static int known;
static int model_errors;
static char message[512];
static long coverage[LEV_COUNT];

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

static void vec_put(svBitVecVal *vec, int low, int width, unsigned value)
{
    for (int i = 0; i < width; i++) {
        int bit = low + i;
        vec[bit / 32] = (vec[bit / 32] & ~(1u << (bit % 32))) | (((value >> i) & 1u) << (bit % 32));
    }
}

static int step(int value, int up, int low, int high)
{
    if (up)
        return value < high ? value + 1 : value;
    return value > low ? value - 1 : value;
}

static unsigned ltag(uint64_t address)
{
    return bits(address, 14, 1) ^ bits(address, 28, 15);
}

static int match(uint64_t address)
{
    unsigned tag = ltag(address);
    int found = -1;
    for (int e = 0; e < ENTRIES; e++) {
        if (entry[e].valid && entry[e].tag == tag) {
            if (found >= 0) {
                model_errors++;
                snprintf(message, sizeof message, "cycle %d: entries %d and %d both hold tag %04x",
                         cycle, found, e, tag);
            }
            found = e;
        }
    }
    return found;
}

/* The 16 youngest bits before pointer, w[0] the youngest */
static unsigned history(const entry_t *e, unsigned pointer)
{
    unsigned w = 0;
    for (int i = 0; i < 16; i++)
        w |= (unsigned)((e->buf >> ((pointer - 1 - i) & PTR_MASK)) & 1) << i;
    return w;
}

static unsigned reverse10(unsigned x)
{
    unsigned r = 0;
    for (int i = 0; i < 10; i++)
        r |= ((x >> (9 - i)) & 1u) << i;
    return r;
}

static unsigned reverse5(unsigned x)
{
    unsigned r = 0;
    for (int i = 0; i < 5; i++)
        r |= ((x >> (4 - i)) & 1u) << i;
    return r;
}

static int index0_of(unsigned w, int e)
{
    return (int)(((w & 0x3ff) ^ ((w >> 10) & 0x3f) ^ ((unsigned)e << 5) ^ (unsigned)e) & 0x3ff);
}

static int index1_of(unsigned w, int e)
{
    return (int)((reverse10((w >> 6) & 0x3ff) ^ ((w & 0x3f) << 4) ^ (reverse5((unsigned)e) << 5) ^
                  (unsigned)e) & 0x3ff);
}

static int is_branch(const slot_t *s)
{
    return s->valid && s->kind == CFI_BRANCH;
}

/* Directions of the slots as the prediction takes them */
static int slot_taken(const slot_t *s, int direction)
{
    return s->valid && (s->kind != CFI_BRANCH || s->always_taken || direction);
}

static void append(int e, int bit, unsigned *pointer, uint64_t *buf)
{
    if (bit)
        buf[e] |= 1ull << pointer[e];
    else
        buf[e] &= ~(1ull << pointer[e]);
    if (pointer[e] == PTR_MASK)
        coverage[LEV_WRAP]++;
    pointer[e] = (pointer[e] + 1) & PTR_MASK;
}

/* The bits of one block: slot 0, then slot 1 while slot 0 is not taken */
static void block_bits(const slot_t *slot, const int *matched, int directions, int *count,
                       unsigned *pointer, uint64_t *buf)
{
    int taken0 = slot_taken(&slot[0], directions & 1);
    int taken1 = slot_taken(&slot[1], (directions >> 1) & 1);
    int any = 0;
    if (is_branch(&slot[0]) && matched[0] >= 0) {
        append(matched[0], taken0, pointer, buf);
        count[matched[0]]++;
        any++;
    }
    if (is_branch(&slot[1]) && !taken0 && matched[1] >= 0) {
        append(matched[1], taken1, pointer, buf);
        count[matched[1]]++;
        if (any && matched[0] == matched[1])
            coverage[LEV_APPEND_TWO_ONE_ENTRY]++;
    }
}

static void unpack_slots(const svBitVecVal *packed, slot_t *slot)
{
    /* valid, offset[3:0], kind[1:0], always_taken per slot, 8 bits each */
    for (int k = 0; k < 2; k++) {
        unsigned v = vec_bits(packed, 8 * k, 8);
        slot[k].valid = v & 1;
        slot[k].offset = (v >> 1) & 0xf;
        slot[k].kind = (v >> 5) & 3;
        slot[k].always_taken = (v >> 7) & 1;
    }
}

#ifdef __cplusplus
extern "C" {
#endif

void lvf_local_ref_power_up(void)
{
    memset(coverage, 0, sizeof coverage);
    memset(&s3, 0, sizeof s3);
    known = 0;
    cycle = 0;
    model_errors = 0;
    message[0] = 0;
}

/*
 * One clock cycle. The inputs are those of the cycle that ends at this edge.
 * The outputs are the unit's outputs in that cycle, from the state at its
 * start, and the state then moves to the next cycle.
 *
 * s2_slots and restart_slots hold per slot {always_taken, kind[1:0],
 * offset[3:0], valid}, slot k in bits 8k+7:8k, where kind 0 is a branch.
 * train_offsets holds the slot offsets, slot k in bits 4k+3:4k.
 */
static int lt_read(int table, int row)
{
    for (int i = lt_pending_count - 1; i >= 0; i--)
        if (lt_pending[i].table == table && lt_pending[i].row == row) {
            coverage[LEV_LT_BYPASS]++;
            return lt_pending[i].value;
        }
    return table ? lt1[row] : lt0[row];
}

void lvf_local_ref_cycle(int rst_n, int cfg_local, int cfg_hist, int s2_block, long long s2_pc, int s2_ftb_hit,
                         const svBitVecVal *s2_slots, int s2_dir, int s3_tsc_taken, int s3_override,
                         int restart_valid, const svBitVecVal *restart_ptr,
                         long long restart_start_pc, const svBitVecVal *restart_slots,
                         int restart_cfi_valid, int restart_cfi_offset, int restart_cfi_taken,
                         int restart_cfi_kind, long long restart_cfi_pc, int train_valid,
                         long long train_pc, int train_offsets, int train_br_valid,
                         int train_br_taken, const svBitVecVal *train_ptr,
                         const svBitVecVal *train_meta, svBitVecVal *out_s1_ptr, int *out_full,
                         int *out_s3_valid, int *out_s3_taken, svBitVecVal *out_s3_meta)
{
    unsigned pointer[ENTRIES];
    uint64_t buf[ENTRIES];
    int count[ENTRIES];
    lookup_t next;
    lt_write_t writes[4];
    int write_count = 0;
    int next_kept_count = 0;
    int next_kept_entry[2] = { -1, -1 };
    int next_kept_bit[2] = { 0, 0 };

    memset(&next, 0, sizeof next);
    for (int w = 0; w < 6; w++)
        out_s1_ptr[w] = 0;
    for (int w = 0; w < 3; w++)
        out_s3_meta[w] = 0;
    *out_full = 0;
    *out_s3_valid = 0;
    *out_s3_taken = 0;

    if (!rst_n) {
        memset(entry, 0, sizeof entry);
        memset(lt0, 0, sizeof lt0);
        memset(lt1, 0, sizeof lt1);
        victim = 0;
        lt_pending_count = 0;
        kept_count = 0;
        memset(&s3, 0, sizeof s3);
        known = 1;
        cycle++;
        return;
    }
    if (!known) {
        model_errors++;
        snprintf(message, sizeof message, "cycle %d: traffic before the first reset", cycle);
    }

    /* Stall from the pointers at the start of the cycle, only while the
       histories are on */
    for (int e = 0; e < ENTRIES; e++)
        if (cfg_hist && ((entry[e].spec_ptr - entry[e].commit_ptr) & PTR_MASK) >= STALL_AT)
            *out_full = 1;
    if (*out_full)
        coverage[LEV_FULL]++;

    /* s3 result of the block that was in s2 */
    if (s3.valid) {
        *out_s3_valid = 1;
        for (int k = 0; k < 2; k++) {
            int tsc = (s3_tsc_taken >> k) & 1;
            int final = s3.use[k] ? s3.local_taken[k] : tsc;
            int low = META_SLOT_BITS * k;
            *out_s3_taken |= final << k;
            if (is_branch(&s3.slot[k])) {
                vec_put(out_s3_meta, low + 33, 1, 1);
                vec_put(out_s3_meta, low + 29, 4, (unsigned)s3.slot[k].offset);
            }
            if (s3.hit[k]) {
                vec_put(out_s3_meta, low + 28, 1, 1);
                vec_put(out_s3_meta, low + 23, 5, (unsigned)s3.matched[k]);
                vec_put(out_s3_meta, low + 13, 10, (unsigned)s3.index0[k]);
                vec_put(out_s3_meta, low + 3, 10, (unsigned)s3.index1[k]);
                vec_put(out_s3_meta, low + 2, 1, (unsigned)s3.local_taken[k]);
                vec_put(out_s3_meta, low + 1, 1, (unsigned)s3.confident[k]);
            }
            vec_put(out_s3_meta, low, 1, (unsigned)tsc);
        }
    }

    /* s2 lookup, from the state at the start of the cycle. The FTB entry
       counts only on a hit. */
    if (s2_block) {
        next.valid = 1;
        next.dir = s2_dir & 3;
        next.pc = (uint64_t)s2_pc;
        if (s2_ftb_hit)
            unpack_slots(s2_slots, next.slot);
        for (int k = 0; k < 2; k++) {
            uint64_t a = next.pc + 2 * (uint64_t)next.slot[k].offset;
            next.matched[k] = is_branch(&next.slot[k]) ? match(a) : -1;
            if (next.matched[k] < 0)
                continue;
            const entry_t *e = &entry[next.matched[k]];
            unsigned w = history(e, e->spec_ptr);
            int c0, c1, sum;
            next.hit[k] = 1;
            next.index0[k] = index0_of(w, next.matched[k]);
            next.index1[k] = index1_of(w, next.matched[k]);
            c0 = lt0[next.index0[k]];
            c1 = lt1[next.index1[k]];
            sum = (2 * c0 + 1) + (2 * c1 + 1);
            next.local_taken[k] = sum >= 0;
            next.confident[k] = sum != 0;
            next.use[k] = cfg_local && next.confident[k] && e->choice >= 0;
            coverage[LEV_LOOKUP_HIT]++;
            if (next.use[k])
                coverage[LEV_USED]++;
            else if (cfg_local && next.confident[k])
                coverage[LEV_NOT_USED_CHOICE]++;
        }
        if (next.hit[0] && next.hit[1] && next.matched[0] == next.matched[1])
            coverage[LEV_SAME_ENTRY_BOTH_SLOTS]++;
        if (train_valid)
            coverage[LEV_TRAIN_SAME_CYCLE_LOOKUP]++;
    }

    /* Speculative pointers and buffers */
    for (int e = 0; e < ENTRIES; e++) {
        pointer[e] = entry[e].spec_ptr;
        buf[e] = entry[e].buf;
    }
    memset(count, 0, sizeof count);
    if (restart_valid) {
        slot_t slot[2];
        uint64_t address[2];
        int value[2];
        int n = 0;
        if (s2_block || s3_override) {
            model_errors++;
            snprintf(message, sizeof message, "cycle %d: a block in s2 or an s3 override in a restart cycle",
                     cycle);
        }
        if (kept_count)
            coverage[LEV_KEPT_DROPPED]++;
        unpack_slots(restart_slots, slot);
        for (int e = 0; e < ENTRIES; e++)
            pointer[e] = vec_bits(restart_ptr, 6 * e, 6);
        for (int k = 0; k < 2 && n < 2; k++) {
            if (slot[k].valid && slot[k].offset < restart_cfi_offset) {
                address[n] = (uint64_t)restart_start_pc + 2 * (uint64_t)slot[k].offset;
                value[n++] = 0;
            }
        }
        if (n < 2 && restart_cfi_valid && restart_cfi_kind == CFI_BRANCH) {
            address[n] = (uint64_t)restart_cfi_pc;
            value[n++] = restart_cfi_taken & 1;
            coverage[LEV_RESTART_CFI_BIT]++;
        }

        /* Match now, append in the next cycle, while the histories are on */
        for (int i = 0; i < n && cfg_hist; i++) {
            int e = match(address[i]);
            if (e < 0)
                continue;
            next_kept_entry[next_kept_count] = e;
            next_kept_bit[next_kept_count] = value[i];
            next_kept_count++;
        }
        coverage[LEV_RESTART]++;
        if (n == 2)
            coverage[LEV_RESTART_TWO_BITS]++;
    } else if (kept_count) {
        if (s2_block || s3_override) {
            model_errors++;
            snprintf(message, sizeof message,
                     "cycle %d: a block in s2 or an s3 override in the cycle after a restart", cycle);
        }
        for (int i = 0; i < kept_count; i++)
            append(kept_entry[i], kept_bit[i], pointer, buf);
        coverage[LEV_KEPT_BITS]++;
        for (int e = 0; e < ENTRIES; e++)
            vec_put(out_s1_ptr, 6 * e, 6, pointer[e]);
    } else if (s3_override) {
        if (!s3.valid) {
            model_errors++;
            snprintf(message, sizeof message, "cycle %d: s3 override without a block in s3", cycle);
        }
        for (int e = 0; e < ENTRIES; e++)
            pointer[e] = (pointer[e] - (unsigned)s3.appended[e]) & PTR_MASK;
        if (cfg_hist)
            block_bits(s3.slot, s3.matched, *out_s3_taken, count, pointer, buf);
        if (*out_s3_taken != s3.dir)
            coverage[LEV_OVERRIDE_CHANGED_BITS]++;
        coverage[LEV_OVERRIDE]++;
    } else {
        if (s2_block && cfg_hist)
            block_bits(next.slot, next.matched, s2_dir, next.appended, pointer, buf);
        for (int e = 0; e < ENTRIES; e++)
            vec_put(out_s1_ptr, 6 * e, 6, pointer[e]);
    }

    /* Training, from the tables at the start of the cycle and the counter
       writes of the last packet */
    int next_choice[ENTRIES];
    int next_valid[ENTRIES];
    int next_useful[ENTRIES];
    unsigned next_tag[ENTRIES];
    for (int e = 0; e < ENTRIES; e++) {
        next_choice[e] = entry[e].choice;
        next_valid[e] = entry[e].valid;
        next_useful[e] = entry[e].useful;
        next_tag[e] = entry[e].tag;
    }
    if (train_valid) {
        int written0[2] = { -1, -1 };
        int value0[2] = { 0, 0 };
        int choice_stepped[ENTRIES];
        int useful_set[ENTRIES];
        int examined[ENTRIES];
        int allocated[ENTRIES];
        int names[2] = { 0, 0 };
        int tsc_of[2] = { 0, 0 };
        int tried_tag = -1;
        memset(choice_stepped, 0, sizeof choice_stepped);
        memset(useful_set, 0, sizeof useful_set);
        memset(examined, 0, sizeof examined);
        memset(allocated, 0, sizeof allocated);
        for (int k = 0; k < 2; k++) {
            int low = META_SLOT_BITS * k;
            int branch = (int)vec_bits(train_meta, low + 33, 1);
            int offset = (int)vec_bits(train_meta, low + 29, 4);
            int hit = (int)vec_bits(train_meta, low + 28, 1);
            int e = (int)vec_bits(train_meta, low + 23, 5);
            int i0 = (int)vec_bits(train_meta, low + 13, 10);
            int i1 = (int)vec_bits(train_meta, low + 3, 10);
            int local_taken = (int)vec_bits(train_meta, low + 2, 1);
            int confident = (int)vec_bits(train_meta, low + 1, 1);
            int tsc = (int)vec_bits(train_meta, low, 1);
            int o = (train_br_taken >> k) & 1;
            names[k] = branch && offset == ((train_offsets >> (4 * k)) & 0xf);
            tsc_of[k] = tsc;
            if (((train_br_valid >> k) & 1) && hit && !names[k])
                coverage[LEV_SLOT_MISMATCH]++;
            if (!((train_br_valid >> k) & 1) || !names[k] || !hit)
                continue;
            {
                int c0 = (k == 1 && written0[0] == i0) ? value0[0] : lt_read(0, i0);
                int c1 = (k == 1 && written0[1] == i1) ? value0[1] : lt_read(1, i1);
                int sum = (2 * c0 + 1) + (2 * c1 + 1);
                if (k == 1 && (written0[0] == i0 || written0[1] == i1))
                    coverage[LEV_LT_SAME_ROW]++;
                if ((sum >= 0) != o || (sum < 0 ? -sum : sum) < TRAIN_BELOW) {
                    int v0 = step(c0, o, -4, 3);
                    int v1 = step(c1, o, -4, 3);
                    int replaced0 = 0, replaced1 = 0;
                    for (int i = 0; i < write_count; i++) {
                        if (writes[i].table == 0 && writes[i].row == i0) {
                            writes[i].value = v0;
                            replaced0 = 1;
                        }
                        if (writes[i].table == 1 && writes[i].row == i1) {
                            writes[i].value = v1;
                            replaced1 = 1;
                        }
                    }
                    if (!replaced0)
                        writes[write_count++] = (lt_write_t){ 0, i0, v0 };
                    if (!replaced1)
                        writes[write_count++] = (lt_write_t){ 1, i1, v1 };
                    if (k == 0) {
                        written0[0] = i0;
                        written0[1] = i1;
                        value0[0] = v0;
                        value0[1] = v1;
                    }
                    coverage[LEV_LT_STEP]++;
                }
            }
            if (confident && local_taken != tsc) {
                next_choice[e] = step(next_choice[e], local_taken == o, CHOICE_MIN, CHOICE_MAX);
                choice_stepped[e] = 1;
                coverage[local_taken == o ? LEV_CHOICE_UP : LEV_CHOICE_DOWN]++;
            }
            if (confident && local_taken == o) {
                useful_set[e] = 1;
                coverage[LEV_USEFUL_SET]++;
            }
        }
        for (int k = 0; k < 2; k++) {
            uint64_t a = (uint64_t)train_pc + 2 * (uint64_t)((train_offsets >> (4 * k)) & 0xf);
            unsigned tag = ltag(a);
            int o = (train_br_taken >> k) & 1;
            if (!((train_br_valid >> k) & 1))
                continue;
            if (match(a) >= 0)
                continue;
            if (names[k] && tsc_of[k] == o)
                continue;
            if (k == 1 && tried_tag == (int)tag) {
                coverage[LEV_ALLOC_SAME_TAG]++;
                continue;
            }
            tried_tag = (int)tag;
            if (entry[victim].useful) {
                examined[victim] = 1;
                coverage[LEV_TRY_USEFUL]++;
            } else {
                allocated[victim] = 1;
                next_valid[victim] = 1;
                next_tag[victim] = tag;
                if (choice_stepped[victim])
                    coverage[LEV_ALLOC_OVER_CHOICE]++;
                coverage[LEV_ALLOC]++;
                for (int e = 0; e < ENTRIES; e++)
                    if (e != (int)victim && allocated[e])
                        coverage[LEV_ALLOC_TWO]++;
            }
            victim = (victim + 1) % ENTRIES;
        }
        for (int e = 0; e < ENTRIES; e++) {
            if (allocated[e]) {
                next_choice[e] = 0;
                next_useful[e] = 0;
            } else if (useful_set[e]) {
                next_useful[e] = 1;
            } else if (examined[e]) {
                next_useful[e] = 0;
            }
        }
        for (int e = 0; e < ENTRIES; e++)
            entry[e].commit_ptr = vec_bits(train_ptr, 6 * e, 6);
    }

    /* State at the end of the cycle */
    for (int i = 0; i < lt_pending_count; i++) {
        if (lt_pending[i].table)
            lt1[lt_pending[i].row] = lt_pending[i].value;
        else
            lt0[lt_pending[i].row] = lt_pending[i].value;
    }
    memcpy(lt_pending, writes, sizeof writes);
    lt_pending_count = write_count;
    kept_count = next_kept_count;
    memcpy(kept_entry, next_kept_entry, sizeof kept_entry);
    memcpy(kept_bit, next_kept_bit, sizeof kept_bit);
    for (int e = 0; e < ENTRIES; e++) {
        entry[e].spec_ptr = pointer[e];
        entry[e].buf = buf[e];
        entry[e].choice = next_choice[e];
        entry[e].valid = next_valid[e];
        entry[e].useful = next_useful[e];
        entry[e].tag = next_tag[e];
    }
    s3 = next;
    cycle++;
}

int lvf_local_ref_errors(void)
{
    return model_errors;
}

const char *lvf_local_ref_message(void)
{
    return message;
}

long long lvf_local_ref_coverage(int event)
{
    if (event < 0 || event >= LEV_COUNT)
        return -1;
    return coverage[event];
}

#ifdef __cplusplus
}
#endif
