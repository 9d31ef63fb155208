# =============================================================================
# coverage.mk : RTL line, branch and cover point coverage
# =============================================================================

COV_LANES4     := main_4k
COV_LANES4_DIR := $(BUILD)/tb/p4_t$(TAPS)_d$(DEPTH)
COV_REPORT_DIR := $(BUILD)/cov/report
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90

.PHONY: coverage

# The report reads the case runs of make test: every case of the default
# build, and the cover points of the 4-lane main_4k case of make
# test-builds. A failing case still shows the figures and then fails the
# target.
coverage: run-test-top run-test-builds
	@rm -rf $(COV_REPORT_DIR)
	@cases=0; \
	if [ "$$(cat $(LOG_DIR)/test-top.rc)" != 0 ]; then \
	  echo "coverage: make test-top failed, log in $(LOG_DIR)/test-top.log"; cases=1; fi; \
	for c in $(COV_LANES4); do \
	  grep -q '^PASS' $(COV_LANES4_DIR)/cases/$$c/result 2> /dev/null || \
	    { echo "coverage: the 4-lane case $$c did not pass"; cases=1; }; \
	done; \
	python3 dv/coverage/coverage.py \
	  --cases      $(TB_CASES) \
	  --case-dir   $(TB_DIR)/cases \
	  --results    $(TB_DIR)/results.txt \
	  --rtl-list   $(TB_RTL_F) \
	  --testplan   doc/testplan.rst \
	  --exclusions dv/coverage/exclusions.txt \
	  $(foreach c,$(COV_LANES4),--points $(COV_LANES4_DIR)/cases/$(c)/coverage.dat) \
	  --out        $(COV_REPORT_DIR) \
	  --line-min   $(COV_LINE_MIN) \
	  --branch-min $(COV_BRANCH_MIN); \
	report=$$?; \
	[ $$cases -eq 0 ] && [ $$report -eq 0 ]
