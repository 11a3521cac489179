Gemmi-IFU interface specification
==================================

Gemmi-IFU fetches instructions for an 8-wide RV64GC out-of-order core. It predicts one fetch
block of up to 32 bytes per cycle, queues the predictions in a fetch target queue (FTQ),
translates and fetches each block from a 64 KB instruction cache, and hands up to eight
instructions per cycle to decode. The back end tells it about resolved control transfers,
commits and serializing instructions. Misses go to L2 over an AXI4 read master and
translation misses go to the core's page walker.

This document specifies what is seen at the ports of ``gm_ifu`` and in its registers. It is
the reference for the testbench.

Clock, reset and parameters
---------------------------

The block has one clock, ``clk``, specified at 400 MHz, and one active-low asynchronous
reset, ``rst_n``. Reset is asserted asynchronously and released two rising edges after
``rst_n`` goes high. Because there is one clock domain, a reset always resets the whole block.

While the block is in reset no port accepts a transfer: ``gm_ifu_dec_valid``,
``gm_ifu_ar_valid``, ``gm_ifu_hint_valid`` and ``gm_ifu_ptw_req_valid`` are low, ``gm_ifu_pready`` is low,
``gm_ifu_r_ready`` is low, and the resolve, commit, serializing and walker response inputs
are ignored. Outstanding AXI reads and walks are forgotten, so the testbench must not return
responses that were requested before the reset. After reset the block fetches from
``gm_ifu_reset_pc`` in machine mode with translation off (Bare), with every predictor
structure and the cache empty and every enable set.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``BTB_ENTRIES``
     - 4096
     - 1024 to 8192, power of two
     - BTB entries over both ways
   * - ``FTQ_ENTRIES``
     - 32
     - 8 to 64, power of two
     - FTQ entries; FTQ indices are ``log2(FTQ_ENTRIES)`` bits wide (``W`` below)
   * - ``RAS_ENTRIES``
     - 32
     - 8 to 64, power of two
     - return stack entries
   * - ``IC_WAYS``
     - 4
     - 2 to 8
     - cache ways; each way holds 256 sets of 64-byte lines

Fetch blocks
------------

A fetch block starts at any halfword address, covers at most 32 bytes and never crosses a
64-byte line, so it never crosses a page. Its limit is the lower of start + 32 and the end of
the line. A block ends at the first of these: a control transfer predicted taken, the control
transfer that the fetch-block policy makes its last, or its limit.

Each block has two slots for control transfers. Under the default policy (bypass one not-taken
branch) the first conditional branch of a block occupies slot 0, and the block ends at its
next control transfer, which occupies slot 1. A block whose first control transfer is not a
conditional branch has slot 0 empty. Under the other policy (no bypass) a block ends at its
first control transfer, which occupies slot 1.

Offsets are counted in halfwords from the block start (0 to 15). The offset of an instruction
is the offset of its last halfword. A 32-bit instruction that straddles a block end belongs to
the later block, whose start is the earlier block's limit. Its offset is 0 in the later block
and its PC is the later block's start minus 2. This can happen only when the earlier block
falls through to its limit, and it can happen at a line end and at a page end.

Control transfers are classified as follows (``x1`` and ``x5`` are link registers).

.. list-table:: Control-transfer types
   :header-rows: 1

   * - Type
     - Instructions
     - Stack action
   * - conditional
     - ``beq``, ``bne``, ``blt``, ``bge``, ``bltu``, ``bgeu``, ``c.beqz``, ``c.bnez``
     - none
   * - jump
     - ``jal`` with rd not a link register, ``c.j``
     - none
   * - call
     - ``jal`` with rd a link register
     - push the address after the call
   * - return
     - ``jalr`` with rs1 a link register and rd not a link register, ``c.jr`` with rs1 a link register
     - pop
   * - indirect jump
     - any other ``jalr`` with rd not a link register, any other ``c.jr``
     - none
   * - indirect call
     - ``jalr`` with rd a link register (whatever rs1 is), ``c.jalr``
     - push the address after the call

Decode port
-----------

The decode port presents up to eight instructions per cycle in program order. Lanes are
filled from lane 0, so ``gm_ifu_dec_valid`` is always of the form ``0...01...1``. When
``gm_ifu_dec_ready`` is high at a rising edge, decode takes every valid lane. The lanes and
their fields must stay unchanged while they are valid and not taken, unless a redirect
squashes them.

.. list-table:: Decode port
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``gm_ifu_dec_valid``
     - out
     - 8
     - lane valid
   * - ``gm_ifu_dec_ready``
     - in
     - 1
     - decode takes all valid lanes
   * - ``gm_ifu_dec_pc``
     - out
     - 8 x 64
     - instruction address (lane i in bits ``64*i+63:64*i``)
   * - ``gm_ifu_dec_instr``
     - out
     - 8 x 32
     - instruction bits; a compressed instruction is in bits 15:0 with bits 31:16 zero
   * - ``gm_ifu_dec_rvc``
     - out
     - 8
     - the instruction is compressed
   * - ``gm_ifu_dec_ftq_idx``
     - out
     - 8 x W
     - FTQ entry of the block that holds the instruction
   * - ``gm_ifu_dec_offset``
     - out
     - 8 x 4
     - offset of the instruction in its block
   * - ``gm_ifu_dec_slot_valid``
     - out
     - 8
     - the instruction is a control transfer in one of its block's slots
   * - ``gm_ifu_dec_slot``
     - out
     - 8
     - that slot (0 or 1)
   * - ``gm_ifu_dec_pred_taken``
     - out
     - 8
     - the instruction is its block's predicted taken exit
   * - ``gm_ifu_dec_pred_target``
     - out
     - 8 x 64
     - predicted address of the next instruction: the exit's target, or PC plus length
   * - ``gm_ifu_dec_exc``
     - out
     - 8
     - the lane carries a fetch exception instead of an instruction
   * - ``gm_ifu_dec_exc_cause``
     - out
     - 4
     - 1 for instruction access fault, 12 for instruction page fault
   * - ``gm_ifu_dec_exc_tval``
     - out
     - 64
     - faulting address

The 56-bit internal address is extended to 64 bits by the translation mode in effect. In Bare
mode (and in machine mode) it is zero-extended. Under Sv39 it is sign-extended from bit 38
and under Sv48 from bit 47. A resolved target or restart address that the block cannot fetch because it is
not canonical is kept whole. Every lane that predicts it (the corrected exit, also when a
refetch delivers that exit again) carries it whole in ``gm_ifu_dec_pred_target``, and the fault
lane that follows carries it whole as its PC. A sequential or fall-through address past the end
of the address space (a carry out of bit 38 under Sv39, of bit 47 under Sv48, or of bit 55 in
Bare and machine mode) is not wrapped. It is an address the block cannot fetch and is kept whole
as the full 64-bit value. It is the ``gm_ifu_dec_pred_target`` of the last instruction before it,
and the lane that follows is a fault lane with that address as PC and tval, with cause 12 under
Sv39 and Sv48 and cause 1 in Bare and machine mode. A direct jump or branch target is computed
over 64 bits in the same way, so in Bare and machine mode a target above 0xff_ffff_ffff_ffff
or below zero is the exit's ``gm_ifu_dec_pred_target`` in full and faults with cause 1. A 32-bit
instruction whose second half lies past the end faults with tval equal to the address past the
end. The top of the upper half (0xffff_ffff_ffff_fffc + 4) wraps to 0, as RISC-V computes it in
64 bits.

Every instruction of a block is delivered at most once per epoch, and the blocks of one
epoch are delivered in the order of their FTQ entries. The predicted exit of a block is the
only instruction with ``gm_ifu_dec_pred_taken`` set, and the first instruction of the next
delivered block (in the same epoch) is at its ``gm_ifu_dec_pred_target``. A block that falls
through continues at the address after its last instruction.

Fetch exceptions
^^^^^^^^^^^^^^^^

A fetch exception is delivered as a lane with ``gm_ifu_dec_exc`` set. It is the last valid
lane of its cycle, it carries the PC of the instruction that could not be fetched, and after
it the block delivers nothing until the next redirect. Its ``gm_ifu_dec_ftq_idx`` is the entry
of the block whose fetch faulted. Its ``gm_ifu_dec_offset`` is the offset of the instruction's
first halfword in that block, and 0 for an instruction that starts in the block before. Note that
this differs from the offset of a delivered instruction, which is that of its last halfword,
because a faulting fetch brings none of the instruction's bytes. A 32-bit instruction at the start
of a block whose line read fails is therefore reported at offset 0 and delivered at offset 1 once
it can be fetched. When the fetch of the instruction named by a refetch faults, the exception lane
has the entry and offset that the refetch named. A refetch that names the entry and offset of an
exception lane restarts fetch at its instruction.

.. list-table:: Fetch exceptions
   :header-rows: 1

   * - Condition
     - Cause
     - PC and tval
   * - Translation fault (page fault response, or an X, A or U check failing)
     - 12
     - PC of the instruction; tval equal to PC
   * - Walker access fault
     - 1
     - PC; tval equal to PC
   * - AXI response other than OKAY for the line
     - 1
     - PC of the first instruction of the block that needs the line, and tval equal to PC. When that
       instruction is a 32-bit instruction whose first half came from an earlier read (across a line
       end, or across a 32-byte block end when the line is read again after an eviction or flush),
       tval is PC + 2, the address of the part that the failed read had to supply
   * - Non-canonical address under Sv39 or Sv48 (bits 63 to 38, or 63 to 47, not all equal)
     - 12
     - the full 64-bit address as PC and as tval
   * - Address with a bit above 55 set in Bare mode or machine mode
     - 1
     - the full 64-bit address as PC and as tval
   * - 32-bit instruction straddling into a page whose translation faults
     - 12 or 1
     - PC of the instruction (the first page); tval is the start address of the second page

Resolve port
------------

The back end reports resolved control transfers and replays on two lanes. Lane 0 is older
than lane 1 when both are valid. Every conditional branch, indirect jump, indirect call and
return must be resolved once, and a mispredict or refetch may be reported for any instruction.
The back end must report a mispredict of an instruction that is not a control transfer as not
taken. A taken mispredict of such an instruction is outside these rules, and the block then
fetches the reported target.

.. list-table:: Resolve port (two lanes)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gm_ifu_res_valid``
     - 2
     - lane valid
   * - ``gm_ifu_res_ftq_idx``
     - 2 x W
     - FTQ entry of the instruction
   * - ``gm_ifu_res_offset``
     - 2 x 4
     - offset of the instruction in its block
   * - ``gm_ifu_res_slot``
     - 2
     - slot of the instruction, as delivered
   * - ``gm_ifu_res_kind``
     - 2 x 2
     - 0 resolved as predicted, 1 mispredict, 2 refetch
   * - ``gm_ifu_res_taken``
     - 2
     - resolved direction
   * - ``gm_ifu_res_target``
     - 2 x 64
     - resolved target when taken

A mispredict redirects fetch to the resolved outcome of the instruction. The instructions
of the block up to and including the mispredicted instruction stay delivered. If the
corrected block continues within the same block (a slot 0 branch that resolves not taken),
the rest of the block is delivered next, under the same FTQ index, and then the blocks that
follow it.

A refetch (a back-end flush that replays from an instruction) restarts fetch at the named
instruction. That instruction and everything after it in program order are delivered again
in a new epoch. The prediction side is not disturbed.

Commit port
-----------

The back end commits whole blocks in order, up to two per cycle, and the block never stalls
a commit. A block is committed when all of its delivered instructions have retired.

A block that starts at the last halfword of a line and holds only the first half of a
straddling instruction delivers nothing, because the instruction belongs to the next block.
When its own fetch faults, it delivers the exception lane of that instruction. Its entry must
still be committed, in order, before the next block. The back end sees it as
an FTQ index skipped between two consecutive blocks of one epoch, or between the block named
by a mispredict or serializing commit and the first block delivered after it.

.. list-table:: Commit port
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gm_ifu_cmt_valid``
     - 2
     - lane valid; lane 0 is older
   * - ``gm_ifu_cmt_ftq_idx``
     - 2 x W
     - FTQ entry committed
   * - ``gm_ifu_cmt_count``
     - 2 x 5
     - instructions retired from that block
   * - ``gm_ifu_ser_valid``
     - 1
     - a serializing instruction commits
   * - ``gm_ifu_ser_ftq_idx``
     - W
     - its FTQ entry
   * - ``gm_ifu_ser_offset``
     - 4
     - its offset in the block
   * - ``gm_ifu_ser_pc``
     - 64
     - restart address
   * - ``gm_ifu_ser_priv``
     - 2
     - privilege level from the restart on (0 U, 1 S, 3 M)
   * - ``gm_ifu_ser_satp_mode``
     - 4
     - satp MODE from the restart on (0 Bare, 8 Sv39, 9 Sv48)
   * - ``gm_ifu_ser_asid``
     - 16
     - satp ASID from the restart on
   * - ``gm_ifu_ser_cmd``
     - 2
     - 0 none, 1 ``fence.i``, 2 ``sfence.vma``
   * - ``gm_ifu_ser_sfence_addr_valid``
     - 1
     - ``sfence.vma`` names an address (rs1 is not x0)
   * - ``gm_ifu_ser_sfence_asid_valid``
     - 1
     - ``sfence.vma`` names an ASID (rs2 is not x0)
   * - ``gm_ifu_ser_sfence_addr``
     - 64
     - the address
   * - ``gm_ifu_ser_sfence_asid``
     - 16
     - the ASID

A serializing commit is sent for every instruction after which fetch must restart under a
possibly new mode: traps and returns from traps, ``fence.i``, ``sfence.vma``, writes to
``satp`` and any instruction after which software expects a register write to the block to
take effect. The entry it names is released by it and is not committed on the lanes. Entries
older than it are committed on the lanes in the same or an earlier cycle. The block squashes
everything younger than the serializing instruction, applies the pending configuration, the
new privilege, mode and ASID and the command, and restarts at ``gm_ifu_ser_pc``. The mode
change completes within 24 cycles of the cycle in which ``gm_ifu_ser_valid`` was high. It is
complete when the restart block is presented at F0, the first fetch stage, where the ITLB and
the cache tags are looked up, under the new mode and with every flush and invalidation of the
commit applied. A cache fill or page walk that the lookup of the restart block then needs
belongs to the fetch of that block and is not part of the mode change.

Order of redirects
------------------

Mispredicts, refetches, serializing commits and the block's own misfetch corrections are all
redirects. Each names an FTQ entry and an offset. A misfetch names the offset of the first
halfword of the block it corrects, so an instruction delivered from the same entry before that
block is older than the misfetch. Entry ages are counted from the oldest
uncommitted entry. When several redirects are presented in one cycle, the oldest one is
applied and the younger ones are dropped, because the older one squashes their instructions.
Two redirects naming the same instruction are ordered mispredict before refetch, and the back
end must present them in that lane order.

A serializing commit that meets an older redirect in the same cycle is dropped, and so are
its mode change and command. A serializing commit that meets a younger redirect is applied
and the younger redirect is dropped. The back end must not present a redirect for an entry
that is already committed or released.

A redirect presented in cycle r is applied in cycle r + 1. A mispredict, refetch or serializing
commit presented in r + 1 or later whose instruction is strictly younger than the oldest
instruction of the redirects applied since the decode port last took an instruction is dropped,
until the decode port has taken an instruction after the last of them. A misfetch applied
before the new epoch has delivered therefore leaves the point of the redirect before it in
place. Such a request can only name an instruction of the squashed path. A request for the
same instruction as the applied redirect, or an older one, is applied.

Every redirect starts a new epoch. Instructions delivered before a redirect from blocks older
than the redirect point stay valid. Instructions delivered after the redirect come from the
new epoch. After presenting a mispredict, a refetch or a serializing commit, the back end
discards delivered instructions that are younger than its redirect point until the first
instruction of the redirected stream arrives, because lanes on the decode port in cycle r + 1 of
a request presented in cycle r may still belong to the old epoch.

Return stack
------------

The return stack holds ``RAS_ENTRIES`` return addresses and a pointer. It is updated when a
block is predicted, not when it is delivered, so blocks that are squashed later have updated
it too. A block whose predicted exit is a call or an indirect call pushes the address after
that instruction. A block whose predicted exit is a return is predicted to the top entry and
pops it. The pointer wraps, so a push into a full stack overwrites the oldest entry.

The stack counts its entries up to ``RAS_ENTRIES``. It is filled once the count reaches
``RAS_ENTRIES``, on the predicted path or on one squashed later, because every entry then
holds an address. A filled stack predicts every return to its top entry, whatever the count,
and stays filled until it is cleared by reset, a flush or an owner change. A stack that has not filled
predicts a return only while its count is above zero, and a return that finds the count at
zero has no predicted target. A repair sets the count back with the pointer and leaves the
filled state as it is.

A mispredict, misfetch or serializing commit of block B repairs the stack. The pointer, the
top entry and the entry below the top are set back to their values from before B was
predicted, and B's corrected operation is then applied. Deeper entries are not repaired. An
entry that a squashed path reached by popping and then overwrote by a push keeps the squashed
value until a block predicted after the repair pushes into it. A return that pops down to such
an entry is predicted to the squashed value. For example, after a squashed path that pops four
entries and pushes one, the fourth entry from the old top (the top counted as the first) holds
the pushed address, and the fourth return after the repair can be mispredicted. A refetch
leaves the stack unchanged.

After a repair the pointer is always that of the corrected path. The top entry is that of the
corrected path too, unless an earlier squashed path overwrote it and no push has written it
since.

Loop predictor
--------------

The loop predictor learns conditional branches that close a loop with a fixed number of
iterations and predicts their exit. It has 32 entries in four ways of eight sets. Each entry
belongs to one conditional branch and holds a valid bit, an owner, a 12-bit tag, the direction
that continues the loop, a 12-bit trip count, a 2-bit confidence, a 2-bit age, a synced bit, a
12-bit speculative count and an 8-bit allocation number, so loops of up to 4,095 iterations are
predicted.

An entry is found by the branch's address A, the address of the branch's last halfword. A
block that holds the branch in slot s forms A from its start address and the slot's offset,
without a carry into the line address: A[55:6] is the block's line address and A[5:1] is the
sum of the block's start halfword and the offset, modulo 32. The set is A[3:1] XOR A[8:6] and
the tag is A[15:4] XOR A[27:16]. A branch therefore finds the same entry whichever block it is
fetched in and in whichever slot.

Lookup
^^^^^^

Every predicted block looks up each slot whose predicted decode information holds a
conditional branch. A slot hits an entry of its set that is valid and has its tag, and, with
PART_EN set, the current owner. A branch can have two entries after PART_EN is cleared, and
the slot then hits the lower way. When both slots of a block hit one entry, slot 0 keeps it and
slot 1 misses. With LP_EN clear nothing hits.

A hit overrides the conditional predictor for its slot when the entry's confidence is 3, the
entry is synced and its speculative count is below 4,095. The override predicts the exit, the
opposite of the continuing direction, when the speculative count plus one equals the trip count,
and the continuing direction otherwise. The block's exit is then chosen as usual from the
overridden directions.

Speculative counts
^^^^^^^^^^^^^^^^^^

A speculative count changes only for a block whose selection stands, that is a block that is
predicted and followed by its successor. The counts follow the decode information of the BTB
way that final selection takes for the block. For each slot that hit and that the block's predicted exit
reaches (slot 0 always, slot 1 unless slot 0 is predicted taken), the count of the entry is
incremented when the slot's predicted direction, after any override, is the continuing
direction, and set to zero otherwise. The count saturates at 4,095. A block that waits in final
selection keeps the outcome of its first lookup for its prediction and its record, because it
can be delivered before it advances. Its update then applies only to an entry that it hit in
that first lookup and still hits when it advances.

A mispredict, misfetch or serializing commit of block B sets every count back to its value
just after B's own update, and then corrects each slot of B that hit: the entry's count
becomes the count that B's lookup saw plus one (saturating) if the corrected path reaches the
slot in the continuing direction, zero if it reaches the slot in the other direction, and the
count that B's lookup saw if the corrected path no longer reaches the slot. A slot's branch is
the conditional branch at the offset its lookup used. After a misfetch it is found in whichever
slot of B's corrected decode information holds a conditional branch at that offset, and when
neither does, the branch counts as not reached. The corrected path reaches slot 0 always, and
slot 1 when it does not take slot 0. For a serializing commit the corrected path runs through B
up to the serializing instruction, so it reaches the branches before that instruction, each in
its resolved direction if the back end has resolved it and in its predicted direction
otherwise, and no branch after it. A correction is made only while the entry still holds the
allocation number that B's lookup saw and, with PART_EN set, the owner under which B was
predicted. A refetch changes no count.

A misfetch also counts the branches that B's lookup did not find. Each slot of B's corrected
decode information that holds a conditional branch at an offset that no hit slot of B used is
looked up as a lookup of a block would look it up, from B's start address and the corrected
offset, with the owner under which B was predicted and the entries as they stand after the set
back. An entry found in this way overrides the slot for the corrected block as a lookup would,
from the count that the set back gave it: when the entry's confidence is 3, it is synced and that
count is below 4,095, the slot takes the opposite of the continuing direction if the count plus
one equals the trip count and the continuing direction otherwise. The corrected exit of B
follows these directions and the recorded ones of B's other slots, and a slot that the back end
has already resolved keeps its resolved direction. The entry is then
corrected as a hit slot is, from the same count: plus one (saturating) if the corrected path
reaches the slot in the continuing direction, zero if it reaches it in the other direction, and
unchanged if it does not reach it.

The misfetch then rewrites the loop metadata of B's record slot by slot, and later corrections
and the training of B use it as they would use a lookup's. A slot of the corrected decode
information that holds a conditional branch takes the metadata of the hit slot of B whose
offset it holds, with the override bit cleared if that was the other slot. Failing that it takes
the entry found for it, with the count that the set back gave that entry as the count seen and
the override bit set if the entry overrode the slot. A hit slot of B whose branch neither
corrected slot holds keeps its metadata in its own slot if that slot got none from the two
rules before, and is dropped otherwise. Every other slot of the metadata has no hit. The
recorded direction of a slot that a found entry overrode becomes the override's direction.

A count set back in this way may belong to an entry that was allocated after B was predicted.
Such an entry is not yet synced, so the count does not reach a prediction.

The corrected block that follows B is predicted in the cycle that sets the counts back, so it
takes no override, whatever its entries hold. Its lookup still records the hits, and the count
it records for each entry it hits is the set-back and corrected count. Its own update, when it
is followed by its successor, applies to the set-back and corrected counts.

Training
^^^^^^^^

Every committed block trains the loop predictor in commit order, through the training queue,
with the owner it was predicted under. Training uses the block's decode information as
corrected by predecode. For each slot s that holds a conditional branch and was resolved, the
branch's own entry is the lowest way of its set that is valid and has its tag and, with PART_EN
set, the record's owner. The set is searched as it stands after the training of every older
record. The slot then takes the first of these cases that applies:

- When slot s hit at lookup, predecode finds the branch of slot s at the offset that the
  lookup used, and the entry still holds the allocation number from the lookup
  (and, with PART_EN set, the block's owner), the entry is trained. Let n be the count that the
  lookup saw. A branch that resolved in the continuing direction with n + 1 at or above the trip
  count clears the confidence of a synced entry. A branch that resolved in the other direction
  has run n + 1 iterations. An entry that is not synced becomes synced and learns nothing. A
  synced entry with n = 0 has seen the other direction twice in a row, so its continuing
  direction was taken from the wrong outcome at allocation: the entry turns, taking the resolved
  direction as its continuing direction, and its trip count, confidence and synced bit are
  cleared. Any other synced entry whose trip count equals n + 1 gains one confidence, up to 3,
  and the rest take n + 1 as their trip count with a confidence of zero. When n is 4,095 the
  confidence becomes zero and the trip count is kept. An entry whose confidence was 3 and is
  lowered by any of these rules takes age zero. Independently, when the override was used
  and predicted the resolved direction while the block's conditional predictor had predicted the
  other, the entry's age rises by one, up to 3.
- When the branch has its own entry but the first case does not apply, the branch ran in a
  block whose lookup did not count it (a block that waited in final selection and whose first
  lookup, which it keeps, missed the branch, or a misfetched block whose branch got its entry
  only after the misfetch or lost its metadata to another branch). The entry's count is then
  short of the path, so its synced bit is cleared and nothing else changes. The entry does not
  override until its next exit syncs it again, and it keeps its trip count and confidence.
- When the branch has no entry and was mispredicted (its resolved direction is not the one
  predicted for the slot at lookup, after any override), an entry is allocated for it. Only the
  first such slot of a block allocates. The new entry is the first way of the set that is
  invalid, then, with PART_EN set, the first way that belongs to another owner, then the first
  way of age zero. When no way qualifies, nothing is allocated and the age of every valid way
  of the set that is above zero falls by one, except in a confident way (confidence 3 and
  synced), which keeps its age. A new entry is valid, takes the block's owner and the branch's
  tag, continues in the direction opposite to the resolved one, and starts with a trip count and
  confidence of zero, age 3, not synced, a speculative count of zero and the next allocation
  number (a counter of allocations, modulo 256).

Training takes LP_EN as it stands when a record reaches the loop predictor. A record that
arrives while LP_EN is clear trains nothing and allocates nothing, and the record of a block
predicted while LP_EN was clear trains when it arrives after LP_EN is set again. FLUSH.LP and a
change of POLICY invalidate every entry, and training records from blocks committed before or with the
serializing commit that applies the flush are discarded for the loop predictor. The
LOOP_OVERRIDES and LOOP_WRONG registers count, over the committed blocks whose records reach the
loop predictor, the resolved slots that the override predicted and that predecode shows to hold a
conditional branch, and those of them whose resolved direction was the other one. A slot that a
misfetch correction gave to another kind of instruction is not counted. A record is counted in the cycle the loop predictor takes it from
the training queue, up to two slots a cycle. A read returns the count including the slots taken
in its own access cycle. A write, whatever its data, sets the count to the slots taken in its own
access cycle, so a slot is never lost at a clear. Both counts saturate at 0xFFFFFFFF.

Temporal instruction prefetcher
-------------------------------

The temporal prefetcher records the order in which instruction lines missed in L2 and, when a
line of a recorded sequence misses again, sends a hint on the hint port for each line that
followed it. It installs nothing in the cache and takes no miss status register (MSHR). The
lines it hints are fetched later by fetch or by the cache's own prefetcher, which then find
them in L2.

Lines are physical line addresses ``L`` (address bits 55:6). The owner of a trigger or a fill
is the owner in effect when its MSHR was allocated. With TPF_EN clear the prefetcher takes no
trigger, records nothing and pushes no hint.

Triggers and fills
^^^^^^^^^^^^^^^^^^

A trigger is every allocation of an MSHR for a cacheable read, made for a fetch or for the
cache's prefetcher. Each trigger issues exactly one burst with ``gm_ifu_ar_cache`` 0b1111, with
the MSHR number as its ID. Triggers are taken in the order of their allocation, at most one per
cycle. For an allocation in cycle a, ``gm_ifu_ar_valid`` of its burst is high in cycle a + 2 at
the latest while ``gm_ifu_ar_ready`` is high and no older burst waits. Bursts leave in allocation
order except that a fetch's burst may pass waiting prefetch bursts. Reads made while IC_EN is
clear are not triggers.

Each trigger is answered in its own cycle by the window check below. The MSHR keeps the answer
as its hinted bit. It also has a record-enable bit, set at allocation and cleared in every MSHR
in flight, and in one allocated in that cycle, when FLUSH.TPF is applied.

A fill is reported when a cacheable burst ends with OKAY on both beats and the MSHR was not
poisoned by ``fence.i`` or FLUSH.IC. It carries the line, the owner, the hinted bit, the
record-enable bit and the L2-miss bit (``gm_ifu_r_user`` bit 0 of the last beat). Fills are reported in the order
of their last beats, at most one per cycle. A reported fill is recorded when TPF_EN is set in
its cycle, its record-enable bit is set and its L2-miss bit or its hinted bit is set. Recorded
fills enter the record queue (four entries), which never overflows.

History and index
^^^^^^^^^^^^^^^^^

Recording appends the record (line and owner) to the history, a circular buffer of 2,048
records. The head ``h`` is the position, modulo 2,048, that the next record takes. It is zero
after reset, and a flush does not move it. Records leave the record queue in order, and each
one's position is the head when it leaves.

The index has 256 sets of 8 ways. A way holds a valid bit, a 15-bit tag, an owner and a history
position. The set of line ``L`` is ``L[7:0] XOR L[15:8]`` and its tag is ``L[22:8]``. Two lines
whose addresses differ only above bit 28 therefore share a set and a tag.

After a record of line ``L`` is appended at position ``p``, its set is updated. The way written
is the first of these:

1. the valid way whose tag is ``L``'s tag, whatever its owner;
2. the lowest-numbered invalid way;
3. the way whose record is oldest, that is the way with the largest age
   ``(p - 1 - q) mod 2048``, where ``q`` is the way's position, and the lowest-numbered of them
   on a tie.

The way becomes valid with ``L``'s tag, the record's owner and position ``p``. Index updates
are made in record order, and each update is complete before the next update or lookup reads
the set.

Window check and stream
^^^^^^^^^^^^^^^^^^^^^^^

There is one stream. It holds its next position, its end position, an ``ahead`` count and a
window of the lines it pushed most recently, at most 8. A trigger is in the window when its
line equals a window line.

A trigger is checked against the window as it stands at the start of its cycle. A trigger in
the window gets the hinted answer. Let ``k`` be the number of lines pushed after the newest
window line equal to the trigger's line, counting a line pushed in the trigger's own cycle.
``ahead`` becomes ``k``. Nothing else is done for it.

A trigger not in the window gets the not-hinted answer. It enters the trigger queue (four
entries) when the queue held fewer than four triggers at the start of the cycle, and otherwise
it is dropped and counted in TPF_TRIGGER_DROPS. Queued triggers are looked up in order. A
lookup reads the trigger line's set and hits a way that is valid, holds the line's tag and, with
PART_EN set, holds the current owner. On a hit at position ``q`` the stream restarts: the window
is cleared, ``ahead`` becomes 0, the end is latched as the head at the lookup, and the stream
reads position ``q`` first. The hint queue is kept. On a miss nothing changes. The lookup sees
every record of a fill reported up to the trigger's cycle, and records of fills reported after
it may or may not be seen.

The first record read after a restart is checked and never pushed. When its line is not the
trigger's line, or with PART_EN set its owner is not the current owner, the stream stops.
Otherwise it goes on with the next position. A record that is not the first is pushed into the
hint queue and the window, and ``ahead`` rises by one. The stream stops instead of pushing when
the position is its end, or, with PART_EN set, when the record's owner is not the current owner.
A stream pushes only while ``ahead`` is below 8 and the hint queue has room, and it pauses
otherwise. A record is read as it stands in the history when the stream reads it.

A stream therefore hints, in history order, the records after the trigger line's latest record
up to the record before the head at its lookup, at most 8 beyond the newest line fetch has
missed on within the window. A stopped stream keeps its window, so later triggers can still be
hinted, but it pushes nothing until a lookup restarts it.

The hint queue holds four lines and presents its oldest on the hint port. Lines leave it in the
order they were pushed. A hint is counted in TPF_HINTS when it is sent. A recorded fill with
its hinted bit set is counted in TPF_HINTED_FILLS.

Changes and reset
^^^^^^^^^^^^^^^^^

The changes below are applied with the serializing commit that applies the pending registers.
Each of them clears the stream, its window and the trigger queue, and clears the hint queue
except the hint that the port presents in cycle s + 2 of a serializing commit presented in s.
That hint stays until it is sent, so at most one hint from before a change is sent after it,
and none when the hint was sent in that cycle.

.. list-table:: Changes of the temporal prefetcher
   :header-rows: 1

   * - Change
     - Further effect
   * - FLUSH.TPF
     - Every index way becomes invalid, the record queue is emptied, an index update in progress
       is dropped, and the record-enable bit of every MSHR in flight is cleared. No record of a
       line requested before the flush is reachable after it.
   * - TPF_EN cleared
     - The record queue is emptied, an index update in progress is dropped, and no fill is
       recorded while TPF_EN is clear.
   * - Change of owner (privilege or CTX)
     - none
   * - Change of PART_EN
     - none

A change of POLICY and ``sfence.vma`` do not touch the temporal prefetcher. ``fence.i`` and
FLUSH.IC leave its index, history and stream as they are, but they poison the outstanding misses,
so the fills of those misses are not reported and their lines are not recorded. Reset clears
the valid bits of the index, the stream, every queue and the head, and ``gm_ifu_hint_valid`` is
low until the reset ends.

Timing
^^^^^^

The order of triggers, fills, records, lookups and hints is as above. Their cycles are not
fixed, except for the window check in the trigger's own cycle and the rules of the hint port.
A stream pushes at most one line per cycle. An appended record is in the index within 4 cycles
when no other record waits, and a flush or disable may drop a recorded fill reported within
10 cycles before it. For checking, the testbench may read the boundary of the prefetcher inside
``gm_ifu``: triggers (``gm_icache_tpf_trig_valid``, ``gm_icache_tpf_trig_line`` with the answer
``gm_tpf_trig_hit``), fills (``gm_icache_tpf_fill_valid`` and its fields), lookups that hit
(``gm_tpf_restart``) and pushes into the hint queue (``gm_tpf_push_valid``,
``gm_tpf_push_line``).

AXI4 read master
----------------

.. list-table:: AXI4 read master
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``gm_ifu_ar_valid``, ``gm_ifu_ar_ready``
     - out, in
     - 1
     - address handshake
   * - ``gm_ifu_ar_id``
     - out
     - 2
     - miss status register (MSHR) number
   * - ``gm_ifu_ar_addr``
     - out
     - 56
     - physical address of the critical 32-byte half of the line
   * - ``gm_ifu_ar_len``
     - out
     - 8
     - always 1 (two beats)
   * - ``gm_ifu_ar_size``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``gm_ifu_ar_burst``
     - out
     - 2
     - always WRAP
   * - ``gm_ifu_ar_prot``
     - out
     - 3
     - bit 2 set (instruction), bit 1 clear, bit 0 set for S and M mode
   * - ``gm_ifu_ar_cache``
     - out
     - 4
     - 0b1111 (write-back, read-allocate) for a cache fill, 0b0011 (normal non-cacheable) while IC_EN is clear
   * - ``gm_ifu_r_valid``, ``gm_ifu_r_ready``
     - in, out
     - 1
     - data handshake; ready is high outside reset
   * - ``gm_ifu_r_id``, ``gm_ifu_r_data``, ``gm_ifu_r_resp``, ``gm_ifu_r_last``
     - in
     - 2, 256, 2, 1
     - read data beat
   * - ``gm_ifu_r_user``
     - in
     - 1
     - bit 0 set: L2 had to fetch the line from beyond L2 (an L2 miss); the same on both beats

Each line miss issues one two-beat WRAP burst. At most four bursts are outstanding, one per
ID. Beats of different IDs may return in any order and interleaved. A response other than
OKAY on either beat makes the whole line an access fault for the fetch that needs it, and
the line is not installed. The block takes ``gm_ifu_r_user`` from the last beat of a burst.

L2 prefetch hint port
---------------------

The hint port sends the L2 the physical address of a line that the temporal prefetcher expects
fetch to miss on soon. A hint has no response, and the L2 may drop it.

.. list-table:: L2 prefetch hint port
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``gm_ifu_hint_valid``, ``gm_ifu_hint_ready``
     - out, in
     - 1
     - handshake; a hint is sent in a cycle with both high at the rising edge
   * - ``gm_ifu_hint_addr``
     - out
     - 56
     - physical line address, bits 5:0 zero

Once ``gm_ifu_hint_valid`` is high it stays high, with ``gm_ifu_hint_addr`` unchanged, until
the hint is sent. This holds across every flush, disable and owner change. Valid is low in
reset, and ready is ignored in reset.

Page-walker port
----------------

.. list-table:: Page-walker port
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``gm_ifu_ptw_req_valid``, ``gm_ifu_ptw_req_ready``
     - out, in
     - 1
     - request handshake
   * - ``gm_ifu_ptw_req_vpn``
     - out
     - 36
     - virtual page number (virtual address bits 47:12)
   * - ``gm_ifu_ptw_req_asid``
     - out
     - 16
     - ASID
   * - ``gm_ifu_ptw_req_mode``
     - out
     - 2
     - 1 Sv39, 2 Sv48
   * - ``gm_ifu_ptw_resp_valid``
     - in
     - 1
     - response (no handshake; the block always takes it)
   * - ``gm_ifu_ptw_resp_ppn``
     - in
     - 44
     - physical page number of the leaf
   * - ``gm_ifu_ptw_resp_level``
     - in
     - 2
     - leaf size: 0 4 KB, 1 2 MB, 2 1 GB, 3 512 GB
   * - ``gm_ifu_ptw_resp_perm``
     - in
     - 4
     - leaf bits {G, U, X, A}
   * - ``gm_ifu_ptw_resp_page_fault``
     - in
     - 1
     - the walk found no valid leaf
   * - ``gm_ifu_ptw_resp_access_fault``
     - in
     - 1
     - the walk hit a physical memory error

At most one walk is outstanding. A response always follows an accepted request, even after
a redirect, an ``sfence.vma`` or a mode change. The block then discards it and does not issue
the next request before it has arrived. Execute permission is checked by the block: X and A
must be set, U must be set in user mode and clear in supervisor mode. A 512 GB Sv48 leaf is
held as the 1 GB page that covers the address, and ``sfence.vma`` by address removes every
piece of it.

Configuration registers
-----------------------

The registers sit on an APB4 slave with 32-bit data and 12-bit addresses. They are accepted
without wait states (``gm_ifu_pready`` is high outside reset). An access to an offset not
listed sets ``gm_ifu_pslverr`` and reads zero. ``gm_ifu_pstrb`` is honoured per byte. Bits of
CTRL, CONTEXT and FLUSH that are not listed read as zero and ignore writes.

CTRL, CONTEXT and FLUSH are written into pending registers. They take effect together at the
next serializing commit that is applied, and not before, so software that changes them must
follow the write with a serializing instruction. A serializing commit presented in cycle s
applies the CTRL, CONTEXT and FLUSH writes whose access completes in cycle s or earlier, and
later writes stay pending. Reads in s and s + 1 return the values from before the commit, and
RECONFIGS counts it in cycle s + 1.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x000
     - CTRL
     - RW, pending
     - 0 BIM_EN, 1 TAGE_EN, 2 BTB_EN, 3 IJP_EN, 4 RAS_EN, 5 DIP_EN, 6 IC_EN, 7 PF_EN, 8 POLICY (0 bypass one not-taken branch, 1 no bypass), 9 PART_EN, 10 LP_EN, 11 TPF_EN
     - 0x0000_0CFF
   * - 0x004
     - CONTEXT
     - RW, pending
     - 3:0 CTX
     - 0
   * - 0x008
     - FLUSH
     - write 1 to set, pending
     - 0 BIM, 1 TAGE, 2 BTB, 3 IJP, 4 RAS, 5 DIP, 6 IC, 7 ITLB, 8 HIST, 9 LP, 10 TPF; reads return the pending bits
     - 0
   * - 0x00C
     - ACTIVE_CTRL
     - RO
     - CTRL in effect
     - 0x0000_0CFF
   * - 0x010
     - ACTIVE_MODE
     - RO
     - 3:0 CTX, 5:4 PRIV, 7:6 MODE (0 Bare, 1 Sv39, 2 Sv48) in effect
     - CTX 0, PRIV 3, MODE 0
   * - 0x014
     - STATUS
     - RO
     - 0 CHANGE_PENDING (pending CTRL or CONTEXT differ from the active ones, or a flush is pending)
     - 0
   * - 0x018
     - TRAIN_DROPS
     - RO, a write clears
     - training records dropped because the training queue was full (saturating)
     - 0
   * - 0x01C
     - RECONFIGS
     - RO, a write clears
     - serializing commits applied
     - 0
   * - 0x020
     - RECONF_CYCLES
     - RO
     - cycles from the last applied serializing commit to its restart block being accepted by the cache, counted from the cycle in which ``gm_ifu_ser_valid`` was high, so a restart block accepted in the next cycle reads 1
     - 0
   * - 0x024
     - MISFETCHES
     - RO, a write clears
     - misfetch corrections (saturating)
     - 0
   * - 0x028
     - PARAMS
     - RO
     - 3:0 log2 BTB_ENTRIES, 11:8 log2 FTQ_ENTRIES, 19:16 log2 RAS_ENTRIES, 27:24 IC_WAYS
     - by parameters
   * - 0x02C
     - ID
     - RO
     - 0x474D_4946
     - 0x474D_4946
   * - 0x030
     - LOOP_OVERRIDES
     - RO, a write clears
     - resolved conditional slots of committed blocks that the loop predictor's override predicted (saturating)
     - 0
   * - 0x034
     - LOOP_WRONG
     - RO, a write clears
     - of those, slots whose resolved direction was not the override's (saturating)
     - 0
   * - 0x038
     - TPF_HINTS
     - RO, a write clears
     - hints sent on the hint port (saturating)
     - 0
   * - 0x03C
     - TPF_HINTED_FILLS
     - RO, a write clears
     - fills recorded by the temporal prefetcher whose hinted bit was set (saturating)
     - 0
   * - 0x040
     - TPF_TRIGGER_DROPS
     - RO, a write clears
     - triggers dropped because the trigger queue was full (saturating)
     - 0

The owner of a predictor entry is the pair of privilege level and CTX. An entry belongs to the
owner in effect when the block that trains it commits. With PART_EN set, a
lookup hits only entries of the current owner, so no entry trained in one context or privilege
steers another. Training keeps this. A committed block trains with the owner it was
predicted under, even when the owner changes before its record is applied, and with PART_EN set
it updates only entries of that owner. It may replace an entry of another owner. A block released
by a serializing commit trains no predictor, not even from the branches before the serializing
instruction. When the owner changes at a serializing commit, the return stack and the
global history are cleared, whether or not PART_EN is set. ACTIVE_MODE.MODE reads 0 (Bare)
while PRIV is 3, because machine mode fetches untranslated. With RAS_EN clear, calls and
returns leave the return stack unchanged and a return has no predicted target. A disabled structure is neither read nor trained, and its lookups
miss. A change of POLICY also flushes the conditional predictor, the BTB, the decode tables and the loop predictor.
A flush clears the structure in one cycle. Training from blocks committed before or with the
serializing commit that applies a flush is discarded for the structures it flushes, and for BIM
and TAGE this includes the updates already in progress. With IC_EN clear every fetch reads the
line from L2 and nothing is installed. With PF_EN clear the prefetcher neither translates nor
probes, so every burst on the read channel is for a line that a fetch needs. Prefetch also stops
while IC_EN is clear.

Requests that meet
------------------

.. list-table:: Outcome where requests meet on one address or resource
   :header-rows: 1

   * - Case
     - Outcome
   * - Two resolve lanes in one cycle
     - Both are recorded. If both redirect, the older (lane order when they name the same block, else FTQ age) is applied and the other is dropped. When both lanes name the same instruction, lane 0 is applied, so the back end must present the mispredict in lane 0.
   * - Resolve redirect and serializing commit in one cycle
     - The older of the two is applied and the younger is dropped (see Order of redirects).
   * - Misfetch correction and back-end redirect in one cycle
     - The older is applied. A misfetch of a block younger than the back-end redirect point is dropped, and a back-end redirect younger than the misfetched block is dropped.
   * - ``fence.i`` with a miss to the same line outstanding
     - Every valid bit is cleared and every outstanding miss is poisoned. A poisoned fill installs nothing and delivers nothing. A fetch of that line after the ``fence.i`` waits for the poisoned burst to end and then reads the line again, so it sees memory as of after the ``fence.i``. FLUSH.IC poisons the outstanding misses in the same way.
   * - Fill write and fetch read on one cache bank
     - The fill write goes first and the fetch read waits a cycle. A fetch waiting for that line is served from the fill buffer.
   * - Training write and prediction read on one predictor RAM
     - Training uses a RAM bank that the prediction read leaves free. Training may take the prediction's cycle, and fetch block generation then waits, when the training queue is more than half full, when a table's own queue of training work is more than half full, or when a table's oldest training work has waited about 32 cycles, except in the five cycles after a redirect. Predictions never see a partly written row.
   * - ``sfence.vma`` or mode change with a walk outstanding
     - The response is discarded when it arrives, the fetch that needed it walks again under the new state, and no new walk is requested before the old response has arrived.
   * - Two misses to one set
     - They take different victim ways. No two outstanding misses share a set and way, and the victim way is invalid from the start of its miss until its fill ends.
   * - Two misses to one line
     - A line never has two MSHRs. While IC_EN is set and the first miss fills the cache, the second joins it and is served from its fill buffer, so one burst is issued. Otherwise (IC_EN clear, or the first miss is an uncached read) the second waits until the first retires and then issues its own read.
   * - Loop predictor training and a count update or correction on one entry in one cycle
     - Both apply. The lookup of a misfetch correction sees the entries as they stand before the training of its cycle. An allocation replaces the entry and its count is zero, whatever the update or correction would have written. Other training changes the trip count, confidence, age, synced bit and, when the entry turns, the continuing direction, and the count is the one the update or correction writes. A count update or correction compares with the continuing direction that the entry holds in its cycle, and a turn in the same cycle takes effect after it.
   * - Trigger in the cycle a change of the temporal prefetcher is applied
     - It is answered from the window as it stood before the change, and it is neither queued nor counted as dropped.
   * - Fill reported in the cycle FLUSH.TPF or the clearing of TPF_EN is applied
     - It is not recorded.
   * - Change of the temporal prefetcher while a hint is presented and ``gm_ifu_hint_ready`` is low
     - The presented hint stays until it is sent, and the hints behind it are dropped.
   * - Trigger lookup and the recording of the trigger's own line
     - The order is free for records of fills reported after the trigger. A lookup that sees the line's new record restarts the stream at it, and that stream has nothing to push.
   * - Commit and resolve naming one entry in one cycle
     - The order is free for the block's state: the resolve is recorded before the entry is released.

Fetch-block generation rate
---------------------------

On warm code whose control flow is fully predictable, the block accepts one fetch block per
cycle into the cache. A block that is accepted by the cache in cycle a, hits and needs no
misfetch correction presents its first instruction on the decode port in cycle a + 6 when
decode is ready and no earlier instruction waits. After a back-end redirect presented in cycle r, the corrected block is
to be accepted by the cache in cycle r + 1, and the next four blocks are to follow with at most
one bubble, so the fifth block is accepted in r + 6 at the latest. The restart itself spends no cycle of
that bubble for a mispredict that leaves no rest of its block and for a serializing commit
without a command or a change of mode: the block after the corrected block is offered to the
cache in r + 2. After the rest of a block, a misfetch, a redirect of a block that is still in
final selection, or any other serializing commit, the block
after the corrected block is offered in r + 3. The corrected block is the
resolved target of a taken mispredict, the rest of the block or the instruction after a
not-taken mispredict, the named instruction of a refetch, or the restart address of a
serializing commit. The rule applies to every mispredict and refetch, and to a serializing
commit that carries no command and changes neither privilege, satp, ASID nor a pending
register, when the tables are warm, the cache accepts the block, the target is canonical and the
FTQ entry of the corrected block is free. When that entry is still the uncommitted head, the
corrected block is accepted after the head is released. A serializing commit with ``fence.i``,
``sfence.vma`` or a change of mode applies its invalidation before the restart block is looked
up, within the 24 cycles given above. The measured figures are given in the README with the
target that measured them.
