# =============================================================================
# formal.mk : SymbiYosys proofs of the unit properties
# =============================================================================

# A proof in FORMAL_XFAIL must end in a counterexample. CI runs every proof
# but those in FORMAL_NOT_CI.
FORMAL_PROOFS := fifo_flop fifo_ram stats_reset stats_idle acl_commit \
                 cpl_tracker_own_bmc cpl_tracker_quarantine_bmc cpl_tracker_accept_bmc \
                 cpl_tracker_retire_bmc cpl_tracker_done_once_bmc cpl_tracker_done_sent_bmc \
                 cpl_tracker_own cpl_tracker_quarantine cpl_tracker_accept cpl_tracker_retire \
                 cpl_tracker_done_once cpl_tracker_done_sent inval_record_release inval_record_bound \
                 inval_record_bound_bmc queue_mgr_order queue_mgr_order_bmc queue_mgr_order_bound \
                 queue_mgr_order_send queue_mgr_order_xreq \
                 queue_mgr_pool queue_mgr_pool_bmc dma_tx_pool dma_tx_pool_bmc \
                 queue_mgr_event queue_mgr_event_bmc dma_rx_order_bmc irq_order irq_order_bmc
FORMAL_XFAIL  :=
FORMAL_NOT_CI := cpl_tracker_accept cpl_tracker_done_once cpl_tracker_own cpl_tracker_done_sent
FORMAL_RUN    ?= $(FORMAL_PROOFS)
FORMAL_FAULTS ?=

FORMAL_EXPECT = $(if $(filter $(1),$(FORMAL_XFAIL)),xfail,pass)

.PHONY: formal formal-ci formal-planted $(FORMAL_PROOFS:%=formal-%)

formal:
	@command -v sby >/dev/null && command -v yosys >/dev/null || { echo "formal needs sby and yosys"; exit 127; }
	@printf '%s\n' $(foreach proof,$(FORMAL_RUN),$(proof):$(call FORMAL_EXPECT,$(proof))) | \
	  xargs -P $(JOBS) -I{} sh -c 'entry={}; dv/formal/run_proof.sh $${entry%:*} $${entry#*:} >/dev/null'; \
	  status=$$?; echo; cat $(FORMAL_RUN:%=$(BUILD)/formal/%.result); exit $$status

formal-ci:
	$(if $(FORMAL_NOT_CI),@echo "formal: not run in CI: $(FORMAL_NOT_CI) (see the known issues)")
	@$(MAKE) --no-print-directory formal FORMAL_RUN='$(filter-out $(FORMAL_NOT_CI),$(FORMAL_PROOFS))'

$(FORMAL_PROOFS:%=formal-%): formal-%:
	dv/formal/run_proof.sh $* $(call FORMAL_EXPECT,$*)

# Each planted fault of dv/formal/planted.txt must be caught
formal-planted:
	dv/formal/run_planted.sh $(FORMAL_FAULTS)
