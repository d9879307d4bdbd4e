# =============================================================================
# formal.mk : SymbiYosys proofs of the unit properties
# =============================================================================
#
# Included by the top Makefile. Each proof is dv/formal/NAME.sby, run in
# build/formal/NAME. FORMAL_XFAIL lists known failures, which must end in a
# counterexample, and their reasons are given in the formal datasheet.

FORMAL_PROOFS := fifo_flop fifo_ram \
                 stats_exact_idle stats_exact_reset stats_fresh \
                 cpl_tracker_tags acl_commit
FORMAL_XFAIL  := stats_exact_reset stats_fresh

FORMAL_EXPECT = $(if $(filter $(1),$(FORMAL_XFAIL)),xfail,pass)

.PHONY: formal $(FORMAL_PROOFS:%=formal-%)

formal:
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  case " $(FORMAL_XFAIL) " in *" $$proof "*) expect=xfail ;; *) expect=pass ;; esac; \
	  dv/formal/run_proof.sh $$proof $$expect >/dev/null || status=1; done; \
	echo; cat $(FORMAL_PROOFS:%=build/formal/%.result); exit $$status

$(FORMAL_PROOFS:%=formal-%): formal-%:
	dv/formal/run_proof.sh $* $(call FORMAL_EXPECT,$*)
