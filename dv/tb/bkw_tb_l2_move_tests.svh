  // L2 MOVE, WINDOW AND YIELD TESTS

  // MAIN AND L2 SLOTS IN ONE BLOCK
  // Copies of a window with a rare conditional branch at halfword 2 and a jump at halfword
  // 10. The branches replace different ways of the full set, so a block often finds one in
  // the main BTB and the other in the L2. Such a block must predict both, so its entry trains
  // with no mispredict when the conditional branch falls through.
  // In every other copy the jump is indirect and lands on two halfwords of its tail in turn.
  // Its main way is then updated in place while the L2 still holds an older target, and a
  // block that finds both at the jump's offset must take the main way.
  class bkw_test_l2_mixed_window extends bkw_test_l2;
    int same_offset = 0;  // main way and L2 way hit at one offset of the block
    int same_offset_differ = 0;  // of them with another type or target in the L2
    int main_checked = 0;  // slots compared with the shadow of the main way

    function new(string name);
      super.new(name);
      cycles = 14000;
    endfunction

    function vaddr_t turning_copy(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = base + vaddr_t'(39'h100);
      vaddr_t side = base + vaddr_t'(39'h300);
      vaddr_t tail = base + vaddr_t'(39'h200);
      bkw_behaviour landing = new();
      landing.kind = TARGET_CYCLE;
      landing.targets.push_back(tail);
      landing.targets.push_back(tail + vaddr_t'(39'h4));
      generator.cursor = top;
      generator.fill_to(1);
      void'(generator.emit(BR_COND, 1'b1, side, generator.pattern_behaviour(32'h1, 8)));
      generator.fill_to(9);
      void'(generator.emit(BR_IND, 1'b1, '0, generator.add_behaviour(landing)));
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

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++)
      entries.push_back(k % 2 == 1 ? turning_copy(generator, copy_base(base, k)) :
                                     pair_copy(generator, copy_base(base, k)));
      calling_main(generator, base);
      return 1;
    endfunction

    // A main way and an L2 way that hit the block at one offset give a main slot there. The
    // way's content is taken from the shadow only when no write to it landed from the cycle
    // before the read on, because a read in the landing cycle may see either content.
    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      bkw_ftq_wr_t ftq = seen.ftq_wr;
      bkw_block_t block = ftq.entry.block;
      bkw_btb_meta_t meta = ftq.entry.meta.btb;
      logic [BtbSetW-1:0] set = btb_set(block.start_pc);
      int read;
      if (!ftq.valid || seen.be_redirect.valid || !meta.l2_read || meta.swept || seen.sweeping)
        return;
      read = watch.find_read(block.start_pc);
      if (read < 0) return;
      for (int off = int'(block.start_pc[4:1]); off < 16; off++) begin
        int main_way = -1;
        int slot = -1;
        bit covered;
        bit differ = 0;
        for (int w = 0; w < BKW_CFG.btb_ways; w++)
        if (meta.way_valid[w] && meta.way_hit[w] && meta.way_off[w] == off_t'(off)) main_way = w;
        if (main_way < 0) continue;
        for (int s = 0; s < 2; s++)
        if (block.slot[s].valid && block.slot[s].off == off_t'(off)) slot = s;
        covered = block.end_off >= off_t'(off) &&
            !(block.slot[0].valid && block.slot[1].valid && block.slot[1].off < off_t'(off));
        foreach (watch.reads[read].way[w]) begin
          bkw_l2_entry_t entry = watch.reads[read].way[w];
          bkw_btb_entry_t held = watch.btb[set][main_way];
          int key = int'(set) * 4 + main_way;
          vaddr_t l2_target;
          vaddr_t main_target;
          if (!watch.l2_hits(entry, block, off_t'(off))) continue;
          same_offset++;
          check(slot >= 0 || !covered, $sformatf(
                "block %h has no slot at offset %0d, where main way %0d and L2 way %0d hit",
                block.start_pc, off, main_way, w));
          if (slot < 0) break;
          check(!meta.slot_l2[slot] && int'(block.slot[slot].way) == main_way, $sformatf(
                "slot %0d of block %h at offset %0d is not taken from main way %0d over L2 way %0d",
                slot, block.start_pc, off, main_way, w));
          if ((watch.last_write_cycle.exists(key) &&
               watch.last_write_cycle[key] >= watch.reads[read].cycle - 1) ||
              held.br_type == BR_NONE || held.off != off_t'(off) ||
              held.tag != btb_tag(block.start_pc))
            break;
          l2_target = rebuild_target(pc_window(block.start_pc), off_t'(off), entry.target,
                                     entry.long_form);
          main_target = rebuild_target(pc_window(block.start_pc), off_t'(off), held.target,
                                       main_way >= 2);
          if (entry.br_type != held.br_type || l2_target != main_target) differ = 1;
          main_checked++;
          check(block.slot[slot].br_type == held.br_type && block.slot[slot].target == main_target,
                $sformatf("slot %0d of block %h holds %s to %h, main way %0d %s to %h, L2 %s to %h",
                          slot, block.start_pc, block.slot[slot].br_type.name(),
                          block.slot[slot].target, main_way, held.br_type.name(), main_target,
                          entry.br_type.name(), l2_target));
          break;
        end
        if (differ) same_offset_differ++;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_mixed_window same_offset %0d differ %0d main_checked %0d", same_offset,
               same_offset_differ, main_checked);
      check(watch.mixed_blocks > 0, "no block had a main slot and an L2 slot");
      check(watch.mixed_clean > 0, "no block with a main slot and an L2 slot trained without a mispredict");
      check(same_offset_differ > 0,
            "no block met a main way and an L2 way of other content at one offset");
    endfunction
  endclass

  // TWO L2 SLOTS MOVED INTO A FULL SET
  // The same windows with both branches evicted. A block that takes both slots from the L2
  // moves both in one record, and they must take two ways without leaving a branch in two.
  class bkw_test_l2_move_two extends bkw_test_l2;
    function new(string name);
      super.new(name);
      cycles = 14000;
      copies = 8;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      pair_program(generator, base);
      watch.check_duplicates = 1;
      return 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.two_move_full > 0, "no record moved two L2 slots into a full set");
      check(watch.moves_not_taken > 0, "no not-taken L2 slot was moved");
    endfunction
  endclass

  // MOVES INTO ONE WAY BACK TO BACK
  // A ring of eight copies with long indirect targets, so every move into the full set
  // replaces way 3, and with commits held back the moves come in bursts. The victim of each
  // move is the entry that the move before it wrote, offered as it was or lost and counted.
  class bkw_test_l2_move_back_to_back extends bkw_test_l2_victim_chain;
    function new(string name);
      super.new(name);
      cycles = 14000;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.move_victims + watch.move_victims_lost > 0,
            "no move replaced a way that a move had written shortly before");
    endfunction
  endclass

  // PHANTOM L2 SLOTS
  // Window B shares the BTB set and tag of window A in another copy region, and has no
  // branch where A has its jump. Evictors of the same set push A's jump into the L2, and B,
  // called while the window is open, finds it there. The unit runs under two ASIDs of one
  // hash, switched at traps. The phantom slot has no resolve, so it must never be moved.
  class bkw_test_l2_phantom extends bkw_test_l2;
    function new(string name);
      super.new(name);
      cycles = 16000;
      traps = 1;
      trap_gap_low = 300;
      trap_gap_high = 900;
      switch_ctx = 1;
    endfunction

    virtual function vaddr_t jump_window(bkw_program_generator generator, vaddr_t top);
      vaddr_t tail = top + vaddr_t'(39'h100);
      generator.cursor = top;
      generator.fill_to(5);
      void'(generator.emit(BR_JUMP, 1'b1, tail));
      generator.fill_to(15);
      generator.cursor = tail;
      generator.fill_to(3);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      return top;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t first = copy_base(base, 0) + vaddr_t'(39'h100);
      // Bits 16 and 26 flip one bit of both halves of the set and the tag, bit 6 undoes it
      vaddr_t alias_pc = first ^ vaddr_t'(39'h400_0000) ^ vaddr_t'(39'h1_0000) ^ vaddr_t'(39'h40);
      generator.image.base = base;
      watch.image = generator.image;
      watch.strict_direct = 0;
      check(btb_set(alias_pc) == btb_set(first) && btb_tag(alias_pc) == btb_tag(first),
            "the alias window does not share the set and tag");
      entries.push_back(jump_window(generator, first));
      for (int k = 1; k < copies; k++)
      entries.push_back(jump_window(generator, copy_base(base, k) + vaddr_t'(39'h100)));
      generator.cursor = alias_pc;
      generator.fill_to(11);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      entries.push_back(alias_pc);
      order_calls();
      calling_main(generator, base);
      generator.cursor = copy_base(base, copies + 2);
      generator.handler();
      return 1;
    endfunction

    // Order in which the main loop calls the windows
    virtual function void order_calls();
    endfunction

    // The knobs are fixed at the values the simulator's solver drew for this seed, because those
    // of the Verilator build's solver evicted no alias copy into the L2, and the test then had no
    // phantom to follow
    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 84;
      backend.latency_max = 18;
      backend.commit_delay_max = 5;
      backend.wrong_resolve_pct = 38;
      backend.asids.push_back(16'h0024);
      backend.asids.push_back(16'h0420);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.phantom_slots > 0, "no block took a phantom slot from the L2");
      check(backend.ctx_switches > 0, "no ASID switch took place");
    endfunction
  endclass

  // PHANTOM CONDITIONAL SLOTS PREDICTED NOT TAKEN
  // As above, but A has a conditional branch taken once in four where it had its jump, and
  // returns from the next window when it falls through. B's block predicts the phantom not
  // taken, so nothing redirects or traps there, and the block ends at B's return, which trains.
  // The phantom then lies before the end of a trained entry, and only its missing outcome
  // keeps it out of the main BTB.
  // Copy A is called after the other copies. The branches fill ways 0 to 3 in call order and
  // every later fill replaces way 3, so A's branch must not be among the first four.
  class bkw_test_l2_phantom_not_taken extends bkw_test_l2_phantom;
    function new(string name);
      super.new(name);
    endfunction

    virtual function vaddr_t jump_window(bkw_program_generator generator, vaddr_t top);
      vaddr_t tail = top + vaddr_t'(39'h100);
      generator.cursor = top;
      generator.fill_to(5);
      void'(generator.emit(BR_COND, 1'b1, tail, generator.pattern_behaviour(32'h1, 4)));
      generator.fill_to(15);
      generator.fill_to(3);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      generator.cursor = tail;
      generator.fill_to(3);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      return top;
    endfunction

    virtual function void order_calls();
      vaddr_t first = entries.pop_front();
      entries.insert(copies - 1, first);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.phantom_exposed > 0,
            "no phantom conditional slot lay before the end of a trained entry");
    endfunction
  endclass

  // WINDOW EXPIRY AND RELOAD
  // The cold call chains of the copies keep the window open by slot loads, and after each
  // call the main loop spins 70 times in one window of its own, so the window expires after
  // 64 blocks without an L2 slot. The watch checks every block's read against the count.
  class bkw_test_l2_window_expiry extends bkw_test_l2;
    function new(string name);
      super.new(name);
      cycles = 16000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = copy_base(base, copies) + vaddr_t'(39'h4000);
      generator.image.base = base;
      for (int k = 0; k < copies; k++)
      entries.push_back(chain_copy(generator, copy_base(base, k), 1'b0));
      generator.cursor = top;
      generator.image.boot_addr = top;
      foreach (entries[k]) begin
        vaddr_t spin;
        generator.fill_to(0);
        void'(generator.emit(BR_INDCALL, 1'b0, '0, one_target(generator, entries[k])));
        generator.fill_to(15);
        spin = generator.cursor;
        generator.fill_to(3);
        void'(generator.emit(BR_COND, 1'b1, spin, generator.nest_loop(70, 70)));
        generator.fill_to(15);
      end
      generator.fill_to(0);
      void'(generator.emit(BR_JUMP, 1'b1, top));
      generator.fill_to(15);
      return 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.expiries > 0, "the activity window never expired");
      check(watch.reloads > 0, "no L2 slot reloaded an open window");
    endfunction
  endclass

  // READ GIVEN UP TO A VICTIM STEP
  // After each cold copy the main loop spins in a window of the copies' BTB set, one block a
  // cycle, while the copy's victims wait for the same L2 bank. A step refused twice takes the
  // bank, and the spinning block goes without its read.
  class bkw_test_l2_yield extends bkw_test_l2;
    function new(string name);
      super.new(name);
      cycles = 14000;
      copies = 8;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t spin = copy_base(base, copies + 1) + vaddr_t'(39'h100);
      vaddr_t top = copy_base(base, copies) + vaddr_t'(39'h4000);
      generator.image.base = base;
      for (int k = 0; k < copies; k++)
      entries.push_back(chain_copy(generator, copy_base(base, k), 1'b0));
      generator.cursor = spin;
      generator.fill_to(1);
      void'(generator.emit(BR_COND, 1'b1, spin, generator.nest_loop(40, 40)));
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      generator.cursor = top;
      generator.image.boot_addr = top;
      foreach (entries[k]) begin
        generator.fill_to(0);
        void'(generator.emit(BR_INDCALL, 1'b0, '0, one_target(generator, entries[k])));
        generator.fill_to(15);
        generator.fill_to(0);
        void'(generator.emit(BR_INDCALL, 1'b0, '0, one_target(generator, spin)));
        generator.fill_to(15);
      end
      generator.fill_to(0);
      void'(generator.emit(BR_JUMP, 1'b1, top));
      generator.fill_to(15);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 2;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.yields > 0, "no L2 read was given up to a victim step");
      check(watch.l2_writes > 0, "no victim was written into the L2");
    endfunction
  endclass

  // VICTIM WRITE AND READ OF ONE L2 SET
  // Three copies in a ring whose long indirect jumps compete for ways 2 and 3, so each copy's
  // branch is evicted and read again within a few cycles. A jump lands on the start of the
  // next copy's window and on its third halfword in turn, so its main way is updated in place
  // and its victim often carries another target than the L2's copy. A read in the cycle after
  // a victim write of its set sees the written entry, so a hitting entry must be a slot of the
  // block unless the block ends before it or two lower slots fill it, and an L2 slot there
  // must hold the written target.
  class bkw_test_l2_update_collide extends bkw_test_l2;
    l2_set_t written_set;
    bkw_l2_entry_t written;
    bit written_changed;  // the write replaced another entry
    int written_at = -10;
    int collide_reads[vaddr_t];  // start PC of a colliding read and its cycle
    bkw_l2_entry_t collide_entry[vaddr_t];
    bit collide_changed[vaddr_t];
    int collisions = 0;
    int changed_collisions = 0;
    int checked = 0;
    int changed_checked = 0;
    int changed_l2_slots = 0;

    function new(string name);
      super.new(name);
      copies = 3;
      cycles = 16000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++) entries.push_back(copy_base(base, k) + vaddr_t'(39'h100));
      foreach (entries[k]) begin
        bkw_behaviour landing = new();
        landing.kind = TARGET_CYCLE;
        landing.targets.push_back(entries[(k + 1) % copies]);
        landing.targets.push_back(entries[(k + 1) % copies] + vaddr_t'(39'h4));
        generator.cursor = entries[k];
        generator.fill_to(4);
        void'(generator.emit(BR_IND, 1'b1, '0, generator.add_behaviour(landing)));
        generator.fill_to(15);
      end
      generator.image.boot_addr = entries[0];
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 12;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      bkw_ftq_wr_t ftq = seen.ftq_wr;

      // Skip reads squashed by a redirect in their own cycle, because a later block of the same
      // start PC would otherwise be judged against their write
      if (seen.l2_rd.valid && written_at == watch.cycle - 1 && seen.l2_rd.set == written_set &&
          !seen.be_redirect.valid && !seen.s1_redirect) begin
        collisions++;
        if (written_changed) changed_collisions++;
        collide_reads[seen.early_rd.pc] = watch.cycle;
        collide_entry[seen.early_rd.pc] = written;
        collide_changed[seen.early_rd.pc] = written_changed;
      end
      if (seen.l2_wr.valid) begin
        written_set = seen.l2_wr.set;
        written = seen.l2_wr.entry;
        written_changed = seen.l2_wr.entry != watch.l2_overwritten;
        written_at = watch.cycle;
      end
      if (ftq.valid && !seen.be_redirect.valid && ftq.entry.meta.btb.l2_read &&
          collide_reads.exists(ftq.entry.block.start_pc) &&
          watch.find_read(ftq.entry.block.start_pc) >= 0 &&
          watch.reads[watch.find_read(ftq.entry.block.start_pc)].cycle ==
          collide_reads[ftq.entry.block.start_pc] && !seen.sweeping) begin
        bkw_block_t block = ftq.entry.block;
        bkw_l2_entry_t entry = collide_entry[block.start_pc];
        bit changed = collide_changed[block.start_pc];
        vaddr_t target = rebuild_target(pc_window(block.start_pc), entry.off, entry.target,
                                        entry.long_form);
        bit placed = block.end_off < entry.off || (block.slot[0].valid && block.slot[1].valid &&
                                                   block.slot[1].off < entry.off);
        for (int s = 0; s < 2; s++)
        if (block.slot[s].valid && block.slot[s].off == entry.off) placed = 1;
        if (watch.l2_hits(entry, block, entry.off) && entry.off >= block.start_pc[4:1]) begin
          checked++;
          if (changed) changed_checked++;
          check(placed, $sformatf("block %h read its L2 set after the write of offset %0d and has no slot there",
                                  block.start_pc, entry.off));

          // A main way at the offset wins, so only an L2 slot shows the written entry
          for (int s = 0; s < 2; s++)
          if (block.slot[s].valid && block.slot[s].off == entry.off &&
              ftq.entry.meta.btb.slot_l2[s]) begin
            if (changed) changed_l2_slots++;
            check(block.slot[s].br_type == entry.br_type && block.slot[s].target == target,
                  $sformatf("L2 slot %0d of block %h holds %s to %h, the write before %s to %h",
                            s, block.start_pc, block.slot[s].br_type.name(), block.slot[s].target,
                            entry.br_type.name(), target));
          end
        end
        collide_reads.delete(block.start_pc);
        collide_entry.delete(block.start_pc);
        collide_changed.delete(block.start_pc);
      end

      // A park or sweep of the L2 takes the L2 slots from a block that S1 still holds, so the
      // colliding reads are forgotten once this cycle's write has been judged
      if (group_closed(seen.sweep, GRP_L2)) begin
        collide_reads.delete();
        collide_entry.delete();
        collide_changed.delete();
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_update_collide collisions %0d changed %0d checked %0d", collisions,
               changed_collisions, checked);
      $display("METRIC l2_update_collide changed_checked %0d changed_l2_slots %0d",
               changed_checked, changed_l2_slots);
      check(collisions > 0, "no L2 read met a victim write of its set in the cycle before");
      check(checked > 0, "no block that read a freshly written entry reached the FTQ");
      check(changed_l2_slots > 0,
            "no block took an L2 slot from a write of the cycle before that replaced an entry");
    endfunction
  endclass

  // OPERATIONS AND POWER-DOWN WITH READS AND MOVES IN FLIGHT
  // A flush by ASID, a fence.i or a power request goes out in a cycle with an L2 read and
  // moves due. The hold or the park must stop every read, and after done or wake the window
  // opens again and moves resume.
  class bkw_test_l2_inflight extends bkw_test_l2;
    localparam int Rounds = 3;
    maint_op_e op;
    bit power;
    int issued = 0;
    int next_at = 2500;
    int with_moves = 0;
    int done_seen = 0;

    function new(string name, maint_op_e test_op, bit use_power);
      super.new(name);
      op = test_op;
      power = use_power;
      cycles = 14000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);
      return 1;
    endfunction

    virtual function void request(bkw_sample_t seen);
      if (issued >= Rounds || cycle < next_at || env.pwr.busy() || env.maint.busy()) return;
      if (!seen.l2_rd.valid || watch.moves_due.size() == 0) return;
      if (power) begin
        env.pwr.hold_low = 400;
        env.pwr.hold_high = 700;
        env.pwr.raise_now();
      end else begin
        if (!seen.maint_ready) return;
        env.maint.issue(op, env.backend.user_ctx.asid);
      end
      issued++;
      with_moves++;
      next_at = cycle + 3500;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.maint_done) done_seen++;
      if (seen.l2_hold || seen.sweep.off[GRP_L2])
        check(!seen.l2_rd.valid, "L2 read under the hold or while parked");
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_inflight issued %0d done %0d", issued, done_seen);
      check(issued >= Rounds, $sformatf("only %0d requests with reads and moves in flight",
                                        issued));
      if (power)
        check(env.pwr.wakes >= Rounds, $sformatf("only %0d wakes", env.pwr.wakes));
      else
        check(done_seen >= Rounds, $sformatf("only %0d operations finished", done_seen));
      check(watch.l2_reads_after_done > 0 || power, "no L2 read after an operation finished");
      check(watch.moves_after_done > 0 || power, "no move after an operation finished");
    endfunction
  endclass

  function automatic bkw_test create_l2_test(string name);
    bkw_test test;
    case (name)
      "l2_cold_chain": test = bkw_test_l2_cold_chain::new(name);
      "l2_victim_chain": test = bkw_test_l2_victim_chain::new(name);
      "l2_victim_drop": test = bkw_test_l2_victim_drop::new(name);
      "l2_victim_held": test = bkw_test_l2_victim_held::new(name);
      "l2_fill_collide": test = bkw_test_l2_fill_collide::new(name);
      "l2_maint_flush_asid": test = bkw_test_l2_maint::new(name, MAINT_FLUSH_ASID);
      "l2_maint_fence_i": test = bkw_test_l2_maint::new(name, MAINT_FENCE_I);
      "l2_maint_flush_all": test = bkw_test_l2_maint::new(name, MAINT_FLUSH_ALL);
      "l2_pwr": test = bkw_test_l2_pwr::new(name);
      "l2_reset": test = bkw_test_l2_reset::new(name);
      "l2_redirects": test = bkw_test_l2_redirects::new(name);
      "l2_random": test = bkw_test_l2_random::new(name);
      "l2_mixed_window": test = bkw_test_l2_mixed_window::new(name);
      "l2_move_two": test = bkw_test_l2_move_two::new(name);
      "l2_move_back_to_back": test = bkw_test_l2_move_back_to_back::new(name);
      "l2_phantom": test = bkw_test_l2_phantom::new(name);
      "l2_phantom_not_taken": test = bkw_test_l2_phantom_not_taken::new(name);
      "l2_window_expiry": test = bkw_test_l2_window_expiry::new(name);
      "l2_yield": test = bkw_test_l2_yield::new(name);
      "l2_update_collide": test = bkw_test_l2_update_collide::new(name);
      "l2_inflight_flush_asid": test = bkw_test_l2_inflight::new(name, MAINT_FLUSH_ASID, 1'b0);
      "l2_inflight_fence_i": test = bkw_test_l2_inflight::new(name, MAINT_FENCE_I, 1'b0);
      "l2_inflight_pwr": test = bkw_test_l2_inflight::new(name, MAINT_FENCE_I, 1'b1);
      default: test = create_l2_closure_test(name);
    endcase
    return test;
  endfunction
