# BER of the bit-true model against the floating-point model on generated blocks
BER_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
BER_DIR ?= build/ber

TESTS += ber-short

.PHONY: ber ber-short ber-qam test-ber-short

# full sweep, outside CI
ber:
	@mkdir -p $(BER_DIR)
	python3 dv/ber/ber.py --mode full --jobs $(BER_JOBS) --out $(BER_DIR)

# 16-QAM point, outside CI
ber-qam:
	@mkdir -p $(BER_DIR)/qam
	python3 dv/ber/ber.py --mode qam --jobs $(BER_JOBS) --out $(BER_DIR)/qam

ber-short:
	@mkdir -p $(BER_DIR)/short
	python3 dv/ber/ber.py --mode short --jobs $(BER_JOBS) --out $(BER_DIR)/short

test-ber-short: ber-short
	@echo "TEST PASSED"
