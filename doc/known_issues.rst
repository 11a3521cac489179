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

Seed sweep
----------

Every top-level test with random stimulus options (33 rows, the measurements left out) was run
once more with seeds 7001 to 7020, 660 runs, on the RTL before the fault-lane correction for
refetches was merged. 653 passed. The 7 failures were all ``walker_faults`` (seeds 7006, 7008,
7010, 7011, 7015, 7016 and 7018) at a 32-bit instruction that straddles a page end into a page
whose walk had faulted. The refetch of its fault lane delivered the upper half alone as a 16-bit
instruction, or (seed 7008) a second fault lane 2 bytes late. Each seed is now a row of its own,
and all seven pass since the straddling instruction is written back to its FTQ entry from a
fault lane.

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
     - 1.180 times the model, summed over nine programs (``make accuracy``)
     - Ahead indexing alone costs about 12% on the program set in the model itself, measured with the model in ahead mode. The rest comes from training records dropped when the queue is full, wrong-path effects and the training delay of the hardware.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make pnr`` (placement and routing, equivalence of the routed netlist, gate-level run from X)
     - Not run. It belongs to a release, and the design is not at release state.
   * - Stack top after a redirect
     - The testbench compares the stack top only while the reference model knows it. A squashed path can overwrite any entry below the two that a repair restores, and the blocks it predicted are not all delivered, so the model treats every deeper entry as unknown until a block predicted after the repair pushes into it. In ``deep_recursion_small_stack`` the top is skipped in 523 of 998 checks, in ``callret_apb_changes_small_504`` in 340 of 7,037. The pointer is compared after every redirect.
   * - Test-plan cover points
     - Line and branch coverage is measured (``make coverage``), but the test plan has no named cover points yet.
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters.
   * - Waived mutants m26 and m27
     - No input sequence tells them apart from the design (see ``dv/mutants_waived.txt``). The equivalence runs were made on generated copies that are not kept in the repository.
