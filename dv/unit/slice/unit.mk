# Slice unit test, once on the RAM model and once on the fakeram macro model
SLICE_DIR := $(BUILD)/slice
SLICE_RTL := rtl/abt_sram_1rw.v rtl/abt_slice_array.v rtl/abt_superpage.v rtl/abt_slice.v
SLICE_TB := dv/sva/abt_slice_sva.sv dv/unit/slice/slice_model.sv dv/unit/slice/tb_slice.sv
SLICE_FLAGS := $(VL_EXE) --assert -Wno-fatal -Irtl --top-module tb_slice \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -O2 $(COV_VFLAGS)
SLICE_RUN := +verilator+rand+reset+2

$(SLICE_DIR)/model/sim: $(SLICE_RTL) $(SLICE_TB) dv/unit/slice/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(SLICE_FLAGS) -Mdir $(@D) -o sim $(SLICE_RTL) $(SLICE_TB) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(VL_MAKE) -C $(@D) -f Vtb_slice.mk sim >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(SLICE_DIR)/fakeram/sim: $(SLICE_RTL) $(SLICE_TB) dv/models/fakeram7_128x64.v dv/unit/slice/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(SLICE_FLAGS) +define+ABT_FAKERAM -GSLICE_ID=2 -GSEED=5 -Mdir $(@D) -o sim \
	  $(SLICE_RTL) dv/models/fakeram7_128x64.v $(SLICE_TB) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(VL_MAKE) -C $(@D) -f Vtb_slice.mk sim >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-slice bin-test-slice
bin-test-slice: $(SLICE_DIR)/model/sim $(SLICE_DIR)/fakeram/sim

test-slice: bin-test-slice
	$(call cov_clear,test-slice.model test-slice.fakeram)
	$(SLICE_DIR)/model/sim $(SLICE_RUN) +verilator+seed+7 $(call cov_file,test-slice.model)
	$(SLICE_DIR)/fakeram/sim $(SLICE_RUN) +verilator+seed+11 $(call cov_file,test-slice.fakeram)

UNIT_TESTS += test-slice
TEST_BINS += $(SLICE_DIR)/model/sim $(SLICE_DIR)/fakeram/sim
COV_RUNS += test-slice.model test-slice.fakeram
