# Line, branch and cover-point coverage, taken from one pass of every test on
# coverage builds. The pass gives the same verdicts as make test.
COV_DIR := $(BUILD)/cov
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_DATS = $(foreach run,$(COV_RUNS) $(TOP_TESTS),$(COV_DIR)/dat/$(run).dat)

.PHONY: test-cov coverage-report coverage-ci

test-cov:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs $(COV_DIR)/results.txt
	@$(MAKE) --no-print-directory test BUILD=$(COV_DIR) COVERAGE=1

COV_REPORT = python3 dv/coverage/report.py --exclude $(COV_EXCLUDE) --results $(COV_DIR)/results.txt \
  --merged $(COV_DIR)/merged.dat --annotate $(COV_DIR)/annotate $(COV_DATS)

coverage-report:
	@$(COV_REPORT)

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test-cov || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# CI reads the data of its test pass. Coverage under target fails, and so
# does a report that cannot run.
coverage-ci: coverage-report
