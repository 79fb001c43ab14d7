# Local tag map unit test
LTAG_MAP_DIR := $(BUILD)/ltag_map
LTAG_MAP_RTL := rtl/abt_rr_arbiter.v rtl/abt_ltag_lru.v rtl/abt_ltag_map.v
LTAG_MAP_TB := dv/sva/abt_ltag_map_sva.sv dv/unit/ltag_map/tb_ltag_map.sv
LTAG_MAP_FLAGS := $(VL_EXE) --assert -Wno-fatal -Wno-lint -Wno-style -O2 -Irtl \
  --top-module tb_ltag_map --timescale 1ns/1ps --x-assign unique --x-initial unique \
  $(COV_VFLAGS)

$(LTAG_MAP_DIR)/Vtb_ltag_map: $(LTAG_MAP_RTL) $(LTAG_MAP_TB) dv/unit/ltag_map/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(LTAG_MAP_FLAGS) -Mdir $(@D) $(LTAG_MAP_RTL) $(LTAG_MAP_TB) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(VL_MAKE) -C $(@D) -f Vtb_ltag_map.mk Vtb_ltag_map >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-ltag_map bin-test-ltag_map
bin-test-ltag_map: $(LTAG_MAP_DIR)/Vtb_ltag_map

test-ltag_map: bin-test-ltag_map
	$(call cov_clear,test-ltag_map)
	$(LTAG_MAP_DIR)/Vtb_ltag_map +verilator+rand+reset+2 +verilator+seed+3 +seed=5 $(call cov_file,test-ltag_map)

UNIT_TESTS += test-ltag_map
TEST_BINS += $(LTAG_MAP_DIR)/Vtb_ltag_map
COV_RUNS += test-ltag_map
