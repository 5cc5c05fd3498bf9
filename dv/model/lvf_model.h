// Lavenham-FE reference model, shared declarations

#ifndef LVF_MODEL_H
#define LVF_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Memory seen by the L2 and the page walker
#define RAM_BASE 0x80000000ull
#define RAM_BYTES (128ull << 20)

int mem_load_elf(const char *path);
void mem_restore(void);
int mem_in_ram(uint64_t paddr, uint64_t bytes);
uint64_t mem_read(uint64_t paddr, int bytes);
void mem_write(uint64_t paddr, int bytes, uint64_t data);
uint64_t elf_symbol(const char *name);

// Translation and protection context of one trace item
typedef struct {
  uint32_t priv;
  uint64_t satp;
  uint8_t pmpcfg[16];
  uint64_t pmpaddr[16];
} context_t;

enum { FAULT_NONE = 0, FAULT_PAGE = 1, FAULT_ACCESS = 2 };

typedef struct {
  int fault;
  uint64_t ppn;
  int level;
  int x, u, g;
} walk_t;

walk_t walk_page_table(uint32_t mode, uint64_t root_ppn, uint64_t vpn);
int pmp_allows_fetch(const context_t *context, uint64_t paddr);
int fetch_cause(const context_t *context, uint64_t va, uint64_t *paddr);
int canonical(const context_t *context, uint64_t va);

// RVC expansion and fusion
int rvc_expand(uint32_t parcel, uint32_t *expanded);
int fusion_kind(uint32_t first, uint32_t second);

// Architectural call stack of the committed program
enum { CALL_PUSH = 1, CALL_POP = 2 };
#define CALL_SNAPSHOT 64

int call_stack_kind(uint32_t inst);
void call_stack_reset(void);
void call_stack_commit(uint64_t pc, uint32_t inst, int length);
void call_stack_report(void);

#ifdef __cplusplus
}
#endif

#endif
