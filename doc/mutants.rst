..
   ==========================================================================
   mutants.rst
   Mutation check of the unit tests
   ==========================================================================

============================
Hobart-EP Mutation Check
============================

.. sectnum::

Design
======

A mutant is a one-line fault placed in a unit's RTL to show that the unit's
tests notice it. Mutants are deliberate test bugs. Each one is applied to a
copy of the tree under ``build/mutants/``, and none of them is ever a switch,
parameter or define in the product, whose RTL is never changed by the check.

The check holds 30 mutants in one table, ``dv/mutants/table.csv``. Each row
gives the unit, the file and line, the class of the line, the operator, the old
and new text of the line and the test that is expected to catch it. The lines
are drawn once by ``dv/mutants/draw.py``. The table is committed before it is
run, and later draws only add rows. A row leaves the table only when its
mutant does not build or its line is gone from the RTL.

Candidate lines
===============

Candidate lines are the RTL lines of the units (``rtl/*/hep_*.sv``) that hold
an operator of the list below. Checkers, packages, the top level and the common
wrappers are not candidates. Declarations, parameter overrides of instances,
system task calls and the reset test of a flop block are skipped. Inverting a
reset test holds the whole unit in reset, so every test fails on it and it
says nothing about the tests.

A line is control when it is an ``if``, ``case`` or loop condition, or when it
assigns a valid, ready, enable, grant, state, pointer, credit or similar
handshake signal, in an ``always`` block, an ``assign`` or a port connection.
Every other candidate line is data.

Operators
=========

The faults are taken from the fixed list below. For each drawn line the draw
script starts at a place in the list given by a hash of the file name and line
text, takes the first operator that applies, and picks the site on the line
from the same hash.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Name
     - Change
     - Applies to
   * - eq
     - ``==`` to ``!=`` and back
     - Equality tests (not ``===``)
   * - lt
     - ``<`` to ``<=`` and back
     - Comparisons, never a non-blocking assignment
   * - gt
     - ``>`` to ``>=`` and back
     - Comparisons (not shifts or ``->``)
   * - logic
     - ``&&`` to ``||`` and back
     - Logical operators
   * - arith
     - ``+`` to ``-`` and back
     - Binary operators outside part-select ranges
   * - not
     - ``~`` or ``!`` removed
     - Inversions
   * - bit
     - ``1'b1`` to ``1'b0`` and back
     - One-bit constants
   * - index
     - ``[i]`` to ``[i + 1]``
     - Single-element selects
   * - const
     - Constant plus one
     - Sized and unsized literals that stay within their width

Draw
====

The units share the 30 rows in proportion to their candidate lines, by largest
remainder. Exactly 15 rows are control and 15 are data, and each unit's control
rows are in proportion to its own control lines. Each unit's candidate list is
shuffled once by ``shuf`` with the fixed random source
``dv/mutants/random_source.bin``, so a draw on the same RTL gives the same
rows. The rows of a unit are taken in shuffled order until its control and
data shares are filled.

``make mutants-draw`` runs the draw. When the table already exists it keeps
every row and adds rows only where a unit or class is short of its share and
the table holds fewer than 30 rows. This refills a row that was removed.

The test of a row is the unit's shortest random test. A row whose line that
test never reaches names instead the unit's own test of that feature, as
described in the survivor section. Rows of a unit that has no tests yet name
the test ``-``, and the test is filled in when the unit becomes active.

Running
=======

``make mutants`` runs ``dv/mutants/run.py``. For every row of an active unit it
copies ``rtl/``, ``dv/`` and ``tools/`` to ``build/mutants/<id>/``, finds the
old text (at the recorded line or, when the file has changed, at the nearest
line with the same text), writes the new text, checks that the copy builds by
elaborating the test's file list with slang, and runs the named test through
the simulator hook with the seed and options of its ``tests.txt`` line. Before
the mutants, every named test is built and run once unmutated in its own copy,
and a kill counts only against a test that passes there.

A unit is active when it is listed in ``dv/mutants/units.txt``. A unit is
added there in the same change in which its own unit tests first pass. Rows of
other units are pending. They are reported as pending and are neither passed
nor failed. ``python3 dv/mutants/run.py --pending`` runs them as well, for
information.

The outcomes of a row are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 56 10

   * - Outcome
     - Meaning
     - Counted as
   * - killed
     - The test ran to its end and failed, by its own checks, its cycle watchdog or an assertion
     - passed
   * - survived
     - The test passed with the mutant in place
     - failed
   * - waived
     - Survived, and the row carries a written waiver (at most two rows)
     - neither
   * - not built
     - The mutated copy does not elaborate, and the row is to be removed
     - failed
   * - gone
     - The old text is no longer in the file, and the row is to be removed
     - failed
   * - timed out
     - The run hit the wall-clock limit (300 s, or ``HEP_SIM_TIMEOUT``)
     - failed
   * - no result
     - The log holds no test verdict, or the unmutated test does not build or pass
     - failed
   * - no test
     - The named test is not in the unit's ``tests.txt``
     - failed
   * - pending
     - The unit is not active
     - neither

The script prints one line per row and closes with ``N passed, M failed``. It
exits non-zero when any row failed. Per-row outcomes are written to
``build/mutants/results.csv``.

Table and results
=================

The table below lists every row with the result of ``make mutants`` on the
current RTL. The line numbers are those of the draw.

.. list-table::
   :header-rows: 1
   :widths: 5 9 16 7 6 24 24 9 7

   * - ID
     - Unit
     - Line
     - Class
     - Op
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - acl
     - ``hep_acl.sv:265``
     - control
     - index
     - ``if (group_hit_s4[g]) begin``
     - ``if (group_hit_s4[g + 1]) begin``
     - acl_random
     - killed
   * - M02
     - cfg_space
     - ``hep_cfg_space.sv:306``
     - data
     - bit
     - ``cmd_serr_q       <= 1'b0;``
     - ``cmd_serr_q       <= 1'b1;``
     - cfg_space_flr
     - killed
   * - M03
     - cfg_space
     - ``hep_cfg_space_aer.sv:196``
     - control
     - index
     - ``if (!cor_mask_q[COR_ADVISORY] && cfg_aer_report_enable[STA_CORRECTABLE]) begin``
     - ``if (!cor_mask_q[COR_ADVISORY + 1] && cfg_aer_report_enable[STA_CORRECTABLE]) begin``
     - cfg_space_aer
     - killed
   * - M04
     - classify
     - ``hep_classify_map.sv:145``
     - control
     - eq
     - ``if (init_index_q == '1) begin``
     - ``if (init_index_q != '1) begin``
     - -
     - pending
   * - M05
     - cpl_tracker
     - ``hep_cpl_tracker.sv:798``
     - data
     - index
     - ``tag_q[t].func      <= client_cpl_alloc[c].func;``
     - ``tag_q[t].func      <= client_cpl_alloc[c + 1].func;``
     - cpl_basic
     - killed
   * - M06
     - cpl_tracker
     - ``hep_cpl_tracker.sv:857``
     - control
     - index
     - ``if (release_event[c]) begin``
     - ``if (release_event[c + 1]) begin``
     - cpl_basic
     - killed
   * - M07
     - cpl_tracker
     - ``hep_cpl_tracker.sv:1013``
     - data
     - const
     - ``REG_STATUS:  reg_mmio_rsp.rdata <= {16'b0, unexpected_count_q, 24'b0, tags_in_use};``
     - ``REG_STATUS:  reg_mmio_rsp.rdata <= {16'b1, unexpected_count_q, 24'b0, tags_in_use};``
     - cpl_basic
     - killed
   * - M08
     - dma_rx
     - ``hep_dma_rx.sv:229``
     - control
     - logic
     - ``assign dmarx_port1_frame_ready = intake_take && intake_pick;``
     - ``assign dmarx_port1_frame_ready = intake_take || intake_pick;``
     - dma_rx_mixed
     - pending
   * - M09
     - dma_rx
     - ``hep_dma_rx_read.sv:170``
     - data
     - bit
     - ``engine_end_boundary_q <= 1'b0;``
     - ``engine_end_boundary_q <= 1'b1;``
     - dma_rx_mixed
     - pending
   * - M10
     - dma_tx
     - ``hep_dma_tx.sv:231``
     - data
     - not
     - ``admit_off_q   <= !cfg_func_ctrl.enable[qmgr_dmatx_desc.func] ||``
     - ``admit_off_q   <= cfg_func_ctrl.enable[qmgr_dmatx_desc.func] ||``
     - dma_tx_mixed
     - pending
   * - M11
     - dma_tx
     - ``hep_dma_tx_stream.sv:296``
     - control
     - bit
     - ``push_last = 1'b1;``
     - ``push_last = 1'b0;``
     - dma_tx_mixed
     - pending
   * - M12
     - flow_table
     - ``hep_flow_table_engine.sv:134``
     - control
     - eq
     - ``.key_valid_s0   (state_q == ENG_CHECK),``
     - ``.key_valid_s0   (state_q != ENG_CHECK),``
     - flow_random
     - pending
   * - M13
     - flow_table
     - ``hep_flow_table_regs.sv:56``
     - data
     - index
     - ``mask[b*8+:8] = {8{byte_enable[b]}};``
     - ``mask[b*8+:8] = {8{byte_enable[b + 1]}};``
     - flow_random
     - pending
   * - M14
     - irq
     - ``hep_irq.sv:529``
     - data
     - eq
     - ``assign message_sent = owner_q == OWNER_MESSAGE && data_pending_q && tlptx_irq_data_ready;``
     - ``assign message_sent = owner_q != OWNER_MESSAGE && data_pending_q && tlptx_irq_data_ready;``
     - irq_messages
     - killed
   * - M15
     - mmio
     - ``hep_mmio.sv:426``
     - control
     - logic
     - ``end else if (rsp_hit || rsp_timeout) begin``
     - ``end else if (rsp_hit && rsp_timeout) begin``
     - mmio_random
     - killed
   * - M16
     - mmio
     - ``hep_mmio_regs.sv:318``
     - data
     - bit
     - ``event_set[mbx_number] = 1'b1;``
     - ``event_set[mbx_number] = 1'b0;``
     - mmio_random
     - killed
   * - M17
     - parser
     - ``hep_parser.sv:458``
     - data
     - const
     - ``assign transport_bytes = is_tcp ? 5'd20 : (is_udp || is_icmp) ? 5'd8 : 5'd0;``
     - ``assign transport_bytes = is_tcp ? 5'd20 : (is_udp || is_icmp) ? 5'd8 : 5'd1;``
     - parser_frames_p0
     - survived
   * - M18
     - port
     - ``hep_port_dispatch.sv:167``
     - control
     - logic
     - ``(!release_needed || drop_release_ready) && ((outcome != OUT_FORWARD) || forward_ready);``
     - ``(!release_needed || drop_release_ready) && ((outcome != OUT_FORWARD) && forward_ready);``
     - port_random_p0
     - killed
   * - M19
     - queue_mgr
     - ``hep_queue_mgr_pick.sv:79``
     - control
     - index
     - ``if (group_any_q[g]) begin``
     - ``if (group_any_q[g + 1]) begin``
     - -
     - pending
   * - M20
     - queue_mgr
     - ``hep_queue_mgr_ring.sv:438``
     - control
     - bit
     - ``op_next_valid = 1'b0;``
     - ``op_next_valid = 1'b1;``
     - -
     - pending
   * - M21
     - queue_mgr
     - ``hep_queue_mgr_ring.sv:877``
     - data
     - const
     - ``2'd1: begin``
     - ``2'd2: begin``
     - -
     - pending
   * - M22
     - queue_mgr
     - ``hep_queue_mgr_ring.sv:1000``
     - data
     - bit
     - ``OP_HANDOUT: stage_next.act = 1'b1;``
     - ``OP_HANDOUT: stage_next.act = 1'b0;``
     - -
     - pending
   * - M23
     - stats
     - ``hep_stats.sv:206``
     - control
     - eq
     - ``if (slot_s4.valid && !slot_s4.snapshot && slot_s4.func == slot_s2.func) begin``
     - ``if (slot_s4.valid && !slot_s4.snapshot && slot_s4.func != slot_s2.func) begin``
     - stats_random
     - killed
   * - M24
     - tlp_rx
     - ``hep_tlp_rx.sv:339``
     - data
     - eq
     - ``req_pf_hit_s3    <= (dec_hdr_s2.req.addr[ADDR_W-1:PF_BAR0_SIZE_LOG] == cfg_tlprx_bar_map.pf_bar0);``
     - ``req_pf_hit_s3    <= (dec_hdr_s2.req.addr[ADDR_W-1:PF_BAR0_SIZE_LOG] != cfg_tlprx_bar_map.pf_bar0);``
     - tlp_rx_random
     - killed
   * - M25
     - tlp_tx
     - ``hep_tlp_tx.sv:159``
     - data
     - arith
     - ``src_data_need[s] = DATA_CREDIT_W'((src_tlptx_req[s].byte_count + BYTE_COUNT_W'(offset) +``
     - ``src_data_need[s] = DATA_CREDIT_W'((src_tlptx_req[s].byte_count - BYTE_COUNT_W'(offset) +``
     - tlp_tx_random
     - killed
   * - M26
     - xlate
     - ``hep_xlate_inval.sv:149``
     - control
     - bit
     - ``data_busy_q   <= 1'b1;``
     - ``data_busy_q   <= 1'b0;``
     - xlate_random
     - pending
   * - M27
     - xlate
     - ``hep_xlate_pipe.sv:579``
     - data
     - eq
     - ``assign s2_lookup = s2_valid_q && (s2_q.kind == OP_LOOKUP);``
     - ``assign s2_lookup = s2_valid_q && (s2_q.kind != OP_LOOKUP);``
     - xlate_random
     - pending
   * - M28
     - xlate
     - ``hep_xlate_pipe.sv:682``
     - control
     - lt
     - ``for (int w = 0; w < XL_WAYS; w++) begin``
     - ``for (int w = 0; w <= XL_WAYS; w++) begin``
     - xlate_random
     - pending
   * - M29
     - xlate
     - ``hep_xlate_walk.sv:180``
     - control
     - bit
     - ``attach_a_valid = 1'b0;``
     - ``attach_a_valid = 1'b1;``
     - xlate_random
     - pending
   * - M30
     - xlate
     - ``hep_xlate_walk.sv:218``
     - data
     - index
     - ``assign attach_pin = waiter_q[attach_b_id_q].req.pin;``
     - ``assign attach_pin = waiter_q[attach_b_id_q + 1].req.pin;``
     - xlate_random
     - pending

Of the 14 active rows, 13 are killed and one (M17) survives, so ``make
mutants`` closes with ``13 passed, 1 failed``. The other 16 rows are pending.

Survivors
=========

Four active rows survived the first run. The table below gives each one, what
was found and what was done. No survivor looked equivalent, so no equivalence
proof was attempted, and no row is waived.

.. list-table::
   :header-rows: 1
   :widths: 6 47 47

   * - ID
     - Finding
     - Action
   * - M02
     - The line is the PF FLR clear of the SERR enable. ``cfg_space_regs``
       performs no FLR, so it never reaches the line.
     - The row names ``cfg_space_flr``, which kills the mutant.
   * - M03
     - The line is in the AER correctable-error path, which
       ``cfg_space_regs`` never exercises.
     - The row names ``cfg_space_aer``, which kills the mutant.
   * - M07
     - No completion tracker test read ``CPL_STATUS`` or ``CPL_TIMEOUT``, so
       the whole register read path was unchecked.
     - The testbench now reads both registers after reset and after the last
       release, through the PF BAR and a VF BAR, and checks every bit. The new
       test ``cpl_status_regs`` adds dropped reads so that the unexpected
       completion count is non-zero when it is read. The mutant is now killed
       by ``cpl_basic`` at its first register read.
   * - M17
     - Not equivalent. With the mutant, a frame of unknown transport protocol
       whose captured bytes end exactly at the end of the IP header is
       reported malformed instead of parsed. No frame of the parser's set has
       that shape.
     - Open. The parser set needs such frames, for example a 62-byte IPv6
       frame with two VLAN tags, next header 59 and payload length 0, or an
       IPv4 frame with 28 bytes of options (IHL 12), protocol 47 and a total
       length equal to its header, ending with the header. The expected status
       is OK.

Runs of the pending rows with ``--pending`` also found two survivors. M09
(the clear of ``engine_end_boundary_q`` in RX DMA) survived ``dma_rx_mixed``.
M13 (the byte-enable mask of a flow table register write) survived
``flow_random``, which suggests that no test writes with a partial byte
enable. Both units' tests need a look before those units are made active.
