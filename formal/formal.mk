# SymbiYosys proofs, one folder each under formal/. Every default task of a
# job runs, one after another. A failing job fails the target unless the
# README's known-issues table lists it as a failing proof.
FORMAL_JOBS := $(sort $(wildcard formal/*/*.sby))

formal:
	@mkdir -p $(BUILD)/formal
	@status=0; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  if timeout $${FORMAL_TIMEOUT:-2400} sby -f --sequential --prefix $(BUILD)/formal/$$name $$job >$(BUILD)/formal/$$name.log 2>&1 && \
	     ! grep -q "DONE (FAIL\|DONE (ERROR\|DONE (UNKNOWN\|DONE (TIMEOUT" $(BUILD)/formal/$$name.log && \
	     grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; then \
	    echo "formal $$name: PASS"; \
	  elif grep -q "^| failing proof | \`$$name\` |" README.md; then \
	    echo "formal $$name: FAIL, listed as a known issue (see $(BUILD)/formal/$$name.log)"; \
	  else \
	    echo "formal $$name: FAIL (see $(BUILD)/formal/$$name.log)"; status=1; \
	  fi; \
	done; \
	[ -n "$(FORMAL_JOBS)" ] || { echo "formal: no proof found"; status=1; }; \
	exit $$status
