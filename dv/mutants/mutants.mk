# =============================================================================
# mutants.mk : mutation check of the unit testbenches
# =============================================================================

MUTANTS_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MUTANTS_WORK  ?= $(abspath $(or $(BUILD),build))/mutants

# Rows of any other test are pending. Rows marked equiv are proved equivalent.
MUTANTS_TESTS ?= unit-timing unit-outbuf unit-sova unit-sova-ref test-top equiv
MUTANTS_ONLY  ?=

# Copies at a time, and jobs when run.sh runs on its own. Left empty, run.sh
# fits the copies to the free memory. Under make, the copies and their cases
# share the job slots of make.
MUTANTS_SLOTS ?=
MUTANTS_JOBS  ?=

.PHONY: mutants
mutants:
	+MUTANTS_WORK=$(MUTANTS_WORK) MUTANTS_ONLY="$(MUTANTS_ONLY)" MUTANTS_SLOTS=$(MUTANTS_SLOTS) \
	  MUTANTS_JOBS=$(MUTANTS_JOBS) $(MUTANTS_DIR)/run.sh $(MUTANTS_TESTS)
