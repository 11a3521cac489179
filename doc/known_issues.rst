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
   * - ``restart_per_kind_ftq8``, ``restart_per_kind_ftq64``
     - Every warm redirect meets the restart target (263 of 263 at 8 FTQ entries, 451 of 451 at 64), but the rows also fail on any bubble of the restart itself in a window on warm blocks, and 2 of 539 and 3 of 537 such windows hold one (at 8 entries both after taken slot 0 mispredicts, 138 of 140 of their windows keep the timing). The windows were not traced. The restart of a block still in final selection keeps the repair-cycle timing and is one candidate (``.ci/run`` of this landing).
   * - ``restart_fault1_misfetch_small``
     - Every instruction is committed equal to the trace, but only 29 redirects meet a pending misfetch in the next cycle, against the row's minimum of 50. The row passed before the early restart, which moves the blocks after a redirect one cycle earlier, so fewer misfetches are still pending when the next redirect comes. No design fault was found, and the stimulus was not changed. The dense rows reach their race counts.
   * - ``tag_fixes_warm_restart``, ``tag_fixes_after_redirects_restart``
     - The rows fail on any bubble of the restart itself in the warm five-block windows after a redirect. 5 of 742 windows hold one in the first row (666 of 743 before the early restart), the first after the not-taken indirect-jump mispredict of cycle 8372 with blocks in cycles 8373, 8375, 8376, 8377 and 8380, and 2 of 515 in the second (421 of 521 before), the first after the taken slot 0 mispredict of cycle 6932. A taken mispredict of a block still in final selection, which keeps the repair-cycle timing, was found among them in an earlier run (cycle 6982 of the second row). The others were not traced.
   * - ``finding_return_target_x``
     - After a not-taken slot 0 mispredict whose block ends in a return, the return target misfetches in 8 of 374 cases with a target committed at least 16 times, the first at 0x800000c6 in cycle 1615 (entry 3, after the mispredict of entry 2 presented in cycle 1607). The restart that keeps the return-decode output in row m is not built, and the RTL before the late way select shows the same 8 cases.
   * - ``finding_hold_first_ftq8``
     - 1 of 141 warm windows that follow a hold in the cycle after the redirect has a misfetch. The row passed before the repair of the history in a catch-up cycle was changed to take the checkpoint from the live path (a combinational loop before that change, found by ``restart_fault2_stall``), which makes more windows warm. The window was not traced.
   * - ``lp_diff_start`` and its FTQ twins, ``lp_refetch_mid_loop``
     - With the misfetch lookup the loop branch at 0x8000005a is counted in the blocks that misfetch, and the rows passed on the loop predictor's own branch. With the early restart merged, each row mispredicts one exit after the warm-up (``lp_diff_start``: 12 exits, 7 mispredicted, 5 overridden, none wrong with the override, 1 after the warm-up). The specification selects the corrected block X without an override in the cycle that sets the counts back, and 2,467 blocks of ``lp_diff_start`` were selected in that cycle. Whether the late exit was one of them was not traced. Every lookup and count agrees with the model (23,277 lookups, 2,505 count checks).
   * - ``lp_replace_queued`` and its FTQ twins
     - These rows passed before allocation was limited to branches without an entry, and their event ``replaced_record`` (a training record that reaches an entry whose branch was replaced) no longer happens. Loop a loses its confidence at cycle 9177, so its age falls to zero, and loop e allocates over it at e's first iteration of the next round (cycle 10138), 209 iterations before loop a runs again, so no record of loop a is in flight. The event would need loop e to allocate at its exit. ``allocation_in_flight`` happens again (5 in ``lp_replace_queued``).
   * - ``meet_one_set`` and its twins
     - The row needs the misses to the lines of one set to be outstanding together, but after the fence.i each of the set's warm jumps is corrected by a misfetch instead of being predicted, so each miss starts after the one before has ended and the row stops on its stimulus check. The cause in the testbench's program was not found. No line of the set was read again after its fill in any twin.

Weaknesses found outside the suite
----------------------------------

These were found by seed sweeps, by probe builds, by running rows on the RTL before their fixes
or by reading the compiled programs, and are not rows of the test list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``make accuracy``, gain of the loop predictor in the design
     - With the misfetch lookup the design gains from the loop predictor. ``make accuracy`` gives the design 116.515 MPKI with LP_EN set against 120.155 with it cleared, a gain of 3.640, summed over 15 of the 17 programs; over the same 15 the ahead model gains 2.234 (119.958 against 122.192) and the reference 3.063 (115.791 against 118.854). ``loops`` alone goes from 19.801 to 16.938 and ``loop_counts`` from 1.007 to 0.435. The design's plain run gives 117.436 against the reference's 115.791 (ratio 1.014, limit 1.10). ``quicksort`` and ``hash_table`` gave no figure, because every run of the design on them reached the 600 s limit per run on the loaded machine, so the accuracy target was not checked over the whole program set and ``make accuracy`` fails. The runs with and without LP_EN both write CTRL and restart at the start (``--ctrl-rewrite``), as before.
   * - ``make lp-gain-shares`` with ``LP_SHARE_OPTIONS=--loop-misfetch-lookup 0`` on the RTL of commit ``aef8647``
     - ``make accuracy`` gives the design a gain of 1.275 MPKI from the loop predictor (187.434 with LP_EN set against 188.709 cleared), while the ahead model gains 2.147 and the reference 2.966. The ahead model's gain comes from four programs (``loops`` 1.113, ``loop_counts`` 0.577, ``restart`` 0.335, ``tokenizer`` 0.219, each within its own run), and the others sum to -0.095. Over these four the design's run with the loop check, compared branch by branch with the ahead model on the same trace, gains 1.146 MPKI where the model gains 2.244. Of the difference of 1.097 MPKI, 1.158 come from branches whose entry was out of sync because a misfetched block of the same branch had trained it (0.875 in ``loops``, 0.239 in ``restart``), 0.252 from branches that their block's lookup did not see (a block predicted with another block's decode information or none, which predecode then corrected), 0.106 from entries not yet confident, and 0.019 from overrides in the other direction, which is the share of wrong-path updates and repairs. Against these the design gains 0.318 more where both override, because its conditional predictor is wrong more often there, and 0.109 from overrides that the model does not make. Every run agreed with the loop model in every lookup and count, so the loss follows from the rule that a branch run in a misfetched block takes its entry out of sync, not from a fault of the design against the specification. The runs of ``make accuracy`` with LP_EN set and cleared, repeated for these four programs, gain 0.318 (``loops``), 0.048 (``restart``), 0.531 (``loop_counts``) and 0.917 (``tokenizer``), 1.814 in all, so the other thirteen programs lose 0.539 between the two runs where the ahead model loses 0.095. The two runs differ in more than the overrides, because the conditional predictor trains and allocates along a different path in each (``tokenizer`` gains 0.917 between them and 0.179 within the run with LP_EN set), so the branch by branch comparison within one run is the measure of the loop predictor itself. With the misfetch lookups of commit ``873a034`` (a misfetch counts, and overrides, the branches that its block's lookup missed) no branch of the four programs is lost to an entry out of sync or to a missed lookup any more, and the design's run gains 3.458 MPKI within itself against the ahead model's 2.244 (``loops`` 2.226 against 1.113). The runs with LP_EN set and cleared gain 2.863 (``loops``), 0.287 (``restart``), 0.572 (``loop_counts``) and 0.243 (``tokenizer``), 3.965 in all, against 1.814 before. Most of the design's lead over the ahead model is on branches where the model makes no override or where the design's conditional predictor is wrong and the model's is right (0.626 and 0.477 MPKI, nearly all in ``loops``), and its source was not split further. ``make accuracy`` was not run over the whole program set on that RTL.
   * - ``lp_replace_owner_change_no_reads`` on an early integration of the loop predictor
     - LOOP_OVERRIDES read 0x28ff at the end while the status outputs pulsed 0x2900 times. A read returned the count before the slots of its own access cycle, while the testbench compares the final read with its count after that cycle, so a record taken in the read's access cycle showed as a lost count. A read now includes the slots of its own access cycle (``unit-cfg`` checks it at every random read). The event was not reproduced at the top level. ``lp_status_timed`` and ``lp_status_timed_small`` commit single blocks so that records are taken in the access cycle of reads and clears of both registers (20 of each kind) and pass on the RTL of commit ``aef8647``.
   * - Loops of more than 4,095 iterations
     - The speculative count saturates at 4,095 and a saturated entry is never confident, so such a loop is never overridden.
   * - Loop branches in blocks that final selection takes without their decode information
     - A misfetch counts the branches of the corrected block that the block's lookup missed, but a branch is still not counted when it runs in a block that waited in final selection and whose first lookup missed it, or when its entry is allocated after its block misfetched. Training takes such an entry out of sync until its next exit, and an exit that follows such a block within the training delay can still be overridden with a short count. When one misfetch both removes a looked-up branch and finds a new one in the same slot, the record keeps only the new one, so a later repair of the block loads the removed branch's count from row m with the block's original update and does not correct it.
   * - Loop correction after a serializing commit in the testbench's model
     - The model reaches the branches before the serializing instruction in the not-taken direction, where the specification takes the resolved or else the predicted direction. The two agree on every path that reaches the serializing instruction, but injected serializing commits at random offsets were not run to show it.
   * - ``lp_status`` of 1,600 passes with ``--owners --apb-changes 4 --stall 100 --lp-status 7``, seed 262
     - The owner check of ``--owners`` failed on the jump of the program's exit loop (0x800000e4), predicted to itself under the owner in effect, which the check counts as a target that owner never trained. The jump is the last step of the trace, whose target the check cannot take from a next step, and is otherwise reached only on wrong paths after the outer loop's back edge is predicted not taken. The status check keeps the run going after the trace to read the registers, so the front end met the jump again. How the entry was written (the commit of the last step or a correction of a wrong-path block) was not traced. The status rows change CTX with PART_EN set in place of ``--owners``.
   * - ``restart_random`` with the warm-misfetch check (``--no-warm-misfetch``), seed 151
     - 36 misfetches on warm code with the BTB training pipeline, 68 on the RTL before it (the 15 given earlier were on an older RTL). Nearly all are BTB misses of blocks reached by a taken branch whose entry had been evicted (97 of 138 misses in rows where the block had been trained). The busiest sets hold three blocks for two entries, because a row depends only on the block three back and older path and a column only on two address bits of the two blocks before it, so every block that can follow the same history shares one pair of entries. More entries per set or the previous block's address in the index would be needed, and reversing the low address bits in way 1's index did not help. No instruction is lost or repeated.
   * - ``restart_fence`` with ``--measure reconfig``, L2 latency 2 to 30 and walk latency 1 to 20, seeds 111 and 112
     - The longest reconfiguration was 25 and 26 cycles, counted to the fetch of the restart block. The measurement now counts to the cycle in which the restart block is presented at F0 and prints the acceptance by the cache and the first instruction at decode apart. ``reconfig_fence_slow_memory`` (L2 latency 30, walk latency 20) presents every restart block within 2 cycles. The cache accepts it within 26 cycles after ``sfence.vma`` or a mode change, because the lookup waits at F0 for its walk, and within 2 after ``fence.i``, whose fill follows acceptance, so its first instruction reaches decode after up to 78 cycles.
   * - Loop check of a block predicted in the cycle that sets the counts back, on a restart that selects the corrected block in that cycle
     - Such a block takes no override. ``gm_lp_ovr_p0`` still shows the override of the live counts there and final selection masks it, and no probe shows the masked override, so the check compares only the hits and the recorded counts of that block. ``gm_cbp_taken_p0`` is not the block's own prediction in that cycle (``lp_restart_per_kind``, cycle 3664, on a restart of that kind), so the directions cannot stand in for the override.
   * - ``calls`` at ``-O2``
     - The compiler turns ``depth`` into a loop, so ``deep_recursion_small_stack`` and ``model_calls`` recurse at most 12 levels (``fib``), four past the 8 entries of the small build and never past the default 32. ``deep_recursion`` recurses 300 to 305 levels.
   * - Stack top after a redirect
     - The testbench compares the stack top only while the reference model knows it. A squashed path can overwrite any entry below the two that a repair restores, and the blocks it predicted are not all delivered, so the model treats every deeper entry as unknown until a block predicted after the repair pushes into it. In ``deep_recursion_small_stack`` the top is skipped in 146 of 423 checks, in ``callret_apb_changes_small_504`` in 71 of 6,162 (``make test-top`` on the final RTL). The pointer is compared after every redirect.
   * - Returns at count zero
     - The reference model checks every delivered return against the count and the filled state of the stack. A squashed path can fill the stack with blocks that were selected but never delivered, so after a squash the model leaves a return at count zero unchecked while those blocks could have reached the depth. It assumes at most two such blocks more than there are FTQ entries, and at most one for each cycle after the cycle in which the stack was cleared, up to the repair cycle of the squash. With 8 FTQ entries and an 8-entry stack the first limit never applies, so a return at count zero is checked only while every squash since the clear was repaired within seven cycles of it. In ``ras_fill_squashed_small`` the misfetch of the first user block after the owner change is repaired seven cycles after the clear, and a misfetch one cycle later would leave all 12 of its returns at count zero unchecked. In the logs of ``make test-top``, ``ras_filled_apb_clear_small`` leaves 1,617 of 1,832 returns at count zero unchecked and ``ras_filled_apb_clear`` 984 of 1,699. The predicted target is compared only while the top entry is known, as for the stack top above (103 of 1,848 returns in ``ras_filled_recursion``).
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters, although their entries no longer hit for each other when they were reached by different B(k-3) or B(k-2). ``make accuracy-model ACCURACY_MODEL_OPTIONS=--cur-whole`` adds a hash of the whole start address of B(k) to the tag of the model's lookup, which keeps every pair apart. The ahead lookup then falls from 189.5 to 187.2 MPKI summed over the sixteen programs (1.2 %), most of it in ``hash_table`` (1.0), ``quicksort`` (0.9) and ``tokenizer`` (0.5), and ``loops`` rises by 0.3. The stages cannot add that hash in cycle k, and a third bit of B(k) would double the candidates that cycle k-1 hands to the provider choice, so the sharing is kept.
   * - ``gm_tpf_sva.c_trigger_dropped`` at the top level
     - No top-level row drops a trigger, and whether a drop can happen there was not shown either way. A fifth trigger must come while four queued triggers wait for the index port, which an update holds for two cycles and a lookup takes only when no record waits. The four MSHRs allow at most four triggers before one MSHR is freed, and a trigger came at the earliest 7 cycles after the previous trigger on the same MSHR (L2 latency of one cycle), so the first queued trigger must wait about 7 cycles behind three or more records. The densest stimulus found is that of ``tpf_trigger_queue_count``: every fill misses in an L2 of 16 lines and is recorded, the L2 answers in one cycle with first beats ahead of second ones, and hint ready is held low. There the cache kept at most three bursts open (MSHR 3 took 2 of 1,306 bursts, 1 of 2,338 at the small range end), at most four triggers and four fills fell in any 8 cycles and five triggers in any 10 (four at the small range end), and each of the 1,098 queued triggers whose line was in the index restarted the stream (2,127 at the small range end), so none of them was dropped. Fixed L2 latencies of 1 to 14 cycles, the read data held back until four bursts are due, decode stalls of 100 to 600 in 1,000 cycles and the programs ``tpf_kernel_long``, ``tpf_sequences``, ``tpf_shared``, ``tpf_long`` and ``straight`` gave the same result (runs outside the list). ``unit-tpf`` drops triggers when six come in consecutive cycles behind four records.
   * - Bounds of the temporal prefetcher's model
     - Where the specification gives no cycle, the model assumes that a lookup is made within 64 cycles of its trigger, that a stream owing a push makes it within 64 cycles, that a trigger issues its burst within 400 cycles and that a fill is reported within 64 cycles of its last beat. A design slower than these would fail rows without breaking the specification. A trigger in the cycle that applies an owner change is given the owner from before the change.
   * - Checks of the temporal prefetcher that are weaker than the specification
     - The trigger queue's level and the lookups that miss are not visible at the boundary. TPF_TRIGGER_DROPS is checked against the triggers that could have found the queue full and the queued triggers less the restarts, which in ``tpf_trigger_queue_count`` still allows 208 drops. A lower bound (the queued triggers whose line was in the index, less the restarts) is checked only by the two ``--tpf-drop-count`` rows, at the read after the trace. Elsewhere a lookup that had to hit and restarted nothing is reported only for a trigger that the model did not count as possibly dropped, and a restart is taken for any queued trigger that can hit until the first push settles which, so with hint ready held low it is never settled. Each burst is matched to the oldest trigger of its line, so neither its ID nor the allocation order of bursts is checked. A record that a flush or disable may have dropped is kept by the model with both outcomes allowed, and TPF_HINTED_FILLS may fall short by every such record since the reset. A burst that had ended but whose fill was not yet reported when FLUSH.TPF was applied takes the record-enable bit that the design reports, and one that had ended unreported at a ``fence.i``, or whose trigger came in the cycle of the ``fence.i``, may be poisoned or not. The hint port may present nothing for up to two cycles while the model's hint queue holds lines. The limit of 4 cycles for an appended record to reach the index is not checked on its own, and a late update shows only as a lookup that misses or restarts at another position. A record that is overwritten while a stream is still to read it is read as the model holds it. The counters are read about every thousand cycles and after the trace, and their clear by a write and their saturation are checked only by ``unit-cfg``.
   * - ``refetch_fault_lane_full_vm``, ``refetch_fault_lane_full_vm_small``, ``directed_refetch_fault_sv39``, ``directed_refetch_fault_sv48``, ``directed_refetch_fault_machine_jump``
     - The rows also pass on the RTL before the fix of the fault lane of a refetch, so they do not show that fix.
   * - ``top_sv39_upper_wrap``, ``top_sv48_upper_wrap``, ``directed_end_sv39_top``, ``directed_end_sv48_top``
     - The rows check the legal wrap to 0 at the top of the upper half, which the RTL before the fixes at the end of the address space also makes, so they pass on it and do not show those fixes.
   * - ``lp_ser_hold``, ``lp_ser_hold_ftq64``
     - The rows never reach a misfetch of the newest entry while the held block is at the head, so they also pass on the RTL before the fix of that case. Only ``lp_ser_hold_ftq8`` reaches it (``--min-held-misfetches``).
   * - Training record fields that no consumer reads
     - The FTQ's training record and the training queue of ``gm_ghm`` carry the ways, the BTB hit bits, the fall-through decode information with its valid bit and bit 0 of the targets and of the next address, which no training consumer reads. Synthesis keeps the 939 registers at the small range end (768 in the training queue, 171 in ``gm_ftq``). The layout of commit ``cb3156a`` holds 1,367 registers fewer than its synthesized netlist, and the equivalence check of the two shows that nothing reads them. By name they are 1,104 of the training queue's records in ``gm_ghm``, 215 record bits in ``gm_ftq`` and 48 bits of ``gm_iag_ahead_q``, so the 939 are among them. The RTL still holds the 939.
   * - Offset of the fault lane in ``meet_fault_refetch``
     - The row compares the entry of the exception lane after an AXI error but not its offset, which the rule of the Fetch exceptions section now fixes as the offset of the instruction's first halfword.
   * - Valid term of the history's catch-up select
     - Without ``gm_iag_valid_p0`` in ``gm_ghm_catch_up``, only the path that ``gm_ghm`` shows in the repair cycle of a redirect naming a fault block changes, and no table reads the path in that cycle, so no top-level row can fail on it. ``unit-ghm`` checks that output in every cycle and kills m87 on that line. The rows ``directed_fault_restart_far_jump``, ``directed_fault_restart_run_off`` and their twins fail when final selection advances the tables past a fault block.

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
   * - loop predictor, commit ``aef8647``, seeds 7101 to 7105 and 6 runs of seed 7106, stopped
     - 236
     - 180
     - The rule now gives 46 rows, because ``lp_smc_moved`` was added after the count of 45. The ten rows of the failing list above and ``lp_redirect_young`` fail at every seed with their known causes and no lookup or count difference from the loop model, except ``lp_redirect_young`` with seed 7104, which passes. ``lp_replace_owner_change_no_reads`` with seed 7101: the owner check of ``--owners`` failed in cycle 120291 on the program's final jump at 0x800000a6, predicted to itself for priv 0 and CTX 5 on a squashed path that a return mispredicted to 0x80000092 led to. The jump is the last step of the trace and was not yet committed, and how the entry of block 0x80000092 got that target for this owner was not traced. ``lp_apb_changes`` with seed 7102 reached the limit of 1,200 s on the loaded machine and passes in 486 s when run again alone
   * - the failing loop rows on the RTL with misfetch lookups (commit ``040010d``), seeds 7101 to 7103 and the listed seeds
     - 52
     - 39
     - ``lp_diff_start`` and its FTQ twins, ``lp_refetch_mid_loop``, ``lp_partition_owners`` and its FTQ twins, ``lp_redirect_young`` and its FTQ twins, ``lp_shared_owners`` and ``lp_apb_changes`` (seed 7102) pass, with every lookup and count check equal to the loop model. ``lp_replace_queued`` and its FTQ twins fail at every seed because no record reaches an entry replaced while the record's block was in flight (``replaced_record``), with 8 allocations, 5 of them with the branch in flight, and ``lp_replace_owner_change_no_reads`` with seed 7101 fails the owner check as on commit ``aef8647``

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
     - corrected block after 1.00 cycles on average and every warm redirect meets the target: 422 of 422 in ``review08_restart_per_kind`` (520 of 1,072 over all), 263 of 263 at 8 FTQ entries (``restart_per_kind_ftq8``), 451 of 451 at 64 (``restart_per_kind_ftq64``), 335 of 335 serializing commits (``restart_kind_serialize``), all in the ``.ci/run`` of this landing. The stricter check that no window on warm blocks holds a bubble of the restart itself fails in 2 of 539 windows at 8 entries, 3 of 537 at 64, and 5 and 2 windows of the two ``tag_fixes`` rows that fail. Before the early restart the same rows gave 348 of 351, 238 of 241, 374 of 378 and 299 of 306, and before the late way select 252 of 384, 158 of 278, 255 of 338 and 270 of 308.
     - A redirect is warm when its corrected block and the four after it start where committed blocks have started and its five blocks meet no hold, no cache stall and no BTB miss (a misfetch in the window); the causes are defined in ``doc/test_plan.rst``. By kind in ``review08_restart_per_kind`` (warm met of warm, windows that kept the timing): not-taken slot 0 180 of 180 (210 of 210), taken slot 0 106 of 106 (141 of 141), indirect call 9 of 9, not-taken indirect jump 15 of 15 (66 of 66), taken indirect jump 72 of 72 (74 of 74), return 6 of 6, refetch 34 of 34, with no idle cycle of the restart itself and no table stall in the first five cycles. Over all redirects the idle cycles are cache stalls (1,104) and BTB misses (552), which the target does not excuse and which no warm window holds. The restart of the rest of a block, of a misfetch, of a redirect of the block still in final selection and of a serializing commit that changes the configuration still selects the corrected block in r+2, which is where the remaining bubbles are expected; they were not traced. Row m does not hold the return-decode output for position m+1 (``finding_return_target_x``).
   * - Loop predictor gain
     - the design gains from the loop predictor as the models do (``make accuracy``)
     - 186.956 MPKI with LP_EN set against 187.621 cleared over the seventeen programs (a gain of 0.665), against 2.148 for the ahead model and 2.966 for the reference, in the ``.ci/run`` of commit ``db118e5`` (186.957 and 0.664 in the run of the same RTL before it). On the loop predictor's branch, before the early restart, the gain was 3.640 over 15 programs.
     - The design gains, but less than the ahead model. ``make lp-gain-shares`` on the RTL before this landing put 1.158 of the 1.097 MPKI gap on entries out of sync after a misfetched block, which the misfetch lookup addresses. Since the early restart the corrected block is selected without an override in the cycle that sets the counts back, and the four loop rows that lose one exit since then point there. The shares were not measured again on the final RTL. In the ``.ci/run`` of commit ``8a4e1f5`` four programs (``quicksort``, ``huffman``, ``graph_search``, ``tokenizer``) stopped at the checker's ``a_exit_bit``: the exit bit of a trip count learned in the cycle of a restore compared the count before the restore, on which the speculative update no longer lands. Commit ``d7e6e1d`` fixed it, and ``make accuracy`` then passed (1.081 over 17 of 17). When programs are missing, the run's summary line compares the ahead model's subset sum with its full-set sum, a fault of the report script that was not fixed.

Surviving mutants
-----------------

A mutant that survives its test is either killed by a new test or proved equal to the design,
and only a survivor that is neither is waived. One mutant is waived, m69, whose reason is given
in ``dv/mutants_survivors.txt``. Seven survivors are proved equal to the design from reset on the
current RTL by ``make mutants-equiv``, which applies each row to a copy of the RTL, so no input
sequence tells them apart and no test can kill them.
``dv/mutants_survivors.txt`` gives the argument for each, and ``make ci`` counts such a row as
passed only when its proof passes in the same run. On the RTL of this landing ``make mutants-equiv``
proved all seven (m26 94 s, m27 10 s, m43 11 s, m49 4 s, m50 1 s, m59 14 s, m72 14 s). At most two survivors may be waived, each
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
   * - m59
     - fill of the observation copy of the stack pointer in ``gm_ras``
     - equivalence check of ``gm_ras`` from reset
   * - m72
     - reset value of ``gm_ras_obs_fix_top``, the stack top that the testbench reads after a repair
     - equivalence check of ``gm_ras`` from reset
   * - m69 (waived)
     - padding of the row address in the checkpoint snapshot of ``gm_btb``
     - none. The equivalence check reports the snapshot output different, because the padding is written into the checkpoint row, and a restore never reads it back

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
   * - Layout of each unit
     - The unit runs (``make pnr-units``) are not part of the release and were not run on the final RTL. Their last figures and commits are in the README.
   * - Findings of the last design review
     - Each finding has a directed row. ``review_held_block_misfetch`` and ``review_held_block_misfetch_ftq8`` run cold jump blocks with commits held and count misfetches of the newest allocated entry while final selection is held (8 of 1,210 misfetches at 8 entries, 4 of 770 at 32). The probes do not show whether that block is still in the register, so the row shows the case is reached only as far as the allocation index tells. ``review_return_to_return_block`` checks a return whose corrected block is a return reached by a return, with no misfetch of warm code and one return mispredict a round. ``review_successor_after_redirect`` passes since the corrected block is selected in the repair cycle. ``review_order_misfetch_first_halfword`` passes and ``review_order_drop_point`` fails (see Failing tests).
   * - Trigger and fill outputs of the cache
     - ``make unit-icache`` passes with these outputs unchecked. They are compared with the bursts and read beats at the ports only in the top-level ``tpf_`` rows, where the checker ``gm_tpf_mshr_sva`` also asserts the hinted and record-enable bits of the MSHRs.
   * - Depth of the temporal prefetcher's proof
     - ``tpf.flush_owner`` is a bounded proof at depth 16 at eight records and two index sets, and it covers the prefetcher alone, with the fill reports free. The MSHR record-enable bit that a flush clears is outside it.
