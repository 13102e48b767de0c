  // L2 BTB AND PREFETCH BUFFER TESTS
  typedef logic [WindowW+PrivW+AsidHashW-1:0] l2_key_t;

  typedef struct {
    epoch_t epoch;
    int     cycle;    // installed at the end of this cycle
    bit     chained;
    bit     old_valid;  // the record it replaced, still seen in the cycle of the install
    epoch_t old_epoch;
    bit     old_chained;
  } l2_record_t;

  typedef struct {
    int     cycle;
    vaddr_t pc;
    bit     hit;      // a record of the current epoch was visible to the read
    bit     chained;
  } l2_read_t;

  typedef struct {
    int      cycle;
    window_t target;
    window_t ret;
    bit      call;
    int      groups;    // target and return groups this trigger should read
    int      read;      // of them, read before a newer trigger
    bit      filtered;
  } l2_trigger_t;

  function automatic l2_key_t l2_key(window_t window, priv_t priv, asid_hash_t hash);
    return {window, priv, hash};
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

  // Shadow of the prefetch buffer, the main BTB and the trigger path, built from the sample.
  // The buffer shadow never evicts, so it holds every record the design may still hold.
  class bkw_l2_watch;
    int cycle = 0;
    int unknown_cycles = 0;
    l2_record_t records[l2_key_t];
    l2_read_t reads[$];  // early reads of the last 64 cycles
    l2_read_t pc_reads[vaddr_t][$];  // last four reads of each start PC
    bkw_btb_entry_t btb[BKW_CFG.btb_sets][BKW_CFG.btb_ways];
    bkw_block_t blocks[FtqEntries];
    bit check_duplicates = 0;

    // state of the previous cycle
    bit prev_clear = 1;
    bit prev_transfer = 0;
    bit prev_rst = 0;
    bit prev_btb_sweep = 0;
    epoch_t prev_epoch = '0;
    bkw_l2_rd_t prev_rd = '0;
    bit trig_due = 0;
    bkw_l2_trig_t trig_expected;
    bit hold_expected = 0;
    int parked_for = 0;

    // this cycle
    bit trig_taken;
    int last_done = -1;
    int installed_now = 0;

    // counts
    int triggers = 0;
    int triggers_taken = 0;
    int triggers_held = 0;  // seen while l2_hold was high or with an older epoch
    int region_reads = 0;
    int chained_reads = 0;
    int filtered = 0;
    int installed = 0;
    int installed_after_done = 0;
    int pf_blocks = 0;
    int pf_used = 0;  // written with buffer slots
    int pf_chained = 0;  // of them, from a chained region
    int pf_after_done = 0;
    int early_misses = 0;  // reads of a window whose record came after them
    int victim_reads = 0;
    int victims = 0;
    int victims_lost = 0;
    int victim_drops = 0;
    int l2_writes = 0;
    int btb_writes = 0;
    int replace_fills = 0;
    int duplicates = 0;
    int back_to_back = 0;  // victim read of a way filled at most 4 cycles before
    int last_fill[int];  // cycle of the last write per set and way
    int taken_at = -1;  // last taken trigger whose first read is still to come
    int read_delay[5] = '{0, 0, 0, 0, 0};  // cycles from a taken trigger to its first read

    function bit l2_open(bkw_sample_t seen);
      return !seen.sweep.active[GRP_L2] && !seen.sweep.off[GRP_L2];
    endfunction

    function bit groups_open(bkw_sample_t seen);
      return l2_open(seen) && !seen.sweep.active[GRP_BTB] && !seen.sweep.off[GRP_BTB];
    endfunction

    function bit buffer_clear(bkw_sample_t seen);
      return seen.l2_hold || seen.sweep.active[GRP_BTB] || !l2_open(seen);
    endfunction

    function void reset_state();
      records.delete();
      reads.delete();
      pc_reads.delete();
      foreach (btb[s, w]) btb[s][w] = '0;
      last_fill.delete();
      trig_due = 0;
      hold_expected = 0;
      prev_transfer = 0;
      prev_clear = 1;
      prev_rd = '0;
      prev_epoch = '0;
      prev_btb_sweep = 0;
      parked_for = 0;
    endfunction

    function void step(bkw_sample_t seen, bkw_backend backend);
      cycle++;
      trig_taken = 0;
      installed_now = 0;
      if (!seen.rst_n || seen.since_release < 2) begin
        if (!prev_rst) reset_state();
        prev_rst = 1;
        return;
      end
      // The L2 nets are unknown until the monitor drives them
      if ($isunknown(seen.l2_hold)) begin
        unknown_cycles++;
        return;
      end
      if (prev_rst) check(seen.epoch == '0, $sformatf("epoch %0d after reset", seen.epoch));
      prev_rst = 0;

      check_epoch(seen);
      check_trigger(seen);
      check_reads(seen);
      install(seen);
      look_up(seen);
      if (buffer_clear(seen)) records.delete();
      check_ftq_write(seen);
      check_victims(seen);
      check_parked(seen);
      expect_trigger(seen, backend);
      prev_clear = buffer_clear(seen);
      prev_rd = seen.l2_rd;
      prev_epoch = seen.epoch;
      if (seen.maint_done) last_done = cycle;
    endfunction

    // Epoch moves at the acceptance edge, hold covers transfer to done
    function void check_epoch(bkw_sample_t seen);
      bit transfer = seen.maint_valid && seen.maint_ready;
      if (prev_transfer)
        check(seen.epoch == epoch_t'(prev_epoch + 1), $sformatf(
              "epoch %0d after an acceptance, expected %0d", seen.epoch, epoch_t'(prev_epoch + 1)));
      else
        check(seen.epoch == prev_epoch, $sformatf(
              "epoch moved from %0d to %0d without an acceptance", prev_epoch, seen.epoch));
      if (transfer) hold_expected = 1;
      check(seen.l2_hold == hold_expected, $sformatf(
            "l2_hold %0b, expected %0b", seen.l2_hold, hold_expected));
      if (seen.maint_done) hold_expected = 0;
      prev_transfer = transfer;
    endfunction

    function void check_trigger(bkw_sample_t seen);
      bkw_l2_trig_t trig = seen.l2_trig;
      check(trig.valid == trig_due, $sformatf(
            "l2_trig %0b, expected %0b from the redirect of the cycle before", trig.valid,
            trig_due));
      if (trig.valid && trig_due) begin
        check(trig.target == trig_expected.target && trig.priv == trig_expected.priv &&
              trig.asid_hash == trig_expected.asid_hash && trig.epoch == trig_expected.epoch &&
              trig.call == trig_expected.call, $sformatf(
              "l2_trig to %h call %0b epoch %0d, expected %h call %0b epoch %0d",
              trig.target, trig.call, trig.epoch, trig_expected.target, trig_expected.call,
              trig_expected.epoch));
        if (trig_expected.call)
          check(trig.ret_addr == trig_expected.ret_addr, $sformatf(
                "l2_trig return address %h, expected %h", trig.ret_addr, trig_expected.ret_addr));
      end
      if (trig.valid) begin
        triggers++;
        trig_taken = trig.epoch == seen.epoch && !seen.l2_hold && l2_open(seen);
        if (trig_taken) begin
          triggers_taken++;
          taken_at = cycle;
        end
        else triggers_held++;
      end
      trig_due = 0;
    endfunction

    // A clear empties the pending queue, so no group is read in the cycle after one
    function void check_reads(bkw_sample_t seen);
      filtered += int'(seen.l2_filtered);
      if (!seen.l2_rd.valid) return;
      if (taken_at >= 0) begin
        read_delay[cycle - taken_at < 4 ? cycle - taken_at : 4]++;
        taken_at = -1;
      end
      region_reads++;
      if (seen.l2_rd.chained) chained_reads++;
      check(!prev_clear, "region read in the cycle after a buffer clear");
      check(seen.l2_rd.epoch == seen.epoch, $sformatf(
            "region read of epoch %0d in epoch %0d", seen.l2_rd.epoch, seen.epoch));
    endfunction

    function void install(bkw_sample_t seen);
      for (int lane = 0; lane < 4; lane++) begin
        bkw_pf_rec_t record = seen.pf_rec[lane];
        l2_record_t entry;
        l2_key_t key;
        if (!record.valid) continue;
        installed++;
        installed_now++;
        if (last_done >= 0) installed_after_done++;
        check(record.epoch == seen.epoch, $sformatf(
              "record of window %h installed with epoch %0d in epoch %0d", record.window,
              record.epoch, seen.epoch));
        check(!seen.l2_hold, $sformatf("record of window %h installed under l2_hold",
                                       record.window));
        check(l2_open(seen), $sformatf("record of window %h installed with the L2 closed",
                                       record.window));
        check(prev_rd.valid && prev_rd.win_valid[lane] &&
              record.window == window_t'(prev_rd.first + lane) && record.priv == prev_rd.priv &&
              record.asid_hash == prev_rd.asid_hash, $sformatf(
              "record of window %h in lane %0d matches no window read in the cycle before",
              record.window, lane));
        key = l2_key(record.window, record.priv, record.asid_hash);
        entry.epoch = record.epoch;
        entry.cycle = cycle;
        entry.chained = prev_rd.chained;
        entry.old_valid = 0;
        if (records.exists(key) && records[key].cycle < cycle) begin
          entry.old_valid = 1;
          entry.old_epoch = records[key].epoch;
          entry.old_chained = records[key].chained;
        end
        records[key] = entry;
        foreach (reads[k])
        if (pc_window(reads[k].pc) == record.window && !reads[k].hit && reads[k].cycle >= cycle - 4)
        begin
          early_misses++;
          break;
        end
      end
    endfunction

    function void look_up(bkw_sample_t seen);
      l2_read_t read;
      l2_key_t key;
      while (reads.size() > 0 && reads[0].cycle < cycle - 64) void'(reads.pop_front());
      if (!seen.early_rd.valid) return;
      key = l2_key(pc_window(seen.early_rd.pc), seen.early_rd.priv, seen.early_rd.asid_hash);
      read.cycle = cycle;
      read.pc = seen.early_rd.pc;
      read.hit = 0;
      read.chained = 0;
      if (records.exists(key)) begin
        l2_record_t entry = records[key];
        if (entry.cycle < cycle && entry.epoch == seen.epoch) begin
          read.hit = 1;
          read.chained = entry.chained;
        end else if (entry.cycle == cycle && entry.old_valid && entry.old_epoch == seen.epoch) begin
          read.hit = 1;
          read.chained = entry.old_chained;
        end
      end
      reads.push_back(read);
      pc_reads[read.pc].push_back(read);
      if (pc_reads[read.pc].size() > 4) void'(pc_reads[read.pc].pop_front());
    endfunction

    // Buffer slots need a record installed before the block's read, of the read's epoch. The
    // block's read is the last read of its PC two or more cycles before the write, as a stalled
    // S2 holds S0 and S1 too.
    function void check_ftq_write(bkw_sample_t seen);
      bkw_ftq_wr_t wr = seen.ftq_wr;
      vaddr_t pc = wr.entry.block.start_pc;
      bit served = 0;
      bit chained = 0;
      if (!wr.valid || seen.be_redirect.valid) return;
      blocks[wr.idx] = wr.entry.block;
      if (!wr.entry.meta.btb.pf) return;
      pf_blocks++;
      if (pc_reads.exists(pc))
        foreach (pc_reads[pc][k])
        if (pc_reads[pc][k].cycle <= cycle - 2) begin
          served  = pc_reads[pc][k].hit;
          chained = pc_reads[pc][k].chained;
        end
      check(served, $sformatf(
            "block %h written with buffer slots that no record of the epoch could give",
            wr.entry.block.start_pc));
      if (!served && $test$plusargs("l2_debug")) begin
        l2_key_t key = l2_key(pc_window(pc), wr.entry.block.priv, wr.entry.block.asid_hash);
        if (pc_reads.exists(pc))
          foreach (pc_reads[pc][k])
          $display("  read cycle %0d hit %0b (now %0d)", pc_reads[pc][k].cycle, pc_reads[pc][k].hit,
                   cycle);
        if (records.exists(key))
          $display("  record epoch %0d cycle %0d, epoch now %0d", records[key].epoch,
                   records[key].cycle, seen.epoch);
      end
      if (wr.entry.block.slot[0].valid || wr.entry.block.slot[1].valid) begin
        pf_used++;
        if (chained) pf_chained++;
        if (last_done >= 0) pf_after_done++;
      end
    endfunction

    function void check_victims(bkw_sample_t seen);
      bkw_btb_wr_t wr = seen.btb_wr;
      // No BTB write lands during a sweep, so the first cycle stands for the whole sweep
      if (seen.sweep.active[GRP_BTB] && !prev_btb_sweep)
        foreach (btb[s, w])
        if (!seen.sweep.asid_only || btb[s][w].asid_hash == seen.sweep.asid_hash) btb[s][w] = '0;
      prev_btb_sweep = seen.sweep.active[GRP_BTB];

      if (seen.vic_rd.valid) begin
        int key = int'(seen.vic_rd.set) * BKW_CFG.btb_ways + int'(seen.vic_rd.way);
        victim_reads++;
        check(groups_open(seen), "victim read while the BTB or L2 group is closed");
        check(!(wr.valid && wr.set[0] == seen.vic_rd.set[0]),
              "victim read of a bank that a BTB write takes");
        check(!(seen.early_rd.valid && btb_set(seen.early_rd.pc) % 2 == seen.vic_rd.set[0]),
              "victim read of the bank that S0 reads");
        if (last_fill.exists(key) && cycle - last_fill[key] <= 4) back_to_back++;
      end
      if (seen.vic_lost) begin
        victims_lost++;
        check(wr.valid && wr.replace && !seen.l2_vic.valid,
              "vic_lost without a replacing fill that lands without its victim");
        check(groups_open(seen), "victim lost while the BTB or L2 group is closed");
      end
      if (seen.l2_vic.valid) begin
        victims++;
        check(groups_open(seen), "victim offered while the BTB or L2 group is closed");
        check(wr.valid && wr.replace && seen.l2_vic.set == wr.set, $sformatf(
              "victim of set %0d offered without a replacing fill of that set", seen.l2_vic.set));
        if (wr.valid)
          check(seen.l2_vic.entry == l2_form(btb[wr.set][wr.way], wr.way[1]), $sformatf(
                "victim of set %0d way %0d is not the entry the way held", wr.set, wr.way));
      end
      if (seen.l2_vic_drop) victim_drops++;
      if (seen.l2_wr.valid) l2_writes++;

      if (!wr.valid) return;
      btb_writes++;
      if (wr.replace) begin
        replace_fills++;
        check(btb[wr.set][wr.way].br_type != BR_NONE, $sformatf(
              "fill of set %0d way %0d marked replace over an invalid way", wr.set, wr.way));
      end
      btb[wr.set][wr.way] = wr.entry;
      last_fill[int'(wr.set) * BKW_CFG.btb_ways + int'(wr.way)] = cycle;
      if (wr.entry.br_type == BR_NONE) return;
      for (int way = 0; way < BKW_CFG.btb_ways; way++) begin
        bkw_btb_entry_t other = btb[wr.set][way];
        if (way == int'(wr.way) || other.br_type == BR_NONE) continue;
        if (other.tag == wr.entry.tag && other.priv == wr.entry.priv &&
            other.asid_hash == wr.entry.asid_hash && other.off == wr.entry.off) begin
          duplicates++;
          if (check_duplicates)
            check(0, $sformatf("set %0d holds the branch at offset %0d in ways %0d and %0d",
                               wr.set, wr.entry.off, way, wr.way));
        end
      end
    endfunction

    // Nothing moves in a parked L2. The buffer is cleared at the end of the first parked
    // cycle, so the check of buffer slots covers the blocks predicted while parked.
    function void check_parked(bkw_sample_t seen);
      parked_for = seen.sweep.off[GRP_L2] ? parked_for + 1 : 0;
      if (parked_for == 0) return;
      check(!seen.l2_rd.valid && !seen.l2_wr.valid, "L2 macro read or written while parked");
      check(!seen.vic_rd.valid && !seen.l2_vic.valid,
            "victim read or offered while the L2 is parked");
      for (int lane = 0; lane < 4; lane++)
      check(!seen.pf_rec[lane].valid, "record installed while parked");
    endfunction

    // A taken mispredict at an offset that is no slot of its entry raises a trigger
    function void expect_trigger(bkw_sample_t seen, bkw_backend backend);
      bkw_resolve_item winner = backend.winner;
      bkw_block_t block;
      bkw_resolve_t resolve;
      bit known;
      if (winner == null || !seen.be_redirect.valid) return;
      resolve = winner.resolve;
      block = blocks[resolve.ftq_idx];
      known = (block.slot[0].valid && block.slot[0].off == resolve.off) ||
          (block.slot[1].valid && block.slot[1].off == resolve.off);
      if (!resolve.taken || resolve.br_type == BR_NONE || known) return;
      trig_due = 1;
      trig_expected = '0;
      trig_expected.valid = 1'b1;
      trig_expected.epoch = seen.epoch;
      trig_expected.priv = block.priv;
      trig_expected.asid_hash = block.asid_hash;
      trig_expected.target = resolve.target;
      trig_expected.call = resolve.br_type inside {BR_CALL, BR_INDCALL};
      trig_expected.ret_addr = after_insn(slot_pc(block.start_pc, resolve.off), resolve.rvc);
    endfunction

    function void report();
      $display("METRIC l2_unknown_cycles %0d", unknown_cycles);
      $display("METRIC l2_triggers %0d taken %0d held %0d", triggers, triggers_taken,
               triggers_held);
      $display("METRIC l2_region_reads %0d chained %0d filtered %0d", region_reads, chained_reads,
               filtered);
      $display("METRIC l2_first_read_delay %0d %0d %0d %0d %0d", read_delay[0], read_delay[1],
               read_delay[2], read_delay[3], read_delay[4]);
      $display("METRIC l2_records %0d after_done %0d early_misses %0d", installed,
               installed_after_done, early_misses);
      $display("METRIC l2_pf_blocks %0d used %0d chained %0d after_done %0d", pf_blocks, pf_used,
               pf_chained, pf_after_done);
      $display("METRIC l2_victim_reads %0d back_to_back %0d", victim_reads, back_to_back);
      $display("METRIC l2_victims %0d lost %0d dropped %0d written %0d", victims, victims_lost,
               victim_drops, l2_writes);
      $display("METRIC l2_btb_writes %0d replace %0d duplicates %0d", btb_writes, replace_fills,
               duplicates);
    endfunction
  endclass

  // Programs of the L2 tests place identical copies of their code 32 MiB apart. The copies
  // share every BTB and L2 set and differ in the tag, so five or more of them overflow a set.
  // Far transfers between copies are indirect, as direct jumps reach 1 MiB only.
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

    // F jumps 8 windows on (bkw_test_l2_cold_chain moves the landing to window 13), calls G
    // from window 14 and returns from window 15. G jumps to H, which returns. A second jump
    // after F's first one is reached on the wrong path only.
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
      check(watch.triggers > 0, "no prefetch trigger was seen");
    endfunction
  endclass

  // COLD CALL CHAIN
  // Three of the six copies are evicted to the L2 on every pass, and their first jump raises
  // the trigger whose records predict the rest of the chain.
  class bkw_test_l2_cold_chain extends bkw_test_l2;
    function new(string name);
      super.new(name);
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);

      // F's first jump lands on window 13, one ahead of the call, so S0 reads the call's window
      // in the cycle before the first group of the jump's trigger is installed. The first such
      // trigger of every evicted copy thus meets a record that is not in the buffer yet. On
      // window 14 the jump and H's return would open one region, which the filter keeps.
      foreach (entries[k])
      for (vaddr_t pc = entries[k]; pc < next_window(entries[k]); pc += 2)
      if (generator.image.has(pc) && generator.image.insn[pc].br_type == BR_JUMP)
        generator.patch(pc, entries[k] + vaddr_t'(39'h1a0));
      return 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.installed > 50, $sformatf("only %0d records installed", watch.installed));
      check(watch.pf_used > 50, $sformatf("only %0d blocks predicted from buffer slots",
                                          watch.pf_used));
      check(watch.chained_reads > 0 && watch.pf_chained > 0, $sformatf(
            "%0d chained reads, %0d blocks predicted from chained records", watch.chained_reads,
            watch.pf_chained));
      check(watch.early_misses > 0,
            "no window of a region was read before its record was installed");
      check(watch.victims > 50, $sformatf("only %0d victims offered", watch.victims));
    endfunction
  endclass

  // BACK-TO-BACK VICTIMS
  // A ring of copies whose windows each end in an indirect jump to the next. The targets fit
  // long ways only, so after two fills every fill replaces way 2 of the same set, and each
  // victim is the entry of the fill before it. Commits are held back so that the entries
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
      check(watch.replace_fills > 100, $sformatf("only %0d replacing fills", watch.replace_fills));
      check(watch.back_to_back > 10, $sformatf(
            "only %0d victim reads of a way filled up to 4 cycles before", watch.back_to_back));
      check(watch.victims > 50, $sformatf("only %0d victims offered", watch.victims));
    endfunction
  endclass

  // FULL VICTIM QUEUE
  // A ring of eight copies handed over by indirect jumps, each a run of 24 windows that jump
  // to the next one. Every fill replaces a way of a shared set while the trigger groups open
  // chained regions that hold the L2 banks. Commits right behind resolves of latency 1 bring
  // the replacing fills in bursts, and wrong-path mispredicts add triggers.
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
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 0;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 100;
      backend.wrong_mispredict_pct = 60;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.victims > 100, $sformatf("only %0d victims offered", watch.victims));
      check(watch.victim_drops > 0, "no victim was dropped at the full queue");
      check(watch.l2_writes > 0, "no victim was written into the L2");
    endfunction
  endclass

  // VICTIMS UNDER HELD COMMITS
  // Six runs of 40 windows that jump to the next one, called from a main loop, with commits
  // held back 30 to 60 cycles, so the replacing fills of the cold runs train in bursts. It
  // keeps the checks of the full-queue test.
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
  endclass

  // LOOPS IN COLD CODE
  // Each copy is a one-window loop. Its iterations are predicted from the buffer while the
  // entries of earlier iterations fill the loop branch, so training must find the filled way
  // instead of filling a second one.
  class bkw_test_l2_buf_train extends bkw_test_l2;
    int pf_trained = 0;  // buffer entries trained with the branch filled shortly before
    int collisions = 0;  // fills of a buffer branch met by a read of their set
    int checked_after = 0;
    int fills[l2_key_t];  // last fill per branch window
    vaddr_t follow_pc = '0;  // block read right after a buffer fill
    int follow_way = 0;
    int follow_cycle = -1;
    int forced = 0;  // of the collisions, after a forced write stalled S0
    bit follow_stalled = 0;
    bit pf_windows[window_t];

    function new(string name);
      super.new(name);
      cycles = 14000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++) entries.push_back(loop_copy(generator, copy_base(base, k),
                                                                   24, 40));
      calling_main(generator, base);
      watch.check_duplicates = 1;
      return 1;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      bkw_btb_wr_t wr = seen.btb_wr;
      bkw_ftq_wr_t ftq = seen.ftq_wr;

      if (ftq.valid && !seen.be_redirect.valid && ftq.entry.meta.btb.pf)
        pf_windows[pc_window(ftq.entry.block.start_pc)] = 1;

      // Fills of branches that blocks took from the buffer. Another write to the way ends
      // the watch of the last one.
      if (wr.valid && follow_cycle >= 0 && wr.set == btb_set(follow_pc) &&
          int'(wr.way) == follow_way)
        follow_cycle = -1;
      if (wr.valid && wr.entry.br_type != BR_NONE) begin
        foreach (pf_windows[window])
        if (btb_set(window_pc(window)) == wr.set && btb_tag(window_pc(window)) == wr.entry.tag)
        begin
          fills[l2_key(window, wr.entry.priv, wr.entry.asid_hash)] = watch.cycle;
          follow_pc = window_pc(window);
          follow_way = int'(wr.way);
          follow_cycle = watch.cycle;
          follow_stalled = seen.stall_early;
        end
      end

      // A read of the filled set in the cycle after the fill sees the new way
      if (follow_cycle == watch.cycle - 1 && seen.early_rd.valid &&
          btb_set(seen.early_rd.pc) == btb_set(follow_pc)) begin
        collisions++;
        if (follow_stalled) forced++;
      end
      if (follow_cycle >= watch.cycle - 6 && ftq.valid && !seen.be_redirect.valid &&
          pc_window(ftq.entry.block.start_pc) == pc_window(follow_pc)) begin
        foreach (watch.reads[k])
        if (watch.reads[k].pc == ftq.entry.block.start_pc && watch.reads[k].cycle > follow_cycle &&
            watch.reads[k].cycle <= watch.cycle - 2) begin
          checked_after++;
          check(ftq.entry.meta.btb.way_hit[follow_way] && !ftq.entry.meta.btb.pf, $sformatf(
                "block %h read after the fill of way %0d does not hit it",
                ftq.entry.block.start_pc, follow_way));
          break;
        end
      end

      // Buffer entries trained after a fill of their branch
      if (seen.train_valid && seen.train_ready && seen.train_entry.meta.btb.pf) begin
        l2_key_t key = l2_key(pc_window(seen.train_entry.block.start_pc),
                              seen.train_entry.block.priv, seen.train_entry.block.asid_hash);
        if (fills.exists(key) && fills[key] >= watch.cycle - 48) pf_trained++;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_buf_train pf_trained %0d collisions %0d forced %0d checked_after %0d",
               pf_trained, collisions, forced, checked_after);
      check(watch.pf_used > 20, $sformatf("only %0d blocks predicted from buffer slots",
                                          watch.pf_used));
      check(pf_trained > 0, "no buffer entry trained shortly after a fill of its branch");
      check(watch.btb_writes > 100 && watch.duplicates == 0, $sformatf(
            "%0d BTB writes seen, %0d left a branch in two ways", watch.btb_writes,
            watch.duplicates));
    endfunction
  endclass

  // A fill of a buffer branch meets the loop's own reads of its set. Forced writes stall S0
  // for one cycle, and the read that follows must hit the new way.
  class bkw_test_l2_fill_collide extends bkw_test_l2_buf_train;
    function new(string name);
      super.new(name);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(forced > 0, "no forced buffer fill stalled a read of its set");
      check(checked_after > 0, "no block read after a buffer fill reached the FTQ");
    endfunction
  endclass

  // MAINTENANCE AROUND A TRIGGER
  // The test watches the back end's due mispredicts that will raise a trigger and times each
  // operation so that it is accepted from two cycles before the trigger to three after.
  class bkw_test_l2_maint extends bkw_test_l2;
    localparam int Low = -2;
    localparam int High = 3;
    maint_op_e op;
    int reached[High-Low+1];  // by offset - Low
    int with_read = 0;  // accepted within a cycle of a region read
    int last_read = -10;
    int planned_issue = -1;
    int planned_offset = 0;
    int accepted_at = -1;
    int trigger_cycles[$];
    int next_try = 2000;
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
      bit known = (block.slot[0].valid && block.slot[0].off == item.resolve.off) ||
          (block.slot[1].valid && block.slot[1].off == item.resolve.off);
      return item.resolve.mispredict && item.resolve.taken && item.resolve.br_type != BR_NONE &&
          !known && !item.cancelled && !item.sent;
    endfunction

    function int next_offset();
      int best = 0;
      foreach (reached[k]) if (reached[k] < reached[best]) best = k;
      return best + Low;
    endfunction

    virtual function void request(bkw_sample_t seen);
      if (cycle == planned_issue) begin
        env.maint.issue(op, env.backend.user_ctx.asid);
        planned_issue = -1;
        next_try = cycle + 2000;
        return;
      end
      if (planned_issue >= 0 || cycle < next_try || env.maint.busy() || !seen.maint_ready) return;

      // A mispredict due in back-end cycle d is sent in test cycle d + 1 and its trigger
      // reaches the L2 one cycle later. A request issued in cycle c is accepted in c + 1.
      foreach (env.backend.pending[k]) begin
        bkw_resolve_item item = env.backend.pending[k];
        int offset = next_offset();
        int issue_at = item.due + 1 + offset;
        if (!raises_trigger(item) || item.wrong || issue_at < cycle) continue;
        planned_offset = offset;
        if (issue_at == cycle) begin
          env.maint.issue(op, env.backend.user_ctx.asid);
          next_try = cycle + 2000;
        end else begin
          planned_issue = issue_at;
        end
        break;
      end
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.l2_trig.valid) trigger_cycles.push_back(watch.cycle);
      while (trigger_cycles.size() > 0 && trigger_cycles[0] < watch.cycle - 8)
        void'(trigger_cycles.pop_front());
      if (seen.maint_valid && seen.maint_ready) accepted_at = watch.cycle;
      if (seen.maint_done) begin
        done_seen++;
        next_try = watch.cycle + 1200;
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
      check(with_read > 0, "no operation accepted within a cycle of a region read");
      check(env.maint.done[op] > 0 && done_seen == env.maint.total_done(), $sformatf(
            "%0d operations finished", env.maint.done[op]));
      check(watch.installed_after_done > 0, "no record installed after an operation finished");
      check(watch.pf_after_done > 0, "no block used a record after an operation finished");
    endfunction
  endclass

  // REDUCED MODE WITH THE L2 BUSY
  class bkw_test_l2_pwr extends bkw_test_l2;
    localparam int Entries = 3;
    int asked = 0;
    int next_at = 3000;
    int with_read = 0;
    int with_victims = 0;
    int wake_l2_sweeps = 0;
    int records_after_wake = 0;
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

      // Region reads come more often than victims, so every other entry waits for a victim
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
      if (seen.l2_vic.valid) last_victim = cycle;
      if (seen.pwr_ack && seen.pwr_req)
        check(seen.sweep.off[GRP_L2], "pwr_ack_o is high with the L2 not parked");
      if (seen.pwr_ack && !seen.pwr_req && seen.sweep.active[GRP_L2]) wake_l2_seen = 1;
      if (!seen.pwr_ack && wake_l2_seen) begin
        wake_l2_sweeps++;
        wake_l2_seen = 0;
        woken = 1;
      end
      if (woken) records_after_wake += watch.installed_now;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_pwr asked %0d with_read %0d with_victims %0d wake_sweeps %0d", asked,
               with_read, with_victims, wake_l2_sweeps);
      check(env.pwr.entries >= Entries && env.pwr.wakes >= Entries, $sformatf(
            "%0d entries into reduced mode and %0d wakes", env.pwr.entries, env.pwr.wakes));
      check(wake_l2_sweeps >= Entries, $sformatf("the L2 was swept in only %0d wakes",
                                                 wake_l2_sweeps));
      check(with_read > 0, "reduced mode was never requested in a region read");
      check(with_victims > 0, "reduced mode was never requested with a victim in flight");
      check(env.pwr.reduced_writes > 200, $sformatf("only %0d blocks predicted in reduced mode",
                                                    env.pwr.reduced_writes));
      check(records_after_wake > 0, "no record installed after a wake");
    endfunction
  endclass

  // RESET IN MID-PREFETCH
  // The unit alone is reset in the cycle of a target group's read, with the second group
  // pending, and the back end sends its stale resolves in the first cycle after reset.
  class bkw_test_l2_reset extends bkw_test_l2;
    bit reset_done = 0;
    int reset_cycle = -1;
    bit trig_after = 0;
    int stale_before = 0;
    int stale_first = 0;
    int records_after = 0;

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
          seen.l2_rd.chained || env.backend.blocks.size() == 0)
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
      if (seen.l2_trig.valid) trig_after = 1;
      if (!trig_after) check(!seen.l2_rd.valid, "region read after reset before any trigger");
      records_after += watch.installed_now;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_reset cycle %0d stale_first %0d records_after %0d", reset_cycle,
               stale_first, records_after);
      check(reset_done, "no reset in the cycle of a target group's read");
      check(stale_first > 0, "no stale traffic in the first cycle after reset");
      check(trig_after, "no trigger after the reset");
      check(records_after > 0, "no record installed after the reset");
    endfunction
  endclass

  // REDIRECTS IN CONSECUTIVE CYCLES
  // A wrong-path jump after the cold jump of F mispredicts first, and the architectural one
  // follows one to three cycles later. A newer trigger cancels the older one's pending groups.
  class bkw_test_l2_redirects extends bkw_test_l2;
    l2_trigger_t open[$];  // taken triggers, newest last
    int consecutive = 0;
    int cancelled = 0;
    int last_redirect = -10;  // last redirect that raises a trigger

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

    function bit in_groups(l2_trigger_t trigger, window_t first);
      return first == trigger.target || first == window_t'(trigger.target + 4) ||
          (trigger.call && first == trigger.ret);
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.be_redirect.valid && watch.trig_due) begin
        if (last_redirect == watch.cycle - 1) consecutive++;
        last_redirect = watch.cycle;
      end

      // Reads of an older trigger's groups after a newer trigger was taken
      if (seen.l2_rd.valid && !seen.l2_rd.chained) begin
        foreach (open[k]) begin
          bit newest = k == open.size() - 1;
          if (!in_groups(open[k], seen.l2_rd.first)) continue;
          if (newest) open[k].read++;
          else if (!in_groups(open[open.size()-1], seen.l2_rd.first))
            check(0, $sformatf("group at %h read after a newer trigger", seen.l2_rd.first));
        end
      end

      if (watch.trig_taken) begin
        l2_trigger_t trigger;
        if (open.size() > 0) begin
          l2_trigger_t older = open[open.size()-1];
          if (!older.filtered && older.read < older.groups && watch.cycle - older.cycle <= 2)
            cancelled++;
        end
        trigger.cycle = watch.cycle;
        trigger.target = pc_window(seen.l2_trig.target);
        trigger.ret = pc_window(seen.l2_trig.ret_addr);
        trigger.call = seen.l2_trig.call;
        trigger.groups = seen.l2_trig.call ? 3 : 2;
        trigger.read = 0;
        trigger.filtered = 0;
        open.push_back(trigger);
        if (open.size() > 4) void'(open.pop_front());
      end
      if (seen.l2_filtered != 0 && open.size() > 0) open[open.size()-1].filtered = 1;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_redirects consecutive %0d cancelled %0d pairs %0d", consecutive,
               cancelled, backend.pairs_younger_first);
      check(consecutive > 0, "no two redirects in consecutive cycles both raised a trigger");
      check(cancelled > 0, "no trigger lost pending groups to a newer one");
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
    // only if the ring comes back before the next operation or park empties the L2. More
    // programs overflow the L2 sets as well, and deep loops make a lap longer than the time
    // between operations, so the programs are kept short and flat and resolves come quickly.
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
      check(watch.installed > 0, "no record installed");
      check(watch.pf_used > 0, "no block predicted from buffer slots");
    endfunction
  endclass
