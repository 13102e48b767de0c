Direction prediction
====================

The final direction of a conditional slot comes from an eight-table TAGE over the bimodal base, corrected by a statistical corrector with IMLI components. We adopt the IMLI design of "The Inner Most Loop Iteration counter: a new dimension in branch history" (Seznec, San Miguel, Albericio), sections "IMLI-SIC component" and "IMLI-OH component", and build neither a loop predictor nor speculative local history. This note fixes the tables, hashes and rules, which the reference model and the RTL take as they stand.

The TAGE and bimodal tables are split into two single-port banks by the low bit of their row index. Rows hold one lane per slot, so both slots of a block read one row. Counters are two's complement.

TAGE
----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - tables
     - t = 1 to 8, 2,048 entries each as 1,024 rows of two slot lanes
   * - history lengths
     - 4, 8, 17, 35, 73, 150, 310, 640
   * - tag widths
     - 7, 7, 8, 8, 9, 9, 10, 10
   * - entry
     - counter 3 bits (-4 to 3, taken when at least 0), useful 1 bit, tag
   * - row index
     - ``idx_t = pc[14:5] ^ pc[24:15] ^ fold_idx_t ^ rotl10(path[9:0], t)``
   * - bank, row in bank
     - ``idx_t[0]``, ``idx_t[9:1]``
   * - tag
     - ``(pc[24:15] ^ pc[38:29] ^ fold_tag0_t ^ (fold_tag1_t << 1))`` cut to the table's tag width
   * - columns
     - per lane, {counter, useful, tag[3:0]} in one 8-bit column and the rest of the tag in a second column
   * - initial entry
     - counter 0, useful 0, tag 0

Prediction
~~~~~~~~~~

For a conditional slot s, a table hits when its lane s entry's tag equals the computed tag. The provider is the hitting table with the longest history and the alternate the next one. Without a second hit the alternate is the bimodal direction, and without any hit the bimodal table is the provider. A provider counter of -1 or 0 is weak.

A 4-bit signed use-alternate counter, global and starting at 0, chooses the alternate over a weak provider whose useful bit is 0 when the counter is at least 0. The TAGE direction is that choice. It is confident when the provider is a tagged table with a counter of -4, -3, 2 or 3.

Tagged tables are read only for blocks whose S1 BTB result holds a conditional slot at or after the start offset. The tagged read of a block that does not hold one enables no macro.

Metadata
~~~~~~~~

The FTQ entry keeps, per block, the eight row indices and tags and a flag that the tagged tables were read, and per slot the provider and alternate (0 for the bimodal base, t for table t), their counters, the hit and useful bits of the slot's lane in every table, whether the alternate was used, and the TAGE direction. A block that read no tagged table (no conditional slot at or after the start offset, or the TAGE group being swept) keeps all of it at zero, and its conditional slots take the bimodal direction. A provider or alternate that is the bimodal base keeps a counter of 0. For a slot that is not a valid conditional slot, the hit and useful bits are those read from its lane, and training never uses them.

Training
~~~~~~~~

Only conditional slots of blocks that read the tagged tables train TAGE. The newest forwarded record that writes the low column of the same table, row and lane replaces the counter and useful bit read at prediction. The tag is compared column by column, each column with the newest forwarded record that writes it. When the bits of either column differ from the entry's tag for that table, the entry read at prediction is gone. A gone provider skips steps 1 to 3, and a gone alternate still gives the direction of its saved counter. The bimodal table is trained for a slot whose provider is the base, for every conditional branch of a block that read no tagged table, and for a conditional branch that the BTB did not know, which has no TAGE metadata.

Each trained conditional branch of an entry, in slot order, applies these steps to the values read at prediction, corrected by the training queue (see the update engine rules of the prediction note).

1. The provider's counter moves toward the outcome with saturation, unless the provider and alternate directions are equal and the counter is not weak, in which case it keeps its value. When the provider is the bimodal table, the bimodal entry is trained instead.
2. When the provider is weak, its useful bit is 0, and the provider and alternate directions differ, the use-alternate counter moves toward the alternate's correctness.
3. When the provider and alternate directions differ, the provider's useful bit becomes 1 if the provider was right and 0 otherwise.
4. When the final TAGE direction was wrong and the provider is not table 8, we allocate, except where the provider is a tagged table whose counter, as ``train_entry`` shows it, is weak and gives the outcome. The alternate was chosen over that provider, which only needs training, so the exception is no allocation attempt at all. The candidates are the tables above the provider whose lane entry has useful bit 0. A one-bit step of a 16-bit Fibonacci LFSR picks the second candidate instead of the first when it is 1 and a second exists. The LFSR is seeded with 1, steps once per allocation attempt (throttled ones included), shifts left, and takes in ``s[15] ^ s[13] ^ s[12] ^ s[10]`` (the polynomial x^16 + x^14 + x^13 + x^11 + 1), which is also the step's output. The first output after the seed is therefore 0. The new entry takes the tag, a counter of 0 for taken or -1 for not taken, and useful bit 0.
5. An allocation attempt that finds no candidate counts a failure, throttled or not. Every fourth failure clears the useful bit of the entry in the table just above the provider. The aging write covers the 8-bit column, and where no queued record gives that column's counter and low tag bits it writes them as 0. This drops the entry unless its low tag bits were 0, in which case it keeps hitting with counter 0 and useful bit 0. This is the only aging, so aging writes are paced by failed allocations and count toward the tagged write rate.

Allocation is throttled. A 6-bit credit counter starts at 32, gains one when step 3 changes the useful bit of a provider whose counter was not weak from 0 to 1, and loses one at each allocation, saturating at 0 and 63. A 3-bit count of every allocation attempt runs alongside. While the credit is 0, an attempt allocates only when that count reads 7 before it steps, which is every eighth attempt. A throttled attempt allocates nothing, but one that finds no candidate still counts as a failure and can age (step 5).

The use-alternate counter, the LFSR, the attempt and failure counts and the credit counter are training state, advanced in training order by every entry that training accepts while the TAGE group is not swept, also by an entry that forms no record. A throttled attempt that forms no record therefore still steps the attempt count, so a branch whose attempts are all throttled still reaches every eighth one. The state is cleared by reset and by a sweep of the TAGE group. In the first cycle of a TAGE sweep S2 still sees the counter from before the sweep, with the entry in the rule stage applied, and the clear shows from the next cycle. S2 reads the use-alternate counter as it stands in the cycle S2 holds the block, so it includes every entry accepted in earlier cycles (see the update engine in the prediction note). A new tag enables the high column only where its high bits differ from those known from the entry or a queued record. A tagged entry is written only when its counter, useful bit or tag changes. A counter or useful-bit change enables the 8-bit column alone (write lanes of ``bkw_tage_wr_t``, bit 0 first: slot 0 low, slot 0 high, slot 1 low, slot 1 high). These rules, together with the block-level read gating, aim at the requirement of at most 0.3 tagged writes per committed conditional branch.

Three of these rules keep the write rate down:

* A provider that agrees with its alternate adds nothing to the prediction until the two disagree, so step 1 holds its counter once it has left the weak states. Without this, the entries of a branch that no history predicts are rewritten on nearly every outcome. A context whose outcome changes for good is relearnt through allocation instead.
* The allocation exception of step 4 is the usual TAGE treatment of a newly allocated entry that was right while the alternate was used. It saves an allocation for a context that already has its entry.
* A weak provider is mostly an entry allocated shortly before. Its first win over the alternate says little for a branch that no history predicts, so it earns no credit, and such branches cannot keep the throttle open by themselves.

Statistical corrector
---------------------

The corrector adds seven 5-bit counters per conditional slot, each contributing ``2c + 1``, into a sum of -217 to 217. Every table keeps one lane per slot, so slot s of a block always uses lane s. The tables hold 10,240 bits in all and are built from flops, so a read and a write never compete for a port.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - table
     - entries
     - entry of lane s
   * - bias
     - 512
     - ``{pc[10:5] ^ pc[16:11], tage_taken, confident}``, 256 entries per lane
   * - global 1 to 4
     - 256 each
     - ``(pc[12:5] ^ fold_sc_g)[7:1]``, 128 entries per lane. History lengths 6, 12, 24, 48
   * - IMLI-SIC
     - 256
     - ``pc[11:5] ^ {pc[4:1], 3'b0} ^ imli[6:0]``, 128 entries per lane
   * - IMLI-OH
     - 256
     - ``{pc[9:5] ^ {pc[4:1], 1'b0}, oh_j, oh_j1}``, 128 entries per lane

Here ``pc`` is the start PC of the block (its start offset ``pc[4:1]`` keeps apart the blocks that begin at different offsets of one window and so put different branches into one lane), ``fold_sc_g`` and ``imli`` are the folds and IMLI counter of the block's snapshot (the state before its own operation), and ``oh_j`` and ``oh_j1`` are the slot's IMLI-OH bits (IMLI state, below). Every counter starts at 0.

Prediction
~~~~~~~~~~

A block reads the corrector when its early read takes place and the corrector group is not being swept. S0 reads, per lane, the bias entries of all four bias lanes, the global and IMLI-SIC entries, and the IMLI-OH entries for all four values of ``{oh_j, oh_j1}``. A slot uses the corrector when the block read the corrector and the tagged tables and the slot is a valid conditional slot.

S1 forms, per slot, the sum of the global, IMLI-SIC and IMLI-OH counters and adds each of the slot's four bias entries. Each of the four sums is compared with the threshold as it stands in the cycle in which S1 fires. S2 takes the sum of the bias lane ``{tage_taken, confident}``, where ``tage_taken`` is the TAGE direction and ``confident`` tells that the provider is a tagged table whose counter is -4, -3, 2 or 3. The corrector's direction is taken when that sum is at least 0. It overrides the TAGE direction when the two differ and ``|sum|`` is at least the threshold. The override is an S2 prediction like any other and costs at most two bubbles.

The FTQ entry keeps, per block, whether the corrector was read and, per slot, whether the slot used it, the bias lane, the sum of that lane, whether ``|sum|`` reached the threshold, and the IMLI-OH bits. A slot that does not use the corrector keeps lane, sum and flag at zero, and its direction is the TAGE direction.

Training
~~~~~~~~

Training of the corrector happens in the rule stage of the update engine, for every entry that training accepts, unless the corrector group is swept in the cycle of acceptance or in the rule stage's own cycle. The trained slots are those that used the corrector and that TAGE would train (a recorded outcome at or before the end, before the trap offset of a trapped entry). Slot 0 is trained before slot 1.

1. When the corrector's direction differed from the TAGE direction (``tage_taken`` of the bias lane), a 6-bit signed threshold counter moves up by one if the corrector was wrong and down by one if it was right. When it reaches 31 the threshold grows by one and the counter returns to 0, and when it reaches -32 the threshold shrinks by one and the counter returns to 0. The threshold stays within 6 to 31 and starts at 12.
2. When the corrector's direction was wrong, or ``|sum|`` was below the threshold at prediction, each of the seven counters that formed the sum moves toward the outcome, saturating at -16 and 15.

Training reads the counters as they are in the tables in the rule stage's cycle, not as they were at prediction, and writes a lane only when its counter changes. These writes land at the end of the rule stage's cycle, so the next entry's rule stage and every early read from the next cycle on see them. They form no training-queue record and never wait for a bank. The threshold and its counter are reset to 12 and 0 by reset and by a sweep of the corrector group, and S1 sees a threshold update from the cycle after the rule stage that made it.

IMLI state
----------

The IMLI counter is part of the speculative state (prediction note, "IMLI counter"). The corrector indexes with its value at the start of the block.

The outcome history has 256 one-bit entries in flops. The entry of the instruction pair at ``off[3:1]`` of a block is ``{pc[9:5], off[3:1]} ^ {imli[4:0], imli[7:5]}``, with the IMLI counter at the start of the block. S0 reads all eight pairs of the block's window combinationally, in the cycle in which it fires, so the read sees every write of earlier cycles. While the corrector group is swept or parked S0 reads every bit as 0. Training writes it in the rule stage, with the outcome of every trained conditional slot, at the index formed from the entry's own checkpoint, slot 1 after slot 0. A conditional branch that the BTB did not know does not write it. It is never speculative, starts at 0 and belongs to the corrector group.

The IMLI-OH index needs the outcome of the branch in the previous outer iteration at the same inner iteration (j) and at the one before (j-1). The bit at j still holds the previous outer iteration's outcome when it is read, because it is only overwritten after this inner iteration commits. The bit at j-1 may already hold the current outer iteration's outcome, so a speculative 16-bit vector keeps the bit read at j for the next inner iteration. For a valid slot at offset ``off``:

* ``oh_j`` is the outcome history bit of the slot's instruction pair, as S0 read it for the block;
* ``oh_j1`` is bit ``{pc[5], off[3:1]}`` of the vector in the block's snapshot.

The vector is part of the speculative state and of every checkpoint. A block writes ``oh_j`` of each of its conditional slots up to its end offset into the vector at ``{pc[5], off[3:1]}``, slot 1 after slot 0, as part of its operation (prediction note, "Speculative-state operation"). The next inner iteration of the branch therefore reads, as its j-1 bit, the bit that iteration j-1 read at its own j.

Early correction
----------------

The plan adds a four-entry buffer that keeps the counter trained by a direction mispredict from the resolve until the entry's training write lands, so that a tight loop does not repeat the mispredict meanwhile (review finding R13). We built it, with the reference model and a directed test, and ran the whole top-level suite with it (`make test`). It changed the trace MPKI by -2.4% (recursion) to +2.0% (random_branches), and made it worse on three of the five traces. Most mispredicts that repeat before training come from branches that the BTB does not hold yet, which the buffer cannot help. It also made training form writes that change nothing (25 over the suite), because a block that took a buffered counter can train from a value that the table never held when the mispredicted entry's own training writes nothing.

The buffer is therefore left out. Training already sees every earlier write through the saved values that the FTQ keeps current and through the training queue, and the trace ratios to the immediate-training model stay within 0.95 to 1.06 without it (`make test`).

Allocation choice
-----------------

The unit and the immediate-training model train in the same order, but they predict differently while training is pending, so their allocation attempts and BTB fills drift apart. Any choice that steps with every attempt or fill (the TAGE allocation LFSR, and the round-robin BTB replacement counters we had before) then picks differently on the two sides for the same branch. We looked for the effect per branch with ``+branch_report`` (prediction note, Accuracy baseline) on the full trace runs of ``make test-full``.

On dispatch the unit made 44 mispredicts that the model did not, 33 of them on one conditional branch whose 32-byte window also holds the returns of four small functions. The window has one taken branch more than the BTB set has ways, and the round-robin counters replaced the ways in turn, so every pass over the four functions evicted the branch again on both sides (112 mispredicts of the branch in the unit, 82 in the model). The unit's own 33 were training delay (21) and writes still queued when the block was predicted (11): after an eviction the branch came back taken twice before its new fill landed. We therefore made the victim of a full set a function of the branch offset (prediction note, BTB training rule), so that a branch always replaces the same way and the two sides replace alike. Measured with ``make test-full``:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - trace
     - MPKI before
     - ratio before
     - MPKI after
     - ratio after
   * - nested_loops
     - 37.99
     - 0.972
     - 37.99
     - 0.972
   * - outer_history
     - 69.91
     - 0.971
     - 69.91
     - 0.971
   * - recursion
     - 9.96
     - 1.008
     - 9.96
     - 1.008
   * - dispatch
     - 2.09
     - 1.238
     - 1.05
     - 1.011
   * - random_branches
     - 72.01
     - 0.943
     - 66.24
     - 0.967
   * - suite
     - 39.66
     - 0.959
     - 37.72
     - 0.971

The suite MPKI fell by 4.9% and the tagged write rate stayed at 0.26 per conditional branch. Three traces did not change at all, because no BTB set of theirs ever fills. The offset rule has a cost on dispatch: two of the four returns in that window now share a victim way and evict each other on every pass, so its return MPKI rose from 1.68 to 4.33 (the model's from 2.95 to 6.90), more than the 1.04 MPKI of conditional branches it saved there. Over the suite the mispredicts of every kind still fell, because random_branches saved 5.8 MPKI.

For TAGE we tried the same idea. The second candidate was taken when the parity of the first candidate's row index was 1, which depends only on the block address and the entry's checkpoint history. With the BTB rule above, ``make test-full`` on that design (commit 94418e0) gave a suite MPKI of 38.43, but outer_history rose from 69.91 to 72.11 (3.1%) and recursion from 9.96 to 10.34 (3.8%), and recursion's ratio reached 1.048. The baseline's spread did not shrink either. Over the eight LFSR seeds of the testbench (``+alloc_variants``) it spans 9.39 to 10.26 MPKI on recursion and 70.19 to 73.17 on outer_history, and over eight row-index masks of the parity rule 9.43 to 10.81 and 70.00 to 73.36. The choice among candidates moves a trace by several percent whichever way it is made, and the rule we tried happened to be the worst mask on outer_history. The LFSR is therefore kept, and the TAGE allocation choice still differs between the unit and the model. The branch reports of the full runs (``make test-full``) put the largest class of the mispredicts that only the unit makes under ``allocation`` on nested_loops (793 of 1,440), outer_history (328 of 750), random_branches (581 of 1,411) and dispatch (7 of 12), and on the first three the model makes about as many of its own. On recursion training delay leads allocation by 30 to 28 of 109. On the two large-footprint traces ``other`` leads (831 of 2,296 on trace_large_footprint and 868 of 2,642 on trace_large_spread), ahead of training delay and the BTB way, and allocation gives 229 and 209.

We also tried keeping the LFSR but stepping it once per trained conditional branch instead of once per attempt. Both sides train the same committed branches in the same order, so the two then draw the same bit for the same branch instance whatever their attempts were. On the final pipeline, ``make test-full`` gave these ratios (LFSR per attempt, then per trained branch): nested_loops 1.005 and 1.041, outer_history 0.985 and 0.996, recursion 1.042 and 1.000, dispatch 1.034 and 0.989, random_branches 0.969 and 0.983. The suite MPKI went from 38.24 to 38.35, so the change made the suite slightly worse and moved the miss from recursion to nested_loops, whose model run fell to the low end of its own LFSR spread. We kept stepping per attempt.
