/* Tree pseudo-LRU reference */

#include <stdint.h>
#include "svdpi.h"

/* Round up to a power of two */
static unsigned leaves_for(unsigned ways)
{
    unsigned leaves = 1;
    while (leaves < ways)
        leaves <<= 1;
    return leaves;
}

/* Node n (from 1) keeps bit n-1; set means the victim lies to the right. */
static int node_bit(uint64_t state, unsigned node)
{
    return (int)((state >> (node - 1)) & 1u);
}

/* Descend over the way range [low, low + size) */
static unsigned pick(uint64_t state, unsigned ways, unsigned node, unsigned low, unsigned size)
{
    if (size == 1)
        return low;
    unsigned half = size / 2;
    if (node_bit(state, node) && low + half < ways)
        return pick(state, ways, 2 * node + 1, low + half, half);
    return pick(state, ways, 2 * node, low, half);
}

/* Point the nodes above way away from it */
static uint64_t touch(uint64_t state, unsigned node, unsigned low, unsigned size, unsigned way)
{
    if (size == 1)
        return state;
    uint64_t bit = (uint64_t)1 << (node - 1);
    unsigned half = size / 2;
    if (way < low + half)
        return touch(state | bit, 2 * node, low, half, way);
    return touch(state & ~bit, 2 * node + 1, low + half, half, way);
}

/* Clear the bits of nodes with no real way below them */
static uint64_t clean(uint64_t state, unsigned ways, unsigned node, unsigned low, unsigned size)
{
    if (size == 1)
        return state;
    if (low >= ways)
        state &= ~((uint64_t)1 << (node - 1));
    unsigned half = size / 2;
    state = clean(state, ways, 2 * node, low, half);
    return clean(state, ways, 2 * node + 1, low + half, half);
}

int lvf_plru_ref_victim(int ways, long long state)
{
    return (int)pick((uint64_t)state, (unsigned)ways, 1, 0, leaves_for((unsigned)ways));
}

long long lvf_plru_ref_next(int ways, long long state, int touch_valid, int way)
{
    unsigned leaves = leaves_for((unsigned)ways);
    uint64_t next = clean((uint64_t)state, (unsigned)ways, 1, 0, leaves);
    if (touch_valid)
        next = touch(next, 1, 0, leaves, (unsigned)way);
    return (long long)next;
}
