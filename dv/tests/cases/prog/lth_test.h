// Shared constants for the bare-metal test programs
#ifndef LTH_TEST_H
#define LTH_TEST_H

// Memory map
#define RAM_BASE 0x80000000
#define RAM_SIZE 0x00200000

// Ecall services (service number in a7, argument in a0)
#define SYS_TO_M 0
#define SYS_SKIP 1
#define SYS_TO_S 2
#define SYS_TO_U 3
#define SYS_S_RESUME 4

// Trap causes
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_USER_ECALL 8
#define CAUSE_SUPERVISOR_ECALL 9
#define CAUSE_MACHINE_ECALL 11
#define CAUSE_FETCH_PAGE_FAULT 12

// mstatus fields
#define MSTATUS_SPP 0x100
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x800
#define MSTATUS_SUM 0x40000
#define MSTATUS_FS_INITIAL 0x2000

// PMP configuration fields
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_NAPOT 0x18

// Page table entry fields and satp
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80
#define SATP_ASID_SHIFT 44
#define SATP_SV39 0x8000000000000000
#define SATP_SV48 0x9000000000000000

#ifdef __ASSEMBLER__

// Fail with a code unless the register holds the expected value
.macro expect reg, value, code
  li t6, \value
  beq \reg, t6, 1000f
  li a0, \code
  j lth_exit
1000:
.endm

#endif

#endif
