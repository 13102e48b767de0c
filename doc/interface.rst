Interface
=========

The unit predicts one fetch block per cycle and hands blocks to the fetch unit through a 48-entry fetch target queue (FTQ). The back end resolves and commits the blocks by FTQ index. Everything runs on one clock ``clk_i`` (2.5 ns) with one active-low asynchronous reset ``rst_ni``. The reset is asserted asynchronously and released through a two-flop synchronizer, so the logic leaves reset on the second rising edge after ``rst_ni`` rises. Cycles out of reset are counted from the cycle that begins at that edge, which is the first.

Payloads are packed structs of ``bkw_pkg`` and reach ``bkw_bpu`` as type parameters. Their field widths follow the one configuration struct ``BKW_CFG``. Addresses are Sv39 virtual addresses of 39 bits. Bit 0 of every address is zero.

Fetch blocks
------------

A block lies inside one aligned 32-byte window. It starts at any halfword of the window (start offset 0 to 15) and ends at the first predicted-taken branch, at the end of the window, or at the second known branch when the BTB holds a third one further on. A block carries at most two predicted branches, slot 0 and slot 1 in address order. A 4-byte instruction that starts at halfword 15 belongs to the block in which it starts.

Offsets on every port count halfwords from the window base. The end offset of a block is the offset of the last instruction start that belongs to it: the taken branch, slot 1 of a cut block, or 15.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - signal
     - dir
     - meaning
   * - ``clk_i``
     - in
     - clock
   * - ``rst_ni``
     - in
     - asynchronous reset, active low
   * - ``test_en_i``
     - in
     - clock-gate and reset-synchronizer bypass for scan, low in operation
   * - ``fetch_valid_o``, ``fetch_ready_i``, ``fetch_o``
     - out
     - next FTQ entry for the fetch unit (``bkw_fetch_t``)
   * - ``resolve_valid_i[1:0]``, ``resolve_i[1:0]``
     - in
     - resolved control-flow instructions (``bkw_resolve_t``), always accepted
   * - ``commit_valid_i[1:0]``, ``commit_i[1:0]``
     - in
     - retired FTQ entries (``bkw_commit_t``), always accepted
   * - ``maint_valid_i``, ``maint_ready_o``, ``maint_i``
     - in
     - maintenance request (``bkw_maint_req_t``)
   * - ``maint_done_o``
     - out
     - one-cycle pulse when the accepted operation has finished
   * - ``ctx_i``
     - in
     - boot address, privilege level and ASID (``bkw_ctx_t``)
   * - ``pwr_req_i``, ``pwr_ack_o``
     - in/out
     - reduced-mode four-phase handshake

Payload fields
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 56

   * - struct
     - field
     - bits
     - meaning
   * - ``bkw_fetch_t``
     - ``start_pc``
     - 39
     - first byte of the block
   * -
     - ``end_off``
     - 4
     - offset of the last instruction start in the block
   * -
     - ``taken_slot``
     - 2
     - ``SLOT_NONE``, ``SLOT_0`` or ``SLOT_1``: the slot of the predicted-taken branch at ``end_off``
   * -
     - ``target``
     - 39
     - start of the next block
   * -
     - ``ftq_idx``
     - 6
     - FTQ entry, 0 to 47
   * - ``bkw_resolve_t``
     - ``ftq_idx``
     - 6
     - entry of the instruction
   * -
     - ``off``
     - 4
     - offset of the instruction in its block
   * -
     - ``br_type``
     - 3
     - ``BR_NONE`` (not a branch: exception, interrupt, fence), ``BR_COND``, ``BR_JUMP``, ``BR_CALL``, ``BR_RET``, ``BR_IND``, ``BR_INDCALL``
   * -
     - ``rvc``
     - 1
     - the instruction is 2 bytes long
   * -
     - ``taken``
     - 1
     - the branch was taken (always set for jumps, calls and returns)
   * -
     - ``target``
     - 39
     - the correct next PC after the instruction, or the restart address for ``BR_NONE``
   * -
     - ``mispredict``
     - 1
     - the back end redirects fetch to ``target``
   * - ``bkw_commit_t``
     - ``ftq_idx``
     - 6
     - entry to retire
   * - ``bkw_maint_req_t``
     - ``op``
     - 2
     - ``MAINT_FLUSH_ALL``, ``MAINT_FLUSH_ASID``, ``MAINT_FENCE_I``
   * -
     - ``asid``
     - 16
     - operand of a flush by ASID
   * - ``bkw_ctx_t``
     - ``boot_addr``
     - 39
     - first block after reset
   * -
     - ``priv``
     - 2
     - current privilege level
   * -
     - ``asid``
     - 16
     - current address-space identifier

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - port
     - timing
   * - fetch
     - Driven from flops through the FTQ read multiplexer. An entry written by the S2 stage in cycle t is offered from cycle t+1. Output delay budget 1.0 ns. ``fetch_ready_i`` has an input delay of at most 1.2 ns.
   * - resolve
     - Used in the cycle it arrives. Input delay at most 0.7 ns, because the checkpoint restore follows in the same cycle.
   * - commit
     - Used in the cycle it arrives. Input delay at most 1.2 ns.
   * - maintenance, power
     - Requests are registered before use. ``maint_ready_o``, ``maint_done_o`` and ``pwr_ack_o`` come from flops. ``pwr_req_i`` is registered every cycle, also during reset, so the post-reset sweep sees its value in the last cycle of reset. Input delay at most 1.2 ns.
   * - context
     - ``priv`` and ``asid`` are registered every cycle, also during reset, and S0 uses the value of the previous cycle. Because the back end changes them only together with a redirect, which restarts S0 in the next cycle, every block sees the context of its own path. ``boot_addr`` is registered the same way, and the first block starts at its value in the last cycle of reset. Input delay at most 1.2 ns.

Every output is driven from a flop or through a multiplexer whose select comes from a flop, so the output delay budget of 1.0 ns holds for all of them. Every input and output has a minimum delay of 0.

Normal operation
----------------

Fetch
~~~~~

``fetch_valid_o`` is high while the FTQ holds an entry that has not been handed to the fetch unit. An entry transfers when ``fetch_valid_o`` and ``fetch_ready_i`` are both high at a rising edge. Entries are handed out in allocation order and each exactly once. The fetch unit may hold ``fetch_ready_i`` low for any number of cycles. Once ``fetch_valid_o`` is high it stays high, with the same payload, until the transfer or until a back-end redirect discards the entry.

The first block after reset starts at ``boot_addr``. Each block's ``target`` is the ``start_pc`` of the next block, so the stream of entries is a connected path until a back-end redirect.

Resolve
~~~~~~~

The back end resolves every control-flow instruction that it executes, correct or not, and every resolve of an entry arrives before that entry's commit. A resolve with ``mispredict`` set redirects the predictor to ``target``. A redirect that is not a branch (exception, interrupt, fence, trap) uses ``BR_NONE``. In the cycle that the back end sends a mispredict it stops resolving everything younger, so no resolve for a squashed entry arrives in a later cycle.

Port 0 and port 1 have no fixed age order. Age is decided by FTQ position (distance from the oldest uncommitted entry) and then by offset.

A resolve applies to the entry it names only when that entry is live (allocated and not yet committed) and the offset lies inside the entry:

* every offset up to and including the current end offset is inside, except that an entry truncated by an earlier mispredict excludes its end offset for further mispredicts;
* an entry truncated by a ``BR_NONE`` redirect at offset o holds only the instructions before o.

Any other resolve is ignored.

A mispredict resolve that applies truncates its entry at the instruction. The entry's end offset becomes ``off``. Its taken flag and target become those of the resolve (a ``BR_NONE`` redirect is recorded as a trap at ``off`` and holds no taken branch). Every younger entry is discarded, the allocate and issue pointers move to the entry after it, and the next prediction starts at ``target`` in the next cycle with the speculative state restored. A resolve without ``mispredict`` records the outcome of a known slot of the same branch type for training. A resolve without ``mispredict`` at an offset that is neither slot, or at a slot of another type (an aliased BTB entry), is ignored. A mispredict at a slot of another type truncates the entry as a branch the BTB did not know.

Commit
~~~~~~

A commit retires the oldest uncommitted live entry. A commit that does not name it is ignored. Commit port 0 is applied before port 1 in the same cycle, so both entries can retire together when port 1 names the entry after port 0's. A retired entry is trained later, in order, and its index is reused once it has been trained.

The back end commits every entry it received from the fetch port and did not see discarded, exactly once, after its last resolve. This includes an entry truncated by a ``BR_NONE`` redirect, even when none of its instructions retired. Only the branches before the redirect offset of such an entry are trained.

Maintenance
~~~~~~~~~~~

Operations run one at a time with a valid/ready handshake. ``maint_ready_o`` is high while the unit is idle: no sweep runs, no operation is pending and reduced mode is neither being entered nor left. An accepted operation records the commit position, waits until every entry committed before it has been trained and its table writes have landed, then sweeps the tables concerned and pulses ``maint_done_o`` in the cycle after the sweep ends. It never waits for uncommitted entries.

Entries allocated before the sweep ends write nothing to the swept tables. Those trained during the sweep are dropped by the sweep itself, and for the others the unit records the allocate position at the end of the sweep and drops the swept groups' writes of every entry before it. The swept tables give no prediction to blocks that read them during the sweep (the prediction note, Sweeps, gives the reads that straddle its start). A block that S0 fires in the last cycles of a sweep of the BTB group reaches the FTQ after the recorded allocate position, and the sweep mark of the prediction note (Sweeps) keeps it from writing the BTB.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - operation
     - effect
   * - flush all
     - reinitializes every prediction table, the IMLI outcome history and the L2 BTB included
   * - flush by ASID
     - invalidates micro-BTB, BTB and L2 entries whose ASID hash matches the operand's, at every privilege level, and clears the indirect tables
   * - fence.i
     - invalidates the micro-BTB, the BTB and the L2, and clears the indirect tables

From its transfer cycle until ``maint_done_o`` every operation closes the L2's activity window, so no block reads the L2, and its sweep empties the L2's victim queue (prediction note, L2 BTB).

The operation is accepted at the rising edge at which ``maint_valid_i`` and ``maint_ready_o`` are both high. The recorded commit position is the commit pointer in the cycle after the transfer, so entries that commit in the transfer cycle count as earlier ones. The sweep starts eight cycles after the first cycle, counted from the cycle after the transfer, in which the train pointer has reached the recorded position, because an entry taken by training in cycle e has every write landed by e+8 and the train pointer moves in cycle e+1. The groups of an operation stay swept for its whole length, so the indirect group is closed for all 1,024 cycles of a flush by ASID. ``maint_ready_o`` is low in the cycle after a transfer and in the cycle before the unit starts to enter or leave reduced mode, so a transfer never meets the start of either. It is also low in the cycle in which ``maint_done_o`` pulses and in the cycle in which ``pwr_ack_o`` changes, and rises in the cycle after. When a maintenance request and a power request both wait for a sweep to end, ``maint_ready_o`` rises in the first cycle after the sweep and the operation runs first.

The recorded allocate position is the allocate pointer in the first cycle after the sweep, so every entry written to the FTQ up to the last sweep cycle drops its writes to the swept groups. Each group keeps its own position, and a later sweep of the group replaces it. A back-end redirect that moves the allocate pointer below a recorded position lowers the position to the new allocate pointer, because entries allocated from there on came after the sweep and train normally.

The operand carries no privilege level, so flush by ASID drops the matching entries of every level. The BTB keeps the entries of other ASID hashes. Its sweep reads each row of both banks, invalidates the matching ways and writes the row back, which takes two cycles per row, and the micro-BTB drops its matching entries in the first cycle of the sweep. The other sweeps write one row per bank per cycle. The L2 sweeps its four banks in parallel, 256 rows in 256 cycles, or in 512 for flush by ASID, so it ends within the BTB's sweep and the bound below is unchanged. The speculative histories and the return stack are path state and are not touched. ``maint_done_o`` pulses at most 1,100 cycles after acceptance when commits keep up.

Reduced mode
~~~~~~~~~~~~

1. The power controller raises ``pwr_req_i``. When no sweep or operation is running, the unit parks the tagged TAGE, corrector, indirect and L2 groups (the reduced-mode groups). From the first parked cycle it stops reading and writing their tables, drops their queued writes and trains nothing into them. Once no block in S2 holds data read from a tagged TAGE macro, it gates the groups' clocks and raises ``pwr_ack_o``.
2. Prediction continues with the micro-BTB, BTB, bimodal table and return stack, and their training continues. Entries predicted before parking write nothing to the reduced-mode groups. While the L2 is parked no block reads it and no victim reaches it.
3. The controller lowers ``pwr_req_i``. The unit sweeps the reduced-mode groups back to their initial state while bimodal and BTB carry prediction. Entries allocated before this sweep ends write nothing to the reduced-mode groups, as after a maintenance sweep. In the cycle after the sweep ends full prediction resumes and ``pwr_ack_o`` falls.

Reduced mode saves the clock and access power of the parked groups and powers nothing down. The supply of the reduced-mode groups must stay on through the whole handshake, because the block has no switched rail and no isolation. A parked macro sees no enable. The contents of the reduced-mode groups must be treated as lost, and the wake sweep rewrites them before any stage reads them. In simulation the RAM wrapper and the corrector and indirect flops turn the parked contents to X, the wrapper through its ``pwr_off_i`` input, which synthesis leaves unconnected.

The groups' clocks are gated and ``pwr_ack_o`` rises in the cycle after the first cycle, from the first parked cycle on, in which S2 holds no block that read the tagged TAGE tables. The clocks stay gated until the wake sweep starts, and in its first cycle the reduced-mode groups turn from parked (``sweep.off``) to swept (``sweep.active``). The acknowledge stays high until the cycle after the wake sweep ends. Entries allocated before the wake sweep ends drop their writes to the reduced-mode groups as described for maintenance. When the groups are parked at reset, their clocks are gated from the second cycle out of reset and ``pwr_ack_o`` rises in the 513th, the cycle after the post-reset sweep.

When idle, the unit starts to park, or starts the wake sweep, in the third cycle after the first cycle in which ``pwr_req_i`` has its new value. Counting that first cycle as cycle n, ``maint_ready_o`` can still be high in n+1, and an operation accepted there runs first. It is low from n+2, and the groups are parked, or swept, from n+3. With no tagged block in S2, ``pwr_ack_o`` then rises in n+4. At a wake the sweep runs from n+3 to n+514, ``pwr_ack_o`` falls in n+515 and ``maint_ready_o`` rises in n+516.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - requests that meet
     - outcome
   * - two resolves of one entry in one cycle, neither a mispredict
     - both outcomes are recorded
   * - two mispredict resolves in one cycle
     - the older by FTQ position and then by offset wins. The other is dropped, because it lies after the winner
   * - a mispredict and a plain resolve in one cycle
     - the plain resolve is recorded if it is older than the mispredict and dropped otherwise
   * - an older branch of an entry resolves as a mispredict after a younger one
     - the entry is truncated again at the older branch
   * - a resolve at or beyond the current end of a truncated entry, or for an entry that is not live
     - ignored
   * - a commit that does not name the oldest uncommitted entry
     - ignored
   * - resolve and commit of one entry in one cycle
     - the resolve applies first
   * - back-end redirect in the same cycle as an S1 or S2 override
     - the back-end redirect wins and the S2 block is not written
   * - back-end redirect in the same cycle as a fetch transfer
     - the transfer completes. The fetch unit discards entries younger than the redirect, as the back end flushes it
   * - a victim read and the prediction read of S0 or a table write on one BTB bank
     - the victim read waits. A victim read of the bank that S1's block read leaves that block's data in place
   * - a BTB write that replaces a valid way before its victim is known
     - the write lands and the victim is lost and counted
   * - an L2 victim step and S0's L2 read on one L2 bank
     - the read proceeds and the step waits, unless the step has been refused twice in a row. Then the step takes the bank and the block goes without its L2 read, counted as a yield
   * - an L2 victim write and an L2 read of the same set in the next cycle
     - the read sees the written entry
   * - a trigger or an L2 slot while ``l2_hold`` is high or the L2 group is closed
     - the window stays closed
   * - a forced table write and a prediction read of the same bank
     - the write takes the bank and the stage that reads stalls one cycle. The read follows the write and sees the new value
   * - a table write and a prediction read of the other bank of the same table
     - both proceed in the cycle
   * - training and a maintenance sweep
     - training drains up to the recorded commit position first. Later entries write nothing to the swept tables
   * - a power request during a sweep or a maintenance operation
     - the operation finishes first, then the request is served
   * - a power request and a maintenance request in the same cycle while idle
     - the maintenance operation is accepted and runs first
   * - a maintenance request while reduced mode is active
     - served. The parked groups are not swept and are swept at wake
   * - a maintenance request while reduced mode is entered or during the wake sweep
     - ``maint_ready_o`` stays low until the acknowledge has risen, or until the wake sweep has ended
   * - a transfer in the first cycles out of reset
     - resolves and commits are ignored because no entry is live. ``maint_ready_o`` and ``pwr_ack_o`` are low until the post-reset sweep ends

Reset
-----

The unit has one clock domain, so a reset of the unit is a reset of the whole block. While the logic is in reset no port accepts a transfer: ``fetch_valid_o``, ``maint_ready_o``, ``maint_done_o`` and ``pwr_ack_o`` are low, and resolves and commits are ignored.

A reset of the unit alone voids every FTQ index. The back end must drop every FTQ index it holds when the unit is reset, and any resolve or commit that names an entry the FTQ does not hold is ignored. After reset every table is swept to its initial state, one row per bank per cycle. The post-reset sweep takes the first 512 cycles out of reset, and with ``pwr_req_i`` low ``maint_ready_o`` rises in the 513th. Reset empties the L2's victim queue and closes its activity window. Prediction falls through to the next window and training is dropped until the sweep ends. The first block, at ``boot_addr``, is written to the FTQ in the third cycle out of reset and offered at the fetch port from the fourth. When ``pwr_req_i`` is high as reset ends, the reduced-mode groups stay parked and out of the sweep, ``pwr_ack_o`` rises once the sweep of the other groups ends, and the parked groups are swept at wake. A controller that had seen the acknowledge before the reset may lower the request during the post-reset sweep. The acknowledge then stays low, and the parked groups are swept as at a wake right after the post-reset sweep. A reset in the middle of a maintenance operation, a power handshake or a wake sweep ends it without ``maint_done_o``, and the unit starts over with the post-reset sweep.

Obligations of the partners
---------------------------

* The back end resolves every executed control-flow instruction before committing its entry, and stops resolving younger instructions in the cycle it sends a mispredict.
* The back end changes privilege level or ASID only together with a redirect or a flush.
* The back end commits in order, each entry once, including entries truncated by a trap.
* The fetch unit keeps ``fetch_ready_i`` free of any combinational path from ``fetch_valid_o``.
* The power controller lowers ``pwr_req_i`` only after it has seen ``pwr_ack_o`` high, and raises it again only after it has seen ``pwr_ack_o`` low. It keeps the block powered in reduced mode.

Observation points
------------------

The testbench watches a few nets of the top-level wiring in ``bkw_bpu``. They are part of this specification, so the reference model can read every table in the state the RTL read it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - net
     - meaning
   * - ``early_rd``
     - ``bkw_rd_req_t``: S0 fires a block and reads the early tables (BTB, corrector, indirect base and tagged tables, S1 direction table) for ``pc`` in this cycle. The corrector and the indirect tables are read only while their groups are open. The bimodal table, also an early table, has its own read on ``bim_rd``
   * - ``bim_rd``
     - ``bkw_rd_req_t``: S0 fires a block and reads the bimodal table for ``pc`` in this cycle. It is set in every cycle of ``early_rd``, and also while the BTB group alone is swept
   * - ``late_rd``
     - ``bkw_rd_req_t``: S1 fires a block and reads the tagged TAGE tables in this cycle
   * - ``ind_rd``
     - ``bkw_ind_req_t``: S0 fires a block and reads the tagged indirect tables in this cycle, with the block's snapshot folds and path. The valid bit is set in the cycles of ``early_rd`` in which the indirect group is open
   * - ``s1_redirect``
     - S1 fires with a prediction that differs from S0's. The block that S0 fired in the same cycle is squashed
   * - ``s2_redirect``
     - S2 writes a block whose prediction differs from S1's. Every younger block in flight is squashed
   * - ``be_redirect``
     - a back-end mispredict applied in this cycle. Every block in flight is squashed and the S2 write of this cycle, if any, does not happen
   * - ``stall_early``
     - a forced table write takes a bank of an early table in which S0 holds a block, so S0 does not fire in this cycle
   * - ``stall_late``
     - a forced table write takes a bank of a tagged TAGE table that S1's block reads, so S1 does not fire in this cycle
   * - ``ftq_wr``
     - ``bkw_ftq_wr_t``: S2 writes entry ``idx`` with the block and its metadata
   * - ``btb_wr``, ``bim_wr``, ``tage_wr``
     - table writes as they reach the bank, one per table and cycle (``btb_wr`` is a row write with a lane per way) (``tage_wr`` is ``bkw_tage_wr_t [7:0]``, index 0 for table 1)
   * - ``train_valid``, ``train_ready``, ``train_entry``
     - the update engine takes the entry at the train pointer when both are high. ``train_entry`` shows the saved table values with the writes that landed after the entry's reads (prediction note, Training), up to two cycles before the first cycle in which ``train_valid`` is high for that entry. Later writes reach training through the training queue
   * - ``sc_wr``, ``imli_wr``
     - ``bkw_sc_wr_t`` and ``bkw_imli_wr_t``: corrector and IMLI outcome history writes of the rule stage of training, which land at the end of the cycle. ``sc_wr`` is indexed by table (0 bias, 1 to 4 global, 5 IMLI-SIC, 6 IMLI-OH) and slot lane
   * - ``ind_wr``, ``ras_train``
     - ``bkw_ind_wr_t`` and ``bkw_ras_train_t``: indirect table writes and return-stack training of the rule stage, which land at the end of the cycle
   * - ``sweep``
     - ``bkw_sweep_t``: groups being swept (``active``) or parked (``off``), and the groups whose writes the entry offered for training drops (``drop``). An entry taken by training while one of these is set for a group writes nothing to that group
   * - ``l2_hold``
     - the hold of the L2 from the transfer cycle of a maintenance operation to its ``maint_done_o``
   * - ``l2_trig``, ``l2_load``
     - the trigger registered in the cycle of a back-end redirect and seen by the L2 in this cycle, and the slot load of a block whose S1 slots include an L2 slot, in the cycle after its L2 read
   * - ``l2_rd``
     - ``bkw_l2_rd_t``: S0's block reads L2 set ``set`` in this cycle (``valid``), or goes without the read because a victim step takes the bank (``yield``)
   * - ``vic_rd``
     - ``bkw_vic_rd_t``: the update engine reads a main-BTB row on the side port in this cycle
   * - ``l2_vic``, ``vic_lost``
     - ``bkw_l2_victim_t``: the victims offered to the L2, by main-BTB way, in the cycle in which their record's write lands on ``btb_wr``, and a mask of the replaced ways of that write whose victim is lost
   * - ``l2_wr``, ``l2_vic_drop``
     - ``bkw_l2_wr_t``: a victim written into the L2 at the end of this cycle, and the mask of offered victims dropped at the full queue, by main-BTB way. Sweep writes are not shown

A block's early, bimodal and late reads see every table write of earlier cycles and none of later ones. A read takes place in every cycle in which ``early_rd``, ``bim_rd`` or ``late_rd`` is set, also when a back-end redirect or an S2 override squashes the block in that cycle, and it counts as a read. A read and a write of the same SRAM table in one cycle always use different banks. The flop tables (corrector, outcome history, indirect, S1 direction table) are read and written in the same cycle, and the read sees the entry as it was before the write. Writes of the post-reset sweep are not shown on these nets.

Bubbles
-------

A bubble is a cycle in which S2 writes no block to the FTQ (``ftq_wr`` low) while the FTQ has room. The FTQ is full in a cycle when it still holds 48 blocks written on ``ftq_wr`` before that cycle, counting those that no earlier cycle has discarded by a back-end redirect or handed to training (``train_valid`` and ``train_ready`` both high). S2 stalls on this condition (prediction note, FTQ), and a full cycle is not a bubble. The bubbles of a block are those between its FTQ write and the next FTQ write, whether the block is taken or not.

Without a stall, S0 reads a block (``early_rd``) two cycles before its FTQ write and S1 fires it in the cycle before. The source of the block is the last stage that changed its prediction, which the redirect nets show. Each source has its own bound:

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - source
     - block
     - bubbles
   * - micro-BTB hit
     - predicted taken by a micro-BTB hit in S0, with no ``s1_redirect`` in the cycle before its FTQ write and no ``s2_redirect`` in the cycle of the write
     - 0
   * - main-BTB hit
     - ``s1_redirect`` in the cycle before its FTQ write (S1 override), and no ``s2_redirect`` in the cycle of the write
     - at most 1
   * - override
     - ``s2_redirect`` in the cycle of its FTQ write (S2 override), with or without an S1 override before it
     - at most 2

A micro-BTB hit is an entry that predicts the block taken in S0 after the veto (prediction note, Micro-BTB). An entry whose counter (0 or 1) or whose veto calls the block not taken is a micro-BTB miss, and its block is held to the main-BTB and override bounds. A hit whose prediction S1 or S2 changes is held to the bound of the stage that changed it, like a miss. The requirement states the bounds for taken blocks, and a block that is not taken is held to the bound of its source in the same way, so a fall-through that S1 and S2 keep costs no bubble.

Without a stall the counts are exact, because a stage that disagrees restarts S0 in the next cycle (prediction note, Pipeline). ``s1_redirect`` and ``s2_redirect`` are raised exactly when the stage's prediction differs from the one before it, and S0's prediction for a block shows as the ``pc`` of ``early_rd`` in the cycle after the block's read. A verifier can therefore check the redirects of every block against the micro-BTB, veto and S1 direction table rules of the prediction note, as well as its bubbles.

A block is held to its bound only when no cycle from its early read up to and including the next FTQ write has a stall, that is, a cycle in which

* the FTQ is full;
* a forced write stalls S0 or S1 (``stall_early`` or ``stall_late``);
* a table group is swept (a bit of ``sweep.active`` set);
* a back-end redirect is applied (``be_redirect``).

A parked group is not a stall, so the bounds hold in reduced mode.

Over the trace suite the bubbles average at most 0.6 per taken branch. The average counts every bubble after any block, taken or not, and divides the sum by the number of taken blocks written to the FTQ, wrong-path blocks included. Blocks that are not held to a bound count too, so bubbles in forced-write stalls and sweeps are in the average. Only the restart after a back-end redirect is left out. The bubbles after the last block written before the redirect are dropped, and counting resumes with the first FTQ write after it, as it starts with the first FTQ write after reset. Bubbles and taken blocks are summed over the five trace programs of the accuracy target (prediction note, Accuracy baseline) as ``make test`` runs them, and the suite figure is the quotient of the two sums.
