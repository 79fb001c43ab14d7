# Local tag map unit test
LTAG_MAP_DIR := $(BUILD)/ltag_map
LTAG_MAP_RTL := rtl/abt_rr_arbiter.v rtl/abt_ltag_lru.v rtl/abt_ltag_map.v
LTAG_MAP_TB := dv/sva/abt_ltag_map_sva.sv dv/unit/ltag_map/tb_ltag_map.sv
LTAG_MAP_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -Irtl \
  --top-module tb_ltag_map --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -CFLAGS -O1 -j $(or $(JOBS),4)

$(LTAG_MAP_DIR)/Vtb_ltag_map: $(LTAG_MAP_RTL) $(LTAG_MAP_TB) dv/unit/ltag_map/unit.mk
	@mkdir -p $(LTAG_MAP_DIR)
	$(VERILATOR) $(LTAG_MAP_FLAGS) -Mdir $(LTAG_MAP_DIR) $(LTAG_MAP_RTL) $(LTAG_MAP_TB)

.PHONY: test-ltag_map
test-ltag_map: $(LTAG_MAP_DIR)/Vtb_ltag_map
	$(LTAG_MAP_DIR)/Vtb_ltag_map +verilator+rand+reset+2 +verilator+seed+3 +seed=5

UNIT_TESTS += test-ltag_map
