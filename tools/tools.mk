# =============================================================================
# tools.mk : commands of the simulator, synthesis, layout and equivalence tools
# =============================================================================
#
# Included by the top Makefile, which sets TOP, FILELIST, BUILDS, PARAMS_<build>
# and JOBS before any recipe runs.

SIM     := tools/sim.sh
ELAB    := tools/elab.sh
SYNTH   := gatesyn
PNR     := laypnr
EQCHECK := eqcheck

# -----------------------------------------------------------------------------
# Synthesis of each build at the slow corner
# -----------------------------------------------------------------------------

ASAP7_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS  = $(addprefix $(ASAP7_LIB_DIR)/, \
                     asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                     asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                     asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                     asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                     asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fake*.lib))
SYNTH_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Some arrays are flops on purpose: the translation unit's walk cache and pin
# table are searched whole in one cycle, the flow table's occupancy bits are
# part of its specification, and the instance map's written flags clear at
# once. The largest of them, the occupancy bits, has 16,384 bits, so flop
# arrays up to that size are allowed. Larger arrays still stop the run.
SYNTH_FLOP_ARRAY_MAX_BITS = 16384

# The first library sets the time unit, so the macros come last
synth-%: check-filelist
	@command -v $(SYNTH) >/dev/null || { echo "$(SYNTH) not found"; exit 127; }
	@mkdir -p $(BUILD)/synth/$*
	$(SYNTH) --top $(TOP) \
	  $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  --sdc syn/constraints.sdc --reset rst_n --same-polarity --threads $(JOBS) \
	  --mem-max-bits $(SYNTH_FLOP_ARRAY_MAX_BITS) \
	  -D HEP_MACROS $(addprefix -G ,$(PARAMS_$*)) -f $(FILELIST) \
	  --stat $(BUILD)/synth/$*/stat.txt -o $(BUILD)/synth/$*/$(TOP).v \
	  > $(BUILD)/synth/$*/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/$*/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-04[0-2]\]' $(BUILD)/synth/$*/synth.log || true

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------

tool-versions:
	@for tool in poppy $(SYNTH) $(PNR) $(EQCHECK); do \
	  printf '%-8s ' $$tool; $$tool --version 2>&1 | head -n 1; done
