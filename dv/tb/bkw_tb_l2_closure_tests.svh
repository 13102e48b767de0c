  // L2 CLOSURE TESTS
  typedef enum int {
    KIND_JUMP,
    KIND_COND,
    KIND_CALL,
    KIND_INDCALL,
    KIND_OTHER
  } l2_trig_kind_e;

  typedef struct {
    int            cycle;
    int            set;
    bkw_l2_entry_t entry;
    int            ahead;  // victims unwritten at its offer, the one in flight included
  } l2_victim_wait_t;

  typedef struct {
    int cycle;
    int clear;   // last buffer clear before the read
    int reason;
  } l2_pc_read_t;

  typedef logic [BtbSetW+BtbTagW+PrivW+AsidHashW+OffW-1:0] l2_branch_key_t;

  localparam int ClearNone = 0;
  localparam int ClearMaint = 1;
  localparam int ClearPark = 2;
  localparam int ClearOther = 3;
  localparam int VictimStep = 7;  // cycles per victim queued ahead in the write bound

  function automatic l2_trig_kind_e trig_kind(br_type_e br_type);
    case (br_type)
      BR_JUMP: return KIND_JUMP;
      BR_COND: return KIND_COND;
      BR_CALL: return KIND_CALL;
      BR_INDCALL: return KIND_INDCALL;
      default: return KIND_OTHER;
    endcase
  endfunction

  // Closure checks over the L2 nets, shared by the tests below
  class bkw_test_l2_closure extends bkw_test_l2;
    // triggers and groups
    l2_trig_kind_e kind_due = KIND_OTHER;
    window_t       expected[$];  // groups of the newest taken trigger still to be read
    l2_trig_kind_e expected_kind;
    bit            expected_return;  // the return group is among them
    bit            undecided = 0;  // call with one of its two regions filtered, not yet known which
    window_t       undecided_target;
    window_t       undecided_return;
    int            opened[window_t];  // first windows of regions opened since the last clear
    int            chain_from[window_t];  // chain targets of compared trigger groups
    bkw_l2_rd_t    last_rd = '0;

    int triggers_taken[5] = '{0, 0, 0, 0, 0};
    int triggers_read[5] = '{0, 0, 0, 0, 0};  // every group of the trigger was read
    int return_reads = 0;
    int stale = 0;
    int held = 0;
    int cancelled = 0;
    int chained = 0;
    int filtered_trigger = 0;
    int filtered_checked = 0;

    // victims
    l2_victim_wait_t waiting[$];
    bit check_bound = 0;
    int victims_offered = 0;
    int victims_written = 0;
    int victims_lost = 0;
    int victims_dropped = 0;
    int dropped_in_reads = 0;  // dropped with a region read in this or the cycle before
    int max_ahead = 0;
    int max_latency = 0;
    int over_bound = 0;
    int read_cycles = 0;
    int last_read_cycle = -10;
    int read_log[$];  // cycles of the last region reads
    logic [BKW_CFG.l2_banks-1:0] read_banks[$];  // banks they took

    // buffer
    int installed_at[l2_key_t];
    int last_clear = -1;
    int clear_reason = ClearNone;
    l2_pc_read_t pc_log[vaddr_t][$];
    int pf_blocks = 0;
    int pf_used = 0;
    int pf_slots = 0;  // slots of buffer blocks, each checked against the victims written
    bit l2_branches[l2_branch_key_t];  // every branch that a victim wrote into the L2
    int unused[4] = '{0, 0, 0, 0};
    int last_install = -10;

    function new(string name);
      super.new(name);
      cycles = 12000;
    endfunction

    function string kind_name(int kind);
      string names[5] = '{"jump", "cond", "call", "indcall", "other"};
      return names[kind];
    endfunction

    function void clear_regions();
      expected.delete();
      undecided = 0;
      opened.delete();
      chain_from.delete();
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (seen.l2_rd.valid) begin
        logic [BKW_CFG.l2_banks-1:0] banks = '0;
        read_cycles++;
        last_read_cycle = watch.cycle;
        for (int lane = 0; lane < BKW_CFG.l2_banks; lane++)
        if (seen.l2_rd.win_valid[lane])
          banks[bkw_ref_pkg::l2_bank(window_t'(seen.l2_rd.first + lane))] = 1'b1;
        read_log.push_back(watch.cycle);
        read_banks.push_back(banks);
        if (read_log.size() > 64) begin
          void'(read_log.pop_front());
          void'(read_banks.pop_front());
        end
      end
      track_reads(seen);
      track_chains(seen);
      track_trigger(seen);
      track_victims(seen);
      track_buffer(seen);
      if (watch.buffer_clear(seen)) clear_regions();
      if (seen.be_redirect.valid && watch.trig_due && backend.winner != null)
        kind_due = backend.winner.wrong ? KIND_OTHER : trig_kind(backend.winner.resolve.br_type);
      last_rd = seen.l2_rd;
    endfunction

    // REGION GROUPS
    function void track_reads(bkw_sample_t seen);
      bkw_l2_rd_t rd = seen.l2_rd;
      if (!rd.valid) return;
      if (rd.chained) begin
        chained++;
        check(expected.size() == 0 && !undecided, $sformatf(
              "chained group at %h read before the groups of its trigger", window_pc(rd.first)));
        check(chain_from.exists(rd.first) && chain_from[rd.first] >= watch.cycle - 24, $sformatf(
              "chained group at %h is the target of no jump or call of a recent record",
              window_pc(rd.first)));
        opened[rd.first] = watch.cycle;
        return;
      end
      if (undecided) begin
        if (rd.first == undecided_target) begin
          expected.push_back(undecided_target);
          expected.push_back(window_t'(undecided_target + 4));
          check_filtered(undecided_return);
        end else begin
          expected.push_back(undecided_return);
          expected_return = 1;
          check_filtered(undecided_target);
        end
        undecided = 0;
      end
      if (expected.size() == 0) begin
        check(0, $sformatf("group at %h read with no group of a trigger pending",
                           window_pc(rd.first)));
        return;
      end
      check(rd.first == expected[0], $sformatf("group at %h read, expected the group at %h",
                                               window_pc(rd.first), window_pc(expected[0])));
      void'(expected.pop_front());
      if (expected.size() == 0) begin
        triggers_read[expected_kind]++;
        if (expected_return) return_reads++;
      end
    endfunction

    // Records of a trigger's group may open chained regions at their jumps and calls
    function void track_chains(bkw_sample_t seen);
      if (!last_rd.valid || last_rd.chained) return;
      for (int lane = 0; lane < 4; lane++) begin
        bkw_pf_rec_t record = seen.pf_rec[lane];
        if (!record.valid) continue;
        for (int way = 0; way < BKW_CFG.l2_ways; way++) begin
          bkw_pf_branch_t branch = record.branch[way];
          vaddr_t target;
          if (!branch.valid || !(branch.br_type inside {BR_JUMP, BR_CALL})) continue;
          target = bkw_ref_pkg::rebuild_target({record.window, branch.off, 1'b0}, branch.target,
                                               1'b1);
          chain_from[pc_window(target)] = watch.cycle;
        end
      end
    endfunction

    // A region skipped by the filter must have been opened since the last clear
    function void check_filtered(window_t first);
      filtered_checked++;
      check(opened.exists(first), $sformatf(
            "region at %h skipped by the filter without being opened since the last clear",
            window_pc(first)));
    endfunction

    function void track_trigger(bkw_sample_t seen);
      bkw_l2_trig_t trig = seen.l2_trig;
      window_t target;
      window_t ret;
      int filtered = int'(seen.l2_filtered);
      bit taken;
      if (!trig.valid) return;
      target = pc_window(trig.target);
      ret = pc_window(trig.ret_addr);
      taken = trig.epoch == seen.epoch && !watch.buffer_clear(seen);
      if (trig.epoch != seen.epoch) stale++;
      if (!taken) begin
        held++;
        check(filtered == 0, "a dropped trigger met the filter");
        return;
      end

      triggers_taken[kind_due]++;
      if (expected.size() > 0 || undecided) cancelled++;
      expected.delete();
      undecided = 0;
      expected_kind = kind_due;
      expected_return = 0;
      if (filtered > 0) filtered_trigger++;
      if (trig.call) begin
        check(filtered <= 2 && !(ret == target && filtered == 0), $sformatf(
              "call trigger to %h with %0d regions filtered", trig.target, filtered));
        if (filtered == 0) begin
          expected = '{target, window_t'(target + 4), ret};
          expected_return = 1;
        end else if (filtered == 2) begin
          check_filtered(target);
          if (ret != target) check_filtered(ret);
        end else if (ret == target) begin
          expected = '{target, window_t'(target + 4)};
        end else begin
          undecided = 1;
          undecided_target = target;
          undecided_return = ret;
        end
        opened[ret] = watch.cycle;
      end else begin
        check(filtered <= 1, $sformatf("trigger to %h with %0d regions filtered", trig.target,
                                       filtered));
        if (filtered == 0) expected = '{target, window_t'(target + 4)};
        else check_filtered(target);
      end
      opened[target] = watch.cycle;
      kind_due = KIND_OTHER;
    endfunction

    // VICTIMS
    // The queue applies victims in order. The write of the oldest comes before the offer of
    // the cycle, as the queue counts a victim until its write lands.
    function void track_victims(bkw_sample_t seen);
      int queued = waiting.size();
      if (seen.vic_lost) victims_lost++;
      if (seen.l2_wr.valid) begin
        l2_branches[{seen.l2_wr.set, seen.l2_wr.entry.tag, seen.l2_wr.entry.priv,
                     seen.l2_wr.entry.asid_hash, seen.l2_wr.entry.off}] = 1'b1;
        if (waiting.size() == 0) begin
          check(0, $sformatf("l2_wr of set %0d with no victim waiting", seen.l2_wr.set));
        end else begin
          l2_victim_wait_t oldest = waiting.pop_front();
          int latency = watch.cycle - oldest.cycle;
          int bound = (oldest.ahead == 0) ? VictimStep : VictimStep * oldest.ahead + VictimStep - 1;
          victims_written++;
          check(int'(seen.l2_wr.set) == oldest.set && seen.l2_wr.entry == oldest.entry,
                $sformatf("l2_wr of set %0d is not the oldest victim, of set %0d offered in %0d",
                          seen.l2_wr.set, oldest.set, oldest.cycle));
          if (latency > max_latency) max_latency = latency;
          if (latency > bound) begin
            string reads = "";
            foreach (read_log[k])
            if (read_log[k] > oldest.cycle && read_banks[k][oldest.set%BKW_CFG.l2_banks])
              reads = {reads, $sformatf(" %0d", read_log[k])};
            over_bound++;
            if (check_bound)
              check(0, $sformatf({"victim of set %0d offered in cycle %0d with %0d ahead written ",
                                  "in %0d, bound %0d, region reads of its bank in cycles%s"},
                                 oldest.set, oldest.cycle, oldest.ahead, watch.cycle, bound,
                                 reads));
          end
        end
      end
      if (seen.l2_vic.valid) begin
        victims_offered++;
        if (seen.l2_vic_drop) begin
          victims_dropped++;
          if (watch.cycle - last_read_cycle <= 1) dropped_in_reads++;
          check(queued >= BKW_CFG.l2_victim_entries, $sformatf(
                "victim dropped with %0d queued", queued));
        end else begin
          l2_victim_wait_t entry;
          entry.cycle = watch.cycle;
          entry.set = int'(seen.l2_vic.set);
          entry.entry = seen.l2_vic.entry;
          entry.ahead = queued;  // at the start of the cycle, as the bound counts
          if (entry.ahead > max_ahead) max_ahead = entry.ahead;
          waiting.push_back(entry);
        end
      end
      if (!watch.l2_open(seen)) waiting.delete();
    endfunction

    // BUFFER
    // A block read after a clear takes no slot from a record installed before it
    function void track_buffer(bkw_sample_t seen);
      bkw_ftq_wr_t wr = seen.ftq_wr;
      for (int lane = 0; lane < 4; lane++)
      if (seen.pf_rec[lane].valid) begin
        installed_at[l2_key(seen.pf_rec[lane].window, seen.pf_rec[lane].priv,
                            seen.pf_rec[lane].asid_hash)] = watch.cycle;
        last_install = watch.cycle;
      end

      if (seen.early_rd.valid) begin
        l2_pc_read_t read = '{cycle: watch.cycle, clear: last_clear, reason: clear_reason};
        pc_log[seen.early_rd.pc].push_back(read);
        if (pc_log[seen.early_rd.pc].size() > 4) void'(pc_log[seen.early_rd.pc].pop_front());
      end

      if (wr.valid && !seen.be_redirect.valid) begin
        vaddr_t pc = wr.entry.block.start_pc;
        l2_key_t key = l2_key(pc_window(pc), wr.entry.block.priv, wr.entry.block.asid_hash);
        l2_pc_read_t read = '{cycle: -1, clear: -1, reason: ClearNone};
        if (wr.entry.meta.btb.pf) begin
          pf_blocks++;
          check(wr.entry.meta.btb.way_hit == '0, $sformatf(
                "block %h took buffer slots with a main-BTB way hit", pc));
          if (wr.entry.block.slot[0].valid || wr.entry.block.slot[1].valid) pf_used++;
          foreach (wr.entry.block.slot[k])
          if (wr.entry.block.slot[k].valid) begin
            pf_slots++;
            check(l2_branches.exists({btb_set(pc), btb_tag(pc), wr.entry.block.priv,
                                      wr.entry.block.asid_hash, wr.entry.block.slot[k].off}),
                  $sformatf("block %h took a buffer slot at offset %0d that no victim wrote",
                            pc, wr.entry.block.slot[k].off));
          end
        end
        if (pc_log.exists(pc))
          foreach (pc_log[pc][k]) if (pc_log[pc][k].cycle <= watch.cycle - 2) read = pc_log[pc][k];
        if (read.cycle >= 0 && installed_at.exists(key) && read.clear >= 0 &&
            installed_at[key] <= read.clear) begin
          unused[read.reason]++;
          check(!wr.entry.meta.btb.pf, $sformatf(
                "block %h read in %0d took slots of a record installed in %0d, cleared in %0d",
                pc, read.cycle, installed_at[key], read.clear));
        end
      end

      if (watch.buffer_clear(seen)) begin
        last_clear = watch.cycle;
        clear_reason = seen.l2_hold ? ClearMaint : seen.sweep.off[GRP_L2] ? ClearPark : ClearOther;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      for (int kind = 0; kind < 5; kind++)
      $display("METRIC l2c_trigger %s taken %0d read %0d", kind_name(kind), triggers_taken[kind],
               triggers_read[kind]);
      $display("METRIC l2c_return_reads %0d", return_reads);
      $display("METRIC l2c_trigger_dropped %0d stale %0d", held, stale);
      $display("METRIC l2c_cancelled %0d", cancelled);
      $display("METRIC l2c_chained %0d", chained);
      $display("METRIC l2c_filtered triggers %0d checked %0d", filtered_trigger, filtered_checked);
      $display("METRIC l2c_read_cycles %0d of %0d", read_cycles, watch.cycle);
      $display("METRIC l2c_victims offered %0d written %0d lost %0d dropped %0d in_reads %0d",
               victims_offered, victims_written, victims_lost, victims_dropped, dropped_in_reads);
      $display("METRIC l2c_victim_latency max %0d ahead %0d over_bound %0d", max_latency,
               max_ahead, over_bound);
      $display("METRIC l2c_pf blocks %0d used %0d slots %0d", pf_blocks, pf_used, pf_slots);
      $display("METRIC l2c_unused maint %0d park %0d other %0d", unused[ClearMaint],
               unused[ClearPark], unused[ClearOther]);
    endfunction
  endclass

  // TRIGGER KINDS
  // Each copy enters with a taken conditional branch, then calls a function, calls a leaf
  // through an indirect call and jumps to its return. The six copies share every set, so
  // some of them are cold on each pass. The return address of the call lies in the window
  // that the conditional branch targets, so its region is skipped while that one is in the
  // filter. A maintenance operation is accepted in the cycle of a redirect now and then.
  class bkw_test_l2_close_triggers extends bkw_test_l2_closure;
    maint_op_e ops[2] = '{MAINT_FENCE_I, MAINT_FLUSH_ASID};
    int issued = 0;
    int next_try = 1500;

    function new(string name);
      super.new(name);
      cycles = 6000;
    endfunction

    function vaddr_t kinds_copy(bkw_program_generator generator, vaddr_t base);
      vaddr_t entry = base + vaddr_t'(39'h100);
      vaddr_t body = base + vaddr_t'(39'h180);
      vaddr_t tail = base + vaddr_t'(39'h300);
      vaddr_t callee = base + vaddr_t'(39'h400);
      vaddr_t callee_end = base + vaddr_t'(39'h500);
      vaddr_t leaf = base + vaddr_t'(39'h600);

      generator.cursor = entry;
      generator.fill_to(2);
      void'(generator.emit(BR_COND, 1'b0, body, generator.pattern_behaviour('1, 1)));
      generator.fill_to(15);

      generator.cursor = body;
      generator.fill_to(5);
      void'(generator.emit(BR_CALL, 1'b0, callee));
      generator.fill_to(9);
      void'(generator.emit(BR_INDCALL, 1'b0, '0, one_target(generator, leaf)));
      generator.fill_to(12);
      void'(generator.emit(BR_JUMP, 1'b0, tail));
      generator.fill_to(15);

      generator.cursor = tail;
      generator.fill_to(4);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);

      generator.cursor = callee;
      generator.fill_to(15);
      generator.fill_to(4);
      void'(generator.emit(BR_JUMP, 1'b0, callee_end));
      generator.fill_to(15);
      generator.cursor = callee_end;
      generator.fill_to(6);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);

      generator.cursor = leaf;
      generator.fill_to(6);
      void'(generator.emit(BR_RET, 1'b1));
      generator.fill_to(15);
      return entry;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.image.base = base;
      for (int k = 0; k < copies; k++) entries.push_back(kinds_copy(generator, copy_base(base, k)));
      calling_main(generator, base);
      return 1;
    endfunction

    // Wrong-path mispredicts add triggers a few cycles ahead of the architectural ones
    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 4;
      backend.wrong_resolve_pct = 100;
      backend.wrong_mispredict_pct = 20;
    endfunction

    function bit raises_trigger(bkw_resolve_item item);
      bkw_block_t block = watch.blocks[item.resolve.ftq_idx];
      bit known = (block.slot[0].valid && block.slot[0].off == item.resolve.off) ||
          (block.slot[1].valid && block.slot[1].off == item.resolve.off);
      return item.resolve.mispredict && item.resolve.taken && item.resolve.br_type != BR_NONE &&
          !known && !item.cancelled && !item.sent && !item.wrong;
    endfunction

    // A mispredict due in back-end cycle d is applied in test cycle d + 1. A request issued
    // in cycle d is transferred in d + 1, so the epoch moves between the redirect and the
    // trigger's intake.
    virtual function void request(bkw_sample_t seen);
      if (cycle < next_try || env.maint.busy() || !seen.maint_ready) return;
      foreach (env.backend.pending[k]) begin
        bkw_resolve_item item = env.backend.pending[k];
        if (!raises_trigger(item) || item.due != cycle) continue;
        env.maint.issue(ops[issued%2], env.backend.user_ctx.asid);
        issued++;
        next_try = cycle + 1500;
        break;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2c_maint_at_redirect %0d", issued);
      for (int kind = KIND_JUMP; kind <= KIND_INDCALL; kind++)
      check(triggers_read[kind] > 0, $sformatf("no %s trigger had its groups read",
                                               kind_name(kind)));
      check(return_reads > 0, "no call trigger had its return group read");
      check(stale > 0, "no trigger was dropped for a stale epoch");
      check(chained > 0, "no chained group was read");
      check(filtered_checked > 0, "no region of a trigger was skipped by the filter");
      check(cancelled > 0, "no pending group was cancelled by a newer trigger");
    endfunction
  endclass

  // VICTIMS UNDER REGION READS
  // A ring of eight or twelve copies handed over by indirect jumps. Each copy is a run of
  // windows that jump to the next one, so trigger groups open chained
  // regions, and every fill replaces a way of a shared set. Wrong-path mispredicts add
  // triggers. The queue fills when commits and resolves come at once, and victims wait
  // longest behind region reads when commits are held back.
  class bkw_test_l2_close_victims extends bkw_test_l2_closure;
    int run_windows = 12;
    int commit_delay = 20;
    int latency = 3;

    function new(string name, bit bound);
      super.new(name);
      check_bound = bound;
      copies = 12;
      cycles = 6000;
      if (!bound) begin
        copies = 8;
        run_windows = 24;
        commit_delay = 0;
        latency = 1;
      end
    endfunction

    function vaddr_t run_ring_copy(bkw_program_generator generator, vaddr_t base);
      vaddr_t entry = base + vaddr_t'(39'h100);
      generator.cursor = entry;
      for (int k = 0; k < run_windows - 1; k++) begin
        vaddr_t next = next_window(generator.cursor);
        generator.fill_to(4);
        void'(generator.emit(BR_JUMP, 1'b1, next));
        generator.fill_to(15);
      end
      return entry;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t ends[$];
      generator.image.base = base;
      for (int k = 0; k < copies; k++) begin
        entries.push_back(run_ring_copy(generator, copy_base(base, k)));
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
      backend.latency_max = latency;
      backend.commit_delay_min = commit_delay;
      backend.commit_delay_max = 2 * commit_delay;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 100;
      backend.wrong_mispredict_pct = 60;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(victims_lost > 0, "no victim was lost at its forced write");
      check(victims_written > 50, $sformatf("only %0d victims written", victims_written));
      if (check_bound)
        check(max_ahead >= 3, $sformatf("victims were offered with at most %0d queued ahead",
                                        max_ahead));
      else check(dropped_in_reads > 0, "no victim was dropped at the full queue in region reads");
    endfunction
  endclass

  // BUFFER USE AND CLEARS
  // The call chain as chain_program builds it, with F's first jump eight windows on.
  // Maintenance operations and stays in reduced mode take turns, each requested in a cycle in
  // which records were installed.
  class bkw_test_l2_close_buffer extends bkw_test_l2_closure;
    maint_op_e ops[2] = '{MAINT_FLUSH_ASID, MAINT_FENCE_I};
    int issued = 0;
    int parks = 0;
    int next_maint = 2000;  // a few passes run from the buffer before the first operation
    int next_park = 2500;

    function new(string name);
      super.new(name);
      cycles = 6000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      chain_program(generator, base, 1'b0);
      return 1;
    endfunction

    virtual function void request(bkw_sample_t seen);
      if (last_install != watch.cycle || env.maint.busy() || env.pwr.busy()) return;
      if (cycle >= next_maint && seen.maint_ready) begin
        env.maint.issue(ops[issued%2], env.backend.user_ctx.asid);
        issued++;
        next_maint = cycle + 2000;
      end else if (cycle >= next_park) begin
        env.pwr.hold_low = 300;
        env.pwr.hold_high = 500;
        env.pwr.raise_now();
        parks++;
        next_park = cycle + 2000;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2c_buffer maint %0d parks %0d", issued, parks);
      check(pf_used > 10, $sformatf("only %0d blocks predicted from buffer slots", pf_used));
      check(unused[ClearMaint] > 0,
            "no block read a window whose record an accepted operation had voided");
      check(unused[ClearPark] > 0, "no block read a window whose record a park had cleared");
      check(env.pwr.entries > 0, "reduced mode was never entered");
    endfunction
  endclass

  function automatic bkw_test create_l2_closure_test(string name);
    bkw_test test;
    case (name)
      "l2_close_triggers": test = bkw_test_l2_close_triggers::new(name);
      "l2_close_victims": test = bkw_test_l2_close_victims::new(name, 1'b0);
      "l2_close_victim_bound": test = bkw_test_l2_close_victims::new(name, 1'b1);
      "l2_close_buffer": test = bkw_test_l2_close_buffer::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
