Target prediction
=================

Direct branches take their target from the BTB. Indirect jumps and calls take it from the indirect predictor when it hits, and returns take it from the return stack. An indirect branch that misses the indirect predictor uses the BTB target, which training keeps at the last taken target.

Indirect predictor
------------------

The predictor has a base table and four tagged tables of 64 entries, indexed with path and global history. Targets are stored as bits 20:1 plus a 4-bit pointer into a 16-entry region table that holds bits 38:21, so every Sv39 target is rebuilt exactly. All three are flops and form the indirect group (``GRP_IND``) of the clock enables, sweeps and reduced mode.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - base index
     - ``ind_base_index``: ``pc[10:5] ^ pc[16:11] ^ {asid_hash, priv}``
   * - base entry
     - valid, privilege 2, target bits 20:1, region pointer 4 (``bkw_ind_base_t``)
   * - tagged tables
     - t = 1 to 4, history lengths 8, 16, 32, 64
   * - tagged index
     - ``ind_tagged_index``: ``pc[10:5] ^ fold_idx_t ^ path[6t-1:6t-6] ^ {asid_hash, priv}``
   * - tagged tag
     - ``ind_tagged_tag``: ``pc[19:11] ^ fold_tag0_t ^ (fold_tag1_t << 1) ^ {asid_hash, priv, 3'b0}`` cut to 9 bits
   * - tagged entry
     - valid, tag 9, target bits 20:1, region pointer 4, counter 2, useful 1 (``bkw_ind_entry_t``)
   * - region table
     - 16 entries of target bits 38:21 and a round-robin pointer
   * - stored target
     - ``{region[pointer], target[20:1], 1'b0}``

``pc`` is the block's start PC and ``priv`` and ``asid_hash`` are the block's context. The folds and the path are those of the block's snapshot, the state before its own operation. The tagged entries carry a valid bit, which the storage plan did not have, because a swept entry with tag 0 would otherwise hit. It adds 256 bits.

Prediction
~~~~~~~~~~

The indirect slot of a block is its first valid slot of type ``BR_IND`` or ``BR_INDCALL``. A block has at most one that can be taken, because an indirect branch is always taken.

* The base and the tagged tables are read with the early tables. When S0 fires and reads the early tables while the indirect group is open, the base entry at the block's base index, the four tagged entries at the block's tagged indices and the region entries they point to are read in that cycle. The base hits when its entry is valid and its privilege equals the block's. Table t hits when its entry is valid and its tag equals the block's tag for table t.
* In S1, the hitting tagged table with the longest history is the provider, and the indirect slot takes the provider's stored target before the block is formed. Without a tagged hit the slot takes the base's stored target when the base hits, and otherwise keeps the BTB target.
* S2 keeps the S1 target of the indirect slot, so a correct tagged target costs at most the one bubble of an S1 override.

A replaced target forms the block, its target and its operation. The slots that the FTQ entry keeps hold the BTB's rebuilt targets, because BTB training compares the way's contents with them.

The block's ``meta.ind`` keeps whether the base and the tagged tables were read, whether the base hit and the provider (0 without one). Training does not use it.

Training
~~~~~~~~

The indirect group is trained in the rule stage of training, like the corrector. The rules look the tables up again for the entry, as they are in that cycle, and write the tables directly at its end. Indirect writes form no record in the training queue.

An entry trains the indirect group when training takes it while the group is open and not dropped for the entry, and when the entry's final taken branch is ``BR_IND`` or ``BR_INDCALL`` with a recorded outcome. A trapped entry has no final taken branch. Let T be the recorded target of that branch.

The lookup of the entry gives the base hit, the tagged hits and the provider exactly as prediction forms them, with the entry's start PC, context, checkpoint folds and checkpoint path. The alternate is the next lower tagged hit below the provider, or the base when it hits. A stored target is right when it equals T. A missing provider, alternate or base counts as wrong. The final target is the provider's when there is one and the base's otherwise.

1. When the provider's target is right, its counter moves up, saturating at 3, and its useful bit is set when the alternate is wrong.
2. When the provider's target is wrong and its counter is above 0, the counter moves down. At counter 0 the target and region pointer are replaced with T and the counter stays 0.
3. When the final target is wrong, an entry is allocated in the first table above the provider whose entry at the lookup index has useful bit 0. It becomes valid with the entry's tag, T, counter 1 and useful bit 0. Without such a table, every table above the provider whose entry has its useful bit set gets it cleared.
4. When the base was wrong, the base entry becomes valid with the entry's privilege and T.

Bits 38:21 of T are looked up in the region table whenever a write stores T. A miss writes them into the entry at the round-robin pointer, which then advances by one, and the stored targets use that entry. A hit uses the lowest matching entry. Only the value 0 can be held by more than one entry, in entries that the sweep cleared. Other entries that pointed to the replaced region change their target with it. An entry is written only when its value changes, so one training writes at most one entry per table and one region entry. The writes appear on ``ind_wr``.

A sweep of the indirect group clears entry ``row`` of the base and the four tagged tables in each of its first 64 cycles, and the region table and its pointer in its first cycle. Flush all, flush by ASID and fence.i sweep the group, because its hashes include the context.

Return stack
------------

The stack keeps 32 committed entries in a circular array and a 64-entry speculative area. Each speculative entry holds a return address (bits 38:1), the index of the entry below it and the depth after its push. The speculative state has three fields, all part of every checkpoint (``bkw_ras_ckpt_t``):

* ``top``, the speculative entry on top;
* ``wr``, the next speculative entry to write;
* ``depth``, the number of calls minus returns on the predicted path, kept modulo 64.

One more pointer, ``oldest``, is not path state. It is moved by training only.

Speculative operation
~~~~~~~~~~~~~~~~~~~~~

A speculative entry is live from its push until the block that pushed it is trained, which is the case when ``(index - oldest) mod 64`` is below ``(wr - oldest) mod 64`` for the state's own ``wr``. The top of a state is usable when it is live and its entry's depth equals the state's ``depth``. The depth check catches a top whose entry was freed and written again by a later push, which happens after 64 pushes.

* The return address of a state is the top's entry when the top is usable and the committed array at ``depth mod 32`` otherwise.
* A call operation (``call``) writes its return address, the old ``top`` and ``depth + 1`` into entry ``wr``, makes it the new top, advances ``wr`` and adds one to ``depth``.
* A return operation (``ret``) sets ``top`` to the top's link when the top is usable and leaves it otherwise, and subtracts one from ``depth``.

The return stack takes the same operations as the histories, from S0, from the S1 and S2 repairs and from the back-end repair, with the same bases. In the cycle after a back-end redirect the repair is applied first and S0's operation on top of it, and S0 sees the pushed entry of the repair. The reset state is zero for the three fields, ``oldest`` and the committed array.

S0 predicts a micro-BTB hit of type ``BR_RET`` with the return address of its base state, read in the cycle it fires. S1 gives a ``BR_RET`` slot the return address of its snapshot, read in the cycle it fires, before the block is formed. S2 keeps S1's targets for returns. As for indirect slots, the slots kept in the FTQ entry hold the BTB's targets.

Training
~~~~~~~~

Every entry that passes the rule stage of training trains the return stack, also during sweeps and in reduced mode, because the stack belongs to no swept or parked group. In the rule stage's cycle ``oldest`` becomes the entry's checkpoint ``wr``, plus one when the entry's final taken branch is a call (``BR_CALL`` or ``BR_INDCALL``). For such an entry the return address after the call is written into the committed array at ``(checkpoint depth + 1) mod 32``. Returns write nothing. The committed array therefore holds the return address for each depth along the committed path, and a checkpoint never needs a committed top. Overflow wraps around and loses the oldest return address. The training appears on ``ras_train``.

At most 51 blocks are in flight from the oldest untrained entry on (48 in the FTQ and three in the pipeline), so at most 51 speculative entries are live and a wrong path cannot push over a live entry. A wrong path can hold at most 51 calls for the same reason.
