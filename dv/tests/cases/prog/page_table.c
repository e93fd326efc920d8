// Sv39 and Sv48 page tables built by M mode from a static pool
#include <stdint.h>

#include "lth_test.h"

#define TABLE_COUNT 8
#define TABLE_ENTRIES 512
#define PAGE_SHIFT 12
#define PPN_SHIFT 10

extern void lth_exit(long code) __attribute__((noreturn));

static uint64_t table_pool[TABLE_COUNT][TABLE_ENTRIES] __attribute__((aligned(4096)));
static unsigned tables_used;
static unsigned table_levels;

void pt_init(unsigned levels) {
  table_levels = levels;
  tables_used = 1;
}

uint64_t pt_satp(uint64_t mode, uint64_t asid) {
  return mode | asid << SATP_ASID_SHIFT | (uint64_t)(uintptr_t)table_pool[0] >> PAGE_SHIFT;
}

static uint64_t *pt_index(uint64_t *table, uint64_t va, unsigned level) {
  return &table[(va >> (PAGE_SHIFT + 9 * level)) & (TABLE_ENTRIES - 1)];
}

// Map one page of 4 KiB (level 0), 2 MiB (level 1) or 1 GiB (level 2) and
// return the address of its leaf entry
uint64_t *pt_map(uint64_t va, uint64_t pa, unsigned leaf_level, uint64_t flags) {
  uint64_t *table = table_pool[0];
  for (unsigned level = table_levels - 1; level > leaf_level; level--) {
    uint64_t *entry = pt_index(table, va, level);
    if (!(*entry & PTE_V)) {
      if (tables_used == TABLE_COUNT) {
        lth_exit(0x7e);
      }
      *entry = (uint64_t)(uintptr_t)table_pool[tables_used++] >> PAGE_SHIFT << PPN_SHIFT | PTE_V;
    }
    table = (uint64_t *)(uintptr_t)(*entry >> PPN_SHIFT << PAGE_SHIFT);
  }
  uint64_t *leaf = pt_index(table, va, leaf_level);
  *leaf = pa >> PAGE_SHIFT << PPN_SHIFT | flags | PTE_V | PTE_A | PTE_D;
  return leaf;
}
