# Line, branch and cover-point coverage over the top-level and unit tests
COV_DIR := $(BUILD)/cov
COV_JOBS ?= $(shell nproc)
COV_CONFIG := $(COV_DIR)/coverage.vlt
COV_FLAGS := --coverage-line --coverage-user $(abspath $(COV_CONFIG))
COV_EXCLUDE := dv/coverage/exclusions.txt

# Top-level tests come from top.mk and run through its own rules, with the
# build folder and the run arguments pointed here.
COV_TOP := $(filter tb-%,$(TOP_TESTS))
COV_TOP_BUILDS := $(addprefix tb-bin-,$(TB_BUILDS))
COV_TB_ARGS = BUILD=$(COV_DIR) TB_VFLAGS='$(TB_VFLAGS) $(COV_FLAGS)'

# Runs see no dependencies, so an RTL edit in the middle of a run never
# rebuilds a binary that other runs are using.
COV_RUN_ARGS = $(COV_TB_ARGS) TB_DEPS=

# Unit tests, with the seeds and options of their own unit.mk rules
COV_UNIT := slice-model slice-fakeram walker-g1 walker-g0
COV_UNIT_BINS := $(COV_UNIT:%=$(COV_DIR)/unit/%/sim)
COV_RUNS := $(COV_TOP) $(COV_UNIT)
COV_DATS := $(addprefix $(COV_DIR)/dat/,$(addsuffix .dat,$(COV_RUNS)))

.PHONY: coverage cov-bins cov-runs $(COV_TOP_BUILDS:%=cov-%) $(COV_RUNS:%=cov-run-%)

# The builds run one after another, and each run starts as soon as its own
# binary is there, so runs of one build overlap the next build.
coverage:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs
	@$(MAKE) --no-print-directory -j$(COV_JOBS) -k cov-runs || true
	python3 dv/coverage/report.py --exclude $(COV_EXCLUDE) --logs $(COV_DIR)/logs \
	  --merged $(COV_DIR)/merged.dat --annotate $(COV_DIR)/annotate $(COV_DATS)

# Builds. Testbench code is left uninstrumented, which saves compile and run
# time. The cover points keep working because coverage_off leaves cover
# properties alone.
cov-bins: $(COV_TOP_BUILDS:%=cov-%) $(COV_UNIT_BINS)

# One build at a time, in a fixed order
comma := ,
COV_BUILD_ORDER := $(COV_TOP_BUILDS:%=cov-%) $(COV_UNIT_BINS)
$(foreach i,$(shell seq 2 $(words $(COV_BUILD_ORDER))),\
  $(eval $(word $(i),$(COV_BUILD_ORDER)): | $(word $(shell expr $(i) - 1),$(COV_BUILD_ORDER))))

# Each top-level run waits for the build named in its top.mk line
$(foreach pair,$(shell grep -o 'tb_test,[a-z0-9_]*,[a-z]*' $(TB_DIR)/top.mk | cut -d, -f2-),\
  $(eval cov-run-tb-$(word 1,$(subst $(comma), ,$(pair))): cov-tb-bin-$(word 2,$(subst $(comma), ,$(pair)))))

$(COV_CONFIG):
	@mkdir -p $(@D)
	@printf '`verilator_config\ncoverage_off -file "dv/*"\n' > $@

$(COV_TOP_BUILDS:%=cov-%): cov-%: $(COV_CONFIG)
	@$(MAKE) --no-print-directory -s $* $(COV_TB_ARGS)

$(COV_DIR)/unit/slice-model/sim: $(SLICE_RTL) $(SLICE_TB) $(COV_CONFIG)
	@mkdir -p $(@D)
	$(VERILATOR) $(SLICE_FLAGS) $(COV_FLAGS) -j $(TB_JOBS) -Mdir $(@D) -o sim $(SLICE_RTL) $(SLICE_TB) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIR)/unit/slice-fakeram/sim: $(SLICE_RTL) $(SLICE_TB) dv/models/fakeram7_128x64.v $(COV_CONFIG)
	@mkdir -p $(@D)
	$(VERILATOR) $(SLICE_FLAGS) $(COV_FLAGS) -j $(TB_JOBS) +define+ABT_FAKERAM -GSLICE_ID=2 -GSEED=5 \
	  -Mdir $(@D) -o sim $(SLICE_RTL) dv/models/fakeram7_128x64.v $(SLICE_TB) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIR)/unit/walker-g%/sim: $(WALKER_RTL) $(WALKER_TB) $(COV_CONFIG)
	@mkdir -p $(@D)
	$(VERILATOR) $(WALKER_VFLAGS) $(COV_FLAGS) -j $(TB_JOBS) -GGSTAGE_EN=$* -Mdir $(@D) -o sim \
	  $(WALKER_RTL) $(WALKER_TB) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs. A run writes its data file only when it ends normally, and the
# report reads the verdicts from the logs.
cov-runs: $(COV_RUNS:%=cov-run-%)

$(COV_TOP:%=cov-run-%): cov-run-%:
	-@$(MAKE) --no-print-directory -s $* $(COV_RUN_ARGS) \
	  TB_RUN_ARGS=+verilator+coverage+file+$(COV_DIR)/dat/$*.dat > $(COV_DIR)/logs/$*.log 2>&1

cov-run-slice-model: $(COV_DIR)/unit/slice-model/sim
	-@$(COV_DIR)/unit/slice-model/sim $(SLICE_RUN) +verilator+seed+7 \
	  +verilator+coverage+file+$(COV_DIR)/dat/slice-model.dat > $(COV_DIR)/logs/slice-model.log 2>&1

cov-run-slice-fakeram: $(COV_DIR)/unit/slice-fakeram/sim
	-@$(COV_DIR)/unit/slice-fakeram/sim $(SLICE_RUN) +verilator+seed+11 \
	  +verilator+coverage+file+$(COV_DIR)/dat/slice-fakeram.dat > $(COV_DIR)/logs/slice-fakeram.log 2>&1

cov-run-walker-g1: $(COV_DIR)/unit/walker-g1/sim
	-@$(COV_DIR)/unit/walker-g1/sim $(WALKER_RUN) +seed=11 \
	  +verilator+coverage+file+$(COV_DIR)/dat/walker-g1.dat > $(COV_DIR)/logs/walker-g1.log 2>&1

cov-run-walker-g0: $(COV_DIR)/unit/walker-g0/sim
	-@$(COV_DIR)/unit/walker-g0/sim $(WALKER_RUN) +seed=12 \
	  +verilator+coverage+file+$(COV_DIR)/dat/walker-g0.dat > $(COV_DIR)/logs/walker-g0.log 2>&1
