# =============================================================================
# coverage.mk : RTL line, branch and cover point coverage
# =============================================================================

COV_DIR        := $(BUILD)/cov
COV_TB_DIR     := $(COV_DIR)/tb
COV_LANES4_DIR := $(COV_DIR)/tb_lanes4
COV_LANES4     := main_4k
COV_REPORT_DIR := $(COV_DIR)/report
COV_VFLAGS      = $(TB_VFLAGS) --coverage-line
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90

.PHONY: coverage

# The case run's status is kept until the report is out, so a failing case
# still shows the figures and then fails the target. The 4-lane build adds
# its cover points only.
coverage:
	@rm -rf $(COV_REPORT_DIR) $(COV_TB_DIR)/cases $(COV_TB_DIR)/results.txt $(COV_LANES4_DIR)/cases
	@$(MAKE) --no-print-directory test-top TB_DIR=$(COV_TB_DIR) TB_VFLAGS="$(COV_VFLAGS)" TB_ONLY=; \
	cases=$$?; \
	$(MAKE) --no-print-directory test-top LANES=4 TB_DIR=$(COV_LANES4_DIR) \
	  TB_VFLAGS="$(subst -GLANES=$(LANES),-GLANES=4,$(TB_VFLAGS))" TB_ONLY="$(COV_LANES4)" || cases=1; \
	python3 dv/coverage/coverage.py \
	  --cases      $(TB_CASES) \
	  --case-dir   $(COV_TB_DIR)/cases \
	  --results    $(COV_TB_DIR)/results.txt \
	  --rtl-list   $(TB_RTL_F) \
	  --testplan   doc/testplan.rst \
	  --exclusions dv/coverage/exclusions.txt \
	  $(foreach c,$(COV_LANES4),--points $(COV_LANES4_DIR)/cases/$(c)/coverage.dat) \
	  --out        $(COV_REPORT_DIR) \
	  --line-min   $(COV_LINE_MIN) \
	  --branch-min $(COV_BRANCH_MIN); \
	report=$$?; \
	if [ $$cases -ne 0 ]; then echo "coverage: the case run failed"; fi; \
	[ $$cases -eq 0 ] && [ $$report -eq 0 ]
