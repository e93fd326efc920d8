# Bare-metal test programs for the commit-trace testbench
CROSS ?= riscv64-unknown-elf-
CC := $(CROSS)gcc
BUILD_DIR ?= build

PROGRAMS := \
  rvc_dense \
  rv32only \
  loops_calls \
  deep_recursion \
  indirect_jumps \
  self_modify \
  traps \
  priv_sv39 \
  priv_sv48 \
  straddle \
  pmp_bare \
  kernel_norvc \
  kernel_mixed \
  kernel_alu \
  bank_loop

COMMON := crt.S trap.S
HEADERS := lth_test.h link.ld

# Per-program sources and ISA
SOURCES_loops_calls := loops_calls_kernel.c
SOURCES_priv_sv39 := page_table.c
SOURCES_priv_sv48 := page_table.c
SOURCES_straddle := page_table.c
HEADERS_priv_sv39 := priv_vm.inc
HEADERS_priv_sv48 := priv_vm.inc
MARCH_rv32only := rv64g
MARCH_kernel_norvc := rv64g

CFLAGS := -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -fno-builtin \
  -nostdlib -nostartfiles -static -Wall -Werror -I. -T link.ld

ELFS := $(addprefix $(BUILD_DIR)/,$(addsuffix .elf,$(PROGRAMS)))
DUMPS := $(ELFS:.elf=.dump)

.PHONY: all list clean
all: $(ELFS) $(DUMPS)

list:
	@echo $(PROGRAMS)

.SECONDEXPANSION:
$(BUILD_DIR)/%.elf: %.S $(COMMON) $(HEADERS) $$(SOURCES_$$*) $$(HEADERS_$$*) | $(BUILD_DIR)
	$(CC) -march=$(or $(MARCH_$*),rv64gc) $(CFLAGS) -o $@ $(COMMON) $< $(SOURCES_$*)

$(BUILD_DIR)/%.dump: $(BUILD_DIR)/%.elf
	$(CROSS)objdump -d $< > $@

$(BUILD_DIR):
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
