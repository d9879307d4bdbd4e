// =============================================================================
// lint_waivers.vlt : lint waivers for Verilator, each with its reason
// =============================================================================

`verilator_config

// The synchronized reset drives asynchronous resets and is also read as data:
// bound checkers sample it in disable iff, and the delivery queue of each port
// gates its push ready with it. Verilator reports the net under the unit's
// port name rst_n, or at the synchronizer's flops in a full build.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'"
lint_off -rule SYNCASYNCNET -file "*/hep_reset_sync.sv"

// The package holds constants shared by every unit, and each unit uses only
// some of them.
lint_off -rule UNUSEDPARAM -file "*/hep_pkg.sv"

// A unit linted alone at its reduced size still reads every package, and the
// constants of the other units are unused there. The full builds keep the rule.
`ifdef HEP_UNIT_LINT
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The queue manager carries ring, pair and chunk numbers at their full width
// between its blocks. With fewer pairs or chunks the high bits of these
// numbers are always 0, and the arrays they index are read with the low bits
// alone. The full size reads every bit, and only the partly unused bits are
// waived here.
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_regs.sv" -match "Bits of signal are not used: 'qmap_write_pair'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_ring.sv" -match "Bits of signal are not used: 'done_check_ring'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_ring.sv" -match "Bits of signal are not used: 'wb_idle_ring'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_data.sv" -match "Bits of signal are not used: 'map_write_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_data.sv" -match "Bits of signal are not used: 'base_write_ring'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_data.sv" -match "Bits of signal are not used: 'desc_read_chunk'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_select.sv" -match "Bits of signal are not used: 'chunk_free_id'*"
`endif

// Function control and register requests are broadcast structs, and each unit
// reads only the fields that concern it.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'cfg_func_ctrl'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'mmio_reg_req'*"

// Names that are keywords of the language of the generated model are flagged.
// The action field queue is a plain SystemVerilog identifier.
lint_off -rule SYMRSVDWORD -file "*/hep_pkg.sv"

// RX ready is the synchronized reset itself, because the stream is taken
// every cycle except in reset.
lint_off -rule SYNCASYNCNET -file "*/hep_top.sv" -match "*'pcie_rx_ready'*"

// Walk reads take their entry from the done event's first qword, so the
// translation unit leaves the completion buffer's line read port unused.
lint_off -rule UNUSEDSIGNAL -file "*/hep_xlate.sv" -match "*'cpl_xlate_rd_data*"

// The walkers and the pin table compare a command's range while it is in S1,
// so the range that the lookup pipeline carries on into S2 is not read there.
lint_off -rule UNUSEDSIGNAL -file "*/hep_xlate_pipe.sv" -match "*'s2_q'[55:0]*"

// The verdict takes the action of the ACL rule, not its index
lint_off -rule UNUSEDSIGNAL -file "*/hep_classify.sv" -match "*'acl_cls_rsp'*"

// The lite build has no ACL and ignores its response ports
lint_off -rule UNUSEDSIGNAL -file "*/hep_classify.sv" -match "*'acl_cls_rsp_valid'*"

// Key records carry the port, which each port's own FIFO implies, and a
// sequence number and tag flag that the verdict does not need
lint_off -rule UNUSEDSIGNAL -file "*/hep_classify.sv" -match "*'parser*_cls_key'*"

// FIFOs sized by credit: push readiness and fill are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_rx_issue.sv" -match "*'issue_push_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_rx_issue.sv" -match "*'cmd_push_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_rx_finish.sv" -match "*'finish_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_rx_read.sv" -match "*'beat_push_ready'"

// Page size is not needed because bytes_to_end already bounds the page
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_rx.sv" -match "*'xlate_rsp'*"

// Only frames of a quiescing function are dropped there, and those are never
// counted, so the drop does not read the record's count flag
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx_drop.sv" -match "*'drop_rec'[0]*"

// Reads carry no payload, so the egress data port is tied off
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx.sv" -match "*'tlptx_dmatx_data_ready'"

// Frame data comes from the line reads, so the first qword of a read is not needed
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx.sv" -match "*'cpl_dmatx_done'*"

// Queues sized by credit: push readiness and fill are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx.sv" -match "*'issue_push_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx.sv" -match "*'finish_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx_send.sv" -match "*'queue_push_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx_fbuf.sv" -match "*'write_push_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx_move.sv" -match "*'done_push_ready'"
lint_off -rule PINCONNECTEMPTY -file "*/hep_dma_tx_send.sv" -match "*'count_o'*"
lint_off -rule PINCONNECTEMPTY -file "*/hep_dma_tx_move.sv" -match "*'count_o'*"

// Arbiters whose grant is used by index leave the one-hot grant open, and
// the hand-over arbiters, whose grant is used one-hot, leave the index open
lint_off -rule PINCONNECTEMPTY -file "*/hep_dma_tx_read.sv" -match "*'grant_onehot'*"
lint_off -rule PINCONNECTEMPTY -file "*/hep_dma_tx.sv" -match "*'grant_index'*"

// Line data follow each line read by a fixed two cycles, so the move keeps its
// own pipeline and the data valid is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx_move.sv" -match "*'cpl_rd_data_valid'"

// Page size is not needed because bytes_to_end already bounds the page
lint_off -rule UNUSEDSIGNAL -file "*/hep_dma_tx.sv" -match "*'xlate_rsp'*"

// TX FIFO space is tracked by credits in the ring stage, so its count is not read
lint_off -rule PINCONNECTEMPTY -file "*/hep_queue_mgr.sv" -match "*'count_o'*"

// The retire queue has an entry per read slot, so its count is not read
lint_off -rule PINCONNECTEMPTY -file "*/hep_queue_mgr_retire.sv" -match "*'count_o'*"

// The completion report queues are read by their heads alone
lint_off -rule PINCONNECTEMPTY -file "*/hep_queue_mgr_data.sv" -match "*'count_o'*"

// The event FIFOs of the interrupt unit and the input FIFOs of a port's TX
// are sized for one transfer a cycle, and only their readies and heads are read
lint_off -rule PINCONNECTEMPTY -file "*/hep_irq.sv" -match "*'count_o'*"
lint_off -rule PINCONNECTEMPTY -file "*/hep_port_tx.sv" -match "*'count_o'*"

// The group slot of a ring index is bits 5:3, taken from whole indices
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_pkg.sv" -match "*'index'*"

// Stage records carry every field to the last stage, which reads only some
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_data.sv" -match "*'stage4_q'*"

// Descriptor groups never cross a page, so page size and bytes to end are not needed
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_fetch.sv" -match "*'xlate_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_wb.sv" -match "*'xlate_rsp'*"

// The first qword of a read is valid only for the translation client
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_fetch.sv" -match "*'done'*"

// The checker reads only the context of descriptor requests and responses
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_checker.sv" -match "*'dmarx_qmgr_desc_req'*"
lint_off -rule UNUSEDSIGNAL -file "*/hep_queue_mgr_checker.sv" -match "*'qmgr_dmarx_desc_rsp'*"

// The lite build has no ACL, so nothing reads the classifier's ACL lookup
lint_off -rule UNUSEDSIGNAL -file "*/hep_top.sv" -match "*'cls_acl_lookup_*"

// TX DMA has no per-function context cap, so it reads only the quiesce and
// reset acknowledges of the shared hold counter, not the counts
lint_off -rule PINCONNECTEMPTY -file "*/hep_dma_tx.sv" -match "*'held_q'*"
