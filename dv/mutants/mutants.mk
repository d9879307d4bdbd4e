# =============================================================================
# mutants.mk : mutation check of the unit tests
# =============================================================================

.PHONY: mutants mutants-draw

mutants:
	@command -v slang >/dev/null && command -v eqy >/dev/null || { echo "mutants need slang and eqy"; exit 127; }
	python3 dv/mutants/run.py -j $(JOBS)

mutants-draw:
	python3 dv/mutants/draw.py
