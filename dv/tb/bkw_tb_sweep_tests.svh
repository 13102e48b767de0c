  // MAIN-BTB TAG AND SWEEP-END TESTS
  localparam vaddr_t AliasFlip = vaddr_t'(39'h8020);  // pc[15] and pc[5], one BTB set

  // Set and tag of a window under the tag that left out pc[22:15]
  function automatic logic [BtbSetW+BtbTagW-1:0] narrow_key(vaddr_t pc);
    logic [BtbTagW-1:0] tag = pc[32:25] ^ {2'b00, pc[38:33]};
    return {btb_set(pc), tag};
  endfunction

  // Two pairs of windows, each pair in one BTB set and apart only in pc[22:15] of the tag. One
  // loop runs through all four, so each window is fetched again after its partner has trained.
  class bkw_test_btb_tag_alias extends bkw_test;
    bkw_env env;
    vaddr_t window[4];  // pairs 0-1 and 2-3
    int     cycle = 0;
    int     redirects[2][4] = '{default: 0};  // first and second half of the run
    int     committed[2][4] = '{default: 0};

    function new(string name);
      super.new(name);
      cycles = 6000;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t top = {base[VaW-1:15], 15'b0};
      vaddr_t hub = top + vaddr_t'(39'hc00);
      vaddr_t jump[4];
      vaddr_t hub_jump;
      generator.image.base = base;
      window[0] = top + vaddr_t'(39'h400);
      window[1] = window[0] ^ AliasFlip;
      window[2] = top + vaddr_t'(39'h800);
      window[3] = window[2] ^ AliasFlip;
      foreach (window[w])
      if (narrow_key(window[w]) != narrow_key(window[w^1]))
        abort($sformatf("windows %h and %h do not share set and narrow tag", window[w],
                        window[w^1]));

      // Offsets 3 and 9 in the first pair, offset 5 in both of the second
      generator.cursor = window[0];
      generator.fill_to(2);
      jump[0] = generator.emit(BR_JUMP, 1'b0);
      generator.cursor = window[1];
      generator.fill_to(8);
      jump[1] = generator.emit(BR_JUMP, 1'b0);
      generator.cursor = window[2];
      generator.fill_to(4);
      jump[2] = generator.emit(BR_JUMP, 1'b0);
      generator.cursor = window[3];
      generator.fill_to(4);
      jump[3] = generator.emit(BR_JUMP, 1'b0);
      generator.cursor = hub;
      generator.fill_to(1);
      hub_jump = generator.emit(BR_JUMP, 1'b0);

      generator.patch(jump[0], window[1]);
      generator.patch(jump[1], window[2]);
      generator.patch(jump[2], hub);
      generator.patch(hub_jump, window[3]);
      generator.patch(jump[3], window[0]);
      generator.image.boot_addr = window[0];
      return 1;
    endfunction

    function int window_of(vaddr_t pc);
      foreach (window[w]) if (window_base(pc) == window[w]) return w;
      return -1;
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_resolve_item applied = env_now.backend.winner;
      int half = 2 * cycle >= cycles;
      env = env_now;
      cycle++;
      if (!seen.rst_n) return;

      // Architectural redirects at the windows
      if (applied != null && !applied.wrong) begin
        int w = window_of(applied.block.fetch.start_pc);
        if (w >= 0) begin
          redirects[half][w]++;
          if (half == 1 && redirects[1][w] <= 5)
            $display("%0d: redirect at window %h offset %0d type %s target %h", cycle,
                     window[w], applied.resolve.off, applied.resolve.br_type.name(),
                     applied.resolve.target);
        end
      end
      foreach (env.backend.committed[c]) begin
        int w = window_of(env.backend.committed[c].fetch.start_pc);
        if (w >= 0) committed[half][w]++;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      foreach (window[w])
      $display("METRIC tag_alias_window %h committed %0d %0d redirects %0d %0d", window[w],
               committed[0][w], committed[1][w], redirects[0][w], redirects[1][w]);
      foreach (window[w]) begin
        check(committed[1][w] >= 100, $sformatf(
              "only %0d blocks of window %h committed in the second half", committed[1][w],
              window[w]));

        // The program has only direct jumps and no traps, each set holds at most two of its
        // branches, and every window is entered at offset 0. Once both jumps of a pair have
        // trained, a redirect at the pair can only come from the other window's entry.
        check(redirects[1][w] == 0, $sformatf(
              "%0d redirects at window %h in the second half, whose pair window is %h",
              redirects[1][w], window[w], window[w^1]));
      end
    endfunction
  endclass

  // The random program moved up by 152 GiB, where pc[38:33] enters the tag
  localparam vaddr_t HighOffset = vaddr_t'(39'h26_0000_0000);

  class bkw_test_random_high extends bkw_test_random;
    function new(string name);
      super.new(name);
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      generator.build(shape, base + HighOffset);
      if (generator.image.boot_addr[38:33] == '0)
        abort($sformatf("boot address %h lies below 8 GiB", generator.image.boot_addr));
      return 1;
    endfunction
  endclass

  // Block fired by S0, followed to its FTQ write and its commit
  class bkw_sweep_fire;
    int                fire;
    vaddr_t            pc;
    bit                written = 0;  // cleared again once the back end holds the block
    int                written_at = -1;
    bit                marked;  // meta.btb.swept at the FTQ write
    ftq_idx_t          idx;
    bkw_backend_block  block;
  endclass

  // Block in flight, with its record when it is followed further
  typedef struct {
    int            fire;
    vaddr_t        pc;
    bkw_sweep_fire followed;
  } bkw_in_flight_t;

  typedef enum {
    END_WARM,
    END_ISSUED,
    END_SWEEP,
    END_SETTLE
  } end_phase_e;

  // Two windows 32 KiB apart share one BTB set, each with a long jump to the other, which
  // lands run windows ahead of it. In a flush by ASID the blocks fired at the end of the sweep
  // are aimed at the window whose jump holds way 3, because a fill of that jump with a voided
  // view would take way 2 and overwrite the other one. After fence.i window 1 is aimed at.
  class bkw_test_sweep_end extends bkw_test;
    localparam int Operations = 9;
    localparam int SettleCycles = 400;
    maint_op_e        op;
    bkw_env           env;
    vaddr_t           window[2];
    off_t             jump_off[2] = '{4'd8, 4'd4};
    int               run = 0;  // windows of plain code ahead of each window
    int               hold_lead = 80;  // cycles before the release in which a mispredict is held
    vaddr_t           landing[2];  // target of the jump into each window
    int               aimed = 1;
    asid_hash_t       hash;
    end_phase_e       phase = END_WARM;
    int               next_at = 1500;
    int               issued = 0;
    int               settle_until = 0;

    // sweep of the running operation, in back-end cycles
    bit               was_active = 0;
    int               sweep_first = -1;
    int               sweep_last = -1;
    int               planned_last = -1;
    int               aim = 0;  // cycles before the last in which S0 should fire the aimed window
    bkw_resolve_item  held;
    int               fetched_before = 0;
    bkw_in_flight_t   flight[$];  // fired and not yet written, oldest first
    bkw_sweep_fire    fires[$];

    // branches held in the set
    bit               armed[2] = '{0, 0};
    int               lost = 0;
    int               doubled = 0;

    // results
    int               hits[3] = '{0, 0, 0};  // aimed window committed taken, per last cycle
    int               set_fires[3] = '{0, 0, 0};  // blocks of the set fired, per last cycle
    int               after_sweep[3] = '{0, 0, 0};  // of the hits, written after the sweep
    int               unmarked[3] = '{0, 0, 0};  // of the hits, written without the sweep mark
    int               held_hits[3] = '{0, 0, 0};  // of the hits, held in S1 or S2 past the sweep
    int               released = 0;
    int               missed = 0;
    int               length_wrong = 0;

    function new(string name, maint_op_e test_op);
      super.new(name);
      op = test_op;
      cycles = op == MAINT_FLUSH_ASID ? 17000 : 11000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 4;
      backend.commit_delay_max = 2;
      backend.wrong_resolve_pct = 0;
      backend.wrong_mispredict_pct = 0;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t jump[2];
      generator.image.base = base;
      window[0] = {base[VaW-1:15], 15'b0} + vaddr_t'(39'h400);
      window[1] = window[0] ^ AliasFlip;
      if (btb_set(window[0]) != btb_set(window[1]) || btb_tag(window[0]) == btb_tag(window[1]))
        abort($sformatf("windows %h and %h do not share a BTB set with two tags", window[0],
                        window[1]));
      foreach (window[w]) begin
        landing[w] = window[w] - vaddr_t'(run * 32);
        generator.cursor = landing[w];
        repeat (run) generator.fill_to(15);
        generator.fill_to(int'(jump_off[w]) - 1);
        jump[w] = generator.emit(BR_JUMP, 1'b0);
      end
      generator.patch(jump[0], landing[1]);
      generator.patch(jump[1], landing[0]);
      generator.image.boot_addr = window[0];
      return 1;
    endfunction

    // Ways of the set that hold the jump of window w, as the model's BTB shows them
    function int held_ways(int w, output int way);
      logic [BtbSetW-1:0] set = btb_set(window[w]);
      int count = 0;
      way = -1;
      for (int v = 0; v < BKW_CFG.btb_ways; v++) begin
        bkw_btb_entry_t entry = env.model.tables.btb[set][v];
        if (entry.br_type == BR_JUMP && entry.tag == btb_tag(window[w]) && entry.priv == 2'd0 &&
            entry.asid_hash == hash && entry.off == jump_off[w]) begin
          count++;
          way = v;
        end
      end
      return count;
    endfunction

    function string set_text();
      logic [BtbSetW-1:0] set = btb_set(window[0]);
      string text = "";
      for (int v = 0; v < BKW_CFG.btb_ways; v++) begin
        bkw_btb_entry_t entry = env.model.tables.btb[set][v];
        text = {text, $sformatf(" way %0d %s tag %h hash %h off %0d;", v, entry.br_type.name(),
                                entry.tag, entry.asid_hash, entry.off)};
      end
      return text;
    endfunction

    // A branch once held in one way must stay there alone. No branch is taken on during a
    // sweep, because the model clears the set one cycle after the sample of its first cycle.
    function void watch_set(int now, bit sweeping);
      for (int w = 0; w < 2; w++) begin
        int way;
        int count = held_ways(w, way);
        if (!armed[w]) begin
          armed[w] = count == 1 && !sweeping;
          continue;
        end
        if (count == 1) continue;
        if (count == 0) lost++;
        else doubled++;
        if (lost + doubled <= 5)
          $display("%0d: the jump of window %h is held in %0d ways of set %0d:%s", now,
                   window[w], count, btb_set(window[w]), set_text());
        armed[w] = count == 1;
      end
    endfunction

    // Ways 2 and 3 hold the two jumps, and the aim follows way 3
    function bit layout_ready();
      int way[2];
      for (int w = 0; w < 2; w++) if (held_ways(w, way[w]) != 1) return 0;
      if (op == MAINT_FENCE_I) return 1;
      aimed = way[1] == 3 ? 1 : 0;
      return way[0] + way[1] == 5 && way[0] >= 2;
    endfunction

    function int last_index(int fire);
      if (sweep_last < 0 || fire > sweep_last || fire < sweep_last - 2) return -1;
      return sweep_last - fire;
    endfunction

    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      int now = env_now.backend.cycle;
      bit active = seen.sweep.active[GRP_BTB];
      env = env_now;
      hash = asid_hash(env.backend.user_ctx.asid);
      fetched_before = int'(env.backend.blocks_fetched);
      if (!seen.rst_n) flight.delete();
      if (!seen.rst_n || seen.since_release < 2) return;

      // Sweep of the operation
      if (phase == END_ISSUED && active && !was_active) begin
        sweep_first = now;
        planned_last = now + (op == MAINT_FLUSH_ASID ? 2 * 512 : 512) - 1;
        sweep_last = -1;
        phase = END_SWEEP;
        if (op == MAINT_FENCE_I) armed = '{0, 0};
      end
      if (phase == END_SWEEP && !active && was_active) begin
        sweep_last = now - 1;
        if (sweep_last != planned_last) begin
          length_wrong++;
          $display("%0d: the BTB sweep ran %0d cycles", now, sweep_last - sweep_first + 1);
        end
        foreach (fires[f]) begin
          int k = last_index(fires[f].fire);
          if (k >= 0 && btb_set(fires[f].pc) == btb_set(window[0])) set_fires[k]++;
        end
        phase = END_SETTLE;
        settle_until = now + SettleCycles;
      end
      was_active = active;

      // Blocks in flight, with the squash rules of the redirect nets. The bimodal group stays
      // open in these sweeps, so bim_rd shows every block that S0 fires. Records are made only
      // near the end, because each new object advances the random generator of the stimulus.
      if (seen.early_rd.valid || seen.bim_rd.valid) begin
        bkw_in_flight_t block = '{
            fire: now,
            pc: seen.early_rd.valid ? seen.early_rd.pc : seen.bim_rd.pc,
            followed: null
        };
        if (phase == END_SWEEP && now >= planned_last - 8) begin
          block.followed = new();
          block.followed.fire = block.fire;
          block.followed.pc = block.pc;
          fires.push_back(block.followed);
        end
        flight.push_back(block);
      end
      if (seen.be_redirect.valid) begin
        flight.delete();
      end else begin
        if (seen.ftq_wr.valid && flight.size() > 0 && flight[0].fire <= now - 2) begin
          bkw_in_flight_t block = flight.pop_front();
          if (block.followed != null && block.pc == seen.ftq_wr.entry.block.start_pc) begin
            block.followed.written = 1;
            block.followed.written_at = now;
            block.followed.idx = seen.ftq_wr.idx;
            block.followed.marked = seen.ftq_wr.entry.meta.btb.swept;
          end
        end
        if (seen.s2_redirect) flight.delete();
        else if (seen.s1_redirect && (seen.early_rd.valid || seen.bim_rd.valid) &&
                 flight.size() > 0)
          void'(flight.pop_back());
      end

      // Blocks fired near the end, followed to commit
      foreach (env.backend.committed[c])
      foreach (fires[f])
      if (fires[f].block == env.backend.committed[c]) begin
        bkw_backend_block block = env.backend.committed[c];
        int k = last_index(fires[f].fire);
        if (k >= 0 && window_base(fires[f].pc) == window[aimed] && block.taken && !block.trap) begin
          hits[k]++;
          if (fires[f].written_at > sweep_last) after_sweep[k]++;
          if (fires[f].written_at > sweep_last && fires[f].written_at > fires[f].fire + 2)
            held_hits[k]++;
          if (!fires[f].marked) unmarked[k]++;
        end
        fires[f].block = null;
      end

      watch_set(now, active);

      // Operations, one at a time
      case (phase)
        END_WARM: begin
          if (issued < Operations && now >= next_at && !env.maint.busy() && layout_ready()) begin
            env.maint.issue(op, env.backend.user_ctx.asid ^ asid_t'(1));
            aim = issued % 3;
            issued++;
            fires.delete();
            held = null;
            phase = END_ISSUED;
          end
        end
        END_SETTLE: begin
          if (now >= settle_until && !env.maint.busy()) begin
            next_at = now + 100;
            phase = END_WARM;
          end
        end
        default: ;
      endcase
    endfunction

    // Back-end cycle in which the held mispredict is sent
    function int release_cycle();
      return planned_last - aim - 1 - run;
    endfunction

    // The fetch port is held low in these cycles
    virtual function bit fetch_held(int cycle);
      return 0;
    endfunction

    // Redirect to the landing, sent so that S0 fires the aimed window in the aimed cycle
    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      int next = backend.cycle;
      int release_at;
      if (!seen.rst_n) return;

      // Transfers of the blocks followed
      if (int'(backend.blocks_fetched) > fetched_before && backend.blocks.size() > 0) begin
        bkw_backend_block newest = backend.blocks[backend.blocks.size()-1];
        foreach (fires[f])
        if (fires[f].written && fires[f].block == null && fires[f].idx == newest.fetch.ftq_idx &&
            fires[f].pc == newest.fetch.start_pc && newest.correct) begin
          fires[f].block = newest;
          fires[f].written = 0;
        end
      end

      if ((phase == END_SWEEP || phase == END_SETTLE) && fetch_held(next + 1))
        env.fetch.burst = 1;

      if (phase != END_SWEEP) return;
      release_at = release_cycle();
      if (held != null && (held.sent || held.cancelled)) held = null;
      if (held == null && next >= release_at - hold_lead && next <= release_at)
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          if (!item.wrong && !item.sent && !item.cancelled && item.resolve.mispredict &&
              item.resolve.target == landing[aimed]) begin
            held = item;
            break;
          end
        end
      if (next == release_at) begin
        if (held != null) begin
          held.due = next;
          released++;
          held = null;
        end else begin
          missed++;
        end
      end else if (held != null) begin
        held.due = next + 1000;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      string names[3] = '{"last", "second-to-last", "third-to-last"};
      $display("METRIC sweep_end_hits %0d %0d %0d", hits[0], hits[1], hits[2]);
      $display("METRIC sweep_end_hits_after_sweep %0d %0d %0d", after_sweep[0], after_sweep[1],
               after_sweep[2]);
      $display("METRIC sweep_end_hits_unmarked %0d %0d %0d", unmarked[0], unmarked[1],
               unmarked[2]);
      $display("METRIC sweep_end_hits_held %0d %0d %0d", held_hits[0], held_hits[1],
               held_hits[2]);
      $display("METRIC sweep_end_set_fires %0d %0d %0d", set_fires[0], set_fires[1],
               set_fires[2]);
      $display("METRIC sweep_end_released %0d missed %0d", released, missed);
      $display("METRIC sweep_end_lost %0d doubled %0d", lost, doubled);
      check(env != null && env.maint.done[op] == Operations, $sformatf(
            "%0d of %0d operations finished", env == null ? 0 : env.maint.done[op], Operations));
      check(length_wrong == 0, $sformatf("%0d BTB sweeps did not last %0d cycles", length_wrong,
                                         op == MAINT_FLUSH_ASID ? 1024 : 512));
      foreach (hits[k])
      check(hits[k] > 0, $sformatf(
            "no block of window %h fired by S0 in the %s sweep cycle committed taken",
            window[aimed], names[k]));
      foreach (unmarked[k])
      check(unmarked[k] == 0, $sformatf(
            "%0d blocks of window %h fired by S0 in the %s sweep cycle were written unmarked",
            unmarked[k], window[aimed], names[k]));
      check(lost == 0 && doubled == 0, $sformatf(
            "a jump of the set was lost %0d times and held twice %0d times", lost, doubled));
      check(armed[0] && armed[1], "a jump of the set is not held at the end");
    endfunction
  endclass

  // Each jump lands 48 windows ahead of its target window, and the fetch port is held low from
  // the cycle in which the mispredict is released. The FTQ then fills with the plain windows
  // in between and keeps the aimed window's block in S1 or S2 until fetch resumes.
  class bkw_test_sweep_end_held extends bkw_test_sweep_end;
    function new(string name);
      super.new(name, MAINT_FLUSH_ASID);
      run = FtqEntries;
      hold_lead = 200;  // longer than one pass of the loop
    endfunction

    // Fetch resumes one cycle before the planned last cycle, and two and five cycles after it,
    // once for each aim. The held block is written a few cycles later, as the first entries
    // commit and train.
    virtual function bit fetch_held(int cycle);
      int resume = planned_last - 1 + 3 * ((issued - 1) / 3);
      return cycle >= release_cycle() && cycle < resume;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      string names[3] = '{"last", "second-to-last", "third-to-last"};
      super.final_checks(backend, scoreboard);
      foreach (held_hits[k])
      check(held_hits[k] > 0, $sformatf(
            "no block of window %h fired by S0 in the %s sweep cycle waited past the sweep",
            window[aimed], names[k]));
    endfunction
  endclass

  function automatic bkw_test create_sweep_test(string name);
    bkw_test test;
    case (name)
      "btb_tag_alias": test = bkw_test_btb_tag_alias::new(name);
      "random_high": test = bkw_test_random_high::new(name);
      "sweep_end_flush_asid": test = bkw_test_sweep_end::new(name, MAINT_FLUSH_ASID);
      "sweep_end_fence_i": test = bkw_test_sweep_end::new(name, MAINT_FENCE_I);
      "sweep_end_held": test = bkw_test_sweep_end_held::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
