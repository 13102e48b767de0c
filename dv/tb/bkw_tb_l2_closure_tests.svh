  // L2 CLOSURE TESTS
  typedef enum int {
    KIND_JUMP,
    KIND_COND,
    KIND_CALL,
    KIND_INDCALL,
    KIND_OTHER
  } l2_trig_kind_e;

  function automatic l2_trig_kind_e trig_kind(br_type_e br_type);
    case (br_type)
      BR_JUMP: return KIND_JUMP;
      BR_COND: return KIND_COND;
      BR_CALL: return KIND_CALL;
      BR_INDCALL: return KIND_INDCALL;
      default: return KIND_OTHER;
    endcase
  endfunction

  // Triggers by the kind of the resolve that raised them, and those that the hold or a closed
  // group keeps from opening the window
  class bkw_test_l2_closure extends bkw_test_l2;
    l2_trig_kind_e kind_due = KIND_OTHER;
    int triggers_open[5] = '{0, 0, 0, 0, 0};  // opened the window
    int triggers_read[5] = '{0, 0, 0, 0, 0};  // the block after it read the L2
    int triggers_held = 0;
    bit read_due = 0;
    l2_trig_kind_e read_kind;

    function new(string name);
      super.new(name);
      cycles = 12000;
    endfunction

    function string kind_name(int kind);
      string names[5] = '{"jump", "cond", "call", "indcall", "other"};
      return names[kind];
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      if (read_due && seen.l2_rd.valid) begin
        triggers_read[read_kind]++;
        read_due = 0;
      end
      if (seen.l2_trig) begin
        if (watch.loaded_now) begin
          triggers_open[kind_due]++;
          read_due = !seen.l2_rd.valid;
          read_kind = kind_due;
          if (seen.l2_rd.valid) triggers_read[kind_due]++;
        end else begin
          triggers_held++;
        end
      end
      if (seen.be_redirect.valid && watch.trig_due && backend.winner != null)
        kind_due = backend.winner.wrong ? KIND_OTHER : trig_kind(backend.winner.resolve.br_type);
    endfunction
  endclass

  // TRIGGER KINDS
  // Each copy enters with a taken conditional branch, then calls a function, calls a leaf
  // through an indirect call and jumps to its return. The six copies share every set, so
  // some of them are cold on each pass. A maintenance operation is accepted in the cycle of a
  // redirect now and then, so its trigger meets the hold.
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
      bit known = 0;
      for (int s = 0; s < 2; s++)
      if (block.slot[s].valid && block.slot[s].off == item.resolve.off &&
          block.slot[s].br_type == item.resolve.br_type)
        known = 1;
      return item.resolve.mispredict && item.resolve.taken && item.resolve.br_type != BR_NONE &&
          !known && !item.cancelled && !item.sent && !item.wrong;
    endfunction

    // A mispredict due in back-end cycle d is applied in test cycle d + 1. A request issued
    // in cycle d is transferred in d + 1, so the hold is high when the trigger arrives.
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
      $display("METRIC l2c_maint_at_redirect %0d held %0d", issued, triggers_held);
      for (int kind = KIND_JUMP; kind <= KIND_INDCALL; kind++)
      check(triggers_read[kind] > 0, $sformatf("no %s trigger was followed by an L2 read",
                                               kind_name(kind)));
      check(triggers_held > 0, "no trigger met the hold or a closed L2");
      check(issued > 0, "no operation was accepted at a redirect");
    endfunction
  endclass

  // VICTIMS UNDER L2 READS
  // A ring of eight or twelve copies handed over by indirect jumps. Each copy is a run of
  // windows that jump to the next one, so the window keeps S0 reading the L2 while every
  // fill replaces a way of a shared set. Wrong-path mispredicts add triggers. Victims wait
  // longest behind reads, where the victim step takes its bank at its bound, when commits are
  // held back 20 to 60 cycles. The queue overflows when commits are held a fixed 40 cycles,
  // as in the full-queue test.
  // For the bound, every window of every copy falls into one L2 bank, so each victim step
  // meets S0's reads and yields once it has been refused twice. The copies keep tag bits 3:2
  // equal, and the windows of a run alternate the BTB bank with bit 17 flipped beside bit 5,
  // which keeps the L2 bank (set bits 1:0 xor tag bits 3:2) and lets the side port read.
  class bkw_test_l2_close_victims extends bkw_test_l2_closure;
    bit bound;
    int run_windows = 12;
    int commit_delay = 20;
    int commit_extra = 40;
    int latency = 3;

    function new(string name, bit check_bound);
      super.new(name);
      bound = check_bound;
      copies = 12;
      cycles = 6000;
      if (!bound) begin
        copies = 8;
        run_windows = 24;
        commit_delay = 40;
        commit_extra = 0;
        latency = 1;
      end
    endfunction

    function vaddr_t run_window(vaddr_t entry, int window);
      vaddr_t pc;
      if (!bound) return entry + vaddr_t'(window) * vaddr_t'(39'h20);
      pc = entry + vaddr_t'(window / 2) * vaddr_t'(39'h80);
      if (window % 2) pc = (pc ^ vaddr_t'(39'h2_0000)) + vaddr_t'(39'h20);
      return pc;
    endfunction

    function vaddr_t run_ring_copy(bkw_program_generator generator, vaddr_t base);
      vaddr_t entry = base + vaddr_t'(39'h100);
      for (int k = 0; k < run_windows - 1; k++) begin
        generator.cursor = run_window(entry, k);
        generator.fill_to(4);
        void'(generator.emit(BR_JUMP, 1'b1, run_window(entry, k + 1)));
        generator.fill_to(15);
      end
      generator.cursor = run_window(entry, run_windows - 1);
      return entry;
    endfunction

    // Copies 0 to 3, 16 to 19 and 32 to 35 for the bound, which share tag bits 3:2
    function int ring_slot(int copy);
      return bound ? copy % 4 + 16 * (copy / 4) : copy;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t ends[$];
      generator.image.base = base;
      for (int k = 0; k < copies; k++) begin
        entries.push_back(run_ring_copy(generator, copy_base(base, ring_slot(k))));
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
      backend.commit_delay_max = commit_extra;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 100;
      backend.wrong_mispredict_pct = 60;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      check(watch.l2_writes > 50, $sformatf("only %0d victims written", watch.l2_writes));
      if (bound) begin
        check(watch.max_queue >= 3, $sformatf("victims were queued at most %0d deep",
                                              watch.max_queue));
        check(watch.yields >= 10, $sformatf("only %0d L2 reads were given up to a victim step",
                                            watch.yields));
      end else begin
        check(watch.victims_dropped > 0, "no victim was dropped at the full queue");
      end
    endfunction
  endclass

  function automatic bkw_test create_l2_closure_test(string name);
    bkw_test test;
    case (name)
      "l2_close_triggers": test = bkw_test_l2_close_triggers::new(name);
      "l2_close_victims": test = bkw_test_l2_close_victims::new(name, 1'b0);
      "l2_close_victim_bound": test = bkw_test_l2_close_victims::new(name, 1'b1);
      default: test = null;
    endcase
    return test;
  endfunction
