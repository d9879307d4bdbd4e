# =============================================================================
# coverage.mk
# Line and branch coverage of the RTL in Verilator
# =============================================================================

# COVERAGE_XFAIL=1 also runs the xfail tests, for their cover points only
COVERAGE_XFAIL ?=

.PHONY: coverage

coverage: check-filelist
	python3 dv/coverage/coverage.py -j $(JOBS) --top $(TOP) --filelist $(FILELIST) \
	  --checkers $(SVA_LIST) $(foreach build,$(BUILDS),--design '$(PARAMS_$(build))') \
	  $(if $(COVERAGE_XFAIL),--xfail) $(TEST_DIRS)
