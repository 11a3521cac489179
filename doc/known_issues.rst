Known issues
============

Each line names a failing test, a missed target or a feature that is not built yet, with its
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
     - The same measurement with an FTQ of 8 and of 64 entries misses the target for the same causes. At 8 entries 258 of 305 redirects on warm tables meet it, at 64 entries 303 of 350.
   * - ``accuracy``
     - The accuracy target is missed (see below).
   * - ``table_long_history``
     - After warm-up the design makes 301 conditional mispredicts in 200 rounds against a bound of 50. That is the count a predictor with at most 128 outcomes of history must make, one loop exit per round and every other repeated test. The model in ahead mode loses the same branches (488 over the run, against 40 without ahead indexing), and in that model the loss appears between spans of 100 and 150 outcomes. The same kernel with a span of 100 (``table_mid_history``) makes one mispredict in 300 rounds. The table of 512 outcomes does work elsewhere, because the test 310 outcomes after its twin in ``long_history`` is predicted, so the loss depends on the pattern. It has not been analysed further.
   * - ``restart_kind_mispredict_taken``
     - The restart target is missed. Over 549 warm taken mispredicts the corrected block reaches the cache in r + 2 and the five blocks take one bubble. The five blocks are the architectural ones.
   * - ``restart_kind_mispredict_nottaken``
     - The restart target is missed. Over 544 warm slot 0 mispredicts resolved not taken the rest of the block reaches the cache in r + 2, with no bubble after it.
   * - ``restart_kind_refetch``
     - The restart target is missed. Over 441 warm refetches the refetched block reaches the cache in r + 2, with no bubble after it.
   * - ``restart_kind_serialize``
     - The restart target is missed. After a serializing commit that carries no command and changes no mode, the restart block reaches the cache in r + 2 and the third block after it misfetches on every occurrence, although the kernel has no misfetch on warm code without redirects. The specification restarts such a commit from the checkpoint, so the third block should be predicted right.
   * - ``restart_fault2_stall``
     - A mispredict presented while commits are held and the prediction side waits for a free entry is followed by a misfetch of the corrected block or of a block soon after it (a jump target, a call target or the block after a return, all warm). Without redirects the kernel has no misfetch on warm code. No instruction is lost or repeated.
   * - ``restart_fault2_refetch``
     - After refetches the block at a return target misfetches on warm code (50 times in the run). A refetch must leave the prediction side untouched, and without refetches the kernel has no misfetch on warm code. No instruction is lost or repeated.
   * - ``restart_fault2_small``
     - At FTQ 8 the block at a return target misfetches on warm code whenever the prediction side has waited for a free entry, with or without redirects (about 300 times in the run). No instruction is lost or repeated.
   * - ``restart_fault1_misfetch_small``
     - The stimulus falls short. At FTQ 8 only 35 redirects are presented one cycle before a pending misfetch, against the 50 the row requires, because a single block of the program misfetches (5 cycles from fetch to misfetch). No check of the design fails. The row was first run on the tree in which the cover checker builds again, and it has not been analysed further.

Seed sweep
----------

These were found by seed sweeps of the top-level tests or by reading the compiled programs, and
are not in the test list yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``callret`` with random register changes, seed 504
     - After a wrong path that popped four entries and then pushed, the stack top differs from the reference model, which expects an exact stack. A checkpoint of pointer, top and the entry below the top cannot repair a deeper overwrite.
   * - ``vm_sv39`` with walker faults, seeds 302 and 312
     - The model and the design disagree on the address after a return mispredicted to a non-canonical target followed by a refetch. Not analysed yet.
   * - ``calls`` at ``-O2``
     - The compiler turns ``depth`` into a loop, so ``deep_recursion_small_stack`` and ``model_calls`` recurse at most 12 levels (``fib``) and never past the stack. ``deep_recursion`` recurses 300 to 305 levels.
   * - ``restart_random`` with the warm-misfetch check (``--no-warm-misfetch``), seed 151
     - 536 misfetches on warm code over about 1,500 conditional mispredicts, 29 of them on the corrected block and 311 later in an epoch begun by a back-end redirect. The first is the block after a return. The same check finds none on ``restart_kinds`` without redirects, so the misfetches follow redirects and stalls. They cost fetch bandwidth, and no instruction is lost or repeated.
   * - ``restart_fence`` with ``--measure reconfig``, L2 latency 2 to 30 and walk latency 1 to 20, seeds 111 and 112
     - The longest reconfiguration is 25 and 26 cycles. The restart block after ``fence.i`` or ``sfence.vma`` waits for its fill or its walk, and the 24-cycle limit makes no exception for them. The rows in the suite run with short latencies, as ``reconfig_time_vm`` does.
Every top-level test with random stimulus options (33 rows, the measurements left out) was run
once more with seeds 7001 to 7020, 660 runs, on the RTL before the fault-lane correction for
refetches was merged. 653 passed. The 7 failures were all ``walker_faults`` (seeds 7006, 7008,
7010, 7011, 7015, 7016 and 7018) at a 32-bit instruction that straddles a page end into a page
whose walk had faulted. The refetch of its fault lane delivered the upper half alone as a 16-bit
instruction, or (seed 7008) a second fault lane 2 bytes late. Each seed is now a row of its own,
and all seven pass since the straddling instruction is written back to its FTQ entry from a
fault lane.
   * - Reading of the checkpoint-row rules against ``gm_btb``, ``gm_ijp`` and ``gm_dip``
     - A redirect of the block still in the final-selection register (the FTQ short of room) finds no checkpoint row, and these three tables load the live snapshot, which is one block behind the row X needs. X is then checked against the BTB entries, the indirect target and the two-ahead decode information read for B(m) itself. The corrected block still comes out right through the tag check and a misfetch, so only bandwidth is lost. ``gm_cbp`` steps its stages from B(m) instead, and the same rule would fix these tables. A probe build that printed every such step counted 17 in ``random_calls``, 18 in ``random_loops``, 33 in ``second04_owner_isolation`` and 151 in ``restart_fault5_full_ftq``, so the case is not limited to a full FTQ. What it costs these three tables was not measured.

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
     - corrected block after 1.00 cycles for all 1,125 redirects, 2.73 bubbles in five blocks; 272 of the 330 redirects on warm tables with a free entry and a ready cache meet the target (``make test-top``, ``review08_restart_per_kind``)
     - The corrected block reaches the cache in the next cycle for every kind. On warm tables a redirect misses the target when a tag correction repeats the selection of X's successor, whose BTB way was mispredicted, or of X itself after a not-taken slot-0 branch whose block goes on, because X is then selected in the repair cycle from a late address and its way is not settled there. A refetch misses when a training record takes a table port, because a refetch does not hold urgent training. The test program redirects about every seven cycles, so most redirects see a BTB miss, a misfetch or a cache miss in their first five blocks, which the target's conditions exclude. The test prints the idle cycles per kind and cause.
     - 2.00 cycles to the corrected block, 3.97 bubbles in five blocks, over 1,453 redirects (``make test-top``, ``review08_restart_per_kind``)
     - The resolve port is registered before the redirect is arbitrated, so the corrected block enters the final-selection register one cycle later than the plan's chain, and the cycle after it is spent on the checkpoint restore. Removing the port register puts the port delay, the age arbitration, the FTQ read and the repeated selection in one cycle.
   * - Accuracy
     - conditional mispredictions per thousand instructions within 10% of the model without ahead pipelining
     - 1.190 times the model, summed over sixteen programs (``make accuracy``)
     - The model's own ahead lookup is at 1.073 of the model without ahead pipelining (``make accuracy``, ``make accuracy-model``), so the indexing alone is within the limit, and the design is at 1.109 of the model's ahead lookup. The wrong directions of ``gm_cbp`` itself in the records it trained on come to 199.0 MPKI, 1.123 times the model (column "RTL own" of ``make accuracy``). The other 11.9 MPKI that the testbench counts are branches whose direction the front end did not take from the conditional predictor, while the model is fed with exact decode information and always follows its own direction. In ``gm_iag`` a taken direction is followed only for a slot of the block's decode information and only while the block's own BTB entry is in use (``gm_iag_entry_use``), because only that entry holds the targets, so a branch that the BTB does not hold with its target is predicted to fall through whatever the conditional predictor says. Which of these cases dominates on the program set was not analysed. The count also includes the effect of training records dropped while the BTB holds the queue (see below), and of a training delay that differs from the fixed 18 blocks of the model.

Training records dropped on the program set
-------------------------------------------

A record that commits while the 16-entry training queue is full is dropped for every table.
``make accuracy`` prints the drops of each program and charges each drop to the queue consumer
that still holds the oldest record, and inside ``gm_cbp`` to the table whose engine held the
record being dispatched. Over the sixteen programs 16,716 records were dropped (13,653 of them
in ``long_history``).

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Held by
     - Drops
     - Cause
   * - ``gm_btb``
     - 16,450
     - The BTB is the slowest consumer of the queue. Its training was not changed with the conditional predictor's engines.
   * - ``gm_ijp``
     - 158
     - The indirect predictor trains only in cycles that the prediction read leaves free or steals (see below).
   * - ``gm_cbp``
     - 107
     - 29 were also charged to a table engine that held an operation and a waiting one (27 to table 0, the first choice for an allocation, one to table 1 and one to the bimodal table). For the others no engine held the record, which leaves the record register, taking one record per cycle against up to two commits per cycle.
   * - ``gm_dip``
     - 3
     - Not analysed.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make pnr`` (placement and routing, equivalence of the routed netlist, gate-level run from X)
     - Not run. It belongs to a release, and the design is not at release state.
   * - Prefetch probes
     - The prefetcher probes the cache tags only when no fetch is presented or F1 waits on a miss, which is a subset of the cycles in which F0 leaves the tag RAMs idle.
   * - Indirect predictor training
     - ``gm_ijp`` has one RAM port and trains only in cycles that the prediction read leaves free or steals, so a hot row can delay its training.
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters, although their entries no longer hit for each other when they were reached by different B(k-3) or B(k-2).
   * - Fault address after a refetch into a block
     - A fault packet for a refetch that starts in the middle of a block reports the address of the named offset. When the instruction there is 32 bits wide, its first halfword is 2 bytes earlier.
   * - Stack top after a redirect
     - The testbench compares the stack top only while the reference model knows it. A squashed path can overwrite any entry below the two that a repair restores, and the blocks it predicted are not all delivered, so the model treats every deeper entry as unknown until a block predicted after the repair pushes into it. In ``deep_recursion_small_stack`` the top is skipped in 523 of 998 checks, in ``callret_apb_changes_small_504`` in 340 of 7,037. The pointer is compared after every redirect.
   * - Test-plan cover points
     - Line and branch coverage is measured (``make coverage``), but the test plan has no named cover points yet.
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters.
   * - Waived mutants m26 and m27
     - No input sequence tells them apart from the design (see ``dv/mutants_waived.txt``). The equivalence runs were made on generated copies that are not kept in the repository.
