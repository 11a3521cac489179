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
     - The same measurement with an FTQ of 8 and of 64 entries misses the target for the same causes. At 8 entries 879 of 949 redirects on warm tables meet it, at 64 entries 449 of 483.
   * - ``accuracy``
     - The accuracy target is missed (see below).
   * - ``table_long_history``
     - After warm-up the design makes 301 conditional mispredicts in 200 rounds against a bound of 50. That is the count a predictor with at most 128 outcomes of history must make, one loop exit per round and every other repeated test. The model in ahead mode loses the same branches (488 over the run, against 40 without ahead indexing), and in that model the loss appears between spans of 100 and 150 outcomes. The same kernel with a span of 100 (``table_mid_history``) makes one mispredict in 300 rounds. The table of 512 outcomes does work elsewhere, because the test 310 outcomes after its twin in ``long_history`` is predicted, so the loss depends on the pattern. It has not been analysed further.
   * - ``restart_kind_serialize``
     - After a serializing commit that carries no command and changes no mode, the restart address lies inside the committed block B(m) and was never the start of a block. The specification fetches it as a block X of its own under entry m+1 and takes X's prediction from X's own BTB entry in the restored row m, so the first commit that restarts at an address finds no entry, X falls through, and its misfetch is raised while the fourth of the five blocks is due. Training then keeps X's entry beside that of B(m+1) in the same row, and a later commit at the same address is predicted while the entry stays. With ``--keep-going`` 17 of the 94 commits of the run end in such a misfetch, and 14 of the 16 other warm ones meet the restart target. Predicting X from B(m)'s record would need the tables one block behind row m and X's outcomes in the history only after the redirect, which the specified chain does not provide.

Seed sweep
----------

These were found by seed sweeps of the top-level tests, or by synthesis where the row says so,
and are not in the test list yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``callret`` with random register changes, seed 504
     - After a wrong path that popped four entries and then pushed, the stack top differs from the reference model, which expects an exact stack. A checkpoint of pointer, top and the entry below the top cannot repair a deeper overwrite.
   * - ``calls`` at ``-O2``
     - The compiler turns ``depth`` into a loop, so ``deep_recursion_small_stack`` and ``model_calls`` recurse at most 12 levels (``fib``) and never past the stack. ``deep_recursion`` recurses 300 to 305 levels.
   * - ``restart_random`` with the warm-misfetch check (``--no-warm-misfetch``), seed 151
     - 15 misfetches on warm code, one of them on the corrected block and 6 later in an epoch begun by a back-end redirect. The first is the block at 0x80000080. The same check finds none on ``restart_kinds`` with or without redirects. They cost fetch bandwidth, and no instruction is lost or repeated.
   * - ``restart_fence`` with ``--measure reconfig``, L2 latency 2 to 30 and walk latency 1 to 20, seeds 111 and 112
     - The longest reconfiguration is 25 and 26 cycles. The restart block after ``fence.i`` or ``sfence.vma`` waits for its fill or its walk, and the 24-cycle limit makes no exception for them. The rows in the suite run with short latencies, as ``reconfig_time_vm`` does.
   * - Synthesis of ``gm_cbp``
     - ``gm_cbp_train.v`` reads ``gm_cbp_u_all_t[(gm_cbp_prov_t-3'd1)*2+:2]``, which passes the end of the 8-bit vector for a provider number above 4. Simulation gives x there and the netlist any value, so the equivalence check of the routed unit treats that x as a free value. It is harmless only if the provider number never exceeds 4.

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
     - corrected block after 1.00 cycles for all 1,508 redirects, 2.35 bubbles in five blocks; 681 of the 725 redirects on warm tables with a free entry and a ready cache meet the target (``make test-top``, ``review08_restart_per_kind``)
     - The corrected block reaches the cache in the next cycle for every kind, and every return mispredict and all but one refetch meet the target. A taken redirect spends its one allowed bubble in r+2, where X's successor is selected, so any tag correction in its next blocks misses the target. The tag corrections come from the BTB way that a block's entry predicts for its successor, and the same transitions are corrected in runs without redirects (0x80000068 to 0x80000076 of the restart program on every pass), so the way training of ``gm_btb`` decides most of the figure. The other misses see a table stall in the same blocks. The test program redirects about every seven cycles, so most redirects see a BTB miss, a misfetch or a cache miss in their first five blocks, which the target's conditions exclude. The test prints the idle cycles per kind and cause.
   * - Accuracy
     - conditional mispredictions per thousand instructions within 10% of the model without ahead pipelining
     - 1.109 times the model with 8, 32, 128 and 512 outcomes of history, summed over sixteen programs (``make accuracy``). This is the stricter of the two references, and the target is claimed against it. Against a model with the design's lengths of 4, 32, 128 and 512 outcomes the ratio is 1.090 (``make accuracy ACCURACY_MODEL_OPTIONS="--reference-lengths 4,32,128,512"``).
     - The model's own ahead lookup is at 1.073 of the reference (``make accuracy-model``), and the design at 1.033 of the ahead lookup (196.5 against 190.2 MPKI). The wrong directions of ``gm_cbp`` in the records it trained on come to 174.3 MPKI (column "RTL own"), but a record dropped by the full training queue is neither trained nor counted there, and the drops gather after mispredicts. With the queue's urgent level (``URGENT_ABOVE`` in ``gm_ghm_trnq``) raised from 8 to 12 records and the programs run as ``make accuracy`` runs them, ``quicksort`` dropped 9,401 records instead of 5,998, its "RTL own" figure fell from 44.3 to 41.5 MPKI and its total rose from 52.2 to 52.6 MPKI, and ``loops``, ``restart`` and ``graph_search`` also rose. The difference between the two columns is therefore mostly the mispredicts of dropped records. The largest excesses over the ahead lookup are ``graph_search`` (2.8 MPKI), ``loops`` (2.7) and ``quicksort`` (1.5). Their cause was not found.
   * - Layout timing of ``gm_align``
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr``)
     - worst setup slack -610.8 ps at the slow corner, 133 failing ends (``make pnr``)
     - The misfetch outputs (``gm_align_mf_target0``, ``gm_align_mf_target1``, ``gm_align_mf_dinfo``, ``gm_align_mf_valid``) are computed in the cycle in which ``gm_ftq_al_straddle_valid`` arrives, through the target adder, so an input-to-output path of about 1.26 ns sits inside the 0.65 ns that the port delays leave. Paths between registers meet.
   * - Layout timing of ``gm_iag``
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr``)
     - worst setup slack -181.8 ps at the slow corner, 338 failing ends (``make pnr``)
     - ``gm_ftq_head_idx`` and ``gm_cfg_ser_ftq_idx`` reach ``gm_iag_rdr_fetch_idx``, ``gm_iag_rdr_fetch_offset``, ``gm_iag_ftq_rec_p0``, ``gm_iag_rdr_ras_push_pc`` and ``gm_iag_ras_push_pc_p0`` in the same cycle, through more logic than the 0.65 ns that the port delays leave. ``gm_dip_two_dinfo_p0`` reaches ``gm_iag_pc_q``, ``gm_iag_ftdi_q`` and ``gm_iag_way_q`` 95 ps late. Paths between registers meet.
   * - Layout timing of ``gm_ftq`` at 32 entries
     - no negative setup or hold slack at either corner, 2.5 ns (``make pnr-flow-gm_ftq PNR_PARAMS_gm_ftq=``)
     - worst setup slack -13.7 ps at the slow corner, one failing end
     - ``gm_iag_rdr_ftq_idx`` reaches ``gm_ftq_fetched_q`` of entry 5 13.7 ps late. ``make pnr`` lays the unit out at 8 entries, where it meets timing.

Training records dropped on the program set
-------------------------------------------

A record that commits while the 16-entry training queue is full is dropped for every table.
``make accuracy`` prints the drops of each program and charges each drop to the queue consumer
that still holds the oldest record, and inside ``gm_cbp`` to the table whose engine held the
record being dispatched. Over the sixteen programs 17,398 records were dropped.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Held by
     - Drops
     - Cause
   * - ``gm_cbp``
     - 9,304
     - 8,608 were also charged to the engine of table 0, the first choice for an allocation, which holds an operation and a waiting one after a run of mispredicts (5,369 in ``quicksort``, 1,625 in ``restart``, 1,098 in ``graph_search``).
   * - ``gm_btb``
     - 7,445
     - Most are in ``long_history`` (4,706) and ``bytecode`` (2,057). The BTB makes one or two read-modify-write operations for a record that needs them, one record at a time.
   * - ``gm_ijp``
     - 649
     - The indirect predictor trains only in cycles that the prediction read leaves free or steals.
   * - ``gm_dip``
     - 7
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
   * - Layout of the whole block
     - Not run. The block is laid out unit by unit (``make pnr``), so the paths between units are timed only against the port delays of the constraint file.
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
   * - Stack top after a redirect
     - The testbench compares the stack top only while the reference model knows it. A squashed path can overwrite any entry below the two that a repair restores, and the blocks it predicted are not all delivered, so the model treats every deeper entry as unknown until a block predicted after the repair pushes into it. In ``deep_recursion_small_stack`` the top is skipped in 523 of 998 checks, in ``callret_apb_changes_small_504`` in 340 of 7,037. The pointer is compared after every redirect.
   * - Waived mutants m26 and m27
     - No input sequence tells them apart from the design (see ``dv/mutants_waived.txt``). The equivalence runs were made on generated copies that are not kept in the repository.
