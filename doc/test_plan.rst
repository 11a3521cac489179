Test plan cover points
======================

The bound checkers in ``dv/sva`` carry named cover points for the cases of the design review
and the corner cases of the requirements. ``gm_ifu_cov`` is bound to ``gm_ifu`` and holds the
points that involve more than one unit, and each unit checker holds its own. Cover properties
are named ``c_`` and the case they stand for. Covergroup bins are reported as covergroup,
coverpoint and bin (``cg_straddle.place_by_itlb.page_end_x_miss``), and a bin of a cross is
named after the two bins it joins.

``make coverage`` builds the three simulator configurations with line and user coverage, runs
every top-level test of ``dv/tests/cases/top_tests.list`` and merges the results. It fails
when RTL line or branch coverage is below 90%, when a cover point was never hit, when a point
named in the cover point tables below is in no coverage file, when a simulator build or a
program trace fails, or when a test leaves no coverage file. A test that fails its own checks
still counts, and the run names it. Points of one checker in the three configurations are
merged.

A point that no top-level test is known to reach is excluded by name in the list ``EXCLUDED`` of
``scripts/coverage.py``, with its reason beside it. The run prints each excluded point with its
reason and whether it was hit, and fails when an excluded name matches no point.

Definitions
-----------

The FTQ level of a redirect is taken from the occupancy in the cycle before it, because a
restart already counts its corrected block in its own cycle. The redirected entry and the block
in the final-selection register are always counted, so the FTQ is empty at two entries or
fewer. It is full at FTQ_ENTRIES - 1 entries or more, which leaves at most the reserve entry.
After a back-end redirect presented in cycle r the testbench expects the corrected block at the
cache (``gm_icache_fetch_fire_f0``) in r+1 and each of the next four blocks in the cycle after the
one before. Every cycle of that window without a block is charged to the first cause in the table
that is seen. The timing model is ``RestartWindow`` in ``dv/model/gm_refmodel.cpp``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cause
     - Seen when
   * - hold
     - the corrected block waits for its entry (``gm_iag_wait_q`` high, or ``gm_iag_x_free`` low in
       the cycle the redirect is applied), or in the cycle before final selection held a valid
       block without FTQ room (``gm_iag_valid_p0`` high, ``gm_ftq_room_p0`` low)
   * - cache stall
     - F0 offers a block that the cache does not take (``gm_ftq_fetch_valid_f0`` high,
       ``gm_icache_fetch_ready_f0`` low)
   * - BTB miss
     - a misfetch has corrected a block of the window, because the tables were not warm for it
   * - table stall
     - a table stalled final selection in the cycle before (``gm_cbp_stall_p0``,
       ``gm_btb_stall_p0``, ``gm_ijp_stall_p0`` or ``gm_dip_stall_p0``), as a training steal
       does, more than five cycles after the redirect
   * - table stall in the first five cycles
     - the same in cycles r+1 to r+5, where the specification lets training take no prediction
       cycle, so it is not excused
   * - restart
     - none of the above, a bubble of the restart itself

The restart rows count a redirect as warm when its corrected block and the four blocks after it
start at addresses where committed blocks have started and its window holds no hold, cache stall
or BTB miss. Such a redirect must meet the target. The corrected block of a not-taken mispredict
is counted at the start of its own block, because its rest is predicted from that block. Every
window whose five blocks start where committed blocks started must also keep the restart timing,
with no cycle charged to the restart itself or to a table stall in the first five cycles, whatever
else its window holds. The rows print per redirect kind both counts, the bubbles of the restart
itself and the idle cycles by cause, and the table stalls of cycles r+1 to r+5 by table and by the
training work seen with them (``gm_ghm_used_t`` above 8, ``gm_cbp_rec_valid_q``,
``gm_btb_rec_vld_t_q``). The rows with ``--tag-fixes`` fail on any bubble of the restart itself in
their windows: ``warm`` takes every window opened after the warm-up step, ``redirect`` every warm
window.

A serializing commit's reconfiguration ends when its restart block is presented at F0, the first
cycle in which ``gm_ftq_fetch_valid_f0`` is high with ``gm_icache_fetch_pc_f0`` at the restart
address in the epoch begun by the commit. The testbench also prints the cycle in which the cache
accepts the block (``gm_icache_fetch_fire_f0``) and the cycle in which its first instruction
reaches decode.

A straddle is counted when the alignment check stage first takes a block whose first
instruction joins a carried first half. It is at a page end when the block starts on a 4 KB
boundary and at a line end when it starts on any other 64-byte boundary. It has an ITLB miss
when a fetch of the block's FTQ entry missed the ITLB since the entry was allocated.

Cross-unit points
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Cover point
     - Case
     - Test expected to hit it
   * - ``cg_redirect_ftq.kind_by_level.mispredict_x_empty``
     - mispredict with the FTQ empty
     - ``smoke_loops``
   * - ``cg_redirect_ftq.kind_by_level.mispredict_x_full``
     - mispredict with the FTQ full
     - ``review04_full_ftq_newest_redirect_ftq8``
   * - ``cg_redirect_ftq.kind_by_level.refetch_x_empty``
     - refetch with the FTQ empty
     - ``random_loops``
   * - ``cg_redirect_ftq.kind_by_level.refetch_x_full``
     - refetch with the FTQ full
     - ``random_loops``
   * - ``cg_redirect_ftq.kind_by_level.misfetch_x_empty``
     - misfetch with the FTQ empty
     - ``smoke_loops``
   * - ``cg_redirect_ftq.kind_by_level.misfetch_x_full``
     - misfetch with the FTQ full
     - ``loops_small``
   * - ``cg_redirect_ftq.kind_by_level.serializing_x_empty``
     - serializing commit with the FTQ empty
     - ``vm_sv39_pages``
   * - ``cg_redirect_ftq.kind_by_level.serializing_x_full``
     - serializing commit with the FTQ full
     - ``smc_fence_i``
   * - ``cg_redirect_ftq.kind.*``, ``cg_redirect_ftq.level.*``
     - each redirect kind and each FTQ level on its own
     - ``smoke_loops``, ``random_loops``, ``smc_fence_i``
   * - ``gm_ifu_cov.c_redirect_reads_in_flight``
     - redirect while the reads for the blocks ahead are in flight: every stage of the conditional predictor, the BTB and the indirect predictor valid
     - ``smoke_loops``
   * - ``cg_dinfo_source.source.own_entry``
     - dinfo source 1, the block's own BTB entry after a taken exit
     - ``smoke_loops``
   * - ``cg_dinfo_source.source.return_table``
     - dinfo source 2, the return-decode table after a return
     - ``review06_callret_consecutive``
   * - ``cg_dinfo_source.source.fallthrough_entry``
     - dinfo source 3, the fallthrough dinfo of the predecessor's entry
     - ``smoke_loops``
   * - ``cg_dinfo_source.source.two_ahead_table``
     - dinfo source 4, the two-block-ahead table
     - ``smoke_loops``
   * - ``cg_dinfo_source.source.no_transfer``
     - dinfo source 5, no source applies and the block runs to its limit
     - ``smoke_loops``
   * - ``gm_ifu_cov.c_entry_without_transfer``
     - a block reached by a taken exit has its own entry although it holds no control transfer (first review, case 9)
     - ``review09_unrolled_bandwidth``
   * - ``cg_straddle.place_by_itlb.line_end_x_hit``
     - straddle at a line end, ITLB hit
     - ``straddle_lines_pages``
   * - ``cg_straddle.place_by_itlb.line_end_x_miss``
     - straddle at a line end, ITLB miss on the later block, reached by a refetch of the straddle after walks of other pages replaced the entry
     - ``straddle_line_itlb_refetch``
   * - ``cg_straddle.place_by_itlb.page_end_x_hit``
     - straddle at a page end, ITLB hit
     - ``straddle_lines_pages``
   * - ``cg_straddle.place_by_itlb.page_end_x_miss``
     - straddle at a page end, ITLB miss on the second half (first review, case 1)
     - ``review01_straddle_page_fault``, ``vm_sv39_pages``
   * - ``cg_straddle.place.*``, ``cg_straddle.itlb.*``
     - straddle places and ITLB outcomes on their own
     - ``straddle_lines_pages``, ``vm_sv39_pages``
   * - ``gm_ifu_cov.c_straddle_page_fault``
     - straddle at a page end with a fault on the second page (first review, case 1)
     - ``vm_sv39_pages``
   * - ``gm_ifu_cov.c_fencei_miss_outstanding``
     - ``fence.i`` while a miss is outstanding
     - ``smc_fence_i``
   * - ``gm_ifu_cov.c_mode_change_older_redirect``
     - mode change in the same cycle as an older redirect, dropped with it (first review, case 5)
     - ``review05_ser_older_redirect``
   * - ``gm_ifu_cov.c_serial_younger_redirect``
     - serializing commit applied over a younger redirect (first review, case 5)
     - ``review05_ser_younger_redirect``
   * - ``gm_ifu_cov.c_serial_command``
     - serializing commit with ``fence.i`` or ``sfence.vma``, which stays off the fast restart
     - ``smc_fence_i``
   * - ``gm_ifu_cov.c_owner_change_partitioned``
     - owner change under partitioning restarts cold (second review, case 4)
     - ``second04_owner_isolation``, ``apb_mode_changes_small``
   * - ``gm_ifu_cov.c_train_steal_cbp``
     - training steal on the conditional predictor
     - ``smoke_loops``
   * - ``gm_ifu_cov.c_train_steal_btb``
     - training steal on the BTB
     - ``smoke_loops``
   * - ``gm_ifu_cov.c_train_steal_ijp``
     - training steal on the indirect predictor
     - ``random_calls``
   * - ``gm_ifu_cov.c_train_steal_dip``
     - training steal on the two-ahead decode table
     - ``random_loops``
   * - ``gm_ifu_cov.c_misfetch_buffer_full``
     - misfetch with at most 8 free instruction buffer slots (first review, case 2)
     - ``review02_misfetch_full_buffer``
   * - ``gm_ifu_cov.c_misfetch_oldest_entry``
     - misfetch on the oldest FTQ entry (first review, case 3)
     - ``review03_misfetch_oldest_ftq8``
   * - ``gm_ifu_cov.c_redirect_newest_ftq_full``
     - redirect on the newest entry with the FTQ full (first review, case 4)
     - ``review04_full_ftq_newest_redirect_ftq8``
   * - ``gm_ifu_cov.c_redirect_no_free_entry``
     - redirect whose corrected block finds no free entry (second review, case 1)
     - ``second01_newest_redirect_twice_ftq8``
   * - ``gm_ifu_cov.c_restart_waits_for_entry``
     - the corrected exit waits in entry m until a commit frees an entry (second review, case 1)
     - ``second01_newest_redirect_twice_ftq8``
   * - ``gm_ifu_cov.c_mispredict_rest_of_block``
     - mispredict that leaves the rest of the block to fetch first (first review, case 8)
     - ``review08_restart_per_kind``
   * - ``gm_ifu_cov.c_request_squashed``
     - a resolve or serializing request behind the redirect applied in its cycle is dropped
     - ``restart_younger_after_redirect``, ``restart_younger_serializing``
   * - ``gm_ifu_cov.c_noncanonical_target``
     - non-canonical redirect target becomes a fault block (second review, case 6)
     - ``second06_non_canonical_pc``
   * - ``gm_ifu_cov.c_fetch_from_final_selection``
     - fetch taken from the final-selection register (first review, case 12)
     - ``review12_fetch_once``
   * - ``gm_ifu_cov.c_align_waits_record``
     - alignment waits for the record of its block
     - ``smoke_loops``
   * - ``gm_ifu_cov.c_axi_interleave``
     - a read beat of one ID while a burst of another ID is open (first review, case 7)
     - ``review07_axi_interleave``
   * - ``gm_ifu_cov.c_flush_discards_training``
     - flush with training records queued (first review, case 11)
     - ``review11_flush_policy_reconfig``
   * - ``gm_ifu_cov.c_sfence_512g_by_address``
     - ``sfence.vma`` by address on an entry of a 512 GB leaf (second review, case 5)
     - ``second05_sfence_512g``

Unit points
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Cover point
     - Case
     - Test expected to hit it
   * - ``gm_ras_sva.c_call_return_consecutive``
     - a call and its return in consecutive blocks (first review, case 6)
     - ``review06_callret_consecutive``
   * - ``gm_ras_sva.c_overflow_wrap``
     - push on a full stack, which wraps over the oldest entry
     - ``deep_recursion_small_stack``
   * - ``gm_ras_sva.c_return_past_depth``
     - return on a filled stack whose count is zero
     - ``deep_recursion_default``
   * - ``cg_ras_op.op.*``, ``cg_ras_op.depth.*``
     - push and pop, and blocks advancing with the stack empty and full
     - ``random_calls``, ``deep_recursion_small_stack``
   * - ``cg_cbp_candidate.pick.candidate[0]`` to ``[3]``
     - each of the four candidates picked by two bits of the block (second review, case 3)
     - ``smoke_loops``
   * - ``gm_cbp_sva.c_steal``, ``gm_btb_sva.c_steal``
     - training steal that stalls block generation
     - ``smoke_loops``
   * - ``gm_cbp_sva.c_record_taken``, ``gm_btb_sva.c_take``, ``gm_dip_sva.c_take``
     - a training record taken by the table
     - ``smoke_loops``
   * - ``gm_cbp_table_sva.c_write``, ``gm_btb_sva.c_write``, ``gm_dip_sva.c_write``, ``gm_ijp_sva.c_write``
     - a training write to the table
     - ``smoke_loops``, ``random_calls`` for ``gm_ijp``

Loop predictor
--------------

The loop predictor is checked at the ports of ``gm_lp`` by a transaction-level model in the
testbench (``dv/tb/gm_tb_loop.cpp`` with ``dv/model/gm_loop_model.cpp``), enabled by
``--loop-check``. The model keeps its own 32 entries. Every cycle with a block in final selection
it looks the block up from ``gm_iag_lp_pc`` and ``gm_iag_lp_dinfo`` and compares its hits,
overrides, override directions and slot metadata with ``gm_lp_hit_p0``, ``gm_lp_ovr_p0``,
``gm_lp_dir_p0`` and ``gm_lp_meta_p0``. A block predicted in the cycle that sets the counts back
(``gm_iag_lp_load`` high) takes no override, and its lookup records the set-back and corrected counts, so
the model clears its overrides there. Because ``gm_lp_ovr_p0`` still shows the override of the live counts
in that cycle and final selection masks it, only the hits and the metadata are compared for such a block.
A block that waits in final selection keeps the model's
lookup from its first cycle there for its update, stand and corrections, while the ports are compared
with every cycle's lookup, because the first outcome is held in final selection. A block that stands (``gm_iag_lp_adv``) updates the
model's counts from ``gm_iag_lp_reach`` and ``gm_iag_lp_taken``, and the model keeps its own count
snapshot and lookup per FTQ entry. At a mispredict, misfetch or serializing commit the model
restores its snapshot and corrects the block's slots from the redirect itself (kind, offset,
direction, and for a misfetch the block predecoded from memory, where a slot's branch is found by
its offset in either corrected slot), not from the design's repair inputs. A count update or
correction compares with the entry's continuing direction before that cycle's training, so an
update in the cycle of a turn uses the old direction. A slot's corrected direction is the conditional predictor's direction after the override
(``gm_cbp_taken_p0`` at the lookup), because a repair follows it once predecode supplies a target
that final selection lacked. A block that is redirected while it is still in final selection
(``gm_iag_idx_q`` names it) is corrected without a restore. The counts and valid bits
(``gm_lp_snap_p0``, ``gm_lp_valid_q``) are compared in the two cycles after every redirect,
refetches included. The count of an entry that is not yet synced is not compared, in these checks
and in the lookup metadata, because it reaches no prediction and is zeroed at the branch's next
exit before the entry can sync.

At a misfetch the model also looks up each slot of the predecoded block that holds a conditional
branch at an offset that no hit slot used, with the block's owner and the entries as they stand
before that cycle's training. An entry found that is confident, synced and below 4,095 overrides
the slot for the corrected block, and the corrected path follows it. The entry found is then
corrected from its restored count. The model rewrites the block's metadata as the specification
does (a hit slot follows its branch to the other slot with its override cleared, a found entry
takes an empty slot with its override, and a hit slot whose branch is gone keeps its own slot only
when nothing took it), and later corrections of the block use the rewritten metadata. A found
entry whose slot direction came from an override of another branch is left unchecked, as the
corrected hit slots are. The predecoded block starts at the halfword before its start when the
program's own path has a 32-bit instruction there, and at its start when the path has an
instruction at the start. Only a block that the path never reaches takes the straddle bit of the
predicted decode information. With ``--loop-misfetch-lookup 0`` the model corrects only the hit
slots at a misfetch, which is the rule of the RTL before misfetch lookups were specified.

The training record of every misfetched block must carry the rewritten metadata: hit, way, offset,
allocation number and override, and the count seen of a synced entry. A record dropped by a full
training queue (``gm_ghm_trn_drop``) is charged to the block committed the shortest
commit-to-take delay before the drop, which is then taken out of the commit order. Should no such
block be found, the metadata check waits until every block committed so far has had its record. A
difference within 256 cycles of a drop is counted and not failed, because two blocks committed in
one cycle into a full queue leave the charge of the drop uncertain.

Training records are applied by the model's own rules, one cycle after ``gm_lp`` takes them
(``--loop-train-delay``), which is the design's latency and is not fixed by the specification.
Records committed before a flush are told apart by their place in the commit order, records still
on their way into the entries at a flush are dropped, and the count of blocks from before a flush
that never reached the port is printed. The status outputs follow from the record alone and are
compared every cycle. LOOP_OVERRIDES and LOOP_WRONG are read about every thousand cycles and at
the end of the run and compared with the model's totals (``--loop-no-reads`` keeps only the final
read). Lookups within three cycles of a change of
LP_EN, PART_EN or the owner are not compared and are counted as skipped, because the design may
apply the new setting a cycle later.

A row that runs with ``--loop-exits N`` fails on a loop exit mispredicted after the N-th exit of
its branch and on any loop branch mispredicted while the model used the override. Each row prints
the mispredicts per loop exit, with LP_EN set and, in the ``_off`` twin, with LP_EN cleared. A
row that names an event with ``--loop-need`` fails when the event never happened.
``--loop-dump FILE`` writes one line for every conditional branch delivered on the committed path:
its trace step, the conditional predictor's direction at the lookup, the delivered and the
resolved direction, and the lookup behind the prediction (slot found, hit, override, synced,
confidence, count and trip, and whether the entry last left sync at a misfetched block), for the
gain study of ``make lp-gain-shares``. That target runs the ahead model with the same dump
(``--step-dump``) and charges every branch whose gain from the loop predictor differs between the
model and the design to the cause that the design's lookup shows.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Cover point
     - Case
     - Test expected to hit it
   * - ``gm_ifu_cov.c_lp_override_used``
     - a standing block whose reached slot takes the override
     - ``lp_counted_on``
   * - ``gm_ifu_cov.c_lp_override_wrong``
     - a record whose override direction was wrong
     - ``lp_replace_queued``
   * - ``gm_ifu_cov.c_lp_allocation``
     - an invalid entry allocated
     - ``lp_counted_on``
   * - ``gm_ifu_cov.c_lp_restore``
     - counts loaded from a checkpoint row
     - ``lp_counted_on``
   * - ``gm_ifu_cov.c_lp_correction``
     - a correction applied to a block that hit
     - ``lp_exit_in_flight``
   * - ``gm_ifu_cov.c_lp_saturation``
     - a speculative count at 4,095
     - ``lp_flush_warm`` (its 1,500-iteration loop saturates at each of its 14 exits)
   * - ``gm_ifu_cov.c_lp_both_slots_hit``
     - a standing block with both slots hit
     - ``lp_two_close``

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Testbench event (``--loop-need``)
     - Case
     - Rows that require it
   * - ``override``, ``confident``
     - an entry reaches confidence 3 and its override is used
     - ``lp_counted_on`` and its FTQ twins, ``lp_diff_start``, ``lp_partition_owners``
   * - ``allocation``, ``allocation_in_flight``
     - an allocation while blocks that hold the branch are in flight
     - ``lp_counted_on``, ``lp_counted_multi_on``, ``lp_replace_queued``, ``lp_redirect_young``
   * - ``tag_fix``
     - a standing block whose slot takes the override, selected from the BTB way that its
       predecessor did not name because only that way matched (``gm_iag_way_hit`` and
       ``gm_iag_way_q``), the case that a tag correction handled before the late way select
     - ``lp_replace_queued``
   * - ``both_ways``
     - the same with both BTB ways matching, where the named way wins
     -
   * - ``x_in_flight``
     - a redirect at a corrected block X whose lookup hit an entry whose count X's own restore
       changed, that is with iterations of the loop in flight on the squashed path
     - ``finding_loop_x_redirect``
   * - ``both_slots``
     - inner back edge in slot 0 and outer back edge in slot 1 of one block
     - ``lp_two_close`` and its FTQ twins
   * - ``replaced_record``, ``failed_allocation``
     - records of a replaced entry still queued, and allocations that only age the set
     - ``lp_replace_queued`` and its FTQ twins
   * - ``restore``
     - mispredicted exits with wrong-path iterations in flight, and injected redirects
     - ``lp_exit_in_flight``, ``lp_injected_redirects`` and their FTQ twins
   * - ``young_redirect``, ``selection_redirect``
     - a redirect within two cycles of its block's stand, before its checkpoint row is written, and
       a redirect of a block still in final selection, with commits held so that blocks wait there
     - ``lp_redirect_young`` and its FTQ twins
   * - ``flush``, ``discarded``
     - FLUSH.LP or a POLICY change under traffic, with records from before it discarded
     - ``lp_apb_changes``
   * - ``disabled_record``
     - records that reach the loop predictor with LP_EN cleared
     - ``lp_counted_off``
   * - ``flush``
     - FLUSH.LP written once the loops of ``lp_flush`` are warm (``--lp-flush-phase``)
     - ``lp_flush_warm``, ``lp_flush_warm_off``

Restart without a structural bubble
-----------------------------------

Each finding of the design review of this restart has a directed top-level row. The row counts
the occurrences of its case and fails below its minimum, and it runs with ``--loop-check``, so the
committed stream, the history, the stack pointer and top after every redirect, the loop lookups
and the loop counts are compared with the models as in every other row.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Option
     - Case counted
     - Row
   * - ``--misfetch-then-older N``
     - a misfetch of entry m, then a mispredict of the slot 0 conditional of entry m, presented
       with its architectural outcome once the corrected block has been delivered
     - ``finding_misfetch_then_older``
   * - ``--min-hold-first N``
     - a back-end redirect with a valid block and no FTQ room in final selection in the cycle the
       redirect is applied (``gm_iag_valid_p0`` high, ``gm_ftq_room_p0`` low)
     - ``finding_hold_first_ftq8``
   * - ``--x-redirect N``
     - a mispredict at a conditional branch of the corrected block X of an injected taken
       mispredict, before that branch resolves (with the ``x_in_flight`` event above)
     - ``finding_loop_x_redirect``
   * - ``--return-x N``
     - a not-taken slot 0 mispredict followed in its block by a return, whose corrected block
       after the rest of the block is a return target committed at least 16 times; the row
       fails on a misfetch of that target's entry
     - ``finding_return_target_x``
   * - ``--trap-owner-flush N``
     - a trap or trap return of the program that changes the owner with PART_EN set and applies
       FLUSH.BTB, written before it; every taken prediction after it must carry a target that
       its owner trained after the flush, with no settling cycles
     - ``finding_trap_owner_flush``
   * - ``--min-both-ways N``
     - a block that advances from final selection with both BTB ways matching its start
       (``gm_iag_way_hit`` equal to 3); the row fails when such a block (its entry taken from
       ``gm_iag_idx_q``) misfetches after the first quarter of the run
     - ``finding_both_btb_ways_small``
   * - ``--misfetch-moved N``
     - of the cases of ``--misfetch-then-older``, those whose misfetch restore changed the count of
       a synced loop entry, so that a row m written from the wrong path would load a count that the
       count check sees
     - ``finding_misfetch_then_older_loop``
   * - ``--held-loop-hits N``
     - of the cases of ``--min-hold-first``, the corrected blocks that hit a loop entry when they
       advance, so that a count applied twice shows in the counts or the lookups; every row of
       the option also fails on a misfetch in a warm window opened with such a hold
     - ``finding_hold_first_loop_ftq8``
   * - ``--return-mispredict-x N``
     - a mispredict of a return whose resolved target has been committed at least 16 times as a
       block start; the row fails on a misfetch of the corrected block's entry
     - ``finding_return_mispredict_x``
   * - ``--trap-owner-disable N``
     - as ``--trap-owner-flush``, but the traps alternately clear and set BTB_EN instead of
       flushing; while BTB_EN is clear no direct transfer may be predicted taken, with no
       settling cycles
     - ``finding_trap_owner_disable``

Loop predictor status registers and gain
----------------------------------------

With ``--lp-status N`` the testbench reads and clears LOOP_OVERRIDES and LOOP_WRONG with gaps of 0
to N cycles between accesses, with reads of STATUS and clears of MISFETCHES among them, and counts
the pulses on ``gm_lp_stat_ovr`` and ``gm_lp_stat_wrong`` in every cycle. A pulse must come in a
cycle in which ``gm_lp`` takes a record from the training queue, because the specification counts a
record in that cycle. Every read must then equal the pulses since the last clear of its register,
with the pulses of the read's own access cycle counted and those of a clear's own access cycle kept
after the clear, so that no count is lost or counted twice at a read or a clear. The final reads
come after the training queue has drained. The row fails unless at least 20 reads and 20 clears meet
a pulse in their own access cycle and as many in the cycle before. For a failing run the testbench
also prints every pair of fixed delays, from a pulse to the read and to the clear, that would explain
all the reads. The status rows do not run ``--loop-check``, whose reads expect the totals since
reset. The saturation at 0xFFFFFFFF is not reached by any row.

With ``--lp-status-timed N`` the accesses are placed on the cycle of an increment instead. The
testbench holds the commit port until ``gm_lp`` has taken every record and the bus is idle, then
commits the oldest block alone, and queues the access so that its access cycle is the cycle in which
``gm_lp`` takes that block's record. The delay from the commit to the take is learned from the
first such commit and again from any commit whose record is taken at another cycle. A block is
chosen by what its stand showed at ``gm_lp``: an override that its exit reaches for accesses to
LOOP_OVERRIDES, and such a slot that the back end then resolved as a mispredict for LOOP_WRONG. The
four kinds (read and clear of each register) take turns, and every clear is followed by a read.
Every read is compared exactly with the rule above. The row fails unless N accesses of each kind
met an increment of their register in their access cycle. It also counts the reads that a counter
would get wrong if it lost the increment of a read's own cycle or of a clear's own cycle, and fails
if either count is zero.

With ``--lp-gain`` the testbench runs the row's program and then each program named, every one
from a reset, once with LP_EN set and once with it cleared. It counts the mispredicts of
conditional branches presented on the resolve port, and the row fails unless their sum is lower
with LP_EN set. With ``--ctrl-rewrite`` both runs of a program start with a CTRL write and a
serializing commit, so that they differ only in LP_EN. ``lp_gain_loop_programs`` runs ``loops`` and ``loop_counts``, the programs of the
``make accuracy`` set whose conditional branches close loops of fixed trip counts. The other
programs of the set run loops whose trip count changes from call to call (``long_history``) or
loops that exit only a few times (``bw_loop``, ``quicksort``). The row simulates about 172,000
cycles, the most of any loop row, and took 236 s to 587 s on the shared machine, against the
600 s limit of a row.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Row
     - Case
   * - ``lp_status_counters``
     - accesses 0 to 7 cycles apart on ``lp_status``, whose two short loops are overridden at nearly
       every block and mispredicted by the override once every eighth pass
   * - ``lp_status_counters_small``
     - the same at the small build with decode stalls, refetches and gaps of 0 to 3 cycles
   * - ``lp_status_counters_context_changes``
     - the same with decode stalls and PART_EN set while serializing commits change CTX, the table
       enables and the flushes about every 1,000 cycles
   * - ``lp_status_counters_apb_changes``
     - the same while LP_EN, POLICY and the flushes, FLUSH.LP among them, change under traffic
   * - ``lp_gain_loop_programs``
     - ``loops`` and ``loop_counts`` with LP_EN set and cleared

Partitioning and valid checks
-----------------------------

Every predictor lookup is checked at the point where its hit is decided. With PART_EN set, an
entry that hits must carry the owner that was current when its row was read, which is the
owner of the cycle before the compare, and it must come from a valid entry of a valid row. An
owner change restarts cold, so a stage read under the old owner is never valid under the new
one. The ITLB and cache hits are checked against their valid bits.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Lookup
     - Owner check
     - Valid check
   * - BTB way 0 and way 1, entry entering the middle stage
     - ``a_way0_hit_owner``, ``a_way1_hit_owner``
     - ``a_way0_hit_valid``, ``a_way1_hit_valid``
   * - ``gm_ijp``, way hit entering the k-1 stage
     - ``gm_ijp_part_sva.a_hit_owner`` (row owner)
     - ``gm_ijp_part_sva.a_hit_valid``, ``gm_ijp_sva.a_hit_row``
   * - return-decode table, hit at p0
     - ``a_ret_hit_owner``
     - ``a_ret_hit_valid``
   * - two-ahead table, hit at p1
     - ``a_two_hit_owner``
     - ``a_two_hit_valid``
   * - bimodal, counters used at p3
     - ``gm_cbp_bim_sva.a_ok_owner`` (row owner)
     - ``gm_cbp_bim_sva.a_ok_valid`` (half-row valid)
   * - tagged tables, candidates at p3
     - ``gm_cbp_table_sva.a_hit_owner``
     - ``gm_cbp_table_sva.a_hit_valid_row``
   * - ITLB, fetch and prefetch ports
     -
     - ``a_match_valid_f0``, ``a_match_valid_pf``
   * - cache tags at F1
     -
     - ``a_hit_valid_line``

Each owner check was made to fire by removing the owner compare of its table in a copy of the
RTL and running ``apb_mode_changes_small``. The valid checks were made to fire the same way by
removing the valid term: the return-decode, two-ahead and bimodal checks in
``apb_mode_changes_small``, the BTB checks in ``smoke_loops`` and the ``gm_ijp`` entry check in
``apb_mode_changes``, the ITLB check in ``vm_sv39_pages`` (prefetch port first) and the cache
check in ``smoke_loops``. These copies are not kept in the repository.

L2 and hint port models
-----------------------

The L2 model answers every burst after a latency drawn uniformly from a range, and marks the
burst with ``gm_ifu_r_user`` bit 0 on both beats when it had to fetch the line from beyond L2.
It holds lines up to its capacity and replaces the least recently used one. A line is held
once a burst or a hint has fetched it. A burst for a held line takes the hit latency, a burst
for a line that is not held takes the miss latency and sets RUSER, and a burst for a line that
a hint is still fetching waits for that fetch (at least the hit latency) without RUSER. A reset
of the block leaves the held lines as they are. A line outside the program's memory is answered
with DECERR and is never held.

The hint port model takes a hint in a cycle with ready high and starts a fetch of the line from
beyond L2, which ends after a miss latency and makes the line held. It drops the hint when the
line is held or already being fetched, or when 8 hint fetches are open. Ready is drawn every
cycle from its own random stream, so that the other models draw exactly as they do without the
hint port, and it is high in reset.

The defaults keep the latencies of rows that do not ask for the capacity model: the capacity is
larger than any program, and the miss latency equals the hit latency, so a row sees the latencies
it saw before RUSER existed and only its first access to each line is marked.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Option
     - Default
     - Meaning
   * - ``--l2-latency MIN,MAX``
     - 4,30
     - hit latency in cycles, from the address handshake to the first beat being offered
   * - ``--l2-miss-latency MIN,MAX``
     - the hit latency
     - latency of a burst or hint fetch for a line that is not held
   * - ``--l2-lines N``
     - 16,384 (1 MB)
     - capacity in 64-byte lines
   * - ``--beat-rate P``
     - 800
     - chance in 1,000 that a due beat is offered in a cycle (ARREADY is high with 850 in 1,000)
   * - ``--l2-interleave``
     - off
     - beats wait until four bursts are open and due or the oldest has waited 32 cycles, and first
       beats go before second beats, so that four bursts end in consecutive cycles
   * - ``--l2-first-beats``
     - off
     - first beats go before second beats without waiting, so that bursts that are due together end
       in consecutive cycles
   * - ``--hint-ready P``
     - 900
     - chance in 1,000 that ``gm_ifu_hint_ready`` is high in a cycle
   * - ``--hint-hold START,CYCLES``
     - none
     - ready held low from cycle START for CYCLES cycles (repeatable)

Every row prints its fetch stall cycles (``gm_ftq_fetch_valid_f0`` high with
``gm_icache_fetch_ready_f0`` low), its L2 misses seen by fetch (bursts whose last beat carried
RUSER), its cycles out of reset and its hints sent, with the counts of both models (misses, reads
that joined a hint's fetch, replaced lines, hints fetched and dropped). Rows with a prefetcher
option put them in the verdict line, the others in the log.

Temporal prefetcher
-------------------

The temporal prefetcher is checked by a transaction-level model (``dv/model/gm_tpf_model.cpp``,
driven by ``dv/tb/gm_tb_tpf.cpp``), enabled by ``--tpf-check``. The model keeps its own history of
2,048 records, an index of 256 sets of 8 ways with the specification's set, tag and replacement,
the stream with its end, first-record check and ahead count, the window and the hint queue.

Triggers and fills are derived at the ports and timed by the boundary that the specification
names. Every trigger (``gm_icache_tpf_trig_valid``) must be followed by a burst with ARCACHE
0b1111 for its line, and every such burst must have had a trigger. The owner of a trigger is the
owner in effect in its cycle, and in the cycle that applies a change it is the owner from before
the change. The window answer of every trigger is computed by the model and compared with
``gm_tpf_trig_hit``. A burst becomes an expected fill when its last beat is taken with OKAY on
both beats and it was not poisoned, with the L2-miss bit from RUSER of its last beat, the hinted
bit from its trigger's answer and the record-enable bit from the flushes since its trigger. Fills
(``gm_icache_tpf_fill_valid``) must come in the order of the last beats, and their line and
fields are compared with the expected ones. The model records the expected fill, not the design's.
Each lookup that hits (``u_tpf.gm_tpf_restart``) restarts the model's stream, and each push
(``u_tpf.gm_tpf_push_valid``) must be the line that the model's stream reads next, with the ahead
count below 8 and room in the hint queue. The presented hint must be the oldest line of the
model's hint queue, it must stay until it is sent, and the sent hint leaves the queue.
``TPF_HINTS``, ``TPF_HINTED_FILLS`` and ``TPF_TRIGGER_DROPS`` are read about every thousand cycles
and once more after the trace, when no trigger has come for 64 cycles or 2,000 cycles have passed.
Each read is compared with the counts since the last reset. Hints must equal the hints sent, hinted
fills must lie within the model's count, and drops may exceed neither the triggers that could have
found the queue full nor the queued triggers less the restarts, because every restart takes one
queued trigger. With ``--tpf-drop-count`` the read after the trace must also reach the queued
triggers whose line was in the index as it stood at the trigger, less the restarts and four for
every change that cleared the queue, and the row fails when a trigger came within 64 cycles of
that read.

Where the specification leaves the order or the cycle free, the model keeps every outcome it
allows. A lookup may see the records of fills reported after its trigger, so it is evaluated
with and without them. A lookup that hits may belong to the oldest queued trigger that can hit,
or to a younger one when every trigger before it can have missed or been dropped, and the first
push settles which. A burst whose fill was not yet reported when a ``fence.i`` was applied, or whose
trigger came in that cycle, may be poisoned. A burst whose fill was not yet reported when FLUSH.TPF
was applied may have lost its record-enable bit, and a record reported within 10 cycles before a
flush or a disable may have been dropped. The model
also uses bounds that the specification does not give: a trigger not looked up within 64 cycles
is taken as looked up, and a lookup that had to hit and restarted nothing by then fails the row;
a stream that owes a push and has room pushes within 64 cycles; a trigger issues its burst within
400 cycles; and a fill is reported within 64 cycles of its last beat.

Directed stimulus is chosen with ``--tpf-case``. ``hold`` holds ready low for 300 cycles behind a
busy stream and then applies FLUSH.TPF, in the next round a clear of TPF_EN and in the third an
owner change, each with a hint presented. ``flush_miss`` applies FLUSH.TPF while a cacheable burst
is open, every few thousand cycles. ``partition`` turns PART_EN over with the stream busy and no
owner change. ``cache_off`` clears IC_EN for 6,000 cycles after the first pass. ``owners`` sets
PART_EN and switches CTX between 0 and 5 every 4,000 cycles. ``reset`` resets the block while a
hint is presented, and ready is high in the first cycle after the reset. ``--tpf-compare`` runs the
program with TPF_EN clear, then resets and clears the L2 model and runs it again with TPF_EN set,
and fails unless the second run has fewer L2 misses seen by fetch after the first pass (from the
second time the program reaches its ``tpf_pass`` label). ``--tpf-off`` runs with TPF_EN clear.

A row names the events it must reach with ``--tpf-need``, and fails when one was not reached.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Event
     - Case
     - Rows that require it
   * - ``stream``, ``advance``
     - a lookup that restarts the stream, a trigger found in the window
     - ``tpf_kernel_compare``, ``tpf_kernel_check`` and most other rows
   * - ``shared_line``
     - a stream restarted by the line that two sequences share (``tpf_shared`` label)
     - ``tpf_shared_line``
   * - ``long_stream``
     - one stream pushes more than 16 lines, twice the window
     - ``tpf_long_sequence``
   * - ``wrapped``, ``stale``, ``first_record_failed``
     - more than 2,048 records, an index entry whose history position was overwritten, and the
       first-record check stopping the stream
     - ``tpf_history_wrap``
   * - ``consecutive_fills``
     - four fills reported in consecutive cycles
     - ``tpf_interleaved_fills``, ``tpf_review_full_trigger_queue``
   * - ``trigger_burst``
     - three queued triggers within 16 cycles after four fills in consecutive cycles, while the
       fills' records take the index port (``--tpf-no-drops`` fails on any drop)
     - ``tpf_review_full_trigger_queue``
   * - ``hint_queue_full``
     - four lines in the hint queue
     - ``tpf_kernel_check``
   * - ``late_hinted_record``
     - a recorded fill whose hinted bit is set and whose line has left the window
     - ``tpf_review_late_hinted_fill``
   * - ``kept_flush``, ``kept_disable``, ``kept_owner``
     - FLUSH.TPF, a clear of TPF_EN and an owner change applied while a hint is presented and ready
       is low
     - ``tpf_hint_port_held``
   * - ``flushed_miss``
     - a fill with RUSER set whose record-enable bit a flush cleared
     - ``tpf_review_flush_outstanding``
   * - ``partition_change``
     - PART_EN changed without an owner change while the stream or the hint queue is busy
     - ``tpf_review_partition_change``
   * - ``uncached``
     - bursts made while IC_EN is clear
     - ``tpf_review_cache_disabled``
   * - ``owner_checked``
     - pushes checked against the current owner while PART_EN is set
     - ``tpf_owners_partitioned``
   * - ``poisoned``
     - a cacheable burst poisoned by ``fence.i``
     - ``tpf_fence_i_outstanding``
   * - ``error_burst``
     - a cacheable burst answered with an error
     - ``tpf_axi_error``
   * - ``reset_mid_stream``
     - a reset while a hint is presented and the stream is reading
     - ``tpf_reset_mid_stream``

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Cover point
     - Case
     - Test expected to hit it
   * - ``gm_tpf_sva.c_stream_started``
     - a lookup restarts the stream and its first record holds the trigger's line
     - ``tpf_kernel_check``
   * - ``gm_tpf_sva.c_window_advance``
     - a trigger found in the window
     - ``tpf_kernel_check``
   * - ``gm_tpf_sva.c_first_record_failed``
     - the first-record check stops the stream
     - ``tpf_history_wrap``
   * - ``gm_tpf_sva.c_hint_queue_full``
     - four lines in the hint queue
     - ``tpf_kernel_check``, ``tpf_hint_port_held``
   * - ``gm_tpf_sva.c_trigger_dropped``
     - a trigger dropped by a full trigger queue
     - ``unit-tpf`` only, excluded from ``make coverage`` (no top-level row drops a trigger, see Known issues)
   * - ``gm_tpf_sva.c_hinted_fill_recorded``
     - a recorded fill whose hinted bit is set
     - ``tpf_review_late_hinted_fill``
   * - ``gm_fifo_sva.c_full``
     - a full queue, in any instance of the common FIFO (the hint queue of ``gm_tpf``)
     - ``tpf_kernel_check``
   * - ``gm_fifo_sva.c_clear_busy``
     - a clear of a queue that holds entries (the hint queue kept at a flush)
     - ``tpf_hint_port_held``
