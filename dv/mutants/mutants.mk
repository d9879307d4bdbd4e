# =============================================================================
# mutants.mk : mutation check of the unit tests
# =============================================================================

.PHONY: mutants mutants-draw

# A mutant that stalls TX DMA is caught by the unit bench's cycle watchdog of
# 3,000,000 cycles, which takes longer than the simulator's default 300 s of
# wall time, so mutant runs get more
MUTANT_SIM_TIMEOUT ?= 1200

# An equivalence proof of a mutant splits its unit top into thousands of
# partitions, which took minutes on a loaded machine, so proofs get more time
MUTANT_EQY_TIMEOUT ?= 2400

mutants:
	@command -v slang >/dev/null && command -v eqy >/dev/null || { echo "mutants need slang and eqy"; exit 127; }
	HEP_SIM_TIMEOUT=$(MUTANT_SIM_TIMEOUT) HEP_EQY_TIMEOUT=$(MUTANT_EQY_TIMEOUT) python3 dv/mutants/run.py -j $(JOBS)

mutants-draw:
	python3 dv/mutants/draw.py
