# Top-level testbench: one Verilator build per parameter set, tests picked by plusarg

TB_DIR := dv/tb
TB_BUILDS := default nog nolink min
TB_RTL := $(filter %.v,$(shell cat rtl/abt.f))
TB_SVA := $(sort $(wildcard dv/sva/*.sv))
TB_SRCS := $(TB_DIR)/abt_tb_if.sv $(TB_DIR)/abt_tb_pkg.sv $(TB_DIR)/abt_tb_cover.sv $(TB_DIR)/abt_tb.sv
TB_DEPS := $(TB_RTL) rtl/abt_defs.vh $(TB_SVA) $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/*.svh $(TB_DIR)/*.c) \
  $(wildcard dv/model/*.svh) $(wildcard sw/include/*.h)
TB_VFLAGS := $(VL_EXE) --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  -Irtl -I$(TB_DIR) -Idv/model -CFLAGS -I$(CURDIR)/sw/include \
  --x-assign unique --x-initial unique --top-module abt_tb $(COV_VFLAGS)
TB_RUN_ARGS ?=

# A mutant copy names the coverage build that filled the compiler cache. A
# mutant that changes a generated header changes the precompiled header that
# every file includes, so no compile is served, and its model is compiled at
# -Og, which takes a fifth less CPU than -O1 and gives the same results.
VL_CACHE_FROM ?=

TEST_BINS += $(TB_BUILDS:%=$(BUILD)/tb/%/Vabt_tb)

$(BUILD)/tb/%/Vabt_tb: $(TB_DEPS)
	@mkdir -p $(@D)
	@$(VERILATOR) $(TB_VFLAGS) -GGSTAGE_EN=$(GSTAGE_$*) -GXLINK_EN=$(XLINK_$*) \
	  --Mdir $(@D) -o Vabt_tb $(TB_RTL) $(TB_SVA) $(TB_SRCS) $(TB_DIR)/abt_tb_dpi.c \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	+@opt=$(VL_OPT); \
	if [ -n "$(VL_CACHE_FROM)" ] && ! cat $(@D)/*.h | cmp -s - <(cat $(VL_CACHE_FROM)/tb/$*/*.h 2>/dev/null); then \
	  opt=-Og; echo "headers differ from $(VL_CACHE_FROM)/tb/$*, compiled at -Og" >> $(@D)/build.log; \
	fi; \
	$(VL_MAKE) OPT_FAST=$$opt -C $(@D) -f Vabt_tb.mk Vabt_tb >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# The nog and min builds run only a few short tests, so their models are
# compiled at -Og, which takes a fifth less CPU than -O1 and runs a quarter
# slower
$(BUILD)/tb/nog/Vabt_tb $(BUILD)/tb/min/Vabt_tb: VL_OPT = -Og

# Parallel test runs share a build, so the build itself is serialized
define tb_bin
.PHONY: tb-bin-$(1)
tb-bin-$(1):
	@mkdir -p $(BUILD)/tb
	@flock $(BUILD)/tb/$(1).lock $(MAKE) --no-print-directory -s $(BUILD)/tb/$(1)/Vabt_tb
endef
$(foreach b,$(TB_BUILDS),$(eval $(call tb_bin,$(b))))

# name, build, seed
define tb_test
TOP_TESTS += tb-$(1)
.PHONY: tb-$(1) bin-tb-$(1)
bin-tb-$(1): tb-bin-$(2)
tb-$(1): tb-bin-$(2)
	@mkdir -p $(BUILD)/tb/logs
	$(call cov_clear,tb-$(1))
	@set -o pipefail; $(BUILD)/tb/$(2)/Vabt_tb +TEST=$(1) +SEED=$(3) +verilator+seed+$(3) +verilator+rand+reset+2 +verilator+quiet +verilator+error+limit+100 \
	  $(call cov_file,tb-$(1)) $(TB_RUN_ARGS) 2>&1 | tee $(BUILD)/tb/logs/$(1).log
endef

$(eval $(call tb_test,smoke,default,1))
$(eval $(call tb_test,smoke_nog,nog,2))
$(eval $(call tb_test,smoke_nolink,nolink,3))
$(eval $(call tb_test,smoke_min,min,4))
$(eval $(call tb_test,hit_latency,default,5))
$(eval $(call tb_test,random_single,default,6))
$(eval $(call tb_test,random_nested,default,7))
$(eval $(call tb_test,random_resets,default,8))
$(eval $(call tb_test,random_single_s2,default,108))
$(eval $(call tb_test,random_nested_s2,default,109))
$(eval $(call tb_test,random_nested_s3,default,110))
$(eval $(call tb_test,reset_idle,default,111))
$(eval $(call tb_test,same_slice_back_to_back,default,112))
$(eval $(call tb_test,lookup_in_fill_cycle,default,113))
$(eval $(call tb_test,random_short_nog,nog,9))
$(eval $(call tb_test,random_short_nolink,nolink,10))
$(eval $(call tb_test,random_short_min,min,11))
$(eval $(call tb_test,two_vmids_one_gva,default,12))
$(eval $(call tb_test,gstage_fault_on_vs_pte,default,13))
$(eval $(call tb_test,pte_checks,default,14))
$(eval $(call tb_test,gpa_high_bits,default,15))
$(eval $(call tb_test,axi_error_each_stage,default,16))
$(eval $(call tb_test,walk_slot_starvation,default,17))
$(eval $(call tb_test,inval_on_leaf_return,default,18))
$(eval $(call tb_test,tag_exhaustion,default,19))
$(eval $(call tb_test,cold_nested_reads,default,20))
$(eval $(call tb_test,warm_nested_miss,default,21))
$(eval $(call tb_test,shootdown_bound_full_load,default,22))
$(eval $(call tb_test,shootdown_bound_nolink,nolink,23))
$(eval $(call tb_test,flush_on_back_to_back_lookups,default,24))
$(eval $(call tb_test,resolve_during_retire,default,25))
$(eval $(call tb_test,gstage_remap_gvma,default,26))
$(eval $(call tb_test,split_superpage_va_fence,default,27))
$(eval $(call tb_test,gpa_bits_49_48,default,28))
$(eval $(call tb_test,fence_storm_restart_limit,default,29))
$(eval $(call tb_test,coalesce_same_page,default,30))
$(eval $(call tb_test,bare_combinations,default,31))
$(eval $(call tb_test,bare_combinations_nog,nog,32))
$(eval $(call tb_test,page_sizes,default,33))
$(eval $(call tb_test,reserved_encodings,default,34))
$(eval $(call tb_test,ctxw_ordering,default,35))
$(eval $(call tb_test,reset_in_traffic,default,36))
$(eval $(call tb_test,reset_one_cycle,default,37))
$(eval $(call tb_test,reset_first_cycle_access,default,38))
$(eval $(call tb_test,reset_first_cycle_access_nolink,nolink,39))
$(eval $(call tb_test,reset_block_only,default,40))
$(eval $(call tb_test,link_crossing,default,41))
$(eval $(call tb_test,link_remote_reset,default,42))
$(eval $(call tb_test,reg_reset_values,default,43))
$(eval $(call tb_test,reg_reset_values_nog,nog,44))
$(eval $(call tb_test,reg_reset_values_nolink,nolink,45))
$(eval $(call tb_test,reg_reset_values_min,min,46))
$(eval $(call tb_test,reg_access_rules,default,47))
$(eval $(call tb_test,reg_w1c_irq,default,48))
$(eval $(call tb_test,reg_w1c_irq_nolink,nolink,49))
$(eval $(call tb_test,reg_fault_records,default,50))
$(eval $(call tb_test,reg_header,default,51))
$(eval $(call tb_test,global_under_load,default,52))
$(eval $(call tb_test,global_under_load_nolink,nolink,53))
$(eval $(call tb_test,global_queue_full,default,54))
$(eval $(call tb_test,attach_on_context_free,default,301))
$(eval $(call tb_test,split_in_scope_cycle,default,302))
$(eval $(call tb_test,response_slot_contention,default,303))
$(eval $(call tb_test,protected_walk_holdoff,default,304))
$(eval $(call tb_test,reset_during_sync,default,305))
$(eval $(call tb_test,reset_outputs_low,default,306))
$(eval $(call tb_test,reset_outputs_low_nolink,nolink,307))
$(eval $(call tb_test,reg_w1c_set_wins,default,308))
$(eval $(call tb_test,reg_done_count,default,309))
$(eval $(call tb_test,reg_done_count_nolink,nolink,310))
$(eval $(call tb_test,reg_channel_order,default,311))
$(eval $(call tb_test,way_hits_every_slice,default,401))
$(eval $(call tb_test,gstage_implicit_no_read,default,402))
$(eval $(call tb_test,fault_count_clear_cycle,default,403))
$(eval $(call tb_test,link_restart_corners,default,404))
$(eval $(call tb_test,split_scope_cycle_sweep,default,405))
$(eval $(call tb_test,l1_broadcast_fields,default,501))
$(eval $(call tb_test,fill_compare_backlog,default,502))
$(eval $(call tb_test,scrub_sweep_idle,default,601))
$(eval $(call tb_test,scrub_sweep_urgent,default,602))
$(eval $(call tb_test,alloc_at_fence_start,default,701))
$(eval $(call tb_test,waiting_miss_after_asid_fence,default,701))
$(eval $(call tb_test,link_ack_against_sync,default,702))
$(eval $(call tb_test,link_staggered_resets,default,703))
$(eval $(call tb_test,hit_at_engine_start,default,801))
$(eval $(call tb_test,hit_at_engine_start_remote,default,803))
$(eval $(call tb_test,hit_at_engine_start_stage,default,804))
$(eval $(call tb_test,hit_at_engine_start_global,default,805))
$(eval $(call tb_test,random_remote_resets,default,802))
$(eval $(call tb_test,probe_behind_fill,default,901))
$(eval $(call tb_test,tag_wait_slow_memory,default,1001))
$(eval $(call tb_test,tag_wait_slow_memory_min,min,1002))
$(eval $(call tb_test,release_under_quick_walks,default,1001))

.PHONY: tb-all
tb-all: $(filter tb-%,$(TOP_TESTS))
