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
mutant does not build or its line is gone from the RTL. The ids of such rows
are listed in a comment line of the table, and a later draw never gives them
out again. The line of a row whose mutant did not build is kept in
``dv/mutants/not_built.txt``, so that a later draw does not pick it again.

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
copies ``rtl/``, ``dv/`` and ``tools/`` to ``BUILD/mutants/<id>/``, finds the
old text, writes the new text, checks that the copy builds by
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
   * - equivalent
     - Survived, and eqy proved the mutated file equal to the original in
       this run
     - passed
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

The old text is taken at the recorded file and line when that line still holds
it. Otherwise the text must occur exactly once in the recorded file and the
other files of the unit (``rtl/*/hep_<unit>*.sv``), which finds a line that
moved within its file or into a file split out of it. A text found more than
once gives no result until the table's line names one of them.

A survivor whose waiver starts with ``eqy:`` is proved equivalent in the same
run. The file that holds the line is copied once as it is and once with the
mutant, and eqy compares the two with ``dv/mutants/eqy/<id>.eqy``. The
submodules are the same files on both sides, so they are read as black boxes,
and the proof covers the module's own logic for any value they return. The row
counts as equivalent only when eqy proves every partition within 1,200 s
(``HEP_EQY_TIMEOUT``). eqy runs as many partitions at once as the check has
jobs.

The script prints one line per row and closes with ``N passed, M failed``. It
exits non-zero when any row failed. Per-row outcomes are written to
``BUILD/mutants/results.csv``.

Table and results
=================

The table below lists every row with its result from ``make mutants`` on the
current RTL. The file and line are where the old text stands now, after the
file splits moved it. Rows whose line was gone have left the table as its
rules require. These rows are deliberate test bugs, applied to copies of the
tree only.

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
     - ``hep_acl.sv:294``
     - control
     - index
     - ``if (group_hit_s4[g]) begin``
     - ``if (group_hit_s4[g + 1]) begin``
     - acl_random
     - killed
   * - M02
     - cfg_space
     - ``hep_cfg_space.sv:382``
     - data
     - bit
     - ``cmd_serr_q       <= 1'b0;``
     - ``cmd_serr_q       <= 1'b1;``
     - cfg_space_flr
     - killed
   * - M03
     - cfg_space
     - ``hep_cfg_space_aer.sv:208``
     - control
     - index
     - ``if (!cor_mask_q[COR_ADVISORY] && cfg_aer_report_enable[STA_CORRECTABLE]) begin``
     - ``if (!cor_mask_q[COR_ADVISORY + 1] && cfg_aer_report_enable[STA_CORRECTABLE]) begin``
     - cfg_space_aer
     - killed
   * - M05
     - cpl_tracker
     - ``hep_cpl_tracker.sv:788``
     - data
     - index
     - ``tag_q[t].func      <= alloc_request_q[c].func;``
     - ``tag_q[t].func      <= alloc_request_q[c + 1].func;``
     - cpl_basic
     - killed
   * - M06
     - cpl_tracker
     - ``hep_cpl_tracker.sv:760``
     - control
     - index
     - ``if (release_event[c]) begin``
     - ``if (release_event[c + 1]) begin``
     - cpl_basic
     - killed
   * - M07
     - cpl_tracker
     - ``hep_cpl_tracker_regs.sv:84``
     - data
     - const
     - ``REG_STATUS:  reg_mmio_rsp.rdata <= {16'b0, unexpected_count_q, 24'b0, tags_in_use};``
     - ``REG_STATUS:  reg_mmio_rsp.rdata <= {16'b1, unexpected_count_q, 24'b0, tags_in_use};``
     - cpl_basic
     - killed
   * - M09
     - dma_rx
     - ``hep_dma_rx_read.sv:180``
     - data
     - bit
     - ``engine_end_boundary_q <= 1'b0;``
     - ``engine_end_boundary_q <= 1'b1;``
     - dma_rx_mixed
     - waived
   * - M11
     - dma_tx
     - ``hep_dma_tx_send.sv:362``
     - control
     - bit
     - ``push_last = 1'b1;``
     - ``push_last = 1'b0;``
     - dma_tx_mixed
     - killed
   * - M12
     - flow_table
     - ``hep_flow_table_engine.sv:152``
     - control
     - eq
     - ``.key_valid_s0   (state_q == ENG_CHECK),``
     - ``.key_valid_s0   (state_q != ENG_CHECK),``
     - flow_random
     - killed
   * - M13
     - flow_table
     - ``hep_flow_table_regs.sv:57``
     - data
     - index
     - ``mask[b*8+:8] = {8{byte_enable[b]}};``
     - ``mask[b*8+:8] = {8{byte_enable[b + 1]}};``
     - flow_results
     - killed
   * - M14
     - irq
     - ``hep_irq.sv:670``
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
     - ``hep_mmio_regs.sv:321``
     - data
     - bit
     - ``event_set[mbx_number] = 1'b1;``
     - ``event_set[mbx_number] = 1'b0;``
     - mmio_random
     - killed
   * - M17
     - parser
     - ``hep_parser.sv:498``
     - data
     - const
     - ``assign transport_bytes = is_tcp ? 5'd20 : (is_udp || is_icmp) ? 5'd8 : 5'd0;``
     - ``assign transport_bytes = is_tcp ? 5'd20 : (is_udp || is_icmp) ? 5'd8 : 5'd1;``
     - parser_frames_p0
     - killed
   * - M18
     - port
     - ``hep_port_dispatch.sv:196``
     - control
     - logic
     - ``(!release_needed || drop_release_ready) && ((outcome != OUT_FORWARD) || forward_ready);``
     - ``(!release_needed || drop_release_ready) && ((outcome != OUT_FORWARD) && forward_ready);``
     - port_random_p0
     - killed
   * - M19
     - queue_mgr
     - ``hep_queue_mgr_pick.sv:80``
     - control
     - index
     - ``if (group_any_q[g]) begin``
     - ``if (group_any_q[g + 1]) begin``
     - qm_traffic_vf
     - killed
   * - M20
     - queue_mgr
     - ``hep_queue_mgr_select.sv:320``
     - control
     - bit
     - ``op_next_valid = 1'b0;``
     - ``op_next_valid = 1'b1;``
     - qm_pf_flr
     - waived
   * - M21
     - queue_mgr
     - ``hep_queue_mgr_ring_next.sv:61``
     - data
     - const
     - ``2'd1: begin``
     - ``2'd2: begin``
     - qm_traffic_vf
     - killed
   * - M22
     - queue_mgr
     - ``hep_queue_mgr_stage.sv:405``
     - data
     - bit
     - ``OP_HANDOUT: stage_next.act = 1'b1;``
     - ``OP_HANDOUT: stage_next.act = 1'b0;``
     - qm_traffic_vf
     - killed
   * - M25
     - tlp_tx
     - ``hep_tlp_tx.sv:146``
     - data
     - arith
     - ``src_data_need[s] = DATA_CREDIT_W'((src_tlptx_req[s].byte_count + BYTE_COUNT_W'(offset) +``
     - ``src_data_need[s] = DATA_CREDIT_W'((src_tlptx_req[s].byte_count - BYTE_COUNT_W'(offset) +``
     - tlp_tx_tight_credits
     - killed
   * - M26
     - xlate
     - ``hep_xlate_inval.sv:169``
     - control
     - bit
     - ``data_busy_q   <= 1'b1;``
     - ``data_busy_q   <= 1'b0;``
     - xlate_random
     - killed
   * - M27
     - xlate
     - ``hep_xlate_pipe.sv:395``
     - data
     - eq
     - ``assign s2_lookup = s2_valid_q && (s2_q.kind == OP_LOOKUP);``
     - ``assign s2_lookup = s2_valid_q && (s2_q.kind != OP_LOOKUP);``
     - xlate_random
     - killed
   * - M28
     - xlate
     - ``hep_xlate_pipe.sv:475``
     - control
     - lt
     - ``for (int w = 0; w < XL_WAYS; w++) begin``
     - ``for (int w = 0; w <= XL_WAYS; w++) begin``
     - xlate_random
     - equivalent
   * - M29
     - xlate
     - ``hep_xlate_waiters.sv:84``
     - control
     - bit
     - ``attach_a_valid = 1'b0;``
     - ``attach_a_valid = 1'b1;``
     - xlate_random
     - killed
   * - M31
     - classify
     - ``hep_classify.sv:95``
     - control
     - bit
     - ``port: 1'b1,``
     - ``port: 1'b0,``
     - classify_random
     - killed
   * - M34
     - dma_tx
     - ``hep_dma_tx_ctx.sv:229``
     - data
     - arith
     - ``p_next.remaining  = p.remaining - FRAME_LEN_W'(read_length);``
     - ``p_next.remaining  = p.remaining + FRAME_LEN_W'(read_length);``
     - dma_tx_mixed
     - killed
   * - M36
     - irq
     - ``hep_irq.sv:288``
     - control
     - index
     - ``if (ram_write[d]) begin``
     - ``if (ram_write[d + 1]) begin``
     - irq_table_dwords
     - killed
   * - M40
     - dma_rx
     - ``hep_dma_rx_intake.sv:266``
     - control
     - const
     - ``for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_func``
     - ``for (genvar f = 1; f < FUNC_SPAN; f++) begin : g_func``
     - dma_rx_mixed
     - killed
   * - M41
     - dma_tx
     - ``hep_dma_tx_read.sv:357``
     - data
     - logic
     - ``(32'(issue_count) + 32'(cpl_alloc_valid) < ISSUE_DEPTH) && share_room;``
     - ``(32'(issue_count) + 32'(cpl_alloc_valid) < ISSUE_DEPTH) || share_room;``
     - dma_tx_mixed
     - killed
   * - M42
     - queue_mgr
     - ``hep_queue_mgr_ring.sv:581``
     - data
     - index
     - ``head_q[r]          <= view_next.head;``
     - ``head_q[r + 1]          <= view_next.head;``
     - qm_traffic_vf
     - killed

The last run gave 27 rows killed, M28 proved equivalent and M09 and M20
waived, so every row passes, in 140 s of ``make mutants`` in the CI run of
commit 37b3549. M12 moved to the engine's line that now holds its old text,
after the flow table's inputs were registered. M37 and M38 left the table when their lines
went with the rewrite of the queue manager's writeback request and of TX
DMA's function flags, and the draw added M41 and M42, which the queue
manager's traffic test and ``dma_tx_mixed`` kill. Earlier, M08 left the table
because its line in the RX DMA intake was gone after the intake was
registered, and the draw added M39 in its place. M39 did not build, because
its index passes the end of the context array in the last context, so it
left the table, its line went into ``dv/mutants/not_built.txt``, and the
draw added M40. M35, M23, M24, M30 and M33 left the table before, and M34 to
M38 were drawn. M25 runs against
``tlp_tx_tight_credits``, because the registered egress grant left
``tlp_tx_random`` unable to catch it.

Survivors
=========

The rows below survived at least one run. The table gives what was found and
what was done for each.

.. list-table::
   :header-rows: 1
   :widths: 6 47 47

   * - ID
     - Finding
     - Action
   * - M02, M03
     - The lines are in the PF FLR and AER paths, which ``cfg_space_regs``
       never reaches.
     - The rows name ``cfg_space_flr`` and ``cfg_space_aer``, which kill them.
   * - M07
     - No test read ``CPL_STATUS`` or ``CPL_TIMEOUT``.
     - The completion tracker testbench now reads both, and ``cpl_status_regs``
       makes the unexpected completion count non-zero. Killed.
   * - M13
     - ``flow_random`` writes no register with a partial byte enable.
     - The row names ``flow_results``, which does. Killed.
   * - M17
     - A frame of another protocol ending right after the IP header had no
       case in the parser set.
     - Two such frames were added to the set. Killed.
   * - M09
     - Equivalent. ``engine_end_boundary_q`` is read only through
       ``engine_end``, which needs ``engine_active_q``. Reset clears that flag
       and only a start sets it, and a start also loads
       ``engine_end_boundary_q``.
     - Waived with that reason (one of two waivers).
   * - M32
     - Equivalent. ``pack_port_q`` was read only when a flush pushed, and the
       flush flag was set only in the cycle that also loaded ``pack_port_q``.
     - Waived until the TX DMA was restructured. ``pack_port_q`` no longer
       exists, so the row left the table and the draw added M33 in the same
       unit and class.
   * - M20
     - Not equivalent, but a change of timing only. During a PF clear the
       mutant issues an empty operation (kind 0, ring 0) every cycle. The
       stage does nothing for kind 0, so no ring, slot or record changes. The
       operation marks ring 0's function busy for one cycle, and while a source
       waits the arbitration pointer advances, which changes only the order of
       later grants. The earlier reading, an idle operation without effect,
       missed the pointer, so an eqy proof cannot pass.
     - Waived with that reason (two of two waivers). A PF FLR test
       (``qm_pf_flr``) runs the path and does not kill it. No proof was run.
   * - M36
     - After the interrupt unit took its VF count as a parameter, with no
       change of its logic, the mutant survived ``irq_messages``, which had
       killed it before. That test writes every dword of each entry, so the
       flags of the address and data dwords are still set, by the write of
       the next dword. Why the earlier run failed was not found.
     - The row names ``irq_table_dwords``, which writes single dwords into
       fresh entries and reads the whole entry back. Killed.
   * - M28
     - Equivalent. The extra loop iteration writes bit 4 of the four-bit
       ``kill_ways``, and a write out of range has no effect.
     - Proved in every ``make mutants`` run by eqy on ``hep_xlate_pipe``, with
       its submodules as black boxes. On the whole translation pipeline, the
       last partition (``s1_pinned``) of 3,090 had not finished.

``make mutants`` is one of the CI checks.
