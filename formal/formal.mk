# SymbiYosys proofs, one folder each under formal/. Every default task of every
# job runs as its own make target, so make -j runs them side by side. A task
# fails on anything but DONE (PASS), and a failing task fails the target
# unless the README's known-issues table lists its job as a failing proof.
# Each task has its own work prefix, because tasks of one job under one
# prefix share sby's status database, and two of them starting at once can
# fail to open it.
FORMAL_JOBS := $(sort $(wildcard formal/*/*.sby))
FORMAL_TIMEOUT ?= 2400

# job.task for each task that sby runs by default: the tasks in the default
# group, or every task where a job has no such group
FORMAL_TASKS := $(foreach job,$(FORMAL_JOBS),$(addprefix $(basename $(notdir $(job))).,\
  $(shell awk '/^\[/ { section = $$0; next } \
    section == "[tasks]" && NF && $$1 !~ /^\#/ { \
      split($$0, part, ":"); n = split(part[1], names, " "); \
      for (i = 1; i <= n; i++) { all[++count] = names[i]; if (part[2] ~ /(^|[ \t])default([ \t]|$$)/) marked[++chosen] = names[i] } } \
    END { if (chosen) for (i = 1; i <= chosen; i++) print marked[i]; else for (i = 1; i <= count; i++) print all[i] }' $(job))))

# Tasks outside the default group, run by hand as make formal-<job>.<task>
FORMAL_EXTRA := nostale.walks2 nostale.bmc2 nostale.cover2 nostale_tags.bmc \
  xlink.safety xlink.progress xlink.full xlink.cover

# The longest task starts first, so that it does not run alone at the end
FORMAL_FIRST := xlink.both
FORMAL_ORDER := $(filter $(FORMAL_FIRST),$(FORMAL_TASKS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_TASKS))

.PHONY: formal $(FORMAL_TASKS:%=formal-%) $(FORMAL_EXTRA:%=formal-%)

formal:
	@[ -n "$(FORMAL_TASKS)" ] || { echo "formal: no proof found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(FORMAL_ORDER:%=formal-%)

$(FORMAL_TASKS:%=formal-%) $(FORMAL_EXTRA:%=formal-%): formal-%:
	@mkdir -p $(BUILD)/formal; job=$(basename $*); log=$(BUILD)/formal/$*.log; start=$$SECONDS; \
	timeout -k 30 $(FORMAL_TIMEOUT) sby -f --prefix $(BUILD)/formal/$* \
	  $(filter %/$(basename $*).sby,$(FORMAL_JOBS)) $(patsubst .%,%,$(suffix $*)) > $$log 2>&1; \
	code=$$?; took="$$((SECONDS - start)) s"; \
	if [ $$code -eq 0 ] && grep -q 'DONE (PASS' $$log && ! grep 'DONE (' $$log | grep -qv 'DONE (PASS'; then \
	  echo "formal $*: PASS, $$took"; \
	elif grep -q "^| failing proof | \`$$job\` |" README.md; then \
	  echo "formal $*: FAIL, listed as a known issue (see $$log)"; \
	else \
	  [ $$code -ne 124 ] || took="stopped at $(FORMAL_TIMEOUT) s"; \
	  echo "formal $*: FAIL, $$took (see $$log)"; exit 1; \
	fi
