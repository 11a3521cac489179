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
   * - ``accuracy``
     - The accuracy target is missed (see below).
   * - ``walker_faults``
     - A 32-bit jump straddles the page boundary at 0x40403000 and the walk of the second page faults. After the refetch that follows the fault, the block is delivered from 0x40403000 instead of the straddling instruction at 0x40402ffe, so the path leaves the trace. The design before the conditional predictor's indexing change fails the same way on 16 of seeds 1 to 60 of this row (``vm_sv39 --walk-faults 4``), as the design after it does. The changed predictions move seed 24 onto such a case. The refetch of a straddling instruction after a fault is not analysed yet.
   * - ``table_long_history``
     - After warm-up the design makes 301 conditional mispredicts in 200 rounds against a bound of 50. That is the count a predictor with at most 128 outcomes of history must make, one loop exit per round and every other repeated test. The model in ahead mode loses the same branches (488 over the run, against 40 without ahead indexing), and in that model the loss appears between spans of 100 and 150 outcomes, so the longest table is reached but the ahead-indexed lookup does not separate the two phases of the pattern.
   * - ``table_indirect_aligned``
     - Eight indirect targets 256 bytes apart, which differ only in address bits 8 to 10, are not told apart. After warm-up 597 of 599 jumps mispredict against a bound of 75. The same cycle with targets that differ in bits 2 to 10 (``table_indirect_cycle``) has none. The specification does not give the bits that enter the path history.
   * - ``deep_recursion_default``, ``deep_recursion_large``
     - Past the stack depth the design stops predicting returns (at 32 entries, 31 of the first 301 returns are predicted and the rest are delivered as not taken), while the reference model keeps a circular stack. The stack top checked after a return mispredict therefore differs from the model. The specification does not say what the stack does on overflow. With the stack check skipped (``--skip-history``) the default build makes 1,630 return mispredicts, exactly the bound that holds for any overflow policy.

Weaknesses found outside the suite
----------------------------------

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
     - 2.00 cycles to the corrected block, 3.77 bubbles in five blocks, over 1,474 redirects (``make test-top``, ``review08_restart_per_kind``)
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
   * - Test-plan cover points
     - Line and branch coverage is measured (``make coverage``), but the test plan has no named cover points yet.
   * - Prefetch probes
     - The prefetcher probes the cache tags only when no fetch is presented or F1 waits on a miss, which is a subset of the cycles in which F0 leaves the tag RAMs idle.
   * - Indirect predictor training
     - ``gm_ijp`` has one RAM port and trains only in cycles that the prediction read leaves free or steals, so a hot row can delay its training.
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters, although their entries no longer hit for each other when they were reached by different B(k-3) or B(k-2).
   * - Fault address after a refetch into a block
     - A fault packet for a refetch that starts in the middle of a block reports the address of the named offset. When the instruction there is 32 bits wide, its first halfword is 2 bytes earlier.
   * - Waived mutants m26 and m27
     - No input sequence tells them apart from the design (see ``dv/mutants_waived.txt``). The equivalence runs were made on generated copies that are not kept in the repository.
