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
cycle. Every ahead stage of every table advances with it (the tables take
``gm_iag_tbl_adv_p0``, which adds the one advance of a redirect described under "Redirects and
restart") and holds otherwise, and a holding stage presents its RAM read again, because RAM
output is not held.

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
     - rows out, column half by a bit of B(k-3), hash of B(k-3) into the tag, tag compare
     - column by a bit of B(k-2), hash of B(k-2) into two tag bits
     - tag variant by a bit of B(k-1) (column in the bimodal table), provider and alternate, register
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
   * - ``gm_cbp`` table 0 (4 outcomes)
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

In the tagged tables of ``gm_cbp`` the bits of B(k-3) and B(k-2) choose columns, and the bit of
B(k-1) enters the partial tag, so the tag compare can already be made in cycle k-3 against
precomputed variants. Cycle k-3 compares each of the four entries of the half row against the
four tag variants given by the bit of B(k-1) and the second bit of B(k). Cycle k-2 keeps two
columns, and cycle k-1 keeps, for each of the two columns, the variant that matches the bit of
B(k-1), so four candidates remain (two columns by two values of the second bit of B(k)). In the
bimodal table the bit of B(k-1) chooses a column instead. Each table keeps four candidates until
cycle k, where two bits of B(k) itself pick one.
This makes the prediction depend on the block it is for: two successors of one block, which
share every earlier index bit, read different counters unless they agree on both bits. The
cost of the pairs that agree is given in ``doc/known_issues.rst``.

Start-address bits 36:1 of B(k-3) and B(k-2) enter the partial tag of every tagged table
as well, so an entry written for one path into B(k) does not hit for another path that agrees
on the in-flight bits. Both use the hash h = pc[12:1] xor pc[24:13] xor pc[36:25]. In cycle
k-3, h of B(k-3) rotated left by 5 is xored into the whole tag before the compare, which leaves
the RAM output path as it was because h comes from a register. Two tag bits per table are
left out of that compare, and each candidate carries the difference of its stored tag on those
bits to cycle k-2, where it is matched against the same two bits of h of B(k-2) rotated left
by 9. The tag written at training is the tag with all of these terms, so it is compared exactly
as the lookup compares it.

.. list-table:: Partial tag bits of the tagged tables
   :header-rows: 1

   * - Table
     - bit of B(k-1)
     - second bit of B(k)
     - bits of the B(k-2) hash
   * - 0
     - 0
     - 1
     - 2, 3
   * - 1
     - 3
     - 4
     - 0, 1
   * - 2
     - 6
     - 7
     - 0, 1
   * - 3
     - 9
     - 10
     - 0, 1

The history lengths are 4, 32, 128 and 512 outcomes. The shortest table folds 4 outcomes and
not 8, because the lookup already starts four blocks early and the in-flight bits stand for
the newest outcomes. The model that the accuracy target refers to indexes from B(k) itself
with history up to B(k-1) and keeps 8 outcomes for that table.

Each table receives three folds of its history from ``gm_ghm``: an index fold f0 of 10 bits and
tag folds f1 of 12 and f2 of 11 bits. With a the start of B(k-4), the row is bits 8:0 of i =
a[10:1] xor a[20:11] xor f0. Bit 9 of i and a[22:21] xor f2[1:0] are xored into the column bits
of B(k-3), B(k-2) and B(k). The base tag is a[12:1] xor a[24:13] xor f1 xor s(f2), where s adds
each bit of f2 to three tag bits as listed in ``GM_CBP_TAG2_SPREAD``. That table is written and
checked by ``dv/unit/cbp/gm_cbp_tag_spread.py``, which ``make unit-cbp`` runs: no single
not-taken outcome, no pair within six outcomes and no triple within four gives the same row bits
and tag at two distances below 508 outcomes. With f2 shifted left by one bit instead, 105 of the
508 distances of a single outcome and 86 of a pair share their row bits and tag with another
distance.

A record whose conditional prediction was wrong allocates when its provider is not table 3. It
allocates in the two shortest tables longer than the provider whose entry read at the lookup has
a useful count of zero, or in the one such table if there is only one. If there is none, the
useful count of the entry read in every longer table is decremented, and the aging counter
advances.

Long-history patterns
~~~~~~~~~~~~~~~~~~~~~

The kernel of ``long_pattern`` (``table_long_history``) tests one alternating bit before a loop
of SPAN iterations and again after it, SPAN + 1 outcomes later, and ends each round with a
backward branch. The second test needs more than SPAN outcomes of history, and so does the loop
exit. Before the two changes above, the model's ahead lookup made 488 conditional mispredicts on
this kernel at a span of 200 against 40 for the reference, and the design 301 in the last 200
rounds. Two faults were found in the model, and both were lost branches of table 3.

The first fault was an entry of table 2 shared by two branches, so that table 3 was never
allocated. The loop exit (block 0x80000028) and the first test of the next round (block
0x8000001c) are both looked up from a loop iteration as B(k-4). Past a span of about 130 the 128
outcomes that table 2 folds are all taken, and B(k-3) and B(k-2) are loop blocks at the same
address for both lookups, so row, column and both path hashes are equal. The lookups differ only
in B(k-1) (0x80000028 against 0x80000030 or 0x80000032) and in B(k), and the two bits of B(k), 3
xor 6 and 2 xor 5, are equal for the two starts. The bit of B(k-1) keeps the tags apart, so
neither branch hit the other's entry, but both wrote the same column. Each mispredict allocated
in table 2, the shortest longer table, because the entry there had a useful count of zero (the
other branch had just allocated it), and the two replaced each other every round. In the ahead
lookup the first test of every other round can only be predicted by table 3, because the outcome
it repeats (the second test of the previous round) lies in B(k-2), after the history that the
lookup folds. The reference sees that outcome in table 0, and its exit lookup hits table 2 and
mispredicts there, so it allocates in table 3. Allocating in two tables puts both branches in
table 3 as well, where their lookups differ, while they still take turns in table 2.

The second fault was a tag that collapsed for this pattern. With f2 shifted left by one bit in
the tag, two adjacent not-taken outcomes (the second test and the loop exit) at distance d from
the newest outcome add tag bits d mod 12 and (d+1) mod 12 from f1 and (d mod 11) + 1 and ((d+1)
mod 11) + 1 from f2, and two distances can exchange these pairs. At a span of 416 in
``span_sweep``, once the first fault was removed, the loop exit and the iteration 310 outcomes
before it had equal rows (310 is a multiple of the 10-bit index fold), equal columns and equal
tags in table 3, so the iteration trained the exit's counter towards taken. The collapse does
not depend on the ahead lookup: the reference meets it at spans of 390 and 410 in a copy of the
sweep program with spans of 70 to 450 in steps of 20, placed 6 bytes later, which is not a row
of the suite. The spread of f2 over three tag bits removes it.

The address hashes of B(k-3) and B(k-2) do not split any branch of this kernel across paths.
Inside the loop every in-flight block starts at the same address, and the blocks around the
round boundary follow one path for each value of the tested bit.

.. list-table:: Conditional mispredicts per round after 30 warm-up rounds of ``span_sweep``
   :header-rows: 1

   * - Span
     - Design before
     - Ahead lookup before
     - Design after
     - Ahead lookup after
   * - 64 to 160, 224, 288, 352, 384
     - 0.02
     - 0.02
     - 0.02
     - 0.02
   * - 192, 256, 320, 448
     - 1.52
     - 1.52
     - 0.02
     - 0.02
   * - 416
     - 1.02
     - 1.02
     - 0.02
     - 0.02

The reference makes 0.02 at every span, before and after. That is the exit of the round loop,
once in the 50 measured rounds of a span. The design before the changes was run with the
testbench of the row on the RTL of the commit before them. The row fails at a span where the
reference stays within 0.25 mispredicts per round and the design does not.

Indexing study
~~~~~~~~~~~~~~

The configurations below were tried in the model, each as an option of
``make accuracy-model ACCURACY_MODEL_OPTIONS=...`` (the same options apply to ``make accuracy``).
The ratio is the summed conditional MPKI of the model's ahead lookup over that of the
reference lookup on the sixteen programs of ``ACCURACY_PROGRAMS``, with 18 blocks of training
delay. Options that change the reference as well (in-flight and current bits, which the
reference takes from B(k) itself) are marked.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Options
     - Ahead MPKI
     - Reference MPKI
     - Ratio
   * - Before the study: one raw address bit per in-flight block, no path hash, 8 outcomes in table 0
     - ``--path3 0 --path2 0 --offsets 0,0,0,0``
     - 197.1
     - 177.3
     - 1.112
   * - In-flight bit as the xor of two address bits (six apart), reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --fly-terms 2``
     - 196.8
     - 176.9
     - 1.112
   * - In-flight bit as the xor of three address bits, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --fly-terms 3``
     - 196.8
     - 176.9
     - 1.112
   * - In-flight bits one address bit higher, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --fly-shift 1``
     - 197.3
     - 177.3
     - 1.113
   * - Hash of B(k-3) over the whole partial tag
     - ``--path2 0 --offsets 0,0,0,0``
     - 196.2
     - 177.3
     - 1.107
   * - Hash of B(k-3), and of B(k-2) on two tag bits
     - ``--offsets 0,0,0,0``
     - 196.0
     - 177.3
     - 1.106
   * - Hash of B(k-3), and of B(k-2) on four tag bits
     - ``--path2 4 --offsets 0,0,0,0``
     - 196.0
     - 177.3
     - 1.106
   * - Hash of B(k-3), and of B(k-2) on the ten free tag bits
     - ``--path2 10 --offsets 0,0,0,0``
     - 196.1
     - 177.3
     - 1.106
   * - Bits of B(k): address bits 3 and 2 alone, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --cur-terms 1``
     - 193.4
     - 177.9
     - 1.087
   * - Bits of B(k): address bits 1 and 3, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --cur-terms 1 --cur0 1 --cur1 3``
     - 194.2
     - 178.4
     - 1.088
   * - Bits of B(k): xor of three address bits each, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --cur-terms 3``
     - 197.6
     - 177.3
     - 1.115
   * - Every history 4 outcomes shorter
     - ``--path3 0 --path2 0 --offsets -4,-4,-4,-4``
     - 191.4
     - 177.3
     - 1.079
   * - Table 0 history of 6 outcomes
     - ``--path3 0 --path2 0 --offsets -2,0,0,0``
     - 193.4
     - 177.3
     - 1.091
   * - Table 0 history of 4 outcomes
     - ``--path3 0 --path2 0 --offsets -4,0,0,0``
     - 191.3
     - 177.3
     - 1.079
   * - Table 0 history of 2 outcomes
     - ``--path3 0 --path2 0 --offsets -6,0,0,0``
     - 195.0
     - 177.3
     - 1.100
   * - Tables 0 and 1 4 outcomes shorter
     - ``--path3 0 --path2 0 --offsets -4,-4,0,0``
     - 191.4
     - 177.3
     - 1.079
   * - Tag folds of 11 and 12 bits swapped, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --folds 10,11,12``
     - 197.2
     - 177.5
     - 1.111
   * - Index fold of 9 bits, reference changes
     - ``--path3 0 --path2 0 --offsets 0,0,0,0 --folds 9,12,11``
     - 196.6
     - 176.5
     - 1.114
   * - Table 0 of 4 outcomes and the hash of B(k-3)
     - ``--path2 0``
     - 190.6
     - 177.3
     - 1.075
   * - Chosen configuration with xor of two bits per in-flight bit, reference changes
     - ``--fly-terms 2``
     - 189.9
     - 177.0
     - 1.073
   * - Chosen configuration with address bits 3 and 2 of B(k), reference changes
     - ``--cur-terms 1``
     - 189.5
     - 177.9
     - 1.065
   * - Chosen: table 0 of 4 outcomes, hashes of B(k-3) (whole tag) and B(k-2) (two bits)
     - (defaults before the two changes below)
     - 190.2
     - 177.3
     - 1.073
   * - Chosen, against a reference of 4, 32, 128 and 512 outcomes
     - ``--reference-lengths 4,32,128,512`` (before the two changes below)
     - 190.2
     - 180.2
     - 1.055
   * - Chosen, with allocation in two tables and f2 spread over three tag bits each
     - (defaults)
     - 189.5
     - 176.4
     - 1.074
   * - The same, against a reference of 4, 32, 128 and 512 outcomes
     - ``--reference-lengths 4,32,128,512``
     - 189.5
     - 178.7
     - 1.060
   * - The same with a hash of the whole start of B(k) in the tag, which the stages cannot add, reference changes
     - ``--cur-whole``
     - 187.2
     - 176.4
     - 1.062

The chosen configuration is the row marked "Chosen" with the defaults, the default of the model
and the one the RTL implements. The two changes of the last rows are described under
"Long-history patterns". They lower both lookups by about 0.8 MPKI and were made for the
long-history kernels, not for this set. The in-flight bits stay single address bits, because an xor of
several bits gains nothing on this set and adds gates in cycle k-3. Address bits 3 and 2 of
B(k) alone lower the ahead figure by 0.7 MPKI but raise the reference by as much, so the xor
pairs stay.

The reference keeps 8 outcomes in table 0 (``--reference-lengths 8,32,128,512``, the default),
while the design folds 4. A reference with the design's own lengths mispredicts more on this
set (178.7 against 176.4 MPKI), so it gives the lower ratio, for the model's ahead lookup as
for the RTL (see the table below). The accuracy target is claimed against the reference of 8,
32, 128 and 512 outcomes, which is the stricter of the two and the one ``make accuracy`` uses
unless ``ACCURACY_MODEL_OPTIONS`` says otherwise.

.. list-table:: Summed conditional MPKI on the sixteen programs against both references
   :header-rows: 1

   * - Reference lengths
     - Reference MPKI
     - Model ahead lookup
     - RTL (``make accuracy``)
   * - 8, 32, 128, 512 (default)
     - 176.4
     - 189.5 (1.074)
     - 188.7 (1.069) on the release RTL, 189.0 (1.066 against 177.3) before the two changes, 196.5 (1.109) and 198.1 (1.118) on earlier RTL
   * - 4, 32, 128, 512
     - 178.7
     - 189.5 (1.060)
     - 196.5 (1.090) on earlier RTL, not measured on the release RTL

The earlier RTL figures were measured before the return stack predicted past its depth and
before the misfetch request was registered. The release RTL was measured against the default
reference only. All of them were measured without the loop predictor, which was added later
and whose own figures are in the README.

Index functions
~~~~~~~~~~~~~~~

Each table read ahead takes one row, picks an entry of it by the in-flight bits and checks a
partial tag. In the table below a is the start address of the named block and p is the path
history, both as they stand in the cycle the row address is formed, and r(x) is x with its bit
order reversed. The column number is twice the in-flight bit of B(k-2) plus that of B(k-1), at
the positions given above. The row and column of a ``gm_btb`` or ``gm_ijp`` entry depend only
on the blocks before B(k), and of the two only ``gm_btb`` checks bits of B(k) itself.

.. list-table:: Row, column and partial tag (default sizes)
   :header-rows: 1
   :widths: 16 40 12 32

   * - Structure
     - Row
     - Column
     - Partial tag
   * - ``gm_btb`` way 0, 512 rows of 4
     - a[9:1] xor a[18:10] xor p[8:0] xor p[15:9], a of B(k-3)
     - 2 bits
     - a[12:1] xor a[24:13], a of B(k), compared in cycle k
   * - ``gm_btb`` way 1, 512 rows of 4
     - a[9:1] xor r(a[18:10]) xor a[27:19] xor q[8:0] xor q[15:9], with q = r(p[15:0]), a of B(k-3)
     - 2 bits
     - as way 0
   * - ``gm_ijp``, 256 rows of 4
     - a[8:1] xor a[16:9] xor p[7:0] xor p[15:8], a of B(k-3)
     - 2 bits
     - a[6:1] xor a[24:19] xor p[15:10], a of B(k-3), compared in cycle k-2
   * - ``gm_dip`` two-ahead table, 256 rows of 2
     - a[8:1] xor a[16:9] xor a[24:17], a of B(k-2)
     - bit of B(k-1)
     - a[35:0] xor a[55:36], a of B(k-1), compared in cycle k-1
   * - ``gm_dip`` return table, 64 entries
     - t[5:0] xor t[11:6]
     - none
     - t[30:6] xor t[55:31]

Shorter fields are zero-extended before the xor, so p[15:9] enters way-0 row bits 6:0 and
r(a[18:10]) puts a[18] in row bit 0. For the return table t is the stack top, or, in the cycle a
checkpoint is restored, the address of a restart block reached by a return. That address is the
resolved target of a taken mispredict and otherwise the stack top recorded with B(m). The
answer is not used for a restart block reached any other way.

At other BTB sizes each way has R = log2(BTB_ENTRIES/8) row bits (7 at 1,024 entries, 10 at
8,192). The address fields become a[R:1], a[2R:R+1] and a[3R:2R+1], and p and q are each
zero-extended to 3R bits and folded to R bits by the xor of their three R-bit fields. Row bit 0
selects one of the two banks of the way and the other row bits address it.

The path history is 16 bits wide. When a block leaves the final-selection register
(``gm_iag_adv_p0`` and ``gm_iag_valid_p0``), p is shifted up by two bits and a[5:4] xor a[2:1]
of that block enters p[1:0]. In cycle k-3 p therefore holds B(k-4) in bits 1:0 back to B(k-11)
in bits 15:14. Reset and a history flush clear p, and a redirect other than a refetch restores
the value it had after the redirecting block.

Because way 1 reverses a[18:10] and adds a[27:19], two B(k-3) addresses that differ by the same
vector in a[9:1] and in a[18:10], or only in a[27:19], share a way-0 row but not a way-1 row,
unless the vector reads the same in both bit orders. With equal path history and in-flight bits
their lookups then meet in way 0 only.

A committed block that needs a BTB entry and missed in its lookup is written into one of the
two entries that lookup read. An entry that already carries its tag is updated. Otherwise the
block is allocated in way 0 when that entry is invalid, else in way 1 when that entry is
invalid. With partitioning on, an entry of another owner is replaced next, way 0 first, and
failing that the way named by a round-robin bit is used. The bit names way 0 after reset and
toggles whenever a block is allocated in the way it names.

Decode information
------------------

Decode information (dinfo) describes one block in 21 bits: two slots of {valid, type, offset},
the end offset used when no slot is taken, and the straddle flag. The dinfo of B(k) is taken
from the first source that applies:

1. B(k) was reached by a taken direct branch, a jump or an indirect jump: B(k)'s own BTB
   entry. Each way's entry gives its own dinfo, and the partial tags select late (see "Final
   selection").
2. B(k) was reached by a return: the return-decode table, read in the cycle B(k-1) advances
   with the stack top of that cycle, or in the repair cycle of a redirect with the restart
   block's own address. The answer is held while B(k) waits in the final-selection register,
   because the stack top moves once B(k-1) has advanced.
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
the history bits and the way bit passed to B(k+1). The record of B(k) is written into its FTQ
entry at the end of the cycle and holds everything the selection used, so the selection of any
block in the FTQ can be repeated from its record.

Both BTB ways are registered for cycle k, and the selection is formed three times in parallel
by three copies of ``gm_iag_exit``: with the entry of way 0, with the entry of way 1, and with
no entry. Each copy forms the exit, the next address, the stack operation and push address, the
history bits, the dinfo written to the record, both targets, the way bits and the way bit of
the exit, the fallthrough-successor dinfo, the reach and dinfo source of the successor, and the
loop-predictor result. ``gm_btb`` compares the two 12-bit partial tags with the registered
start of B(k) (``gm_btb_hit_p0``) beside this work, and ``gm_iag`` selects among the three
copies with one and-or level at the end of the cycle.

.. list-table:: Late way select
   :header-rows: 1

   * - Ways whose tag matches
     - Copy that stands
   * - none
     - no entry
   * - way 0 or way 1 alone
     - that way's
   * - both
     - the way named by the way bit of B(k-1)'s exit (``gm_iag_way_q``)

A block never repeats its selection for the BTB way, and no redirect is raised for it. When the
dinfo comes from B(k)'s own entry, the no-entry copy has no dinfo and runs to the block limit.
With any other dinfo source the three copies share the dinfo and differ in the targets of the
direct slots only. A direct slot can be taken only with the targets of an entry. When the
no-entry copy stands and the conditional predictor takes one of its conditional slots, the
block is predicted to fall through and the slot is left out of the dinfo written to the record.
The aligner then finds the slot in the predecoded block and raises a misfetch, and the repair
follows the recorded direction to the predecoded target. A repair of any kind keeps the outcome
of every slot that the back end has already resolved.

The way bits of an entry are read only to break a tie, so ``gm_btb`` writes them only for a
committed block whose lookup found both ways matching. The bit of the predecessor's exit is then
set to the way whose entry the block's own training operation keeps (way 0 on a tie). A block
that matches in one way costs no write for its predecessor. The bits are also written when a
fallthrough-successor update rewrites the predecessor's entry.

The loop predictor ``gm_lp`` looks up B(k) in the same cycle, once for each way's dinfo
(``gm_iag_lp_way_dinfo_valid``, ``gm_iag_lp_way_dinfo``). When the dinfo comes from another
source, both lookups see that dinfo. Each copy of the selection takes the override and direction
of its own lookup (``gm_lp_way_ovr_p0``, ``gm_lp_way_dir_p0``), and the no-entry copy of a block
that needed its own entry takes none. ``gm_iag_lp_sel`` names the lookup that stands (one-hot,
clear when the no-entry copy of such a block stands), and ``gm_lp`` counts with that lookup.
The override arrives about a quarter of the cycle in, so ``gm_iag_exit`` forms the outcome of
each slot for both directions from the early inputs and the final direction selects last. The
candidate next addresses do not depend on it.

The loop predictor's entries change with training while a block waits in the final-selection
register, and a waiting block can be fetched and delivered before it advances. ``gm_iag``
therefore keeps the override, direction and metadata of the copy that stood in the block's
first cycle and selects from them while it waits, so its record never changes its exit after
the aligner has checked it. The BTB output stage holds while the block waits, so the same copy
stands in every cycle of the wait.

The record holds the final directions after any override in its TAKEN field and the loop
metadata in its LPM field. The conditional predictor trains from the directions in its own
metadata, so an override does not change what it learns, while a repair and the loop
predictor's training see the directions that were followed.

``gm_lp`` updates its speculative counts at the end of the cycle in which B(k) advances
(``gm_iag_lp_adv``, which is ``gm_iag_adv_p0``). The slots it counts are the conditional slots
that the final exit reaches (``gm_iag_lp_reach``), in their final directions
(``gm_iag_lp_taken``). The catch-up advance of a redirect (see "Checkpoint rows") raises only
``gm_iag_tbl_adv_p0``, so it is not counted.

``gm_lp`` writes the counts of the entries named by its live lookup, while a block that waited
was predicted from its first lookup. ``gm_iag`` therefore clears a slot's reach bit when the
block has waited, unless the held metadata hit, the live lookup hits and both name the same way.
The set needs no compare because the address has not changed.

The structure enables of ``gm_cfg_enable`` are registered in ``gm_iag`` and act one cycle
after ``gm_cfg``. They change only at a serializing commit, which restarts cold, and X then
enters final selection without dinfo, so the late copy never steers a selection.

``gm_iag`` advances only when the FTQ has room for two more blocks (one is kept for the block
a redirect creates), no table stalls, no target check is pending, and no redirect request is
on the ports or being applied.

Ends of the address space
~~~~~~~~~~~~~~~~~~~~~~~~~

Addresses are kept in 56 bits. Under Sv39 and Sv48 a sum that runs past the lower half keeps its
carry in bit 38 or 47 and is extended from bit 55, and a direct target that wraps within the 56
bits is the address that RISC-V computes over 64 bits. In Bare and machine mode the space ends
at bit 55, and two kinds of next address leave it: the fall-through of a block in the last line
and a taken direct target that wrapped. The first is found from an all-ones line number and the
carry out of the line. A direct offset reaches at most 1 MiB, so a direct target wrapped exactly
when bits 55:21 of the block address are all ones and those of the target all zeros (past the
top), or the reverse (below zero). Final selection reads this from the region code of the BTB
target and the block address, and the repair and the aligner compare the block address with the
target. A target from the return stack or the indirect predictor, or one that the back end
resolved, is not tested this way.

Each detect only sets the check and end bits of the next block, so no address path waits on
it. That block enters the final-selection register with its check cycle, becomes a fault block
and records its whole address in ``gm_iag_bad_pc``: bits 63:56 are 0x01 when bit 55 of the
wrapped address is clear and 0xff when it is set. The aligner gives the lane before it the same
address as its predicted target, from its own detect, and the fault lane carries it as PC and
tval with cause 1.

Return stack
------------

``gm_ras`` holds ``RAS_ENTRIES`` return addresses in flops, addressed by a pointer to the next
free slot. The top entry is also kept in a register of its own, which drives
``gm_ras_top_p0`` straight from a flop. ``gm_dip`` indexes its return table with it in cycle
k-1 and ``gm_iag`` selects it in cycle k. The operation of B(k-1) (push or pop) is
applied at the end of cycle k-1, and the new top, count and valid flag are computed from the
next-state values in the same cycle, so none of them adds logic after the flop.

.. list-table:: Return stack state
   :header-rows: 1

   * - Register
     - Width
     - Contents
   * - ``gm_ras_ptr_q``
     - log2 ``RAS_ENTRIES``
     - next free slot, wraps in both directions
   * - ``gm_ras_count_q``
     - log2 ``RAS_ENTRIES`` + 1
     - entries pushed and not popped, held at ``RAS_ENTRIES`` by a push and at zero by a pop
   * - ``gm_ras_top_q``
     - 56
     - copy of the slot below the pointer
   * - ``gm_ras_filled_q``
     - 1
     - set once the count has reached ``RAS_ENTRIES``
   * - ``gm_ras_valid_q``
     - 1
     - filled flag or count above zero, gated with ``RAS_EN`` at the output
   * - checkpoint per FTQ entry
     - 2 x 56 + count + pointer
     - top, entry below the top, count and pointer from before the block's own operation

Reset and a flush of the stack clear the pointer, the count, the top, the filled flag and every
slot. An owner change reaches the stack as that flush. The slots are cleared because a repair
writes the saved top and the entry below back, and a stack filled on a squashed path predicts
from them, so a slot left over from the old owner could otherwise steer a return of the new
one. The checkpoints are not reset, because no redirect names a block predicted before the
flush.

The filled flag is set in the cycle the next count equals ``RAS_ENTRIES``, on any path, and
stays set until reset or a flush. From then on every slot holds an address, so the valid flag
stays high and a pop at a count of zero wraps the pointer and predicts the slot below it. Deep
recursion of one call site, whose return addresses are all the same, is then predicted past
the depth of the stack. The flag is not part of the checkpoints, so a repair restores the count
with the pointer and leaves the flag as it is.

A redirect repeats the selection of B(m) from its record, which holds the stack top but not
whether it was valid. ``gm_ras`` therefore drives ``gm_ras_rdr_valid`` in the redirect cycle
from the count saved for entry m (the live count when B(m) is still in the final-selection
register) and the filled flag, and ``gm_iag`` predicts a return of the corrected block only
while it is high. A return found by a misfetch right after a flush then falls through, as it
would have in the original selection.

Loop predictor
--------------

``gm_lp`` keeps 32 entries in flops, four ways of eight sets, with entry e = set x 4 + way.
Every field of every entry is reset, so the count vector that goes into the checkpoint row is
always known.

.. list-table:: Loop predictor state, per entry unless noted
   :header-rows: 1

   * - Register
     - Width
     - Contents
   * - ``gm_lp_valid_q``
     - 1
     - entry holds a branch
   * - ``gm_lp_owner_q``
     - 6
     - owner of the record that allocated it
   * - ``gm_lp_tag_q``
     - 12
     - tag of the branch address
   * - ``gm_lp_dir_q``
     - 1
     - continuing direction (1 for taken)
   * - ``gm_lp_trip_q``
     - 12
     - trip count
   * - ``gm_lp_conf_q``, ``gm_lp_age_q``
     - 2, 2
     - confidence and age
   * - ``gm_lp_synced_q``
     - 1
     - the count has been aligned with a committed exit
   * - ``gm_lp_count_q``
     - 12
     - speculative count, driven out as ``gm_lp_snap_p0``
   * - ``gm_lp_alloc_q``
     - 8
     - allocation number
   * - ``gm_lp_exit_q``
     - 1
     - count + 1 equals the trip count
   * - ``gm_lp_sure_q``
     - 1
     - confidence 3, synced and count below 4,095
   * - ``gm_lp_next_alloc_q``
     - 8, one
     - number of the next allocation

Lookup
~~~~~~

The lookup of B(k) is not ahead-pipelined. Each slot adds its offset to the start halfword
inside the line (a 5-bit add) to form its set and tag. Every entry's tag, valid bit and, with
PART_EN set, owner are compared with both slots' tags while the add runs, and the set then
picks the four compare bits of its ways. A slot whose branch has two entries takes the lowest
way. Hit, override and direction are an and-or of the first matching way with the set's
``gm_lp_sure_q``, ``gm_lp_dir_q`` and ``gm_lp_exit_q`` bits, so no adder or count compare lies
on the path into the final selection of ``gm_iag``. The allocation number and count of the
metadata are an and-or of the first matching way too, over the set's fields. The two compare bits are formed from the
next-state count and trip count and registered with them. A missed slot drives all-zero
metadata and direction.

Two slots name one entry exactly when they carry one offset, because two branch addresses in
one line differ either in the set bits or in the two low tag bits. Slot 1 therefore misses
when slot 0 holds a conditional branch at its offset, which keeps the way encoders off slot
1's hit. A synthesis of ``gm_lp`` alone at the slow corner, with inputs arriving 100 ps after
the clock, puts the hit, override and direction outputs about 700 ps after it (0.28 of the
cycle).

Each hit slot drives the metadata below, which goes into the block record and comes back with
the correction and the training record. Slot 0 takes bits 30:0 and slot 1 bits 61:31. The set
and way name the entry that the lookup found, and the correction and the training write that
entry alone.

.. list-table:: Loop metadata of one slot
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - hit
   * - 1
     - override used
   * - 3:2
     - way
   * - 7:4
     - offset looked up
   * - 15:8
     - allocation number
   * - 27:16
     - count seen
   * - 30:28
     - set

Counts
~~~~~~

At the end of cycle k each hit slot that ``gm_iag_lp_reach`` marks sets its entry's count to
the count plus one (held at 4,095) when ``gm_iag_lp_taken`` is the continuing direction, and
to zero otherwise, but only with ``gm_iag_lp_adv``. The reach and taken bits come late in the
cycle, so both outcomes and their compare bits are formed beside the other count sources and
chosen last. A trip count learned by training in the same cycle is the count seen plus one,
so the exit bit of that entry is the next count equal to the count seen. These compares are
made for the two trained entries only, which keeps the adders out of the training path. In
the same synthesis, with the update inputs arriving 1,600 ps after the clock, the latest
register path runs from the training record register to the compare bits with 120 ps to spare.
The exit bit of an entry that the update continues compares the count before the update with
the trip count minus two, which the registered trip count gives early, so no adder lies between
the late count and the exit bit.

``gm_iag_lp_load`` writes all 32 counts at the end of its cycle. ``gm_iag_lp_fix`` corrects
B(m)'s hit slots at the same edge: the count seen plus one (saturating) when the corrected path
reaches the slot in the continuing direction, zero when it reaches it in the other direction,
and the count seen when it does not reach it. Each slot writes the entry named by the set and
way of its metadata, while that entry is valid and holds the recorded allocation number and,
with PART_EN set, the record's owner. An entry of another set that holds the same way and
number keeps its count.

A misfetch also looks up the corrected slots whose branch B(m)'s lookup did not find.
``gm_iag_repair`` raises ``gm_iag_lp_fix_look`` for each slot of the corrected dinfo that holds a
conditional at an offset that no hit slot of the record used, and drives the offsets
(``gm_iag_lp_fix_look_off``), B(m)'s start (``gm_iag_lp_fix_pc``) and the corrected slots' reach
and direction (``gm_iag_lp_fix_look_reach``, ``gm_iag_lp_fix_look_taken``). ``gm_lp_fix`` forms
set and tag as the lookup does, compares the four ways with the record's owner, and returns
the metadata of the entry found (``gm_lp_fix_found_meta``). Its count seen is the entry's count
from the loaded row, or the live count when nothing is loaded. ``gm_lp_fix`` also gives the
override and its direction at that count (``gm_lp_fix_found_ovr``, ``gm_lp_fix_found_dir``), and
``gm_iag_repair`` takes them in place of the recorded direction of the slot before it repeats the
selection. The override and exit bits are formed for every entry beside the tag compare, from
``gm_lp_sure_q`` and ``gm_lp_exit_q`` when nothing is loaded and otherwise from a compare of the
loaded count with the trip count minus one, so no count mux or adder lies between the lookup and
the outputs. The allocation number and count seen of the metadata are an and-or of the first
matching way over fields that the set selects early. In a layout of ``gm_lp`` alone (``make
pnr-unit-gm_lp``) an indexed select of these fields missed setup by 86 ps on the path from
``gm_iag_lp_fix_pc`` to ``gm_lp_fix_found_meta``. Without them a block that
misfetches in the exit iteration of a confident loop continues and is mispredicted. The found
entries are written at the same edge as the other corrections, the count seen plus one, zero
or unchanged by the slot's reach and direction. They are entries other than those of the
record's hit slots, because their offsets differ.

``gm_iag_repair`` writes the loop metadata of the corrected block into entry m's record, and the
slot directions that the repeated selection used into its TAKEN field. Each
corrected slot that holds a conditional takes the record's hit slot with its offset (the
override bit cleared if it moves to the other slot), else the found metadata. A hit slot whose
branch neither corrected slot holds stays in its own slot if that slot is still empty, and is
dropped otherwise. Training compares the metadata of slot s with the predecoded slot s, so a
branch that the misfetch moved to the other slot is trained instead of being taken out of sync.
A dropped slot is rare (both slots hit, one branch disappears and a new one appears). A later
redirect of entry m then loads from row m a count that includes B(m)'s original update of that
entry and does not correct it.

Training
~~~~~~~~

``gm_lp_trn_ready`` is tied high. ``gm_lp_train`` registers the record it takes, because the
queue drives it through its read mux, and trains at the end of the next cycle. Allocation
needs the set and tag of each slot, which are formed from the start address and the predecoded
offset before the register, and only they are kept of the address. The status outputs come
from the record as it is taken. A record taken in a flush cycle is dropped at the register. A hit slot trains
the entry named by the set and way of its metadata, when predecode holds a resolved
conditional branch at the offset of the lookup and the entry is valid with the recorded
allocation number and, with PART_EN set, the record's owner. Training writes the trip count,
confidence, synced bit and age, never the count.

A synced entry whose slot resolved in the exit direction with a count seen of zero turns
(``gm_lp_trn_turn_t``). It was allocated at a mispredicted continue and so took the exit as its
continuing direction. Its continuing direction flips and its trip count, confidence and synced
bit are cleared, and its exit bit is cleared with them because a trip count of zero is never
reached. The turn is tested after the synced bit and before the trip count compare. A count
update or correction of the entry at the same edge compares with the continuing direction from
before the turn, because training and the count sources read the same registers.

The branch's own entry is searched when the record is taken. The set and tag of each slot
select the four ways of the set and compare their valid bits, tags and, with PART_EN set,
owners, and the result is registered with the record. The allocation that training makes at
the same edge is compared in place of the way it replaces, so the next record of the same
branch sees the new entry. Without that compare every record of a branch that was looked up
before its entry existed would allocate again, because each of them missed at its lookup.

A resolved conditional slot whose branch has an entry that the slot did not train clears that
entry's synced bit (``gm_lp_desync_t``). This happens to a branch that ran in a block whose
lookup did not find it and whose count no correction made up for, a block that waited in final
selection with a first lookup that missed the branch, or a misfetched block whose branch got its
entry after the misfetch. The count is then one short. Clearing the synced bit stops the
override until the next exit, which syncs the entry again without learning and leaves the trip
count and confidence as they were. A count that is short by the blocks in flight when the
record trains still reaches a lookup, so an exit within that window can be overridden wrongly.
Before the misfetch correction counted the branches that the lookup had missed, this rule took
the loop branch of ``lp_diff_start`` out of sync at every run, because final selection often
takes its block with the dinfo of the other block of its line.

The first resolved conditional slot that has no entry and was mispredicted allocates in its
set. The victim is the first invalid way, then with PART_EN set the first way of another
owner, then the first way of age zero. The way is chosen from the set as it was before the
record. When no way qualifies nothing is allocated and the ages of the set fall by one, except
in a way that is confident (confidence 3 and synced), whose age is kept. A new entry takes the
record's owner, the tag, the direction opposite to the resolved one, age 3 and the counter's
number, and the counter advances. The counter is not cleared by a flush. With LP_EN clear or
in a flush cycle the registered record trains nothing. The status outputs count every record
taken, trained or not.

The age rule keeps an entry that predicts its loop against allocations by branches that are
no loops. Such branches now allocate once each, but a set that holds four entries still refuses
the fifth branch at every mispredict, and a rule that aged every way at each refusal emptied a
confident entry in three refusals. Three rules were run in the accuracy model with the ahead
lookup (``make accuracy-model`` with ``ACCURACY_MODEL_OPTIONS=--loop-age all``,
``--loop-age period4`` and the default ``--loop-age unconfident``): every way at each
refusal, every way at one refusal in four, and only the ways that are not confident. Summed
over the program set the three give the same MPKI within 0.01, because few sets of these
programs overflow. In ``lp_replace`` (``ACCURACY_PROGRAMS=lp_replace``), whose five loops share
one set, aging every way replaced a confident entry whose override had corrected the tagged
tables and used 10,603 overrides, while the two other rules replaced none and used 11,191 and
12,445. Keeping the age of confident ways was chosen because it needs no counter and guarantees
the property rather than making it likely. A confident entry of a loop that is no longer run
keeps its way until its confidence is lost or the table is flushed.

An entry whose confidence falls from 3 takes age zero (``gm_lp_trn_age_zero_t``), so a loop
that changes its trip count is the first victim in its set. Without it the victim among the
entries that are not confident was whichever aged first, and in ``lp_replace`` that was a loop
whose count had fallen out of sync at misfetches, not the loop that had changed.

A flush clears every valid bit at its edge and leaves the other fields. LP_EN is used as it
arrives from ``gm_cfg``, without a register of its own.

Writes that meet
~~~~~~~~~~~~~~~~

.. list-table:: Several writes to one entry at one edge
   :header-rows: 1

   * - Writes
     - Outcome
   * - Speculative update and load
     - The loaded count. The update belongs to a block younger than the repaired one.
   * - Load and correction
     - The corrected count.
   * - Correction of slot 0 and of slot 1
     - Slot 0's value. The metadata of one lookup never names one entry in both slots.
   * - Training and a count write
     - Both apply. Training writes trip count, confidence, synced bit and age, and the count
       is the one the update, load or correction writes.
   * - Allocation and any count write or training
     - The allocation replaces the entry and its count is zero.
   * - Allocation and training of the other slot of the same record
     - The allocation, when it picks the trained entry by its age of zero.
   * - Age rise and the fall of a failed allocation of the same record
     - They cancel and the age is kept.
   * - Flush and training
     - Every valid bit is cleared. The record taken in the cycle before trains nothing, and
       the record taken with the flush is dropped.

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

Requests are taken oldest first, by FTQ age and then offset. A redirect squashes by position:
each unit drops what is younger than the redirect point. Every redirect starts a new epoch,
which guards responses that return late and the reuse of FTQ indices.

A redirect takes two cycles in ``gm_iag``, arbitration in cycle r and repair in cycle r+1.
Most mispredicts restart early: the corrected block X enters the final-selection register at the
end of r and is selected in r+1, so its successor reaches F0 in r+2. The other redirects load X
at the end of r+1 and select it in r+2.

.. list-table:: Restart pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - r
     - ``gm_iag_rdrq`` arbitrates the two resolve lanes, the misfetch registered in the cycle
       before and the serializing commit on the port, and registers the winner. The winner
       squashes the fetch side (``gm_iag_sq_valid``), steps the epoch and addresses row m of the
       checkpoint RAM. Every table loads its read stage from the copy kept for entry m and
       presents the reads for positions m+2 (two-ahead table), m+3 (``gm_btb``, ``gm_ijp``) and
       m+4 (``gm_cbp``) again (``gm_iag_ahead_p0``). For an early restart X is loaded into the
       final-selection register and ``gm_ras`` restores entry m's checkpoint with B(m)'s
       corrected push. Final selection holds while any request is on the ports.
   * - r+1
     - ``gm_iag_repair`` repeats B(m)'s selection from entry m's record with the corrected
       input and writes the corrected record. The tables take the later stages of row m straight
       from the checkpoint output (``gm_iag_restore_p0``) and register them whether or not final
       selection advances. ``gm_ghm`` repairs the history. F0 takes the restart block from the
       registered request. For an early restart X is selected from those inputs and advances in
       the same cycle, its bits going into the history on top of the repair. Otherwise X is
       loaded into the final-selection register.
   * - r+2
     - Early restart: X's successor is at F0 and is selected from registered state. Otherwise X
       is selected.
   * - r+3
     - Otherwise: X's successor is at F0.

.. list-table:: Restarts that select X in the repair cycle
   :header-rows: 1

   * - Redirect
     - Early restart
   * - mispredict, taken, in either slot (a call or a return included)
     - yes, when the target is canonical
   * - mispredict, not taken, block ends at the branch
     - yes
   * - serializing commit that changes nothing in the configuration, canonical address
     - yes
   * - mispredict of B(m) still in the final-selection register
     - no, the tables must first advance past B(m)
   * - serializing commit of a fault block still in the final-selection register
     - no, the history and the stack take their live state in r+1
   * - mispredict, not taken, rest of the block after the branch
     - no early load is needed, because X follows the rest of the block one cycle later
   * - misfetch, serializing commit that changes the configuration
     - no

An early restart needs X's whole register state at the end of r. The address is the fast-path
address that the port forms in r. The reach and the decode source follow from the resolved
direction. The way bit, the fallthrough-successor decode information and the type of slot 1 are
read from entry m at the port's index (``gm_iag_ftq_pre_idx``), from values that ``gm_ftq`` keeps
per entry, so the port path is the arbitration and one 32-to-1 select. The type of slot 1 decides
the push of a taken call, the pop of a taken return, whose X takes its decode information from
the return-decode table read in r with the resolved target, and the history bit of slot 1.

In r+1 two records are written: X's own record at entry m+1 through the usual port, and entry m's
new exit and next address through a narrow second port (``gm_iag_ftq_fix_*``). A mispredict
changes no other field of entry m. Entry m+1 is freed by the redirect in the same cycle, and the
write takes it again with all its status flags cleared but the valid bit.

The history is repaired in r+1, and X's bits are inserted on top of the repaired state at the same
edge. The folded history and path that the tables use for X's own reads in r+1 are those of the
repaired state. This keeps the rebuild of the folds from the history buffer behind a registered
index. The bits that leave the 128-bit and 512-bit windows when X's bits are inserted are read from
the buffer three words wide at the checkpoint's head, and the corrected bit count of B(m) only
picks them within those words, because that count waits for B(m)'s recorded bits. A restore in r would start from the port's index, and the rebuild of the 128-bit and
512-bit folds does not fit behind the port's input delay. The stack is restored in r instead:
it needs one 32-to-1 select of the per-entry checkpoint and at most one push, and X's selection
in r+1 then reads a registered top. The return-decode table is read in r+1 with that top for X's
successor.

The loop predictor loads row m's counts and corrects B(m) at the end of r+1, and X's own update
lands on the loaded and corrected count. X is selected without an override, and its record takes
the count of each entry it hits from row m corrected for B(m), never the live count of the
squashed path. A training steal never takes a prediction read in r or r+1 of a restart that
presents the read stages again, and urgent training waits from r until X's fourth successor has
been selected. A redirect of the block still in final selection presents no read stages, and a
steal can take the read in its r or r+1, which loses that block's lookup as described under
"Checkpoint rows". An urgent queue that has been held
back for eight cycles in a row (``RESTART_HELD``) steals in the last two cycles of a window,
because restarts that follow each other within the window would otherwise keep it from draining,
and the tables would stay cold. ``gm_ijp`` lets an operation past its own wait limit steal only
outside the four cycles after a repair.

The two-ahead row that r presents returns in r+1. When X enters the register only at the end of
r+1, the register still holds the squashed block in r+1, so ``gm_dip`` reads the row again in
r+1 and keeps no captured result, and the tag compare of r+2 is made with X.

The copies of the read stages are read by the index of each of the four candidate requests
beside the arbitration, and the winner picks one of the four. The path from the redirect ports
to the read addresses is then the arbitration and a 4-to-1 select.

.. list-table:: Block fetched in the repair cycle
   :header-rows: 1

   * - Redirect
     - Block at F0 in r+1
     - X
   * - mispredict, taken
     - resolved target, entry m+1
     - the same block
   * - mispredict, not taken, slot 0 with more of the block after it
     - rest of entry m, from the offset after the branch
     - the successor of the corrected block m, fetched in r+2
   * - mispredict, not taken, block ends at the branch
     - the address after the branch, entry m+1
     - the same block
   * - refetch
     - entry m from the named offset
     - none
   * - serializing commit without a command or a change of mode
     - the restart address, entry m+1
     - the same block
   * - misfetch
     - none
     - fetched from the final-selection register in r+2
   * - serializing commit with ``fence.i``, ``sfence.vma`` or a change of mode
     - none
     - fetched from the final-selection register in r+2, after the invalidation

The address after a branch is the block start with bits 5:1 replaced by the start's bits 5:1
plus the offset plus one, and the line number incremented on a carry. It is computed in cycle
r from the block start of each resolve lane, which the FTQ reads by the lane's index, so the F0
address in r+1 comes straight from a register. The rest of the block exists when the branch is
in slot 0, its offset is below 15 and the sum has no carry. The repair uses the same decision, so
the fetch and the corrected record agree.

When B(m) is still in the final-selection register, its record is read from entry m like any
other. The block rewrites its record in every cycle it is valid, so entry m holds the record of
cycle r, and no table output reaches the repair outputs in the same cycle.

The block of r+1 needs X's entry when it is X. When X's entry is the uncommitted head (the
reserve entry is already in use), nothing is fetched in r+1 and X waits in the final-selection
register until its entry is released. A target that is not canonical under the current mode is
not fetched in r+1 either, and X spends one cycle in the register for the check. The refetch
touches only the fetch side: no checkpoint read, no repeated selection and no history or stack
action.

For a mispredict, misfetch or serializing commit the history is restored from the checkpoint of
the redirecting slot and the corrected outcomes are inserted. The return stack takes back the
pointer, the top and the entry below the top saved for B(m), writes both entries back and
applies B(m)'s corrected operation.

The loop predictor's counts are repaired in r+1 in two steps on one edge. ``gm_iag_lp_load``
loads every count from the loop field of the restored row (see "Checkpoint rows"), which holds
the counts just after B(m)'s own update. ``gm_iag_lp_fix`` then corrects the slots of B(m) that
hit, from the metadata and owner of entry m's record (``gm_iag_lp_fix_meta``,
``gm_iag_lp_fix_owner``) and the slots that the repeated selection reaches
(``gm_iag_lp_fix_reach``, ``gm_iag_lp_fix_taken``). Each looked-up slot is followed to the slot
of the corrected dinfo that holds a conditional at the offset its lookup used (``GM_LP_MS_OFF``)
and takes that slot's reach and direction. A misfetch can move the branch from slot 1 to slot 0
or back, and the correction then still counts it. Only a branch that neither corrected slot
holds is not reached and keeps the count its lookup saw. ``gm_iag_repair`` compares the offset
with both corrected slots and selects with the two one-hot results, which adds one and-or level
to the correction path.

.. list-table:: Loop predictor correction of B(m)
   :header-rows: 1

   * - Redirect
     - Slots reached
     - Direction
   * - mispredict
     - the slots that the corrected exit reaches
     - resolved where the back end has resolved the slot (slot 0 not taken when slot 1
       resolved), recorded otherwise
   * - misfetch
     - the slots that the exit of the corrected dinfo reaches
     - recorded, or resolved where resolved
   * - serializing commit
     - the conditional slots before the serializing instruction
     - recorded, or resolved where resolved
   * - refetch
     - none, and no load
     -

A not-taken mispredict in slot 0 that restarts at the rest of the block reaches slot 1 through
this correction, in its recorded direction. The rest is fetched without a new selection, so
slot 1 is counted exactly once.

Ordering rules
~~~~~~~~~~~~~~

* A resolve or serializing request whose point is strictly younger than the point of the
  redirect applied in its cycle is dropped. ``gm_iag_rdrq`` then holds the oldest point applied
  since the decode port last took an instruction and drops the same requests against it, because
  until the new path delivers, a younger request can only name an instruction of the squashed
  path, whose entry index the new path may reuse. A misfetch applied meanwhile on the new path is
  younger, so it leaves the held point in place. Both points are compared with each request side
  by side.
* Ages are counted from the FTQ head, which keeps moving while decode is held. Once the head has
  passed the entry of the held point or of the redirect applied in the cycle (the block of a
  mispredicted call has been committed, or a serializing commit has released its own entry),
  its index no longer orders against the head, and the point is older than every entry in use.
  ``gm_iag_rdrq`` keeps the head of the previous cycle and flags such a point when the head moves
  over it. A flagged point drops every resolve or serializing request, and a flagged redirect
  applied in the cycle drops the misfetch too. The flags are built from registers only, so the
  paths from the request ports gain one OR term.
* ``gm_align`` presents a misfetch for one cycle, in the cycle after the check that found it
  (see "Alignment"). ``gm_iag_rdrq`` registers it and arbitrates it in the next cycle, and drops
  it unless it is strictly older than the redirect applied in that cycle. A squash suppresses
  the misfetch presented in its own cycle, so a misfetch never names a block of an older epoch.
* The FTQ keeps a settled bit per entry. It is cleared when the entry is released and when a
  misfetch of the entry is arbitrated, and every record write sets it. ``gm_align`` compares
  predecode only with a settled record, so a block is never checked against the record of an
  earlier lap or against the record of a misfetched block before its repair.
* A misfetch that moves the exit of entry m later keeps the misfetched block in the check
  stage, which delivers it to the corrected exit, and fetch resumes at the rest of entry m. That
  copy delivers nothing and reads no record, so it passes the check stage without waiting for
  the settled bit. When the copy misses in the cache, entry m can be committed and released
  before it arrives, and a wait for the bit would then hold the check stage with the FTQ full.
* In the cycle after B(k) advances, row k of the checkpoint RAM is written. A read in that cycle
  takes the port, and the write stays pending until a later cycle. The source of the restored
  state is given under "Checkpoint rows" below.
* An urgent training record may not take a table's prediction port for five cycles after any
  redirect is arbitrated, a refetch included, so no training steal stalls the first five blocks.
  A steal can still take a read in the arbitration cycle and the repair cycle of a redirect of
  the block still in final selection, which presents no read stages.

Checkpoint rows
~~~~~~~~~~~~~~~

Each table exports its pipeline registers as a snapshot.

.. list-table:: Checkpoint row
   :header-rows: 1

   * - Field
     - Bits
     - Contents
   * - ``gm_cbp``
     - 933
     - output stage (per table the row, column bits and tag, and the provider and alternate of each of the four candidates); last-stage and middle-stage candidates with their rows, the tags with every term applied so far, and the tag differences on the B(k-2) hash bits; read rows and base tags; four stage valid bits
   * - ``gm_btb``
     - 687
     - registered entries of both ways, last-stage columns, read rows, valid bits of the read, middle and output stages
   * - ``gm_ijp``
     - 222
     - registered target, last-stage columns, read row, three stage valid bits
   * - ``gm_dip``
     - 40
     - registered two-ahead output with its lookup flag, read index and its valid bit
   * - ``gm_lp``
     - 384
     - speculative count of every entry, entry set x 4 + way at bits entry x 12

The row is 2,266 bits and is stored in nine 64x256 macros (2,304 bits). In the cycle B(m+1) is in the
final-selection register, ``gm_iag`` writes the four snapshots into row m of the checkpoint
RAM. The row then holds the stages for positions m+1 to m+4, and none of its terms comes from
B(m+1), so it serves any successor of B(m). On a redirect of entry m in cycle r, row m is read
in r, and in r+1 the tables use its later stages straight from the RAM output and register them.
The read stages of row m cannot wait for the RAM, so ``gm_iag`` also keeps them in flops per
FTQ entry, written together with the row, and presents them in r. A serializing
commit that changes the owner, the policy, an enable or a flush restarts cold: the checkpoint
is ignored and every ahead stage is invalidated, so no prediction read under the old mode
steers the new one.

``gm_iag_ckpt`` keeps a written flag per row. Reset clears every flag, the allocation of an FTQ
entry to a new block clears the flag of that entry's row, and a completed row write sets the
flag. A redirect of the newest block while the FTQ is full therefore leaves the head's row in
place. A row whose flag is clear is never loaded from the RAM, so a row of an earlier lap or
the power-up contents of the macros never reach a table. For a redirect of entry m the restored state comes from one of three sources:

.. list-table::
   :header-rows: 1

   * - State of entry m in cycle r
     - Restored state
   * - row m written
     - row m, read from the RAM in r
   * - B(m+1) in the final-selection register, row m write pending (displaced by this read)
     - the live snapshot of r+1, which equals row m because every table holds in r and r+1; the
       pending write of row m is done in r+1
   * - B(m) still in the final-selection register (it never advanced, because the FTQ had no
       room for two more blocks)
     - no row exists. ``gm_ghm`` and ``gm_ras`` take their live state before B(m) and apply
       B(m)'s corrected outcome. Every table advances its stages in r+1 from B(m), which is still
       in the register, exactly as a normal advance (``gm_iag_tbl_adv_p0`` high,
       ``gm_iag_restore_p0`` low), with the folded history and path up to B(m-1) that ``gm_ghm``
       presents until the end of r+1. If a table stalls in r+1, the tables are given the
       live snapshot instead, and ``gm_cbp`` advances its own stages as described below
   * - B(m) a fault block still in the final-selection register (its address cannot be
       fetched, so it never advances)
     - no row exists. ``gm_ghm`` and ``gm_ras`` take their live state before B(m) as in the
       case above. The tables do not advance past a fault block and load the live snapshot

The loop counts come from the same sources, except in the last two cases. There B(m) never
advanced, so its update was never made, the live counts are already those of row m, and
``gm_iag_lp_load`` stays low. The correction of B(m) is made in every case. The loop field holds
the counts of the cycle in which the row is written, so it also holds the training of the edge
that made B(m)'s update, and of later edges when the write was displaced. An entry allocated by
that training has a count of zero in the row and is not synced, so its count reaches no
prediction.

The live snapshot in the last two cases is one position behind row m: its output stage holds B(m)'s
own lookup, so it is loaded only when a table stalls in r+1 or B(m) is a fault block. ``gm_cbp``
recognizes a stall in r+1 when ``gm_iag_restore_p0`` and ``gm_iag_valid_p0`` are high and
``gm_iag_ftq_idx_p0`` equals ``gm_iag_rdr_ftq_idx``. ``gm_ghm`` and ``gm_ras`` take their live
state on the same index match with ``gm_iag_entry_p0``, which is high for any block that holds its
entry, a fault block included. If a training steal took a prediction read in r, the rows for B(m+3)
are lost, and that block leaves the step with an invalid lookup stage, so it gets no prediction
from ``gm_cbp`` and trains nothing. Row m is not written again after a restore, because none of its
fields depends on B(m)'s exit and a later redirect at entry m (an older slot, or a mispredict after
a misfetch) must find it as it was. It is written after the restart only when its write was still
pending in r, from the live state that equals it, or when B(m) was still in the register and the
tables have just advanced past it. A later correction starts again from B(m)'s record and the loop
metadata that a misfetch wrote into it.

Every stage of every table carries its own valid bit in the snapshot, and a restore loads these
bits with the stages. A row written in the first four blocks after a reset or a cold restart
therefore restores those stages as invalid, and no lookup of the old mode reaches X or its
successors through a later redirect.

Fetch target queue
------------------

Each FTQ entry holds the record of one block from the cycle final selection writes it until its
commit, together with its valid, fetched and prefetched flags, the predecode that ``gm_align``
writes back, the resolved outcome of each slot and the original prediction kept for training.
Entries are allocated in index order. The head moves past the entries named on the commit port
and past the entry of an accepted serializing commit, and those entries are released.

A redirect other than a refetch releases every entry younger than its entry m in the same
cycle. Ages count from the head h, so entry e is younger when (e - h) mod N is greater than
(m - h) mod N, where N is the number of entries. Any redirect, a refetch included, clears the
fetched and prefetched flags of all entries.

After a redirect the fetch point is counted from the head that the commits of the same cycle
leave, because the back end can commit entry m in the cycle it presents the mispredict that ends
it. The fetch point is one full turn past the head only when the corrected block finds no free
entry while entry m stays in use, and fetch then waits until the head is released.

Each entry also prepares the inputs of a repair from its own flops: the predecoded dinfo and
targets once ``gm_align`` has written them back, else those of the record, with both targets
marked valid in the first case. The read port of the repair (``gm_iag_ftq_rd_idx``) only
selects the prepared values (``gm_ftq_rd_fix_dinfo``, ``gm_ftq_rd_fix_target0``,
``gm_ftq_rd_fix_target1``, ``gm_ftq_rd_fix_dir_valid``), so no select on the predecode valid
flag lies on the paths from the record read to the repair outputs of ``gm_iag``.

Fetch side
----------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F0
     - block from the FTQ, from the final-selection register or, in the repair cycle of a redirect, from the registered request; ITLB lookup, tag and data RAM addresses from virtual address bits 13:6
   * - F1
     - tag compare with physical address bits 55:12, way select, rotation into a 32-byte window starting at the block start
   * - align
     - predecode, straddle join, dinfo check, instruction buffer, decode port

A prefetch probe takes every cycle in which the tag RAMs are free, that is, with no F0 read, no
F1 re-read and no tag write, so a fetch held in F1 by a full alignment stage or a miss leaves
the probe its cycles. It reads the tags, valid bits and NRU bits of the set given by its
virtual address bits 13:6 and allocates its miss there, because a fetch of that address looks
in no other set. The ITLB answers the probe's translation from a register in the next cycle,
where the tags are compared with it. Because the F0 read waits on the F1 decision, the F1 hit also reaches the
prefetch handshake with the FTQ.

ITLB
~~~~

``gm_itlb`` holds 48 translations in flops and translates two addresses in every cycle: the
fetch address at F0 and the prefetch probe's address. The fetch lookup runs from the address
port to the output ports without a register, so its compare and PPN select take what the port
delays leave of the cycle. The prefetch lookup is registered at its output
(``gm_itlb_pf_hit``, ``gm_itlb_pf_ppn``) and answers in the cycle after its request, because
the prefetch is not latency-critical. A miss of the fetch lookup starts a walk when none is
outstanding, and the response fills the first free entry or else a pseudo-random one.

Both lookups and the walk request take the privilege, translation mode and ASID from the
unit's own copy (``gm_itlb_cur_priv_q``, ``gm_itlb_cur_mode_q``, ``gm_itlb_cur_asid_q``), which
keeps ``gm_cfg`` off the lookup paths. The copy is loaded from the values that the pending
serializing commit makes active (``gm_cfg_ser_priv``, ``gm_cfg_ser_mode``, ``gm_cfg_ser_asid``)
when ``gm_cfg_ser_load`` is asserted in the repair cycle r+1 of that commit, at the same edge as
the active registers of ``gm_cfg``. The restart block of a commit that changes the mode is at
F0 in r+2, the first cycle of the new mode, so the copy must be written by the edge that ends
r+1. A copy registered from ``gm_cfg``'s active outputs would be written one cycle too late. The
commit's values are registered at least one cycle before its repair cycle, so the load adds no
logic to the lookup. ``gm_ifu_sva`` asserts
that the copy always equals the active registers of ``gm_cfg``.

Each entry keeps its VPN and ASID as two sets of compare flags, which a fill writes from the
walked page:

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``gm_itlb_vpn_q``
     - VPN bits that must be 1, the walked VPN with the offset bits of a superpage cleared
   * - ``gm_itlb_vpn_zero_q``
     - VPN bits that must be 0, the inverted walked VPN with the same bits cleared
   * - ``gm_itlb_asid_q``, ``gm_itlb_asid_zero_q``
     - ASID bits that must be 1 and that must be 0, all clear for a global page
   * - ``gm_itlb_size_q``, ``gm_itlb_big_q``
     - page size (4 KB, 2 MB or 1 GB), and a 512 GB leaf kept as the 1 GB page that covers the walked address
   * - ``gm_itlb_exec_u_q``, ``gm_itlb_exec_s_q``
     - X and A set, with U set (user fetch) or U clear (supervisor fetch)
   * - ``gm_itlb_ppn_q``
     - PPN with the offset bits of a superpage cleared

An address bit mismatches an entry where it is 1 and the must-be-0 flag is set, or where it is
0 and the must-be-1 flag is set. A masked bit therefore never mismatches, and the page size and
the global bit add no logic between the lookup address and the match. An entry matches when it
is valid and no VPN or ASID bit mismatches. The PPN is an and-or of the one-hot match vector
over the stored PPNs, and the offset bits of a superpage come from the address. The lookup hits
when translation is off, or when the address is canonical for the mode and the matching entry
permits the fetch at the current privilege. ``sfence.vma`` compares its address against the
same flags, and against the top nine VPN bits alone for a 512 GB leaf.

Alignment
~~~~~~~~~

The rotated cache window is predecoded as it arrives and enters a two-entry check queue in
``gm_align``. The head of the queue reads its FTQ record at ``gm_align_ftq_rd_idx`` in the same
cycle and is checked against it. The check finds the instruction ends (with the carried first
half of a straddling instruction when there is one), builds the dinfo that the fetch-block
policy gives the block, compares it with the predicted dinfo up to the predicted exit, and adds
the direct targets of both slots. A block whose record is settled and agrees is handed to the
instruction buffer in that cycle, and its dinfo, targets and carried half are written back to
its FTQ entry in the next.

A block that disagrees raises a misfetch and waits at the head. The request is registered and
presented on ``gm_align_mf_*`` one cycle after the check. The check and its target adders fill
most of the cycle that follows the FTQ read, so a request driven straight from them would miss
the output budget of the unit. Registering it adds one cycle to every misfetch.

.. list-table:: Misfetch of a block checked in cycle c
   :header-rows: 1

   * - Cycle
     - Work
   * - c
     - the settled record disagrees with predecode. The corrected dinfo, both targets and the
       offset of the block's first halfword are registered, and the block waits at the head.
       No request is registered when a redirect squashes the check stage in c
   * - c+1
     - the request is presented and ``gm_iag_rdrq`` registers it. A redirect that squashes the
       check stage in c+1 flushes the block and suppresses the request. A request dropped at the
       ports squashes nothing, so it suppresses nothing
   * - c+2
     - arbitration (cycle r of the restart pipeline). When the misfetch is applied, the block
       stays at the head, marked to be delivered to its corrected exit. An older redirect
       applied instead flushes it
   * - c+3
     - the repair writes the corrected record and settles it
   * - c+4
     - the block can be delivered to its corrected exit, and X is at F0

A refetch restarts fetch at the offset it names, which is the last halfword of a delivered
instruction or the offset of an exception lane. When that fetch faults there are no bytes to
find the instruction's first halfword in, so ``gm_align`` keeps, for every FTQ entry, the ends
of the 32-bit instructions of the block it last delivered from that entry (15 bits per entry).
The fault lane takes its PC from them, two bytes before the named offset when a 32-bit
instruction ends there. The first half of a straddling instruction is written back to its FTQ
entry by every delivery of the block, a fault lane included, so a refetch at offset 0 joins the
instruction, or names it in a fault lane, even when its earlier fetch faulted on the second
page.

A taken mispredict or a serializing restart whose target does not fit the 56-bit internal
address keeps the full target only in ``gm_iag``, which stops prediction at the faulting block.
``gm_align`` marks the corrected entry until the next redirect other than a refetch, and a
refetch that delivers the corrected exit again gives it that full target in
``gm_ifu_dec_pred_target``.

Temporal prefetcher
-------------------

``gm_tpf`` sits beside the cache. It takes a trigger from every cacheable MSHR allocation and a
fill report from every cacheable fill that installs, and it drives the hint port. It is split
into the history (``gm_tpf_hist``), the index (``gm_tpf_index``) and the stream
(``gm_tpf_stream``), with the record, trigger and hint queues in ``gm_tpf``.

.. list-table:: Temporal prefetcher state
   :header-rows: 1

   * - Structure
     - Storage
     - Contents
   * - history
     - 2 x fakeram7_256x256 (512 rows of four 64-bit records), a 256-bit write buffer and the 11-bit head in flops
     - line address and owner of each record
   * - index
     - 1 x fakeram7_256x256 (256 rows of eight 32-bit ways), 256 set valid flops
     - 15-bit tag, owner and 11-bit history position per way
   * - stream
     - flops
     - next and end positions, trigger line of the first-record check, ``ahead`` count, window of 8 lines with valid bits, one read in flight
   * - record queue, trigger queue, hint queue
     - flops, 4 entries each
     - line and owner, line, line

Cache side
~~~~~~~~~~

The trigger is ``gm_icache_alloc`` qualified by the install bit, with the allocation's line. The
window check in ``gm_tpf_stream`` compares it with the eight window lines, and the answer goes
straight back into the hinted bit of the MSHR that is being loaded. Each MSHR also holds the
owner at allocation and a record-enable bit, which a TPF flush clears in every MSHR and in the
one allocated in that cycle. The fill report is ``gm_icache_fill_install`` of the last beat, so
an error on either beat, a poisoned MSHR and a ``fence.i`` in the install cycle report nothing.
RUSER is registered with the beat, like the data and the response.

Index pipeline
~~~~~~~~~~~~~~

The index RAM has one port and serves updates and lookups in order. A record at the head of the
record queue is popped when the port is free, which appends it to the history at the head in
the same cycle and reads its set. In the next cycle the row comes out of the macro, the way is
chosen and the merged row is written back, so the port is busy and no read can start. An update
therefore takes two cycles and the next read always sees the written row, which is why no
forwarding is needed. A lookup reads the set of the trigger queue's head in any free cycle
without a waiting record, and its hit, position and line go to the stream in the next cycle.

Ways never become invalid one by one, so the set valid flop stands for the whole row. A row
written while its set is invalid takes the record in way 0 and marks the other seven ways with
owner 0b100000, a privilege that never occurs. The oldest way is found by a tree of three levels
of 11-bit compares of ``(p - 1 - q) mod 2048``, in which the lower way wins a tie. The update
path (macro output, eight tag compares, eight subtractions, the tree and the row mux into the
macro's data input) fits one cycle. The routed unit keeps 356 ps of register-to-register setup
slack at the slow corner (``make pnr-unit-gm_tpf``).

Stream
~~~~~~

A restart loads the position, latches the end from the head and sets the check flag. The
stream then issues one history read per cycle. A read is issued while the check flag is set,
or while the position is not the end, ``ahead`` plus the read in flight is below 8 and the
hint queue has room for it and the read in flight. A trigger in the window can raise ``ahead``
in the cycle of a read, so both counts are compared with 8 early in the cycle and the trigger
only selects between the results. A read of a record that sits in the write
buffer (same row as the head, below the head) is served from the buffer, and any other read
waits for a cycle without a row write. The record arrives in the next cycle. The first one is
compared with the trigger line and never pushed. Any other is pushed into the hint queue and the
window unless it belongs to another owner with partitioning on, which stops the stream. A
restart, a stop or a clear drops the read in flight.

The window is a shift register, newest line first. A trigger that hits it sets ``ahead`` to the
index of the newest matching line, plus one when a line is pushed in the same cycle.

Changes
~~~~~~~

``gm_cfg`` drives ``gm_cfg_flush[GM_FL_TPF]`` in the serializing cycle, and
``gm_cfg_tpf_end`` in the same cycle when the owner or PART_EN changes. A flush or a cleared
TPF_EN drops the record queue and any index update in progress, a flush also clears the set
valid flops, and all three changes clear the stream, the window and the trigger queue and cut
the hint queue back to the presented hint. TPF_EN is held low for as long as it is clear, so the
clear repeats every cycle and the presented hint is still sent when the L2 takes it.

The record queue cannot overflow. Fills complete at most one per cycle and need two beats each
on the one read channel, so at most four fills (one per MSHR) complete back to back, after
which they come at most one every two cycles. The queue drains one record every two cycles.
The bound checker ``gm_tpf_sva`` asserts the limit.

Training
--------

Every committed block becomes a training record in a 16-entry commit-ordered queue in
``gm_ghm``. The queue has five consumers, numbered in this order in its valid, ready and
read-pointer vectors: ``gm_cbp``, ``gm_btb``, ``gm_ijp``, ``gm_dip`` and ``gm_lp``. The
training record carries the block's loop metadata (``GM_TR_LPM``), and ``gm_lp`` takes a
record every cycle. Each table consumes records at its own pace and updates its rows by
read-modify-write through its single RAM port on a bank that the prediction reads leave free.
A record that targets a row already being modified by an older record takes the merged row.

In ``gm_cbp`` each tagged table and the bimodal table have an engine that holds one operation
in its read or write and one waiting behind it. The waiting operation starts its read in the
cycle after the write of the one before, so an engine finishes an operation every second port
cycle. A row whose merged value equals the value read is not written back, and the operation
finishes without the port. In the bimodal table an operation on the row just written waits one
cycle unless it continues the same half for the same owner, because that write may have taken
the row for another owner. A record is handed to the engines once every engine it needs has
its waiting place free.

``gm_btb`` turns a record into at most two operations, one on the block's own entry and one on
the entry of the block before it, and runs them through a pipeline with several in flight (see
"BTB training pipeline" below). It takes a record in every cycle in which its operation queue
has room for two more operations, whatever the record needs.

A record that arrives while the queue is full is dropped for every table. The accuracy run
charges each drop to the consumers that still hold the oldest record, and inside ``gm_cbp`` to
the tables whose engine held the record being dispatched.
When the queue is more than half full, or when its oldest record has waited 31 cycles, a table
may take the prediction's port cycle. The second condition keeps a loop whose rows the
prediction reads every cycle from starving its own training. ``gm_ijp`` holds the record it
trains outside the queue, so it also counts its own wait and takes the port after 32 cycles
without a free one. Its tables are trained only by a record that was mispredicted or not yet
confident, so warm tables cause no such steal. ``gm_btb`` also holds operations outside the
queue and applies both rules to them (see "BTB training pipeline"). A record older than
a flush of the structure it trains is discarded. The records of blocks committed in the cycle of
the serializing commit reach the queue one cycle after its flush, so the queue also discards
for those tables the records that arrive in the cycle after a flush. For ``gm_lp`` the flush is
``FLUSH.LP`` or a change of POLICY, which ``gm_cfg`` folds into ``gm_cfg_flush[GM_FL_LP]``.

Only blocks committed on the commit lanes make records. A serializing commit releases its
entry without one, so the branches of that block before the serializing instruction are not
trained. This is rare enough to leave.

BTB training pipeline
~~~~~~~~~~~~~~~~~~~~~

The own-entry operation is made when the lookup missed, when the entry's dinfo differs from the
predecoded one, or when the exit slot was a direct branch whose direction or exit was
mispredicted. The last case is skipped when the record shows that the target of the exit slot
came from the block's own entry at the lookup and equals the resolved one
(``GM_TR_TGTOK_BIT``). The operation reads the row pair of the block's lookup (both ways after a
miss, the hit way otherwise), updates the entry that carries the block's tag or allocates one
as given under "Index functions", and writes the row back.

The predecessor operation sets the fallthrough-successor dinfo of the entry before, when the
block is its fallthrough successor, and the way bit of the exit taken, when the block needs an
entry. It is made in two cases:

* The predecessor's lookup hit and the entry state that lookup saw differs from what the record
  asks for: another fallthrough dinfo, or, when the block's own lookup matched in both ways, a
  way bit that differs from way 0, the way whose entry the block's own-entry operation keeps.
  A block that matched in one way or in none asks for no way bit, because final selection
  reads the bit only to break a tie.
* The record before was the predecessor's own and made an own-entry operation, and the record
  asks for a fallthrough dinfo or its block matched in both ways. That operation
  may have allocated the entry or reset its bits after the lookup, so the state seen there is
  not trusted. When the predecessor's lookup missed, the operation reads both rows of that
  lookup and finds the entry by its tag.

Both operations of a record enter the queue together, the own-entry one first, so a
predecessor operation that needs the way chosen by an allocation takes it from the merge of
the cycle before. An operation merges into the entry only while the entry still carries the
tag it expects, and a merged row that changes nothing is not written.

.. list-table:: Training stages
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - queue
     - ``gm_btb_opq_t0_q``, 8 operations
     - a record is decoded and up to two operations are written
   * - issue
     - queue head
     - every row the operation needs is read in one cycle, on banks that neither the prediction
       read nor the training write of that cycle uses
   * - read
     - ``gm_btb_r_op_t1_q``
     - the rows on the bank outputs are captured
   * - merge
     - ``gm_btb_c_op_t2_q`` and one row buffer per way
     - the entry is merged, and a changed row enters the write queue
   * - write
     - ``gm_btb_wq``, 4 rows
     - the oldest row is written on a bank the prediction read leaves free

The ports are given to the prediction read first, then to the oldest queued write, then to the
reads of the queue head. Operations issue, merge and write in queue order. A merge must see a
row as every older operation left it, which the pipeline provides in three ways:

* A row that an older operation merged and that still waits in the write queue is newer than
  the RAM. The merge takes the youngest such row of its way and row number.
* A row written in the cycle its read data is on the bank outputs was not seen by the read. The
  read stage takes the written row instead of the bank output. A write in the cycle of the read
  itself cannot happen, because it would need the same bank.
* Any other older write reached the RAM before the read.

Read data is not held by the RAM, so a merge must never wait. An operation issues only when
the rows in the write queue and the operations in the read and merge stages leave a free place
in the write queue. A flush of the BTB or a cleared ``BTB_EN`` drops the queue, the stages and
the queued writes. The checker ``gm_btb_train_sva`` keeps a copy of every row as merged and
asserts that each later merge of that row reads the copy, that neither queue overflows, that an
issued operation always reaches the merge stage, and that a predecessor operation taking its
way from an allocation merges right after it.

Training takes the prediction's bank (a steal, which stalls final selection) in three cases:

* the queue is urgent while the operation queue is too full to take a record, so that the BTB
  holds the queue back;
* more than half of the operation queue is in use, the rule that makes the queue urgent applied
  to the records held here;
* a pending write, or without one the operation at the head, has waited 31 cycles, the limit
  that makes the oldest record urgent. A loop whose row the prediction reads every cycle would
  otherwise keep it waiting, and a record held here no longer ages in the queue.

The last two cases wait out the repair cycle of any redirect and the four cycles after it, as
the urgent queue does. Without them the queue rarely becomes urgent, because the BTB takes its
records as they come, and a write could wait behind a hot row for up to 31 cycles while its
block misses again.

With the prediction side idle, one operation issues per cycle unless the write of that cycle
uses a bank it needs to read. An operation after a missed lookup reads both ways, so a run of
them issues about one every one and a half cycles (the unit bench requires two at most).

The row of a block depends on the path (B(k-3) and the history before it), so one block can
have entries in several rows and in both ways. Final selection selects the way late by the
partial tags (see "Final selection"), so such a block costs no cycle, and the way bits are
written only for blocks that match in both ways. All successors of a block in one context also share the two entries of one row pair and column,
because neither B(k-1) nor B(k) enters the row. Three of them evict each other, and each
evicted block misses at its next lookup.

Training record of the conditional predictor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record of a block carries the metadata that ``gm_cbp`` presented with the block's
prediction (``gm_cbp_meta_p0``), and the training engines take every index and tag from it.
Nothing is recomputed from the addresses of neighbouring records, so a dropped record, a
released serializing entry, a restore or a cold restart never shifts the terms of another
record. The metadata holds:

* for each tagged table the row, the column and the full partial tag as the lookup compared
  them (base tag, the B(k-3) and B(k-2) hash terms and the bits of B(k-1) and B(k)), and the
  useful count of the entry in that column (read as zero when the row or the entry is invalid
  or, with ``PART_EN`` set, when the entry belongs to another owner);
* the bimodal row and column and the counters read;
* the provider and the alternate with their counters, and the predicted directions.

The stages carry these fields from cycle k-4 to cycle k, and the checkpoint row saves them with
the stages. The record also carries the owner under which the block was selected. A block whose
output stage was not valid (the first four blocks after a reset or a cold restart, or a block
whose read was lost in a step of a restart) has a metadata valid bit of zero, and its record
makes no update, allocation or useful-count change in any table of ``gm_cbp``.

With ``PART_EN`` set, an update merges only into an entry whose tag and owner both equal the
record's, and an allocation writes the record's owner. The owner is the record's own, so a
record queued before a change of owner trains for the owner it was predicted under. ``PART_EN``
is the value in effect when the operation is merged, which matters only for records that cross
a change of ``PART_EN``. Those made with it clear compare no owner in their lookup, and their
updates reach only entries of their own owner once it is set. Those merged after it was
cleared touch tables that are shared anyway. An allocation may replace an entry of another
owner, because a lookup reads the useful count of such an entry as zero, and a failed
allocation decrements the useful counts of the entries its lookup read whatever their owner.
Neither reads or changes the prediction counters of another owner, so no entry trained for one
owner steers another.

A flush of the tagged tables (``FLUSH.TAGE``) or of the bimodal table (``FLUSH.BIM``) acts in
the cycle it is applied. In every flushed table it drops the operation in the read or write and
the waiting one, invalidates the row buffer, blocks the RAM write of that cycle and clears every
row-valid flag, and the clear wins over a write on the same edge. Either flush also drops the
record held by the dispatcher, and the queue skips every record committed before it. No row
written before the flush hits afterwards.

RAMs
----

Every RAM is reached through ``gm_ram_sp`` (single port, no write mask) or ``gm_ram_1r1w``.
Arrays over 4,096 bits are tiled onto the ASAP7 fakeram macros by depth and width, and smaller
ones are flops. Read data is valid in the cycle after the address edge and is not held. A read
of ``gm_ram_1r1w`` at the address written at the same edge returns the old data.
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
     - 9 x fakeram7_64x256
   * - ``gm_tpf`` history
     - 2 x fakeram7_256x256 (two deep)
   * - ``gm_tpf`` index
     - 1 x fakeram7_256x256

The history checkpoints of ``gm_ghm`` are not in RAM. Each FTQ entry keeps only the head
pointer, bit count and path history after its block, in flops, and a repair rebuilds the folded
histories from the 1024-bit history buffer in the redirect cycle. The bits older than a
checkpoint's head are still in the buffer, because at most two bits per FTQ entry have entered
since. This lets the corrected history be used in the cycle after the redirect.

Queues and status counters
--------------------------

``gm_fifo`` is the common queue. It holds a power-of-two number of entries in flops, with read
and write pointers and an entry count that are reset, and entries that are not. It gives the
head entry, full, empty and the count. A clear empties it, except that with
``CLEAR_KEEPS_HEAD`` set the head entry stays unless it is popped in the same cycle, so a valid
that a port presents never drops. The record, trigger and hint queues of ``gm_tpf`` are
instances of it, and only the hint queue keeps its head at a clear. The bound checker
``gm_fifo_sva`` checks every instance: the count against the pointers, no push into a full
queue without a pop, no pop from an empty one, and a head that stays as it is while it waits.

``gm_stat_counter`` holds each event count of ``gm_cfg``. The increment of a cycle is added at
its edge, and a write of the register sets the count to the increment of the write's own access
cycle. Every count except RECONFIGS stops at 0xFFFFFFFF. A read returns the register, so it
does not include the increment of its own access cycle, except for LOOP_OVERRIDES and
LOOP_WRONG, whose reads include it. The bound checker ``gm_stat_counter_sva`` checks the count
and the read value of every instance.
