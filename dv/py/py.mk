# =============================================================================
# py.mk : self-check of the channel model and training
# =============================================================================

TESTS += test-py

.PHONY: test-py
test-py:
	mkdir -p $(BUILD)/py
	cd $(BUILD)/py && python3 $(CURDIR)/dv/py/selfcheck.py
