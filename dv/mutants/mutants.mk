# =============================================================================
# mutants.mk
# Mutation check of the unit tests
# =============================================================================

MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutants-draw mutants-eqy

mutants:
	python3 dv/mutants/run.py -j $(MUTANT_JOBS)

mutants-draw:
	python3 dv/mutants/draw.py

# Equivalence proofs of surviving mutants, outside CI (minutes each)
MUTANT_PROOFS = $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy)))

mutants-eqy:
	@status=0; for id in $(MUTANT_PROOFS); do dv/mutants/eqy.sh $$id || status=1; done; exit $$status
