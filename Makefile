# Aberlour-TLB build and check targets
SHELL := /bin/bash
BUILD ?= build
export BUILD
NPROC ?= $(shell nproc)
export NPROC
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

# Simulation builds. Verilator only writes the model, and its C++ is compiled
# through this make, so that -j bounds the compile jobs of every build at once.
# Every compile loads the precompiled header, about a second of CPU, so
# Verilator joins the small testbench class files into a few groups. At 24
# groups it leaves each split of the RTL a file of its own, so ccache still
# serves every split that a mutant leaves unchanged.
VL_EXE := --main --exe --timing --output-groups 24
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
# ccache stores Verilator's precompiled header only with this sloppiness.
# Without it each mutant copy compiles a header of its own, whose bytes differ
# from the coverage pass's, and no compile that includes it is served.
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
VL_OPT ?= -O1
VL_MAKE = $(MAKE) --no-print-directory -s OBJCACHE=$(OBJCACHE) OPT_FAST=$(VL_OPT)

# Coverage builds (COVERAGE=1) instrument the RTL, and every run writes its
# own data file under $(BUILD)/dat
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
cov_file = +verilator+coverage+file+$(BUILD)/dat/$(1).dat
cov_clear = @mkdir -p $(BUILD)/dat && rm -f $(1:%=$(BUILD)/dat/%.dat)
endif

UNIT_TESTS :=
TOP_TESTS :=
TEST_BINS :=
COV_RUNS :=

.PHONY: all ci lint elab lint-elab test bins coverage formal mutants mutants-ci formal-mutants model synth pnr qemu clean

all: lint elab test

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

lint-elab:
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target lint elab

# Every binary first, with all compile jobs under one -j, and the CPU time of
# each build. A build that fails here fails each of its tests below.
bins:
	@$(MAKE) --no-print-directory -s -k -j$(NPROC) $(TEST_BINS:%=bin-time-%)

$(TEST_BINS:%=bin-time-%): bin-time-%:
	+@TIMEFORMAT="build $*: %0R s, %0U s user and %0S s system CPU"; time $(MAKE) --no-print-directory -s $*

# The longest runs start first, so that none of them is left running alone
# at the end
TEST_FIRST := tb-random_remote_resets tb-shootdown_bound_full_load tb-reset_in_traffic \
  tb-shootdown_bound_nolink tb-random_nested_s2 tb-reset_one_cycle tb-random_resets tb-random_nested_s3
TEST_ORDER = $(filter $(TEST_FIRST),$(TOP_TESTS)) $(UNIT_TESTS) $(filter-out $(TEST_FIRST),$(TOP_TESTS))

test:
	@TIMEFORMAT="bins: %0R s, %0U s user and %0S s system CPU"; time $(MAKE) --no-print-directory bins || true
	@bash dv/run_tests.sh $(TEST_ORDER)

clean:
	rm -rf $(BUILD)

# QEMU cases through the test runner, so that a listed known failure does not fail CI
qemu-ci:
	@bash dv/run_tests.sh $(QEMU_TESTS)

# Mutants: each row of the table applied to a copy of the tree. make mutants
# runs a row's tests in order until one fails, CI only the test that the
# table names as the row's shortest kill.
mutants:
	@bash dv/mutants/run.sh

mutants-ci:
	@MUTANT_MODE=kill bash dv/mutants/run.sh

# M22 misses the compiler cache on its model's files, and M23 and M14 have
# the longest kill runs, so these rows start first
MUTANT_FIRST ?= M22 M23 M14
export MUTANT_FIRST

# CI steps, one after another, each under its own limit in minutes and under
# what is left of the run's budget, whichever ends first. The budget counts
# from CI_START (seconds since the epoch), which .ci/run sets before its
# package installs, so a hang in any step fails that step and the whole run
# still ends inside the 120 minutes that CI allows. Every step runs even after
# a failure, and each prints its wall and CPU time. A step runs in its own
# session, because the time-outs inside it start process groups of their own,
# and whatever is left of the session is killed.
CI_STEPS := lint-elab test-cov coverage-ci qemu-ci formal-mutants
CI_BUDGET ?= 115
CI_START ?= $(shell date +%s)
CI_LIMIT_lint-elab := 10
CI_LIMIT_test-cov := 70
CI_LIMIT_coverage-ci := 5
CI_LIMIT_qemu-ci := 10
CI_LIMIT_formal-mutants := 60

# Formal and the mutants share one step, so that the mutant builds fill the
# CPUs that the long single-threaded proofs leave idle
formal-mutants:
	@$(MAKE) --no-print-directory -k -j2 --output-sync=target formal mutants-ci

# CPU time (user plus system) of the reaped children, in seconds. The times
# builtin must run in the recipe's own shell, because a subshell starts from
# zero, so it writes to a file.
CI_TIMES = times >$(BUILD)/ci.times
CI_CPU = awk 'NR == 2 { split($$0, part, /[ms]+/); printf "%.0f", part[1] * 60 + part[2] + part[3] * 60 + part[4] }' $(BUILD)/ci.times

ci:
	@mkdir -p $(BUILD); status=0; end=$$(($(CI_START) + $(CI_BUDGET) * 60)); \
	$(CI_TIMES); total=$$($(CI_CPU)); \
	for entry in $(foreach s,$(CI_STEPS),$(s)=$(CI_LIMIT_$(s))); do \
	  step=$${entry%=*} limit=$$(($${entry#*=} * 60)) start=$$SECONDS; \
	  left=$$((end - $$(date +%s))) stop="its $${entry#*=} minute limit"; \
	  [ $$left -ge $$limit ] || limit=$$left stop="the end of the $(CI_BUDGET) minute budget"; \
	  if [ $$limit -le 0 ]; then \
	    echo "ci step $$step: FAIL, not started, no time left in the budget"; status=1; continue; \
	  fi; \
	  $(CI_TIMES); cpu=$$($(CI_CPU)); \
	  setsid timeout -k 10 $$limit $(MAKE) --no-print-directory $$step \
	    MUTANT_BASELINE=$(COV_DIR)/results.txt & \
	  session=$$!; wait $$session; code=$$?; \
	  pkill -KILL -s $$session; \
	  $(CI_TIMES); cpu="$$(($$($(CI_CPU)) - cpu)) s CPU"; \
	  case $$code in \
	    0) verdict=pass;; \
	    124|137) verdict="FAIL, stopped at $$stop" cpu="CPU not counted";; \
	    *) verdict=FAIL;; \
	  esac; \
	  [ $$code -eq 0 ] || status=1; \
	  echo "ci step $$step: $$verdict, $$((SECONDS - start)) s, $$cpu"; \
	done; \
	$(CI_TIMES); echo "ci steps: $$(($$($(CI_CPU)) - total)) s CPU"; \
	exit $$status
