// Lavenham-FE reference model

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lvf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { ITEM_RETIRE, ITEM_TRAP, ITEM_FETCH_FAULT };

typedef struct {
  uint64_t pc;
  uint32_t bits;
  uint8_t kind;
  uint8_t cause;
  uint8_t second_half;
  uint8_t flush_after;
  uint8_t fence_i;
  uint8_t sfence;
  uint8_t sfence_addr_valid;
  uint8_t sfence_asid_valid;
  uint16_t sfence_asid;
  uint64_t sfence_addr;
  uint8_t has_direction;
  uint8_t taken;
  int context;
  int store_first;
  int store_count;
} item_t;

typedef struct {
  uint64_t addr;
  uint32_t size;
  uint64_t data;
} store_t;

// Flags returned to the back end with each delivered op
enum {
  OP_CORRECT = 1 << 0,
  OP_CONTROL = 1 << 1,
  OP_TRAP = 1 << 2,
  OP_FLUSH_AFTER = 1 << 3,
  OP_END = 1 << 4,
  OP_TRANSIENT = 1 << 5,
  OP_VICTIM = 1 << 6,
  OP_BRANCH = 1 << 8
};

enum { STATE_FREE, STATE_LIVE, STATE_COMMITTED, STATE_DISCARDED };

enum { REASON_MISPREDICT, REASON_TRAP, REASON_VICTIM, REASON_REPLAY, REASON_TRANSIENT };

typedef struct {
  int state;
  uint64_t pc;
  uint32_t inst, raw, inst2, raw2;
  int rvc, rvc2, fusion;
  int ptr, offset;
  int exc, cause, second_half;
  int item;
  int parent_item;
  int flags;
  int has_next;
  uint64_t next_pc;
  int has_pred;
  uint64_t pred_next;
  uint64_t cycle;
  int return_pending;
  int return_pred_taken;
  int return_after_enable;
  uint64_t return_pc;
  uint64_t return_pred_next;
  uint64_t return_top;
} op_t;

#define OP_SLOTS 4096
#define LIVE_MAX 2048

static item_t *items;
static int item_count;
static store_t *stores;
static int store_count;
static context_t *contexts;
static int context_count;

static op_t ops[OP_SLOTS];
static int next_handle;
static int live[LIVE_MAX];
static int live_head, live_count;

static int expect_index;
static int await_target;
static uint64_t target_pc;
static int victim_pending;
static int victim_parent;
static int last_handle;
static int have_redirect_ptr;
static int redirect_ptr;

static uint64_t cycle;
static int errors;
static int verbose;
static int fusion_always_on = 1;
static int warmup_items;
static int committed_items;

static uint64_t *axi_error_lines;
static int axi_error_count;
static uint64_t *walk_fault_vpns;
static int walk_fault_count;

// Cycle of the last committed store to each 64-byte line
#define STORE_LINES (1 << 16)

typedef struct {
  uint64_t line;
  uint64_t cycle;
  int used;
} store_line_t;

static store_line_t store_lines[STORE_LINES];
static int store_lines_used;
static int store_lines_full;

static struct {
  uint64_t correct_ops, wrong_ops, victims, committed_ops, mispredicts, redirects;
  uint64_t branches, branch_mispredicts, transients, duplicates;
  uint64_t reserved_ops, reserved_correct_ops;
} stats;

// Resolutions after warm-up by kind, and of each control-flow op by PC
enum { KIND_BRANCH, KIND_RETURN, KIND_INDIRECT, KIND_JAL, KIND_COUNT };

static struct {
  uint64_t count, mispredicts;
} kind_stats[KIND_COUNT];

#define BRANCH_SLOTS 4096

typedef struct {
  uint64_t pc;
  uint64_t count, mispredicts;
  int used;
} branch_stat_t;

static branch_stat_t branch_stats[BRANCH_SLOTS];
static int branch_stats_used;

// Top of the call stack before each return of the trace, by the link-register
// hints, and whether the return stack still holds it (its count above 0)
static uint64_t *return_top;
static uint8_t *return_held;
static int ras_check = 1;
static int ras_always_on = 1;
static uint64_t return_checks, return_check_errors;

// After CTRL.RAS is set again, the blocks predicted after the next redirect
// are checked again: ops from handle ras_first_handle on, once armed
static int ras_on = 1;
static int ras_rearm_pending;
static uint64_t ras_enable_cycle;
static int ras_armed;
static int ras_first_handle;
static uint64_t return_checks_after_enable;

static void model_error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  fprintf(stdout, "model: ERROR at cycle %llu: ", (unsigned long long)cycle);
  vfprintf(stdout, format, args);
  fprintf(stdout, "\n");
  fflush(stdout);
  va_end(args);
  errors++;
}

static op_t *op_of(int handle) { return &ops[handle % OP_SLOTS]; }

static int op_length(uint32_t raw) { return (raw & 3) == 3 ? 4 : 2; }

static uint32_t expanded(uint32_t raw) {
  uint32_t inst = raw;
  if ((raw & 3) != 3 && !rvc_expand(raw & 0xFFFF, &inst)) return 0;
  return inst;
}

static int is_reserved(uint32_t raw) { return (raw & 3) != 3 && !expanded(raw); }

static int is_control(uint32_t inst) {
  uint32_t opcode = inst & 0x7F;
  return opcode == 0x63 || opcode == 0x6F || opcode == 0x67;
}

static int ptr_younger(int a, int b) {
  int wrap_a = (a >> 6) & 1, wrap_b = (b >> 6) & 1;
  int idx_a = a & 63, idx_b = b & 63;
  return wrap_a == wrap_b ? idx_a > idx_b : idx_a < idx_b;
}

// Load the trace written from QEMU's log
static int load_trace(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stdout, "model: cannot open trace %s\n", path);
    return -1;
  }
  int item_capacity = 1 << 16, store_capacity = 1 << 12, context_capacity = 64;
  items = (item_t *)realloc(items, sizeof(item_t) * item_capacity);
  stores = (store_t *)realloc(stores, sizeof(store_t) * store_capacity);
  contexts = (context_t *)realloc(contexts, sizeof(context_t) * context_capacity);
  item_count = store_count = context_count = 0;
  char line[1024];
  int line_number = 0, ended = 0;
  while (fgets(line, sizeof line, file)) {
    line_number++;
    item_t *item;
    unsigned long long a, b, c, d, e, f;
    if (item_count + 1 >= item_capacity) {
      item_capacity *= 2;
      items = (item_t *)realloc(items, sizeof(item_t) * item_capacity);
    }
    item = &items[item_count];
    switch (line[0]) {
      case 'C': {
        if (context_count == context_capacity) {
          context_capacity *= 2;
          contexts = (context_t *)realloc(contexts, sizeof(context_t) * context_capacity);
        }
        context_t *context = &contexts[context_count];
        unsigned long long values[20];
        char *cursor = line + 1;
        for (int i = 0; i < 20; i++) values[i] = strtoull(cursor, &cursor, 16);
        context->priv = (uint32_t)values[0];
        context->satp = values[1];
        for (int i = 0; i < 8; i++) {
          context->pmpcfg[i] = (uint8_t)(values[2] >> (8 * i));
          context->pmpcfg[i + 8] = (uint8_t)(values[3] >> (8 * i));
        }
        for (int i = 0; i < 16; i++) context->pmpaddr[i] = values[4 + i];
        context_count++;
        break;
      }
      case 'I':
      case 'X':
      case 'F':
        memset(item, 0, sizeof *item);
        item->context = context_count - 1;
        item->store_first = store_count;
        if (line[0] == 'F') {
          if (sscanf(line + 1, "%llx %llx %llx", &a, &b, &c) != 3) goto bad;
          item->kind = ITEM_FETCH_FAULT;
          item->pc = a;
          item->cause = (uint8_t)b;
          item->second_half = (uint8_t)c;
        } else if (line[0] == 'X') {
          if (sscanf(line + 1, "%llx %llx %llx", &a, &b, &c) != 3) goto bad;
          item->kind = ITEM_TRAP;
          item->pc = a;
          item->bits = (uint32_t)b;
          item->cause = (uint8_t)c;
        } else {
          if (sscanf(line + 1, "%llx %llx", &a, &b) != 2) goto bad;
          item->kind = ITEM_RETIRE;
          item->pc = a;
          item->bits = (uint32_t)b;
        }
        if (item->context < 0) goto bad;
        item_count++;
        break;
      case 'S':
        if (sscanf(line + 1, "%llx %llx %llx", &a, &b, &c) != 3 || !item_count) goto bad;
        if (store_count == store_capacity) {
          store_capacity *= 2;
          stores = (store_t *)realloc(stores, sizeof(store_t) * store_capacity);
        }
        stores[store_count].addr = a;
        stores[store_count].size = (uint32_t)b;
        stores[store_count].data = c;
        store_count++;
        items[item_count - 1].store_count++;
        break;
      case 'B':
        if (sscanf(line + 1, "%llx %llx %llx %llx %llx %llx", &a, &b, &c, &d, &e, &f) != 6 || !item_count) goto bad;
        item = &items[item_count - 1];
        item->flush_after = 1;
        item->fence_i = (uint8_t)a;
        item->sfence = (uint8_t)b;
        item->sfence_addr_valid = (uint8_t)c;
        item->sfence_addr = d;
        item->sfence_asid_valid = (uint8_t)e;
        item->sfence_asid = (uint16_t)f;
        break;
      case 'D':
        if (sscanf(line + 1, "%llx", &a) != 1 || !item_count || a > 1) goto bad;
        items[item_count - 1].has_direction = 1;
        items[item_count - 1].taken = (uint8_t)a;
        break;
      case 'E':
        ended = 1;
        break;
      default:
        goto bad;
    }
  }
  fclose(file);
  if (!ended || !item_count) {
    fprintf(stdout, "model: trace %s has no end record\n", path);
    return -1;
  }
  return 0;
bad:
  fclose(file);
  fprintf(stdout, "model: trace %s line %d is not understood: %s", path, line_number, line);
  return -1;
}

static uint32_t store_line_slot(uint64_t line) {
  uint32_t slot = (uint32_t)((line * 0x9E3779B97F4A7C15ull) >> 48) % STORE_LINES;
  while (store_lines[slot].used && store_lines[slot].line != line) slot = (slot + 1) % STORE_LINES;
  return slot;
}

static void note_store(uint64_t addr, uint32_t size) {
  for (uint64_t line = addr >> 6; line <= (addr + size - 1) >> 6; line++) {
    uint32_t slot = store_line_slot(line);
    if (!store_lines[slot].used) {
      if (store_lines_used + 1 >= STORE_LINES) {
        store_lines_full = 1;
        continue;
      }
      store_lines[slot].used = 1;
      store_lines[slot].line = line;
      store_lines_used++;
    }
    store_lines[slot].cycle = cycle;
  }
}

// Cycle of the last committed store to the line holding addr, or -1
long long lvf_line_store_cycle(long long addr) {
  if (store_lines_full) {
    model_error("more than %d lines stored to, the store log cannot answer", STORE_LINES - 1);
    return -1;
  }
  uint32_t slot = store_line_slot((uint64_t)addr >> 6);
  return store_lines[slot].used ? (long long)store_lines[slot].cycle : -1;
}

static void restart(void) {
  memset(ops, 0, sizeof ops);
  memset(store_lines, 0, sizeof store_lines);
  store_lines_used = 0;
  store_lines_full = 0;
  live_head = live_count = 0;
  expect_index = 0;
  await_target = 1;
  target_pc = items[0].pc;
  victim_pending = 0;
  last_handle = -1;
  have_redirect_ptr = 0;
  committed_items = 0;
  call_stack_reset();
}

// Follow the call stack through the trace, for the return predictions
static void find_return_tops(void) {
  uint64_t *stack = (uint64_t *)malloc(sizeof(uint64_t) * (size_t)(item_count + 1));
  int depth = 0, held = 0;
  return_top = (uint64_t *)realloc(return_top, sizeof(uint64_t) * (size_t)item_count);
  return_held = (uint8_t *)realloc(return_held, (size_t)item_count);
  for (int i = 0; i < item_count; i++) {
    return_top[i] = 0;
    return_held[i] = 0;
    if (items[i].kind != ITEM_RETIRE) continue;
    uint32_t inst = expanded(items[i].bits);
    int kind = inst ? call_stack_kind(inst) : 0;
    if (kind & CALL_POP) {
      return_top[i] = depth ? stack[depth - 1] : 0;
      return_held[i] = held > 0;
      if (depth) depth--;
      if (held) held--;
    }
    if (kind & CALL_PUSH) {
      stack[depth++] = items[i].pc + (uint64_t)op_length(items[i].bits);
      if (held < 32) held++;
    }
  }
  free(stack);
}

int lvf_init(const char *elf, const char *trace, int verbosity) {
  verbose = verbosity;
  if (mem_load_elf(elf) || load_trace(trace)) return -1;
  find_return_tops();
  restart();
  fprintf(stdout, "model: %d trace items from %s\n", item_count, trace);
  return 0;
}

// A reset of the block resets its peers, so the program starts over
void lvf_reset(void) {
  for (int i = 0; i < live_count; i++) op_of(live[(live_head + i) % LIVE_MAX])->state = STATE_DISCARDED;
  mem_restore();
  restart();
}

void lvf_set_cycle(long long now) { cycle = (uint64_t)now; }

void lvf_set_ctrl(int value) {
  if (!((value >> 8) & 1)) fusion_always_on = 0;
  int ras = (value >> 7) & 1;
  if (!ras) {
    ras_always_on = 0;
    ras_armed = 0;
    ras_rearm_pending = 0;
  } else if (!ras_on) {
    ras_rearm_pending = 1;
    ras_enable_cycle = cycle;
  }
  ras_on = ras;
}

void lvf_set_ras_check(int on) { ras_check = on; }

void lvf_set_warmup(int count) { warmup_items = count; }

int lvf_errors(void) { return errors; }

long long lvf_symbol(const char *name) { return (long long)elf_symbol(name); }

long long lvf_item_pc(int index) { return index >= 0 && index < item_count ? (long long)items[index].pc : -1; }

int lvf_committed_items(void) { return committed_items; }

int lvf_op_item(int handle) { return op_of(handle)->item; }

int lvf_item_count(void) { return item_count; }

// Peers: memory for the L2, page tables for the walker
long long lvf_mem_read64(long long paddr) { return (long long)mem_read((uint64_t)paddr, 8); }

int lvf_mem_ok(long long paddr) { return mem_in_ram((uint64_t)paddr, 64); }

void lvf_walk(int mode, long long root_ppn, long long vpn, long long *ppn, int *level, svBit *x, svBit *u,
              svBit *g, int *fault) {
  walk_t walk = walk_page_table((uint32_t)mode, (uint64_t)root_ppn, (uint64_t)vpn);
  *ppn = (long long)walk.ppn;
  *level = walk.level;
  *x = (svBit)walk.x;
  *u = (svBit)walk.u;
  *g = (svBit)walk.g;
  *fault = walk.fault;
}

void lvf_note_axi_error(long long paddr) {
  axi_error_lines = (uint64_t *)realloc(axi_error_lines, sizeof(uint64_t) * (axi_error_count + 1));
  axi_error_lines[axi_error_count++] = (uint64_t)paddr & ~63ull;
}

void lvf_note_walk_fault(long long vpn) {
  walk_fault_vpns = (uint64_t *)realloc(walk_fault_vpns, sizeof(uint64_t) * (walk_fault_count + 1));
  walk_fault_vpns[walk_fault_count++] = (uint64_t)vpn;
}

// An access fault on a line the L2 failed, or a fault the walker injected
static int injected_fault(const op_t *op, const item_t *item) {
  uint64_t va = op->pc + (op->second_half ? 2 : 0);
  uint64_t vpn = (va >> 12) & ((1ull << 36) - 1);
  for (int i = 0; i < walk_fault_count; i++)
    if (walk_fault_vpns[i] == vpn) return 1;
  if (op->cause != 1) return 0;
  uint64_t pa = 0;
  if (fetch_cause(&contexts[item->context], va, &pa)) return 0;
  for (int i = 0; i < axi_error_count; i++)
    if (axi_error_lines[i] == (pa & ~63ull)) return 1;
  return 0;
}

// Expected fetch fault from the model's own walk and PMP
static void check_fault_model(const item_t *item) {
  const context_t *context = &contexts[item->context];
  int first = fetch_cause(context, item->pc, NULL);
  int second = first ? 0 : fetch_cause(context, item->pc + 2, NULL);
  int cause = first ? first : second;
  int half = !first && second;
  if (cause != item->cause || half != item->second_half)
    model_error("model walk and PMP give cause %d second half %d at pc %llx, QEMU gives cause %d second half %d",
                cause, half, (unsigned long long)item->pc, item->cause, item->second_half);
}

static void check_fields(const op_t *op) {
  if (op->rvc != ((op->raw & 3) != 3))
    model_error("op %llx raw %08x: rvc flag %d", (unsigned long long)op->pc, op->raw, op->rvc);
  if (op->rvc && (op->raw >> 16))
    model_error("op %llx: compressed raw %08x has upper bits", (unsigned long long)op->pc, op->raw);
  uint32_t inst = expanded(op->raw);
  if (inst && inst != op->inst)
    model_error("op %llx raw %08x: expanded %08x, expected %08x", (unsigned long long)op->pc, op->raw, op->inst,
                inst);

  // Check a reserved encoding against its own 16 bits
  if (is_reserved(op->raw)) {
    stats.reserved_ops++;
    if (op->inst != (op->raw & 0xFFFF))
      model_error("op %llx raw %08x: reserved compressed encoding delivered as %08x, expected %08x",
                  (unsigned long long)op->pc, op->raw, op->inst, op->raw & 0xFFFF);
  }
  if (op->fusion == 0) {
    if (op->inst2 || op->raw2 || op->rvc2)
      model_error("op %llx is not fused but carries a second instruction %08x", (unsigned long long)op->pc,
                  op->raw2);
    return;
  }
  if (op->rvc2 != ((op->raw2 & 3) != 3) || (op->rvc2 && (op->raw2 >> 16)))
    model_error("op %llx: second raw %08x, rvc flag %d", (unsigned long long)op->pc, op->raw2, op->rvc2);
  uint32_t inst2 = expanded(op->raw2);
  if (inst2 != op->inst2)
    model_error("op %llx second raw %08x: expanded %08x, expected %08x", (unsigned long long)op->pc, op->raw2,
                op->inst2, inst2);
  int kind = fusion_kind(op->inst, op->inst2);
  if (kind != op->fusion)
    model_error("op %llx: fusion kind %d for %08x then %08x, expected %d", (unsigned long long)op->pc, op->fusion,
                op->inst, op->inst2, kind);
  int second_offset = op->offset + op_length(op->raw) / 2;
  uint64_t last_byte = op->pc + op_length(op->raw) + op_length(op->raw2) - 1;
  if (second_offset > 15 || (op->pc >> 12) != (last_byte >> 12))
    model_error("op %llx offset %d: fused across the block end or a page", (unsigned long long)op->pc, op->offset);
}

// An unfused adjacent pair of one block that the fusion rules join
static void check_missed_fusion(const op_t *previous, const op_t *op) {
  if (!fusion_always_on || previous->fusion || previous->exc || op->exc) return;
  if (previous->ptr != op->ptr || previous->offset + op_length(previous->raw) / 2 != op->offset) return;
  if ((previous->pc >> 12) != ((op->pc + op_length(op->raw) - 1) >> 12)) return;
  int kind = fusion_kind(previous->inst, op->inst);
  if (kind)
    model_error("ops %llx and %llx (%08x, %08x) in one block were not fused, expected kind %d",
                (unsigned long long)previous->pc, (unsigned long long)op->pc, previous->inst, op->inst, kind);
}

static uint64_t op_bytes(const op_t *op) {
  return (uint64_t)op_length(op->raw) + (op->fusion ? (uint64_t)op_length(op->raw2) : 0);
}

static void check_prediction(op_t *op) {
  if (op->has_next && op->has_pred && op->next_pc != op->pred_next)
    model_error("after control-flow op %llx (ptr %d offset %d) the next op delivered is %llx, but the final "
                "prediction read is %llx",
                (unsigned long long)op->pc, op->ptr, op->offset, (unsigned long long)op->next_pc,
                (unsigned long long)op->pred_next);
}

int lvf_deliver(long long pc, int inst, int raw, svBit rvc, int fusion, int inst2, int raw2, svBit rvc2, int ptr,
                int offset, svBit exc, int cause, svBit second_half, int *flags) {
  int handle = next_handle++;
  op_t *op = op_of(handle);
  if (op->state == STATE_LIVE) {
    model_error("more than %d ops in flight", OP_SLOTS);
    *flags = 0;
    return handle;
  }
  memset(op, 0, sizeof *op);
  op->state = STATE_LIVE;
  op->pc = (uint64_t)pc;
  op->inst = (uint32_t)inst;
  op->raw = (uint32_t)raw;
  op->rvc = rvc;
  op->fusion = fusion;
  op->inst2 = (uint32_t)inst2;
  op->raw2 = (uint32_t)raw2;
  op->rvc2 = rvc2;
  op->ptr = ptr;
  op->offset = offset;
  op->exc = exc;
  op->cause = cause;
  op->second_half = second_half;
  op->item = -1;
  op->parent_item = -1;
  op->cycle = cycle;

  // Queue order and the 64-entry limit
  op_t *previous = last_handle >= 0 ? op_of(last_handle) : NULL;
  if (previous) {
    if (ptr == previous->ptr && previous->exc)
      model_error("op %llx at ptr %d offset %d follows the faulting op %llx in its block", (unsigned long long)op->pc,
                  ptr, offset, (unsigned long long)previous->pc);
    if (ptr == previous->ptr ? offset <= previous->offset : !ptr_younger(ptr, previous->ptr))
      model_error("op %llx at ptr %d offset %d follows ptr %d offset %d out of order", (unsigned long long)op->pc,
                  ptr, offset, previous->ptr, previous->offset);
  } else if (have_redirect_ptr && !ptr_younger(ptr, redirect_ptr)) {
    model_error("first op after a redirect at ptr %d has ptr %d, not younger", redirect_ptr, ptr);
  }
  for (int i = 0; i < live_count; i++) {
    op_t *other = op_of(live[(live_head + i) % LIVE_MAX]);
    if (other->ptr == ptr && other->offset == offset) {
      model_error("ptr %d offset %d delivered twice (pc %llx, then %llx)", ptr, offset,
                  (unsigned long long)other->pc, (unsigned long long)op->pc);
      stats.duplicates++;
      break;
    }
  }
  if (live_count) {
    int oldest = op_of(live[live_head])->ptr;
    if (((ptr - oldest) & 127) >= 64)
      model_error("op at ptr %d while ptr %d is uncommitted: more than 64 entries live", ptr, oldest);
  }
  if (live_count == LIVE_MAX) {
    model_error("more than %d ops live", LIVE_MAX);
    *flags = 0;
    return handle;
  }
  live[(live_head + live_count++) % LIVE_MAX] = handle;

  if (!exc) check_fields(op);
  if (cause != 1 && cause != 12 && exc)
    model_error("op %llx has exception cause %d", (unsigned long long)op->pc, cause);

  // What the previous op says about this one
  if (previous) {
    previous->has_next = 1;
    previous->next_pc = op->pc;
    check_prediction(previous);
    check_missed_fusion(previous, op);
    if ((previous->flags & OP_CORRECT) && !(previous->flags & (OP_CONTROL | OP_TRAP | OP_TRANSIENT)) &&
        !previous->exc && op->pc != previous->pc + op_bytes(previous))
      model_error("op %llx follows the non-control-flow op %llx, expected %llx", (unsigned long long)op->pc,
                  (unsigned long long)previous->pc, (unsigned long long)(previous->pc + op_bytes(previous)));
  }
  last_handle = handle;

  // Place the op on the correct path or off it
  int index = -1;
  if (await_target) {
    await_target = 0;
    if (op->pc != target_pc) {
      model_error("first op after a redirect or reset is at %llx, expected %llx", (unsigned long long)op->pc,
                  (unsigned long long)target_pc);
      expect_index = -1;
    }
    index = expect_index;
  } else if (victim_pending) {
    victim_pending = 0;
    op->flags |= OP_VICTIM;
    op->parent_item = victim_parent;
    expect_index = -1;
    stats.victims++;
  } else if (expect_index >= 0 && expect_index < item_count && items[expect_index].pc == op->pc) {
    index = expect_index;
  } else {
    expect_index = -1;
  }

  if (index < 0) {
    if (!(op->flags & OP_VICTIM)) stats.wrong_ops++;
    *flags = op->flags;
    return handle;
  }

  item_t *item = &items[index];
  op->item = index;
  op->flags |= OP_CORRECT;
  stats.correct_ops++;
  if (item->kind == ITEM_FETCH_FAULT && exc && (cause != item->cause || second_half != item->second_half) &&
      injected_fault(op, item)) {
    op->flags |= OP_TRANSIENT;
    stats.transients++;
    expect_index = -1;
  } else if (item->kind == ITEM_FETCH_FAULT) {
    if (!exc || cause != item->cause || second_half != item->second_half)
      model_error("op %llx: exception %d cause %d second half %d, expected cause %d second half %d",
                  (unsigned long long)op->pc, exc, cause, second_half, item->cause, item->second_half);
    check_fault_model(item);
    op->flags |= OP_TRAP;
    expect_index = -1;
  } else if (exc) {
    if (injected_fault(op, item)) {
      op->flags |= OP_TRANSIENT;
      stats.transients++;
    } else {
      model_error("op %llx: unexpected fetch exception cause %d second half %d", (unsigned long long)op->pc, cause,
                  second_half);
    }
    expect_index = -1;
  } else {
    int span = op->fusion ? 2 : 1;
    uint32_t control_bits = item->bits;
    if (op->fusion) {
      item_t *next = index + 1 < item_count ? &items[index + 1] : NULL;
      if (!next || next->kind != ITEM_RETIRE || item->kind != ITEM_RETIRE || item->flush_after ||
          next->pc != op->pc + op_length(op->raw))
        model_error("fused op %llx does not match the program order", (unsigned long long)op->pc);
      else
        control_bits = next->bits;
    }
    if (is_reserved(op->raw)) stats.reserved_correct_ops++;
    if (is_control(expanded(control_bits))) {
      op->flags |= OP_CONTROL;
      if ((expanded(control_bits) & 0x7F) == 0x63) op->flags |= OP_BRANCH;
    }
    if (item->kind == ITEM_TRAP) {
      op->flags |= OP_TRAP;
      expect_index = -1;
    } else if (item->flush_after) {
      op->flags |= OP_FLUSH_AFTER;
      victim_pending = 1;
      victim_parent = index;
      expect_index = -1;
    } else {
      expect_index = index + span;
    }
    if (index + span >= item_count) op->flags |= OP_END;
  }
  *flags = op->flags;
  return handle;
}

// Push and pop of a delivered op by its own bits, on any path
int lvf_op_stack_kind(int handle) {
  const op_t *op = op_of(handle);
  if (op->exc) return 0;
  return call_stack_kind(op->fusion ? op->inst2 : op->inst);
}

// The start PC holds 50 bits sign-extended. A fault op at a redirect target
// beyond them has offset 0 and the target's low 50 bits as its start PC.
int lvf_check_start(int handle, long long start_pc) {
  op_t *op = op_of(handle);
  uint64_t low = (uint64_t)((int64_t)(op->pc << 14) >> 14);
  if (low != op->pc && (!op->exc || op->offset != 0)) {
    model_error("op %llx beyond 50 bits at ptr %d offset %d, expected a fault at offset 0",
                (unsigned long long)op->pc, op->ptr, op->offset);
    return 1;
  }
  if ((uint64_t)start_pc + 2ull * (uint64_t)op->offset != low) {
    model_error("op %llx at ptr %d offset %d, but the entry's start PC reads %llx", (unsigned long long)op->pc,
                op->ptr, op->offset, (unsigned long long)start_pc);
    return 1;
  }
  return 0;
}

// Count one resolution after warm-up of the control-flow op at pc
static void note_pc(uint64_t pc, int mispredict) {
  uint32_t slot = (uint32_t)((pc * 0x9E3779B97F4A7C15ull) >> 52) % BRANCH_SLOTS;
  while (branch_stats[slot].used && branch_stats[slot].pc != pc) slot = (slot + 1) % BRANCH_SLOTS;
  if (!branch_stats[slot].used) {
    if (branch_stats_used + 1 >= BRANCH_SLOTS) return;
    branch_stats[slot].used = 1;
    branch_stats[slot].pc = pc;
    branch_stats_used++;
  }
  branch_stats[slot].count++;
  if (mispredict) branch_stats[slot].mispredicts++;
}

// Kind of a control-flow instruction, with returns by the link-register hints
static int control_kind(uint32_t inst) {
  if ((inst & 0x7F) == 0x63) return KIND_BRANCH;
  if ((inst & 0x7F) == 0x6F) return KIND_JAL;
  return call_stack_kind(inst) & CALL_POP ? KIND_RETURN : KIND_INDIRECT;
}

int lvf_resolve(int handle, long long start_pc, svBit taken_valid, int taken_offset, long long next_pc,
                long long *target, svBit *taken) {
  op_t *op = op_of(handle);
  *target = 0;
  *taken = 0;
  if (op->state != STATE_LIVE || !(op->flags & OP_CONTROL)) {
    model_error("back end resolved op %llx, which is not a live control-flow op", (unsigned long long)op->pc);
    return 0;
  }
  lvf_check_start(handle, start_pc);

  int control_index = op->item + (op->fusion ? 1 : 0);
  item_t *control = &items[control_index];
  uint32_t inst = expanded(control->bits);
  uint64_t control_pc = control->pc;
  int control_offset = op->offset + (int)((control_pc - op->pc) / 2);
  uint64_t sequential = control_pc + (uint64_t)op_length(control->bits);
  if (control_index + 1 >= item_count) {
    model_error("control-flow op %llx is the last item of the trace", (unsigned long long)op->pc);
    return 0;
  }
  uint64_t actual_next = items[control_index + 1].pc;
  int actual_taken = 1;
  if ((inst & 0x7F) == 0x63) {
    int32_t imm = (int32_t)((((inst >> 31) & 1) << 12) | (((inst >> 7) & 1) << 11) | (((inst >> 25) & 0x3F) << 5) |
                            (((inst >> 8) & 0xF) << 1));
    imm = (imm << 19) >> 19;
    uint64_t branch_target = control_pc + (uint64_t)(int64_t)imm;

    // Both directions lead to the next instruction, so the trace states the direction
    if (branch_target == sequential) {
      if (!control->has_direction)
        model_error("branch %llx targets the next instruction, and the trace gives no direction",
                    (unsigned long long)control_pc);
      actual_taken = control->taken;
    } else {
      actual_taken = actual_next == branch_target;
    }
    if (!actual_taken && actual_next != sequential)
      model_error("branch %llx is followed by %llx in the trace", (unsigned long long)control_pc,
                  (unsigned long long)actual_next);
  }

  int predicted_taken = taken_valid && taken_offset == control_offset;
  uint64_t predicted_next = predicted_taken ? (uint64_t)next_pc : sequential;

  // The check stage corrects every direct target and every jal before an op
  // reaches the back end, so a final prediction never gets those wrong
  if ((inst & 0x7F) == 0x6F || ((inst & 0x7F) == 0x63 && predicted_taken)) {
    uint64_t direct_target;
    if ((inst & 0x7F) == 0x6F) {
      int32_t imm = (int32_t)((((inst >> 31) & 1) << 20) | (((inst >> 12) & 0xFF) << 12) |
                              (((inst >> 20) & 1) << 11) | (((inst >> 21) & 0x3FF) << 1));
      imm = (imm << 11) >> 11;
      direct_target = control_pc + (uint64_t)(int64_t)imm;
    } else {
      int32_t imm = (int32_t)((((inst >> 31) & 1) << 12) | (((inst >> 7) & 1) << 11) |
                              (((inst >> 25) & 0x3F) << 5) | (((inst >> 8) & 0xF) << 1));
      imm = (imm << 19) >> 19;
      direct_target = control_pc + (uint64_t)(int64_t)imm;
    }
    uint64_t port_target = (uint64_t)((int64_t)(direct_target << 14) >> 14);
    if (!predicted_taken)
      model_error("jal %llx reached the back end predicted not taken", (unsigned long long)control_pc);
    else if ((uint64_t)next_pc != port_target)
      model_error("direct control-flow op %llx is predicted taken to %llx, its target is %llx",
                  (unsigned long long)control_pc, (unsigned long long)next_pc, (unsigned long long)port_target);
  }

  // The path after a jump predicted not taken is left open by the interface
  if (predicted_taken || (inst & 0x7F) == 0x63) {
    op->has_pred = 1;
    op->pred_next = predicted_next;
    check_prediction(op);
  }

  // A return predicts the top of the repaired return stack, which is the
  // call stack's top while the stack holds it. The prediction is checked when
  // the return commits, because a younger return can resolve before an older
  // call that was not predicted, whose redirect then discards the return.
  int ras_in_force = ras_always_on || (ras_armed && handle >= ras_first_handle);
  if ((call_stack_kind(inst) & CALL_POP) && ras_check && ras_in_force && return_held[control_index]) {
    op->return_pending = 1;
    op->return_pred_taken = predicted_taken;
    op->return_after_enable = !ras_always_on;
    op->return_pc = control_pc;
    op->return_pred_next = predicted_next;
    op->return_top = (uint64_t)((int64_t)(return_top[control_index] << 14) >> 14);
  }

  int mispredict = predicted_taken != actual_taken || (actual_taken && predicted_next != actual_next);
  if ((op->flags & OP_BRANCH) && op->item >= warmup_items) {
    stats.branches++;
    if (mispredict) stats.branch_mispredicts++;
  }
  if (op->item >= warmup_items) {
    note_pc(control_pc, mispredict);
    int kind = control_kind(inst);
    kind_stats[kind].count++;
    if (mispredict) kind_stats[kind].mispredicts++;
  }
  if (verbose > 1)
    fprintf(stdout, "model: resolve %llx offset %d predicted %d %llx actual %d %llx\n",
            (unsigned long long)control_pc, control_offset, predicted_taken, (unsigned long long)predicted_next,
            actual_taken, (unsigned long long)actual_next);
  *target = (long long)actual_next;
  *taken = (svBit)actual_taken;
  return mispredict;
}

static void discard_from(int handle, int inclusive) {
  while (live_count) {
    int youngest = live[(live_head + live_count - 1) % LIVE_MAX];
    if (youngest == handle && !inclusive) break;
    op_of(youngest)->state = STATE_DISCARDED;
    live_count--;
    if (youngest == handle) break;
  }
}

void lvf_redirect(int handle, int reason, long long *target, svBit *fence_i, svBit *sfence, svBit *addr_valid,
                  long long *addr, svBit *asid_valid, int *asid, int *context_item) {
  op_t *op = op_of(handle);
  int next = -1;
  *fence_i = *sfence = *addr_valid = *asid_valid = 0;
  *addr = 0;
  *asid = 0;
  if (op->state != STATE_LIVE) model_error("back end redirects at op %llx, which is not live", (unsigned long long)op->pc);
  switch (reason) {
    case REASON_MISPREDICT:
      next = op->item + (op->fusion ? 2 : 1);
      discard_from(handle, 0);
      stats.mispredicts++;
      break;
    case REASON_TRAP:
      if (items[op->item].kind == ITEM_TRAP && op->raw != items[op->item].bits)
        model_error("trapping op %llx raw %08x, expected %08x", (unsigned long long)op->pc, op->raw,
                    items[op->item].bits);
      next = op->item + 1;
      discard_from(handle, 1);
      break;
    case REASON_VICTIM: {
      item_t *parent = &items[op->parent_item];
      next = op->parent_item + 1;
      *fence_i = parent->fence_i;
      *sfence = parent->sfence;
      *addr_valid = parent->sfence_addr_valid;
      *addr = (long long)parent->sfence_addr;
      *asid_valid = parent->sfence_asid_valid;
      *asid = parent->sfence_asid;
      discard_from(handle, 1);
      break;
    }
    default:
      next = op->item;
      discard_from(handle, 1);
      break;
  }
  if (next < 0 || next >= item_count) {
    model_error("redirect at op %llx has no trace item to go to", (unsigned long long)op->pc);
    next = item_count - 1;
  }
  stats.redirects++;

  // Every block after this redirect is predicted after it, with the stack on
  if (ras_rearm_pending && cycle > ras_enable_cycle + 1) {
    ras_rearm_pending = 0;
    ras_armed = 1;
    ras_first_handle = next_handle;
  }
  expect_index = next;
  await_target = 1;
  target_pc = items[next].pc;
  victim_pending = 0;
  last_handle = -1;
  have_redirect_ptr = 1;
  redirect_ptr = op->ptr;
  *target = (long long)target_pc;
  *context_item = next;
}

// Context fields of a trace item: 0 priv, 1 satp, 2 to 17 pmpcfg, 18 to 33 pmpaddr
long long lvf_context(int index, int field) {
  const context_t *context = &contexts[items[index].context];
  if (field == 0) return context->priv;
  if (field == 1) return (long long)context->satp;
  if (field < 18) return context->pmpcfg[field - 2];
  return (long long)context->pmpaddr[field - 18];
}

int lvf_commit(int handle) {
  op_t *op = op_of(handle);
  if (!live_count || live[live_head] != handle) {
    model_error("back end commits op %llx out of order", (unsigned long long)op->pc);
    return 0;
  }
  live_head = (live_head + 1) % LIVE_MAX;
  live_count--;
  op->state = STATE_COMMITTED;
  if (op->item < 0 || items[op->item].kind != ITEM_RETIRE) {
    model_error("op %llx commits but is not a retired instruction of the trace", (unsigned long long)op->pc);
    return 0;
  }
  int span = op->fusion ? 2 : 1;
  for (int i = 0; i < span; i++) {
    item_t *item = &items[op->item + i];
    uint32_t raw = i ? op->raw2 : op->raw;
    uint64_t pc = op->pc + (i ? (uint64_t)op_length(op->raw) : 0);
    if (pc != item->pc || raw != item->bits)
      model_error("commit of pc %llx raw %08x, trace has pc %llx raw %08x", (unsigned long long)pc, raw,
                  (unsigned long long)item->pc, item->bits);
    if (expanded(item->bits)) call_stack_commit(item->pc, expanded(item->bits), op_length(item->bits));
    for (int s = 0; s < item->store_count; s++) {
      store_t *store = &stores[item->store_first + s];
      mem_write(store->addr, (int)store->size, store->data);
      note_store(store->addr, store->size);
    }
  }
  // Check the return prediction of a committed return
  if (op->return_pending) {
    return_checks++;
    if (op->return_after_enable) return_checks_after_enable++;
    if (!op->return_pred_taken || op->return_pred_next != op->return_top) {
      return_check_errors++;
      model_error("return %llx (ptr %d) predicted %s %llx, the call stack's top is %llx",
                  (unsigned long long)op->return_pc, op->ptr,
                  op->return_pred_taken ? "taken to" : "not taken, next",
                  (unsigned long long)op->return_pred_next, (unsigned long long)op->return_top);
    }
  }

  committed_items = op->item + span;
  stats.committed_ops++;
  return committed_items >= item_count;
}

void lvf_report(void) {
  fprintf(stdout,
          "model: %llu correct-path ops, %llu wrong-path ops, %llu flushed after context changes, %llu committed, "
          "%d of %d trace items\n",
          (unsigned long long)stats.correct_ops, (unsigned long long)stats.wrong_ops,
          (unsigned long long)stats.victims, (unsigned long long)stats.committed_ops, committed_items, item_count);
  fprintf(stdout, "model: %llu redirects, %llu mispredicts, %llu refetches after injected faults\n",
          (unsigned long long)stats.redirects, (unsigned long long)stats.mispredicts,
          (unsigned long long)stats.transients);
  if (stats.branches)
    fprintf(stdout, "model: conditional branches after warm-up %llu, mispredicted %llu (%.2f%%)\n",
            (unsigned long long)stats.branches, (unsigned long long)stats.branch_mispredicts,
            100.0 * (double)stats.branch_mispredicts / (double)stats.branches);
  if (kind_stats[KIND_RETURN].count || kind_stats[KIND_INDIRECT].count)
    fprintf(stdout, "model: after warm-up, returns %llu mispredicted %llu, other jalr %llu mispredicted %llu\n",
            (unsigned long long)kind_stats[KIND_RETURN].count, (unsigned long long)kind_stats[KIND_RETURN].mispredicts,
            (unsigned long long)kind_stats[KIND_INDIRECT].count,
            (unsigned long long)kind_stats[KIND_INDIRECT].mispredicts);
  fprintf(stdout, "model: %llu reserved compressed encodings delivered, %llu of them on the correct path\n",
          (unsigned long long)stats.reserved_ops, (unsigned long long)stats.reserved_correct_ops);
  call_stack_report();
  if (ras_check)
    fprintf(stdout,
            "model: %llu correct-path returns compared with the call stack's top, %llu of them after CTRL.RAS was "
            "set again, %llu differ\n",
            (unsigned long long)return_checks, (unsigned long long)return_checks_after_enable,
            (unsigned long long)return_check_errors);
  else
    fprintf(stdout, "model: return predictions not compared with the call stack (built without the return stack)\n");
  fprintf(stdout, "model: %d errors\n", errors);
}

// Resolutions after warm-up of the control-flow op at pc
void lvf_pc_stats(long long pc, long long *count, long long *mispredicts) {
  *count = *mispredicts = 0;
  uint32_t slot = (uint32_t)(((uint64_t)pc * 0x9E3779B97F4A7C15ull) >> 52) % BRANCH_SLOTS;
  while (branch_stats[slot].used) {
    if (branch_stats[slot].pc == (uint64_t)pc) {
      *count = (long long)branch_stats[slot].count;
      *mispredicts = (long long)branch_stats[slot].mispredicts;
      return;
    }
    slot = (slot + 1) % BRANCH_SLOTS;
  }
}

// Resolutions after warm-up of one kind: 0 branch, 1 return, 2 other jalr, 3 jal
void lvf_kind_stats(int kind, long long *count, long long *mispredicts) {
  *count = *mispredicts = 0;
  if (kind < 0 || kind >= KIND_COUNT) return;
  *count = (long long)kind_stats[kind].count;
  *mispredicts = (long long)kind_stats[kind].mispredicts;
}

double lvf_branch_mispredict_percent(void) {
  return stats.branches ? 100.0 * (double)stats.branch_mispredicts / (double)stats.branches : -1.0;
}

long long lvf_branches(void) { return (long long)stats.branches; }

// Instruction at pc in the memory image, expanded, with its length
static uint32_t image_inst(uint64_t pc, int *length) {
  uint32_t low = (uint32_t)mem_read(pc, 2) & 0xFFFF;
  *length = op_length(low);
  if (*length == 4) return low | (((uint32_t)mem_read(pc + 2, 2) & 0xFFFF) << 16);
  return expanded(low);
}

// Op index of pc in its 32-byte window, decoding the image from the window
// start (or from its second parcel when that is where decoding meets pc),
// with a fused pair counted as one op; -1 when neither start meets pc
static int window_op_index(uint64_t pc, int fusion) {
  uint64_t window = pc & ~31ull;
  for (uint64_t start = window; start <= window + 2 && start <= pc; start += 2) {
    uint64_t at = start;
    int index = 0;
    while (at < pc) {
      int length, second_length;
      uint32_t first = image_inst(at, &length);
      uint32_t second = image_inst(at + length, &second_length);
      if (fusion && at + length < pc && at + length < window + 32 && fusion_kind(first, second))
        at += (uint64_t)(length + second_length);
      else
        at += (uint64_t)length;
      index++;
    }
    if (at == pc) return index;
  }
  return -1;
}

// Class of the first op at a redirect target, from the memory image:
// 0 plain, 1 fused pair, 2 control flow. The op index in the window goes
// to *index.
int lvf_target_class(long long target, int fusion, int *index) {
  uint64_t pc = (uint64_t)target;
  int length, second_length;
  *index = -1;
  if (!mem_in_ram(pc, 4)) return 0;
  uint32_t first = image_inst(pc, &length);
  uint32_t second = image_inst(pc + length, &second_length);
  *index = window_op_index(pc, fusion);
  if (is_control(first)) return 2;
  if (fusion && pc + (uint64_t)length < (pc & ~31ull) + 32 && fusion_kind(first, second)) return 1;
  return 0;
}

#ifdef __cplusplus
}
#endif
