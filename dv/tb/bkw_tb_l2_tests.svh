  // L2 BTB TESTS
  typedef logic [bkw_pkg::L2SetW-1:0] l2_set_t;
  typedef logic [bkw_pkg::L2WayW-1:0] l2_way_t;

  localparam int L2Window = BKW_CFG.l2_window;
  localparam int L2QueueEntries = BKW_CFG.l2_victim_entries;
  localparam int L2VictimStep = 7;  // cycles per victim queued ahead in the write bound
  localparam int L2MoveWait = 16;  // training to the landing of its record, with margin

  typedef struct {
    int            cycle;
    l2_set_t       set;
    bkw_l2_entry_t entry;
    int            ahead;  // queued at the start of its cycle, and those of its cycle before it
    bit            empty_start;  // the queue held no victim at the start of its cycle
  } l2_queued_t;

  // Last cycle in which a queued victim may be written
  function automatic int l2_victim_deadline(l2_queued_t item);
    if (item.ahead == 0) return item.cycle + 7;
    return item.cycle + L2VictimStep * item.ahead + (item.empty_start ? 7 : 6);
  endfunction

  typedef struct {
    int            cycle;
    vaddr_t        pc;
    bkw_l2_entry_t way[BKW_CFG.l2_ways];
  } l2_snapshot_t;

  typedef struct {
    int     cycle;
    vaddr_t pc;
  } l2_early_read_t;

  typedef struct {
    int                 deadline;
    logic [BtbSetW-1:0] set;
    bkw_l2_entry_t      key;  // tag, context, offset and type of the slot
    bit                 taken;
    bit                 phantom;  // no branch of that type in the program at the slot
  } l2_move_due_t;

  function automatic l2_set_t l2_home_set(logic [BtbSetW-1:0] set, logic [BtbTagW-1:0] tag);
    return l2_set_t'(set) ^ {tag, 2'b00} ^ {tag[1:0], 2'b00, tag[7:2]};
  endfunction

  function automatic window_t pc_window(vaddr_t pc);
    return pc[VaW-1:WinLsb];
  endfunction

  // BTB entry as the L2 keeps it after eviction from a way
  function automatic bkw_l2_entry_t l2_form(bkw_btb_entry_t entry, bit long_way);
    bkw_l2_entry_t form;
    form.tag = entry.tag;
    form.priv = entry.priv;
    form.asid_hash = entry.asid_hash;
    form.off = entry.off;
    form.br_type = entry.br_type;
    form.rvc = entry.rvc;
    form.long_form = long_way;
    form.target = long_way ? entry.target : BtbLongW'(entry.target[BtbShortW-1:0]);
    return form;
  endfunction

  function automatic bit l2_same_branch(bkw_l2_entry_t a, bkw_l2_entry_t b);
    return a.tag == b.tag && a.priv == b.priv && a.asid_hash == b.asid_hash && a.off == b.off;
  endfunction

  function automatic bit btb_same_branch(bkw_btb_entry_t a, bkw_btb_entry_t b);
    return a.tag == b.tag && a.priv == b.priv && a.asid_hash == b.asid_hash && a.off == b.off;
  endfunction

  // Shadow of the activity window, the main BTB, the victim queue and the L2, built from the
  // observation nets alone. The window count needs every fire of S0, which early_rd and bim_rd
  // show only while the BTB or bimodal group is open, so with both closed it is unknown until a
  // trigger, a slot load or a clear sets it again.
  class bkw_l2_watch;
    int cycle = 0;
    int unknown_cycles = 0;
    bkw_image image;  // for the phantom check, set by the test
    bit strict_direct = 1;  // direct L2 slots never mispredict, the program has no aliases
    bit check_duplicates = 0;

    int count = 0;
    bit count_known = 1;
    bkw_btb_entry_t btb[BKW_CFG.btb_sets][BKW_CFG.btb_ways];
    bkw_l2_entry_t l2[BKW_CFG.l2_sets][BKW_CFG.l2_ways];
    l2_queued_t queue[$];
    l2_snapshot_t reads[$];  // L2 reads of the last 64 cycles
    l2_move_due_t moves_due[$];
    bkw_block_t blocks[FtqEntries];
    bit trig_due = 0;
    bit prev_rd = 0;
    bit prev_btb_sweep = 0;
    bit prev_l2_closed = 0;
    bit prev_rst = 0;
    bit hold_expected = 0;
    int last_move_cycle[int];  // per set and way

    // this cycle
    bit expired_now = 0;
    bit loaded_now = 0;

    // counts
    int triggers = 0;
    int trig_loads = 0;
    int trig_closed = 0;  // seen under l2_hold or with the group closed
    int slot_loads = 0;
    int reloads = 0;  // slot loads with the window still open
    int expiries = 0;
    int l2_reads = 0;
    int l2_reads_after_done = 0;
    int yields = 0;
    int l2_blocks = 0;  // FTQ writes with an L2 slot
    int mixed_blocks = 0;  // with a main slot and an L2 slot
    int mixed_clean = 0;  // of them trained with both slots resolved and no mispredict
    int slot_wins = 0;  // L2 slot ahead of a hitting main way at a higher offset
    int slot_losses = 0;  // main way and hitting L2 way at one offset
    int moves = 0;
    int move_records = 0;
    int two_move_records = 0;  // records with two L2 slots moved
    int two_move_full = 0;  // of them into a set with every way valid
    int move_victims = 0;  // victims of a way that a move wrote shortly before
    int move_victims_lost = 0;
    int victim_reads = 0;
    int moves_not_taken = 0;
    int move_skipped = 0;  // eligible slot that no way took
    int move_kept = 0;  // eligible slot already held by a way, so its placement changed nothing
    int phantom_slots = 0;
    int phantom_exposed = 0;  // phantom conditional slots kept out of the BTB by the outcome alone
    int moves_after_done = 0;
    int victims = 0;
    int victims_lost = 0;
    int victims_dropped = 0;
    int victims_back_to_back = 0;  // victim of a way written by the record before
    int l2_writes = 0;
    int l2_rewrites = 0;  // to the way holding the same branch
    bkw_l2_entry_t l2_overwritten;  // entry of the way that the last L2 write replaced
    int max_queue = 0;
    int max_latency = 0;
    int btb_writes = 0;
    int replace_ways = 0;
    int duplicates = 0;
    int last_done = -1;
    int last_write_cycle[int];  // per set and way

    function bit l2_closed(bkw_sample_t seen);
      return group_closed(seen.sweep, GRP_L2);
    endfunction

    function bit groups_open(bkw_sample_t seen);
      return !l2_closed(seen) && !group_closed(seen.sweep, GRP_BTB);
    endfunction

    function void reset_state();
      foreach (btb[s, w]) btb[s][w] = '0;
      foreach (l2[s, w]) l2[s][w] = '0;
      queue.delete();
      reads.delete();
      moves_due.delete();
      last_write_cycle.delete();
      last_move_cycle.delete();
      hold_expected = 0;
      count = 0;
      count_known = 1;
      trig_due = 0;
      prev_rd = 0;
      prev_btb_sweep = 0;
      prev_l2_closed = 0;
    endfunction

    function void step(bkw_sample_t seen, bkw_backend backend);
      cycle++;
      expired_now = 0;
      loaded_now = 0;
      if (!seen.rst_n || seen.since_release < 2) begin
        if (!prev_rst) reset_state();
        prev_rst = 1;
        return;
      end
      if ($isunknown(seen.l2_hold)) begin
        unknown_cycles++;
        return;
      end
      prev_rst = 0;

      clear_on_sweeps(seen);
      check_hold(seen);
      check_trigger(seen);
      step_window(seen);
      take_read(seen);
      check_ftq_write(seen);
      take_training(seen);
      check_btb_write(seen);
      check_queue(seen);
      close_moves();
      expect_trigger(seen, backend);
      prev_rd = seen.l2_rd.valid;
      if (seen.maint_done) last_done = cycle;
    endfunction

    // SWEEPS
    // Sweep writes are not shown, so the first cycle of a sweep stands for all of it. A parked
    // L2 loses its contents.
    function void clear_on_sweeps(bkw_sample_t seen);
      bit btb_sweep = seen.sweep.active[GRP_BTB];
      bit closed = l2_closed(seen);
      if (btb_sweep && !prev_btb_sweep)
        foreach (btb[s, w])
        if (!seen.sweep.asid_only || btb[s][w].asid_hash == seen.sweep.asid_hash) btb[s][w] = '0;
      if (closed && !prev_l2_closed)
        foreach (l2[s, w])
        if (seen.sweep.off[GRP_L2] || !seen.sweep.asid_only ||
            l2[s][w].asid_hash == seen.sweep.asid_hash)
          l2[s][w] = '0;
      if (closed) queue.delete();
      prev_btb_sweep = btb_sweep;
      prev_l2_closed = closed;
    endfunction

    // The hold covers the transfer cycle up to maint_done_o
    function void check_hold(bkw_sample_t seen);
      if (seen.maint_valid && seen.maint_ready) hold_expected = 1;
      check(seen.l2_hold == hold_expected, $sformatf("l2_hold %0b, expected %0b", seen.l2_hold,
                                                     hold_expected));
      if (seen.maint_done) hold_expected = 0;
    endfunction

    // TRIGGERS AND THE WINDOW
    function void check_trigger(bkw_sample_t seen);
      check(seen.l2_trig == trig_due, $sformatf(
            "l2_trig %0b, expected %0b from the redirect of the cycle before", seen.l2_trig,
            trig_due));
      if (seen.l2_trig) triggers++;
      trig_due = 0;
    endfunction

    function void step_window(bkw_sample_t seen);
      bit closed = seen.l2_hold || l2_closed(seen);
      bit open = count != 0 || seen.l2_trig;
      bit fired = seen.early_rd.valid || seen.bim_rd.valid;
      bit fire_seen = !group_closed(seen.sweep, GRP_BTB) || !group_closed(seen.sweep, GRP_BIM);
      bit due = seen.early_rd.valid && open && !closed;

      if (seen.l2_load) check(prev_rd, "l2_load in a cycle after no L2 read");
      if (seen.l2_rd.valid) begin
        l2_reads++;
        if (last_done >= 0) l2_reads_after_done++;
        check(seen.early_rd.valid && !closed, "L2 read without an early read or with the L2 held");
        check(seen.l2_rd.set == l2_home_set(btb_set(seen.early_rd.pc), btb_tag(seen.early_rd.pc)),
              $sformatf("L2 read of set %0d for pc %h", seen.l2_rd.set, seen.early_rd.pc));
      end
      if (seen.l2_rd.yield) begin
        yields++;
        check(!seen.l2_rd.valid && seen.early_rd.valid, "yield with an L2 read or without a block");
      end
      if (count_known) begin
        if (seen.l2_rd.valid) check(open, "L2 read with the activity window closed");
        if (due)
          check(seen.l2_rd.valid || seen.l2_rd.yield, $sformatf(
                "block %h went without its L2 read in an open window (count %0d)",
                seen.early_rd.pc, count));
        if (seen.l2_rd.yield) check(due, "yield of a block that would not read the L2");
      end

      // Count at the end of the cycle
      if (seen.l2_trig && closed) trig_closed++;
      if (closed) begin
        count = 0;
        count_known = 1;
      end else if (seen.l2_trig || seen.l2_load) begin
        if (seen.l2_trig) trig_loads++;
        if (seen.l2_load) slot_loads++;
        if (seen.l2_load && !seen.l2_trig && count != 0) reloads++;
        loaded_now = 1;
        count = L2Window;
        count_known = 1;
      end else if (fired && count != 0) begin
        count--;
        if (count == 0 && count_known) begin
          expiries++;
          expired_now = 1;
        end
      end
      if (!fire_seen && count != 0) count_known = 0;
      if (!count_known) unknown_cycles++;
    endfunction

    // READS AND SLOTS
    // A read sees the victim writes of earlier cycles, so the set is taken before this cycle's
    // write is applied.
    function void take_read(bkw_sample_t seen);
      l2_snapshot_t read;
      while (reads.size() > 0 && reads[0].cycle < cycle - 64) void'(reads.pop_front());
      if (!seen.l2_rd.valid) return;
      read.cycle = cycle;
      read.pc = seen.early_rd.pc;
      foreach (read.way[w]) read.way[w] = l2[seen.l2_rd.set][w];
      reads.push_back(read);
    endfunction

    function bit l2_hits(bkw_l2_entry_t entry, bkw_block_t block, off_t off);
      return entry.br_type != BR_NONE && entry.tag == btb_tag(block.start_pc) &&
          entry.priv == block.priv && entry.asid_hash == block.asid_hash && entry.off == off;
    endfunction

    // The block's read is the last read of its start PC two or more cycles before the write
    function int find_read(vaddr_t pc);
      int found = -1;
      foreach (reads[k]) if (reads[k].pc == pc && reads[k].cycle <= cycle - 2) found = k;
      return found;
    endfunction

    function void check_ftq_write(bkw_sample_t seen);
      bkw_ftq_wr_t wr = seen.ftq_wr;
      bkw_block_t block = wr.entry.block;
      bkw_btb_meta_t meta = wr.entry.meta.btb;
      int read;
      bit main_slot = 0;
      if (!wr.valid || seen.be_redirect.valid) return;
      blocks[wr.idx] = block;
      if (!meta.l2_read) begin
        check(meta.slot_l2 == '0, $sformatf("block %h has L2 slots without an L2 read",
                                            block.start_pc));
        return;
      end
      read = find_read(block.start_pc);
      for (int s = 0; s < 2; s++) begin
        if (!block.slot[s].valid) continue;
        if (!meta.slot_l2[s]) begin
          main_slot = 1;
          if (read >= 0)
            foreach (reads[read].way[w])
            if (l2_hits(reads[read].way[w], block, block.slot[s].off)) begin
              slot_losses++;
              break;
            end
          continue;
        end
        if (read >= 0) begin
          bit found = 0;
          foreach (reads[read].way[w]) begin
            bkw_l2_entry_t entry = reads[read].way[w];
            if (l2_hits(entry, block, block.slot[s].off) && entry.br_type == block.slot[s].br_type)
              found = 1;
          end
          check(found, $sformatf("L2 slot %0d of block %h at offset %0d matches no L2 way read",
                                 s, block.start_pc, block.slot[s].off));
        end
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (meta.way_valid[w] && meta.way_hit[w] && meta.way_off[w] > block.slot[s].off &&
            meta.way_off[w] >= block.start_pc[4:1]) begin
          slot_wins++;
          break;
        end
      end
      if (meta.slot_l2 != '0) begin
        l2_blocks++;
        if (main_slot) mixed_blocks++;
      end
      for (int s = 0; s < 2; s++)
      check(!meta.slot_l2[s] || block.slot[s].valid, $sformatf(
            "block %h marks invalid slot %0d as an L2 slot", block.start_pc, s));
    endfunction

    // MOVES
    function bit in_program(vaddr_t pc, br_type_e br_type);
      if (image == null) return 1;
      return image.has(pc) && image.insn[pc].br_type == br_type;
    endfunction

    function void take_training(bkw_sample_t seen);
      bkw_ftq_entry_t entry = seen.train_entry;
      bkw_block_t block = entry.block;
      bit dropped;
      int l2_slots = 0;
      bit resolved_both = 1;
      if (!seen.train_valid || !seen.train_ready) return;
      dropped = entry.meta.btb.swept || seen.sweep.drop[GRP_BTB] ||
          group_closed(seen.sweep, GRP_BTB);
      for (int s = 0; s < 2; s++) begin
        l2_move_due_t due;
        vaddr_t pc = slot_pc(block.start_pc, block.slot[s].off);
        bit trained;
        if (!block.slot[s].valid) continue;
        trained = entry.outcome.slot[s].valid &&
            trained_off(block.slot[s].off, block.end_off, entry.outcome.trap);
        if (!entry.outcome.slot[s].valid || entry.outcome.mispredict[s]) resolved_both = 0;
        if (!entry.meta.btb.slot_l2[s]) continue;
        l2_slots++;
        due.deadline = cycle + L2MoveWait;
        due.set = btb_set(block.start_pc);
        due.key = '0;
        due.key.tag = btb_tag(block.start_pc);
        due.key.priv = block.priv;
        due.key.asid_hash = block.asid_hash;
        due.key.off = block.slot[s].off;
        due.key.br_type = block.slot[s].br_type;
        due.taken = entry.outcome.slot[s].taken;
        due.phantom = !in_program(pc, block.slot[s].br_type);
        if (due.phantom) begin
          phantom_slots++;
          check(!entry.outcome.slot[s].valid, $sformatf(
                "phantom L2 slot at %h has a recorded outcome", pc));
          if (!dropped && block.slot[s].br_type == BR_COND &&
              trained_off(block.slot[s].off, block.end_off, entry.outcome.trap))
            phantom_exposed++;
          moves_due.push_back(due);
        end else if (trained && !dropped) begin
          moves_due.push_back(due);
        end
        if (strict_direct && trained && block.slot[s].br_type inside {BR_JUMP, BR_CALL})
          check(!entry.outcome.mispredict[s], $sformatf(
                "direct L2 slot at %h mispredicted", pc));
      end
      if (l2_slots == 1 && block.slot[0].valid && block.slot[1].valid && resolved_both)
        mixed_clean++;
    endfunction

    // A move lane must answer an eligible slot of a trained entry
    function void match_moves(bkw_btb_wr_t wr);
      int moved = 0;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        bit matched = 0;
        if (!wr.way_en[w] || !wr.move[w]) continue;
        moved++;
        moves++;
        if (last_done >= 0) moves_after_done++;
        // A real slot of the same set, tag and offset answers before a phantom one
        for (int pass = 0; pass < 2 && !matched; pass++)
        foreach (moves_due[k]) begin
          l2_move_due_t due = moves_due[k];
          if (due.set != wr.set || due.key.tag != wr.entry[w].tag ||
              due.key.priv != wr.entry[w].priv || due.key.asid_hash != wr.entry[w].asid_hash ||
              due.key.off != wr.entry[w].off || due.phantom != (pass == 1))
            continue;
          check(!due.phantom, $sformatf("phantom L2 slot of set %0d offset %0d moved into way %0d",
                                        wr.set, due.key.off, w));
          check(wr.entry[w].br_type == due.key.br_type, $sformatf(
                "move into set %0d way %0d with type %s for a slot of type %s", wr.set, w,
                wr.entry[w].br_type.name(), due.key.br_type.name()));
          if (due.key.br_type == BR_COND && !due.taken) moves_not_taken++;
          moves_due.delete(k);
          matched = 1;
          break;
        end
        check(matched, $sformatf("move into set %0d way %0d offset %0d answers no trained L2 slot",
                                 wr.set, w, wr.entry[w].off));
      end
      if (moved > 0) move_records++;
      if (moved > 1) begin
        bit full = 1;
        two_move_records++;
        for (int w = 0; w < BKW_CFG.btb_ways; w++) if (btb[wr.set][w].br_type == BR_NONE) full = 0;
        if (full) two_move_full++;
      end
    endfunction

    // An eligible slot that no way took was either skipped or already held, so its placement
    // changed nothing. The shadow tells the two apart.
    function void close_moves();
      for (int k = moves_due.size() - 1; k >= 0; k--) begin
        l2_move_due_t due = moves_due[k];
        bit held = 0;
        if (due.deadline > cycle) continue;
        moves_due.delete(k);
        if (due.phantom) continue;
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (btb[due.set][w].br_type != BR_NONE && btb[due.set][w].tag == due.key.tag &&
            btb[due.set][w].priv == due.key.priv && btb[due.set][w].asid_hash == due.key.asid_hash &&
            btb[due.set][w].off == due.key.off)
          held = 1;
        if (held) move_kept++;
        else move_skipped++;
      end
    endfunction

    // MAIN BTB WRITES AND VICTIMS
    function void check_btb_write(bkw_sample_t seen);
      bkw_btb_wr_t wr = seen.btb_wr;
      bkw_l2_victim_t vic = seen.l2_vic;
      logic [3:0] lost = 4'(seen.vic_lost);
      bit open = groups_open(seen);

      if (seen.vic_rd.valid) begin
        victim_reads++;
        check(open, "victim read while the BTB or L2 group is closed");
        check(!(wr.valid && wr.set[0] == seen.vic_rd.set[0]),
              "victim read of a bank that a BTB write takes");
        check(!(seen.early_rd.valid && btb_set(seen.early_rd.pc) % 2 == seen.vic_rd.set[0]),
              "victim read of the bank that S0 reads");
      end
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        int key = int'(wr.set) * 4 + w;
        bit after_move = wr.valid && last_move_cycle.exists(key) &&
            cycle - last_move_cycle[key] <= L2MoveWait;
        if (vic.valid[w] && after_move) move_victims++;
        if (lost[w] && after_move) move_victims_lost++;
        if (vic.valid[w]) begin
          victims++;
          check(open, "victim offered while the BTB or L2 group is closed");
          check(wr.valid && wr.way_en[w] && wr.replace[w] && vic.set == wr.set, $sformatf(
                "victim of set %0d way %0d offered without a replacing write of that way",
                vic.set, w));
          if (wr.valid)
            check(vic.entry[w] == l2_form(btb[wr.set][w], w >= 2), $sformatf(
                  "victim of set %0d way %0d is not the entry that the way held", wr.set, w));
          if (last_write_cycle.exists(int'(wr.set) * 4 + w) &&
              cycle - last_write_cycle[int'(wr.set)*4+w] <= L2MoveWait)
            victims_back_to_back++;
        end
        if (lost[w]) begin
          victims_lost++;
          check(open, "victim lost while the BTB or L2 group is closed");
          check(wr.valid && wr.way_en[w] && wr.replace[w] && !vic.valid[w], $sformatf(
                "vic_lost for way %0d without a replacing write that offers no victim", w));
        end
        if (wr.valid && wr.way_en[w] && wr.replace[w] && open)
          check(vic.valid[w] || lost[w], $sformatf(
                "replaced way %0d of set %0d neither offered nor counted as lost", w, wr.set));
      end
      if (!wr.valid) return;

      btb_writes++;
      match_moves(wr);
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        if (!wr.way_en[w]) continue;
        if (wr.replace[w]) begin
          replace_ways++;
          check(btb[wr.set][w].br_type != BR_NONE, $sformatf(
                "write of set %0d way %0d marked replace over an invalid way", wr.set, w));
        end
        btb[wr.set][w] = wr.entry[w];
        last_write_cycle[int'(wr.set)*4+w] = cycle;
        if (wr.move[w]) last_move_cycle[int'(wr.set)*4+w] = cycle;
      end
      for (int w = 0; w < BKW_CFG.btb_ways; w++)
      for (int other = w + 1; other < BKW_CFG.btb_ways; other++)
      if (btb[wr.set][w].br_type != BR_NONE && btb[wr.set][other].br_type != BR_NONE &&
          btb_same_branch(btb[wr.set][w], btb[wr.set][other]) &&
          (wr.way_en[w] || wr.way_en[other])) begin
        duplicates++;
        if (check_duplicates)
          check(0, $sformatf(
                "set %0d holds the branch at offset %0d in ways %0d and %0d", wr.set,
                btb[wr.set][w].off, w, other));
      end
    endfunction

    // VICTIM QUEUE AND L2 WRITES
    function void check_queue(bkw_sample_t seen);
      bkw_l2_victim_t vic = seen.l2_vic;
      logic [3:0] drop = 4'(seen.l2_vic_drop);
      int held = queue.size();
      int held_start = held;
      int writing = seen.l2_wr.valid ? 1 : 0;

      if (seen.l2_wr.valid) apply_write(seen);
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        l2_queued_t item;
        if (drop[w]) begin
          victims_dropped++;
          check(vic.valid[w], $sformatf("l2_vic_drop for way %0d without a victim", w));
          check(held >= L2QueueEntries, $sformatf(
                "victim of way %0d dropped with %0d victims unwritten", w, held));
        end
        if (!vic.valid[w] || drop[w]) continue;
        check(held - writing <= L2QueueEntries, $sformatf(
              "victim of way %0d taken with %0d victims unwritten", w, held - writing));
        item.cycle = cycle;
        item.set = l2_home_set(vic.set, vic.entry[w].tag);
        item.entry = vic.entry[w];
        item.ahead = held;
        item.empty_start = held_start == 0;
        queue.push_back(item);
        held++;
      end
      if (queue.size() > max_queue) max_queue = queue.size();
    endfunction

    function void apply_write(bkw_sample_t seen);
      bkw_l2_wr_t wr = seen.l2_wr;
      l2_queued_t head;
      int latency;
      int bound;
      l2_way_t expected;
      bit found = 0;
      l2_writes++;
      check(!l2_closed(seen), "L2 victim write with the L2 group closed");
      if (queue.size() == 0) begin
        check(0, $sformatf("L2 write of set %0d with no victim queued", wr.set));
        return;
      end
      head = queue.pop_front();
      check(wr.set == head.set && wr.entry == head.entry, $sformatf(
            "L2 write of set %0d offset %0d, expected the oldest victim, set %0d offset %0d",
            wr.set, wr.entry.off, head.set, head.entry.off));
      latency = cycle - head.cycle;
      bound = l2_victim_deadline(head) - head.cycle;
      if (latency > max_latency) max_latency = latency;
      check(latency <= bound, $sformatf(
            "victim written %0d cycles after its offer with %0d ahead, bound %0d", latency,
            head.ahead, bound));

      // Same branch, else the lowest invalid way, else the way of the offset
      for (int w = 0; w < BKW_CFG.l2_ways && !found; w++)
      if (l2[wr.set][w].br_type != BR_NONE && l2_same_branch(l2[wr.set][w], wr.entry)) begin
        expected = l2_way_t'(w);
        found = 1;
        l2_rewrites++;
      end
      for (int w = 0; w < BKW_CFG.l2_ways && !found; w++)
      if (l2[wr.set][w].br_type == BR_NONE) begin
        expected = l2_way_t'(w);
        found = 1;
      end
      if (!found) expected = l2_victim_way(wr.entry.off);
      check(wr.way == expected, $sformatf("L2 write of set %0d into way %0d, expected way %0d",
                                          wr.set, wr.way, expected));
      l2_overwritten = l2[wr.set][wr.way];
      l2[wr.set][wr.way] = wr.entry;
    endfunction

    // A taken mispredict at an offset and type that is no slot of its entry raises a trigger
    function void expect_trigger(bkw_sample_t seen, bkw_backend backend);
      bkw_resolve_item winner = backend.winner;
      bkw_block_t block;
      bkw_resolve_t resolve;
      bit known = 0;
      if (winner == null || !seen.be_redirect.valid) return;
      resolve = winner.resolve;
      block = blocks[resolve.ftq_idx];
      for (int s = 0; s < 2; s++)
      if (block.slot[s].valid && block.slot[s].off == resolve.off &&
          block.slot[s].br_type == resolve.br_type)
        known = 1;
      trig_due = resolve.taken && resolve.br_type != BR_NONE && !known;
    endfunction

    function void report();
      $display("METRIC l2_unknown_cycles %0d", unknown_cycles);
      $display("METRIC l2_triggers %0d loads %0d closed %0d", triggers, trig_loads, trig_closed);
      $display("METRIC l2_slot_loads %0d reloads %0d expiries %0d", slot_loads, reloads, expiries);
      $display("METRIC l2_reads %0d yields %0d after_done %0d", l2_reads, yields,
               l2_reads_after_done);
      $display("METRIC l2_blocks %0d mixed %0d mixed_clean %0d wins %0d losses %0d", l2_blocks,
               mixed_blocks, mixed_clean, slot_wins, slot_losses);
      $display("METRIC l2_moves %0d records %0d two %0d not_taken %0d skipped %0d kept %0d", moves,
               move_records, two_move_records, moves_not_taken, move_skipped, move_kept);
      $display("METRIC l2_moves_full %0d after_move_victims %0d lost %0d", two_move_full,
               move_victims, move_victims_lost);
      $display("METRIC l2_phantom_slots %0d exposed %0d victim_reads %0d", phantom_slots,
               phantom_exposed, victim_reads);
      $display("METRIC l2_victims %0d lost %0d dropped %0d written %0d rewrites %0d", victims,
               victims_lost, victims_dropped, l2_writes, l2_rewrites);
      $display("METRIC l2_victim_queue max %0d latency %0d back_to_back %0d", max_queue,
               max_latency, victims_back_to_back);
      $display("METRIC l2_btb_writes %0d replace %0d duplicates %0d", btb_writes, replace_ways,
               duplicates);
    endfunction
  endclass

  // Programs of the L2 tests place identical copies of their code 32 MiB apart. The copies
  // share every BTB set and differ in the tag, so five or more of them overflow a set, and
  // each copy has an L2 set of its own. Far transfers between copies are indirect, as direct
  // jumps reach 1 MiB only.
  class bkw_test_l2 extends bkw_test;
    bkw_env      env;
    bkw_l2_watch watch;
    int          cycle = 0;
    int          copies = 6;
    vaddr_t      entries[$];  // function of each copy

    function new(string name);
      super.new(name);
      watch = new();
      cycles = 16000;
    endfunction

    function vaddr_t copy_base(vaddr_t base, int copy);
      return {base[VaW-1:15], 15'b0} + (vaddr_t'(copy) << 25);
    endfunction

    function int one_target(bkw_program_generator generator, vaddr_t target);
      vaddr_t targets[$];
      targets.push_back(target);
      return generator.indirect_behaviour(targets);
    endfunction

    // F jumps 8 windows on, calls G from window 14 and returns from window 15. G jumps to H,
    // which returns. A second jump after F's first one is reached on the wrong path only.
    function vaddr_t chain_copy(bkw_program_generator generator, vaddr_t base, bit wrong_jump);
      vaddr_t callee = base + vaddr_t'(39'h400);
      vaddr_t leaf = base + vaddr_t'(39'h600);
      generator.cursor = base;
      generator.fill_to(4);
      void'(generator.emit(BR_JUMP, 1'b1, base + vaddr_t'(39'h100)));
      if (wrong_jump) begin
        generator.fill_to(9);
        void'(generator.emit(BR_JUMP, 1'b1, base + vaddr_t'(39'h280)));
      end
      generator.fill_to(15);

      generator.cursor = base + vaddr_t'(39'h100);
      repeat (6) generator.fill_to(15);
      generator.fill_to(9);
      void'(generator.emit(BR_CALL, 1'b0, callee));
      generator.fill_to(15);
      generator.fill_to(4);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);

      generator.cursor = callee;
      repeat (2) generator.fill_to(15);
      generator.fill_to(4);
      void'(generator.emit(BR_JUMP, 1'b1, leaf));
      generator.fill_to(15);

      generator.cursor = leaf;
      generator.fill_to(9);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      return base;
    endfunction

    // One window looping on itself, then a return
    function vaddr_t loop_copy(bkw_program_generator generator, vaddr_t base, int low, int high);
      vaddr_t top = base + vaddr_t'(39'h100);
      generator.cursor = top;
      generator.fill_to(2);
      void'(generator.emit(BR_COND, 1'b1, top, generator.nest_loop(low, high)));
      void'(generator.emit(BR_NONE, 1'b1));
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      return top;
    endfunction

    // A conditional branch taken once in eight at halfword 2 and a jump at halfword 10, so
    // a block of the window holds two slots. The branches replace ways 2 and 0 of a full set.
    function vaddr_t pair_copy(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = base + vaddr_t'(39'h100);
      vaddr_t side = base + vaddr_t'(39'h300);
      vaddr_t tail = base + vaddr_t'(39'h200);
      generator.cursor = top;
      generator.fill_to(1);
      void'(generator.emit(BR_COND, 1'b1, side, generator.pattern_behaviour(32'h1, 8)));
      generator.fill_to(9);
      void'(generator.emit(BR_JUMP, 1'b1, tail));
      generator.fill_to(15);
      generator.cursor = tail;
      generator.fill_to(3);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      generator.cursor = side;
      generator.fill_to(6);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      return top;
    endfunction

    // Main loop in a region of its own, one indirect call per copy
    function void calling_main(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = copy_base(base, copies) + vaddr_t'(39'h4000);
      generator.cursor = top;
      generator.image.boot_addr = top;
      foreach (entries[k]) begin
        generator.fill_to(0);
        void'(generator.emit(BR_INDCALL, 1'b0, '0, one_target(generator, entries[k])));
        generator.fill_to(15);
      end
      generator.fill_to(0);
      void'(generator.emit(BR_JUMP, 1'b1, top));
      generator.fill_to(15);
    endfunction

    // Copies hand over to the next through an indirect jump, the last one to the first
    function void ring(bkw_program_generator generator, vaddr_t base);
      for (int k = 0; k < copies; k++) entries.push_back(copy_base(base, k) + vaddr_t'(39'h100));
      foreach (entries[k]) begin
        generator.cursor = entries[k];
        generator.fill_to(4);
        void'(generator.emit(BR_IND, 1'b1, '0,
                             one_target(generator, entries[(k + 1) % copies])));
        generator.fill_to(15);
      end
      generator.image.boot_addr = entries[0];
    endfunction

    function void chain_program(bkw_program_generator generator, vaddr_t base, bit wrong_jump);
      generator.image.base = base;
      for (int k = 0; k < copies; k++)
      entries.push_back(chain_copy(generator, copy_base(base, k), wrong_jump));
      calling_main(generator, base);
    endfunction

    function void pair_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++) entries.push_back(pair_copy(generator, copy_base(base, k)));
      calling_main(generator, base);
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      env = env_now;
      cycle++;
      request(seen);
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      watch.step(seen, backend);
      if (seen.rst_n && seen.since_release >= 2 && !$isunknown(seen.l2_hold))
        observe_l2(seen, backend);
    endfunction

    // Requests to the unit, before the cycle's transfers
    virtual function void request(bkw_sample_t seen);
    endfunction

    // After the watch has taken the cycle
    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      check(watch.cycle > 0, "the L2 watch saw no cycle");
      check(watch.trig_loads > 0, "no trigger opened the activity window");
    endfunction
  endclass

  // COLD CALL CHAIN
  // Triggers at the cold jumps of evicted copies, L2 reads under the window, slot loads that
  // keep it open along the chain, moves of the chain's branches and their victims.
  class bkw_test_l2_cold_chain extends bkw_test_l2;
    function new(string name);
      super.new(name);
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);
      return 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.l2_reads > 200, $sformatf("only %0d L2 reads", watch.l2_reads));
      check(watch.l2_blocks > 50, $sformatf("only %0d blocks with L2 slots", watch.l2_blocks));
      check(watch.slot_loads > 20, $sformatf("only %0d slot loads", watch.slot_loads));
      check(watch.moves > 50, $sformatf("only %0d moves", watch.moves));
      check(watch.victims > 50 && watch.l2_writes > 50, $sformatf(
            "%0d victims offered, %0d written", watch.victims, watch.l2_writes));
    endfunction
  endclass

  // BACK-TO-BACK VICTIMS
  // A ring of copies whose windows each end in an indirect jump to the next. The targets fit
  // long ways only, so once the set is full every fill and move replaces way 3, and each
  // victim is the entry of the record before it. Commits are held back so that the entries
  // train in bursts.
  class bkw_test_l2_victim_chain extends bkw_test_l2;
    function new(string name);
      super.new(name);
      copies = 8;
      cycles = 12000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      ring(generator, base);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.commit_delay_min = 10;
      backend.commit_delay_max = 30;
      backend.two_commit_pct = 100;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.replace_ways > 100, $sformatf("only %0d replaced ways", watch.replace_ways));
      check(watch.victims_back_to_back > 10, $sformatf(
            "only %0d victims of a way written up to %0d cycles before",
            watch.victims_back_to_back, L2MoveWait));
      check(watch.victims > 50, $sformatf("only %0d victims offered", watch.victims));
    endfunction
  endclass

  // FULL VICTIM QUEUE
  // A ring of eight copies handed over by indirect jumps, each a run of 24 windows that jump
  // to the next one. Every fill replaces a way of a shared set, and the window keeps the L2
  // banks busy with reads. Wrong-path mispredicts add triggers.
  // Commits are held a fixed 40 cycles, so the FTQ fills and a run's entries train back to
  // back while S0 waits. The side port is then free to learn nearly every victim, and they
  // come faster than the L2 writes them. With commits right behind the resolves about half
  // the victims are lost for want of a read, and the queue drains as fast as it fills.
  class bkw_test_l2_victim_drop extends bkw_test_l2;
    int run_windows = 24;

    function new(string name);
      super.new(name);
      copies = 8;
      cycles = 14000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t ends[$];
      generator.image.base = base;
      for (int k = 0; k < copies; k++) begin
        vaddr_t entry = copy_base(base, k) + vaddr_t'(39'h100);
        generator.cursor = entry;
        for (int window = 0; window < run_windows - 1; window++) begin
          vaddr_t next = next_window(generator.cursor);
          generator.fill_to(4);
          void'(generator.emit(BR_JUMP, 1'b1, next));
          generator.fill_to(15);
        end
        entries.push_back(entry);
        ends.push_back(generator.cursor);
      end
      foreach (ends[k]) begin
        generator.cursor = ends[k];
        generator.fill_to(4);
        void'(generator.emit(BR_IND, 1'b1, '0, one_target(generator, entries[(k+1)%copies])));
        generator.fill_to(15);
      end
      generator.image.boot_addr = entries[0];
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 1;
      backend.commit_delay_min = 40;
      backend.commit_delay_max = 0;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 100;
      backend.wrong_mispredict_pct = 60;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.victims > 100, $sformatf("only %0d victims offered", watch.victims));
      check(watch.victims_dropped > 0, "no victim was dropped at the full queue");
      check(watch.l2_writes > 0, "no victim was written into the L2");
    endfunction
  endclass

  // VICTIMS UNDER HELD COMMITS
  // Six runs of 40 windows that jump to the next one, called from a main loop, with commits
  // held back 30 to 90 cycles, so the replacing writes of the cold runs train in bursts and
  // the queue holds 8 victims. It keeps the checks of the full-queue test.
  class bkw_test_l2_victim_held extends bkw_test_l2_victim_drop;
    function new(string name);
      super.new(name);
      copies = 6;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++) begin
        vaddr_t entry = copy_base(base, k);
        generator.cursor = entry;
        for (int window = 0; window < 39; window++) begin
          vaddr_t next = next_window(generator.cursor);
          generator.fill_to(4);
          void'(generator.emit(BR_JUMP, 1'b1, next));
          generator.fill_to(15);
        end
        generator.fill_to(4);
        void'(generator.emit(BR_RET, 1'b1));
        generator.fill_to(15);
        entries.push_back(entry);
      end
      calling_main(generator, base);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.latency_max = 6;
      backend.commit_delay_min = 30;
      backend.commit_delay_max = 60;
      backend.wrong_mispredict_pct = 50;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.max_queue >= L2QueueEntries, $sformatf(
            "the victim queue held at most %0d victims", watch.max_queue));
    endfunction
  endclass

  // MOVES MEETING READS OF THEIR SET
  // One-window loops of six copies, predicted from the L2 while earlier iterations move the
  // loop branch back. Forced writes stall S0 for one cycle, and a block read after the move
  // must take the moved branch from the way it wrote. Its return can still be an L2 slot,
  // since it moves in a record of its own. No branch may end up in two ways.
  class bkw_test_l2_fill_collide extends bkw_test_l2;
    vaddr_t follow_pc = '0;
    int follow_way = 0;
    off_t follow_off = '0;
    int follow_cycle = -1;
    bit follow_stalled = 0;
    int collisions = 0;
    int forced = 0;
    int checked_after = 0;
    bit l2_windows[window_t];
    l2_early_read_t early_reads[$];  // of the last 16 cycles

    function new(string name);
      super.new(name);
      cycles = 14000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++)
      entries.push_back(loop_copy(generator, copy_base(base, k), 24, 40));
      calling_main(generator, base);
      watch.check_duplicates = 1;
      return 1;
    endfunction

    // The loop window is read in every cycle, so a block takes the last read of its start PC
    // two or more cycles before its FTQ write, as the watch does for L2 reads
    function int early_read_cycle(vaddr_t pc);
      int found = -1;
      foreach (early_reads[k])
      if (early_reads[k].pc == pc && early_reads[k].cycle <= watch.cycle - 2)
        found = early_reads[k].cycle;
      return found;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      bkw_btb_wr_t wr = seen.btb_wr;
      bkw_ftq_wr_t ftq = seen.ftq_wr;
      int read_at;
      while (early_reads.size() > 0 && early_reads[0].cycle < watch.cycle - 16)
        void'(early_reads.pop_front());
      if (seen.early_rd.valid) begin
        l2_early_read_t read;
        read.cycle = watch.cycle;
        read.pc = seen.early_rd.pc;
        early_reads.push_back(read);
      end
      if (ftq.valid && !seen.be_redirect.valid && ftq.entry.meta.btb.slot_l2 != '0)
        l2_windows[pc_window(ftq.entry.block.start_pc)] = 1;

      // Moves of branches that blocks took from the L2
      if (wr.valid && follow_cycle >= 0 && wr.set == btb_set(follow_pc) && wr.way_en[follow_way])
        follow_cycle = -1;
      if (wr.valid)
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (wr.way_en[w] && wr.move[w])
          foreach (l2_windows[window])
          if (btb_set(window_pc(window)) == wr.set && btb_tag(window_pc(window)) == wr.entry[w].tag)
          begin
            follow_pc = window_pc(window);
            follow_way = w;
            follow_off = wr.entry[w].off;
            follow_cycle = watch.cycle;
            follow_stalled = seen.stall_early;
          end

      if (follow_cycle == watch.cycle - 1 && seen.early_rd.valid &&
          btb_set(seen.early_rd.pc) == btb_set(follow_pc)) begin
        collisions++;
        if (follow_stalled) forced++;
      end
      read_at = ftq.valid ? early_read_cycle(ftq.entry.block.start_pc) : -1;
      if (follow_cycle >= 0 && follow_cycle >= watch.cycle - 6 && ftq.valid &&
          !seen.be_redirect.valid && pc_window(ftq.entry.block.start_pc) == pc_window(follow_pc) &&
          read_at > follow_cycle) begin
        bit main_slot = 0;
        bit reachable;
        int below = 0;
        for (int s = 0; s < 2; s++) begin
          if (ftq.entry.block.slot[s].valid && ftq.entry.block.slot[s].off == follow_off &&
              !ftq.entry.meta.btb.slot_l2[s])
            main_slot = 1;
          if (ftq.entry.block.slot[s].valid && ftq.entry.block.slot[s].off < follow_off) below++;
        end
        // The moved branch can be a slot only if the block starts at or before it, does not end
        // before it and has no two slots below it
        reachable = follow_off >= ftq.entry.block.start_pc[4:1] &&
            follow_off <= ftq.entry.block.end_off && below < 2;
        checked_after++;
        check(ftq.entry.meta.btb.way_hit[follow_way] && (main_slot || !reachable), $sformatf(
              "block %h read after the move into way %0d does not take offset %0d from it",
              ftq.entry.block.start_pc, follow_way, follow_off));
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_fill_collide collisions %0d forced %0d checked_after %0d", collisions,
               forced, checked_after);
      check(watch.moves > 20, $sformatf("only %0d moves", watch.moves));
      check(watch.duplicates == 0, $sformatf("%0d writes left a branch in two ways",
                                             watch.duplicates));
      check(collisions > 0, "no move met a read of its set in the next cycle");
      check(checked_after > 0, "no block read after a move reached the FTQ");
    endfunction
  endclass

  // MAINTENANCE AROUND A TRIGGER
  // The hold from the transfer to maint_done_o around triggers. Each operation is accepted
  // from two cycles before a trigger to three after, and the L2 is read and moves again after.
  class bkw_test_l2_maint extends bkw_test_l2;
    localparam int Low = -2;
    localparam int High = 3;
    maint_op_e op;
    int reached[High-Low+1];  // by offset - Low
    int with_read = 0;  // accepted within a cycle of an L2 read
    int last_read = -10;
    int planned_issue = -1;
    int accepted_at = -1;
    int trigger_cycles[$];
    int next_try = 600;
    int done_seen = 0;

    function new(string name, maint_op_e test_op);
      super.new(name);
      op = test_op;
      cycles = 16000;
      foreach (reached[k]) reached[k] = 0;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);
      return 1;
    endfunction

    function bit raises_trigger(bkw_resolve_item item);
      bkw_block_t block = watch.blocks[item.resolve.ftq_idx];
      bit known = 0;
      for (int s = 0; s < 2; s++)
      if (block.slot[s].valid && block.slot[s].off == item.resolve.off &&
          block.slot[s].br_type == item.resolve.br_type)
        known = 1;
      return item.resolve.mispredict && item.resolve.taken && item.resolve.br_type != BR_NONE &&
          !known && !item.cancelled && !item.sent;
    endfunction

    function int next_offset();
      int best = 0;
      foreach (reached[k]) if (reached[k] < reached[best]) best = k;
      return best + Low;
    endfunction

    function bit all_reached();
      foreach (reached[k]) if (reached[k] == 0) return 0;
      return 1;
    endfunction

    virtual function void request(bkw_sample_t seen);
      if (cycle == planned_issue) begin
        env.maint.issue(op, env.backend.user_ctx.asid);
        planned_issue = -1;
        next_try = cycle + 1200;
        return;
      end
      if (planned_issue >= 0 || cycle < next_try || env.maint.busy() || !seen.maint_ready ||
          all_reached())
        return;

      // A mispredict due in back-end cycle d is sent in test cycle d + 1 and its trigger
      // reaches the L2 one cycle later. A request issued in cycle c is accepted in c + 1.
      // Triggers come only while code is cold, so the first tries follow the reset sweep and
      // each operation's flush. Once every offset is reached the run is left to the L2.
      foreach (env.backend.pending[k]) begin
        bkw_resolve_item item = env.backend.pending[k];
        int offset = next_offset();
        int issue_at = item.due + 1 + offset;
        if (!raises_trigger(item) || item.wrong || issue_at < cycle) continue;
        if (issue_at == cycle) begin
          env.maint.issue(op, env.backend.user_ctx.asid);
          next_try = cycle + 1200;
        end else begin
          planned_issue = issue_at;
        end
        break;
      end
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.l2_trig) trigger_cycles.push_back(watch.cycle);
      while (trigger_cycles.size() > 0 && trigger_cycles[0] < watch.cycle - 8)
        void'(trigger_cycles.pop_front());
      if (seen.maint_valid && seen.maint_ready) accepted_at = watch.cycle;
      if (seen.maint_done) begin
        done_seen++;
        next_try = watch.cycle + 1;
      end

      // Offsets are judged once every trigger up to three cycles on has been seen
      if (accepted_at >= 0 && watch.cycle == accepted_at + 2) begin
        foreach (trigger_cycles[k]) begin
          int offset = accepted_at - trigger_cycles[k];
          if (offset >= Low && offset <= High) reached[offset-Low]++;
        end
        accepted_at = -1;
      end
      if (seen.l2_rd.valid) last_read = watch.cycle;
      if (accepted_at >= 0 && watch.cycle == accepted_at + 1 && last_read >= accepted_at - 1)
        with_read++;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      string text = "";
      super.final_checks(backend, scoreboard);
      foreach (reached[k]) text = {text, $sformatf(" %0d", reached[k])};
      $display("METRIC l2_maint_offsets%s with_read %0d", text, with_read);
      foreach (reached[k])
      check(reached[k] > 0, $sformatf("no operation accepted %0d cycles from a trigger", k + Low));
      check(with_read > 0, "no operation accepted within a cycle of an L2 read");
      check(env.maint.done[op] > 0 && done_seen == env.maint.total_done(), $sformatf(
            "%0d operations finished", env.maint.done[op]));
      check(watch.l2_reads_after_done > 0, "no L2 read after an operation finished");
      check(watch.moves_after_done > 0, "no move after an operation finished");
    endfunction
  endclass

  // REDUCED MODE WITH THE L2 BUSY
  // Parks with L2 reads or victims in flight. Nothing reads or writes the parked L2, and
  // after each wake the window opens and blocks take L2 slots again.
  class bkw_test_l2_pwr extends bkw_test_l2;
    localparam int Entries = 3;
    int asked = 0;
    int next_at = 3000;
    int with_read = 0;
    int with_victims = 0;
    int wake_l2_sweeps = 0;
    int l2_blocks_after_wake = 0;
    bit woken = 0;
    bit wake_l2_seen = 0;
    int last_victim = -100;

    function new(string name);
      super.new(name);
      cycles = 16000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);
      return 1;
    endfunction

    virtual function void request(bkw_sample_t seen);
      bit victim = cycle - last_victim <= 2;
      if (asked >= Entries || cycle < next_at || env.pwr.busy() || env.maint.busy()) return;

      // Reads come more often than victims, so every other entry waits for a victim
      if (asked % 2 == 0 ? !victim : !seen.l2_rd.valid) return;
      env.pwr.hold_low = 600;
      env.pwr.hold_high = 900;
      env.pwr.raise_now();
      asked++;
      next_at = cycle + 3500;
      if (seen.l2_rd.valid) with_read++;
      if (victim) with_victims++;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.l2_vic.valid != '0) last_victim = cycle;
      if (seen.pwr_ack && seen.pwr_req)
        check(seen.sweep.off[GRP_L2], "pwr_ack_o is high with the L2 not parked");
      if (seen.sweep.off[GRP_L2])
        check(!seen.l2_rd.valid && !seen.l2_wr.valid && seen.l2_vic.valid == '0,
              "L2 read, written or offered a victim while parked");
      if (seen.pwr_ack && !seen.pwr_req && seen.sweep.active[GRP_L2]) wake_l2_seen = 1;
      if (!seen.pwr_ack && wake_l2_seen) begin
        wake_l2_sweeps++;
        wake_l2_seen = 0;
        woken = 1;
      end
      if (woken && seen.ftq_wr.valid && seen.ftq_wr.entry.meta.btb.slot_l2 != '0)
        l2_blocks_after_wake++;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_pwr asked %0d with_read %0d with_victims %0d wake_sweeps %0d", asked,
               with_read, with_victims, wake_l2_sweeps);
      check(env.pwr.entries >= Entries && env.pwr.wakes >= Entries, $sformatf(
            "%0d entries into reduced mode and %0d wakes", env.pwr.entries, env.pwr.wakes));
      check(wake_l2_sweeps >= Entries, $sformatf("the L2 was swept in only %0d wakes",
                                                 wake_l2_sweeps));
      check(with_read > 0, "reduced mode was never requested in an L2 read");
      check(with_victims > 0, "reduced mode was never requested with a victim in flight");
      check(env.pwr.reduced_writes > 200, $sformatf("only %0d blocks predicted in reduced mode",
                                                    env.pwr.reduced_writes));
      check(l2_blocks_after_wake > 0, "no block took an L2 slot after a wake");
    endfunction
  endclass

  // RESET ALONE IN MID-TRAFFIC
  // The unit alone is reset in the cycle of an L2 read with moves due, and the back end sends
  // its stale resolves and commits from the first cycle after reset. The window stays closed
  // until a trigger, and the L2 fills again.
  class bkw_test_l2_reset extends bkw_test_l2;
    bit reset_done = 0;
    int reset_cycle = -1;
    bit trig_after = 0;
    int stale_before = 0;
    int stale_first = 0;
    int moves_after = 0;
    int writes_after = 0;

    function new(string name);
      super.new(name);
      unit_reset = 1;
      cycles = 12000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);
      return 1;
    endfunction

    virtual function void request(bkw_sample_t seen);
      if (reset_done && (!seen.rst_n || seen.since_release < 2))
        stale_before = env.backend.stale_sent;
      if (reset_done && seen.rst_n && seen.since_release == 2)
        stale_first = env.backend.stale_sent - stale_before;
      // The back end must hold a block in the reset, or it has no stale index to send
      if (reset_done || cycle < 4000 || $isunknown(seen.l2_rd) || !seen.l2_rd.valid ||
          watch.moves_due.size() == 0 || env.backend.blocks.size() == 0)
        return;
      reset_request = 1;
      reset_done = 1;
      reset_cycle = cycle;
      env.backend.stale_pct = 100;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (!reset_done || cycle <= reset_cycle) return;
      if (seen.since_release <= 5)
        check(!seen.be_redirect.valid, "redirect before any entry is live after reset");
      if (seen.l2_trig) trig_after = 1;
      if (!trig_after) check(!seen.l2_rd.valid, "L2 read after reset before any trigger");
      if (seen.btb_wr.valid && seen.btb_wr.move != '0) moves_after++;
      if (seen.l2_wr.valid) writes_after++;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_reset cycle %0d stale_first %0d moves_after %0d writes_after %0d",
               reset_cycle, stale_first, moves_after, writes_after);
      check(reset_done, "no reset in the cycle of an L2 read with moves due");
      check(stale_first > 0, "no stale traffic in the first cycle after reset");
      check(trig_after, "no trigger after the reset");
      check(moves_after > 0 && writes_after > 0, "no move or L2 write after the reset");
    endfunction
  endclass

  // REDIRECTS IN CONSECUTIVE CYCLES
  // A wrong-path jump after the cold jump of F mispredicts first, and the architectural one
  // follows one to three cycles later. Both raise triggers, and the second reloads the count.
  class bkw_test_l2_redirects extends bkw_test_l2;
    int consecutive = 0;
    int last_redirect = -10;
    int trig_reloads = 0;  // triggers that find the window open

    function new(string name);
      super.new(name);
      cycles = 14000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b1);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.pair_mode = 2;
    endfunction

    // The watch has already stepped, so its trigger flag is the one due in the next cycle
    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.be_redirect.valid && watch.trig_due) begin
        if (last_redirect == watch.cycle - 1) consecutive++;
        last_redirect = watch.cycle;
      end
      if (seen.l2_trig && watch.loaded_now && !seen.l2_hold && last_redirect >= watch.cycle - 4)
        trig_reloads++;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_redirects consecutive %0d reloads %0d pairs %0d", consecutive,
               trig_reloads, backend.pairs_younger_first);
      check(consecutive > 0, "no two redirects in consecutive cycles both raised a trigger");
      check(trig_reloads > 1, "no trigger reloaded the window");
    endfunction
  endclass

  // RANDOM PROGRAMS OVER THE BTB
  // Six random programs 32 MiB apart share every set, so their footprint exceeds the BTB.
  // Each main loop hands over to the next program with an indirect jump.
  class bkw_test_l2_random extends bkw_test_l2;
    int programs = 6;

    function new(string name);
      super.new(name);
      traps = 1;
      cycles = 14000;
      void'($value$plusargs("l2_programs=%d", programs));
    endfunction

    // A program's entries reach the L2 only when later programs evict them, and they are used
    // only if the ring comes back before the next operation or park empties the L2, so the
    // programs are kept short and flat and resolves come quickly.
    virtual function void shape_program(bkw_program_generator generator);
      super.shape_program(generator);
      foreach (generator.weight[k]) generator.weight[k] = generator.rng.range(1, 6);
      generator.code_budget = 2 * 1024;
      generator.max_nest = 1;
      generator.recursion_max = 4;
      generator.main_statements = generator.rng.range(3, 5);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.latency_max = 6;
    endfunction

    // At the partners' own random rates the L2 is closed most of the time and the BTB never
    // fills, so an operation of a random kind goes out every 4,000 cycles and a short stay in
    // reduced mode 2,000 cycles after each.
    virtual function void request(bkw_sample_t seen);
      if (cycle == 1) begin
        env.maint.random_on = 0;
        env.pwr.random_on = 0;
        env.pwr.hold_low = 300;
        env.pwr.hold_high = 600;
      end
      if (cycle % 4000 == 3000 && !env.maint.busy()) env.maint.random_request();
      if (cycle % 4000 == 1000 && cycle > 1000 && !env.pwr.busy()) env.pwr.ask();
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t boots[$];
      vaddr_t last_jumps[$];
      for (int k = 0; k < programs; k++) begin
        generator.functions.delete();
        generator.open_loops.delete();
        generator.have_recursive = 0;
        generator.in_leaf = 0;
        generator.build(SHAPE_MIX, copy_base(base, k));
        boots.push_back(generator.image.boot_addr);
        last_jumps.push_back(generator.image.starts[generator.image.starts.size()-1]);
      end
      foreach (last_jumps[k]) begin
        insn_t insn = generator.image.insn[last_jumps[k]];
        insn.br_type = BR_IND;
        insn.target = '0;
        insn.behaviour = one_target(generator, boots[(k+1)%programs]);
        generator.image.insn[last_jumps[k]] = insn;
      end
      generator.image.boot_addr = boots[0];
      generator.image.base = base;
      return 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.victims > 0, "no victim offered to the L2");
      check(watch.l2_blocks > 0, "no block took an L2 slot");
      check(watch.moves > 0, "no L2 slot was moved");
    endfunction
  endclass
