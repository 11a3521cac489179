Gemmi-IFU microarchitecture
===========================

Gemmi-IFU is split into a prediction side and a fetch side, which meet at the fetch target
queue (FTQ). The prediction side produces one fetch block per cycle. Its tables are SRAMs
whose reads take two or three cycles, so each read is started several blocks ahead of the
block it serves, and the last index bits are taken from the blocks predicted in between. The
fetch side translates each block address, reads the cache, predecodes the bytes and hands
instructions to decode. The method follows the reference "Effective ahead pipelining of
instruction block address generation" (slides "Ahead pipelining the IAG", "Inflight path
incorporation", "Predicting decode information" and "Recovering after a misprediction").

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage at the default sizes
   * - ``gm_iag``
     - final selection, redirect arbitration, epochs, restart checkpoint
     - final-selection registers, checkpoint RAM (one row per FTQ entry)
   * - ``gm_cbp``
     - bimodal base and four tagged tables, two predictions per block
     - 9 RAM macros, row-valid and owner flops
   * - ``gm_btb``
     - two-way skewed-associative BTB of 4K entries
     - 8 RAM macros, row-valid flops
   * - ``gm_ijp``
     - 1K-entry indirect target predictor
     - RAM macros
   * - ``gm_ras``
     - return stack with speculative pointer and per-entry checkpoints
     - flops
   * - ``gm_dip``
     - return-decode table and two-block-ahead decode table
     - flops and one RAM macro
   * - ``gm_ghm``
     - global and path history, folded histories, checkpoints, training queue
     - flops and RAM macros
   * - ``gm_ftq``
     - block records, fetch, prefetch and commit pointers, training records
     - flops
   * - ``gm_icache``
     - 64 KB four-way VIPT cache, four MSHRs, AXI4 read master
     - 8 data and 4 tag macros, valid flops
   * - ``gm_itlb``
     - 48-entry fully associative ITLB and walker port
     - flops
   * - ``gm_align``
     - predecode, straddle joining, misfetch check, instruction buffer, decode port
     - flops
   * - ``gm_cfg``
     - registers, enables, partitioning, flushes, serializing-commit sequencer
     - flops

``gm_ifu`` instantiates every unit and connects them by name. A signal is named after the
unit that drives it (``gm_btb_hit_p0`` is driven by ``gm_btb``). Stage suffixes ``_p4`` to
``_p0`` mark work done for block B(k) in cycles k-4 to k, and ``_f0`` and ``_f1`` mark the
cache stages. Shared widths, field layouts and encodings are in ``rtl/include/gm_defs.vh``
and the per-table include files.

Ahead-pipelined prediction
--------------------------

B(k) is the block in the final-selection register in cycle k. In cycle k ``gm_iag`` chooses
B(k+1) from inputs that were registered at the start of cycle k, so the selection loop never
waits for a RAM. ``gm_iag_adv_p0`` is high when B(k+1) enters the register at the end of the
cycle. Every ahead stage of every table advances with it and holds otherwise, and a holding
stage presents its RAM read again, because RAM output is not held.

.. list-table:: Work done for B(k)
   :header-rows: 1

   * - Structure
     - Index from
     - k-4
     - k-3
     - k-2
     - k-1
   * - ``gm_cbp``
     - address of B(k-4), history up to B(k-5)
     - index and tag hash, RAM address
     - rows out, column by a bit of B(k-3)
     - column by a bit of B(k-2), tag compare
     - column by a bit of B(k-1), provider and alternate, register
   * - ``gm_btb``, ``gm_ijp``
     - address of B(k-3), path history
     -
     - index hash, RAM address
     - rows out, column by a bit of B(k-2)
     - column by a bit of B(k-1), register
   * - ``gm_dip`` two-ahead table
     - address of B(k-2)
     -
     -
     - index
     - row out, register
   * - ``gm_dip`` return table
     - stack top in cycle k-1
     -
     -
     -
     - read, register
   * - ``gm_ras``
     -
     -
     -
     -
     - push or pop of B(k-1) applied, top registered

Path history is a 16-bit shift register in ``gm_ghm`` that takes two bits per block, newest in
bits 1:0, when the block leaves the final-selection register. The two bits of a block are the
XOR of its start address bit pairs 2:1, 4:3, 6:5, 8:7 and 10:9, so two blocks whose starts
differ in one bit between 1 and 10 leave different paths. ``gm_ijp`` forms its 8-bit row and
6-bit tag from the start address (pc) of B(k-3) and the path history P up to B(k-4):

.. list-table:: Indirect predictor index
   :header-rows: 1

   * - Field
     - Bits
   * - row
     - pc[8:1] ^ pc[16:9] ^ P[7:0] ^ P[15:8]
   * - tag
     - pc[6:1] ^ pc[24:19] ^ P[15:10]

The in-flight bit of an intermediate block is one bit of its start address, taken from
``gm_iag_pc_p0`` in the cycle that block is in the final-selection register. Every table and
every BTB way uses its own bit positions.

.. list-table:: In-flight bit positions (address bits)
   :header-rows: 1

   * - Structure
     - B(k-3)
     - B(k-2)
     - B(k-1)
     - B(k)
   * - ``gm_cbp`` bimodal
     - 1
     - 3
     - 5
     - 3 xor 6, 2 xor 5
   * - ``gm_cbp`` table 0 (8 outcomes)
     - 2
     - 4
     - 1
     - 3 xor 6, 2 xor 5
   * - ``gm_cbp`` table 1 (32 outcomes)
     - 3
     - 5
     - 2
     - 3 xor 6, 2 xor 5
   * - ``gm_cbp`` table 2 (128 outcomes)
     - 4
     - 1
     - 3
     - 3 xor 6, 2 xor 5
   * - ``gm_cbp`` table 3 (512 outcomes)
     - 5
     - 2
     - 4
     - 3 xor 6, 2 xor 5
   * - ``gm_btb`` way 0
     -
     - 4
     - 4
     -
   * - ``gm_btb`` way 1
     -
     - 2
     - 2
     -
   * - ``gm_ijp``
     -
     - 7
     - 8
     -
   * - ``gm_dip`` two-ahead table
     -
     -
     - 3
     -

In ``gm_cbp`` the bits of B(k-3) and B(k-2) choose columns, and the bit of B(k-1) enters the
partial tag, so the tag compare can already be made in cycle k-3 against precomputed variants.
Each table also keeps four candidates until cycle k, where two bits of B(k) itself pick one.
This makes the prediction depend on the block it is for: two successors of one block, which
share every earlier index bit, read different counters unless they agree on both bits.

Decode information
------------------

Decode information (dinfo) describes one block in 21 bits: two slots of {valid, type, offset},
the end offset used when no slot is taken, and the straddle flag. The dinfo of B(k) is taken
from the first source that applies:

1. B(k) was reached by a taken direct branch, a jump or an indirect jump: B(k)'s own BTB
   entry, checked by its partial tag.
2. B(k) was reached by a return: the return-decode table, read in cycle k-1 with the stack top
   of cycle k-1.
3. B(k) is the fallthrough successor of B(k-1) and B(k-1) hit in the BTB: the
   fallthrough-successor dinfo of B(k-1)'s entry.
4. B(k) is the fallthrough successor of a block without a BTB entry: the two-block-ahead table,
   indexed by B(k-2).
5. Otherwise the block is taken to hold no control transfer and to run to its limit.

Final selection
---------------

In cycle k ``gm_iag`` computes the exit of B(k) from its dinfo and slot predictions and picks
the next address among the fallthrough, the two BTB targets (stored as address bits 20:1 with a
region code), the indirect target and the stack top. The same exit selects the stack operation,
the history bits and the predicted BTB way of B(k+1). The record of B(k) is written into its
FTQ entry at the end of the cycle and holds everything the selection used, so the selection
of any block in the FTQ can be repeated from its record.

``gm_iag`` advances only when the FTQ has room for two more blocks (one is kept for the block
a redirect creates), no table stalls and no restart or tag correction is pending.

Redirects and restart
---------------------

.. list-table::
   :header-rows: 1

   * - Kind
     - Source
     - Effect
   * - serializing commit
     - commit port through ``gm_cfg``
     - entry m ends after the serializing instruction; fetch restarts at the given address under the new mode
   * - mispredict
     - resolve port
     - the exit of entry m is corrected with the resolved outcome and target
   * - refetch
     - resolve port
     - fetch restarts inside entry m; the prediction side is untouched
   * - misfetch
     - ``gm_align``
     - the exit of entry m is recomputed from the corrected dinfo
   * - BTB tag correction
     - ``gm_iag``
     - the selection is repeated one cycle later; not a redirect for the other units

Requests are taken oldest first, by FTQ age and then offset. A redirect squashes by position:
each unit drops what is younger than the redirect point. Every redirect but the tag correction
starts a new epoch, which guards responses that return late and the reuse of FTQ indices.

For a mispredict, misfetch or serializing commit the selection of B(m)'s successor is repeated
from entry m's record with the corrected input, and gives X. The history is restored from the
checkpoint of the redirecting slot and the corrected outcomes are inserted. The return stack
takes back the pointer, the top and the entry below the top saved for B(m), writes both entries
back and applies B(m)'s corrected operation. When the
correction leaves the rest of B(m) to fetch, the rest is fetched first under entry m.

Each table exports its pipeline registers as a snapshot.

.. list-table:: Checkpoint row
   :header-rows: 1

   * - Field
     - Bits
     - Contents
   * - ``gm_cbp``
     - 901
     - registered predictions and metadata, last-stage and middle-stage candidates, read address and tags
   * - ``gm_btb``
     - 687
     - registered entries of both ways, last-stage columns, read rows
   * - ``gm_ijp``
     - 222
     - registered target, last-stage columns, read row
   * - ``gm_dip``
     - 40
     - registered two-ahead output, read index

The row is 1,850 bits and is stored in eight 64x256 macros. In the cycle B(m+1) is in the
final-selection register, ``gm_iag`` writes the four snapshots into row m of the checkpoint
RAM. On a redirect of entry m in cycle r, row m is read in r, the tables load it at the end of
r+1, and X's successor is selected in r+2. A serializing commit that changes the owner, the
policy, an enable or a flush restarts cold: the checkpoint is ignored and every ahead stage is
invalidated, so no prediction read under the old mode steers the new one.

Fetch side
----------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F0
     - block from the FTQ (or from the final-selection register), ITLB lookup, tag and data RAM addresses from virtual address bits 13:6
   * - F1
     - tag compare with physical address bits 55:12, way select, rotation into a 32-byte window starting at the block start
   * - align
     - predecode, straddle join, dinfo check, instruction buffer, decode port

A prefetch probe takes every cycle in which the tag RAMs are free, that is, with no F0 read, no
F1 re-read and no tag write, so a fetch held in F1 by a full alignment stage or a miss leaves
the probe its cycles. It reads the tags, valid bits and NRU bits of the set given by its
virtual address bits 13:6 and allocates its miss there, because a fetch of that address looks
in no other set. Because the F0 read waits on the F1 decision, the F1 hit also reaches the
prefetch handshake with the FTQ.

A refetch restarts fetch at the offset it names, which is the last halfword of an instruction.
When that fetch faults there are no bytes to find the instruction's first halfword in, so
``gm_align`` keeps, for every FTQ entry, the ends of the 32-bit instructions of the block it
last delivered from that entry (15 bits per entry). The fault lane takes its PC from them, two
bytes before the named offset when a 32-bit instruction ends there. The first half of a
straddling instruction is written back to its FTQ entry by every delivery of the block, a fault
lane included, so a refetch at offset 0 joins the instruction, or names it in a fault lane,
even when its earlier fetch faulted on the second page.

A taken mispredict or a serializing restart whose target does not fit the 56-bit internal
address keeps the full target only in ``gm_iag``, which stops prediction at the faulting block.
``gm_align`` marks the corrected entry until the next redirect other than a refetch, and a
refetch that delivers the corrected exit again gives it that full target in
``gm_ifu_dec_pred_target``.

Training
--------

Every committed block becomes a training record in a 16-entry commit-ordered queue in
``gm_ghm``. Each table consumes records at its own pace and updates its rows by
read-modify-write through its single RAM port on a bank that the prediction reads leave free.
A record that targets a row already being modified by an older record takes the merged row.
When the queue is more than half full, or when its oldest record has waited 31 cycles, a table
may take the prediction's port cycle. The second condition keeps a loop whose rows the
prediction reads every cycle from starving its own training. ``gm_ijp`` holds the record it
trains outside the queue, so it also counts its own wait and takes the port after 32 cycles
without a free one. Its tables are trained only by a record that was mispredicted or not yet
confident, so warm tables cause no such steal. A record older than a flush of the structure it
trains is discarded. The records of blocks committed in the cycle of the serializing commit
reach the queue one cycle after its flush, so the queue also discards for those tables the
records that arrive in the cycle after a flush.

RAMs
----

Every RAM is reached through ``gm_ram_sp`` (single port, no write mask) or ``gm_ram_1r1w``.
Arrays over 4,096 bits are tiled onto the ASAP7 fakeram macros by depth and width, and smaller
ones are flops. Read data is valid in the cycle after the address edge and is not held.
Contents are not reset, so every structure in RAM is qualified by reset flops.

.. list-table:: Macros at the default sizes (counted in the netlist of ``make synth``)
   :header-rows: 1

   * - Structure
     - Macros
   * - cache data
     - 8 x fakeram7_256x256 (way x bank)
   * - cache tags
     - 4 x fakeram_256x64
   * - BTB
     - 8 x fakeram7_256x256 (two ways, two banks, two wide)
   * - ``gm_cbp`` tagged tables
     - 8 x fakeram7_256x256 (two banks per table)
   * - ``gm_cbp`` bimodal
     - 2 x fakeram_256x128 (two banks, so training can use the one the lookup leaves free)
   * - ``gm_ijp``
     - 1 x fakeram7_256x256
   * - ``gm_dip`` two-ahead table
     - 1 x fakeram_256x128
   * - checkpoint RAM
     - 8 x fakeram7_64x256

The history checkpoints of ``gm_ghm`` are not in RAM. Each FTQ entry keeps only the head
pointer, bit count and path history after its block, in flops, and a repair rebuilds the folded
histories from the 1024-bit history buffer in the redirect cycle. The bits older than a
checkpoint's head are still in the buffer, because at most two bits per FTQ entry have entered
since. This lets the corrected history be used in the cycle after the redirect.
