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
   * - ``restart_per_kind_ftq64``
     - ``restart_per_kind_ftq8`` passes on commit ``b4f6390`` (252 of 252 warm redirects). ``restart_per_kind_ftq64`` was run only on commit ``e2ac661``, before training steals were kept out of the restart window, where 350 of 376 warm redirects met the target. It stays listed until it passes on the current RTL.
   * - ``restart_fault1_misfetch_7103``, ``restart_fault1_misfetch_7105``
     - Every instruction is committed equal to the trace, but only 43 and 48 redirects meet a pending misfetch in the next cycle, against the row's minimum of 50. Because the misfetch request is registered one cycle after the check, a misfetch comes 6 cycles after its fetch instead of 5, and only one of the jump blocks of ``restart_misfetch`` misfetches before the return mispredict squashes it, where two did before. The same seeds reached 198 and 190 on commit ``7f47ab8``, before that change. No design fault was found, and the stimulus was not changed. The ``restart_fault1_misfetch_dense`` rows run the race on ``restart_misfetch_dense``, with sixteen sites of one to eight plain blocks, and reach 376 to 416 races at the default build and 256 at the small one with the same minimum.
   * - ``lp_diff_start`` and its FTQ twins, ``lp_refetch_mid_loop``
     - The model agrees with the design in every lookup and count, and the loop branch at 0x8000005a now has one entry (3 allocations in the run). Its blocks at 0x80000040 and 0x80000058 share a line, and final selection often takes one of them with the other's decode information or with none, so predecode corrects it with a misfetch (727 misfetches, the branch ran uncounted in about 300 of its 3,100 iterations). The repair cannot count a branch that the block's lookup did not find, so at the next training of such a block the entry leaves sync and waits for the following exit. The entry is never synced at an exit, no override is used, and all 12 exits are mispredicted by the conditional predictor, as with LP_EN cleared. A repair that also looks up the corrected block's other branches was built and dropped: ``gm_iag`` writes row m again after every restart, with the corrected counts, so a later repair of the same block (a mispredict after the misfetch) counted the branch from the wrong value, and ``unit-iag`` expects that rewrite. It would also need the repair to write the found entry into B(m)'s loop metadata, or training takes the entry out of sync again.
   * - ``lp_partition_owners`` and its FTQ twins
     - The model agrees with the design in every lookup and count. Each owner now keeps one entry for the loop branch (0x80000086), with 3 allocations in the run instead of 86, and 4,800 overrides are used without a wrong one. The override is used at only 8 of the 28 exits, because the entries are out of sync or below confidence 3 at the others, and 6 exits after the warm-up of 16 are mispredicted by the conditional predictor, which also mispredicts 304 continues of the branch. Why the entries leave sync after the owner switches was not traced.
   * - ``lp_replace_queued`` and its FTQ twins, ``lp_redirect_young``
     - These rows passed before this change and fail now, because ``replaced_record`` and ``allocation_in_flight`` no longer happen. Loop e now replaces loop d instead of loop a: loop a loses counts at misfetches in every run of the second phase, so each of its exits finds it out of sync and it keeps the confidence 3 and trip count of 201 from the first phase, which protects its age, while loop d, whose runs also lose counts, never reached confidence 3 and aged out first. Loop d's records are all trained when loop e replaces it, so no record reaches a replaced entry. The rows need the repair to count the misfetched branches, as for ``lp_diff_start``. ``lp_redirect_young`` requires the event ``allocation_in_flight``, a second allocation for a branch whose records were in flight, which the allocation rule of this landing (allocate only for a branch that has no entry in its set) no longer makes; every loop check of the row passes (22,477 lookups and 2,336 count checks against the model). The row passed before this landing.
   * - ``tag_fixes_warm_restart``
     - The row fails on any idle cycle of the restart itself in the five blocks after the kernel's own redirects past its warm-up. On commit ``b4f6390`` 5 of 764 such windows hold one (666 of 743 before the corrected block was selected in the repair cycle), the first after the taken indirect-jump mispredict of cycle 13028, whose five blocks come in cycles 13029 and 13031 to 13034. Its cause was not traced.
   * - ``tag_fixes_after_redirects_restart``
     - The row fails on any idle cycle of the restart itself in the warm five-block windows after a redirect. On commit ``b4f6390`` 2 of 518 windows hold one (421 of 521 before the corrected block was selected in the repair cycle), the first after the taken slot 0 mispredict of cycle 6982, whose five blocks come in cycles 6983 and 6985 to 6988. Its cause was not traced. ``tag_fixes_after_redirects`` now passes.
   * - ``finding_return_target_x``
     - After a not-taken slot 0 mispredict whose block ends in a return, the return target misfetches in 8 of 374 cases with a target committed at least 16 times, the first at 0x800000c6 in cycle 1615 (entry 3, after the mispredict of entry 2 presented in cycle 1607). The restart that keeps the return-decode output in row m is not built, and the RTL before the late way select shows the same 8 cases.
   * - ``coverage``
     - The temporal prefetcher's cover point ``gm_tpf_sva.c_trigger_dropped`` (a trigger dropped because the trigger queue was full) is hit by ``unit-tpf`` and by no top-level row. The trigger queue has one entry per MSHR, and ``tpf_review_full_trigger_queue`` reaches four fills in consecutive cycles followed by queued triggers without a drop, also with L2 latencies of 1 to 8 cycles. Whether a drop can happen at the top level was not shown either way. The loop predictor's ``c_lp_fix_moved_reached`` is now hit by ``lp_smc_moved``.
   * - ``tpf_reset_mid_stream``
     - After the second reset in mid-stream the row reads TPF_HINTED_FILLS as 0 where the reference model counts one hinted fill recorded since that reset (seed 315, cycle 9006). The row passed on the temporal prefetcher's own branch and fails since the merge with the ITLB's registered prefetch answer, which moves the cache's fetch-directed prefetches by one cycle. Every hint and record of the run agrees with the model, and whether the model or the design counts wrongly at the reset was not traced.
   * - ``restart_fault2_small``, ``restart_fault2_stall``, ``review_return_to_return_block_ftq8``
     - Warm code misfetches after the corrected block is selected in the repair cycle (``review_return_to_return_block_ftq8``: entry 5, block at 0x80000020, fetched in cycle 2611, misfetched in 2617, 7 warm misfetches). With ``--no-warm-misfetch`` the rows fail on the first such misfetch, for example entry 26 (block at 0x80000090, fetched in cycle 15064, misfetched in 15070) in ``restart_fault2_stall`` (seed 129), with 10 warm misfetches over the run, 4 of them of a corrected block. Both rows pass on the RTL before that change. The rows hold commits for 60 cycles, so many restarts wait in final selection for an FTQ entry. The cause was not found.
   * - ``finding_loop_x_redirect``
     - The corrected block is selected in the repair cycle without a loop override, because the counts of row m are loaded only at the end of that cycle. The row's loop check compares that lookup with the counts already restored and reports a different override direction (the first at block 0x80000040 in cycle 650). The check has to follow the rule that the corrected block takes no override, which ``doc/interface.rst`` ("Speculative counts") now states.
   * - ``unit-iag``, ``unit-cbp``
     - Both unit testbenches carry cycle models of the earlier restart. ``unit-iag`` loads the corrected block at the repair edge, and ``unit-cbp`` (its model is in ``dv/model/cbp``) presents the read stage of the restored row in the repair cycle and lets a steal take the arbitration cycle. ``unit-iag`` fails 19 of 114 runs and ``unit-cbp`` 7 of 15, the latter on stall and ready only. The models were not changed.

Weaknesses found outside the suite
----------------------------------

These were found by seed sweeps, by probe builds or by reading the compiled programs, and are
not rows of the test list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``make accuracy``, gain of the loop predictor in the design
     - The earlier figures (189.551 MPKI with the loop predictor against 188.506 without) compared runs that differ by more than LP_EN: a run with ``--lp-off`` writes CTRL at the start and restarts through a serializing commit, which moves every later prediction by a few cycles. In ``restart`` the design gives 23.820 MPKI without that restart and 22.577 with it (``--ctrl-rewrite``), against 22.625 with LP_EN cleared, so the loss of 1.2 MPKI there came from the restart. ``make accuracy`` now runs the design three times per program and takes the gain from the two runs that both restart. On the RTL of this change only 11 programs finished within the 600 s limit per run on the loaded machine (``loops``, ``calls``, ``rvc_dense``, ``straddle``, ``restart``, ``callret``, the three bandwidth kernels, ``hash_table``, ``bytecode``; shown with ``ACCURACY_TABLE_ONLY=1``). Over them the design gives 68.222 MPKI with LP_EN set and 67.461 with it cleared (a loss of 0.761), while the ahead model gains 1.440 (68.840 against 70.280) and the reference 2.398 (66.183 against 68.581). The design's plain run gives 68.607 against the reference's 66.183 (ratio 1.037). The loss is in the conditional predictor's own directions, not in the overrides: with the loop check, ``loops`` uses 2,559 overrides and ``rvc_dense`` 1,113, none wrong, while the trained slots that the conditional predictor itself got wrong rise from 225 to 237 and from 29 to 33. Where the design's conditional predictor loses when loop exits stop redirecting was not found. The other 6 programs and the runs with ``ACCURACY_RTL_OPTIONS=--lp-off`` were not measured on this change, so the accuracy target was not checked over the program set.
   * - ``lp_replace_owner_change_no_reads`` on an early integration of the loop predictor
     - LOOP_OVERRIDES read 0x28ff at the end while the status outputs pulsed 0x2900 times. A read returned the count before the slots of its own access cycle, while the testbench compares the final read with its count after that cycle, so a record taken in the read's access cycle showed as a lost count. A read now includes the slots of its own access cycle (``unit-cfg`` checks it at every random read). The event was not reproduced at the top level, and the directed row that times a record into the access cycle is not part of this change.
   * - Loops of more than 4,095 iterations
     - The speculative count saturates at 4,095 and a saturated entry is never confident, so such a loop is never overridden.
   * - Loop branches in blocks that final selection takes without their decode information
     - A branch that runs in a block whose lookup did not find it (a block taken with no decode information or another block's, and corrected by a misfetch, or a block that waited in final selection and whose first lookup missed the branch) is not counted by the repair, so training takes its entry out of sync and the entry overrides again only after the next exit. A loop whose blocks misfetch in most runs is never overridden (``lp_diff_start``), and an exit that follows such a block within the training delay can still be overridden with a short count. An entry that is out of sync at every exit keeps its trip count and confidence, so a loop that changes its trip count while its blocks misfetch keeps a stale confidence 3, which also keeps its age against refused allocations (``lp_replace_queued``).
   * - Loop correction after a serializing commit in the testbench's model
     - The model reaches the branches before the serializing instruction in the not-taken direction, where the specification takes the resolved or else the predicted direction. The two agree on every path that reaches the serializing instruction, but injected serializing commits at random offsets were not run to show it.
   * - ``lp_status`` of 1,600 passes with ``--owners --apb-changes 4 --stall 100 --lp-status 7``, seed 262
     - The owner check of ``--owners`` failed on the jump of the program's exit loop (0x800000e4), predicted to itself under the owner in effect, which the check counts as a target that owner never trained. The jump is the last step of the trace, whose target the check cannot take from a next step, and is otherwise reached only on wrong paths after the outer loop's back edge is predicted not taken. The status check keeps the run going after the trace to read the registers, so the front end met the jump again. How the entry was written (the commit of the last step or a correction of a wrong-path block) was not traced. The status rows change CTX with PART_EN set in place of ``--owners``.
   * - ``restart_random`` with the warm-misfetch check (``--no-warm-misfetch``), seed 151
     - 36 misfetches on warm code with the BTB training pipeline, 68 on the RTL before it (the 15 given earlier were on an older RTL). Nearly all are BTB misses of blocks reached by a taken branch whose entry had been evicted (97 of 138 misses in rows where the block had been trained). The busiest sets hold three blocks for two entries, because a row depends only on the block three back and older path and a column only on two address bits of the two blocks before it, so every block that can follow the same history shares one pair of entries. More entries per set or the previous block's address in the index would be needed, and reversing the low address bits in way 1's index did not help. No instruction is lost or repeated.
   * - ``restart_fence`` with ``--measure reconfig``, L2 latency 2 to 30 and walk latency 1 to 20, seeds 111 and 112
     - The longest reconfiguration was 25 and 26 cycles, counted to the fetch of the restart block. The measurement now counts to the cycle in which the restart block is presented at F0 and prints the acceptance by the cache and the first instruction at decode apart. ``reconfig_fence_slow_memory`` (L2 latency 30, walk latency 20) presents every restart block within 2 cycles. The cache accepts it within 26 cycles after ``sfence.vma`` or a mode change, because the lookup waits at F0 for its walk, and within 2 after ``fence.i``, whose fill follows acceptance, so its first instruction reaches decode after up to 78 cycles.
   * - ``calls`` at ``-O2``
     - The compiler turns ``depth`` into a loop, so ``deep_recursion_small_stack`` and ``model_calls`` recurse at most 12 levels (``fib``), four past the 8 entries of the small build and never past the default 32. ``deep_recursion`` recurses 300 to 305 levels.
   * - Stack top after a redirect
     - The testbench compares the stack top only while the reference model knows it. A squashed path can overwrite any entry below the two that a repair restores, and the blocks it predicted are not all delivered, so the model treats every deeper entry as unknown until a block predicted after the repair pushes into it. In ``deep_recursion_small_stack`` the top is skipped in 146 of 423 checks, in ``callret_apb_changes_small_504`` in 71 of 6,162 (``make test-top`` on the final RTL). The pointer is compared after every redirect.
   * - Returns at count zero
     - The reference model checks every delivered return against the count and the filled state of the stack. A squashed path can fill the stack with blocks that were selected but never delivered, so after a squash the model leaves a return at count zero unchecked while those blocks could have reached the depth. It assumes at most two such blocks more than there are FTQ entries, and at most one for each cycle after the cycle in which the stack was cleared, up to the repair cycle of the squash. With 8 FTQ entries and an 8-entry stack the first limit never applies, so a return at count zero is checked only while every squash since the clear was repaired within seven cycles of it. In ``ras_fill_squashed_small`` the misfetch of the first user block after the owner change is repaired seven cycles after the clear, and a misfetch one cycle later would leave all 12 of its returns at count zero unchecked. In the logs of ``make test-top``, ``ras_filled_apb_clear_small`` leaves 1,617 of 1,832 returns at count zero unchecked and ``ras_filled_apb_clear`` 984 of 1,699. The predicted target is compared only while the top entry is known, as for the stack top above (103 of 1,848 returns in ``ras_filled_recursion``).
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters, although their entries no longer hit for each other when they were reached by different B(k-3) or B(k-2). ``make accuracy-model ACCURACY_MODEL_OPTIONS=--cur-whole`` adds a hash of the whole start address of B(k) to the tag of the model's lookup, which keeps every pair apart. The ahead lookup then falls from 189.5 to 187.2 MPKI summed over the sixteen programs (1.2 %), most of it in ``hash_table`` (1.0), ``quicksort`` (0.9) and ``tokenizer`` (0.5), and ``loops`` rises by 0.3. The stages cannot add that hash in cycle k, and a third bit of B(k) would double the candidates that cycle k-1 hands to the provider choice, so the sharing is kept.
   * - ``gm_tpf_sva.c_trigger_dropped`` at the top level
     - No top-level row drops a trigger. With four MSHRs a fifth trigger needs a fill to end before its own trigger's lookup, and four fills in consecutive cycles followed by new triggers (``tpf_review_full_trigger_queue``) did not starve the lookups, also with L2 latencies of 1 to 8 cycles. ``unit-tpf`` drops triggers behind six misses, and the top-level coverage run will report the point as missed.
   * - Bounds of the temporal prefetcher's model
     - Where the specification gives no cycle, the model assumes that a lookup is made within 64 cycles of its trigger, that a stream owing a push makes it within 64 cycles, that a trigger issues its burst within 400 cycles and that a fill is reported within 64 cycles of its last beat. A design slower than these would fail rows without breaking the specification. A trigger in the cycle that applies an owner change is given the owner from before the change.
   * - Checks of the temporal prefetcher that are weaker than the specification
     - The trigger queue's level is not visible at the ports, so TPF_TRIGGER_DROPS is only checked against the number of triggers that could have found it full, and a lookup that had to hit but may have been dropped is not reported. A record that a flush or disable may have dropped is kept by the model with both outcomes allowed, and a record that is overwritten while a stream is still to read it is read as the model holds it.

The top-level rows with random stimulus were run with seeds 7101 to 7110, each row at its own
build and with only its seed changed. The model rows, the rows with ``--measure``,
``--tag-fixes`` or ``--successor-gap``, the ``table_`` rows, ``smoke_loops``,
``second05_sfence_512g``, ``second06_non_canonical_pc`` and ``reset_outputs_quiet`` were left out,
and rows that differ from another only in their seed were run once. Earlier sweeps ran 62 rows
and 620 runs twice (commits ``7f47ab8`` and ``aa92545``) and found no mismatch of the committed
stream, lost or repeated block, history, pointer or stack-top mismatch, hang or assertion. On
the RTL of this landing the rule gives 130 rows. The 85 rows outside the loop predictor's were
run in full on commit ``25191cd`` (850 runs, 470 at the default build, 290 at the small and 90
at the large, with the RTL of this landing). The 45 loop predictor rows (every ``lp_`` row that is
neither a model row nor a ``--measure`` row, before the status and gain rows) were stopped after 63
of their 450 runs on commit ``f8ac7b9``, to leave the machine to the CI run. They were run again on
the loop predictor fixes in seed order, every row at a seed before any row at the next, three runs
at a time on a machine shared with other work. A run takes about a minute, so the 450 runs need
about seven and a half hours, and the sweep was stopped when its time ran out. The pass on commit
``655d021`` was stopped after 39 runs of seed 7101 to move to commit ``038337b``, which holds the
later fixes, and that pass ran seed 7101 in full and 4 runs of seed 7102 (49 of 450 runs).

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - Rows
     - Runs
     - Passed
     - Failures
   * - outside the loop predictor
     - 850
     - 847
     - ``restart_fault1_misfetch`` with seeds 7103 and 7105 (see Failing tests), and ``ras_filled_apb_clear_large`` with seed 7106, which committed the whole trace but checked no return at count zero on a filled stack, against its own minimum of one (227 on a stack that had not filled)
   * - loop predictor, stopped early
     - 63
     - 62
     - ``lp_counted_on_large`` with seed 7102: the design agreed with the loop model in 24,747 lookups and 306 count checks, and the row failed its own rule that no loop branch is mispredicted with the override used (one was; 25 of 115 exits were mispredicted, none after the warm-up). The fault was in the loop check: block 0x80000080 was delivered while it still waited in final selection, before it stood, and the check judged its exit, which the conditional predictor had missed, by the override of the last stand of the same FTQ entry (block 0x80000040 at the same offset). The check now takes the waiting block's first lookup, and the run passes
   * - loop predictor, commit ``655d021``, seed 7101, stopped
     - 39
     - 29
     - the ten rows of the next line, with the same figures
   * - loop predictor, commit ``038337b``, seed 7101 and the first 4 rows of seed 7102, stopped
     - 49
     - 39
     - ``lp_diff_start`` and its FTQ twins and ``lp_refetch_mid_loop`` with seed 7101: loop branch 0x8000005a is never overridden at any of its 12 exits and all are mispredicted, 4 after the warm-up of 8, with 3 allocations and no lookup or count difference from the model, so the specified predictor does not learn the loop. ``lp_partition_owners`` and its FTQ twins with seed 7101: 20 of 28 exits of 0x80000086 mispredicted, 6 after the warm-up of 16, 8 overridden and none wrong, 3 allocations. ``lp_replace_queued`` and its FTQ twins with seed 7101: the row's own events never happen (no record of a replaced entry, no allocation with the branch in flight), because an allocation is now made only for a branch without an entry. All ten are rows of the failing list. ``lp_counted_on_large`` passes with seed 7102

No pass found a mismatch of the committed stream, a lost or repeated block, a history,
pointer, stack-top or loop-count mismatch, a hang or an assertion. Every run of the two loop
passes agreed with the loop model in every lookup and count check.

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
     - corrected block after 1.00 cycles on average; 426 of 426 warm redirects meet the target, 526 of 1,077 over all (``review08_restart_per_kind``, commit ``b4f6390``); at 8 FTQ entries 252 of 252 warm (``restart_per_kind_ftq8``), serializing commits 353 of 353 warm (``restart_kind_serialize``), both on ``b4f6390``; at 64 FTQ entries 350 of 376 warm on commit ``e2ac661`` only (``restart_per_kind_ftq64``). Before the corrected block was selected in the repair cycle the same rows gave 348 of 351, 238 of 241, 299 of 306 and 374 of 378, and before the late way select 252 of 384, 158 of 278, 270 of 308 and 255 of 338.
     - A redirect is warm when its corrected block and the four after it start where committed blocks have started and its five blocks meet no hold, no cache stall and no BTB miss (a misfetch in the window); the causes are defined in ``doc/test_plan.rst``. A mispredict that leaves no rest of its block and a plain serializing commit select the corrected block in the repair cycle, so its successor reaches the cache in r+2 and the restart itself spends no cycle (``review_successor_after_redirect`` passes). On ``b4f6390`` no table stall falls in the first five cycles after a redirect in these rows: an urgent training queue held back for eight cycles steals only in the last two cycles of the quiet window, and the indirect predictor's own steals after its wait limit wait out the four cycles after a repair. Without the eight-cycle limit, restarts that follow each other within the quiet window kept an urgent queue from draining for good (``lp_flush_warm`` then dropped 22,431 records and never reached its second phase). The restart of the rest of a block, of a misfetch and of a mode-changing serializing commit still selects the corrected block in r+2. ``restart_per_kind_ftq64`` was not run on ``b4f6390``.
   * - Layout timing of ``gm_iag``
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr``)
     - On commit ``1c03dcb`` the unit's synthesis estimates a miss of 96 ps (147 ps before the read stages were picked per candidate), on the path from the FTQ head index (``gm_ftq_head_idx``) through the age compares of the arbitration to the read-stage outputs (``gm_iag_ahead_*``). ``make pnr-gm_iag`` on that commit routes the unit with a worst setup slack of -210.8 ps at the slow corner, all on paths from input to output ports (the worst from ``gm_ftq_head_idx`` to ``gm_iag_ahead_cbp``), +824.4 ps on paths that end at registers, hold +28.3 ps, and setup +203.9 ps and hold +17.7 ps at the fast corner. Its equivalence check compared the routed netlist with the RTL of a later commit (``53262a8`` changed ``gm_iag_trn_urgent`` while the run was going) and reported that output as different, so the check was not valid for this run. On the RTL before the restart change the unit missed by 9.5 ps (``make pnr-gm_iag``).
     - The read stages kept per FTQ entry leave ``gm_iag`` as outputs that depend on the redirect ports, and the unit's constraints give such a path 700 ps between the 900 ps input and output budgets. Keeping each table's copy in the table itself, selected there by the candidate indices, would leave only the 4-bit pick on that path.

Surviving mutants
-----------------

A mutant that survives its test is either killed by a new test or proved equal to the design,
and only a survivor that is neither is waived. One mutant is waived, m39, whose reason is given
in ``dv/mutants_survivors.txt``. Five survivors are proved equal to the design from reset on the
current RTL by ``make mutants-equiv``, which applies each row to a copy of the RTL, so no input
sequence tells them apart and no test can kill them.
``dv/mutants_survivors.txt`` gives the argument for each, and ``make ci`` counts such a row as
passed only when its proof passes in the same run. In the ``.ci/run`` of this landing ``make mutants-equiv`` proved all five (m27 107 s, m43 51 s, m49 20 s, m50 5 s, m26 255 s). At most two survivors may be waived, each
with its reason in that file, and ``make ci`` fails with a third.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Line
     - Proof
   * - m26
     - reset value of ``gm_cbp_op_q`` in ``gm_cbp_bim``
     - miter of ``gm_cbp_bim`` against its mutated copy (unbounded, k-induction of depth 1), because the equivalence check compares the write data pins of the RAM macros also in cycles without a write
   * - m27
     - value of ``gm_cfg_run_armed_q`` written with the capture of RECONF_CYCLES
     - equivalence check of ``gm_cfg`` from reset
   * - m43
     - bound of the next-state loop over the entries of ``gm_lp``
     - equivalence check of ``gm_lp`` from reset
   * - m49
     - value of ``gm_tpf_fly_first_q`` written at a clear of the stream
     - equivalence check of ``gm_tpf_stream`` from reset
   * - m50
     - bound of the set-valid update loop of ``gm_tpf_index``
     - equivalence check of ``gm_tpf_index`` from reset
   * - m39 (waived)
     - reset value of ``gm_btb_last_a_t0_q`` in ``gm_btb_train``
     - none; the equivalence check reports a difference, because ``gm_btb_last_pc_t0_q`` is not reset, and no check sees the skipped update of a way bit that only breaks a tie

Training records dropped on the program set
-------------------------------------------

A record that commits while the 16-entry training queue is full is dropped for every table.
``make accuracy`` prints the drops of each program and charges each drop to the queue consumer
that still holds the oldest record, and inside ``gm_cbp`` to the table whose engine held the
record being dispatched. Over the seventeen programs 946 records were dropped on the RTL of this
landing, against 7,246 over sixteen programs before ``gm_btb`` trained through its pipeline.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Held by
     - Drops
     - Cause
   * - ``gm_cbp``
     - 752
     - 369 were also charged to the engine of table 0, the first choice for an allocation, which holds an operation and a waiting one after a run of mispredicts (181 in ``quicksort``, 80 in ``graph_search``, 63 in ``huffman``). ``loop_counts``, added to the set for the loop predictor, adds 197.
   * - ``gm_btb``
     - 0
     - The training pipeline takes a record in every cycle in which its operation queue has room for two operations. There were 6,549 before it.
   * - ``gm_ijp``
     - 175
     - The indirect predictor trains in cycles that the prediction read leaves free, steals a cycle when the queue is urgent, and steals after 32 waiting cycles.
   * - ``gm_dip``
     - 19
     - Not analysed.
   * - ``gm_lp``
     - 0
     - The loop predictor takes a record in every cycle.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout on the final RTL
     - ``make pnr`` laid out all thirteen units from commit ``5dabf80`` in one run and was not run whole again. On the RTL of this landing ``gm_lp`` (+14.9 ps setup and +72.2 ps hold at the slow corner, +332.0 and +36.0 ps at the fast corner), ``gm_cfg`` (+119.8, +90.4, +396.6, +38.5 ps) and ``gm_icache`` (+137.8, +43.8, +408.2, +30.5 ps) pass, each alone, and ``gm_iag`` misses setup by 9.5 ps (see Missed targets). ``gm_itlb`` passed on commit ``abd41e9`` (+32.5, +66.1, +328.6, +36.2 ps), ``gm_tpf`` on ``0d4b70a`` (+99.7, +80.5, +385.2, +29.2 ps) and ``gm_ftq`` on ``3d0c960`` (+14.7, +48.2, +284.4, +35.5 ps). Since those commits the flush input of ``gm_itlb`` gained a bit that it does not use, and the FTQ record of ``gm_ftq`` grew with the 12-bit loop counts, so these two were not laid out on their final RTL. The other units' RTL is that of ``5dabf80`` apart from include files.
   * - CI time
     - The ``.ci/run`` of this landing (fresh clone of commit ``0585f52``, started 09:07) ran its lint, elaboration, unit, proof, mutant, coverage (657 s) and accuracy lanes within about 35 minutes, but its top-level lane ran its 258 rows two at a time to the end and was still running after 50 minutes, with the layout of three units and the gate-level run beside it on the same 8 cores. The coverage lane, which ended last before, now ends first, because its models compile hot code at -O1, and it took over the cores of the other lanes while the top-level lane kept its two. ``scripts/ci.sh`` now lets the top-level rows take over the cores of the coverage rows when those end first. That change was not timed in a whole run, so whether ``.ci/run`` meets the half-hour aim is not known.
   * - Layout of the whole block
     - Not run. The block is laid out unit by unit (``make pnr``), so the paths between units are timed only against the port delays of the constraint file.
   * - Gate-level tests
     - ``make gate`` passed on the RTL of this landing (commit ``0585f52``, whose RTL equals the final one): ``smoke_loops`` with ``--loop-check`` on the 515,506-cell netlist (7,823 cycles, 12,576 instructions committed, 7,180 loop lookups and 635 count checks against the model with none different), and the reset check from an unknown state, while the same run without a reset failed it as it must. Its observation points cover every net of ``gm_lp`` that the loop check probes. No probe of ``gm_tpf`` is observed, so the netlist run checks no hint.
   * - Findings of the last design review
     - Each finding has a directed row. ``review_held_block_misfetch`` and ``review_held_block_misfetch_ftq8`` run cold jump blocks with commits held and count misfetches of the newest allocated entry while final selection is held (8 of 1,210 misfetches at 8 entries, 4 of 770 at 32). The probes do not show whether that block is still in the register, so the row shows the case is reached only as far as the allocation index tells. ``review_return_to_return_block`` checks a return whose corrected block is a return reached by a return, with no misfetch of warm code and one return mispredict a round. ``review_successor_after_redirect`` passes since the corrected block is selected in the repair cycle. ``review_order_misfetch_first_halfword`` passes and ``review_order_drop_point`` fails (see Failing tests).
   * - Trigger and fill outputs of the cache
     - ``make unit-icache`` passes with these outputs unchecked. They are compared with the bursts and read beats at the ports only in the top-level ``tpf_`` rows, where the checker ``gm_tpf_mshr_sva`` also asserts the hinted and record-enable bits of the MSHRs.
   * - Depth of the temporal prefetcher's proof
     - ``tpf.flush_owner`` is a bounded proof at depth 16 at eight records and two index sets, and it covers the prefetcher alone, with the fill reports free. The MSHR record-enable bit that a flush clears is outside it.
