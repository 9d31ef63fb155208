# =============================================================================
# py.mk : self-check of the channel model and training
# =============================================================================

TESTS += test-py

.PHONY: test-py
test-py:
	mkdir -p $(BUILD)/py
	cd $(BUILD)/py && python3 $(CURDIR)/dv/py/selfcheck.py

# The float model misses the lock target at the BER operating point. The
# check stays in and is expected to fail on exactly its two lock lines, so a
# crash or any other failing line still fails the target, and a pass shows
# that the known issue can be closed.
TESTS += test-acq

.PHONY: test-acq
test-acq:
	mkdir -p $(BUILD)/acq
	cd $(BUILD)/acq && { python3 $(CURDIR)/dv/py/acq_check.py > acq_check.log 2>&1; echo $$? > acq_check.rc; }; \
	cat acq_check.log; \
	fails=$$(grep -c '^FAIL' acq_check.log); \
	lock_fails=$$(grep -c '^FAIL  lock at [+-]1000 ppm' acq_check.log); \
	if [ "$$(cat acq_check.rc)" = 0 ]; then echo "XPASS test-acq: the lock target is met, close its known issue"; exit 1; \
	elif [ "$$(cat acq_check.rc)" = 1 ] && [ $$fails -eq 2 ] && [ $$lock_fails -eq 2 ]; then echo "XFAIL test-acq: lock target missed (known issue)"; \
	else echo "FAIL test-acq"; exit 1; fi

# Loss of the fixed-point detector against the floating-point detector, one
# quantization step at a time, on the records of the floating-point chain.
# A measurement outside CI, about 25 minutes: it prints the figures of the
# SOVA microarchitecture note, and fails only if a curve misses BER 1e-3.
LOSS_SNR     ?= 22.5:25.0:0.5
LOSS_RECORDS ?= 5

.PHONY: ber-detector
ber-detector:
	mkdir -p $(BUILD)/py
	cd dv/py && python3 detector_loss.py --snr $(LOSS_SNR) --records $(LOSS_RECORDS) \
	  > $(abspath $(BUILD))/py/detector_loss.txt; \
	status=$$?; cat $(abspath $(BUILD))/py/detector_loss.txt; exit $$status
