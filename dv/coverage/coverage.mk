# =============================================================================
# coverage.mk : line, branch and plan coverage in Verilator
# =============================================================================

COVERAGE_DIRS    = $(sort $(dir $(wildcard dv/unit/*/tests.txt))) dv/top/
COVERAGE_TIMEOUT ?= 1800

.PHONY: coverage

coverage: check-filelist
	@command -v verilator >/dev/null && command -v verilator_coverage >/dev/null || \
	  { echo "coverage needs verilator and verilator_coverage"; exit 127; }
	python3 dv/coverage/coverage.py -j $(JOBS) --timeout $(COVERAGE_TIMEOUT) \
	  --out $(BUILD)/coverage $(or $(TEST_DIRS),$(COVERAGE_DIRS))
