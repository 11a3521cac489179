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
when RTL line or branch coverage is below 90%, when a cover point was never hit, when a
simulator build or a program trace fails, or when a test leaves no coverage file. A test that
fails its own checks still counts, and the run names it. Points of one checker in the three
configurations are merged.

Definitions
-----------

The FTQ level of a redirect is taken from the occupancy in the cycle before it, because a
restart already counts its corrected block in its own cycle. The redirected entry and the block
in the final-selection register are always counted, so the FTQ is empty at two entries or
fewer. It is full at FTQ_ENTRIES - 1 entries or more, which leaves at most the reserve entry.
A tag correction is counted with the redirects in ``cg_redirect_ftq``. The top-level testbench
counts one in each cycle in which ``gm_iag_tagfix`` and ``gm_iag_hit_other`` are both high.

The restart rows count a redirect as warm when its corrected block and the four blocks after it
start at addresses where committed blocks have started, the cache took every one of them when it
was offered and none waited for an FTQ entry. The corrected block of a not-taken mispredict is
counted at the start of its own block, because its rest is predicted from that block.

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
   * - ``cg_redirect_ftq.kind_by_level.tag_correction_x_empty``
     - BTB tag correction with the FTQ empty
     - ``smoke_loops``
   * - ``cg_redirect_ftq.kind_by_level.tag_correction_x_full``
     - BTB tag correction with the FTQ full
     - ``loops_small``
   * - ``cg_redirect_ftq.kind.*``, ``cg_redirect_ftq.level.*``
     - each redirect kind and each FTQ level on its own
     - ``smoke_loops``, ``random_loops``, ``smc_fence_i``
   * - ``gm_ifu_cov.c_redirect_reads_in_flight``
     - redirect while the reads for the blocks ahead are in flight: every stage of the conditional predictor, the BTB and the indirect predictor valid
     - ``smoke_loops``
   * - ``gm_ifu_cov.c_tag_correction``
     - BTB tag correction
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
``gm_lp_dir_p0`` and ``gm_lp_meta_p0``. A block that waits in final selection keeps the model's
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
     - a tag correction (the other BTB way hit) on a block whose slot takes the override
     - ``lp_replace_queued``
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
