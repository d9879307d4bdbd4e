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

# The script writes the netlist, cell counts and the timing reports, which
# syn/synth_paths.py reads.
SYNTH_SCRIPT = tools/synth.tcl

synth_args = top=$(1) filelist=$(2) out=$(3) sdc=$(SDC) threads=$(JOBS) \
  mem_max_bits=$(SYNTH_FLOP_ARRAY_MAX_BITS) defines=HEP_MACROS \
  'libs=$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' 'dont_use=$(SYNTH_DONT_USE)' \
  'params=$(4)'

synth-%: check-filelist
	@command -v $(SYNTH) >/dev/null || { echo "$(SYNTH) not found"; exit 127; }
	@mkdir -p $(BUILD)/synth/$*
	$(SYNTH) $(SYNTH_SCRIPT) $(call synth_args,$(TOP),$(FILELIST),$(BUILD)/synth/$*,$(PARAMS_$*)) \
	  > $(BUILD)/synth/$*/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/$*/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-04[0-2]\]' $(BUILD)/synth/$*/synth.log || true
	$(SYNTH_PATHS) $(BUILD)/synth/$*

# One unit of the default build alone (make synth-unit-xlate for hep_xlate).
# Its ports take the SDC's budgets between units, which leave a share of the
# cycle to the wires between unit outlines and to clock uncertainty.
synth-unit-%: check-filelist
	@command -v $(SYNTH) >/dev/null || { echo "$(SYNTH) not found"; exit 127; }
	@mkdir -p $(BUILD)/synth/unit_$*
	$(SYNTH) $(SYNTH_SCRIPT) $(call synth_args,hep_$*,$(FILELIST),$(BUILD)/synth/unit_$*,) \
	  > $(BUILD)/synth/unit_$*/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/unit_$*/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-04[0-2]\]' $(BUILD)/synth/unit_$*/synth.log || true
	$(SYNTH_PATHS) $(BUILD)/synth/unit_$*

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------

tool-versions:
	@for tool in poppy $(SYNTH) $(PNR) $(EQCHECK); do \
	  printf '%-8s ' $$tool; $$tool --version 2>&1 | head -n 1; done

# -----------------------------------------------------------------------------
# Layout of one unit under the OpenROAD flow
# -----------------------------------------------------------------------------

# gatesyn runs under the flow's own variables (--orfs) through the flow's
# run-yosys target, so the unit, its parameters, libraries and corners come
# from syn/config.mk alone. laypnr then takes that netlist through the stock
# flow in place of openroad.
PNR_WORK     = $(abspath $(BUILD))/pnr/$(1)
PNR_NETLIST  = $(call PNR_WORK,$(1))/netlist/hep_$(1).v
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath syn/config.mk) HEP_UNIT=$(1) \
                 WORK_HOME=$(call PNR_WORK,$(1)) NUM_CORES=$(JOBS) PNR_TOOL=$(PNR) \
                 $(PNR_OPTIONS_$(1))

# The queue manager's balanced tree reaches its registers about 510 ps after
# the clock port, which leaves its combinational TLP TX request outputs too
# little of their 889 ps budget. laypnr may skew its tree by up to 300 ps
# where a data path gains from it, and hold repair pads what that costs.
PNR_OPTIONS_queue_mgr = CTS_ARGS='-useful_skew 300'

# TX DMA's tree reaches the registers behind its queue manager holds about
# 365 ps after the clock port, which left those outputs 3.8 ps short of
# their budget with a balanced tree. The same skew bound applies.
PNR_OPTIONS_dma_tx = CTS_ARGS='-useful_skew 300'

pnr-%:
	@command -v $(SYNTH) >/dev/null && command -v $(PNR) >/dev/null || \
	  { echo "pnr needs $(SYNTH) and $(PNR)"; exit 127; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }
	@rm -rf $(call PNR_WORK,$*) && mkdir -p $(dir $(call PNR_NETLIST,$*)) \
	  $(call PNR_WORK,$*)/results/asap7/hep_$*/base $(call PNR_WORK,$*)/reports/asap7/hep_$*/base
	$(call PNR_FLOW,$*) run-yosys YOSYS_EXE=$$(command -v $(SYNTH)) \
	  RUN_YOSYS_ARGS='--orfs -o $(call PNR_NETLIST,$*)' \
	  > $(call PNR_WORK,$*)/synth.log 2>&1 || { tail -n 20 $(call PNR_WORK,$*)/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-04[0-2]\]' $(call PNR_WORK,$*)/synth.log || true
	$(call PNR_FLOW,$*) OPENROAD_EXE=$$(command -v $(PNR)) \
	  SYNTH_NETLIST_FILES=$(call PNR_NETLIST,$*) \
	  > $(call PNR_WORK,$*)/flow.log 2>&1 || { tail -n 30 $(call PNR_WORK,$*)/flow.log; exit 1; }
	$(PNR_REPORT) $(call PNR_WORK,$*)

# -----------------------------------------------------------------------------
# Equivalence of a laid-out unit with its RTL
# -----------------------------------------------------------------------------

# make equiv-parser proves the final netlist of make pnr-parser against the
# RTL of the present tree. Only exit 0 of eqcheck passes.
EQUIV        := tools/equiv.sh
EQUIV_WORK    = $(abspath $(BUILD))/equiv/$(1)
EQUIV_BUDGET ?= 3600

equiv-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }
	$(EQUIV) $* $(call PNR_WORK,$*) $(call EQUIV_WORK,$*) $(JOBS) $(EQUIV_BUDGET)

# -----------------------------------------------------------------------------
# Gate-level simulation of the synthesized top
# -----------------------------------------------------------------------------

# The netlist of GATE_BUILD runs from x with the cell models of the kit and
# the project's macro models. It is synthesized again when an RTL file is newer.
GATE_SIM     := tools/gate.sh
GATE_BUILD   ?= default
GATE_NETLIST  = $(BUILD)/synth/$(GATE_BUILD)/hep_top.v
GATE_TEST    ?= enum_basic
GATE_OPTIONS  = $(addprefix -G,$(PARAMS_$(GATE_BUILD))) \
                $(addprefix +define+HEP_NETLIST_,$(PARAMS_$(GATE_BUILD)))
GATE_RESET_CYCLES ?= 16
GATE_CHECK_CYCLES ?= 256

$(BUILD)/synth/%/hep_top.v: $(shell find rtl -type f)
	$(MAKE) --no-print-directory synth-$* BUILD=$(BUILD)

# One test of dv/top, with the seed and options of its line in tests.txt
gate-test: $(GATE_NETLIST)
	@set -- $$(awk '$$1 == "$(GATE_TEST)"' dv/top/tests.txt); \
	  test $$# -ge 3 || { echo "$(GATE_TEST) not in dv/top/tests.txt"; exit 1; }; \
	  test "$$4" != xfail || { echo "$(GATE_TEST) is a known failure"; exit 1; }; \
	  name=$$1 top=$$2 seed=$$3; shift 3; \
	  echo "$(GATE_SIM) $(GATE_NETLIST) $(BUILD)/gate/$$name $$top $$seed $$* $(GATE_OPTIONS)"; \
	  $(GATE_SIM) $(GATE_NETLIST) $(BUILD)/gate/$$name $$top $$seed $$* $(GATE_OPTIONS)

# Control outputs of hep_top after a reset from x
gate-reset: $(GATE_NETLIST)
	$(GATE_SIM) $(GATE_NETLIST) $(BUILD)/gate/reset tb_gate_reset 1 \
	  +RESET_CYCLES=$(GATE_RESET_CYCLES) +CHECK_CYCLES=$(GATE_CHECK_CYCLES) $(GATE_OPTIONS)
