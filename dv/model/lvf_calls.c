// Architectural call stack from the committed trace

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lvf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define EVENT_SLOTS 4096

typedef struct {
  uint64_t pc;
  int kind;
  int depth;
  int kept;
  uint64_t top[CALL_SNAPSHOT];
} stack_event_t;

static uint64_t *stack;
static int depth, capacity, deepest;
static long long events;
static stack_event_t event_log[EVENT_SLOTS];
static long long calls, returns, swaps, empty_pops;

static int is_link(uint32_t reg) { return reg == 1 || reg == 5; }

// Push and pop by the link-register hints of the ISA
int call_stack_kind(uint32_t inst) {
  uint32_t opcode = inst & 0x7F;
  uint32_t rd = (inst >> 7) & 31;
  uint32_t rs1 = (inst >> 15) & 31;
  if (opcode == 0x6F) return is_link(rd) ? CALL_PUSH : 0;
  if (opcode != 0x67) return 0;
  if (is_link(rd) && !is_link(rs1)) return CALL_PUSH;
  if (!is_link(rd) && is_link(rs1)) return CALL_POP;
  if (is_link(rd) && is_link(rs1)) return rd == rs1 ? CALL_PUSH : CALL_POP | CALL_PUSH;
  return 0;
}

void call_stack_reset(void) {
  depth = 0;
  deepest = 0;
  events = 0;
}

static void push(uint64_t address) {
  if (depth == capacity) {
    capacity = capacity ? 2 * capacity : 256;
    stack = (uint64_t *)realloc(stack, sizeof(uint64_t) * (size_t)capacity);
  }
  stack[depth++] = address;
  if (depth > deepest) deepest = depth;
}

// Apply one committed instruction and log the stack after it
void call_stack_commit(uint64_t pc, uint32_t inst, int length) {
  int kind = call_stack_kind(inst);
  if (!kind) return;
  if (kind & CALL_POP) {
    if (depth) depth--;
    else empty_pops++;
  }
  if (kind & CALL_PUSH) push(pc + (uint64_t)length);
  if (kind == CALL_PUSH) calls++;
  else if (kind == CALL_POP) returns++;
  else swaps++;

  stack_event_t *event = &event_log[events % EVENT_SLOTS];
  event->pc = pc;
  event->kind = kind;
  event->depth = depth;
  event->kept = depth < CALL_SNAPSHOT ? depth : CALL_SNAPSHOT;
  for (int i = 0; i < event->kept; i++) event->top[i] = stack[depth - 1 - i];
  events++;
}

void call_stack_report(void) {
  if (calls || returns || swaps)
    fprintf(stdout, "model: committed %lld calls, %lld returns, %lld swaps, deepest call stack %d, %lld pops of an empty stack\n",
            calls, returns, swaps, deepest, empty_pops);
}

// Committed calls and returns since the last reset
long long lvf_stack_events(void) { return events; }

// The stack after event n: 0 when the event has left the log
int lvf_stack_event(long long n, long long *pc, int *kind, int *stack_depth) {
  if (n < 0 || n >= events || n < events - EVENT_SLOTS) return 0;
  const stack_event_t *event = &event_log[n % EVENT_SLOTS];
  *pc = (long long)event->pc;
  *kind = event->kind;
  *stack_depth = event->depth;
  return 1;
}

// Return address at position index from the top after event n, or 0
long long lvf_stack_entry(long long n, int index) {
  if (n < 0 || n >= events || n < events - EVENT_SLOTS) return 0;
  const stack_event_t *event = &event_log[n % EVENT_SLOTS];
  return index >= 0 && index < event->kept ? (long long)event->top[index] : 0;
}

#ifdef __cplusplus
}
#endif
