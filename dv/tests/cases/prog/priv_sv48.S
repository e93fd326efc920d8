// M to S to U and back under Sv48, above the Sv39 range
#include "lth_test.h"

#define LEVELS 4
#define SATP_MODE SATP_SV48
#define VBASE 0x400000000000

#include "priv_vm.inc"
