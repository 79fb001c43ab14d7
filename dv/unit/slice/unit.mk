# Slice unit test, once on the RAM model and once on the fakeram macro model
SLICE_DIR := $(BUILD)/slice
SLICE_RTL := rtl/abt_sram_1rw.v rtl/abt_slice_array.v rtl/abt_superpage.v rtl/abt_slice.v
SLICE_TB := dv/sva/abt_slice_sva.sv dv/unit/slice/slice_model.sv dv/unit/slice/tb_slice.sv
SLICE_FLAGS := --binary --timing --assert -Wno-fatal -j 2 -Irtl --top-module tb_slice \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -O2
SLICE_RUN := +verilator+rand+reset+2

.PHONY: test-slice
test-slice:
	@mkdir -p $(SLICE_DIR)
	$(VERILATOR) $(SLICE_FLAGS) -Mdir $(SLICE_DIR)/model -o sim \
	  $(SLICE_RTL) $(SLICE_TB)
	$(SLICE_DIR)/model/sim $(SLICE_RUN) +verilator+seed+7
	$(VERILATOR) $(SLICE_FLAGS) +define+ABT_FAKERAM -GSLICE_ID=2 -GSEED=5 \
	  -Mdir $(SLICE_DIR)/fakeram -o sim \
	  $(SLICE_RTL) dv/models/fakeram7_128x64.v $(SLICE_TB)
	$(SLICE_DIR)/fakeram/sim $(SLICE_RUN) +verilator+seed+11

UNIT_TESTS += test-slice
