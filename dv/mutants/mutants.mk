# =============================================================================
# mutants.mk : mutation check of the unit testbenches
# =============================================================================

MUTANTS_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MUTANTS_WORK  ?= $(abspath $(or $(BUILD),build))/mutants

# Rows of any other test are pending. The top-level test joins once it passes.
MUTANTS_TESTS ?= unit-timing unit-outbuf unit-sova unit-sova-ref test-top

.PHONY: mutants
mutants:
	MUTANTS_WORK=$(MUTANTS_WORK) $(MUTANTS_DIR)/run.sh $(MUTANTS_TESTS)
