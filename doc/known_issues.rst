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

Weaknesses found outside the suite
----------------------------------

These were found by seed sweeps of the top-level tests and are not in the test list yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``callret`` with random register changes, seed 504
     - After a wrong path that popped four entries and then pushed, the stack top differs from the reference model, which expects an exact stack. A checkpoint of pointer, top and the entry below the top cannot repair a deeper overwrite.
   * - ``vm_sv39`` with walker faults, seeds 302 and 312
     - The model and the design disagree on the address after a return mispredicted to a non-canonical target followed by a refetch. Not analysed yet.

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
   * - Test-plan cover points
     - Line and branch coverage is measured (``make coverage``), but the test plan has no named cover points yet.
   * - Prefetch probes
     - The prefetcher probes the cache tags only when no fetch is presented or F1 waits on a miss, which is a subset of the cycles in which F0 leaves the tag RAMs idle.
   * - Indirect predictor training
     - ``gm_ijp`` has one RAM port and trains only in cycles that the prediction read leaves free or steals, so a hot row can delay its training.
   * - Predictions for two successors of one block
     - ``gm_cbp`` picks one of four candidates with two address bits of the block itself. Two successors that agree on both bits still share counters.
   * - Fault address after a refetch into a block
     - A fault packet for a refetch that starts in the middle of a block reports the address of the named offset. When the instruction there is 32 bits wide, its first halfword is 2 bytes earlier.
   * - Waived mutants m26 and m27
     - No input sequence tells them apart from the design (see ``dv/mutants_waived.txt``). The equivalence runs were made on generated copies that are not kept in the repository.
