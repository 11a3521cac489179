Known issues
============

Each line names a failing test, a missed target, a weakness or a step that was not run, with its
reason. A failing test stays in the suite and is listed in ``dv/known_failures.txt``, so that
``make ci`` reports it as known instead of failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``review08_restart_per_kind``
     - The restart target is missed (see below), so the measurement fails. The test runs every redirect kind and finds no other fault.
   * - ``restart_per_kind_ftq8``, ``restart_per_kind_ftq64``
     - The same measurement with an FTQ of 8 and of 64 entries misses the target for the same causes. At 8 entries 239 of 304 redirects on warm tables meet it, at 64 entries 311 of 356.
   * - ``restart_kind_serialize``
     - After a serializing commit that carries no command and changes no mode, the restart address lies inside the committed block B(m) and was never the start of a block. It is fetched as a block X of its own, predicted from X's own BTB entry in the restored row m, so the first commit that restarts at an address finds no entry, X falls through, and its misfetch is raised while the fourth or fifth of the five blocks is due. A later commit at the same address is predicted while the entry stays. Predicting X from B(m)'s record would need the tables one block behind row m and X's outcomes in the history only after the redirect, which the specified chain does not provide.
   * - ``restart_fault1_misfetch_7103``, ``restart_fault1_misfetch_7105``
     - Every instruction is committed equal to the trace, but only 43 and 48 redirects meet a pending misfetch in the next cycle, against the row's minimum of 50. Because the misfetch request is registered one cycle after the check, a misfetch comes 6 cycles after its fetch instead of 5, and only one of the jump blocks of ``restart_misfetch`` misfetches before the return mispredict squashes it, where two did before. The same seeds reached 198 and 190 on commit ``7f47ab8``, before that change. No design fault was found, and the stimulus was not changed.
   * - ``table_long_history``
     - After warm-up the design makes 301 conditional mispredicts in 200 rounds against a bound of 50, the count that a predictor with at most 128 outcomes of history must make. The model in ahead mode loses the same branches (488 over the run, against 40 without ahead indexing), and in that model the loss appears between spans of 100 and 150 outcomes. The same kernel with a span of 100 (``table_mid_history``) makes one mispredict in 300 rounds, and the test 310 outcomes after its twin in ``long_history`` is predicted, so the loss depends on the pattern. It has not been analysed further.
   * - ``lp_counted_on``, ``lp_counted_multi_on``, ``lp_two_close``, ``lp_diff_start``, ``lp_exit_in_flight``, ``lp_partition_owners`` and their FTQ twins, ``lp_refetch_mid_loop``, ``lp_flush_warm``
     - Loop exits stay mispredicted after the warm-up while the model agrees with the design in every lookup and count, so the rows fail on the specification. The first iterations of a loop are predicted not taken while the BTB is cold and resolve taken, and the allocation rule (any mispredicted slot that missed) gives the branch an entry that continues on not taken, one per record in flight. Between exits every taken iteration counts as an exit of one iteration, the entry learns a trip count of 1 and reaches confidence 3, and its override predicts taken at every real exit and not taken right after it. ``lp_counted`` mispredicts 54 of 115 exits with LP_EN set against 38 with it cleared, ``lp_two_close`` 113 of 113 against 21. A FLUSH.LP after the loops are warm (``lp_flush_warm``) does not help, because the conditional predictor still predicts some iterations not taken, and the first record after the flush (cycle 4074) allocates from such an iteration.
   * - ``lp_no_bypass_straddle``, ``lp_no_bypass_straddle_small``, ``lp_apb_changes_small``, ``lp_apb_changes_large``
     - With POLICY set, a block whose only conditional is a straddling branch in slot 1 at offset 0 (decode information 0x108000) increments the count of the entry it hits when it stands with that slot taken, although taken is the entry's exit direction and the design's own correction zeroes the count for the same direction. The bound checker's ``a_count_update`` fires on the same cycle (``lp_no_bypass_straddle``, entry 8, cycle 207).
   * - ``lp_restart_per_kind``, ``lp_restart_per_kind_off``
     - The restart target is missed as in ``review08_restart_per_kind``, with LP_EN set (256 of 301 warm redirects meet it, 2.49 bubbles in five blocks) and cleared (263 of 313, 2.48). Every loop predictor check of the rows passes.

Weaknesses found outside the suite
----------------------------------

These were found by seed sweeps, by probe builds or by reading the compiled programs, and are
not rows of the test list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``lp_diff_start`` (seed 210) on the design merged from ``lp-integ`` at ``7487346``
     - A block fetched from final selection while it waited there changed its slot 0 override before it stood, because a training record raised and then cleared the entry's confidence. The block was delivered exiting at slot 0 (0x80000050 to 0x80000058) and stood exiting at slot 1, and the next block was delivered from 0x80000040 (cycle 24896). The row passes this point on the design merged at ``0b611e0``, where training takes one more cycle, which may only hide it.
   * - ``lp_replace_owner_change`` without reads during the run, on the design merged at ``7487346``
     - LOOP_OVERRIDES read 0x28ff at the end while the status outputs pulsed 0x2900 times. Not reproduced on the design merged at ``0b611e0``, and the cycle was not isolated.
   * - ``lp_injected_redirects_small`` on the design merged at ``7487346``
     - A serializing commit after a not-taken mispredict in the same block corrected slot 0 with its predicted direction (taken), although the path reached the serializing instruction through slot 0 not taken. The specification says such slots are reached in their predicted directions, which is ambiguous after a correction, and the model follows the path. Not reproduced on the design merged at ``0b611e0``.
   * - ``restart_random`` with the warm-misfetch check (``--no-warm-misfetch``), seed 151
     - 15 misfetches on warm code, one of them on the corrected block and 6 later in an epoch begun by a back-end redirect. The same check finds none on ``restart_kinds`` with or without redirects. They cost fetch bandwidth, and no instruction is lost or repeated.
   * - ``restart_fence`` with ``--measure reconfig``, L2 latency 2 to 30 and walk latency 1 to 20, seeds 111 and 112
     - The longest reconfiguration is 25 and 26 cycles, counted to the fetch of the restart block. The restart block after ``fence.i`` or ``sfence.vma`` waits for its fill or its walk, and the 24-cycle limit makes no exception for them. The rows in the suite run with short latencies, as ``reconfig_time_vm`` does.
   * - ``calls`` at ``-O2``
     - The compiler turns ``depth`` into a loop, so ``deep_recursion_small_stack`` and ``model_calls`` recurse at most 12 levels (``fib``), four past the 8 entries of the small build and never past the default 32. ``deep_recursion`` recurses 300 to 305 levels.
   * - Stack top after a redirect
     - The testbench compares the stack top only while the reference model knows it. A squashed path can overwrite any entry below the two that a repair restores, and the blocks it predicted are not all delivered, so the model treats every deeper entry as unknown until a block predicted after the repair pushes into it. In ``deep_recursion_small_stack`` the top is skipped in 146 of 423 checks, in ``callret_apb_changes_small_504`` in 71 of 6,162 (``make test-top`` on the final RTL). The pointer is compared after every redirect.
   * - Returns at count zero
     - The reference model checks every delivered return against the count and the filled state of the stack. A squashed path can fill the stack with blocks that were selected but never delivered, so after a squash the model leaves a return at count zero unchecked while those blocks could have reached the depth. It assumes at most two such blocks more than there are FTQ entries, and at most one for each cycle after the cycle in which the stack was cleared, up to the repair cycle of the squash. With 8 FTQ entries and an 8-entry stack the first limit never applies, so a return at count zero is checked only while every squash since the clear was repaired within seven cycles of it. In ``ras_fill_squashed_small`` the misfetch of the first user block after the owner change is repaired seven cycles after the clear, and a misfetch one cycle later would leave all 12 of its returns at count zero unchecked. In the logs of ``make test-top``, ``ras_filled_apb_clear_small`` leaves 1,617 of 1,832 returns at count zero unchecked and ``ras_filled_apb_clear`` 984 of 1,699. The predicted target is compared only while the top entry is known, as for the stack top above (103 of 1,848 returns in ``ras_filled_recursion``).
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters, although their entries no longer hit for each other when they were reached by different B(k-3) or B(k-2).

The top-level rows with random stimulus were run with seeds 7101 to 7110, each row at its own
build and with only its seed changed. The model rows and the rows with ``--measure`` were left
out, and so were the six ``table_`` rows, ``smoke_loops``, ``second05_sfence_512g`` and
``second06_non_canonical_pc``, which have no random stimulus option, and ``reset_outputs_quiet``,
which checks the ports over its first 400 cycles. Rows that differ from another only in their
seed (``walker_faults_302``, ``walker_faults_312``, the seven ``walker_faults_70NN`` rows and
``walker_faults_refetch_mispredicted_312``) were run once as the row they repeat. That makes 62
rows (38 at the default build, 19 at the small and 5 at the large) and 620 runs. The sweep was
made twice.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - Commit
     - Runs
     - Passed
     - Failures
   * - ``7f47ab8``
     - 620
     - 618
     - ``owner_isolation`` with seed 7110 and ``owner_isolation_small`` with seed 7101
   * - ``aa92545`` (``618a393`` with the owner fix of the testbench)
     - 620
     - 618
     - ``restart_fault1_misfetch`` with seeds 7103 and 7105 (see Failing tests)

The two ``owner_isolation`` runs committed the whole trace with every checked prediction correct
for its owner, but the random choice of owner never chose one of the four, so the test failed
its own count of active owners. The testbench now chooses an owner not yet chosen first. Both
seeds are rows of their own (``owner_isolation_7110`` and ``owner_isolation_small_7101``) and
pass, and every ``owner_isolation`` run of the second sweep passed. Neither sweep found a
mismatch of the committed stream, a lost or repeated block, a history, pointer or stack-top
mismatch, a hang or an assertion.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Target
     - Required
     - Measured (target that measured it)
     - Reason
   * - Restart
     - corrected block at the cache the cycle after the redirect, at most one bubble in the first five blocks
     - corrected block after 1.00 cycles on average over 1,080 redirects, at most 3 (one indirect call); 274 of the 329 redirects on warm tables with a free entry and a ready cache meet the target, 327 of 1,080 over all, 2.4 bubbles in five blocks over all (``make test-top``, ``review08_restart_per_kind``)
     - A redirect counts as warm when none of its first five blocks saw a BTB miss, a misfetch, a full queue or a cache that was not ready, and the test prints the figure with and without that condition. A taken redirect spends its one allowed bubble in r+2, where X's successor is selected, so any tag correction in its next blocks misses the target. The tag corrections come from the BTB way that a block's entry predicts for its successor, and the same transitions are corrected in runs without redirects, so the way training of ``gm_btb`` decides most of the remaining misses. The others see a table stall in the same blocks. Every refetch meets the target. The run had 1,554 redirects, 663 of 686 warm ones meeting the target, before the return stack predicted past its depth: most return mispredicts, which met the target, are gone, so the warm share fell. Two design attempts were made.
   * - Layout timing of ``gm_iag``
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr``)
     - worst setup slack -59.2 ps at the slow corner on the final RTL (``make pnr``, commit ``0b4b964``); the best layout of the unit reached -32.4 ps with 15 failing ends (commit ``5eef98d``, before the redirect-order corrections and the validity of the stack in the repeated selection)
     - The failing ends are bits of ``gm_iag_fast_pc_q`` and ``gm_iag_req_target_q`` in ``gm_iag_rdrq``, reached from ``gm_ftq_res_pc`` and ``gm_ifu_res_offset``. The restart address of a not-taken branch that ends at a line end takes the line number plus one, and synthesis builds that increment as a ripple. About 1.8 ns of the 2.0 ns path are hold buffers: the capturing flops see about 450 ps of clock insertion delay while the inputs may change 50 ps after the edge, and the buffers that hold needs at the fast corner are about three times slower at the slow corner. Hold, the fast corner, routing and the equivalence check pass. The unit was laid out at -181.8 ps on commit ``eb0463e``, at -65.7 ps after the restart chain was rebuilt, at -32.4 ps after the second attempt at its port paths, and at -59.2 ps on the final RTL. A variant that increments the line in the repair cycle met every output port but missed 27 register ends by up to 53.6 ps. Two attempts were made.

Training records dropped on the program set
-------------------------------------------

A record that commits while the 16-entry training queue is full is dropped for every table.
``make accuracy`` prints the drops of each program and charges each drop to the queue consumer
that still holds the oldest record, and inside ``gm_cbp`` to the table whose engine held the
record being dispatched. Over the sixteen programs 7,505 records were dropped on the final RTL,
against 16,572 on the RTL before the return stack predicted past its depth and the misfetch
request was registered. The fall, mostly in ``quicksort`` (5,783 records held by table 0 of
``gm_cbp`` before, 134 now), was not traced to one change.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Held by
     - Drops
     - Cause
   * - ``gm_cbp``
     - 482
     - 286 were also charged to the engine of table 0, the first choice for an allocation, which holds an operation and a waiting one after a run of mispredicts (134 in ``quicksort``, 69 in ``graph_search``, 47 in ``huffman``).
   * - ``gm_btb``
     - 6,857
     - Most are in ``long_history`` (4,520) and ``bytecode`` (1,642). The BTB makes one or two read-modify-write operations for a record that needs them, one record at a time.
   * - ``gm_ijp``
     - 163
     - The indirect predictor trains in cycles that the prediction read leaves free, steals a cycle when the queue is urgent, and steals after 32 waiting cycles.
   * - ``gm_dip``
     - 11
     - Not analysed.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout on the final RTL
     - ``make pnr`` laid the units out on four commits (``ce2791e`` for ``gm_cfg``, ``gm_btb``, ``gm_icache``, ``gm_dip`` and ``gm_itlb``, ``618a393`` for ``gm_ijp`` and ``gm_ghm``, ``a5faa7d`` for ``gm_align``, ``0b4b964`` for the rest). Each unit's own RTL, and the include files and common modules it reads, are the same at its commit and at the release, except one comment line in ``gm_iag_rdrq.v``, but the twelve units were not laid out from one commit in one run.
   * - Layout of the whole block
     - Not run. The block is laid out unit by unit (``make pnr``), so the paths between units are timed only against the port delays of the constraint file.
   * - Gate-level tests
     - Only ``smoke_loops`` and the reset from an unknown state are run on the synthesized block (``make gate``).
   * - Findings of the last design review without a test
     - Three findings were not checked against the RTL and have no test: a misfetch or a repair of the block still held in final selection meeting that block's own record rewrite on the same FTQ entry, the return-table address in the repair of a block that never left final selection, and whether a redirect's clear of the fetched flags can make X's successor come through the queue a cycle late. Their severity as reviewed is a restart-target miss or prediction quality, not data loss. The fixes of the two arbitration faults (the drop point kept at the oldest redirect, the misfetch named by the first halfword of its block) have no directed top-level test. See ``doc/design_review.rst``.
   * - Waived mutants m26 and m27
     - No input sequence tells them apart from the design (see ``dv/mutants_waived.txt``). Both are proved on the current RTL by ``make mutants-equiv``, which applies each row to a copy of the RTL. m27 is proved by the equivalence check of ``gm_cfg`` from reset. m26 is proved by a miter of ``gm_cbp_bim`` against its mutated copy (unbounded, k-induction of depth 1, 646 s on a loaded machine), because the equivalence check compares the write data pins of the RAM macros also in cycles without a write and reports m26 as different there.
