  // LONGEST LATE RESTART
  class bkw_restart_episode;
    int       released;
    int       first_accept = -1;  // first training acceptance after the release
    longint   order;  // back-end order of the mispredicted entry
    ftq_idx_t idx;
    int       redirect[3] = '{-1, -1, -1};
    vaddr_t   target[3];
    string    stimulus;

    bit       shaped = 1;
    bit       interrupted = 0;
    int       entries = 0;  // acceptances from the first one up to the mispredicted entry
    int       trained_after = 0;  // acceptances from the third redirect on
    int       accepted = -1;  // cycle in which the mispredicted entry was accepted
    int       on_time = 0;  // restarts of the wrong-path redirects in the next cycle
    int       fired = -1;
    int       stalls = 0;
    int       stalls_early = 0;
    int       unlanded = 0;  // stall cycles without an early write in the restart bank
    string    stalls_seen = "";
  endclass

  typedef struct {
    int                 cycle;
    logic [BtbSetW-1:0] set;
    logic [BtbTagW-1:0] tag;
    off_t               start_off;
    off_t               end_off;
    bit                 taken;
    vaddr_t             target;
  } restart_train_t;

  typedef struct {
    bkw_backend_block block;
    off_t             off;
  } restart_point_t;

  class bkw_test_restart_longest extends bkw_test;
    typedef enum int {
      FILL,
      RUN,
      REDIRECTS
    } phase_e;

    localparam int TripLow = 46;
    localparam int TripHigh = 56;
    localparam int Lag = 6;  // cycles of training before the first redirect
    localparam int Gap = 2;
    localparam int Lead = 4;  // blocks still to fetch up to the exit when the FTQ is released
    localparam int MinBefore = 8;
    localparam int DripGap = 12;
    localparam int PlanLimit = 30;
    localparam int Bound = 54;
    localparam int WantLate = 20;
    localparam int GiveUp = 80;
    localparam int MinEpisodes = 20;
    localparam int ReportLimit = 8;

    vaddr_t top;
    logic [BtbSetW-1:0] window_set;
    logic [BimIdxW-1:0] window_row;
    bkw_behaviour exit_trip;
    phase_e phase = FILL;
    int cycle = -1;
    longint fill_from = -1;  // blocks up to this order belong to earlier episodes
    longint release_order = -1;  // blocks up to this order may commit
    longint passed_order = -1;  // true mispredicts up to this order are not held
    int last_drip = -100;
    bkw_resolve_item held;
    bkw_resolve_item planned[3];
    bkw_restart_episode episode;
    bkw_restart_episode active[$];
    bit train_known = 0;
    int train_idx = 0;

    // records
    restart_train_t accepts[$];
    restart_train_t bim_accepts[$];
    bit formed[int];  // cycles that formed a BTB or bimodal record of the window's banks

    // counts
    longint episodes = 0;
    longint unshaped = 0;
    longint interrupted = 0;
    longint skipped = 0;
    longint drips = 0;
    longint passed = 0;
    longint late = 0;
    longint first_late = 0;  // restarts of the wrong-path redirects that came late
    longint over_bound = 0;
    longint stall_cycles = 0;
    longint unlanded = 0;
    longint unflagged = 0;  // stall cycles without stall_early
    longint bound_episodes = 0;  // the backlog is at its bound at the third restart
    longint mismatches = 0;  // delay differs from the run of records
    longint unmatched_writes = 0;
    int     worst = -1;
    int     worst_run = 0;
    int     worst_trained = 0;
    int     worst_entries = 0;
    int     most_trained = 0;
    int     reported = 0;
    string  worst_text = "";

    function new(string name);
      super.new(name);
      cycles = 20000;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 2;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 0;
      backend.same_cycle_commit_pct = 0;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 0;
      backend.wrong_mispredict_pct = 0;
      backend.pair_mode = 0;
    endfunction

    // PROGRAM
    // One window whose indirect jump at halfword 7 goes to halfwords 0 and 3 in turn, so that
    // every entry it ends rewrites the jump's BTB way with the other target, and S0 reads the
    // window's bank in every cycle. The conditional branch at halfword 5 leaves the loop once
    // per trip and gives the true mispredict of an episode. The one at halfword 6 is never taken
    // and lends the mispredicted entry a second wrong-path branch.
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      bkw_behaviour never = new();
      bkw_behaviour turns = new();
      top = {base[VaW-1:5], 5'b0};
      window_set = btb_set(top);
      window_row = bim_row(top);
      generator.image.base = base;
      generator.cursor = top;

      exit_trip = new();
      exit_trip.kind = OUTCOME_RECURSION;
      exit_trip.trip_low = TripLow;
      exit_trip.trip_high = TripHigh;
      exit_trip.trip = generator.rng.range(TripLow, TripHigh);
      never.kind = OUTCOME_BIAS;
      never.percent = 0;
      turns.kind = TARGET_CYCLE;
      turns.targets.push_back(top);
      turns.targets.push_back(top + vaddr_t'(6));

      generator.fill_to(4);
      void'(generator.emit(BR_COND, 1'b1, top, generator.add_behaviour(exit_trip)));
      void'(generator.emit(BR_COND, 1'b1, top, generator.add_behaviour(never)));
      void'(generator.emit(BR_IND, 1'b1, '0, generator.add_behaviour(turns)));
      generator.fill_to(15);
      generator.image.boot_addr = top;
      return 1;
    endfunction

    // COMMITS
    function void hold_commits(bkw_backend backend);
      foreach (backend.blocks[k]) begin
        bkw_backend_block block = backend.blocks[k];
        if (!block.correct) continue;
        if (block.order > release_order) block.ready_at = backend.cycle + 1000;
        else if (block.ready_at > backend.cycle) block.ready_at = backend.cycle;
      end
    endfunction

    // The oldest true mispredict of the episode waits until its turn. One with only a few
    // correct entries before it, such as an indirect jump mispredicted just after the loop
    // exit, is sent at once, and the entries before it stay in the episode.
    function void hold_mispredict(bkw_backend backend);
      if (held == null)
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          int older = 0;
          if (item.wrong || !item.resolve.mispredict || item.sent || item.cancelled) continue;
          if (item.block.order <= passed_order) continue;
          foreach (backend.blocks[j])
          if (backend.blocks[j].correct && backend.blocks[j].order > fill_from &&
              backend.blocks[j].order < item.block.order)
            older++;
          if (older < MinBefore && phase == FILL) begin
            passed_order = item.block.order;
            passed++;
            continue;
          end
          held = item;
          break;
        end
      if (held != null) held.due = backend.cycle + 2;
    endfunction

    // Resolves of the held entries are sent before the release, so that commits keep ahead of
    // training
    function bit resolves_sent(bkw_backend backend);
      foreach (backend.pending[k])
      if (backend.pending[k] != held && !backend.pending[k].wrong) return 0;
      return 1;
    endfunction

    // TRAINING AND RECORDS
    // Writes of one table land in record order, within eight cycles of the acceptance. The jump's
    // target tells apart two entries of the window, because consecutive ones alternate.
    function bit could_write(restart_train_t accept, bkw_btb_wr_t write);
      if (accept.cycle > cycle - 2 || accept.set != write.set) return 0;
      for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
        logic [BtbLongW-1:0] field = bkw_ref_pkg::target_field(accept.target, w >= 2);
        if (!write.way_en[w]) continue;
        if (write.entry[w].tag != accept.tag || write.entry[w].off < accept.start_off ||
            write.entry[w].off > accept.end_off)
          return 0;
        if (accept.taken && write.entry[w].off == accept.end_off &&
            (w < 2 ? write.entry[w].target[BtbShortW-1:0] != field[BtbShortW-1:0] :
                     write.entry[w].target != field))
          return 0;
      end
      return 1;
    endfunction

    // The exit branch's counter moves between 0 and 1 only, so a bimodal write that leaves it
    // above 0 comes from an exit entry
    function void follow_bimodal(bkw_sample_t seen);
      if (seen.bim_wr.valid && seen.bim_wr.row == window_row && seen.bim_wr.lane_en[1]) begin
        bit exit_taken = seen.bim_wr.data[1][1] || seen.bim_wr.data[1][4];
        foreach (bim_accepts[k])
        if (bim_accepts[k].cycle <= cycle - 2 &&
            (bim_accepts[k].end_off == 4'd5 && bim_accepts[k].taken) == exit_taken) begin
          formed[bim_accepts[k].cycle] = 1;
          repeat (k + 1) void'(bim_accepts.pop_front());
          break;
        end
      end
      while (bim_accepts.size() != 0 && bim_accepts[0].cycle < cycle - 8)
        void'(bim_accepts.pop_front());
    endfunction

    function void follow_records(bkw_sample_t seen);
      restart_train_t accept;
      follow_bimodal(seen);
      if (seen.btb_wr.valid) begin
        int found = -1;
        foreach (accepts[k])
        if (could_write(accepts[k], seen.btb_wr)) begin
          found = k;
          break;
        end
        if (found < 0) begin
          unmatched_writes++;
        end else begin
          if (seen.btb_wr.set[0] == window_set[0]) formed[accepts[found].cycle] = 1;
          repeat (found + 1) void'(accepts.pop_front());
        end
      end
      while (accepts.size() != 0 && accepts[0].cycle < cycle - 8) void'(accepts.pop_front());

      if (!seen.train_valid || !seen.train_ready) return;
      accept = '{cycle: cycle, set: btb_set(seen.train_entry.block.start_pc),
                 tag: btb_tag(seen.train_entry.block.start_pc),
                 start_off: seen.train_entry.block.start_pc[4:1],
                 end_off: seen.train_entry.block.end_off, taken: seen.train_entry.block.taken,
                 target: seen.train_entry.block.target};
      bim_accepts.push_back(accept);
      if (!seen.train_entry.meta.btb.swept) accepts.push_back(accept);
    endfunction

    // The train pointer steps through the entries in allocation order from the first write
    function void follow_training(bkw_sample_t seen);
      if (seen.ftq_wr.valid && !seen.be_redirect.valid && !train_known) begin
        train_idx = int'(seen.ftq_wr.idx);
        train_known = 1;
      end
      if (!seen.train_valid || !seen.train_ready) return;
      foreach (active[k]) begin
        bkw_restart_episode item = active[k];
        if (item.first_accept < 0 && cycle > item.released) item.first_accept = cycle;
        if (item.first_accept < 0 || item.accepted >= 0) continue;
        item.entries++;
        if (item.redirect[2] >= 0 && cycle >= item.redirect[2]) item.trained_after++;
        if (item.redirect[2] >= 0 && train_idx == int'(item.idx)) item.accepted = cycle;
      end
      train_idx = (train_idx + 1) % FtqEntries;
    endfunction

    function void prune_records();
      int start;
      while (formed.first(start) && start < cycle - 200) formed.delete(start);
    endfunction

    function int run_from(int start);
      int length = 0;
      while (formed.exists(start + length)) length++;
      return length;
    endfunction

    // EPISODES
    function bit branch_at(bkw_backend backend, bkw_backend_block block, int off);
      vaddr_t pc = slot_pc(block.fetch.start_pc, off_t'(off));
      return backend.image.has(pc) && backend.image.insn[pc].br_type != BR_NONE;
    endfunction

    // Branches younger than the held mispredict, oldest first
    function void younger_points(bkw_backend backend, ref restart_point_t points[$]);
      foreach (backend.blocks[k]) begin
        bkw_backend_block block = backend.blocks[k];
        int low = int'(block.fetch.start_pc[4:1]);
        if (block.order < held.block.order) continue;
        if (block == held.block) low = int'(held.resolve.off) + 1;
        for (int off = low; off <= int'(block.end_off); off++)
        if (branch_at(backend, block, off)) points.push_back('{block: block, off: off_t'(off)});
      end
    endfunction

    function string describe(bkw_resolve_item item, int at);
      string kind = "other";
      if (item.resolve.br_type == BR_COND) kind = "BR_COND";
      if (item.resolve.br_type == BR_IND) kind = "BR_IND";
      return $sformatf("%0d: entry %0d offset %0d %s target %h", at, item.resolve.ftq_idx,
                       item.resolve.off, kind, item.resolve.target);
    endfunction

    // Wrong-path redirects are taken at branches of the program, back into the window
    function bkw_resolve_item redirect(bkw_backend backend, restart_point_t point);
      vaddr_t pc = slot_pc(point.block.fetch.start_pc, point.off);
      return backend.add_item(point.block, point.off, backend.image.insn[pc].br_type, 1'b1, 1'b1,
                              top + vaddr_t'(6), 1'b1, 1'b1);
    endfunction

    function void plan(bkw_backend backend, restart_point_t older, restart_point_t younger);
      int first = episode.first_accept + Lag;
      bkw_resolve_item outer = redirect(backend, younger);
      bkw_resolve_item inner = redirect(backend, older);
      if (first < backend.cycle) first = backend.cycle;
      outer.due = first;
      inner.due = first + Gap;
      held.due = first + 2 * Gap;
      planned = '{outer, inner, held};
      foreach (planned[k]) begin
        episode.redirect[k] = planned[k].due;
        episode.target[k] = planned[k].resolve.target;
      end
      episode.order = held.block.order;
      episode.idx = held.resolve.ftq_idx;
      episode.stimulus = $sformatf("release %0d, training from %0d | %s | %s | %s",
                                   episode.released, episode.first_accept,
                                   describe(outer, first), describe(inner, first + Gap),
                                   describe(held, first + 2 * Gap));
      phase = REDIRECTS;
      keep_ports(backend);
    endfunction

    // In a redirect cycle at most one other resolve is due, so that the planned one is sent
    function void keep_ports(bkw_backend backend);
      bit other = 0;
      if (backend.cycle != episode.redirect[0] && backend.cycle != episode.redirect[1] &&
          backend.cycle != episode.redirect[2])
        return;
      foreach (backend.pending[k]) begin
        bkw_resolve_item item = backend.pending[k];
        if (item == planned[0] || item == planned[1] || item == planned[2]) continue;
        if (item.due > backend.cycle) continue;
        if (other) item.due = backend.cycle + 1;
        other = 1;
      end
    endfunction

    function void start_episode();
      episode = new();
      episode.released = cycle;
      active.push_back(episode);
      release_order = 64'h7fff_ffff_ffff_ffff;
      phase = RUN;
    endfunction

    // The FTQ fills while commits are held. When it is full before the mispredict has been
    // fetched, one entry at a time is let through, far enough apart that no backlog forms.
    function void fill(bkw_sample_t seen, bkw_backend backend);
      bit full = backend.blocks.size() >= FtqEntries;
      hold_mispredict(backend);
      if (!full || seen.sweeping || cycle - last_drip < DripGap || !resolves_sent(backend)) return;
      if (held != null || exit_trip.trip - exit_trip.iter <= Lead) begin
        start_episode();
        return;
      end
      foreach (backend.blocks[k])
      if (backend.blocks[k].order > release_order) begin
        release_order = backend.blocks[k].order;
        break;
      end
      last_drip = cycle;
      drips++;
    endfunction

    function void run(bkw_backend backend);
      restart_point_t points[$];
      hold_mispredict(backend);
      if (held != null && episode.first_accept >= 0) begin
        younger_points(backend, points);
        if (points.size() >= 2) begin
          plan(backend, points[0], points[1]);
          return;
        end
      end

      // Without a plan the episode is dropped and its mispredict sent
      if (cycle > episode.released + PlanLimit) begin
        skipped++;
        void'(active.pop_back());
        if (held != null) held.due = backend.cycle;
        held = null;
        if (backend.blocks.size() != 0) fill_from = backend.blocks[$].order;
        release_order = fill_from;
        phase = FILL;
      end
    endfunction

    function void steer(bkw_sample_t seen, bkw_backend backend);
      case (phase)
        FILL: fill(seen, backend);
        RUN: run(backend);
        default: begin
          keep_ports(backend);
          if (cycle >= episode.redirect[2]) begin
            fill_from = episode.order;
            release_order = episode.order;
            held = null;
            phase = FILL;
          end
        end
      endcase
      hold_commits(backend);
    endfunction

    // CHECKS
    function void follow_episode(bkw_restart_episode item, bkw_sample_t seen);
      logic [BtbSetW-1:0] set = btb_set(item.target[2]);
      logic [BimIdxW-1:0] row = bim_row(item.target[2]);
      if (item.redirect[2] < 0 || cycle < item.redirect[0]) return;
      foreach (item.redirect[k])
      if (cycle == item.redirect[k] &&
          (!seen.be_redirect.valid || seen.be_redirect.target != item.target[k]))
        item.shaped = 0;
      if (cycle > item.redirect[0] && cycle < item.redirect[2] && seen.be_redirect.valid &&
          cycle != item.redirect[1])
        item.shaped = 0;
      for (int k = 0; k < 2; k++)
      if (cycle == item.redirect[k] + 1 && seen.early_rd.valid &&
          seen.early_rd.pc == item.target[k])
        item.on_time++;
      if (cycle <= item.redirect[2] || item.fired >= 0) return;

      // Restart of the true mispredict
      if (seen.be_redirect.valid || seen.sweeping) item.interrupted = 1;
      if (seen.early_rd.valid) begin
        item.fired = cycle;
        check(seen.early_rd.pc == item.target[2], $sformatf(
              "first read after the redirect at %0d is %h, not %h", item.redirect[2],
              seen.early_rd.pc, item.target[2]));
        return;
      end
      item.stalls++;
      if (seen.stall_early) item.stalls_early++;
      if ((seen.btb_wr.valid && seen.btb_wr.set[0] == set[0]) ||
          (seen.bim_wr.valid && seen.bim_wr.row[0] == row[0])) begin
        if (item.stalls <= 3) item.stalls_seen = {item.stalls_seen, $sformatf(" %0d", cycle)};
      end else begin
        item.unlanded++;
        item.stalls_seen = {item.stalls_seen, $sformatf(" %0d (no write)", cycle)};
      end
    endfunction

    function void judge(bkw_restart_episode item);
      int delay = item.fired - item.redirect[2] - 1;
      int run = run_from(item.redirect[2] - 7);
      bit at_bound = run_from(item.redirect[0] - 6) >= item.redirect[2] - item.redirect[0];
      string text;
      if (!item.shaped) begin
        unshaped++;
        return;
      end
      if (item.interrupted) begin
        interrupted++;
        return;
      end

      episodes++;
      if (item.fired < 0) delay = GiveUp;
      if (item.on_time < 2) first_late++;
      if (delay > 0) late++;
      if (delay > Bound) over_bound++;
      if (at_bound) bound_episodes++;
      if (at_bound && delay != run) mismatches++;
      stall_cycles += longint'(item.stalls);
      unflagged += longint'(item.stalls - item.stalls_early);
      unlanded += longint'(item.unlanded);
      if (item.trained_after > most_trained) most_trained = item.trained_after;
      check(item.fired >= 0, $sformatf("no restart within %0d cycles of the redirect at %0d",
                                       GiveUp, item.redirect[2]));
      check(delay <= Bound, $sformatf("the restart after the redirect at %0d is %0d cycles late",
                                      item.redirect[2], delay));
      check(item.on_time == 2, $sformatf(
            "only %0d of the restarts after the wrong-path redirects at %0d and %0d came in time",
            item.on_time, item.redirect[0], item.redirect[1]));
      check(item.stalls_early == item.stalls, $sformatf(
            "stall_early is low in %0d of the %0d stall cycles after the redirect at %0d",
            item.stalls - item.stalls_early, item.stalls, item.redirect[2]));
      check(item.unlanded == 0, $sformatf(
            "%0d stall cycles of the restart after the redirect at %0d land no early write in its bank",
            item.unlanded, item.redirect[2]));

      text = {
        $sformatf("RESTART LONGEST stimulus: %s\n", item.stimulus),
        $sformatf("RESTART LONGEST entries trained from %0d: %0d, from the redirect on: %0d\n",
                  item.first_accept, item.entries, item.trained_after),
        $sformatf("RESTART LONGEST run of records from %0d: %0d\n", item.redirect[2] - 7, run),
        $sformatf("RESTART LONGEST seen: S0 fires in %0d, %0d cycles late, stall_early in %0d of them, writes in%s",
                  item.fired, delay, item.stalls_early, item.stalls_seen)
      };
      if (reported < ReportLimit && (delay > 0 || (at_bound && delay != run))) begin
        $display("%s", text);
        reported++;
      end
      if (delay > worst) begin
        worst = delay;
        worst_run = run;
        worst_trained = item.trained_after;
        worst_entries = item.entries;
        worst_text = text;
      end
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bkw_restart_episode keep[$];
      cycle = backend.cycle - 1;
      if (!seen.rst_n) return;
      follow_training(seen);
      follow_records(seen);

      foreach (active[k]) begin
        bkw_restart_episode item = active[k];
        bit settled;
        follow_episode(item, seen);
        settled = item.redirect[2] >= 0 && item.fired >= 0 && item.accepted >= 0 &&
            cycle >= item.accepted + 10;
        if (settled || (item.redirect[2] >= 0 && cycle >= item.redirect[2] + GiveUp)) judge(item);
        else keep.push_back(item);
      end
      active = keep;
      prune_records();

      steer(seen, backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC restart_longest_episodes %0d", episodes);
      $display("METRIC restart_longest_unshaped %0d", unshaped);
      $display("METRIC restart_longest_interrupted %0d", interrupted);
      $display("METRIC restart_longest_skipped %0d", skipped);
      $display("METRIC restart_longest_drips %0d", drips);
      $display("METRIC restart_longest_passed_mispredicts %0d", passed);
      $display("METRIC restart_longest_late %0d", late);
      $display("METRIC restart_longest_first_late %0d", first_late);
      $display("METRIC restart_longest_worst %0d", worst);
      $display("METRIC restart_longest_worst_run %0d", worst_run);
      $display("METRIC restart_longest_worst_trained_after %0d", worst_trained);
      $display("METRIC restart_longest_worst_entries %0d", worst_entries);
      $display("METRIC restart_longest_most_trained_after %0d", most_trained);
      $display("METRIC restart_longest_over_bound %0d", over_bound);
      $display("METRIC restart_longest_stall_cycles %0d", stall_cycles);
      $display("METRIC restart_longest_stalls_without_write %0d", unlanded);
      $display("METRIC restart_longest_stalls_without_flag %0d", unflagged);
      $display("METRIC restart_longest_at_bound %0d", bound_episodes);
      $display("METRIC restart_longest_run_mismatches %0d", mismatches);
      $display("METRIC restart_longest_unmatched_btb_writes %0d", unmatched_writes);
      if (worst_text != "") $display("restart with the largest delay:\n%s", worst_text);
      check(episodes >= MinEpisodes, $sformatf("only %0d episodes, %0d needed", episodes,
                                               MinEpisodes));
      check(mismatches == 0, $sformatf(
            "%0d restarts at the bound of the backlog are not late by its run of records",
            mismatches));
      check(unshaped == 0, $sformatf("%0d episodes did not redirect as planned", unshaped));
      check(worst >= WantLate, $sformatf("the latest restart is %0d cycles late, %0d wanted",
                                         worst, WantLate));
    endfunction
  endclass

  function automatic bkw_test create_restart_bound_test(string name);
    bkw_test test;
    case (name)
      "restart_longest": test = bkw_test_restart_longest::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
