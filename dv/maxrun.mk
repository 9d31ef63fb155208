# =============================================================================
# maxrun.mk : slips over maximum-run reads, outside CI
# =============================================================================

MAXRUN_SETS := maxrun_236 maxrun_300

.PHONY: test-maxrun test-maxrun-300 maxrun-run

test-maxrun:
	@$(MAKE) --no-print-directory maxrun-run TGT_SET=maxrun_236

test-maxrun-300:
	@$(MAKE) --no-print-directory maxrun-run TGT_SET=maxrun_300

# The cases of a set run as those of make test-targets do, in parallel on the
# job slots. Every slipped read is then listed with its case, its read, the
# last bit before its first break and its preset error. The target fails on
# any slip, whether or not the case is marked xfail, and a case whose log
# holds no slip count fails it too.
maxrun-run:
	@test -n "$(filter $(TGT_SET),$(MAXRUN_SETS))" || { echo "maxrun-run: no set $(TGT_SET)"; exit 1; }
	@status=0; $(MAKE) --no-print-directory tgt-run TGT_SET=$(TGT_SET) || status=1; \
	list=$(TGT_DIR)/$(TGT_SET)_slips.txt; reads=0; slipped=0; \
	{ \
	  for n in $(call tgt_names,$(TGT_SET)); do \
	    log=$(TGT_DIR)/$$n/run.log; \
	    count=$$(sed -n 's/.*TIMING slips [0-9]* in \([0-9]*\) reads.*/\1/p' $$log 2> /dev/null); \
	    total=$$(sed -n 's/.*TIMING locked [0-9]* of \([0-9]*\),.*/\1/p' $$log 2> /dev/null); \
	    if [ -z "$$count" ] || [ -z "$$total" ]; then \
	      echo "$$n: no slip count in its run log"; status=1; continue; \
	    fi; \
	    reads=$$((reads + total)); slipped=$$((slipped + count)); \
	    sed -n "s/.*TIMING slip in read \([0-9]*\) after bit \([0-9]*\), \(.*\)/$$n read \1 after bit \2, \3/p" $$log; \
	  done; \
	  echo "$(TGT_SET): $$slipped of $$reads reads slipped"; \
	} > $$list; \
	cat $$list; \
	[ $$status = 0 ] && [ $$slipped = 0 ] && [ $$reads -gt 0 ]
