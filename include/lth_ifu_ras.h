/* Lethem-IFU RAS register bank, offsets from the bank's APB base */
#ifndef LTH_IFU_RAS_H
#define LTH_IFU_RAS_H

#include <stdint.h>

/* Array classes */
#define LTH_RAS_ARRAY_IC_TAG 0u
#define LTH_RAS_ARRAY_IC_DATA 1u
#define LTH_RAS_ARRAY_UC_TAG 2u
#define LTH_RAS_ARRAY_UC_DATA 3u
#define LTH_RAS_ARRAY_ITLB 4u
#define LTH_RAS_ARRAY_FTQ 5u
#define LTH_RAS_ARRAY_UQ 6u
#define LTH_RAS_ARRAY_BTB 7u
#define LTH_RAS_ARRAY_UBTB 8u
#define LTH_RAS_ARRAY_TAGE 9u
#define LTH_RAS_ARRAY_ITTAGE 10u
#define LTH_RAS_ARRAY_RSTACK 11u
#define LTH_RAS_ARRAY_CLASSES 12u

/* Register offsets */
#define LTH_RAS_IRQ_STATUS 0x000u
#define LTH_RAS_IRQ_ENABLE 0x004u
#define LTH_RAS_INJECT 0x008u
#define LTH_RAS_POISON_COUNT 0x00Cu
#define LTH_RAS_DROP_COUNT 0x010u
#define LTH_RAS_ERR_RECORD(k) (0x100u + 4u * (uint32_t)(k))
#define LTH_RAS_CE_COUNT(k) (0x200u + 4u * (uint32_t)(k))

/* IRQ_STATUS and IRQ_ENABLE */
#define LTH_RAS_IRQ_ARRAY(k) (1u << (k))
#define LTH_RAS_IRQ_ARRAY_MASK 0x00000FFFu
#define LTH_RAS_IRQ_POISON (1u << 12)

/* INJECT */
#define LTH_RAS_INJECT_ARM (1u << 0)
#define LTH_RAS_INJECT_ARRAY_SHIFT 4u
#define LTH_RAS_INJECT_ARRAY_MASK 0x000000F0u
#define LTH_RAS_INJECT_BIT_SHIFT 16u
#define LTH_RAS_INJECT_BIT_MASK 0x03FF0000u
#define LTH_RAS_INJECT_VALUE(array, bit)                                             \
  ((((uint32_t)(array) << LTH_RAS_INJECT_ARRAY_SHIFT) & LTH_RAS_INJECT_ARRAY_MASK) | \
   (((uint32_t)(bit) << LTH_RAS_INJECT_BIT_SHIFT) & LTH_RAS_INJECT_BIT_MASK) |      \
   LTH_RAS_INJECT_ARM)

/* ERR_RECORD[k] */
#define LTH_RAS_RECORD_VALID (1u << 31)
#define LTH_RAS_RECORD_OVERFLOW (1u << 30)
#define LTH_RAS_RECORD_CORRECTED (1u << 16)
#define LTH_RAS_RECORD_LOCATION_MASK 0x0000FFFFu

/* Counter limits */
#define LTH_RAS_CE_COUNT_MAX 0x0000FFFFu
#define LTH_RAS_EVENT_COUNT_MAX 0xFFFFFFFFu

/* ITLB stored word */
#define LTH_RAS_ITLB_WORD_BITS 99u
#define LTH_RAS_ITLB_ENTRIES 48u

#endif
