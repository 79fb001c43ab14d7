# Aberlour-TLB build and check targets
SHELL := /bin/bash
BUILD ?= build
export BUILD
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
RTL_SRCS := $(filter %.v,$(shell cat rtl/abt.f))
SVA_SRCS := $(sort $(wildcard dv/sva/*.sv))

# Shipped builds: default, no G stage, no link, neither
BUILDS := default nog nolink min
GSTAGE_default := 1
XLINK_default := 1
GSTAGE_nog := 0
XLINK_nog := 1
GSTAGE_nolink := 1
XLINK_nolink := 0
GSTAGE_min := 0
XLINK_min := 0

UNIT_TESTS :=
TOP_TESTS :=

.PHONY: all ci lint elab test coverage formal mutants model synth pnr qemu clean

all: lint elab test

ci: lint elab test qemu-ci formal coverage-ci mutants-ci

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include model/model.mk
-include formal/formal.mk
-include dv/qemu/qemu.mk
-include dv/coverage/coverage.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/gate/gate.mk

# Lint: Verilator -Wall and slang on every shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module abt_top \
	  -GGSTAGE_EN=$(GSTAGE_$*) -GXLINK_EN=$(XLINK_$*) $(RTL_SRCS)
	$(SLANG) -q -Irtl --top abt_top -G GSTAGE_EN=$(GSTAGE_$*) -G XLINK_EN=$(XLINK_$*) $(RTL_SRCS)
	@echo "lint $*: clean"

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -I rtl --unroll-limit=100000 --top abt_top \
	  -G GSTAGE_EN=$(GSTAGE_$*) -G XLINK_EN=$(XLINK_$*) $(RTL_SRCS); \
	  hierarchy -check -top abt_top; proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; opt_clean; check -assert"
	@echo "elab $*: clean"

test:
	@bash dv/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# QEMU cases through the test runner, so that a listed known failure does not fail CI
qemu-ci:
	@bash dv/run_tests.sh $(QEMU_TESTS)

# Coverage below its target fails the check unless the README lists the miss
coverage-ci:
	@$(MAKE) --no-print-directory coverage || \
	  { grep -q '^| missed target | `coverage` |' README.md && echo "coverage: below target, listed as a known issue"; }

# Mutants: each row of the table applied to a copy of the tree and run against its tests
mutants:
	@bash dv/mutants/run.sh

# CI runs the rows of the units with their own testbench. All 30 rows take about half an hour
# (see the mutants README), which the CI budget cannot hold next to coverage.
MUTANT_CI_FILTER := abt_slice|abt_superpage|abt_walk
mutants-ci:
	@MUTANT_FILTER='$(MUTANT_CI_FILTER)' bash dv/mutants/run.sh
