# =============================================================================
# Makefile : lint, test and elaboration of Hobart-EP
# =============================================================================

TOP      := hep_top
FILELIST := rtl/hep.f
SVA_LIST := rtl/hep_sva.f
BUILDS   := default lite
JOBS     ?= $(shell nproc)
TESTS    ?=
TEST_DIRS ?=
BUILD    ?= build

export HEP_BUILD := $(BUILD)

PARAMS_default := ACL_EN=1 PAGE_1G_EN=1
PARAMS_lite    := ACL_EN=0 PAGE_1G_EN=0

SDC         := syn/constraints.sdc
SYNTH_PATHS := python3 syn/synth_paths.py
PNR_REPORT  := python3 syn/pnr_report.py

# Units laid out one at a time (syn/config.mk gives their sizes)
PNR_UNITS   := parser cfg_space mmio stats tlp_rx tlp_tx dma_rx acl irq classify port cpl_tracker xlate flow_table queue_mgr dma_tx

include tools/tools.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: all lint test elab synth pnr equiv gate gate-test gate-reset model random clean \
        check-filelist tool-versions

all: lint test elab

check-filelist:
	@test -f $(FILELIST) || { echo "$(FILELIST) missing"; exit 1; }

# -----------------------------------------------------------------------------
# Lint of each shipped build and each reduced unit, with bound checkers
# -----------------------------------------------------------------------------

LINT_LISTS = $(addprefix -f ,$(FILELIST) $(wildcard $(SVA_LIST)))

# Units laid out at a reduced size are linted alone at the parameters of their
# unit_params_* rows in syn/config.mk (lint-unit-acl for hep_acl)
REDUCED_UNITS := $(shell sed -n 's/^unit_params_\([a-z0-9_]*\) *[:?]*=.*/\1/p' syn/config.mk)
unit_params    = $(shell sed -n 's/^unit_params_$(1) *[:?]*= *//p' syn/config.mk | \
                   awk '{ for (i = 1; i < NF; i += 2) print $$i "=" $$(i + 1) }')
lint_top       = $(if $(filter unit-%,$(1)),hep_$(1:unit-%=%),$(TOP))
lint_params    = $(if $(filter unit-%,$(1)),$(call unit_params,$(1:unit-%=%)),$(PARAMS_$(1)))
lint_defines   = $(if $(filter unit-%,$(1)),+define+HEP_UNIT_LINT)

lint: $(BUILDS:%=lint-%) $(REDUCED_UNITS:%=lint-unit-%)

lint-%: check-filelist
	@command -v verilator >/dev/null && command -v slang >/dev/null || \
	  { echo "lint needs verilator and slang"; exit 127; }
	@mkdir -p $(BUILD)/lint/$*
	verilator --lint-only -Wall --top-module $(call lint_top,$*) $(addprefix -G,$(call lint_params,$*)) $(call lint_defines,$*) \
	  --Mdir $(BUILD)/lint/$* rtl/lint_waivers.vlt $(LINT_LISTS)
	slang --top $(call lint_top,$*) $(addprefix -G,$(call lint_params,$*)) -Wextra -Werror --error-limit 0 \
	  -f rtl/lint_waivers_slang.f $(LINT_LISTS)

# -----------------------------------------------------------------------------
# Simulation tests, elaboration, synthesis and protocol models
# -----------------------------------------------------------------------------

test:
	dv/run_tests.sh -j $(JOBS) $(if $(TESTS),-k '$(TESTS)') $(TEST_DIRS)

elab: check-filelist
	@status=0; for build in $(BUILDS); do \
	  $(ELAB) $$build $(TOP) $(FILELIST) $(PARAMS_$$build) || status=1; done; exit $$status

synth: $(BUILDS:%=synth-%)

# Layout of each unit, outside CI. Every unit is run, and the target fails at
# the end if any of them failed.
pnr:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; done; \
	  test -z "$$failed" || { echo "layouts that failed:$$failed"; exit 1; }

# Equivalence of each laid-out unit with its RTL, outside CI, run the same way
equiv:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || failed="$$failed $$unit"; done; \
	  test -z "$$failed" || { echo "proofs that failed:$$failed"; exit 1; }

# One top-level test and the reset check on the default netlist, outside CI
gate: gate-test gate-reset

model:
	@test -d dv/murphi || { echo "dv/murphi missing"; exit 1; }
	$(MAKE) -C dv/murphi

# Further seeds of the random top-level regression, outside CI
SEEDS     ?= 20
SEED_BASE ?= 1000
RANDOM_PLUSARGS ?=

random:
	@mkdir -p $(BUILD)/random && cp dv/top/sim.f $(BUILD)/random/sim.f
	@seq $(SEED_BASE) $$(($(SEED_BASE) + $(SEEDS) - 1)) | awk '{ print "rand_" $$1, "tb_hep", $$1, \
	  "+TEST=random +WATCHDOG=4000000 $(RANDOM_PLUSARGS)" }' >$(BUILD)/random/tests.txt
	dv/run_tests.sh -j $(JOBS) $(BUILD)/random

clean:
	rm -rf $(BUILD)
