Design review
=============

The plan was reviewed twice before design work, and its L2 BTB section once more before that feature was built, by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. The tables below keep each failing case, its severity, the fix now in the specification and what covers it. Tests named ``top_*`` are top-level tests of ``dv/tests/top.list``, and ``unit-*`` names a unit testbench.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Slot 0 at offset 3 and slot 1 at offset 10 of one entry both mispredict, in one cycle or offset 10 first. The FTQ truncates at 10 and loses the redirect from offset 3
     - high
     - Mispredicts are ordered by FTQ position and then offset. A later mispredict before the current end truncates again, one at or beyond it is ignored
     - ``unit-ftq``, ``top_r1``
   * - R2
     - Entry 7 mispredicts, entry 8 is reallocated three cycles later, and a late wrong-path resolve of the old entry 8 truncates the new one
     - high
     - The back end stops resolving younger entries in the cycle it sends a mispredict. Same-cycle younger resolves lose the age compare
     - ``unit-ftq``, ``top_r2``
   * - R3
     - A call commits and frees its speculative return-stack entry, 64 pushes lap it, and every return above it mispredicts
     - high
     - Checkpoints hold the stack depth. A top is used only while it is live and the depth stored with its entry equals the state's depth. Otherwise the committed array at the depth supplies the return address and no link is followed. The depth check was added when the case was worked through the built stack, because the lapping leaf call reuses the freed entry while that entry is live again
     - ``unit-ras``, ``top_r3_ras_lap``, and ``top_r3_ras_lap_slow`` with the lapping leaf call still in flight, so that the depth check decides
   * - R4
     - IMLI updated only by taken branches: a micro-BTB hit on a block whose slot 0 is a not-taken backward branch costs a bubble every iteration
     - high
     - The IMLI counter counts the branches the prediction knows plus the resolved branch. Micro-BTB entries carry the clear and increment bits
     - ``unit-hist``, ``unit-ubtb``, top-level random tests through the reference model
   * - R5
     - The IMLI-OH bits were read at the same edge as the counter they select, and training recomputed them after the branch's own commit had changed them
     - high
     - The outcome history is read in S0 from flops, and each slot's two bits are stored in the FTQ entry
     - ``top_r5_oh_bits`` (trained slots whose kept bit at j was overwritten after their S0 read, with the IMLI-OH row of their training write checked against the kept bits)
   * - R6
     - A taken indirect call that misses the micro-BTB had no target before S2, and a slot-1 indirect behind a taken slot 0 had none at all
     - high
     - The indirect base table is read with the early tables and the tagged tables whenever a slot is indirect
     - ``unit-ind``, ``top_r6_ind_base``
   * - R7
     - Twenty committed ASID-5 entries wait for training when a flush by ASID 5 sweeps, then fill the BTB with ASID-5 targets
     - high
     - An operation waits until every entry committed before it is trained and written, and entries allocated before the sweep ends write nothing to swept tables
     - ``unit-pm``, ``top_maint_flush_asid``, ``top_maint_flush_all``, ``top_maint_fence_i``
   * - R8
     - A user jump commits, an ecall switches to supervisor, and the fill lands with the kernel's privilege and ASID hash
     - high
     - The FTQ entry keeps the privilege and ASID hash of its prediction, and fills use them
     - ``unit-btb`` (training rule), ``top_r8``
   * - R9
     - After a lone reset the back end commits an entry the empty FTQ never held, and training copies stale metadata
     - high
     - A lone reset voids every FTQ index and resolves or commits for entries that are not live are ignored. The acknowledge is low in reset
     - ``unit-ftq``, ``unit-pm``, ``top_r9``, ``top_reset_mid``, and for a reset in the middle of a maintenance operation, a power handshake and a wake sweep ``top_reset_mid_maint``, ``top_reset_mid_pwr`` and ``top_reset_mid_wake``, and with live return-stack entries ``top_reset_mid_calls``
   * - R10
     - Storage of 55.8 KB against about 45 KB
     - high
     - Short-target BTB ways, narrower TAGE tags and corrector counters, smaller indirect tables with a region table. 47.9 KB, and 47.9 KB still with the valid bits that the tagged indirect entries gained (target note)
     - storage table in the README
   * - R11
     - Resolve port to restored history took 4.5 ns through a 48-to-1 checkpoint multiplexer and a 1,024-to-1 ring read
     - high
     - Every FTQ entry keeps the leaving bits of its own insertion, and each resolve port has its own checkpoint multiplexer in parallel with the age compare. Synthesis still showed -812 ps into the history, so the repair is now registered per port and applied in the next cycle, chained with S0's own update
     - ``top_r11`` (restore in the next cycle), ``unit-ftq`` and ``unit-hist`` (deferred repair), ``make synth``: the design meets 2.5 ns by synthesis's layout estimate with 91 ps to spare, and neither the history nor the resolve port is on the worst paths that the README names
   * - R12
     - Each TAGE entry spanned two macros, and the random trace gave about 2.75 tagged enables per conditional branch
     - high
     - Counter, useful bit and low tag bits share one column. Allocation is throttled and aging paced, a provider that agrees with its alternate keeps its counter, and a weak provider that was right makes no allocation attempt. The forced-write path is in the update engine now
     - ``unit-update``, ``unit-tage``, ``top_r12`` (forced writes). The write rate is measured by every top-level test. With the write-rate rules of TAGE training it meets the 0.3 target over the trace suite and misses it on three traces alone, which the README lists
   * - R13
     - A one-block loop mispredicts at cycle r and its next instances read the same entry before the write lands near r+12
     - high
     - Training from the newest queued value and from saved values kept current with landed writes. The planned early-correction buffer was built and measured and is left out, because it did not lower the trace MPKI (direction note, Early correction)
     - queued-value forwarding in ``unit-update`` and ``unit-btb``, ``top_stale_train``, and the trace ratios to the immediate-training model (``make test``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A load at offset 0 of entry 12 traps, entry 12 is truncated and stays live, and a back end that commits only retired instructions never commits it, so the FTQ fills and prediction stops
     - high
     - The back end commits an entry truncated by a ``BR_NONE`` redirect exactly once, and only branches before the redirect offset are trained
     - ``unit-ftq``, ``top_trap``
   * - S2
     - A mispredict after the enclosing call has committed restores the committed top of the checkpoint, and the return reads the caller's own return address
     - high
     - Checkpoints hold the speculative depth instead of the committed top. The committed array is indexed by depth modulo 32
     - ``unit-ras``, ``top_s2_ras_commit``
   * - S3
     - The outcome bit at (PC, j-1) is overwritten by the current outer iteration before j is predicted, so IMLI-OH reads the wrong iteration depending on commit timing
     - medium
     - A speculative 16-bit vector keeps the bit read at j for the next inner iteration, checkpointed with the IMLI counter
     - ``top_s3_vector`` (predictions whose j-1 bit differs from the outcome history at j-1 at their S0 read), ``top_imli_loop_exit`` (loop-branch redirects that restore a non-zero IMLI count and vector)
   * - S4
     - A one-block loop misses the BTB twice before the first fill lands. The second training no longer sees the first fill and fills a second way, and counters lose updates the same way
     - high
     - The FTQ applies every landed table write to the saved values of the entries that read before it, blocks in S1 and S2 included, and the training queue supplies the writes that have not landed. Three narrow cases where training cannot see the current row remain and are listed in the README
     - ``top_stale_train`` (a loop with 20 or more iterations in flight before the first trains), ``unit-ftq`` (patching), ``top_tight_loop`` (a second way filled for a held branch fails the test), and the model's check that every table write changes its row
   * - S5
     - A micro-BTB hit that TAGE predicts taken against a not-taken bimodal entry is squashed by S1 and restored by S2, two bubbles for a correct hit
     - medium
     - When the BTB confirms the micro-BTB's branch and target, S1 keeps the micro-BTB's directions and only S2 may change them
     - ``top_s5_ubtb_keep`` (a TAGE-taken, bimodal-not-taken branch on a micro-BTB hit costs no bubble), and the bubble-by-cause check of every top-level test

Review of the bubble changes
----------------------------

The micro-BTB's direction counter and replacement, the S1 direction table and the early read of the tagged indirect tables were reviewed before their RTL, by a reviewer who had only the requirements, the plan and the change. The findings below refer to the specification as it was first written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B1
     - The S1 direction table came before the micro-BTB keep rule. A stale or aliased table entry that says not taken overturns a correct micro-BTB hit in S1, and S2 restores it, two bubbles on a correct hit
     - high
     - The keep rule comes first, so the table only serves blocks without a confirmed micro-BTB hit
     - the bubble-by-cause check of every top-level test (a micro-BTB hit that S2 keeps must cost no bubble)
   * - B2
     - The index XORed ``path[7:0]`` with ``path[15:8]``, so a taken-branch pattern of period one, two or four cancelled out and every iteration of a short loop used one entry, which then lagged two cycles behind S2
     - high
     - The index also takes the snapshot's IMLI count, and the older half of the path is rotated
     - ``top_short_loops`` (re-entry without a bubble, exit at most two)
   * - B3
     - A block that reads no tagged table (reduced mode, a TAGE sweep) gets its S2 direction from the bimodal table, and a table entry from before could only add overrides
     - medium
     - The table is used only for blocks that read the tagged tables
     - ``top_pwr_inflight``, ``top_random_pm_1`` to ``top_random_pm_3`` (bubble check during reduced mode)
   * - B4
     - The text said the micro-BTB looks a trained block up in S2 while its write lands a cycle later, so two close trainings would miss each other and duplicate an entry
     - medium
     - The text now says what the unit does: the lookup, the victim choice and the counter update take place in the registered stage against the entries of that cycle. An assertion checks that at most one entry matches
     - ``unit-ubtb``, the micro-BTB's assertions in every top-level test
   * - B5
     - A micro-BTB training that lands in a cycle of a BTB-group sweep or a flush by ASID had no stated outcome
     - low
     - The clear wins, and the training is dropped (for a flush by ASID, only one of the matching hash)
     - ``unit-ubtb``, ``top_maint_flush_asid``, ``top_maint_fence_i``
   * - B6
     - Replacement was called unobservable, but an evicted block pays a bubble with an S1 redirect, so a model without a capacity limit cannot check the bubbles of a hit
     - medium
     - Replacement is specified exactly (lowest invalid entry, else the lowest entry whose used bit is clear) and modelled by the bubble check
     - the bubble-by-cause check of every top-level test
   * - B7
     - A matching entry with counter 0 or 1 predicted a fall-through with no operation, while S1 clears the IMLI count for the not-taken backward branch, one bubble on every instance
     - low
     - Such an entry predicts ``imli_clear`` when the stored block's ``imli_inc`` or ``imli_clear`` bit is set
     - ``unit-ubtb``, ``top_imli_loop_exit``
   * - B8
     - The size of the early-correction buffer left the configuration struct while the plan still has the buffer
     - medium
     - None. The buffer was left out after measurement (direction note, Early correction), and nothing read the field
     - not applicable
   * - B9
     - The keep rule did not say whether the micro-BTB's target is compared with the BTB's target or with the slot's S1 target, which differ for returns and indirect slots
     - low
     - The slot's S1 target, after the return-stack and indirect replacements, is compared
     - ``top_r6_ind_base``, ``top_stable_switch``
   * - B10
     - The ``early_rd`` row, the sentence on banks and the storage figures did not include the new table
     - low
     - Updated in the interface note and the README
     - not applicable

The veto of a micro-BTB hit by the S1 direction table, and the table's growth to 1,024 entries, were reviewed the same way before their RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - A vetoed hit still counted as a hit, so S1's keep rule turned every veto back to taken, and a loop exit still cost two bubbles
     - high
     - A vetoed hit is a miss. S1's keep rule does not apply to its block, and the bubble bounds count it as a micro-BTB miss
     - the bubble-by-cause check of every top-level test, ``top_short_loops``
   * - C2
     - A single not-taken exit of a loop whose trip count changes from run to run vetoed the correct hit of the next run, two bubbles on every run
     - high
     - The veto needs a stable entry, one whose last two writes in the same context gave the same directions
     - ``unit-s1_dir``, the bubble-by-cause check of the trace tests
   * - C3
     - The veto puts a 1,024-entry read beside the micro-BTB compare on S0's one-cycle next-PC loop, with no timing figure
     - high
     - The veto read is indexed from registered state only and runs in parallel with the compare. The loop is timed by ``make synth``
     - ``make synth``
   * - C4
     - Taking no hit in the cycle after a back-end redirect also took the S1 direction table away from the first block after every mispredict
     - medium
     - Only the veto read loses that cycle. S1's read keeps S0's repaired state, as every early table does
     - ``unit-s1_dir``, the bubble-by-cause check of every top-level test

L2 BTB review
-------------

The L2 BTB plan was reviewed by one reviewer who had no part in it, hunting faults in ordinary operation, at limits and mode changes, and against the budgets. L6 was found while the plan was turned into the specification, before any RTL was written, and L7 when the victim queue was to be proved. The redesign below removed the prefetch buffer, the region reads and the maintenance epoch, so the fixes of L1, L3, L5 and L7 are no longer in the design, and of L6's fix only the entry format remains, because the L2 set is now a remap of the main BTB's set and tag. The rows are kept as they stood at release 1.1, and the tests they name were reworked for the redesign or removed (``top_l2_buf_train``, ``top_l2_close_buffer``).

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - A cold taken branch redirects, and S0 reads the target window and the ones after it before any fill into the main BTB's ways could land, because a fill needs a probe and a write on a bank that S0 leaves free only every other cycle
     - high
     - Prefetched windows go into a 32-record prefetch buffer in flops, looked up from S0's PC register and taken in S1 when no main way hits. Four banks read four windows per cycle. Direct jumps and calls found in a region open their target's region, one level deep. The baseline makes records visible after the best-case latency
     - ``top_l2_cold_chain``, ``unit-btb``, ``unit-l2btb``, ``trace_large_spread``
   * - L2
     - An inclusive 8K-entry L2 adds 360,448 bits, half of them copies of the main BTB
     - high
     - An L2 of 4,096 entries written with main-BTB victims, 176,128 bits, counted on its own line
     - the storage table of the README
   * - L3
     - A prefetch fill and a queued training fill install one branch in two ways of a set and lose another
     - medium
     - Prefetching never writes the main BTB's ways. A buffer slot enters the ways only through its block's training fill, which treats it as a slot of no way and sees landed and queued writes
     - ``top_l2_victim_chain``, ``top_l2_buf_train``, ``top_l2_fill_collide``, ``update_rule``, the duplicate-branch check of the scoreboard on every BTB write
   * - L4
     - A dropped or delayed L2 write changes which way a later victim replaces, so the model's L2 drifts from the unit's
     - medium
     - The model replays the L2's writes, victims and records with their cycles and checks each against its own main BTB and L2
     - the scoreboard's replay of ``l2_vic``, ``l2_wr`` and ``pf_rec`` in every top-level test, ``top_l2_victim_drop``, ``top_l2_close_victims`` (a full queue with drops), ``l2btb_prove``
   * - L5
     - A region read in the macro, or a trigger, in the cycle a flush by ASID is accepted installs its hit after the clear, and a branch of the flushed process comes back after done
     - medium
     - Triggers, region reads and records carry the maintenance epoch. From the transfer cycle to done the L2 takes no trigger and installs no record, and the buffer, filter and pending reads are cleared
     - ``top_l2_maint_flush_asid``, ``top_l2_maint_fence_i``, ``top_l2_maint_flush_all``, ``unit-l2btb``, ``unit-pm``, ``pm_prove``
   * - L6
     - A victim read from the main BTB has only its set hash and 8-bit tag, and a short way only target bits 12:1, so its window address, the L2 set and tag of a window-indexed L2, and target bits 20:13 cannot be formed
     - high
     - The L2 uses the main BTB's set and tag hashes and keeps the evicted target field with a long-form flag. A region read forms each window's set and tag from its address, and a record rebuilds the target against the window. Four consecutive windows still fall in four banks unless the group crosses a multiple of 1,024 windows, where a colliding window is not read
     - ``unit-l2btb`` (a group across a bank collision), ``trace_large_spread``
   * - L7
     - Region reads take the L2 banks before the victim queue without limit, so back-to-back triggers keep the head victim from its bank and no bound on its write can be given
     - medium
     - After two cycles in a row in which a region read refuses a victim step, the next region read waits one cycle. A victim accepted with n queued is written within 7n + 6 cycles (7 with an empty queue) unless the L2 group closes
     - ``l2btb_bound``, ``a_vic_bound``, ``top_l2_close_victim_bound``, ``unit-l2btb``

L2 BTB redesign review
----------------------

The first L2 BTB removed about 1% of the mispredicts it was built for, because its region records reached the prefetch buffer after S0 had passed their windows. Its plan was rewritten: the L2 is read beside the main BTB under an activity window, training moves its slots into the main BTB, the main-BTB tag folds in the set's bits (F1) and a block read during a sweep fills nothing (F2). One reviewer who had no part in the rewrite read it with the requirements and the whole plan. The prefetch buffer, region reads, recent-region filter and maintenance epoch of rows L1, L3, L5, L6 and L7 are gone with it, and the tests that covered them were reworked for the new design.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L8
     - Window W keeps a not-taken conditional in a main way while its taken jump was evicted to the L2. A late select that takes the L2 only when no main way hits keeps the main slots, the jump mispredicts, and its fill evicts another window's branch, which then repeats the pattern. Most evictions leave a window partly resident, so the goal was out of reach
     - high
     - The L2's hitting ways are four further candidates of S1's slot rule, a main way wins at the same offset, and the FTQ entry records each slot's source (``meta.btb.slot_l2``)
     - ``top_l2_mixed_window``, ``unit-btb`` (ties of main and L2 ways at one offset), the scoreboard's check of the L2 slots of every FTQ write, the assertion ``a_main_wins`` in every simulation
   * - L9
     - W's L2 conditional at offset 3 and taken jump at offset 12 both map to way 3 of a full set. One row write lands one of them, and if it is the conditional the jump mispredicts again
     - medium
     - The final taken branch is placed first. Each further slot takes a way the record has not used, an invalid way first, else its own replacement way, or is skipped. A record is one row write with a lane per way
     - ``top_l2_move_two``, ``unit-btb_train`` (two moves into a full set, a move skipped for lack of a way), ``update_rule``, the scoreboard's check of every BTB row write
   * - L10
     - Records for windows A and B both move into way 3 of set X in consecutive cycles. B's victim copy was read before A's write landed, so A's victim is offered twice and A's branch is lost
     - medium
     - The victim comes from the newest older queued record that writes that way, else from a read of the set made after the record was formed (the engine's side read or S0's read for a block), else it is lost and counted. A fill is never held back for its victim
     - ``top_l2_move_back_to_back``, ``top_l2_victim_chain``, ``unit-update`` (victims from queued records, side reads and S1 rows, and lost when the write lands first), ``update_prove``, the scoreboard's check that every offered victim equals the way it replaced
   * - L11
     - Two processes whose ASIDs share a hash run different programs at one address. B's window hits A's L2 conditional at an offset where B has an add. Nothing resolves there, yet training would move the phantom branch into the main BTB
     - medium
     - Only L2 slots with a recorded outcome of their type, and before the trap offset of a trapped entry, are moved
     - ``top_l2_phantom``, ``unit-btb_train`` (an L2 slot without an outcome, a trapped entry), the scoreboard's check of every BTB row write
   * - L12
     - 392,352 + 176,128 bits is 69.4 KB against the first build's about 45 KB
     - medium
     - Not changed. The L2 is the later-work item of the requirement, and a second-level BTB is SRAM that the first build does not have. The README gives the totals with and without it
     - the storage tables of the README

Faults of the released block
----------------------------

Three faults of release 1.1 were found after its landing, by a trace that aliased, a directed test that failed at one simulator seed and a look at what the testbench imports. They were fixed before the L2 BTB rework. Three more were found after the rework, by a long random run, a reading of the netlist against the notes and a check of the retired mutant rows, three by the equivalence proofs of the routed netlist, one by runs with redirects several cycles apart, and one by runs that enter reduced mode often while victims are queued.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - The tag was ``pc[32:25] ^ {2'b0, pc[38:33]}`` and the set ``pc[14:5] ^ pc[24:15]``, so windows W and W ^ 0x8020 of one program share set and tag and predict each other's branches, also at plain instructions. Most of trace_large_footprint's MPKI ratio of 1.101 on its full run came from it
     - high
     - The tag folds in ``pc[22:15]``, so set and tag name one window of any aligned 8 MiB region
     - ``top_btb_tag_alias`` (fails on a copy with the old tag by its own redirect count), ``unit-btb``, ``unit-l2btb``, ``top_random_high``, the full run of ``trace_large_footprint`` (``make test-full``)
   * - F2
     - A block that S0 fires in the last cycles of a flush-by-ASID sweep reads no way, reaches the FTQ after the recorded allocate position and trains as if its set were empty, so its fill overwrites a kept branch or holds it in a second way (``top_bim_keep_flush_asid_3``)
     - high
     - The entry carries ``meta.btb.swept`` when a sweep voided its BTB read, and a marked entry forms no BTB write and gives the L2 no victim
     - ``top_sweep_end_flush_asid`` (fails without the mark), ``top_sweep_end_fence_i``, ``top_sweep_end_held`` (fails when the mark is not carried through S2), ``top_bim_keep_flush_asid``, ``top_bim_keep_flush_asid_3``, ``top_l2_random_pm_1``, ``update_rule``, the assertion ``a_swept_no_btb_record`` in every simulation, cover points ``btb_train_swept``, ``btb_train_swept_asid`` and ``btb_swept_held``, mutant row M116
   * - F3
     - The reference model, the unit testbenches and the formal harnesses called the package's hash and rule functions, so a fault in one changed the design and its expected values together and no test could see it
     - high
     - The testbench keeps its own rules and hashes in ``bkw_ref_rules_pkg``, written from the notes, and imports only sizes, types and constants from the design package, by name, so a call of a design function does not compile there
     - faults planted in copies of ``btb_tag``, ``rebuild_target``, ``trained_off`` and ``imli_vec_apply`` (doc/results.rst, Faults of the released block), mutant rows M110 to M115
   * - F4
     - Redirects at 13860, 13861 (two mispredicts, the older wins) and 13862, with four BTB records of S0's set formed just before. The restart cycle held every early write below its bound, so the writes reached their forcing age together, and once the restart flag had dropped each one took S0's bank while S0 still held the first block. S0 stalled in 13863 to 13866 and fired the block four cycles late
     - medium
     - A redirect cycle lands the oldest write of each early table whatever its age, because S0's block of that cycle is discarded. The hold lasts until S0 fires, and in it a write takes S0's bank only at its bound. The third restart within one unbroken backlog of early writes in S0's bank can still be late (F10, known issue)
     - ``top_restart_burst`` (fails before the fix, 60 late restarts), ``top_triple_redirect``, ``top_redirect_bursts_2``, ``top_redirect_bursts_1`` and ``top_alternate_redirects`` (known, they measure the remaining case), ``unit-update``, the update engine's proofs, the assertions ``a_restart_no_stall``, ``a_restart_hold``, ``a_restart_btb_bank``, ``a_restart_bim_bank`` and ``a_redirect_lands``
   * - F5
     - The notes said that reduced mode powers the tagged, corrector and indirect memories down and that the power controller may then remove their power. The RAM wrapper reads its power-down input in simulation only, the ASAP7 macros have no such pin, and the layout has one supply and no isolation, so a controller that did so would float the macro outputs into the read multiplexers
     - high
     - No fix of the design. The notes now say what the netlist does, and the power-down is listed as not built (README, known issues)
     - reading of the wrapper, the macro LEF pins and the platform's power grid
   * - F6
     - Mutant row M31 left the table as a row whose line is gone, while its text still stood in the prediction pipeline, and its waiver held that the fault cannot be seen
     - medium
     - The row is back at its line. The fault makes every micro-BTB entry compressed, so a four-byte call gives S0 a short return address and S1 a bubble to repair it, which the bubble check counts
     - ``top_random_1`` kills M31 (``make mutants``)
   * - F7
     - Global placement's timing repair dropped the inverter behind input ``s1_upd_i[2]`` of ``bkw_hist`` and put one inverter on each side of the port instead. The design kept its function, but the port carried the complement of its signal, so the routed unit alone wrote the S1 step's IMLI vector bit of entry 8 into entry 9 and its proof against the RTL failed at ``spec_o`` bit 26
     - medium
     - The layout keeps the netlist's inverters during global placement (tools notes, Layout)
     - ``make pnr-equiv-bkw_hist`` on the new layout, where the previous flow failed
   * - F8
     - Eight reads of the update queue by a 5-bit slot number could pass its 17 slots, which gives x in simulation and any value in the netlist. The proof of ``bkw_update`` against its RTL ended without an answer on the synthesized and the routed netlists
     - medium
     - Every read by slot number is a decoded mux that gives zeros past the queue. Every slot number in use lies below 17, so the ports behave as before
     - ``make synth-equiv-bkw_update``, ``make pnr-equiv-bkw_update``, ``unit-update``, mutant rows M49, M97 and M124
   * - F9
     - A timing repair after global placement rebuilt logic on both sides of the ports between ``bkw_tage`` and ``bkw_pred_pipe`` with no report of a new port. The routed ``bkw_pred_pipe`` formed ``ftq_wr_o`` bit 715 from ``tage_meta_i`` bit 8 where its RTL takes bit 57, and the routed ``bkw_tage`` drove ``meta_o`` bit 57 from rebuilt cells, so both unit proofs and the top proof failed. The top proof with ``bkw_tage`` kept whole passed on that layout
     - medium
     - The repair of clock tree synthesis rebuilds no logic, and the repair after global routing still does (tools notes, Layout). Two other layouts were stopped after the repair of global routing, where they missed setup at WC: keeping every gate from global placement on by 200 ps, and rebuilding no logic after global placement by 90 ps
     - ``make pnr-equiv`` on the new layout, all 16 proofs
   * - F10
     - Groups of three redirects 3 to 7 cycles apart, with training writing S0's BTB set in nearly every cycle, can make the third restart late, in 117 of 1,037 groups and by up to 27 cycles in ``top_spaced_redirects`` (``make test``). The notes had listed late restarts after redirects in alternate cycles only
     - medium
     - No fix of the design. The prediction note (Update engine) states the pattern, the third restart within one unbroken backlog whatever the spacing, and the largest delay, 54 cycles, and the known issues give the measured figures
     - ``top_spaced_redirects`` and ``top_restart_longest`` (known) check every late restart against the rule, and ``top_spaced_bursts_1`` and ``top_spaced_bursts_2`` (known) check its place in the burst and the limit of 54 cycles
   * - F11
     - A victim is taken into an empty queue in cycle n-4, S0's blocks read its L2 bank in n-3 and n-2 and again in n+1 and n+2, and ``pwr_req_i`` rises in n. Reduced mode parks the L2 in n+3, the victim's bound cycle, so the victim is cleared unwritten, as the prediction note says. The bound check ``a_vic_bound`` counted that closed cycle as a missed bound and failed the run
     - low
     - No change of the design. The check's reference queue no longer counts a cycle in which the L2 group is closed, the cycle that clears both queues. The update engine's unit model treats a parked table as closed, as a swept one
     - ``top_l2_park_victim_bound`` (fails before the fix, 37 parks in a head victim's bound cycle), ``unit-l2btb`` (a park and a sweep in the bound cycle of a forced write), ``top_l2_close_victim_bound``
