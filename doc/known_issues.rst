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

Weaknesses found outside the suite
----------------------------------

These were found by seed sweeps of the top-level tests, or by synthesis where the row says so,
and are not in the test list yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Finding
   * - ``callret`` with random register changes, seed 504
     - After a wrong path that popped four entries and then pushed, the stack top differs from the reference model, which expects an exact stack. A checkpoint of pointer, top and the entry below the top cannot repair a deeper overwrite.
   * - ``vm_sv39`` with walker faults, seeds 302 and 312
     - The model and the design disagree on the address after a return mispredicted to a non-canonical target followed by a refetch. Not analysed yet.
   * - Synthesis of ``gm_cbp``
     - ``gm_cbp_train.v`` reads ``gm_cbp_u_all_t[(gm_cbp_prov_t-3'd1)*2+:2]``, which passes the end of the 8-bit vector for a provider number above 4. Simulation gives x there and the netlist any value, so the equivalence check of the routed unit treats that x as a free value. It is harmless only if the provider number never exceeds 4.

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

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the whole block
     - Not run. The block is laid out unit by unit (``make pnr``), so the paths between units are timed only against the port delays of the constraint file.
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
