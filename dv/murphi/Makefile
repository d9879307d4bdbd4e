# =============================================================================
# Makefile   Murphi protocol models and counterexample replays
# =============================================================================

TOP      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SRC      := $(TOP)/dv/murphi
BUILD    ?= $(TOP)/build/murphi
RUMUR    ?= rumur
CC       ?= cc
CFLAGS   := -O2 -mcx16 -pthread
TIMEOUT  ?= 300

MODELS   := hep_xlate_protocol hep_flow_pipeline

# -----------------------------------------------------------------------------
# Replays
# -----------------------------------------------------------------------------
# Each replay turns one protocol choice of a model back to false and must
# reproduce the named error.

REPLAYS  := xlate_publish_after_hit \
            xlate_walk_cache_kept \
            xlate_no_read_snapshot \
            xlate_no_tag_inherit \
            xlate_uncovered_full_fill \
            xlate_restart_all_walks \
            flow_sweep_split_by_command \
            flow_entry_gen_at_write \
            flow_move_copies_stale

xlate_publish_after_hit_MODEL     := hep_xlate_protocol
xlate_publish_after_hit_FLIP      := PUBLISH_AT_HIT
xlate_publish_after_hit_ERROR     := DMA under a translation after its invalidation record

xlate_walk_cache_kept_MODEL       := hep_xlate_protocol
xlate_walk_cache_kept_FLIP        := WALK_CACHE_KILL
xlate_walk_cache_kept_ERROR       := DMA under a translation after its invalidation record

xlate_no_read_snapshot_MODEL      := hep_xlate_protocol
xlate_no_read_snapshot_FLIP       := TAG_SNAPSHOT TAG_INHERIT
xlate_no_read_snapshot_ERROR      := completion data consumed after its invalidation record

xlate_no_tag_inherit_MODEL        := hep_xlate_protocol
xlate_no_tag_inherit_FLIP         := TAG_INHERIT
xlate_no_tag_inherit_ERROR        := completion data consumed after its invalidation record

xlate_uncovered_full_fill_MODEL   := hep_xlate_protocol
xlate_uncovered_full_fill_FLIP    := UNCOVERED_FILL_SMALL
xlate_uncovered_full_fill_ERROR   := DMA under a translation after its invalidation record

xlate_restart_all_walks_MODEL     := hep_xlate_protocol
xlate_restart_all_walks_FLIP      := RESTART_ONLY_COVERED
xlate_restart_all_walks_ERROR     := walk restarted by commands outside its page

flow_sweep_split_by_command_MODEL := hep_flow_pipeline
flow_sweep_split_by_command_FLIP  := SWEEP_BETWEEN_COMMANDS
flow_sweep_split_by_command_ERROR := present key visible in every cycle

flow_entry_gen_at_write_MODEL     := hep_flow_pipeline
flow_entry_gen_at_write_FLIP      := ENTRY_GEN_FROM_STAMP
flow_entry_gen_at_write_ERROR     := absent key invisible in every cycle

flow_move_copies_stale_MODEL      := hep_flow_pipeline
flow_move_copies_stale_FLIP       := MOVE_DROPS_STALE
flow_move_copies_stale_ERROR      := absent key invisible in every cycle

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

.PHONY: all check replay tool $(MODELS:%=run-%) $(REPLAYS:%=replay-%)
.SECONDEXPANSION:

all: check replay

check: $(MODELS:%=run-%)

replay: $(REPLAYS:%=replay-%)

tool:
	@command -v $(RUMUR) >/dev/null || \
	  { echo "rumur not found; install the Debian package rumur"; exit 1; }

$(BUILD):
	mkdir -p $@

# Models
$(BUILD)/%.c: $(SRC)/%.m | tool $(BUILD)
	$(RUMUR) --quiet $< --output $@

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) $< -o $@

$(MODELS:%=run-%): run-%: $(BUILD)/%.bin
	@log=$(BUILD)/$*.log; start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then \
	  echo "$*: FAIL, no result within $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $$log \
	   || ! grep -q 'State Space Explored' $$log; then \
	  echo "$*: FAIL, see $$log"; exit 1; fi; \
	states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $$log); \
	echo "$*: pass, $$states states, $$seconds s"

# Replays are checked single-threaded, so each trace is a shortest one.
$(BUILD)/replay_%.m: $(SRC)/$$($$*_MODEL).m | $(BUILD)
	cp $< $@
	for name in $($*_FLIP); do \
	  sed -i "s/^\(  $$name *: \)true;/\1false;/" $@; \
	  grep -q "^  $$name *: false;" $@ || \
	    { echo "replay $*: could not set $$name"; rm -f $@; exit 1; }; \
	done

$(BUILD)/replay_%.c: $(BUILD)/replay_%.m | tool
	$(RUMUR) --quiet --threads 1 $< --output $@

$(REPLAYS:%=replay-%): replay-%: $(BUILD)/replay_%.bin
	@log=$(BUILD)/replay_$*.log; \
	timeout $(TIMEOUT) $< > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 124 ]; then \
	  echo "replay $*: FAIL, no result within $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 1 ] || ! grep -A2 'error trace for the error' $$log \
	     | grep -qF '$($*_ERROR)'; then \
	  echo "replay $*: FAIL, expected \"$($*_ERROR)\", see $$log"; exit 1; fi; \
	steps=$$(grep -c '^Rule .* fired\.$$' $$log); \
	echo "replay $*: reproduced in $$steps steps"

.PRECIOUS: $(BUILD)/%.c $(BUILD)/%.bin $(BUILD)/replay_%.m $(BUILD)/replay_%.c
