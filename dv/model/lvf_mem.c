// Memory image, page tables and PMP

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lvf_model.h"

static uint8_t *ram;
static uint8_t *elf_data;
static size_t elf_size;

static uint16_t get16(const uint8_t *p) { return (uint16_t)(p[0] | (p[1] << 8)); }
static uint32_t get32(const uint8_t *p) { return get16(p) | ((uint32_t)get16(p + 2) << 16); }
static uint64_t get64(const uint8_t *p) { return get32(p) | ((uint64_t)get32(p + 4) << 32); }

int mem_in_ram(uint64_t paddr, uint64_t bytes) {
  return paddr >= RAM_BASE && paddr + bytes <= RAM_BASE + RAM_BYTES && paddr + bytes > paddr;
}

// Copy the loadable segments into RAM, starting from zero
void mem_restore(void) {
  memset(ram, 0, RAM_BYTES);
  uint64_t phoff = get64(elf_data + 32);
  uint16_t phentsize = get16(elf_data + 54);
  uint16_t phnum = get16(elf_data + 56);
  for (int i = 0; i < phnum; i++) {
    const uint8_t *ph = elf_data + phoff + (uint64_t)i * phentsize;
    if (get32(ph) != 1) continue;
    uint64_t offset = get64(ph + 8);
    uint64_t paddr = get64(ph + 24);
    uint64_t filesz = get64(ph + 32);
    if (filesz) memcpy(ram + (paddr - RAM_BASE), elf_data + offset, filesz);
  }
}

int mem_load_elf(const char *path) {
  FILE *file = fopen(path, "rb");
  if (!file) {
    fprintf(stderr, "model: cannot open %s\n", path);
    return -1;
  }
  fseek(file, 0, SEEK_END);
  elf_size = (size_t)ftell(file);
  fseek(file, 0, SEEK_SET);
  free(elf_data);
  elf_data = (uint8_t *)malloc(elf_size);
  if (fread(elf_data, 1, elf_size, file) != elf_size) {
    fclose(file);
    fprintf(stderr, "model: cannot read %s\n", path);
    return -1;
  }
  fclose(file);
  if (elf_size < 64 || memcmp(elf_data, "\177ELF", 4) || elf_data[4] != 2 || get16(elf_data + 18) != 243) {
    fprintf(stderr, "model: %s is not a 64-bit RISC-V ELF file\n", path);
    return -1;
  }

  // Check every segment lies in RAM before copying
  uint64_t phoff = get64(elf_data + 32);
  uint16_t phentsize = get16(elf_data + 54);
  uint16_t phnum = get16(elf_data + 56);
  for (int i = 0; i < phnum; i++) {
    const uint8_t *ph = elf_data + phoff + (uint64_t)i * phentsize;
    if (get32(ph) != 1) continue;
    if (!mem_in_ram(get64(ph + 24), get64(ph + 40))) {
      fprintf(stderr, "model: segment %d of %s lies outside RAM\n", i, path);
      return -1;
    }
  }
  if (!ram) ram = (uint8_t *)calloc(1, RAM_BYTES);
  mem_restore();
  return 0;
}

uint64_t elf_symbol(const char *name) {
  uint64_t shoff = get64(elf_data + 40);
  uint16_t shentsize = get16(elf_data + 58);
  uint16_t shnum = get16(elf_data + 60);
  for (int i = 0; i < shnum; i++) {
    const uint8_t *sh = elf_data + shoff + (uint64_t)i * shentsize;
    if (get32(sh + 4) != 2) continue;
    const uint8_t *strtab_sh = elf_data + shoff + (uint64_t)get32(sh + 40) * shentsize;
    const char *strings = (const char *)elf_data + get64(strtab_sh + 24);
    uint64_t offset = get64(sh + 24);
    uint64_t size = get64(sh + 32);
    uint64_t entsize = get64(sh + 56);
    for (uint64_t s = 0; s + entsize <= size; s += entsize) {
      const uint8_t *symbol = elf_data + offset + s;
      if (!strcmp(strings + get32(symbol), name)) return get64(symbol + 8);
    }
  }
  return 0;
}

uint64_t mem_read(uint64_t paddr, int bytes) {
  if (!mem_in_ram(paddr, (uint64_t)bytes)) return 0;
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | ram[paddr - RAM_BASE + (uint64_t)i];
  return value;
}

void mem_write(uint64_t paddr, int bytes, uint64_t data) {
  if (!mem_in_ram(paddr, (uint64_t)bytes)) return;
  for (int i = 0; i < bytes; i++) ram[paddr - RAM_BASE + (uint64_t)i] = (uint8_t)(data >> (8 * i));
}

// Sv39 or Sv48 walk from root_ppn, with the checks the walker owns
walk_t walk_page_table(uint32_t mode, uint64_t root_ppn, uint64_t vpn) {
  walk_t result = {FAULT_PAGE, 0, 0, 0, 0, 0};
  int levels = mode == 9 ? 4 : 3;
  uint64_t table = root_ppn << 12;
  int global = 0;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = (vpn >> (9 * level)) & 0x1FF;
    uint64_t pte_addr = table + index * 8;
    if (!mem_in_ram(pte_addr, 8)) {
      result.fault = FAULT_ACCESS;
      return result;
    }
    uint64_t pte = mem_read(pte_addr, 8);
    int valid = pte & 1, readable = (pte >> 1) & 1, writable = (pte >> 2) & 1, executable = (pte >> 3) & 1;
    uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
    global |= (int)((pte >> 5) & 1);
    if (!valid || (!readable && writable) || (pte >> 54)) return result;
    if (!readable && !executable) {
      if (level == 0) return result;
      table = ppn << 12;
      continue;
    }
    if (level > 0 && (ppn & ((1ull << (9 * level)) - 1))) return result;
    if (!((pte >> 6) & 1)) return result;
    if (ppn >> 36) {
      result.fault = FAULT_ACCESS;
      return result;
    }
    result.fault = FAULT_NONE;
    result.ppn = ppn;
    result.level = level;
    result.x = executable;
    result.u = (int)((pte >> 4) & 1);
    result.g = global;
    return result;
  }
  return result;
}

// First matching PMP entry decides; no match fails below machine mode
int pmp_allows_fetch(const context_t *context, uint64_t paddr) {
  uint64_t word = paddr >> 2;
  for (int i = 0; i < 16; i++) {
    uint8_t cfg = context->pmpcfg[i];
    uint32_t match_mode = (cfg >> 3) & 3;
    int hit = 0;
    if (match_mode == 1) {
      uint64_t low = i ? context->pmpaddr[i - 1] : 0;
      hit = word >= low && word < context->pmpaddr[i];
    } else if (match_mode == 2) {
      hit = word == context->pmpaddr[i];
    } else if (match_mode == 3) {
      uint64_t addr = context->pmpaddr[i];
      uint64_t ones = 0;
      while (ones < 54 && ((addr >> ones) & 1)) ones++;
      uint64_t mask = ones >= 54 ? 0 : ~((1ull << (ones + 1)) - 1);
      hit = (word & mask) == (addr & mask);
    }
    if (!hit) continue;
    if (context->priv == 3 && !(cfg & 0x80)) return 1;
    return (cfg >> 2) & 1;
  }
  return context->priv == 3;
}

int canonical(const context_t *context, uint64_t va) {
  uint32_t mode = (uint32_t)(context->satp >> 60);
  if (context->priv == 3 || mode == 0) return (va >> 48) == 0;
  int bits = mode == 9 ? 48 : 39;
  int64_t shifted = (int64_t)va >> (bits - 1);
  return shifted == 0 || shifted == -1;
}

// Exception cause (0, 1 or 12) of fetching the parcel at va
int fetch_cause(const context_t *context, uint64_t va, uint64_t *paddr) {
  uint32_t mode = (uint32_t)(context->satp >> 60);
  uint64_t pa = va;
  if (!canonical(context, va)) return context->priv == 3 || mode == 0 ? 1 : 12;
  if (context->priv != 3 && mode != 0) {
    walk_t walk = walk_page_table(mode, context->satp & ((1ull << 44) - 1), (va >> 12) & ((1ull << 36) - 1));
    if (walk.fault == FAULT_PAGE) return 12;
    if (walk.fault == FAULT_ACCESS) return 1;
    if (!walk.x) return 12;
    if (context->priv == 0 && !walk.u) return 12;
    if (context->priv == 1 && walk.u) return 12;
    uint64_t page_mask = (1ull << (12 + 9 * walk.level)) - 1;
    pa = ((walk.ppn << 12) & ~page_mask) | (va & page_mask);
  }
  if (paddr) *paddr = pa;
  if (!pmp_allows_fetch(context, pa)) return 1;
  if (!mem_in_ram(pa, 2)) return 1;
  return 0;
}
