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
   * - ``coverage``
     - Lines (99.2 %) and branches (98.1 %) meet the 90 % target, but 94 of the 95 cover points are hit. ``gm_iag_sva.c_lp_fix_moved_reached``, a misfetch repair that finds a looked-up loop branch in the other corrected slot and reaches it, is hit by ``unit-iag`` (5 to 7 times per FTQ size) and by no top-level row. No program makes a misfetch move a loop branch between slots.
   * - ``review08_restart_per_kind``
     - The restart target is missed (see below), so the measurement fails. The test runs every redirect kind and finds no other fault.
   * - ``restart_per_kind_ftq8``, ``restart_per_kind_ftq64``
     - The same measurement with an FTQ of 8 and of 64 entries misses the target for the same causes. At 8 entries 223 of 406 warm redirects meet it, at 64 entries 255 of 363.
   * - ``restart_kind_serialize``
     - After a serializing commit that carries no command and changes no mode, the restart address lies inside the committed block B(m). It is fetched as a block X of its own, predicted from X's own BTB entry, so a commit that restarts at an address where no committed block has started yet is cold and misses the target (20 of 202 cold ones meet it). Warm ones miss it too: 270 of 309 meet it. The first warm miss is a misfetch of X itself, whose start had been committed before, so X's entry was lost between the two restarts. The other warm misses show table stalls (31 idle cycles), BTB misses (35) and tag corrections (16) in their five blocks.
   * - ``restart_fault1_misfetch_7103``, ``restart_fault1_misfetch_7105``
     - Every instruction is committed equal to the trace, but only 43 and 48 redirects meet a pending misfetch in the next cycle, against the row's minimum of 50. Because the misfetch request is registered one cycle after the check, a misfetch comes 6 cycles after its fetch instead of 5, and only one of the jump blocks of ``restart_misfetch`` misfetches before the return mispredict squashes it, where two did before. The same seeds reached 198 and 190 on commit ``7f47ab8``, before that change. No design fault was found, and the stimulus was not changed. The ``restart_fault1_misfetch_dense`` rows run the race on ``restart_misfetch_dense``, with sixteen sites of one to eight plain blocks, and reach 376 to 416 races at the default build and 256 at the small one with the same minimum.
   * - ``lp_diff_start`` and its FTQ twins, ``lp_refetch_mid_loop``
     - The model agrees with the design in every lookup and count, and the loop branch at 0x8000005a now has one entry (3 allocations in the run). Its blocks at 0x80000040 and 0x80000058 share a line, and final selection often takes one of them with the other's decode information or with none, so predecode corrects it with a misfetch (727 misfetches, the branch ran uncounted in about 300 of its 3,100 iterations). The repair cannot count a branch that the block's lookup did not find, so at the next training of such a block the entry leaves sync and waits for the following exit. The entry is never synced at an exit, no override is used, and all 12 exits are mispredicted by the conditional predictor, as with LP_EN cleared. A repair that also looks up the corrected block's other branches was built and dropped: ``gm_iag`` writes row m again after every restart, with the corrected counts, so a later repair of the same block (a mispredict after the misfetch) counted the branch from the wrong value, and ``unit-iag`` expects that rewrite. It would also need the repair to write the found entry into B(m)'s loop metadata, or training takes the entry out of sync again.
   * - ``lp_partition_owners`` and its FTQ twins
     - The model agrees with the design in every lookup and count. Each owner now keeps one entry for the loop branch (0x80000086), with 3 allocations in the run instead of 86, and 4,800 overrides are used without a wrong one. The override is used at only 8 of the 28 exits, because the entries are out of sync or below confidence 3 at the others, and 6 exits after the warm-up of 16 are mispredicted by the conditional predictor, which also mispredicts 304 continues of the branch. Why the entries leave sync after the owner switches was not traced.
   * - ``lp_replace_queued`` and its FTQ twins
     - These rows passed before this change and fail now, because ``replaced_record`` and ``allocation_in_flight`` no longer happen. Loop e now replaces loop d instead of loop a: loop a loses counts at misfetches in every run of the second phase, so each of its exits finds it out of sync and it keeps the confidence 3 and trip count of 201 from the first phase, which protects its age, while loop d, whose runs also lose counts, never reached confidence 3 and aged out first. Loop d's records are all trained when loop e replaces it, so no record reaches a replaced entry. The rows need the repair to count the misfetched branches, as for ``lp_diff_start``.
   * - ``lp_restart_per_kind``, ``lp_restart_per_kind_off``
     - The restart target is missed as in ``review08_restart_per_kind``, with LP_EN set (252 of 409 warm redirects with a free entry and a ready cache meet it) and cleared (236 of 385). Every loop predictor check of the rows passes.
   * - ``tag_fixes_warm_restart``
     - The restart kernel makes 466 tag corrections after its first quarter (64 before), although its blocks fit the BTB. 129 of the 530 fall in the five blocks after one of the kernel's own redirects, the others in the steady stream. The bandwidth kernels and ``restart_kinds`` make none. ``gm_btb`` now trains at the commit rate and drops no record, and the corrections remain: the row of a block's entry depends on the path that reached it, so one block has entries in several rows, sometimes in different ways, and the single way bit that the predecessor's entry holds for each exit cannot name both. An indirect jump with several targets has the same limit. A fixed way per address cut the corrections but cost BTB misses, and choosing the replacement way from the predecessor's bit made ``long_history`` 17 % slower, so neither was kept.
   * - ``tag_fixes_after_redirects``, ``tag_fixes_after_redirects_restart``
     - On ``restart_kinds`` with every redirect kind injected, 5 of 638 five-block windows after a redirect hold a tag correction, after serializing commits, and all 5 miss the restart target. The kernel makes no tag correction without redirects. On the restart kernel with its own mispredicts and refetches, 110 of 1,077 windows hold one, and 52 of the 69 warm windows with one miss the target.
   * - ``review_successor_after_redirect``
     - After every warm taken mispredict and serializing commit the successor of the corrected block reaches the cache two cycles after it (258 of 521 warm redirects two cycles after, one four cycles after), while after a not-taken mispredict or a refetch, which continue in the corrected block's own entry, it follows in the next cycle. The late successor spends the one bubble that the target allows, so 11 of those redirects miss the target with one more bubble in their five blocks. The first is a taken slot 0 mispredict presented in cycle 156, with blocks in cycles 157, 159, 160, 164 and 166.

Weaknesses found outside the suite
----------------------------------

These were found by seed sweeps, by probe builds or by reading the compiled programs, and are
not rows of the test list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``make accuracy`` with and without ``ACCURACY_RTL_OPTIONS=--lp-off``
     - The design mispredicts more with the loop predictor than without it, 189.551 against 188.506 MPKI summed over the 17 programs, while both models gain from it (ahead lookup 188.709 against 190.600, reference 174.418 against 177.384). Most of the design's loss is in ``restart`` (23.820 against 22.625), where the ahead model gains 0.335. The accuracy runs do not run the loop check. ``lp_restart_per_kind`` runs the same kernel with it, and its 20,238 lookups and 2,922 count checks after redirects all agree with the testbench's model, so the design follows the specification there and the difference is thought to lie in what the trace models leave out (wrong-path updates and repairs), which was not confirmed. Both runs meet the 1.10 limit (1.087 and 1.081). With the rule before the turn (``--loop-turn 0``) the ahead model rises to 206.905 MPKI and the reference to 192.785.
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
     - corrected block after 1.00 cycles on average; 252 of 409 of the warm redirects meet the target, 313 of 1,086 over all (``make test-top``, ``review08_restart_per_kind``); at 8 FTQ entries 223 of 406 warm, at 64 255 of 363 warm
     - Every restart row counts a redirect as warm when its corrected block and the four after it start where committed blocks have started, so that each can have its own BTB entry, and the cache took every block it was offered with no block waiting for an FTQ entry. The rows print the figure per redirect kind, warm and over all, with the idle cycles by cause. A taken redirect spends its one allowed bubble in r+2, where X's successor is selected, so a tag correction, a BTB miss or a table stall in its next blocks misses the target. Three design attempts were made: the restart chain, its follow-up, and the BTB training pipeline, which trains at the commit rate and drops no record (6,857 drops before) but left the warm share about where it was (264 of 312 against 274 of 329 on the same measurement). The remaining tag corrections come from the path-dependent BTB index (see ``tag_fixes_warm_restart``), the BTB misses from sets that more blocks share than they have entries (see ``restart_random``), and the table stalls from training steals outside the five-cycle window after a redirect. Every refetch meets the target.
   * - Layout timing of ``gm_iag``
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr``)
     - worst setup slack -55.7 ps at the slow corner, with failing ends only on paths from input to output ports (``make pnr-gm_iag``, commit ``6729978``), -53.8 ps in the run of every unit (``make pnr``, commit ``5dabf80``); paths between registers meet with 900.7 ps to spare. The best figure was +7.7 ps, on the RTL before the loop predictor with the constraint file of this landing (``make pnr-gm_iag``, commit ``a1af4ba``)
     - The port delays now count from the clock at a flop of the unit, which removed the earlier miss of 59.2 ps on paths from input ports into registers. The failing paths run through the repeated selection of ``gm_iag_repair`` from the FTQ record of B(m) (``gm_ftq_rd_pdi_valid``, ``gm_ftq_rd_rec``) to the record rewrite, the restart fetch index and the return-stack push address (``gm_iag_ftq_rec_p0``, ``gm_iag_rdr_fetch_idx``, ``gm_iag_rdr_ras_push_pc``). In the whole block they run from the repair registers through ``gm_ftq``'s record read to other units' registers, but a unit laid out alone charges them 900 ps at each port, which leaves about 635 ps for the logic at the slow corner, and a path from port to port gets no common clock path credit (15 to 30 ps here). The loop predictor's correction added the selection that finds the looked-up branch in the corrected decode information to this logic. Two RTL attempts at the unit's ports were made before this landing, and the constraint change counts as a third. The paths were not restructured again.
   * - Layout timing of ``gm_itlb``
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr``)
     - worst setup slack -6.0 ps at the slow corner with 17 failing ends (``make pnr-gm_itlb``, commit ``e4cedce``)
     - Every failing end is an output of a lookup (``gm_itlb_pf_ppn``, ``gm_itlb_ppn_f0``) reached from ``gm_cfg_asid`` or ``gm_icache_pf_tlb_va`` on the ten paths reported, a path from port to port that gets no common clock path credit against the reference flop and loses about 22 ps to it. The unit laid out at -21.1 ps on the earlier RTL. Keeping the VPN and ASID as pre-masked must-be-1 and must-be-0 flags and the execute permission as one bit per privilege gained 15.1 ps. About 175 ps of the worst path are buffers that carry each entry's match across the die to the PPN select. A variant that shares the ASID compare between the two lookups, folds translation into the entry enable and chooses the superpage offset bits per entry laid out at -8.1 ps (commit ``89d1cf7``) and was not kept. Hold, the fast corner, routing and the equivalence check pass. Two attempts were made.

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
     - ``make pnr`` laid out all thirteen units from commit ``5dabf80`` in one run. Only ``gm_iag_rdrq.v`` changed after it, and ``gm_iag`` was laid out again on the final RTL (commit ``6729978``, ``make pnr-gm_iag``); the other units' RTL, include files and common modules are the same at both commits (``git diff``).
   * - CI time on an idle machine
     - ``.ci/run`` now runs its checks in lanes side by side on one build of each simulator model. Its one run in a fresh clone (commit ``6729978``) took 42 minutes from start to the closing line while the layout of every unit and a seed sweep ran beside it on the same 8 cores, with the coverage lane the longest (2,026 s). It was not timed on an idle machine, so whether it meets the half-hour aim is not known.
   * - Layout of the whole block
     - Not run. The block is laid out unit by unit (``make pnr``), so the paths between units are timed only against the port delays of the constraint file.
   * - Gate-level tests
     - ``make gate`` (``smoke_loops`` and the reset from an unknown state on the synthesized block) was not run on the RTL with the loop predictor, and its observation points do not yet cover the nets of ``gm_lp`` that the loop check probes.
   * - Findings of the last design review
     - Each finding has a directed row. ``review_held_block_misfetch`` and ``review_held_block_misfetch_ftq8`` run cold jump blocks with commits held and count misfetches of the newest allocated entry while final selection is held (8 of 1,210 misfetches at 8 entries, 4 of 770 at 32). The probes do not show whether that block is still in the register, so the row shows the case is reached only as far as the allocation index tells. ``review_return_to_return_block`` checks a return whose corrected block is a return reached by a return, with no misfetch of warm code and one return mispredict a round. ``review_successor_after_redirect`` finds X's successor a cycle late (see Failing tests). ``review_order_misfetch_first_halfword`` passes and ``review_order_drop_point`` fails (see Failing tests).
   * - Waived mutants m26, m27 and m43
     - The specification allows at most two waived mutants, and three are waived. m43 was drawn this time from the lines of ``gm_lp`` and raises the bound of a loop over the entries by one, which only adds writes outside the entry vectors. The equivalence check proves ``gm_lp`` with it equal to the design from reset, so no test can kill it, and a row leaves the table only when it does not build or its line is gone. No input sequence tells any of the three apart from the design (see ``dv/mutants_waived.txt``). All three are proved on the current RTL by ``make mutants-equiv``, which applies each row to a copy of the RTL. m27 and m43 are proved by the equivalence check of ``gm_cfg`` and ``gm_lp`` from reset. m26 is proved by a miter of ``gm_cbp_bim`` against its mutated copy (unbounded, k-induction of depth 1, 646 s on a loaded machine), because the equivalence check compares the write data pins of the RAM macros also in cycles without a write and reports m26 as different there.
