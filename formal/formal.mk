# SymbiYosys proofs, one folder each under formal/
FORMAL_JOBS := $(sort $(wildcard formal/*/*.sby))

formal:
	@mkdir -p $(BUILD)/formal
	@status=0; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  if sby -f -d $(BUILD)/formal/$$name $$job >$(BUILD)/formal/$$name.log 2>&1 && \
	     grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; then \
	    echo "formal $$name: PASS"; \
	  else \
	    echo "formal $$name: FAIL (see $(BUILD)/formal/$$name.log)"; status=1; \
	  fi; \
	done; \
	[ -n "$(FORMAL_JOBS)" ] || { echo "formal: no proof found"; status=1; }; \
	exit $$status
