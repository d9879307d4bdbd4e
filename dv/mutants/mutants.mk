# =============================================================================
# mutants.mk
# Mutation check of the unit tests
# =============================================================================

MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutants-draw

mutants:
	python3 dv/mutants/run.py -j $(MUTANT_JOBS)

mutants-draw:
	python3 dv/mutants/draw.py
