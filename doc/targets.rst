Target prediction
=================

Direct branches take their target from the BTB. Indirect jumps and calls take it from the indirect predictor and returns from the return stack. Until these two units are built, indirect branches and returns use the BTB target, which training keeps at the last taken target. Neither unit is built yet, and the rules below are what the RTL and the reference model will follow.

Indirect predictor
------------------

The predictor has a base table and four tagged tables of 64 entries, indexed with path and global history. Targets are stored as bits 20:1 plus a 4-bit pointer into a 16-entry region table that holds bits 38:21.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - base index
     - ``(pc[10:5] ^ pc[16:11] ^ {asid_hash, priv})``
   * - base entry
     - valid, privilege 2, target bits 20:1, region pointer 4
   * - tagged tables
     - t = 1 to 4, history lengths 8, 16, 32, 64
   * - tagged index
     - ``(pc[10:5] ^ fold_idx_t ^ path[6t-1:6t-6] ^ {asid_hash, priv})``
   * - tagged tag
     - ``(pc[19:11] ^ fold_tag0_t ^ (fold_tag1_t << 1) ^ {asid_hash, priv, 3'b0})`` cut to 9 bits
   * - tagged entry
     - tag 9, target bits 20:1, region pointer 4, counter 2, useful 1
   * - region table
     - 16 entries of target bits 38:21, in flops, round-robin replacement

The base table is read with the early tables and gives the S1 target of an indirect slot when it is valid and its privilege matches. The tagged tables are read as late tables when a slot at or after the start offset is ``BR_IND`` or ``BR_INDCALL``. The hitting table with the longest history provides the S2 target. The tables hold one target per block, for the block's indirect slot.

Training runs for the entry's final taken branch when it is indirect.

1. When the provider's target was right, its counter moves up, and its useful bit is set when the next lower hit (or the base) was wrong.
2. When it was wrong, its counter moves down. At counter 0 the target and region pointer are replaced.
3. On a wrong final target, an entry is allocated in the first table above the provider whose useful bit is 0, with counter 1. Without one, the useful bits of the candidates' entries are cleared.
4. The base entry takes the resolved target whenever it was wrong.

A target's bits 38:21 are looked up in the region table at training. A miss replaces the entry at the round-robin pointer. Flush by ASID and fence.i clear both the tagged tables and the base table, because their hashes include the context.

Return stack
------------

The stack keeps 32 committed entries in a circular array and a 64-entry speculative area. Each speculative entry holds a return address and the index of the entry below it. The speculative state has three fields, all part of every checkpoint:

* ``top``, the speculative entry on top;
* ``wr``, the next speculative entry to write;
* ``depth``, the number of calls minus returns on the predicted path, kept modulo 64.

A predicted call writes the return address and the old ``top`` into entry ``wr``, makes it the new top, advances ``wr`` and adds one to ``depth``. A predicted return reads the top, then follows its link and subtracts one from ``depth``. A speculative entry is live from its push until the block that pushed it is trained. When the top is not live, the return address is read from the committed array at ``depth mod 32`` and no link is followed.

Training of a block that ends in a taken call writes the return address into the committed array at ``(checkpoint depth + 1) mod 32``. Returns write nothing. The committed array therefore always holds the return address for each depth along the committed path, and a checkpoint never needs the committed top. Overflow wraps around and loses the oldest return address.

At most 51 blocks are in flight (48 in the FTQ and three in the pipeline), so at most 51 speculative entries are live and the 64-entry area never laps a live entry. Returns are predicted from the top in S0 on a micro-BTB hit and in S1 otherwise.
