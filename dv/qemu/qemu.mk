# QEMU cross-check of the reference model

QEMU_DIR := dv/qemu
QEMU_BUILD := $(BUILD)/qemu
QEMU_CASE_DIR := dv/tests/cases
QEMU_CASES := $(patsubst $(QEMU_CASE_DIR)/xcheck_%.txt,%,$(sort $(wildcard $(QEMU_CASE_DIR)/xcheck_*.txt)))
QEMU_TESTS := $(addprefix qemu-,$(QEMU_CASES))

QEMU_SYSTEM ?= qemu-system-riscv64
QEMU_TIMEOUT ?= 60
RISCV_CC ?= riscv64-unknown-elf-gcc
VERILATOR ?= verilator

# Svnapot is off in QEMU's rv64 model unless asked for
QEMU_CPU := rv64,h=true,svnapot=true
QEMU_ARGS := -machine virt -cpu $(QEMU_CPU) -bios none -display none -serial stdio -monitor none
RISCV_CFLAGS := -march=rv64gc_h -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles -ffreestanding \
  -O2 -Wall -Werror -Wl,--no-warn-rwx-segments

QEMU_MAKE = $(MAKE) --no-print-directory -s -f $(firstword $(MAKEFILE_LIST))

XCHECK_BIN := $(QEMU_BUILD)/tb/Vabt_xcheck_tb
XCHECK_SRCS := $(QEMU_DIR)/abt_xcheck_pkg.sv $(QEMU_DIR)/abt_xcheck_tb.sv
XCHECK_DEPS := $(XCHECK_SRCS) rtl/abt_defs.vh dv/tb/abt_tb_types.svh dv/tb/abt_mem_image.svh \
  dv/tb/abt_ptgen.svh dv/model/abt_xlate.svh $(QEMU_DIR)/abt_xcheck_dpi.c

.PHONY: qemu qemu-cases $(QEMU_TESTS)

# Every case runs, and the target fails if any of them fails
qemu:
	@status=0; \
	for test in $(QEMU_TESTS); do $(QEMU_MAKE) $$test || status=1; done; \
	exit $$status

$(QEMU_TESTS): qemu-%:
	@for tool in $(RISCV_CC) $(QEMU_SYSTEM) $(VERILATOR) timeout flock; do \
	  command -v $$tool >/dev/null || { echo "TEST FAIL qemu-$*: missing tool $$tool"; exit 1; }; \
	done
	@mkdir -p $(QEMU_BUILD)
	@flock $(QEMU_BUILD)/tb.lock $(QEMU_MAKE) $(XCHECK_BIN) && $(QEMU_MAKE) $(QEMU_BUILD)/$*.elf || \
	  { echo "TEST FAIL qemu-$*: build failed"; exit 1; }
	@timeout $(QEMU_TIMEOUT) $(QEMU_SYSTEM) $(QEMU_ARGS) -kernel $(QEMU_BUILD)/$*.elf \
	  > $(QEMU_BUILD)/$*.out 2> $(QEMU_BUILD)/$*.err || \
	  { echo "TEST FAIL qemu-$*: QEMU failed or timed out, see $(QEMU_BUILD)/$*.err"; exit 1; }
	@timeout $(QEMU_TIMEOUT) $(XCHECK_BIN) +NAME=$* +CASE=$(QEMU_CASE_DIR)/xcheck_$*.txt +QEMU=$(QEMU_BUILD)/$*.out || \
	  { status=$$?; [ $$status -ne 124 ] || echo "TEST FAIL qemu-$*: comparison timed out"; exit 1; }

$(QEMU_BUILD)/%.elf: $(QEMU_CASE_DIR)/xcheck_%.txt $(QEMU_DIR)/crt.S $(QEMU_DIR)/xcheck.c $(QEMU_DIR)/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -T $(QEMU_DIR)/link.ld -DCASE_FILE='"$(abspath $<)"' \
	  $(QEMU_DIR)/crt.S $(QEMU_DIR)/xcheck.c -o $@

$(XCHECK_BIN): $(XCHECK_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/tb -Idv/model \
	  --top-module abt_xcheck_tb --Mdir $(@D) -o $(@F) $(XCHECK_SRCS) $(QEMU_DIR)/abt_xcheck_dpi.c \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# The cases are committed, so this runs only when the generator changes
qemu-cases:
	python3 $(QEMU_DIR)/gen_cases.py $(QEMU_CASE_DIR)
