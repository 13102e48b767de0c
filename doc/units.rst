Units
=====

``bkw_bpu`` only wires the units together. Every unit takes ``parameter bkw_cfg_t Cfg = BKW_CFG``, a clock ``clk_i`` and the synchronized reset ``rst_ni``. Types are those of ``bkw_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - unit
     - job
   * - ``bkw_pred_pipe``
     - S0 to S2 valid, stall and squash, next-PC selection, redirect and override arbitration, the update source for the speculative state
   * - ``bkw_pred_form``, ``bkw_pred_options``, ``bkw_pred_dir``
     - block formation from two slots, the four direction options of S1 and S2 with their late return and indirect targets and their compare with the stage before, and the S2 direction of each slot with the corrector's metadata
   * - ``bkw_ubtb``
     - 32-entry fully associative micro-BTB with direction counters and not-recently-used replacement, looked up in S0 and trained from S2
   * - ``bkw_s1_dir``
     - 1,024-entry S1 direction table in flops with a stable bit per entry, read twice in S0 (for S1 and for the veto of a micro-BTB hit) and written by every block that S2 writes
   * - ``bkw_btb``, ``bkw_btb_train``
     - main BTB lookup, slot selection from the main and L2 ways, row reads on the RAM wrapper's side output for victims, and the training rule with the moves of L2 slots
   * - ``bkw_bimodal``, ``bkw_bim_train``
     - bimodal table and its training rule
   * - ``bkw_tage``, ``bkw_tage_train``
     - eight tagged TAGE tables with S1 hashing and S2 provider selection, and their training rule with its state
   * - ``bkw_sc``
     - corrector tables in flops, S0 read, S1 sums and threshold compares, training rule with the threshold state
   * - ``bkw_imli``
     - IMLI outcome history in flops, read in S0 and written by training
   * - ``bkw_ind``
     - indirect base, tagged and region tables in flops, S0 read of the base and tagged tables with the provider picked for S1, training rule in the rule stage
   * - ``bkw_ras``
     - return-stack pointers, speculative and committed arrays, the return addresses of S0 and S1, training in the rule stage
   * - ``bkw_hist``
     - global ring, path history, folds, IMLI counter, leaving bits and the one update function
   * - ``bkw_ftq``, ``bkw_ftq_snoop``, ``bkw_ftq_record``, ``bkw_ftq_patch``
     - 48 entries, fetch port, resolve and commit ports, back-end redirect, training read-out, and the landed table writes that keep the saved values current
   * - ``bkw_update``, ``bkw_train_fwd``
     - forwarding and rule stages of training, 16-entry training queue, bank steering and forced writes, victim capture for the L2
   * - ``bkw_l2btb``
     - 4,096-entry L2 BTB in four banks, activity window, S0 read beside the main BTB, victim queue with read-modify-write
   * - ``bkw_pm``
     - post-reset and maintenance sweeps, clock enables, maintenance and power handshakes, L2 hold
   * - ``bkw_sram_1rw``, ``bkw_rf_1r1w``, ``bkw_clock_gate``, ``bkw_reset_sync``
     - wrappers for RAMs, clock gates and the reset synchronizer

Connections
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 18 18 44

   * - net
     - type
     - from, to
     - meaning
   * - ``s0_blk``
     - ``bkw_rd_req_t``
     - pipe, update
     - S0 holds a block (valid even when it does not fire). The update engine derives the early banks in use from its PC
   * - ``s1_blk``
     - ``bkw_rd_req_t``
     - pipe, update
     - S1 holds a block that reads the late tables. The update engine derives the late banks in use from its PC
   * - ``early_rd``
     - ``bkw_rd_req_t``
     - pipe, tables
     - S0 fires and reads the early tables
   * - ``bim_rd``
     - ``bkw_rd_req_t``
     - pipe, bimodal
     - S0 fires and reads the bimodal table, in every cycle of ``early_rd`` and during a sweep of the BTB group alone
   * - ``late_rd``
     - ``bkw_rd_req_t``
     - pipe, tables
     - S1 fires and reads the late tables
   * - ``ubtb_lookup``, ``ubtb_resp``
     - ``bkw_rd_req_t``, ``bkw_ubtb_resp_t``
     - pipe, ubtb
     - combinational S0 lookup
   * - ``ubtb_train``
     - ``bkw_ubtb_train_t``
     - pipe, ubtb
     - the block S2 writes, with its operation bits
   * - ``s1_dir_rd``, ``s1_dir_resp``
     - ``bkw_s1_dir_rd_t``, ``bkw_s1_dir_resp_t``
     - pipe, s1_dir
     - combinational S0 read at the block's index and tag, valid with ``early_rd``. S1 keeps the result in its payload
   * - ``veto_rd``, ``veto_resp``
     - ``bkw_s1_dir_rd_t``, ``bkw_s1_dir_resp_t``
     - pipe, s1_dir
     - combinational S0 read for the micro-BTB veto, at ``pc_q`` with the registered path and IMLI count. Valid unless the BTB or bimodal group is closed or a back-end repair is pending, whether S0 fires or not
   * - ``s1_dir_wr``
     - ``bkw_s1_dir_wr_t``
     - pipe, s1_dir
     - the block S2 writes, at the index and tag that S0 read, with its final direction per slot
   * - ``btb_resp``
     - ``bkw_btb_resp_t``
     - btb, pipe
     - slots, cut flag and metadata of the last early read, held until the next one
   * - ``bim_row``
     - ``bkw_bim_row_t``
     - bimodal, pipe
     - row of the last bimodal read, held until the next one, and initial lanes from the first cycle of a bimodal sweep on
   * - ``hist_other``
     - ``bkw_hist_upd_t``
     - pipe, hist
     - base state, leaving bits and operation of the update of S2, S0 or the vector writes alone, chosen without S1's redirect and applied at the clock edge
   * - ``hist_s1``
     - ``bkw_hist_upd_t``
     - pipe, hist
     - the update of S1's block, valid in an S1 redirect, which replaces ``hist_other``
   * - ``ras_upd``
     - ``bkw_hist_upd_t``
     - top, ras
     - valid bit, operation and return-stack fields of the base of the update that the history takes (``hist_s1`` when it is valid, else ``hist_other``), with the other fields zero
   * - ``spec``, ``leave``
     - ``bkw_spec_t``, ``bkw_leave_t``
     - hist, pipe
     - speculative state with a pending back-end repair applied, and the bits leaving at its pointer
   * - ``path_reg``, ``imli_reg``
     - ``path_t``, ``imli_t``
     - hist, pipe
     - path history and IMLI counter of the state register, without the pending repair, for the veto read
   * - ``ftq_wr``
     - ``bkw_ftq_wr_t``
     - pipe, ftq
     - S2 write. ``idx`` is the FTQ's ``alloc_idx``
   * - ``alloc_ready``, ``alloc_idx``
     - ``logic``, ``ftq_idx_t``
     - ftq, pipe
     - room for one more entry, and its index
   * - ``be_redirect``
     - ``bkw_redirect_t``
     - ftq, pipe, update (valid bit)
     - the winning back-end mispredict of this cycle, with checkpoint, leaving bits and operation
   * - ``train_valid``, ``train_entry``, ``train_ready``
     - ``logic``, ``bkw_ftq_entry_t``, ``logic``
     - ftq, update
     - the entry at the train pointer, staged in a register one cycle after its commit
   * - ``btb_wr``, ``bim_wr``, ``tage_wr``
     - ``bkw_btb_wr_t``, ``bkw_bim_wr_t``, ``bkw_tage_wr_t [7:0]``
     - update, tables, ftq
     - one write per table and cycle
   * - ``vic_rd``, ``side_row``, ``s1_row``
     - ``bkw_vic_rd_t``, ``bkw_btb_row_t``, ``bkw_btb_row_t``
     - update, btb
     - side read of one main-BTB row, its data in the next cycle, and the row that S0's read of the last cycle gave S1
   * - ``l2_vic``, ``vic_lost``
     - ``bkw_l2_victim_t``, ``logic [3:0]``
     - update, l2btb
     - the victims of a BTB write landing in this cycle, and the replaced ways whose victim is lost
   * - ``l2_trig``
     - ``logic``
     - ftq, l2btb
     - trigger, registered in the cycle of the back-end redirect
   * - ``l2_resp``, ``l2_load``
     - ``bkw_l2_resp_t``, ``logic``
     - l2btb, btb
     - the L2 ways read in the last cycle, and the load of the activity window by a block with an L2 slot
   * - ``l2_wr``, ``l2_rd``, ``l2_vic_drop``
     - ``bkw_l2_wr_t``, ``bkw_l2_rd_t``, ``logic [3:0]``
     - l2btb, testbench
     - victim writes, S0's L2 reads and yields, and dropped victims by main-BTB way
   * - ``l2_hold``
     - ``logic``
     - pm, l2btb
     - the hold from an operation's transfer cycle to its done pulse
   * - ``tage_req``
     - ``bkw_tage_req_t``
     - pipe, tage
     - S1's block with the folds and path of its snapshot, valid when it reads the tagged tables
   * - ``tage_bank``
     - ``bkw_bank_use_t [7:0]``
     - tage, update
     - the bank of each tagged table that S1's block reads
   * - ``tage_meta``, ``tage_base_dir``, ``use_alt``
     - ``bkw_tage_meta_t``, ``logic [1:0]``, ``tage_use_alt_t``
     - tage, pipe, update
     - S2's TAGE result, the bimodal directions of S2's block, and the use-alternate counter of the training state
   * - ``stall_early``, ``stall_late``
     - ``logic``
     - update, pipe
     - a forced write takes an early or late bank this cycle
   * - ``sweep``
     - ``bkw_sweep_t``
     - pm, tables, ubtb, s1_dir, update, pipe, ftq
     - groups being swept or parked, groups whose writes the entry offered for training drops, and the row written in both banks this cycle
   * - ``sc_rd``
     - ``bkw_sc_rd_t``
     - pipe, sc
     - S0 fires and reads the corrector, with the IMLI counter and folds of its snapshot
   * - ``sc_s1``, ``sc_opts``
     - ``bkw_sc_s1_t``, ``bkw_sc_opts_t [1:0]``
     - pipe, sc
     - S1's slot use and IMLI-OH bits, and the four sums and threshold flags per slot that S2 takes when S1 fires
   * - ``imli_oh``
     - ``logic [7:0]``
     - imli, pipe
     - outcome history bits of the eight instruction pairs of S0's window, read at S0's PC and IMLI counter
   * - ``rule_entry``, ``sc_train``
     - ``bkw_ftq_entry_t``, ``logic``
     - update, sc, imli
     - the entry in the rule stage of training, and that it trains the corrector group in this cycle
   * - ``sc_wr``, ``imli_wr``
     - ``bkw_sc_wr_t``, ``bkw_imli_wr_t``
     - sc, imli
     - writes of the rule stage, also seen by the testbench
   * - ``rule_valid``, ``ind_train``
     - ``logic``
     - update, ras, ind
     - the rule stage holds an entry, and it trains the indirect group in this cycle
   * - ``ind_rd``
     - ``bkw_ind_req_t``
     - pipe, ind
     - S0 fires and reads the early tables while the indirect group is open, so the base and tagged tables are read for ``pc`` with the folds and path of the block's snapshot
   * - ``ind_base``
     - ``bkw_ind_resp_t``
     - ind, pipe
     - base hit and target of the last read, from the held read data
   * - ``ind_s1``
     - ``bkw_ind_resp_t``
     - ind, pipe
     - indirect target for S1 from the last read, held in registers: the provider's when a tagged table hits, else the base's (provider 0)
   * - ``ind_wr``, ``ras_train``
     - ``bkw_ind_wr_t``, ``bkw_ras_train_t``
     - ind, ras
     - training of the rule stage, also seen by the testbench
   * - ``ras_spec``
     - ``bkw_ras_ckpt_t``
     - ras, pipe, hist
     - return-stack fields of the speculative state with a pending repair applied, merged into ``spec``
   * - ``ras_s1_snap``
     - ``bkw_ras_ckpt_t``
     - pipe, ras
     - return-stack fields of S1's snapshot
   * - ``ras_s2_snap``
     - ``bkw_ras_ckpt_t``
     - pipe, ras
     - return-stack fields of S2's snapshot
   * - ``ras_upd_src``
     - ``bkw_upd_src_t``
     - pipe, ras
     - stage whose state is the base of ``ras_upd`` (one-hot ``s2``, ``s1``, ``s0``), given in every cycle. The stack forms a push, a pop and an unchanged state for each of the three bases and this source picks one of them
   * - ``ras_s0_addr``, ``ras_s1_addr``
     - ``vaddr_t``
     - ras, pipe
     - return address of S0's base state and of S1's snapshot
   * - ``ftq_ptrs``
     - ``ftq_ptr_t`` commit, train and allocate pointers
     - ftq, pm
     - positions that maintenance and the wake sweep record
   * - ``s2_tage``
     - ``logic``
     - pipe, pm
     - S2 holds a block that read the tagged TAGE tables
   * - ``tage_pwr_off``
     - ``logic``
     - pm, tage
     - the reduced-mode groups are parked with their clocks gated. Only the RAM wrapper's simulation model reads it

Ports of each unit
------------------

``bkw_pred_pipe``: ``ctx_i``, ``sweep_i``, ``s0_blk_o``, ``s1_blk_o``, ``early_rd_o``, ``bim_rd_o``, ``late_rd_o``, ``ubtb_lookup_o``, ``ubtb_resp_i``, ``ubtb_train_o``, ``s1_dir_rd_o``, ``s1_dir_resp_i``, ``s1_dir_wr_o``, ``veto_rd_o``, ``veto_resp_i``, ``btb_resp_i``, ``bim_row_i``, ``spec_i``, ``path_reg_i``, ``imli_reg_i``, ``leave_i``, ``hist_other_o``, ``hist_s1_o``, ``alloc_ready_i``, ``alloc_idx_i``, ``ftq_wr_o``, ``be_redirect_i``, ``stall_early_i``, ``stall_late_i``, ``tage_req_o``, ``tage_base_dir_o``, ``tage_meta_i``, ``s1_redirect_o``, ``s2_redirect_o``, ``s0_fire_o``, ``s1_fire_o`` (for the FTQ's landed-write records), ``sc_rd_o``, ``sc_s1_o``, ``sc_opts_i``, ``imli_oh_i``, ``ind_rd_o``, ``ind_base_i``, ``ind_s1_i``, ``ras_s0_addr_i``, ``ras_s1_snap_o``, ``ras_s1_addr_i``, ``ras_s2_snap_o``, ``ras_upd_src_o``, ``s2_tage_o`` (S2 holds a block that read the tagged TAGE macros).

``bkw_pred_options``: ``pc_i``, ``slot_i``, ``cut_i``, ``patch_en_i`` and ``patch_target_i`` (per slot, the target that replaces the BTB's), ``prev_taken_i``, ``prev_taken_slot_i``, ``prev_end_off_i``, ``prev_target_i``, ``prev_op_i`` (the stage before), ``taken_o``, ``taken_slot_o``, ``end_off_o``, ``target_o``, ``op_o``, ``differs_o`` (per direction pair), ``target_match_o`` (per slot, its final target equals ``prev_target_i``).

``bkw_pred_dir``: ``sc_read_i``, ``sc_used_i``, ``sc_opts_i``, ``oh_j_i``, ``oh_j1_i``, ``tage_read_i``, ``tage_meta_i``, ``bim_dir_i``, ``dir_o``, ``sc_meta_o``.

``bkw_ubtb``: ``lookup_i``, ``resp_o``, ``train_i``, ``sweep_i``. ``resp_o.hit`` is set for a matching entry whose counter is 2 or 3. For a matching entry with counter 0 or 1, ``resp_o.imli_clear`` gives the fall-through block's operation, and the other fields show the entry but are not used. Every cycle of a sweep of the BTB group invalidates every entry, or for a flush by ASID the entries with a matching ASID hash, at the end of the cycle, so a lookup in the first cycle can still hit. A registered training that would write such an entry is dropped, and a training offered in the last sweep cycle lands after the sweep.

``bkw_s1_dir``: ``rd_i``, ``resp_o``, ``veto_rd_i``, ``veto_resp_o`` (two combinational reads, directions and stable bit zero without a hit), ``wr_i`` (registered, written at the end of the next cycle), ``sweep_i``. The registered write sets the entry's stable bit when it finds the entry valid with the same tag and directions, and clears it otherwise. Every cycle of a sweep of the BTB group, a flush by ASID included, clears every valid bit, and the registered write of that cycle is dropped.

``bkw_btb``: ``rd_i``, ``resp_o``, ``wr_i`` (a row write, one lane per way), ``sweep_i``, ``l2_i`` (``bkw_l2_resp_t``, the L2 ways of the block that S0 fired in the last cycle), ``l2_load_o`` (a slot of the S1 block came from the L2, in the cycle after the read), ``vic_rd_i``, ``side_row_o`` (the row read on the side port in the last cycle, targets as stored), ``s1_row_o`` (the row that S0's read of the last cycle gave S1, invalid from the first cycle of a BTB sweep), ``busy_o``. ``resp_o`` carries ``meta.l2_read`` and ``meta.slot_l2``.

``bkw_btb_train``: ``entry_i``, ``fwd_i`` (``bkw_btb_wr_t [Cfg.updq_entries-1:0]``, newest first), ``wr_o`` (the row write with ``replace`` and ``move`` per way), ``vic_o`` (``bkw_btb_vic_fwd_t``, the victims found in the forwarded records). The update engine gives it six forwarded records.

``bkw_bimodal``: ``rd_i``, ``row_o``, ``wr_i``, ``sweep_i``, ``busy_o``.

``bkw_bim_train``: ``entry_i``, ``fwd_i`` (``bkw_bim_wr_t [Cfg.updq_entries-1:0]``, newest first), ``wr_o``. The update engine gives it three forwarded records.

``bkw_ind``: ``rd_i``, ``base_o``, ``s1_o``, ``train_i``, ``entry_i``, ``wr_o``, ``sweep_i``, ``busy_o``.

``bkw_ras``: ``repair_i``, ``upd_i`` (the history's two steps, of which the stack takes the valid bit and the operation), ``upd_src_i`` (the stage whose state is the base of ``upd_i``), ``spec_o``, ``s0_addr_o``, ``s1_snap_i``, ``s1_addr_o``, ``s2_snap_i``, ``train_i`` (``rule_valid``), ``entry_i``, ``train_o``.

``bkw_hist``: ``upd_i``, ``s1_upd_i`` (the S1 redirect, which replaces ``upd_i``), ``repair_i`` (the back-end repair, one cycle after the redirect), ``spec_o`` (with the repair applied), ``path_reg_o``, ``imli_reg_o`` (of the register, without it), ``leave_o``. The step of ``s1_upd_i`` is formed beside the step of ``upd_i`` from its own base, and its valid bit, which S1's redirect gives late in the cycle, only selects between the two results at the register and at the ring write. The repair chains with ``upd_i`` alone, because an S1 redirect never falls in a repair cycle.

``bkw_ftq``: ``trig_o``, ``wr_i``, ``alloc_ready_o``, ``alloc_idx_o``, ``fetch_valid_o``, ``fetch_ready_i``, ``fetch_o``, ``resolve_valid_i``, ``resolve_i``, ``commit_valid_i``, ``commit_i``, ``redirect_o``, ``repair_o``, ``train_valid_o``, ``train_entry_o``, ``train_ready_i``, ``btb_wr_i``, ``bim_wr_i``, ``tage_wr_i`` (the table writes as they land), ``sweep_i``, ``s0_fire_i`` (a block enters S1), ``s1_fire_i`` (the S1 block enters S2), ``s1_blk_i``, ``s1_slot_i`` (context and BTB slots of the S1 block), ``commit_ptr_o``, ``train_ptr_o``, ``alloc_ptr_o``. Between writes ``wr_i`` still shows the S2 block.

``bkw_ftq_snoop``: ``btb_wr_i``, ``bim_wr_i``, ``tage_wr_i``, ``sweep_i``, ``s0_fire_i``, ``s1_fire_i``, ``s1_blk_i``, ``s1_slot_i``, ``write_i`` (the entry at the allocate pointer takes ``write_entry_i``), ``write_entry_i`` (the S2 block), ``btb_o``, ``bim_o``, ``tage_o`` (the writes of the last cycle), ``fresh_entry_o`` (the entry written in the last cycle with the writes applied that landed while its block was in S1 and S2).

``bkw_ftq_record``: ``btb_i``, ``bim_i``, ``tage_i`` (one cycle of landed writes), ``block_i``, ``tage_meta_i`` (the block whose rows are kept), ``btb_record_i``, ``slot_record_i``, ``bim_record_i``, ``tage_record_i`` (newest write per BTB way, per slot that it still holds, per bimodal lane and per low tagged column), ``btb_record_o``, ``slot_record_o``, ``bim_record_o``, ``tage_record_o``.

``bkw_ftq_patch #(Cfg, Sources)``: ``entry_i``, ``btb_i``, ``bim_i``, ``tage_i`` (one cycle of writes per source, newest first), ``entry_o``.

``bkw_train_fwd``: ``load_i`` (the offered entry moves to the rule stage), ``entry_i`` (offered entry), ``rule_entry_i`` (entry in the rule stage), ``btb_q_i``, ``bim_q_i``, ``tage_q_i`` (the 17 queue slots, newest first), ``shifted_i`` (slot 0 holds a record), ``push_i`` (slot 0 takes a record at this edge), ``btb_fwd_o``, ``bim_fwd_o``, ``tage_fwd_o`` (the rule stage's forwarded records, newest first).

``bkw_update``: ``vic_rd_o``, ``side_row_i``, ``s1_row_i``, ``l2_vic_o``, ``vic_lost_o``, ``train_valid_i``, ``train_entry_i``, ``train_ready_o``, ``s0_blk_i``, ``s1_blk_i``, ``tage_bank_i``, ``sweep_i``, ``be_redirect_i`` (valid bit of the back-end redirect), ``s0_fire_i`` (S0 fires a block, which ends the hold after a redirect), ``stall_early_o``, ``stall_late_o``, ``btb_wr_o``, ``bim_wr_o``, ``tage_wr_o``, ``use_alt_o``, ``rule_entry_o``, ``sc_train_o``, ``group_busy_o``, ``busy_o``.

``bkw_sc``: ``rd_i``, ``s1_i``, ``s1_o`` (combinational from the held read data, S1's slots and the threshold), ``train_i``, ``entry_i`` (the rule stage's entry), ``wr_o``, ``sweep_i``, ``busy_o``.

``bkw_imli``: ``rd_pc_i``, ``rd_imli_i``, ``oh_o`` (combinational), ``train_i``, ``entry_i``, ``wr_o``, ``sweep_i``, ``busy_o``.

``bkw_tage``: ``s1_i``, ``bank_o``, ``rd_i``, ``base_dir_i``, ``use_alt_i``, ``meta_o``, ``wr_i``, ``sweep_i``, ``pwr_off_i`` (to every RAM wrapper), ``busy_o``.

``bkw_tage_train``: ``clear_i``, ``entry_i``, ``fwd_i`` (``bkw_tage_wr_t [Cfg.updq_entries-1:0][7:0]``, newest record first), ``accept_i`` (the entry in the rule stage advances the training state, with or without a record), ``wr_o``, ``use_alt_o`` (before this entry), ``use_alt_next_o`` (after this entry's steps). The update engine gives it four forwarded records.

``bkw_pm``: ``maint_valid_i``, ``maint_ready_o``, ``maint_i``, ``maint_done_o``, ``pwr_req_i``, ``pwr_ack_o``, ``commit_ptr_i``, ``train_ptr_i``, ``alloc_ptr_i``, ``s2_tage_i``, ``group_busy_i`` (per group), ``sweep_o``, ``tage_pwr_off_o``, ``l2_pwr_off_o``, ``l2_hold_o``, ``clk_en_o`` (per group, low for parked groups while ``tage_pwr_off_o`` is high).

``bkw_l2btb``: ``rd_i`` (``early_rd``), ``s0_fire_i``, ``trig_i``, ``load_i`` (``l2_load``), ``hold_i``, ``sweep_i``, ``pwr_off_i``, ``victim_i``, ``resp_o`` (the ways read in the last cycle), ``rd_o``, ``wr_o``, ``vic_drop_o``, ``busy_o``.

Wrappers
--------

``bkw_sram_1rw #(Depth, Lanes, LaneW)``: ``clk_i``, ``rst_ni``, ``ce_i``, ``we_i``, ``side_i``, ``addr_i``, ``lane_en_i``, ``wdata_i``, ``rdata_o``, ``side_rdata_o``, ``pwr_off_i``. A read (``ce_i`` without ``we_i``) returns data in the next cycle, and ``rdata_o`` holds it until the next read. A side read (``side_i`` with the read) returns its data on ``side_rdata_o`` in the next cycle and leaves ``rdata_o`` showing the read before it. A write changes only the lanes whose enable is set. Arrays above 4,096 bits are built from ASAP7 macros, one column of macros per lane, and smaller arrays from flops. ``pwr_off_i`` is read only by the simulation model, in which it marks the whole array lost, and a read then returns X in every lane not written since. Synthesis leaves it unconnected, because the macros have no power-down pin.

``bkw_rf_1r1w #(Depth, Width)``: ``clk_i``, ``rst_ni``, ``re_i``, ``raddr_i``, ``rdata_o``, ``we_i``, ``waddr_i``, ``wdata_i``. A read returns its data in the next cycle, and ``rdata_o`` holds it until the next read. A read and a write of one address in one cycle return the old word. ``rdata_o`` is 0 after reset, and the contents are not reset.

``bkw_clock_gate``: ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``.

``bkw_reset_sync``: ``clk_i``, ``rst_ni``, ``test_en_i``, ``rst_no``.
