Prediction and training
=======================

This note defines what the unit predicts for every block and what it writes into its tables. It is exact enough to write the reference model from, and it does not depend on the pipeline's timing except where the observation points of the interface specification say so. Bit ranges are inclusive. ``pc[a:b]`` is a field of a 39-bit address. ``+`` on addresses wraps at 2^39.

Pipeline
--------

Prediction runs in three stages. A stage that disagrees with the one before it squashes the younger stages and restarts S0 in the next cycle. The bubbles that this costs, and their bounds, are defined in the interface note (Bubbles).

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - S0
     - PC register, micro-BTB lookup, next PC, speculative state update from the micro-BTB's view, early-table read addresses
   * - S1
     - BTB tag compare and slot selection, bimodal directions and the S1 direction table, indirect base and tagged targets, return-stack top, corrector partial sums, late-table read addresses
   * - S2
     - tagged TAGE compare, provider and alternate, corrector final sum and override, FTQ write

Early tables (BTB, bimodal, corrector, the indirect base and tagged tables, and the S1 direction table) are read for every block when S0 fires, except during a sweep of the BTB or bimodal group (S1 and S2 predictions). The tagged TAGE tables are the only late tables. They are read when S1 fires, and only when a conditional branch of S1's BTB result lies at or after the start offset. A group that is swept or parked (``group_closed``) is read by no stage.

A stage fires when the next stage can take its block. S2 fires when the FTQ has room. S0 does not fire in a cycle in which a forced write takes one of its early banks, and S1 does not fire in a cycle in which a forced write takes a late bank that its block needs. A stalled stage keeps the data it read.

Two predictions of one block differ when their taken flag, taken slot, end offset, target or speculative-state operation (below) differ. The writes into the IMLI j-1 vector are left out of this comparison, because S0 never knows them (see below). S1 compares its prediction with S0's when S1 fires, and S2 compares with S1's when S2 fires. A back-end mispredict overrides everything in the pipeline and restarts S0 at the resolved target in the next cycle.

Block formation
---------------

The window of a block is ``pc[38:5]`` and its start offset is ``pc[4:1]``. The address of the instruction at offset o is ``slot_pc = {pc[38:5], o, 0}``. The instruction after a slot starts at ``slot_pc + 2`` for a compressed instruction and ``slot_pc + 4`` otherwise.

Given up to two slots, each with a direction, a stage forms its block as follows.

1. The taken slot is the first valid slot that is not a conditional branch or whose direction is taken.
2. With a taken slot, the block ends at that slot's offset and its target is the slot's target.
3. Without one, a cut block ends at slot 1 and continues at the instruction after slot 1. The cut flag of a block is set only in this case.
4. Otherwise the block ends at offset 15 and continues at the next window, ``{pc[38:5] + 1, 5'b0}``.

Speculative-state operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each block applies one operation to the speculative state:

* ``taken``, with the branch address ``br_pc`` and the target, when the block ends in a taken branch;
* ``call`` for ``BR_CALL`` and ``BR_INDCALL``, and ``ret`` for ``BR_RET``, of the taken branch, with the return address of the instruction after it;
* ``imli_clear`` when a conditional slot up to the end of the block is predicted not taken and is backward (its target lies below its address, compared as unsigned numbers);
* ``imli_inc`` when the taken branch is a backward conditional branch;
* a write of ``oh_j`` into the IMLI j-1 vector at ``{pc[5], off[3:1]}`` for every conditional slot up to the end of the block, slot 1 after slot 0 (direction note, "IMLI state").

S0 forms the operation from the micro-BTB's view, which holds no vector writes. A block that S1 passes on without a disagreement therefore applies its vector writes in the cycle in which S1 fires: they are written into the vector before the operation of the block that S0 fires in the same cycle, and that block's snapshot includes them. The vector writes of a block depend only on its slots and its end offset, so they cannot differ between S1 and S2 unless the end offset differs too.

Main BTB
--------

The BTB has 1,024 sets of 4 ways, in two banks by set parity. While the L2's activity window is open, the L2 ways of the block's set are further candidates of the slot rule below (L2 BTB).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - set
     - ``pc[14:5] ^ pc[24:15]``
   * - bank, row
     - ``set[0]``, ``set[9:1]``
   * - tag
     - ``pc[22:15] ^ pc[32:25] ^ {2'b0, pc[38:33]}``
   * - entry
     - tag 8, privilege 2, ASID hash 4, offset 4, type 3 (``BR_NONE`` marks an invalid way), compressed 1, target
   * - target field
     - ways 0 and 1 keep ``target[12:1]``, ways 2 and 3 keep ``target[20:1]``
   * - ASID hash
     - XOR of the four nibbles of the ASID

The tag folds in the bits ``pc[22:15]`` that the set folds away, so set and tag together name exactly one window of any aligned 8 MiB region. Two windows can then share set and tag only when they lie in different aligned 8 MiB regions, which can be fewer than 8 MiB apart.

A way hits a block when it is valid and its tag, privilege and ASID hash equal the block's. Only hits at or after the start offset are candidates. When two candidates have the same offset, the higher way is used and the other is ignored. Slot 0 is the candidate with the lowest offset and slot 1 the next. The block is cut when a candidate with a third, higher offset exists.

The target of a way with a ``k``-bit field ``T`` (k is 12 or 20) is rebuilt from the branch address ``b``::

    d      = (T - b[k:1]) mod 2^k          # halfwords
    target = b + 2 * sign_extend_k(d)

A target fits a short way when ``(target - b) / 2`` lies in [-2048, 2047]. Every target fits a long way. Every conditional branch fits a short way, and every direct jump is rebuilt exactly from a long way because its displacement lies in [-2^19, 2^19 - 1]. A farther indirect target keeps its low 20 bits only and is rebuilt wrongly until the indirect predictor provides it.

Bimodal table
-------------

The bimodal table has 8,192 entries in 512 rows of 16, one entry per halfword of the window, in two banks by row parity. Four entries (a lane) share one hysteresis bit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - row
     - ``pc[13:5] ^ pc[22:14]``
   * - bank, row in bank
     - ``row[0]``, ``row[8:1]``
   * - lane, entry
     - ``off[3:2]``, ``off[1:0]``
   * - lane bits
     - bit 4 hysteresis, bits 3:0 the prediction bits of entries 3 to 0
   * - counter
     - ``{prediction, hysteresis}``, 0 to 3. The direction is the prediction bit
   * - initial lane
     - ``5'b10000`` (weakly not taken)

Training moves the counter of an entry up on taken and down on not taken, saturating at 3 and 0. It writes the entry's prediction bit and the lane's hysteresis bit.

Micro-BTB
---------

The micro-BTB holds 32 blocks, fully associative. An entry keeps the start PC (bits 38:1), privilege, ASID hash, taken slot, end offset, branch type, compressed flag, full target, the ``imli_clear`` and ``imli_inc`` bits of the block's operation, a 2-bit direction counter and a used bit. An entry matches a lookup when it is valid and its PC, privilege and ASID hash equal the lookup's.

S0 looks up its PC with the current privilege and ASID hash.

* A matching entry with counter 2 or 3 is a hit. It predicts a taken block as stored, except that a return takes the return address of the return stack.
* A hit whose stored branch type is ``BR_COND`` is vetoed when the S1 direction table's veto read for the same block in the same cycle (S1 direction table) hits on a stable entry while the TAGE group is open, and the entry holds the direction bit of the hit's taken slot clear. A vetoed hit is not a hit, either for S1's keep rule or for the bubble bounds (interface note, Bubbles), and it predicts as a matching entry with counter 0 or 1 does (next bullet). The table follows S2's recent final directions under the block's path and IMLI count, so S0 no longer sends a block taken that S2 has recently called not taken in the same context.
* A matching entry with counter 0 or 1 predicts a block that ends at offset 15 and falls through. Its operation holds ``imli_clear`` when the entry's ``imli_inc`` or ``imli_clear`` bit is set, because the stored backward branch is then predicted not taken, and nothing else.
* A miss predicts a block that ends at offset 15 and falls through, with no operation.

The micro-BTB is trained from every block written to the FTQ. The training request is registered, and in the next cycle it is looked up by PC and context against the entries as they are in that cycle, whatever their counters. The write lands at the end of that cycle, so S0 sees it two cycles after its block left S2.

* When the block is taken and an entry matches, the entry takes the block's fields and its counter becomes ``max(counter + 1, 2)``, saturating at 3. A taken block therefore always leaves its entry predicting taken.
* When the block is taken and no entry matches, a new entry is written with counter 2. It goes to the lowest invalid entry or, with none invalid, to the lowest entry whose used bit is clear.
* When the block is not taken and an entry matches, its counter goes down by one, saturating at 0. The entry stays valid.
* A not-taken block without a matching entry changes nothing.

A training that matches or writes an entry sets the entry's used bit. When that would leave all 32 used bits set, every other used bit is cleared in the same cycle. An entry that is invalidated loses its used bit too, so with an invalid entry present the used bits can never all be set.

Reset clears every entry. In every cycle of a sweep of the BTB group the micro-BTB clears every entry, or for a flush by ASID the entries with the operand's hash, and a training that lands in such a cycle is dropped (for a flush by ASID, only one whose context has that hash). In a cycle of a flush by ASID, a training of another hash is applied first, against the entries as they were at the start of the cycle and with its reset of the used bits, and the clear then removes the entries that hold the operand's hash with their used bits. A block filled into an entry that held the operand's hash therefore stays. The micro-BTB only affects bubbles and never the block written to the FTQ.

S1 direction table
------------------

The S1 direction table lets S1 follow the final directions that S2 gave the same block under the same recent path and loop iteration. It has 1,024 entries of flops, direct mapped, each with a valid bit, an 8-bit tag, two direction bits, one for each slot of the block as the BTB gave them, and a stable bit. S0 reads it for the veto of a micro-BTB hit (Micro-BTB), and S1 for its directions.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - index
     - ``s1_dir_index``: ``pc[14:5] ^ {pc[4:1], pc[4:1], pc[2:1]} ^ path[9:0] ^ {path[12:10], path[19:13]} ^ {imli[3:0], imli[7:4], 2'b0}``
   * - tag
     - ``s1_dir_tag``: ``pc[20:13] ^ {pc[4:1], 4'b0}``

``pc`` is the block's start PC, and ``path`` and ``imli`` are the path history and the IMLI counter of its snapshot, the state before its own operation. The IMLI counter keeps the iterations of a short inner loop apart even where the taken-branch pattern repeats within the path bits, and the older half of the path is rotated so that it does not cancel the newer half. The table is read with the early tables, in every cycle in which S0 fires. A read hits when the entry is valid and its tag equals the block's, and a stalled S1 keeps what it read. S0 reads the entry twice. The S1 read is indexed with S0's state, as every early table is, and S1 registers its result. The veto read of the micro-BTB (Micro-BTB) is indexed with the registered state and gives no hit in the cycle that follows a back-end redirect, because in that cycle the state is still being repaired and the repair must stay off S0's next-PC path. In every other cycle the two reads give the same result.

Every block written to the FTQ writes the entry at its own index with valid set, its tag, and direction bit s set when the block is taken at slot s (both clear for a block that is not taken). The stable bit is set when the write finds the entry valid with the same tag and the same direction bits, and cleared otherwise, so only a direction that S2 gave twice in a row in one context can veto a micro-BTB hit. A one-off exit of a loop whose trip count changes from run to run therefore does not veto the next run's hit. The write is registered like the micro-BTB's training, so a block written to the FTQ in cycle w is seen by reads in cycle w + 2 and later, and a read in cycle w + 1 sees the entry as it was before. Reset clears every valid bit. So does every cycle of a sweep of the BTB group, a flush by ASID included, and a registered write that would land in such a cycle is dropped.

S1 and S2 predictions
---------------------

S1 takes its slots from the BTB and a direction for each conditional slot, by the first rule that applies:

1. When the micro-BTB hit and the BTB holds a slot at the micro-BTB's end offset with the same type and with an S1 target (the target after the return-stack and indirect replacements below) equal to the micro-BTB's, the conditional slots up to that offset take the micro-BTB's directions (taken at its end offset, not taken before it). A correct micro-BTB hit is therefore never overturned in S1.
2. When the block reads the tagged TAGE tables (``late_rd``) and the S1 direction table hits, the slot takes the table's direction bit for its slot number. A block that reads no tagged table gets its S2 direction from the bimodal table, so the rule does not apply to it.
3. Otherwise the slot takes the bimodal direction.

Targets come from the BTB, for returns from the return stack, and for an indirect slot from the tagged indirect provider or, without one, from the indirect base table when it hits (target note).

S2 uses the same slots and targets. A conditional slot takes the final direction of the direction predictor, the TAGE direction corrected by the statistical corrector for a slot that uses it (direction note), the TAGE direction for another slot of a block that read the tagged tables, and the bimodal direction otherwise. S2 never changes a target that S1 gave a slot.

The block that S2 writes to the FTQ is the prediction. While the BTB or bimodal group is swept, S0 issues no early read (``early_rd``), and S1 sees no BTB way as valid. The bimodal table has a read of its own (``bim_rd``), which S0 issues whenever it fires and the bimodal group is open, so a block predicted during a sweep of the BTB group alone (fence.i, flush by ASID) saves the bimodal row as it stands, and its training leaves the other lanes of the row as they were trained. While the bimodal group is swept, S1 sees every bimodal lane at its initial value. While the TAGE group is swept, no block reads the tagged tables.

Speculative state
-----------------

Global history
~~~~~~~~~~~~~~

The global history is a ring of 1,024 bits with a pointer ``p`` to the next free bit. A taken operation writes two bits ``{b1, b0} = ghist_bits(br_pc, target)`` as ``ring[p] = b0`` and ``ring[p+1] = b1``, then advances ``p`` by 2, modulo 1,024. The bits mix the branch address with the target::

    b0 = br_pc[1] ^ br_pc[3] ^ br_pc[5] ^ target[2] ^ target[4]
    b1 = br_pc[2] ^ br_pc[4] ^ br_pc[6] ^ target[3] ^ target[5]

The bit of age a is ``ring[p - 1 - a]``, so after an insertion ``b1`` has age 0 and ``b0`` age 1. Blocks without a taken branch leave the history alone.

Path history
~~~~~~~~~~~~

The path history is 32 bits. A taken operation shifts it left by two and brings in ``br_pc[2:1] ^ br_pc[4:3]``, as ``path_next`` of ``bkw_pkg`` does.

Folded histories
~~~~~~~~~~~~~~~~

Each tagged TAGE table and each tagged indirect table has an index fold and two tag folds, and each global corrector table an index fold. A fold of width W over a history length L is::

    fold = XOR over a in [0, L) of ring_bit(age a) << (a mod W)

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - table
     - history lengths
     - fold widths (index, tag 0, tag 1)
   * - TAGE 1 to 8
     - 4, 8, 17, 35, 73, 150, 310, 640
     - 10, tag width, tag width - 1. Tag widths 7, 7, 8, 8, 9, 9, 10, 10
   * - indirect 1 to 4
     - 8, 16, 32, 64
     - 6, 9, 8
   * - corrector global 1 to 4
     - 6, 12, 24, 48
     - 8

The folds are kept in registers and updated per inserted bit, oldest first: shift left by one with the bit leaving at position W brought back to position 0, XOR the new bit into position 0, and XOR the bit that reaches age L into position ``L mod W``. The two bits that leave with an insertion at pointer ``p`` are ``ring[p - L]`` (with ``b0``) and ``ring[p - L + 1]`` (with ``b1``). S0 reads them from the registered pointer, and each FTQ entry keeps the leaving bits of its own insertion, so a restore never reads the ring.

IMLI counter
~~~~~~~~~~~~

The IMLI counter is 8 bits. An operation applies ``imli_clear`` first (the counter becomes 0) and then ``imli_inc`` (add one, saturating at 255).

The IMLI j-1 vector is 16 bits. An operation writes its vector bits in slot order, so a later write to the same bit wins.

Repair
~~~~~~

Every stage keeps a snapshot of the speculative state as it was before its block's operation. S1 and S2 repair by applying their own operation to the snapshot. A back-end mispredict repairs from the FTQ entry's checkpoint and the operation of the resolved instruction, formed from:

* ``imli_clear`` when a conditional slot of the entry before the resolved offset is backward, or when the resolved instruction is a not-taken backward conditional branch (a not-taken branch is backward when its conditional BTB slot's target lies below it);
* ``taken``, ``call``, ``ret`` and ``imli_inc`` from the resolved branch, with ``br_pc`` at the resolved offset and the resolved target;
* vector writes of ``oh_j`` (as the entry keeps it) for every conditional slot of the entry before the resolved offset, and for the slot at the resolved offset when the resolved instruction is a conditional branch.

A ``BR_NONE`` redirect has no taken branch. In the cycle of the redirect each resolve port's checkpoint, leaving bits and operation are registered with the winner. In the next cycle the history manager applies the repair and then S0's own operation on top of it, so S0 starts from the repaired state without the checkpoint multiplexers in the resolve cycle. The reset state is all zero: ring, pointer, path, folds, IMLI counter and j-1 vector.

FTQ
---

The FTQ has four pointers, each an index of 0 to 47 with a wrap bit: allocate (S2 writes), issue (fetch port), commit and train. An entry is live from its allocation to its commit. The position of a live entry is its distance from the commit pointer. S2 stalls while 48 entries lie between the train and the allocate pointer.

An entry holds the block as S2 predicted it, the context of the block, the metadata read at prediction (kept current with later table writes, as Training describes), the checkpoint of the speculative state before the block's operation with the leaving bits of its insertion, and the outcomes recorded from resolves:

* one outcome per slot (taken and target), and a mispredict flag per slot;
* one extra outcome for a branch that the BTB did not know (offset, type, compressed, taken, target);
* a truncated flag and a trap flag.

A mispredict resolve at a slot of the same branch type records the slot's outcome. At any other offset, or at a slot of another type (an aliased BTB entry), it records the extra outcome, so training uses the resolved type. A ``BR_NONE`` redirect records no outcome and sets the trap and truncated flags, at a slot offset too. A later truncation by a branch clears the trap flag. A plain resolve at the end offset of an entry truncated by a branch is recorded, because that instruction is inside the entry. Truncation sets the end offset, the taken flag and the target of the entry's block to those of the resolve. The entry's final taken branch is the resolve that truncated it, when taken, or else the predicted taken slot with its recorded outcome, as defined below.

The final taken branch (``find_final_branch``) is found by the end offset ``e`` rather than by the taken slot, because a truncation at slot 0 moves the end of the block but can leave the taken slot as predicted.

* Slot s hits when it is valid at offset ``e`` and its recorded outcome is valid and taken. The extra outcome hits when it is valid, taken and at offset ``e``.
* The entry has a final taken branch (``found``) when it is not trapped, its block is taken and the extra outcome or a slot hits.
* The extra outcome wins over a slot, and slot 1 wins over slot 0. A winning slot gives its number, the type, compressed flag and way of the block's slot and its recorded target.
* Otherwise, also when nothing hits, the fields hold the type, compressed flag and target of the extra outcome, with slot number and way 0.

Training
--------

The train pointer follows the commit pointer. In each cycle at most one committed entry is trained. Its training rules form at most one write per table, each write covering one row with lane enables, and only writes that change the row are kept, except for the in-place updates listed at the end of this section, which training cannot compare with the row. An entry that keeps no write is dropped. Otherwise its writes form one record in the 16-entry training queue.

Training starts from the values that the entry saved at prediction, which the FTQ keeps current. Every table write that lands after the read that gave a saved value replaces that value. A read in cycle r sees the writes of earlier cycles, so the writes of cycle r and later count (the early read for the BTB, the bimodal read for the bimodal table, the late read for the tagged tables). This holds from the read until the entry trains, for blocks in S1 and S2 as well as in the FTQ. The writes are those on ``btb_wr``, ``bim_wr`` and ``tage_wr``, and a write replaces saved values as follows:

* A BTB write to the set of the entry's block acts on every way w that it writes. It gives way w the written valid flag and offset, and a hit flag that compares the written tag, privilege and ASID hash with the block's. A main slot of way w (not an L2 slot) takes the written compressed flag and target field (target bits 12:1 in ways 0 and 1, bits 20:1 in ways 2 and 3) when the written entry hits the block at the slot's offset with the slot's type. Otherwise the slot keeps its fields.
* A bimodal write to the row of the entry's block replaces every lane that it enables.
* A write of tagged table t at the entry's row index for table t acts on each slot s whose low column it enables, for an entry that read the tagged tables. It replaces the useful bit of lane s in table t, and the provider or alternate counter of slot s when that is table t. High columns are not applied.

A sweep is not a write. A block written to the FTQ in or after the first cycle of a sweep of a table takes none of that table's writes from before the sweep. An entry written before the sweep takes the writes that land after it.

Then, where a record in the queue writes the same table row (for the BTB, the same set and a written way, for lane tables the same lane), the newest such record's value replaces the value. Records stay in the queue after their writes land, until a new record needs their place, so the queue always holds the 16 newest records since the last sweep of the table. Training stalls in cycle c while a write is still waiting from one of the 14th to 16th newest records formed before cycle c-2. With the bound of eight cycles below this cannot happen.

Training thus sees every earlier write to the values that an entry saves, whether the write has landed or is still queued. The corrector and the IMLI outcome history are outside this scheme: training reads the corrector's counters from the tables themselves and writes both in the rule stage (direction note, "Statistical corrector"). Where the entry saved nothing it does not see the current contents of a table:

* The BTB rule knows the type, compressed flag and target of a way only through a main slot of that way or a queued record. It keeps an in-place update of any other way even when the update changes nothing.
* The TAGE rule knows a counter only for the slot's provider and alternate or through a queued record. It finds the provider or alternate gone only through a queued record, and a landed write with another tag replaces the saved counter like any other.
* Where the alternate is the bimodal table, TAGE training takes its direction from the saved row as ``train_entry`` shows it, so a write that lands in the cycle before the entry is first offered for training, or later, is not seen there, and queued records are not applied.

Branches trained
~~~~~~~~~~~~~~~~

A branch of an entry is trained when it has a recorded outcome and lies at or before the end offset, or before the trap offset of a trapped entry.

BTB training rule
~~~~~~~~~~~~~~~~~

An entry forms at most one BTB record, a row write of the block's set with a lane per way (``bkw_btb_wr_t``). It places the entry's final taken branch ``b`` first and then moves its L2 slots (L2 BTB, Moves). An entry marked ``meta.btb.swept`` (Sweeps) forms no BTB record. Not-taken branches never allocate, except for the moves of not-taken L2 slots. An entry that forms no BTB record gives the L2 no victim.

The final taken branch trains the BTB when it is found and the entry is not trapped:

1. When ``b`` is a main slot held in way w and way w still holds it (after replacement by queued records), the way is updated in place with ``b``'s type, compressed flag and target, if the target fits the way.
2. Otherwise, a way that hits the block at ``b``'s offset, at any offset of the window, is updated in place if the target fits it, the highest such way when several hit. An L2 slot is held in no way, so it starts here.
3. Otherwise ``b`` is filled into a new way. The allowed ways are all four when the target fits a short way and ways 2 and 3 otherwise. The lowest invalid allowed way is used. With none invalid, the branch's offset ``off`` in the window gives ``r = off[1:0] ^ off[3:2]``, and way r (short fit) or way ``{1, r[0]}`` (long only) is replaced. A branch therefore always replaces the same way of a full set, whatever was filled before it.

Then every L2 slot s of the entry that is moved and is not the final taken branch is placed, slot 0 before slot 1. Its entry holds the slot's type and compressed flag and its predicted target (the slot's rebuilt target, since a not-taken branch records no target of its own). Among the ways that the record has not used yet, it takes

* a way that hits the block at the slot's offset, if the target fits it (the highest such way), else
* the lowest invalid allowed way, else
* its own replacement way, way r or ``{1, r[0]}`` as in rule 3 with the slot's offset,

and is skipped when none of these is left. A placement that is dropped because it changes nothing still takes its way, so a later move never replaces a branch that the record found in place. Two placements of one record therefore never use the same way.

Every way of the record takes the tag of the block's start PC and the privilege and ASID hash stored with the entry, never the current ones. A short way stores ``target[12:1]``, a long way ``target[20:1]``. A placement by rule 3 or by a slot's own replacement way sets ``replace`` for the way when it was valid, and its old entry becomes a victim (L2 BTB, Victims). ``move`` is set for every way that takes an L2 slot, the final taken branch included. A placement in place (rule 1, rule 2 or a hitting way) is kept only if it changes the way, and a placement into a way whose content training does not know is always kept. Where a fill leaves a stale short way at the same offset, the higher way shadows it.

Bimodal training rule
~~~~~~~~~~~~~~~~~~~~~

Every trained conditional branch of the entry updates its bimodal entry while the bimodal table is the provider. That is every conditional branch until the tagged tables are built. Branches are applied in offset order to the entry's row, so two branches of one lane see each other's hysteresis update. Lanes that change are written.

Update engine
-------------

Each table is split into two single-port banks. In each cycle the engine writes, per table, the oldest record that still has a write for that table. The write may use a bank only when the prediction stage that reads the table (S0 for early tables, S1 for late tables) does not hold a block that reads that bank in this cycle. A write to a late table that has waited eight cycles takes its bank anyway, and the stage stalls for that cycle. A write to an early table does so after six cycles.

A record counts as formed in the cycle in which training accepts its entry. A record formed in cycle e can be written from cycle e+2. Every write lands in cycle e+8 at the latest. Writes to one table land in record order.

The first block after a back-end redirect must issue in the next cycle. We steer the early writes (BTB and bimodal) by three kinds of cycle:

* In a cycle with a back-end redirect, S0's block is discarded, so the oldest early write of each table is forced whatever its age. S0 stalls when the write meets its bank, which costs nothing.
* From the cycle after a redirect up to and including the cycle in which S0 fires a block (restart cycles), an early write takes S0's bank only once it has waited eight cycles. A new redirect in that span makes the cycle a redirect cycle and restarts the span.
* In every other cycle an early write is forced after six cycles, as above.

S1 holds no block in the cycle after a back-end redirect, so the late tables need no such rule. A forced late write can still hold the first block in S1 one cycle later, which delays its FTQ write but not its issue.

While training forms an early record for S0's bank in every cycle and S0 keeps reading that bank, the backlog of that bank falls one cycle further behind at each restart, whatever the spacing of the redirects, because a restart cycle lands none of its writes below their bound while all of them age. Its writes land six cycles after they are formed before the first restart, seven after it and eight after the second. The third restart within one unbroken backlog then meets a write at its bound, which wins, and the restart is late. Later restarts within the same backlog meet such a write as well. Redirects in consecutive cycles count as one restart, because the restart cycle comes only after the last of them. While S0 holds the restart block, the early writes of both tables in its bank wait for their bound, so the BTB and bimodal records form one backlog here, and the late cycles of one table age the other's pending writes. The cycle in which a late restart fires costs the backlog a cycle too. The backlog gains a cycle back only when training formed no early record for that bank in some cycle and a later cycle lands a write.

A late restart waits one cycle for each cycle of an unbroken run of early records for the restart bank, formed from seven cycles before the redirect on. The wait ends in the first cycle in which the oldest write of neither early table is a write at its bound for the restart bank, for example when a write of the other bank comes first, and the engine sets no shorter limit. After a redirect, training accepts only the entries up to and including the redirected one. That entry was written at least one cycle before the redirect and shared the FTQ's 48 entries with every entry accepted since, so at most 47 entries are accepted from the redirect on. A restart can therefore be late by up to 54 cycles, 7 for the records formed before the redirect and 47 for those formed from it on, and by up to 53 when the redirected entry had been offered at the fetch port before its resolve. The smallest case has redirects in cycles t, t+g1 and t+g1+g2, each gap two or more, and g1+g2 records formed in consecutive cycles from t-6 on. The third restart is then one cycle late. This is a known miss (results note, Known issues).

Training takes two stages. In the cycle of acceptance the forwarding stage finds, for every row that the entry trains, the newest queued record that writes it. In the next cycle the rule stage applies the rules and places the record at the head of the queue. The record of the previous entry is not in the queue yet when the forwarding stage looks, so the stage compares only its row indices, and the rule stage takes its values once it has entered. The training state moves in the rule stage, and S2 sees the use-alternate counter with the entry in the rule stage already applied, so the stages change no result.

Sweeps
~~~~~~

After reset, and for maintenance, a sweep writes every row of each table concerned to its initial state, one row per bank per cycle, in 512 cycles. During a sweep the swept tables give no prediction and take no training: entries trained meanwhile write nothing to them, and queued records for them are dropped. The micro-BTB is cleared by reset and by any sweep of the BTB group. A sweep acts on reads as follows:

* A block in S1 whose BTB read came before the first cycle of a sweep of the BTB group sees no valid way from that first cycle on, even when the sweep has ended by the time it moves on.
* A block in S1 whose bimodal read came before the first cycle of a sweep of the bimodal group sees initial lanes from that first cycle on.
* A block written to the FTQ while the BTB group is swept saves no BTB metadata (every way invalid), and one written while the bimodal group is swept saves the initial row. After a maintenance sweep such entries drop their writes to the swept groups (below). After the post-reset sweep they train the bimodal table, and the saved row, with the writes that land after the sweep, equals the table.
* A block whose BTB view a sweep voided is marked in its entry (``meta.btb.swept``). It is marked when the bimodal group was swept in the cycle in which S0 fired it, or the BTB group was swept in any cycle from the one in which S0 fired it up to and including the one in which S2 wrote it to the FTQ. Its saved ways tell nothing of the set, so it forms no BTB write (BTB training rule). This holds after every sweep, the post-reset sweep included, and closes the case of a block fired in the last cycles of a flush by ASID, which reaches the FTQ after the recorded allocate position and would otherwise fill over a kept branch or hold it in a second way.
* A block whose tagged read came before the first cycle of a sweep of the TAGE group keeps what it read.
* The micro-BTB is cleared at the end of the first sweep cycle, so a lookup in that cycle can still hit.

Maintenance sweeps and the wake sweep of reduced mode act the same way, with two additions (interface note, Maintenance). Entries allocated before such a sweep ends drop their writes to the swept groups when they train later. The BTB sweep of a flush by ASID spends two cycles on each row and invalidates only the matching ways.

The corrector tables and the IMLI outcome history are flops. A sweep of the corrector group clears entry ``row`` of every lane of every corrector table and of the outcome history in each of its first 256 cycles, and holds the threshold and its counter at 12 and 0.

L2 BTB
------

The L2 BTB keeps the branches that the main BTB evicts and hands them back while the predictor runs through code that the main BTB has lost. While its activity window is open, S0 reads one L2 set beside the main BTB for every block it fires, and S1 forms the block's slots from the main BTB's ways and the L2's together. Training then moves the block's resolved L2 slots into the main BTB, not-taken conditional slots included, so the window's branches are back in the main BTB before their next use. The L2 never stalls a stage.

L2 organization
~~~~~~~~~~~~~~~

The L2 has 4,096 entries, 4 ways by 1,024 sets, in four single-port banks. Its set is a one-to-one remap of the main BTB's set and tag, so it can be formed both from a window address and from a victim's set and tag. Windows that share a main-BTB set but not its tag fall into different L2 sets. The tag enters twice, the second copy rotated, so that its low bits reach the upper set bits and the bank as well. With the tag shifted past the bank bits alone, the six parts of trace_large_spread, which differ only in tag bits, left about half of the L2's rows empty (the cause counts of ``make test``, L2 BTB in the results note).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - set
     - ``l2_set = s ^ {t, 2'b00} ^ {t[1:0], 2'b00, t[7:2]}`` for the main-BTB set ``s = btb_set(pc)`` and tag ``t = btb_tag(pc)``, or for a victim's set and tag
   * - bank, row
     - ``l2_set[1:0]``, ``l2_set[9:2]``
   * - tag
     - ``btb_tag(pc)``, 8 bits
   * - entry
     - tag 8, privilege 2, ASID hash 4, offset 4, type 3 (``BR_NONE`` marks an invalid way), compressed 1, long flag 1, target 20, 43 bits (``bkw_l2_entry_t``)
   * - target field
     - the main-BTB way's stored target field as it was evicted: ``target[20:1]`` with the long flag set (ways 2 and 3), or ``target[12:1]`` zero-extended with the flag clear (ways 0 and 1)

An L2 entry hits a block when it is valid in the block's L2 set and its tag, privilege and ASID hash equal ``btb_tag(pc)`` and the block's context. Windows that share main set and tag alias in the L2 as they do in the main BTB.

Activity window
~~~~~~~~~~~~~~~

A 7-bit count of blocks decides when the L2 is read.

* A trigger is a back-end mispredict whose resolved branch is taken, has a type other than ``BR_NONE`` and is no valid slot of the entry's block with its offset and type. The FTQ registers it in the cycle of the redirect, and the L2 sees it in the next cycle (``l2_trig``), in which S0 fires the first block after the redirect.
* A slot load (``l2_load``) is raised in the cycle after a block's L2 read when S1 takes at least one of the block's slots from the L2 (``slot_l2`` not zero).
* The window is open in a cycle when the count is not zero or ``l2_trig`` is high.
* At the end of a cycle the count becomes 0 when ``l2_hold`` is high or the L2 group is swept or parked, else 64 when ``l2_trig`` or ``l2_load`` is high, else one less when S0 fires a block and the count is not zero. Reset clears it.

A block that S0 fires reads the L2 (``l2_rd``) when its early read is made (``early_rd``), the window is open, the L2 group is open, ``l2_hold`` is low and no victim step takes the block's L2 bank at its bound (Victim writes). A block that goes without the read for the last reason is counted (``l2_rd.yield``). On code that fits the main BTB no trigger or L2 slot occurs and the L2 is idle.

S1 slots from eight candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L2 ways that a block read are compared in S1 beside the main BTB's ways, in the cycle after the read. An L2 way hits under the rule of L2 organization, and its target is rebuilt from the branch address as a main way's (Main BTB), with ``k = 20`` when the long flag is set and ``k = 12`` otherwise. The hitting L2 ways at or after the start offset are four further candidates of the slot rule:

1. A main way at the same offset as an L2 way wins over it. Between two main ways, or two L2 ways, at the same offset the higher way wins.
2. Slot 0 is the remaining candidate with the lowest offset and slot 1 the next. The block is cut when a candidate with a third, higher offset exists.

A slot taken from an L2 way has ``slot_l2`` set in the block's metadata and way 0, and no main way holds it. ``l2_read`` is set for a block whose L2 read was made, also when a park or a sweep of the L2 group voids its L2 slots later. The saved way metadata (valid, hit, offset) is that of the main-BTB set. The L2 slots of a block in S1 vanish from the first cycle of a sweep of the BTB group or of the L2 group, as its main ways do, and from the first cycle in which the L2 group is parked, because a parked macro loses its output. ``l2_hold`` alone leaves them in place. Direction tables and the tagged tables follow L2 slots as they follow main slots, so a block with a conditional L2 slot reads the tagged tables.

Moves
~~~~~

A move writes an L2 slot of a trained entry into the main BTB. It is part of the entry's BTB record (BTB training rule). The slot is moved when it has a recorded outcome, which a resolve of the slot's type at its offset gives, and it is a trained branch of the entry (Branches trained), so lies before the trap offset of a trapped entry. An entry marked ``meta.btb.swept`` moves nothing. A slot without a resolve, such as a phantom branch of another process whose ASID shares the hash, is never moved.

Victims
~~~~~~~

A BTB record way with ``replace`` set evicts a valid branch. The update engine offers the evicted entry to the L2 in the cycle in which the record's write lands on ``btb_wr`` (``l2_vic``), with the record's set, and with the long flag set for ways 2 and 3. For a record formed in cycle e (the cycle of its rule stage), the entry of a replaced way w of set X is known:

1. from the newest older record in the training queue, at cycle e, that writes way w of set X. The victim is that record's entry for way w. Or else
2. from a read of set X made in a cycle r with e ≤ r and r before the landing cycle of the record's write, by S0 for a block (``early_rd``, not voided by a sweep) or by the update engine on the BTB's side port (``vic_rd``). The victim is way w of the row read. The data of a read in cycle r is taken in cycle r + 1, also when that is the landing cycle. A read gives its row to every queued record of set X that meets these conditions, whichever record it was made for.

A replaced way whose entry is not known when the write lands is lost and counted (``vic_lost``). The write is never held back for its victim. No victim is offered or counted while the BTB or L2 group is closed.

The side port serves one record in a cycle. This is the record in the rule stage when it has a replaced way not known from the queue, else the oldest record in the training queue whose BTB write has not landed and that has a replaced way not yet known. The rule stage goes first because with free banks its write lands in the next cycle, so the rule stage is its only chance for a read. The engine reads the served record's set on the side port in a cycle in which its write does not land, S0 holds no block that reads that BTB bank (``s0_blk``), no BTB write takes the bank and both groups are open. The side port leaves the data that S1's block read from the same bank in place.

Victim writes
~~~~~~~~~~~~~

The L2 takes the offered victims in way order into an 8-entry queue. A victim that finds the queue full, counting those taken before it in the same cycle, is dropped and counted (``l2_vic_drop``). Victims are taken while a maintenance operation waits for its sweep. The queue applies its oldest victim by a read-modify-write of its L2 set ``l2_set(set, tag)``: the set is read, compared in the next cycle, and written at the earliest in the cycle after, to

* the way that holds the same tag, privilege, ASID hash and offset, else
* the lowest invalid way, else
* way ``off[1:0] ^ off[3:2]``.

The written way is shown on ``l2_wr``. One read-modify-write is in flight at a time. The read is due while the queue holds a victim and no read-modify-write is in flight, and the write is due from the cycle after the compare until it is made. A due step takes its bank in a cycle in which S0's block does not read that L2 bank. A cycle in which a due step is refused because S0's block reads the bank is a refused cycle, and the L2 counts refused cycles in a row up to two. The count is cleared when the step is made, in every cycle in which no step is due and in every cycle in which the L2 group is closed. In a cycle that starts with two refused cycles counted, the step takes the bank, and a block that S0 fires in that cycle and that would read that bank goes without its L2 read (``l2_rd.yield``).

Each step is therefore made at the latest in the third cycle in which it is due. A victim taken in cycle c, with n victims in the queue at the start of cycle c, is written at the latest in cycle c + 7n + 6 when n is at least 1, and in cycle c + 7 when the queue was empty, unless the L2 group closes first. A victim whose write lands in cycle c itself still counts in n, and so do victims of lower ways taken in the same cycle. A victim with such victims ahead of it in a queue that was empty at the start of cycle c is written at the latest in cycle c + 7n + 7. A read of an L2 set in cycle r sees the victim writes of earlier cycles.

A victim costs a hint when it is lost or dropped, never a wrong prediction that training does not correct.

Maintenance, power and reset of the L2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L2 is its own table group (``GRP_L2``) with a clock gate. While it is parked no enable reaches its macros, and their contents are treated as lost (interface note, Reduced mode). Fence.i and flush all sweep it whole, and flush by ASID invalidates its entries of the operand's hash, reading and writing back each row in two cycles with the four banks in parallel. The whole sweep takes 256 cycles and the ASID sweep 512, so the L2 sweep ends within the main BTB's. Every cycle in which the L2 group is closed clears the victim queue and a read-modify-write in flight. Because a maintenance sweep starts eight cycles after every earlier entry has trained, the queue has taken every victim of those entries by then, and what it still holds is cleared.

``l2_hold`` is high from the transfer cycle of a maintenance operation up to and including the cycle of ``maint_done_o``. No L2 read is made while it is high and the count is cleared, so no block reads the L2 between acceptance and done. Blocks already in the pipeline follow the main BTB's rules (Sweeps): their L2 slots vanish at the sweep, and their entries carry the sweep mark.

Reduced mode parks the L2 with the tagged, corrector and indirect groups. While it is parked no L2 read is made, no victim is offered, and the macros see no enable. The wake sweep reinitializes it. Reset sweeps it with the other tables and clears the count and the queue.

Accuracy baseline with the L2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The baseline keeps its own L2 with the rules above and differs only in timing. It counts blocks instead of cycles. A trigger opens the window for the next block predicted after the mispredict, a block with an L2 slot loads the count for the blocks after it, and every predicted block counts it down. Every predicted block reads the L2 while the window is open, and none yields. Moves are applied with the rest of the entry's training, before the next block is predicted, and a victim is written into the L2 at once by the victim write rule, so none is lost or dropped. With the L2 option off, the baseline has no L2, which gives the reference of the L2 goal.

A mispredict of a branch unknown to the main BTB is a mispredict resolve, or in the baseline a mispredicted branch, at a branch that is no slot of its block taken from a main-BTB way: a branch that the block did not know, or an L2 slot.

Accuracy baseline
-----------------

The reference model can also run a trace of committed branches with immediate training, which gives the baseline of the MPKI target. It predicts the committed path block by block with the rules of this note and of the direction note, and applies every training rule of a block, those of the corrector and the outcome history included, before it predicts the next block. There is no wrong path. A mispredicted block ends at the mispredicted instruction, and the next block starts at its outcome.

The unit drops the training of the entries that it trains while the BTB, bimodal or TAGE group is swept after reset (Sweeps). The baseline therefore predicts and counts the trace records of these leading entries but trains nothing for them. Their predictions match the unit's, because neither side has trained anything yet. The entries that the unit allocated before the post-reset sweep ended, and trains after it, carry the sweep mark and form no BTB write, so the baseline trains the other tables for their records but not the BTB. The testbench counts both groups of records from the training port. Apart from this, the baseline differs from the unit only in when training takes effect. Its tables, outcome history, threshold and training state change before the next block is predicted, and not when the unit's writes land.

The MPKI target is judged on the five trace programs of ``dv/tests/cases`` run to their end (``make test-full``). CI's ``make test`` cuts three of them at 60,000 instructions and reports their ratio as well. The BTB victim way follows the branch offset alone (BTB training rule), so the two sides replace alike wherever their sets agree. The TAGE allocation choice still comes from an LFSR that steps per attempt (direction note, Allocation choice).

With ``+branch_report`` a trace test lists, per conditional branch, the unit's and the baseline's mispredicts and sorts those that only the unit made by cause. The causes are judged for the unit's mispredict at the training of its entry, in this order:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - cause
     - the unit's mispredict
   * - ``sweep``
     - was predicted before the last cycle of a sweep of the BTB, bimodal or TAGE group
   * - ``queued``
     - would have been right with the writes formed before the block's FTQ write, which had not landed then (write latency and bank steering)
   * - ``delay``
     - would have been right with the writes of every older entry, formed after the block's FTQ write (training delay)
   * - ``btb_way``
     - missed a branch that the BTB no longer held even with every older write
   * - ``allocation``
     - had another provider table than the baseline at that record, with every older write
   * - ``write_rule``
     - had the baseline's provider table with another counter, with every older write
   * - ``other``
     - differs elsewhere (bimodal, corrector, use-alternate counter)
