// M to S to U and back under Sv39
#include "lth_test.h"

#define LEVELS 3
#define SATP_MODE SATP_SV39
#define VBASE 0x0

#include "priv_vm.inc"
