Design review
=============

The architecture was reviewed before design work by working concrete cases through it, and
reviewed again later from the plan and the requirements alone. Each fault below was shown
with a failing case. The plan was then fixed, and each row names the test or run that covers
the case. Test names are those of ``dv/tests/plan.csv`` and the unit testbenches. The cover
points that mark the cases in the checkers are listed in ``doc/test_plan.rst``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A 32-bit branch at line offset 62 or page offset 4094 fits in no legal block, so the block is cut before it, the next block still straddles, and the misfetch repeats forever.
     - serious
     - A straddling instruction belongs to the later block, at offset 0 with the straddle flag, and its PC is the later block's start minus 2.
     - ``review01_straddle_transfer``, ``review01_straddle_page_fault``, ``straddle_lines_pages``
   * - A misfetch restarted as a redirect of the previous block fetches the block again, so instructions delivered before the correction come twice, and the epoch drop discards older instructions still in the buffer.
     - serious
     - The whole block is checked before any of it is delivered, a misfetch is a redirect of the block's own entry, and redirects squash by position.
     - ``review02_misfetch_full_buffer``
   * - A misfetch on the oldest FTQ entry needs the row of the entry before it, which commit has already freed and a new block has reused (FTQ of 8, long L2 miss).
     - serious
     - A misfetch needs only its own entry's record and checkpoint row, which are still live.
     - ``review03_misfetch_oldest_ftq8``
   * - A redirect on the newest entry with the FTQ full leaves the corrected block without an entry, and its index aliases an uncommitted entry.
     - serious
     - One entry is kept in reserve for the block a redirect creates.
     - ``review04_full_ftq_newest_redirect_ftq8``, ``review04_full_ftq_newest_redirect_ftq32``
   * - A serializing commit and a same-cycle redirect are ordered two ways at once.
     - serious
     - The serializing commit names its entry and offset. The older request is applied and the younger is dropped, and a serializing restart takes history and stack from its own entry.
     - ``review05_ser_older_redirect``, ``review05_ser_younger_redirect``
   * - The return-decode table read with the stack top of two cycles before gives a return target the wrong dinfo after a return, and a warm call chain misfetches every iteration (about 0.55 blocks per cycle).
     - serious
     - The return-decode table is in flops and read in the cycle before with that cycle's stack top.
     - ``review06_callret_consecutive``, ``review06_callret_bandwidth``
   * - A fill writes half-lines into a victim way whose old tag is still valid, so a fetch hits new bytes under the old tag, and two MSHRs on one set and way mix interleaved beats.
     - serious
     - The victim's valid bit is cleared when the MSHR is allocated, and no two MSHRs hold the same set and way.
     - ``review07_axi_interleave``, ``unit-icache``
   * - A slot 0 branch predicted taken that resolves not taken, or a back-end flush in mid-block, restarts inside the block with no dinfo, which costs a second bubble and a later misfetch.
     - serious
     - The FTQ record holds every input of the successor's selection, a mispredict repeats that selection with the corrected outcome, the rest of the block is fetched first, and a replay is a refetch that rewinds the fetch side only.
     - ``review08_restart_per_kind``
   * - A block without control transfers never gets a BTB entry, so its predicted way always misses and every such block costs a bubble (0.6 blocks per cycle on an unrolled loop).
     - serious
     - The tag check matters only when the dinfo comes from the block's own entry or shows a control transfer, and a block reached by a taken exit always gets an entry.
     - ``review09_unrolled_bandwidth``
   * - The checkpoint row needs about 1,350 bits, but four 64x256 macros give 1,024.
     - serious
     - The row width is the sum of the tables' snapshot widths, and the RAM wrapper tiles it onto as many macros as it needs.
     - ``make synth`` netlist: 8 fakeram7_64x256 for a 1,850-bit row
   * - A flush or policy change clears the row-valid flops, and queued training records from before it write old entries back. Draining the queue instead takes about 32 port cycles.
     - serious
     - Each training record carries the flush generation of the structures it trains, and records older than a flush are discarded.
     - ``review11_flush_policy_reconfig``, ``unit-ghm``
   * - The fetch-source rule picks the block in the final-selection register again in the cycle after a redirect and fetches it twice in one epoch.
     - minor
     - That source is used only when the block's entry has not been fetched and no older entry waits.
     - ``review12_fetch_once`` and the fetch-once checker in every top-level run
   * - A block of 16 compressed instructions needs two decode cycles, so such a kernel cannot reach 0.97 blocks per cycle.
     - minor
     - The bandwidth target is measured on kernels of at most 8 instructions per block.
     - ``bandwidth_taken_loop`` states its instructions per block
   * - One single-port macro cannot serve both decode tables, which are read every cycle at different addresses.
     - minor
     - The return-decode table is in flops and the two-ahead table has its own RAM.
     - ``make elab``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - With commit stalled and the FTQ full, the newest block mispredicts, the corrected block takes the reserve entry, and a misfetch on it needs another entry that is still uncommitted.
     - serious
     - When no entry is free, the corrected exit is stored in entry m and block generation waits until a commit frees an entry.
     - ``second01_newest_redirect_twice_ftq8``, ``unit-iag``
   * - A refetch that starts at a straddling instruction finds only its second half, because the first half was fetched with an older, already committed block.
     - serious
     - The first halfword of a straddling instruction is kept in the later block's FTQ entry and reloaded on such a refetch.
     - ``second02_refetch_straddle``
   * - The conditional prediction for a block depends neither on the block nor on its predecessor's exit, so two successors of a 50/50 branch share every counter.
     - serious
     - Each table keeps four candidates to the last cycle, where two bits of the block's own address pick one. Two successors that agree on both bits still share counters.
     - ``unit-cbp`` (the two successors of a 50/50 branch mispredict 0.00 with the fix and 0.48 without it)
   * - After a privilege change, the restart uses predictions that were read under the old owner and saved in the checkpoint row.
     - serious
     - A serializing commit that changes the owner, the policy, an enable or a flush restarts cold: the checkpoint is ignored and every ahead stage is invalidated.
     - ``second04_owner_isolation``
   * - ``sfence.vma`` by address removes only one piece of a 512 GB page held as several 1 GB entries.
     - serious
     - Entries from a 512 GB leaf are marked, and ``sfence.vma`` by address compares only address bits 47:39 for them.
     - ``second05_sfence_512g``
   * - A non-canonical target truncated to 56 bits becomes a valid address, and sign extension gives a Bare-mode physical address a wrong PC.
     - serious
     - A redirect target keeps its full 64 bits for the fault packet, and Bare mode zero-extends the PC.
     - ``second06_non_canonical_pc``

Restart chain review
--------------------

The restart target was missed as built, so a faster chain was proposed: arbitration and the
checkpoint RAM address in the port cycle r, the corrected block X at F0 from the registered
winner in r+1 while the selection of B(m) is repeated and the tables load the row, and the
successor of X selected in r+2. The chain was worked through from the requirements and the design
documents before it was built, and each fault below is a requirement of the redesign.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A younger resolve arrives in r+1, after the redirect of r has won, is arbitrated alone and restarts the old path in a newer epoch.
     - serious
     - A resolve or serializing request strictly younger than the point of the redirect being applied, or of the last one until the decode port takes an instruction, is dropped.
     - ``restart_fault1_younger``, ``restart_fault1_younger_small``, ``restart_younger_after_redirect``, ``restart_younger_after_redirect_ftq8``, ``unit-iag``
   * - A misfetch of an old-path block arrives in r+1, after the redirect of r has won, and restarts the old path.
     - serious
     - A misfetch is suppressed in a squash cycle and checked against the redirect applied in its own cycle.
     - ``restart_fault1_misfetch``, ``restart_fault1_misfetch_small``
   * - X is fetched before its own selection. A BTB way misprediction for X causes a tag correction in r+2 and a late record, or a table stalls, and alignment checks X against a stale record and raises a false misfetch.
     - serious
     - X's BTB way is settled in the repair cycle from the restored row, and the check stage waits for a settled record of every block.
     - ``restart_fault2_stall``, ``restart_fault2_refetch``, ``restart_fault2_small``, ``restart_fault2_stream_small``, ``restart_fault2_random``, ``restart_fault2_random_small``, ``unit-iag``, ``unit-ftq``
   * - The checkpoint read in r takes the single RAM port from the row write of that cycle, which is never retried, so a later mispredict restores a row from an earlier lap, possibly under another owner.
     - serious
     - The displaced write stays pending and is written in a later cycle. A refetch reads no row.
     - ``restart_fault3_pairs``, ``restart_fault3_pairs_small``, ``restart_fault3_pairs_calls``, ``restart_fault5_full_ftq_small``, ``displaced_write_retried`` in the ``gm_iag`` checker
   * - A serializing commit with ``sfence.vma`` or ``fence.i`` takes the fast path, and X is looked up in r+1 before the invalidation lands, so it hits a stale ITLB entry or cache line.
     - serious
     - A serializing commit with a command or a change of mode takes the path of a cold restart, and X is fetched after the invalidation, within the 24-cycle reconfiguration limit.
     - ``restart_fault4_fence``, ``restart_fault4_fence_small``, ``restart_fault4_fence_misses``, ``no_fast_for_cold_serial`` in the ``gm_iag`` checker
   * - The reserve entry is already used (commits stalled, a second mispredict on the newest block), so the index of X is the uncommitted head, and fetching under it corrupts the head's record.
     - serious
     - The corrected block is fetched early only when its entry is free. Otherwise X waits in the final-selection register.
     - ``restart_fault5_full_ftq_small``, ``restart_fault5_full_ftq_calls_small``, ``restart_fault5_full_ftq``, ``review04_full_ftq_newest_redirect_ftq8``, ``second01_newest_redirect_twice_ftq8``, ``fast_needs_entry`` in the ``gm_iag`` checker
   * - The misfetch request is registered for timing and presented one cycle after the check. A back-end redirect applied in that cycle flushes the waiting block, yet ``gm_iag_rdrq`` still registers the request, checks it only against the redirect of its own arbitration cycle, and restarts fetch at an entry of the squashed path.
     - serious
     - A redirect in the presenting cycle suppresses the request, as a squash did for the request taken straight from the check, and the block waits at the head of the check stage until its misfetch redirect or a flush.
     - ``unit-align``, whose 12 runs all fail with the suppression taken out, ``restart_fault1_misfetch``, ``restart_fault1_misfetch_small``

Indexing change of the conditional predictor
--------------------------------------------

The partial tags of ``gm_cbp`` were extended with hashes of the whole start addresses of
B(k-3) and B(k-2), the shortest history was cut to 4 outcomes, and the training engines were
pipelined. The cases below were worked through the changed design when the change was made,
before it was reviewed independently. That review and what came of it are in the next section.
No case below showed a fault, so the fix column gives the property that the case relies on.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Case
     - Severity
     - Property it relies on
     - Test or run
   * - B(m) mispredicts and is restored from row m, written while B(m+1) was in the register. The middle stage of that row holds candidates for B(m+3) whose tags already took the hash of B(m) in cycle m, and their B(k-2) bits are still open. After the restore the corrected block X is in the register when that stage moves on, so the open bits are matched against the hash of X, not of the wrong-path B(m+1).
     - none found
     - The B(k-3) hash is applied in the cycle of B(k-3) and the B(k-2) bits are carried as tag differences, not as a finished compare, so a row saved before B(k-2) is known can be completed on either path. The middle stage grew by 8 bits per table for this.
     - ``unit-cbp`` (``restore``, ``mixed``: every cycle against the model and every settled lookup against a direct lookup with the real in-flight blocks), ``random_*`` rows
   * - The prediction side holds for several cycles (stall or steal) while B(k-3) is in the register.
     - none found
     - The stage registers hold, and the hash is recomputed from the same final-selection register and the same repeated RAM read each cycle.
     - ``unit-cbp`` (``holds``, ``urgent``)
   * - An entry allocated for the path B(k-3) = P, B(k-2) = Q is trained again after B(k) was reached by another path P', Q' that agrees on every in-flight bit.
     - none found
     - The record carries the tag that was compared, with all path terms, and the merge updates only an entry whose stored tag equals it (and, with partitioning on, whose owner equals the record's). The second path computes another tag, so it misses and allocates its own entry, and its update does not touch the first one. A merge that finds no match leaves the row as read, and the row is not written.
     - ``unit-cbp`` (``trained``, ``periodic``, ``aging``: direct lookups against the model, and the count of unchanged rows not written)
   * - Two records for one tagged row arrive back to back, and the second starts while the first is written.
     - none found
     - The second starts from the merged row of the first in the row buffer and does not read the RAM, so it sees the first update.
     - ``unit-cbp`` (it prints the count, for example 121 in ``steady`` and 1,220 in ``resets``)
   * - With partitioning on, a bimodal write by owner A invalidates the other half of the row while a waiting operation of owner B for that half would start in the same cycle.
     - none found
     - An operation on the row just written waits one cycle unless it continues the same half for the same owner, so it sees the cleared half and the new owner, and starts from the initial counters.
     - ``unit-cbp`` (``reconfig`` 12 and ``mixed`` 11 such waits, where the owner and partitioning change at cold restarts; the count does not separate a change of owner from a change of half)
   * - A flush of the tagged tables or the bimodal table arrives while an operation waits behind one in its write.
     - none found
     - The flush clears both, the row buffer and every row-valid flag, and a record older than the flush is discarded by the queue.
     - ``unit-cbp`` (``reconfig`` 11 and ``mixed`` 9 waiting operations dropped by a flush), ``second04_owner_isolation``
   * - A cold restart after an owner change is followed by a restore request.
     - none found
     - Unchanged by the new tags: the restore after a cold restart is ignored and every stage is invalid, so no tag computed under the old owner is compared.
     - ``unit-cbp`` (``reconfig``), ``second04_owner_isolation``

Independent review of the indexing change
-----------------------------------------

The indexing change was reviewed again from the requirements, ``doc/microarchitecture.rst`` and
``doc/interface.rst`` alone, without the RTL, by working concrete cases. Each finding was then
checked against the RTL. One of them showed a fault in the design, though not the one the case
predicted, and the others showed rules that the documents lacked or stated wrongly. Every rule
is now in ``doc/microarchitecture.rst`` ("Checkpoint rows", "Training record of the conditional
predictor") and, where it is visible at the registers, in ``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 35 10 35 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - FTQ of 8 with commit held: B(6) stays in the final-selection register, row 6 is never written, and a mispredict of B(6) restores row 6, which still holds an earlier lap or the power-up contents. A second form has the redirect in the one cycle in which row 6 is written.
     - serious
     - An unwritten row is never loaded, because each row has a written flag that the entry's advance into the register clears, and a write displaced by the read is done in r+1, so neither form occurs. The case did show another fault. With B(m) still in the register, the live snapshot that replaces the row is one block behind, so X took B(m)'s own lookup and the next three blocks were shifted by one. ``gm_cbp`` now advances its stages from B(m) in the repair cycle, as ``gm_ghm`` and ``gm_ras`` already took their live state. ``gm_btb``, ``gm_ijp`` and ``gm_dip`` now advance once in the repair cycle as well, driven by ``gm_iag_tbl_adv_p0``, instead of loading the live snapshot.
     - ``unit-cbp`` ``newest``, which compares settled lookups with a direct lookup from the real in-flight blocks (308 mismatches in 2,907 lookups before the fix, none in 3,140 after it), ``review04_full_ftq_newest_redirect_ftq8``, ``second01_newest_redirect_twice_ftq8``
   * - After a cold restart for an owner change, row 11 saves invalid stages for C2 and C3 beside valid ones. A mispredict of C1 restores it, and without the valid bits X and its successor take predictions read under the old owner.
     - none (document)
     - Every table saves its stage valid bits in the row and restores them with the stages. The checkpoint-row table now lists them.
     - ``unit-cbp`` ``reconfig`` and ``resets`` (restores after cold restarts, every cycle against the model and settled lookups against direct lookups), ``second04_owner_isolation``. The top-level extension proposed for this case (a mispredict of C1 or C2 after the owner change) was not added.
   * - With partitioning on, two contexts run one binary. A record of context A carries the tag of context B's entry, and a merge that compares the tag alone moves B's counter.
     - none (document)
     - The merge compares the owner as well as the tag with partitioning on, and each record trains under its own owner, so a record queued before an owner change keeps its owner. ``PART_EN`` is the value in effect at the merge, and the text says why that is safe. An allocation may replace an entry of another owner.
     - ``unit-cbp`` ``owners`` (records cross 152 owner changes, and the second owner runs the same code with every outcome inverted). With the owner compare taken out of the merge, ``owners`` fails and the other 14 tests pass.
   * - Training recomputes the tag terms from the three committed blocks before B(k), which differs from the lookup after a warm serializing restart, a dropped record and a cold restart.
     - none (document)
     - Each record carries the lookup's own row, column and full tag for every table, and the bimodal row and column, and nothing is recomputed. A record whose output stage was invalid trains nothing. A serializing commit releases its entry without a record, so that block's branches before the serializing instruction are not trained, which is left as it is.
     - ``unit-cbp`` (records built from the RTL's metadata, drops in every test, for example 1,179 in ``resets``, settled lookups against direct lookups). The directed cases proposed for this finding were not added.
   * - A flush of the tagged tables meets an operation in its write, with another waiting, and the write leaves a row valid after the flush.
     - none (document)
     - The flush blocks the write of its cycle, drops both operations, the row buffer and the record in the dispatcher, and clears every row-valid flag, and the clear wins over a write on the same edge.
     - ``unit-cbp`` ``reconfig`` and ``mixed`` (13 and 15 writes blocked by a flush, 11 and 9 waiting operations dropped, against the model every cycle)
   * - The work table gives ``gm_cbp`` a column choice by a bit of B(k-1) in cycle k-1, while the text puts that bit into the tag, so a model built from the table has two candidates left for B(k).
     - minor (document)
     - The table now gives a tag variant by the bit of B(k-1) for the tagged tables and a column only for the bimodal table, and the text describes the candidates of each cycle.
     - ``unit-cbp`` direct lookups, whose model follows the text
   * - The accuracy reference keeps 8 outcomes in table 0 while the design keeps 4, so the ratio compares two predictors that differ in a parameter.
     - minor (reporting)
     - See the accuracy figure in README.
     - ``make accuracy-model``, ``make accuracy``

The review also worked nine cases without a fault: a restore from a written row, the rest of
block m, a warm serializing restart, a cold restart and reset, training with the compared tag,
two records to one row back to back, a prediction read in the write cycle of an operation,
owner changes in the bimodal table, and holds with a BTB tag correction. Its two remarks on
wording (the hash covers address bits 36:1, and one bit of B(k-2) in table 1 can repeat the
column bit inside an 8 KB region) needed no change to the design, and the first was taken into
the text.

Review of the registered misfetch and the filled return stack
-------------------------------------------------------------

Three later changes were reviewed from the requirements and the documents alone, without the
RTL: the misfetch request registered one cycle after the check, the filled state of the return
stack with the validity of the stack in a repeated selection, and the timing changes of
``gm_iag`` (enables taken one cycle late, a block still in final selection repaired from its
own FTQ entry). Each finding was then checked against the RTL. Two showed faults in the
arbitration of redirects that predate the change under review, and one showed that the filled
state let an old owner's addresses reach a prediction.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The documents name different redirects as the one that cancels a registered misfetch. Read as "the redirect presented in the check cycle", a mispredict of an older entry arbitrated in the check cycle leaves the request to be applied against the new path; read as "any request on the ports", a request dropped as stale cancels the misfetch and the block waits for ever.
     - none (document)
     - The RTL suppresses the request when a redirect squashes the check stage in the check cycle or in the presenting cycle, and a dropped request squashes nothing. A misfetch arbitrated in c+2 meets any other request by age. The alignment table now says so.
     - ``make test-top`` (``restart_fault1_misfetch`` and its rows at seeds 7103 and 7105, which present younger resolves in the cycles around a misfetch, ``restart_random``). No directed test of the two readings was added.
   * - After a back-end redirect at (3,5), the first block of the new path takes entry 4 and misfetches. The misfetch moved the drop point to entry 4, so a squashed mispredict at (3,7) presented before the new path delivered was applied and repeated the old path.
     - data corruption
     - The drop point is the oldest point applied since the decode port last took an instruction. Both the held point and the point of the redirect of the cycle are compared with each request side by side, so no comparison was added in series.
     - ``unit-iag`` (its model drops by the same rule), ``review_order_drop_point`` and ``review_order_drop_point_ftq8``. The directed rows found that a held point whose entry the head had passed by commit looked like the youngest position and was replaced by the misfetch; such a point now drops every later request until decode takes an instruction.
   * - A misfetch named the start of its entry. After a not-taken mispredict at offset 3, the rest of the entry is fetched from offset 4 and misfetches; a refetch at offset 1 of the same entry in the misfetch's arbitration cycle was dropped as younger, although offsets 0 to 3 had been delivered and stay, and the back end waited for the refetch.
     - hang
     - A misfetch names the first halfword of its block (``gm_align_mf_offset``), which the arbitration and the drop point use.
     - ``unit-iag`` (the misfetch names offsets 0 to 15), ``review_order_misfetch_first_halfword``, ``review_order_misfetch_first_halfword_ftq8``
   * - With partitioning on, an owner change clears pointer, count and flag but not the slots. The new owner pops to count 0, so the top copies an old owner's slot, a block saves it, a squashed path fills the stack, and the repair writes the old owner's address back, which a filled stack then predicts.
     - target miss (partition isolation)
     - Reset and a flush clear every slot.
     - ``unit-ras`` (its model clears the slots, and its random tests with flushes fail on the stack without the clear), ``ras_filled_apb_clear*``, ``second04_owner_isolation``
   * - A serializing commit that changes the owner both clears the stack and repairs it from its checkpoint, in no stated order. Restored after the clear, the kernel's addresses predict the first user return.
     - none (document)
     - The clear wins. A return after an owner change finds an empty stack.
     - ``ras_fill_squashed*`` (an owner change by ``mret``, then returns that must have no predicted target). The same question for the global history was not checked.
   * - Two redirects name the block held in final selection one cycle apart (slot 1 in r, slot 0 in r+1). The second repair would take the live stack and history, already changed by the first.
     - not shown
     - A block still in final selection saves its checkpoint in the repair cycle of the first redirect, so the second restores from the entry. This was read in the RTL of ``gm_ras`` and not in ``gm_ghm``.
     - No directed test. The random restart rows compare history and the stack pointer with the model after every redirect.
   * - The block held in final selection rewrites its record in every cycle. A misfetch's clear of the settled bit, or a repair's record write, can meet that rewrite on the same entry.
     - not shown
     - A directed top-level case holds commits so that the newest allocated entry misfetches while final selection is held. The testbench sees the allocation index, not the register itself, so it shows the case only as far as that index tells.
     - ``review_held_block_misfetch``, ``review_held_block_misfetch_ftq8``, ``review_rest_of_block_full_ftq8``
   * - A repair of a block that never left final selection restores no checkpoint row, and the return table could then be read with the live top instead of the resolved target.
     - not shown
     - A return mispredict whose corrected block is itself a return reached by a return makes no misfetch on warm code.
     - ``review_return_to_return_block``, ``review_return_to_return_block_ftq8``
   * - ``gm_ras_rdr_valid`` has no stated ``RAS_EN`` gating, so a filled stack with ``RAS_EN`` cleared could predict a return in a repeated selection.
     - none (document)
     - It is gated with ``RAS_EN`` in ``gm_ras`` and again with the registered enable in ``gm_iag``.
     - ``unit-ras``, ``unit-iag``
   * - The microarchitecture names a pop-push operation that the interface never gives a block.
     - none (document)
     - Final selection issues push and pop only. ``gm_ras`` no longer takes pop-push, and its checker asserts that the encoding never arrives on either port.
     - ``unit-ras`` (two cases drive the encoding and expect the assertion)
   * - Every redirect clears the fetched flags of all FTQ entries, so an older unfetched entry could seem to exist and the successor of X would come through the queue a cycle late.
     - not shown
     - The successor of a corrected block reached by a taken mispredict or a serializing commit reaches the cache two cycles after it, which spends the one bubble the target allows. After a not-taken mispredict or a refetch it follows in the next cycle. Whether the clear of the fetched flags is the cause was not found.
     - ``review_successor_after_redirect`` (fails, listed in ``doc/known_issues.rst``)

Loop predictor
--------------

The loop predictor was planned after release 1.0 and reviewed from the requirements and the
design documents before its RTL was written. The first four rows are that review's findings,
and the plan was fixed before design. The rows after them were found while the unit was built
and integrated, by the unit bench, the top-level rows and the accuracy model, and the
specification in ``doc/interface.rst`` was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Two loops close in one block (inner back edge in slot 0, outer in slot 1, both past 512 outcomes). Entries keyed by block start with one hit per block let the inner entry stand for the block, so the outer exit never allocated and mispredicted forever.
     - serious
     - An entry belongs to one branch. Each conditional slot looks up its own branch address, a block can hit two entries, and allocation is judged for the mispredicted slot alone. The record carries hit, way, set, allocation number, count and override per slot.
     - ``lp_two_close``, ``lp_two_close_small``, ``lp_two_close_large``, ``unit-lp``
   * - A loop branch fetched in blocks with different starts (a data-dependent forward branch in the body, or a trap return into the body) was split across entries, and neither entry saw the same trip twice.
     - serious
     - The branch's own address (line address spliced with the slot's halfword offset) finds the entry, so the block it is fetched in does not matter.
     - ``lp_diff_start``, ``lp_diff_start_small``, ``lp_diff_start_large``
   * - A selection discarded by a BTB tag correction had already advanced the count, so the repeat predicted the exit one iteration early.
     - minor
     - Only a selection that stands updates a count, because the update is gated by the advance, which a tag correction holds.
     - ``unit-iag``, the count check after every redirect in the ``lp_`` rows
   * - Training and the restore correction reached an entry by its way alone. A record of a replaced loop, or of another owner, synced or wrote the new occupant, against the isolation rule.
     - minor
     - Every training or correction write checks the record's allocation number and, with PART_EN set, its owner against the entry.
     - ``lp_replace_queued``, ``lp_replace_owner_change``, ``lp_partition_owners``, ``unit-lp``, the formal property ``lp.hit_owner``
   * - The correction named its entry by way and allocation number. An entry of another set holding the same number after 256 allocations was corrected too (1 of 19,614 corrected entries in a random unit run).
     - minor
     - The slot metadata carries the set, so exactly one entry matches.
     - ``unit-lp`` (``fix_one_set`` builds two such entries)
   * - An entry allocated at a mispredicted continue took the exit direction as its continuing one, learned a trip of 1, became confident and overrode every real exit. On ``table_mid_history`` the design made 601 mispredicts against a bound of 75, and in the accuracy model the loop predictor cost 14.7 MPKI instead of gaining.
     - serious
     - A synced entry that sees its exit direction twice in a row (n = 0) turns: the resolved direction becomes its continuing one and it learns again.
     - ``table_mid_history``, ``unit-lp`` (``turn``), ``make accuracy``
   * - A block waiting in final selection can be delivered before it advances, while training changes the entry it hit, so its exit changed after delivery.
     - data corruption
     - A waiting block keeps its first lookup for prediction and record, and its update applies only to an entry it hit then and still hits.
     - ``smoke_loops``, ``unit-iag`` (two cover counts)
   * - A misfetch that moved a looked-up branch from one slot to the other counted it as not reached, so each such misfetch lost one iteration and a confident override was wrong once per loop run (``lp_two_close``, 13 misfetches per repeat).
     - minor
     - The correction finds the looked-up branch in whichever corrected slot holds it at the looked-up offset.
     - ``unit-iag`` (cover counts for a moved branch), ``lp_two_close``
   * - The count update chose slot 0's direction whenever slot 0's entry index matched, even when slot 0 did not update that entry.
     - minor
     - The choice is qualified by slot 0's update.
     - ``apb_mode_changes``, ``owner_isolation`` (the checker of ``gm_lp`` fired), ``unit-lp``
   * - A loop branch that ran in a misfetched block whose lookup had not found it (a block taken with the decode information of another block of its line, or with none) was not counted by the repair, and training then took its entry out of sync. ``lp_diff_start`` misfetched in about a tenth of its iterations and its entry was never synced at an exit, and ``lp_partition_owners`` overrode 8 of 28 exits. Rewriting row m with the corrected counts after a restart made a later repair of the same block count the branch twice.
     - serious
     - A misfetch looks up the corrected slots whose branch no hit slot names, corrects each entry found as a hit slot is corrected, and writes the corrected block's loop metadata into the record. Row m is not written again after a restart, and a later repair starts from the record.
     - ``lp_diff_start``, ``lp_refetch_mid_loop``, ``lp_partition_owners`` and their FTQ twins, ``unit-lp``, ``unit-iag``
   * - A block that misfetched in the exit iteration of a confident loop followed the conditional predictor and continued, so the exit was mispredicted after warm-up (``lp_refetch_mid_loop``, the ninth exit).
     - minor
     - An entry found by the misfetch lookup overrides its slot in the corrected block, from the count the restart gives it.
     - ``lp_refetch_mid_loop``, ``unit-lp`` (``loop_trip3``, ``loop_trip17``, ``loop_trip100``)

Temporal prefetcher
-------------------

The temporal prefetcher was planned after release 1.0 and reviewed from the requirements and the
design documents before its RTL was written. The first seven rows are that review's findings,
and the plan was fixed before design. The last two rows were found while the unit was built, by
the unit bench and by the top-level testbench. Each finding has a directed top-level row, checked
trigger by trigger and hint by hint against the prefetcher's reference model, beside the
unit-level runs.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A hinted line's fill returns after the stream has moved on, so it is no longer in the window, is not recorded, and the next pass replays the wrong lines.
     - serious
     - The window is checked when the trigger arrives, the MSHR keeps a hinted bit, and a fill is recorded when that bit or its L2-miss bit is set.
     - ``tpf_review_late_hinted_fill`` (hinted fills recorded after their line left the window; the hinted bit of every fill is compared in every ``tpf_`` row), ``unit-tpf`` (random cases with hinted fills that missed nothing in L2), cover point ``gm_tpf_sva.c_hinted_fill_recorded``
   * - An L2-missing fill outstanding at a flush is recorded after it and later replayed.
     - serious
     - A flush clears a record-enable bit in every MSHR in flight, the record queue and the trigger queue.
     - ``tpf_review_flush_outstanding``, ``tpf_hint_port_held``, formal property ``tpf.flush_owner`` (bounded, depth 16) and its simulation twin, ``unit-tpf`` (``tpf_changes_while_presented``)
   * - 256 direct-mapped index entries for 1,024 records find about 37% of lines after 256 records, and the history held no more lines than the L1.
     - serious
     - History of 2,048 records four to a row in two 256x256 macros, and an 8-way index of 2,048 entries in one, updated by read-modify-write.
     - ``tpf_history_wrap`` (more than 2,048 records, stale entries stopped by the first-record check), ``tpf_kernel_compare`` (fewer L2 misses seen by fetch), ``unit-tpf`` (``tpf_replay``, ``tpf_history_wrap``), ``make synth`` macro count
   * - A flush while the L2 holds hint-ready low withdraws a presented hint.
     - serious
     - The presented hint stays until accepted, and only the entries behind it are cleared.
     - ``tpf_hint_port_held`` (FLUSH.TPF, a clear of TPF_EN and an owner change after 300 cycles of ready low), ``unit-tpf`` (``tpf_changes_while_presented``), ``gm_tpf_sva.a_hint_stable``, formal property ``tpf.flush_owner``
   * - Partitioning turned on with no owner change leaves another owner's lines in the window and the hint queue.
     - serious
     - A change of the partitioning enable ends the stream like an owner change.
     - ``tpf_review_partition_change``, ``tpf_owners_partitioned``, ``unit-tpf`` (random cases toggle PART_EN), formal property ``tpf.flush_owner``
   * - Interleaved read data completes four fills in consecutive cycles, so a 2-entry trigger queue drops triggers.
     - minor
     - Record and trigger queues have one entry per MSHR.
     - ``tpf_interleaved_fills``, ``tpf_review_full_trigger_queue`` (fails on any drop), ``unit-tpf`` (``tpf_burst``), ``gm_tpf_sva.a_rq_no_overflow``
   * - With the cache disabled every fetch is a trigger and a fill, and a stream following the moving head replays what it just recorded.
     - minor
     - Uncached fetches are neither, and the stream's end is latched at its start.
     - ``tpf_review_cache_disabled`` (the latched end is the model's in every ``tpf_`` row), ``unit-tpf`` (``tpf_end_latched``)
   * - A clear of the hint queue in a cycle that also sent a hint set the write pointer one slot behind the read pointer, so later hints were presented from stale slots and changed while presented.
     - serious
     - The kept count and the sent hint both move the write pointer.
     - ``unit-tpf`` (random cases), ``gm_tpf_sva.a_hint_stable``
   * - A trigger found in the window raised the ``ahead`` count in the cycle of a history read that had been issued against the lower count, so the read pushed a ninth line ahead of the newest line fetch had missed on.
     - minor
     - The read is judged against the count that a trigger in the window sets in its cycle.
     - ``tpf_kernel_check``, ``tpf_history_wrap``, ``tpf_review_partition_change``, ``tpf_owners_partitioned`` and ``tpf_fence_i_outstanding`` (each failed on the earlier RTL), ``gm_tpf_sva.a_ahead_bound``, ``unit-tpf`` (``tpf_stress``)

Restart without a structural bubble
-----------------------------------

After three designs missed the restart target, the plan was changed so that X's successor is
selected in r+1 from the checkpoint RAM output, the reads for positions m+2 to m+4 are presented
in r from addresses kept in B(m)'s record, and the BTB way is selected late by the partial tags,
with no tag correction. The change was reviewed from the requirements and the plan, and the plan
was fixed before design. The corrected block is selected in r+1 for a mispredict that leaves no
rest of its block and for a serializing commit that changes nothing, with the reads for positions
m+2 to m+4 presented in r. The other restarts (the rest of a block, a misfetch, a redirect of the
block still in final selection, and a serializing commit that changes a mode) still select the
corrected block in r+2. Each finding has a directed top-level row that counts its case and fails
when the case is reached fewer times than its minimum.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A misfetch at entry m makes X the block m+1 in r+1, and the usual rule then writes row m from the registers of the squashed path. A later mispredict of an older slot of B(m) restores that row, loop counts included.
     - serious
     - No checkpoint row is written in r+1. Row m stays valid, because none of its fields depends on B(m)'s exit.
     - ``finding_misfetch_then_older``, ``finding_misfetch_then_older_loop``
   * - Final selection holds in r+1 (FTQ of 8, commit stalled). The RAM output is gone when X advances, so X's successor is selected from stale registers and X's count update is applied twice.
     - serious
     - The inputs taken from the RAM output and the merged fields are registered at the end of r+1 whether or not final selection advances, and X's counts change only when X advances.
     - ``finding_hold_first_ftq8``, ``finding_hold_first_loop_ftq8``
   * - X holds a loop branch while iterations of the loop are in flight on the squashed path. X's lookup in r+1 takes the live count (0 after a squashed exit), so commit trains a trip of 1 and a later restore at X loads 0.
     - serious
     - X's record takes its count from the row m output corrected for B(m).
     - ``finding_loop_x_redirect``
   * - B(m) holds a slot 0 branch predicted taken and a return in slot 1. The branch resolves not taken, so X is the return target, but the return-decode table was read with the stack top of the squashed path and row m does not hold its output, so X misfetches.
     - serious
     - Row m holds the return-decode output registered for position m+1, and a mispredicted return reads the table in r with the resolved target. Only the second half is built. Row m does not hold the return-decode output, and ``finding_return_target_x`` fails (see ``doc/known_issues.rst``).
     - ``finding_return_target_x``, ``finding_return_mispredict_x``
   * - A trap commit changes the owner with partitioning on. The restart takes row m's predictions of the old owner, hashes the reads for m+2 to m+4 with history that the owner change clears, and passes over a BTB flush or disable applied by that commit.
     - serious
     - The checkpoint serves mispredicts, misfetches and serializing commits that change nothing. Any other serializing commit refills the pipelines from the restart address under the new mode.
     - ``finding_trap_owner_flush``, ``finding_trap_owner_disable``
   * - The plan's sections on decode information and the loop predictor still named the predicted way and one registered dinfo.
     - minor
     - Targets and the loop lookup are formed for each BTB way and selected late, and the predicted way only breaks a tie between two matching ways.
     - ``finding_both_btb_ways_small``, ``lp_replace_queued`` (its ``tag_fix`` event counts overrides on blocks selected from the way that their predecessor did not name)

Direct targets at the ends of the space
---------------------------------------

The plan kept resolved and restart targets whole and detected a fall-through past the end of
Bare's space, but it left the direct targets that the block computes itself to 56-bit adders.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - In Bare or machine mode a jal at 0xff_ffff_ffff_fff0 with offset +0x100 predicts 0xf0 instead of 0x0100_0000_0000_00f0, and one at 0x1010 with offset -0x2000 predicts 0xff_ffff_ffff_f010 instead of 0xffff_ffff_ffff_f010, whether a misfetch or the BTB gives the target. The next block is fetched at the wrapped address.
     - serious
     - A direct target wrapped when the block address lies in the last 2 MiB and the target in the first, or the reverse, because a direct offset reaches at most 1 MiB. Final selection reads this from the BTB region code, the repair and the aligner from the block address and the target. The block at the target becomes a fault block with its whole address, as the block after the last line does.
     - ``directed_target_above_jal``, ``directed_target_below_jal`` and the beq, c.j and c.beqz rows with their FTQ twins, ``unit-iag``, ``unit-align``

Mispredict and commit of one entry
----------------------------------

The interface lets the back end commit a block in the cycle it presents a resolve of that block,
and a mispredict in the block's last slot can be one. The plan, the FTQ proof environment and
the testbenches had never presented a mispredict together with the commit of its block, and a
probe of the FTQ checker found the fault below.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The back end commits the head, entry 0, in the cycle it presents the mispredict that ends that block. The corrected block takes entry 1, the new head, but the fetch point was placed one full turn past it as for a redirect that finds no free entry, so nothing was fetched from the queue until another redirect. The same happened at any entry, on either commit lane and at the wrap of the index, and a top-level run with the checkers off hung after 70 such meetings.
     - hang
     - The full turn is added only when no entry is released in the cycle of the redirect. With a release in that cycle, a restart entry equal to the new head means that the named entry was released too, so the fetch point is the head.
     - ``unit-ftq`` (``mispredict_meets_commit`` and the random cases), ``ftq_commit_meets_mispredict``, ``ftq_commit_meets_mispredict_small``, ``ftq_commit_meets_mispredict_large``, the FTQ proof ``fetch_live``, ``gm_ftq_sva.a_fetch_bound``

Fault block in final selection
------------------------------

Top-level rows that fault on the last line of the address space, or on a return to an address
that cannot be fetched, showed that the plan's rule for a redirect of the block still in final
selection named only a valid block.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A return is mispredicted to an address with a bit set above 55, so the corrected block is a fault block that stays in final selection and never advances. The trap's serializing commit names it. ``gm_ras`` and ``gm_ghm`` took their live state only for a valid block, and a fault block that had written its record also took the early restart, so both read entry m's checkpoint of an earlier lap (stack pointer 0 where the model has 31). At the top of the space the entry had no checkpoint at all, and the history checker fired.
     - serious
     - A block that holds its entry is still in final selection, whether or not it is valid (``gm_iag_entry_p0``). A redirect that names it never restarts early. ``gm_ras`` and ``gm_ghm`` restore its live state in the repair cycle and save that state as its checkpoint, and the tables load the live snapshot without advancing past a fault block.
     - ``far_return_stack_pointer``, ``top_m_last32``, ``top_m_reset_straddle`` and their ``_small`` and ``_large`` forms, ``unit-ras`` ``fault_block``, the in-register redirects of ``unit-ghm``, and the cover point of ``unit-iag`` for a redirect of a fault block in the register
