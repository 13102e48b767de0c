  // REDIRECT BURSTS
  // Runs of back-end redirects and the restart after each one, from the observation nets. A
  // run of back-to-back redirects and a run of redirects two cycles apart are counted by length
  // when they end. A restart is late when S0 makes no early read in the cycle after the
  // redirect, and missed when the next redirect comes before any early read.
  // A redirect joins the burst of the previous one when it comes at most BurstGap cycles after
  // that one or after its restart, so the cycles by which a restart was late do not split a
  // burst.
  class bkw_burst_watch;
    localparam int MaxRun = 8;  // longer runs share the last bucket
    localparam int EventLines = 16;
    localparam int BurstGap = 16;
    localparam int GapBuckets = 16;  // larger gaps share the last bucket
    localparam int GapEventLines = 8;

    int     cycle = 0;
    int     last_redirect = -8;
    int     streak = 0;
    int     alternate = 0;
    longint redirects = 0;
    longint consecutive_runs[MaxRun+1];
    longint alternate_runs[MaxRun+1];

    // Restart of the newest redirect
    bit     waiting = 0;
    int     redirect_at = 0;
    int     redirect_streak = 0;
    int     redirect_alternate = 0;
    longint on_time = 0;
    longint late = 0;
    longint missed = 0;
    longint late_by[MaxRun+1];
    longint late_after[MaxRun+1];  // by the redirect's place in its alternate run
    longint missed_writes = 0;  // missed restarts with an early write in that cycle
    longint missed_stalls = 0;
    int     worst = 0;
    int     worst_streak = 0;
    int     worst_alternate = 0;
    int     worst_at = 0;
    int     events_left = EventLines;

    // Early writes and stalls in redirect and hold cycles
    longint redirect_cycles = 0;
    longint redirect_writes = 0;
    longint hold_cycles = 0;
    longint hold_writes = 0;
    longint hold_btb_writes = 0;
    longint hold_stalls = 0;

    // Bursts and the place of each late restart in its burst
    int     burst_at[$];  // redirect cycles of the open burst
    int     recent[$];  // redirect cycles of the last BurstGap cycles
    int     previous[$];  // the last two redirect cycles
    int     anchor = -BurstGap - 1;  // newest redirect or restart
    longint spaced_runs[MaxRun+1];  // bursts with every gap three or more
    longint span_cycles = 0;
    longint span_trains = 0;
    int     open_cycles = 0;
    int     open_trains = 0;
    int     redirect_earlier = 0;
    int     redirect_gap = 0;
    int     redirect_gap_second = 0;
    int     redirect_smallest = 0;
    int     redirect_recent = 0;
    longint late_earlier[MaxRun+1];
    longint late_smallest[GapBuckets+1];  // smaller of the last two gaps, 0 for none
    longint late_recent[MaxRun+1];
    longint late_early = 0;  // late with fewer than two earlier redirects in the burst
    int     gap_events_left = GapEventLines;

    function new();
      foreach (consecutive_runs[k]) begin
        consecutive_runs[k] = 0;
        alternate_runs[k] = 0;
        late_by[k] = 0;
        late_after[k] = 0;
        spaced_runs[k] = 0;
        late_earlier[k] = 0;
        late_recent[k] = 0;
      end
      foreach (late_smallest[k]) late_smallest[k] = 0;
    endfunction

    function int bucket(int length);
      return length > MaxRun ? MaxRun : length;
    endfunction

    function string label(int length);
      if (length == MaxRun) return $sformatf("%0d+", length);
      return $sformatf("%0d", length);
    endfunction

    function int gap_bucket(int gap);
      return gap > GapBuckets ? GapBuckets : gap;
    endfunction

    function string gap_label(int gap);
      if (gap == 0) return "none";
      if (gap == GapBuckets) return $sformatf("%0d+", gap);
      return $sformatf("%0d", gap);
    endfunction

    // The restart of the last redirect is due and has not been seen
    function bit overdue();
      return waiting && cycle > redirect_at;
    endfunction

    function void step(bkw_sample_t seen);
      bit redirect = seen.rst_n && seen.be_redirect.valid;
      bit early_write = seen.btb_wr.valid || seen.bim_wr.valid;
      bit restart;
      cycle++;
      if (!seen.rst_n || seen.sweeping) waiting = 0;
      if (!seen.rst_n) begin
        close_burst();
        previous.delete();
        recent.delete();
      end
      restart = waiting && seen.early_rd.valid;
      if (redirect) begin
        redirect_cycles++;
        if (early_write) redirect_writes++;
      end
      if (waiting) begin
        hold_cycles++;
        if (early_write) hold_writes++;
        if (seen.btb_wr.valid) hold_btb_writes++;
        if (seen.stall_early) hold_stalls++;
      end

      // Restart of the previous redirect
      if (waiting) begin
        if (seen.early_rd.valid) begin
          int cycles_late = cycle - redirect_at - 1;
          waiting = 0;
          if (cycles_late == 0) on_time++;
          else note_late(cycles_late);
        end else if (redirect) begin
          waiting = 0;
          missed++;
          if (early_write) missed_writes++;
          if (seen.stall_early) missed_stalls++;
          if (events_left > 0) begin
            events_left--;
            $display("METRIC restart_missed_event cycle %0d consecutive %0d alternate %0d",
                     redirect_at, redirect_streak, redirect_alternate);
          end
        end
      end

      // Runs
      if (redirect) begin
        redirects++;
        if (last_redirect == cycle - 1) begin
          streak++;
          if (alternate > 1) alternate_runs[bucket(alternate)]++;
          alternate = 1;
        end else begin
          streak = 1;
          alternate = last_redirect == cycle - 2 ? alternate + 1 : 1;
        end
        last_redirect = cycle;
        waiting = !seen.sweeping;
        redirect_at = cycle;
        redirect_streak = streak;
        redirect_alternate = alternate;
      end else begin
        if (last_redirect == cycle - 1) consecutive_runs[bucket(streak)]++;
        if (last_redirect == cycle - 2 && alternate > 1) alternate_runs[bucket(alternate)]++;
      end
      place(seen, redirect, restart);
    endfunction

    // Burst of this cycle's redirect, and the cycles from its first redirect up to the last
    // restart, with the cycles in which training takes an entry
    function void place(bkw_sample_t seen, bit redirect, bit restart);
      if (redirect && cycle - anchor > BurstGap) close_burst();
      while (recent.size() != 0 && cycle - recent[0] > BurstGap) void'(recent.pop_front());
      if (redirect) begin
        int count = previous.size();
        redirect_earlier = burst_at.size();
        redirect_gap = count >= 1 ? cycle - previous[count-1] : 0;
        redirect_gap_second = count >= 2 ? cycle - previous[count-2] : 0;
        redirect_smallest = redirect_gap;
        if (count >= 2 && previous[1] - previous[0] < redirect_smallest)
          redirect_smallest = previous[1] - previous[0];
        redirect_recent = recent.size();
        burst_at.push_back(cycle);
        recent.push_back(cycle);
        previous.push_back(cycle);
        if (previous.size() > 2) void'(previous.pop_front());
      end
      if (burst_at.size() != 0) begin
        open_cycles++;
        if (seen.train_valid && seen.train_ready) open_trains++;
      end
      if (redirect || (restart && burst_at.size() != 0)) begin
        anchor = cycle;
        span_cycles += open_cycles;
        span_trains += open_trains;
        open_cycles = 0;
        open_trains = 0;
      end
    endfunction

    function void close_burst();
      bit spaced = 1;
      for (int k = 1; k < burst_at.size(); k++) if (burst_at[k] - burst_at[k-1] < 3) spaced = 0;
      if (spaced && burst_at.size() >= 3) spaced_runs[bucket(burst_at.size())]++;
      burst_at.delete();
      open_cycles = 0;
      open_trains = 0;
    endfunction

    function longint spaced_at_least(int length);
      longint total = 0;
      for (int k = bucket(length); k <= MaxRun; k++) total += spaced_runs[k];
      return total;
    endfunction

    function void note_late(int cycles_late);
      late++;
      late_by[bucket(cycles_late)]++;
      late_after[bucket(redirect_alternate)]++;
      late_earlier[bucket(redirect_earlier)]++;
      late_smallest[gap_bucket(redirect_smallest)]++;
      late_recent[bucket(redirect_recent)]++;
      if (redirect_earlier < 2) late_early++;
      if (gap_events_left > 0) begin
        gap_events_left--;
        $display("METRIC restart_late_gap_event cycle %0d late %0d earlier %0d gaps %0d %0d recent %0d",
                 redirect_at, cycles_late, redirect_earlier, redirect_gap, redirect_gap_second,
                 redirect_recent);
      end
      if (cycles_late > worst) begin
        worst = cycles_late;
        worst_streak = redirect_streak;
        worst_alternate = redirect_alternate;
        worst_at = redirect_at;
      end
      if (events_left > 0) begin
        events_left--;
        $display("METRIC restart_late_event cycle %0d late %0d consecutive %0d alternate %0d",
                 redirect_at, cycles_late, redirect_streak, redirect_alternate);
      end
    endfunction

    // Runs of at least the given length
    function longint alternate_at_least(int length);
      longint total = 0;
      for (int k = bucket(length); k <= MaxRun; k++) total += alternate_runs[k];
      return total;
    endfunction

    function longint consecutive_at_least(int length);
      longint total = 0;
      for (int k = bucket(length); k <= MaxRun; k++) total += consecutive_runs[k];
      return total;
    endfunction

    function void report();
      $display("METRIC burst_redirects %0d", redirects);
      for (int k = 1; k <= MaxRun; k++)
      $display("METRIC burst_consecutive %s %0d", label(k), consecutive_runs[k]);
      for (int k = 2; k <= MaxRun; k++)
      $display("METRIC burst_alternate %s %0d", label(k), alternate_runs[k]);
      $display("METRIC restart_on_time %0d", on_time);
      $display("METRIC restart_late %0d", late);
      for (int k = 1; k <= MaxRun; k++)
      if (late_by[k] != 0)
        $display("METRIC restart_late_by %s %0d", label(k), late_by[k]);
      for (int k = 1; k <= MaxRun; k++)
      if (late_after[k] != 0)
        $display("METRIC restart_late_after_alternate %s %0d", label(k), late_after[k]);
      $display("METRIC restart_late_worst %0d", worst);
      $display("METRIC restart_late_worst_after consecutive %0d alternate %0d cycle %0d",
               worst_streak, worst_alternate, worst_at);
      $display("METRIC restart_missed %0d with_early_write %0d stalled %0d", missed,
               missed_writes, missed_stalls);
      $display("METRIC burst_redirect_cycles %0d with_early_write %0d", redirect_cycles,
               redirect_writes);
      $display("METRIC burst_hold_cycles %0d with_early_write %0d btb_write %0d stalled %0d",
               hold_cycles, hold_writes, hold_btb_writes, hold_stalls);

      // Bursts of spaced redirects and the place of late restarts in them
      close_burst();
      for (int k = 3; k <= MaxRun; k++)
      $display("METRIC burst_spaced %s %0d", label(k), spaced_runs[k]);
      $display("METRIC burst_span_cycles %0d with_training %0d", span_cycles, span_trains);
      for (int k = 0; k <= MaxRun; k++)
      if (late_earlier[k] != 0)
        $display("METRIC restart_late_after_earlier %s %0d", label(k), late_earlier[k]);
      for (int k = 0; k <= GapBuckets; k++)
      if (late_smallest[k] != 0)
        $display("METRIC restart_late_smallest_gap %s %0d", gap_label(k), late_smallest[k]);
      for (int k = 0; k <= MaxRun; k++)
      if (late_recent[k] != 0)
        $display("METRIC restart_late_recent %s %0d", label(k), late_recent[k]);
      $display("METRIC restart_late_before_third %0d", late_early);
    endfunction
  endclass

  // One window whose indirect jump at halfword 7 goes to halfwords 0 and 3 in turn, so that
  // every entry it ends writes its BTB way with the other target and all of these writes wait
  // for the bank that S0 reads for the loop. The indirect tables follow the turns through the
  // global history. The conditional branch at halfword 5 is taken once per trip and leaves for
  // the next window, or with stay set goes back to the window's start.
  function automatic vaddr_t toggle_window(bkw_program_generator generator, int trip_low,
                                           int trip_high, bit stay);
    bkw_behaviour turns = new();
    bkw_behaviour trip = new();
    vaddr_t top;
    vaddr_t leave;
    if (generator.cursor[4:1] != 4'd0) generator.fill_to(15);
    top = generator.cursor;

    trip.kind = OUTCOME_RECURSION;
    trip.trip_low = trip_low;
    trip.trip_high = trip_high;
    trip.trip = generator.rng.range(trip_low, trip_high);
    turns.kind = TARGET_CYCLE;
    turns.targets.push_back(top);
    turns.targets.push_back(top + vaddr_t'(6));

    generator.fill_to(4);
    leave = generator.emit(BR_COND, 1'b1, top, generator.add_behaviour(trip));
    void'(generator.emit(BR_NONE, 1'b1));
    void'(generator.emit(BR_IND, 1'b1, '0, generator.add_behaviour(turns)));
    generator.fill_to(15);
    if (!stay) generator.patch(leave, generator.cursor);
    generator.image.loop_tops.push_back(top);
    return top;
  endfunction

  // Random programs with toggle windows between their statements. The back end keeps a true
  // mispredict back until some wrong-path blocks have been fetched, then resolves redirects in
  // them, youngest first, in consecutive, alternate or mixed cycles and ends with the true one.
  // Some cycles carry two mispredicts, of which the older wins. While a restart is overdue the
  // rest of the burst waits, so that each late restart is measured to its end.
  class bkw_test_redirect_bursts extends bkw_test;
    typedef enum int {
      BURST_CONSECUTIVE,
      BURST_ALTERNATE,
      BURST_MIXED
    } burst_shape_e;

    typedef struct {
      bkw_backend_block block;
      off_t             off;
      insn_t            insn;
    } point_t;

    bkw_burst_watch  watch = new();
    bkw_image        image;
    bkw_resolve_item held;
    int              held_at = 0;
    int              wrong_wanted = 0;
    int              redirects_wanted = 0;
    burst_shape_e    shape_now = BURST_ALTERNATE;
    longint          decided_order = -1;
    bkw_resolve_item planned[$];
    int              hold_limit = 30;  // cycles a true mispredict waits for wrong-path blocks
    int              burst_pct = 70;
    int              pair_pct = 15;

    // What was planned
    longint          bursts[3] = '{0, 0, 0};
    longint          burst_true = 0;
    longint          burst_wrong = 0;
    longint          burst_pairs = 0;
    longint          postponed = 0;

    function new(string name);
      super.new(name);
      traps = 1;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t boot;
      image = generator.image;
      image.base = base;
      generator.cursor = base;
      generator.rvc_pct = 50;
      generator.handler();
      for (int k = 0; k < 3; k++)
      generator.functions.push_back(generator.function_body(1, generator.rng.range(1, 3)));
      generator.skip_gap();
      boot = generator.cursor;
      image.boot_addr = boot;
      generator.plains(2);
      for (int k = 0; k < 3; k++) begin
        generator.statements(0, generator.rng.range(2, 4));
        void'(toggle_window(generator, 6, 40, 1'b0));
      end
      void'(generator.emit(BR_JUMP, generator.pick_rvc(), boot));
      return 1;
    endfunction

    // Knobs are fixed, because the Verilator build's solver draws other values for a seed
    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      fetch.ready_pct = 90;
      backend.latency_max = 4;
      backend.commit_delay_max = 3;
      backend.wrong_resolve_pct = 40;
      backend.wrong_mispredict_pct = 3;
    endfunction

    virtual function bit take_burst(bkw_resolve_item item);
      return $urandom_range(99, 0) < burst_pct;
    endfunction

    virtual function void choose_burst();
      shape_now = burst_shape_e'($urandom_range(2, 0));
      wrong_wanted = $urandom_range(4, 0);
      redirects_wanted = $urandom_range(8, 2);
    endfunction

    virtual function int next_gap();
      case (shape_now)
        BURST_CONSECUTIVE: return 1;
        BURST_ALTERNATE: return 2;
        default: return $urandom_range(3, 1);
      endcase
    endfunction

    virtual function vaddr_t wrong_target(bkw_backend_block block);
      if (image.loop_tops.size() != 0 && $urandom_range(1, 0) == 1)
        return image.loop_tops[$urandom_range(image.loop_tops.size() - 1, 0)];
      return image.random_start();
    endfunction

    // Commits of the entries before the held one
    virtual function void hold_commits(bkw_backend backend);
    endfunction

    virtual function void release_commits(bkw_backend backend);
    endfunction

    // Instruction starts of a wrong-path block, last first
    function void block_points(bkw_backend_block block, ref point_t points[$]);
      point_t found[$];
      vaddr_t pc = block.fetch.start_pc;
      while (pc[VaW-1:5] == block.fetch.start_pc[VaW-1:5] && pc[4:1] <= block.end_off) begin
        point_t point;
        point.block = block;
        point.off = pc[4:1];
        if (image.has(pc)) begin
          point.insn = image.insn[pc];
        end else begin
          point.insn = '0;
          point.insn.rvc = image.outside_rvc;
        end
        if (!block.truncated || point.off < block.end_off) found.push_front(point);
        pc = after_insn(pc, point.insn.rvc);
      end
      foreach (found[k]) points.push_back(found[k]);
    endfunction

    // A wrong-path resolve that the back end already holds for the instruction is turned into
    // the redirect, because a second one at the same offset would arrive after the truncation.
    function bkw_resolve_item point_item(bkw_backend backend, point_t point);
      vaddr_t target = wrong_target(point.block);
      br_type_e br_type = point.insn.br_type;
      foreach (backend.pending[k]) begin
        bkw_resolve_item item = backend.pending[k];
        if (item.block != point.block || item.resolve.off != point.off) continue;
        if (item.sent || item.cancelled) continue;
        item.resolve.br_type = br_type;
        item.resolve.rvc = point.insn.rvc;
        item.resolve.taken = br_type != BR_NONE;
        item.resolve.target = target;
        item.resolve.mispredict = 1'b1;
        item.partner = null;
        return item;
      end
      return backend.add_item(point.block, point.off, br_type, point.insn.rvc,
                              br_type != BR_NONE, target, 1'b1, 1'b1);
    endfunction

    function void plan(bkw_backend backend);
      point_t points[$];
      int due = backend.cycle;
      int used = 0;
      for (int k = backend.blocks.size() - 1; k >= 0; k--)
      if (backend.blocks[k].order > held.block.order) block_points(backend.blocks[k], points);

      // Wrong-path redirects, youngest first, then the true one
      while (used < points.size() && used < redirects_wanted - 1) begin
        bkw_resolve_item item = point_item(backend, points[used]);
        item.due = due;
        planned.push_back(item);
        used++;
        burst_wrong++;
        if (used < points.size() && used < redirects_wanted - 1 &&
            $urandom_range(99, 0) < pair_pct) begin
          bkw_resolve_item older = point_item(backend, points[used]);
          older.due = due;
          older.partner = item;
          item.partner = older;
          planned.push_back(older);
          used++;
          burst_wrong++;
          burst_pairs++;
        end
        due += next_gap();
      end
      held.due = due;
      planned.push_back(held);
      burst_true++;
      bursts[shape_now]++;
      release_commits(backend);
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bkw_resolve_item keep[$];
      watch.step(seen);
      if (!seen.rst_n) begin
        held = null;
        planned.delete();
        decided_order = -1;
        return;
      end

      // The rest of the burst waits for an overdue restart
      foreach (planned[k])
      if (!planned[k].sent && !planned[k].cancelled) keep.push_back(planned[k]);
      planned = keep;
      if (watch.overdue() && planned.size() != 0) begin
        foreach (planned[k]) if (planned[k].due >= backend.cycle) planned[k].due++;
        postponed++;
      end
      if (planned.size() != 0) return;

      // A new true mispredict
      if (held == null)
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          if (item.wrong || !item.resolve.mispredict || item.sent || item.cancelled) continue;
          if (item.block.order <= decided_order) continue;
          decided_order = item.block.order;
          if (!take_burst(item)) continue;
          held = item;
          held_at = watch.cycle;
          choose_burst();
          hold_commits(backend);
          break;
        end
      if (held == null) return;
      if (held.sent || held.cancelled) begin
        held = null;
        return;
      end

      // Burst once enough wrong-path blocks have been fetched
      begin
        int younger = 0;
        foreach (backend.blocks[k]) if (backend.blocks[k].order > held.block.order) younger++;
        if (younger >= wrong_wanted || watch.cycle - held_at > hold_limit) begin
          plan(backend);
          held = null;
        end else begin
          held.due = backend.cycle + 2;
        end
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      watch.report();
      $display("METRIC burst_planned consecutive %0d alternate %0d mixed %0d",
               bursts[BURST_CONSECUTIVE], bursts[BURST_ALTERNATE], bursts[BURST_MIXED]);
      $display("METRIC burst_planned_redirects true %0d wrong %0d", burst_true, burst_wrong);
      $display("METRIC burst_pairs %0d", burst_pairs);
      $display("METRIC burst_postponed_cycles %0d", postponed);
      check(watch.consecutive_at_least(3) >= 50, $sformatf(
            "only %0d runs of three or more redirects in consecutive cycles",
            watch.consecutive_at_least(3)));
      check(watch.alternate_at_least(3) >= 50, $sformatf(
            "only %0d runs of three or more redirects in alternate cycles",
            watch.alternate_at_least(3)));
      check(burst_pairs >= 20, $sformatf("only %0d cycles with two mispredicts", burst_pairs));
    endfunction
  endclass

  // One toggle window, re-entered by its own conditional branch, with redirects in alternate
  // cycles. Commits of the entries before each true mispredict are held back and released when
  // its burst starts, so that training forms a BTB record for the loop's set in nearly every
  // cycle of the burst. Every restart goes to the loop, so S0's block reads the same bank.
  class bkw_test_alternate_redirects extends bkw_test_redirect_bursts;
    localparam int Alternate = 10;  // wrong-path redirects of a burst
    localparam int MinAlternate = 6;
    localparam int MinReached = 100;

    function new(string name);
      super.new(name);
      traps = 0;
      hold_limit = 40;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      image = generator.image;
      image.base = base;
      generator.cursor = {base[VaW-1:5], 5'b0};
      image.boot_addr = toggle_window(generator, 8, 24, 1'b1);
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 2;
      backend.commit_delay_min = 8;
      backend.commit_delay_max = 2;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 0;
      backend.wrong_mispredict_pct = 0;
    endfunction

    virtual function bit take_burst(bkw_resolve_item item);
      return 1'b1;
    endfunction

    virtual function void choose_burst();
      shape_now = BURST_ALTERNATE;
      wrong_wanted = 3;
      redirects_wanted = Alternate + 1;
      pair_pct = 0;
    endfunction

    virtual function vaddr_t wrong_target(bkw_backend_block block);
      return image.boot_addr;
    endfunction

    virtual function void hold_commits(bkw_backend backend);
      foreach (backend.blocks[k])
      if (backend.blocks[k].correct && backend.blocks[k].order < held.block.order)
        backend.blocks[k].ready_at = backend.cycle + 1000;
    endfunction

    virtual function void release_commits(bkw_backend backend);
      foreach (backend.blocks[k])
      if (backend.blocks[k].correct && backend.blocks[k].order < held.block.order)
        backend.blocks[k].ready_at = backend.cycle;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      longint reached = watch.alternate_at_least(MinAlternate);
      watch.report();
      $display("METRIC burst_planned alternate %0d", bursts[BURST_ALTERNATE]);
      $display("METRIC burst_postponed_cycles %0d", postponed);
      $display("METRIC alternate_reached %0d", reached);
      check(reached >= MinReached, $sformatf(
            "only %0d runs of %0d or more redirects in alternate cycles, %0d needed", reached,
            MinAlternate, MinReached));
    endfunction
  endclass

  // Random programs with more and longer toggle windows, and bursts whose redirects come 3 to
  // 12 cycles apart. The back end makes no wrong-path mispredicts of its own, so the gaps within
  // a burst come from the plan. Commits go as fast as the ports take them, except that the
  // newest run of entries in one toggle window waits, and a mispredict that ends a long run
  // holds their commits until its burst starts. The burst starts a few cycles after the
  // release, so that training forms a BTB record of the loop's set in most cycles of it, and
  // its wrong-path redirects go back to the loop, so that S0 reads the bank of these records.
  class bkw_test_spaced_redirects_random extends bkw_test_redirect_bursts;
    localparam int MinGap = 3;
    localparam int MaxGap = 12;
    localparam int MinBacklog = 12;  // uncommitted loop entries before a held mispredict
    localparam int MaxBacklog = 40;  // leaves the FTQ room for the wrong path
    localparam int MaxLead = 6;  // cycles from the release of the commits to the first redirect
    localparam int MinSpaced = 50;
    localparam int LateLimit = 54;  // longest restart delay, prediction note, Update engine

    bkw_backend      back_end;
    vaddr_t          loop_top;
    bkw_resolve_item last_item;  // the true mispredict of the running burst
    longint          skipped = 0;  // true mispredicts after too short a run
    longint          slipped = 0;  // cycles by which the rest of a burst waited for a late send
    longint          burst_cycles = 0;  // from the release up to the true redirect
    longint          burst_trains = 0;

    function new(string name);
      super.new(name);
      hold_limit = 40;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t boot;
      image = generator.image;
      image.base = base;
      generator.cursor = base;
      generator.rvc_pct = 50;
      generator.handler();
      for (int k = 0; k < 3; k++)
      generator.functions.push_back(generator.function_body(1, generator.rng.range(1, 3)));
      generator.skip_gap();
      boot = generator.cursor;
      image.boot_addr = boot;
      generator.plains(2);
      for (int k = 0; k < 6; k++) begin
        generator.statements(generator.max_nest, generator.rng.range(1, 3));
        void'(toggle_window(generator, 16, 40, 1'b0));
      end
      void'(generator.emit(BR_JUMP, generator.pick_rvc(), boot));
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      back_end = backend;
      fetch.ready_pct = 100;
      backend.latency_max = 4;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 0;
      backend.same_cycle_commit_pct = 100;
      backend.two_commit_pct = 100;
      backend.wrong_resolve_pct = 40;
      backend.wrong_mispredict_pct = 0;
    endfunction

    function vaddr_t window_loop(bkw_backend_block block);
      foreach (image.loop_tops[k])
      if (image.loop_tops[k][VaW-1:5] == block.fetch.start_pc[VaW-1:5]) return image.loop_tops[k];
      return '0;
    endfunction

    virtual function bit take_burst(bkw_resolve_item item);
      int older = 0;
      if (window_loop(item.block) == '0) return 0;
      foreach (back_end.blocks[k])
      if (back_end.blocks[k].correct && back_end.blocks[k].order < item.block.order &&
          window_loop(back_end.blocks[k]) == window_loop(item.block))
        older++;
      if (older < MinBacklog) skipped++;
      return older >= MinBacklog;
    endfunction

    virtual function void choose_burst();
      shape_now = BURST_MIXED;
      wrong_wanted = $urandom_range(4, 2);
      redirects_wanted = $urandom_range(6, 3);
    endfunction

    virtual function int next_gap();
      return $urandom_range(MaxGap, MinGap);
    endfunction

    virtual function vaddr_t wrong_target(bkw_backend_block block);
      return loop_top;
    endfunction

    virtual function void hold_commits(bkw_backend backend);
      foreach (backend.blocks[k])
      if (backend.blocks[k].correct && backend.blocks[k].order < held.block.order)
        backend.blocks[k].ready_at = backend.cycle + 1000;
      loop_top = window_loop(held.block);
    endfunction

    // The plan is complete here, so the whole burst moves back by the lead
    virtual function void release_commits(bkw_backend backend);
      int lead = $urandom_range(MaxLead, 0);
      foreach (backend.blocks[k])
      if (backend.blocks[k].correct && backend.blocks[k].order < held.block.order)
        backend.blocks[k].ready_at = backend.cycle;
      foreach (planned[k]) planned[k].due += lead;
      last_item = held;
    endfunction

    // Newest run of entries in one toggle window, oldest commits first
    function void gather(bkw_backend backend);
      vaddr_t window = '0;
      bit     open = 1;
      int     run = 0;
      for (int k = backend.blocks.size() - 1; k >= 0; k--) begin
        bkw_backend_block block = backend.blocks[k];
        if (!block.correct) continue;
        if (run == 0 && open) window = window_loop(block);
        if (open && window != '0 && window_loop(block) == window && run < MaxBacklog) begin
          run++;
          block.ready_at = backend.cycle + 1000;
        end else begin
          open = 0;
          if (block.ready_at > backend.cycle + 500) block.ready_at = backend.cycle;
        end
      end
    endfunction

    // A redirect can be sent after its due cycle when other resolves take both ports, so the
    // rest of the burst moves back to keep every gap at MinGap or more.
    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      int floor = -1;
      int first = -1;
      if (seen.rst_n && held == null && planned.size() == 0) gather(backend);
      if (!seen.rst_n) last_item = null;
      if (last_item != null) begin
        burst_cycles++;
        if (seen.train_valid && seen.train_ready) burst_trains++;
        if (last_item.sent || last_item.cancelled) last_item = null;
      end
      foreach (backend.sent[k])
      if (backend.sent[k].resolve.mispredict) floor = backend.cycle - 1 + MinGap;
      foreach (planned[k])
      if (!planned[k].sent && !planned[k].cancelled && (first < 0 || planned[k].due < first))
        first = planned[k].due;
      if (floor >= 0 && first >= 0 && first < floor) begin
        foreach (planned[k]) planned[k].due += floor - first;
        slipped += floor - first;
      end
      super.observe_cycle(seen, backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      longint spaced;
      watch.report();
      spaced = watch.spaced_at_least(3);
      $display("METRIC burst_planned spaced %0d", bursts[BURST_MIXED]);
      $display("METRIC burst_planned_redirects true %0d wrong %0d", burst_true, burst_wrong);
      $display("METRIC burst_skipped_short_runs %0d", skipped);
      $display("METRIC burst_pairs %0d", burst_pairs);
      $display("METRIC burst_postponed_cycles %0d slipped %0d", postponed, slipped);
      $display("METRIC burst_planned_cycles %0d with_training %0d", burst_cycles, burst_trains);
      check(spaced >= MinSpaced, $sformatf(
            "only %0d bursts of three or more redirects at least %0d cycles apart, %0d needed",
            spaced, MinGap, MinSpaced));
      check(watch.worst <= LateLimit, $sformatf(
            "a restart came %0d cycles late, more than %0d", watch.worst, LateLimit));
      check(watch.late_early == 0, $sformatf(
            "%0d late restarts followed fewer than two redirects of their burst",
            watch.late_early));
    endfunction
  endclass

  function automatic bkw_test create_burst_test(string name);
    bkw_test test;
    case (name)
      "redirect_bursts": test = bkw_test_redirect_bursts::new(name);
      "alternate_redirects": test = bkw_test_alternate_redirects::new(name);
      "spaced_bursts": test = bkw_test_spaced_redirects_random::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
