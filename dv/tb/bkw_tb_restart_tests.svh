  // RESTART AFTER A REDIRECT BURST
  // A loop over windows of one main-BTB set, whose long targets keep the set's long ways
  // changing, so that committed blocks form BTB records of the set while S0 reads its bank.
  // Each architectural mispredict is held until two wrong-path blocks have been fetched, and
  // then comes last in three consecutive redirect cycles.
  localparam int RestartRingWindows = 8;

  class bkw_restart_burst;
    int                 first;  // cycle of the first redirect
    int                 last;  // cycle of the held branch's redirect
    vaddr_t             target[3];  // redirect targets in burst order
    ftq_idx_t           idx;  // entry of the restart block
    logic [BtbSetW-1:0] set;  // set of the restart block
    string              stimulus;

    bit                 shaped = 1;  // the three redirects came as planned
    bit                 interrupted = 0;
    int                 fired = -1;
    int                 written = -1;
    int                 offered = -1;
    int                 late_stalls = 0;
    int                 forced_writes = 0;
    string              stalls_seen = "";
  endclass

  typedef struct {
    int                 cycle;
    logic [BtbSetW-1:0] set;
    logic [BtbTagW-1:0] tag;
    off_t               start_off;
    off_t               end_off;
  } restart_accept_t;

  typedef struct {
    int                 formed;
    int                 landed;
    logic [BtbSetW-1:0] set;
  } restart_record_t;

  class bkw_test_restart_burst extends bkw_test;
    localparam int HoldLimit = 40;
    localparam int RecentLimit = 12;
    localparam int MinBursts = 300;
    localparam int MinPending = 250;
    localparam int Settle = 12;
    localparam int GiveUp = 60;
    localparam int ReportLimit = 8;

    vaddr_t ring[RestartRingWindows];
    logic [BtbSetW-1:0] ring_set;
    int cycle = -1;

    // held mispredict
    bkw_resolve_item held;
    bkw_resolve_item released;
    int held_at = 0;

    // BTB records
    restart_accept_t accepts[$];
    restart_record_t records[$];

    bkw_restart_burst active[$];

    // counts
    longint planned = 0;
    longint singles = 0;  // held mispredicts sent alone at the hold limit
    longint bursts = 0;
    longint unshaped = 0;
    longint interruptions = 0;
    longint pending_bursts = 0;  // records of the restart's set pending at the first redirect
    longint pending_records = 0;
    longint late = 0;
    int     worst_late = 0;
    longint offer_late = 0;
    int     worst_offer_late = 0;
    longint late_table_stalls = 0;
    longint forced_writes = 0;
    longint unmatched_writes = 0;
    int     reported = 0;
    string  worst_text = "";

    function new(string name);
      super.new(name);
      cycles = 20000;
    endfunction

    // The knobs are fixed because the simulators draw different random ones
    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 3;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 1;
      backend.same_cycle_commit_pct = 10;
      backend.two_commit_pct = 60;
      backend.wrong_resolve_pct = 0;
      backend.wrong_mispredict_pct = 0;
      backend.pair_mode = 0;
    endfunction

    // PROGRAM
    // Window k takes bits 24:15 from high and bits 14:5 from ring_set ^ high, so every window
    // has the set and a tag of its own. The high parts differ in their three low bits only,
    // which keeps the windows about 32 KiB apart, so no target fits a short way. The
    // conditional branch at halfword 0 and the jump at halfword 7 both replace way 2 of a
    // full set. The conditional branch is taken one time in five, so that most blocks run on
    // to the jump and hold the two branches that the youngest block of a burst needs.
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      logic [9:0] high_base = {base[24:18], 3'b000};
      ring_set = btb_set(base);
      generator.image.base = base;
      for (int k = 0; k < RestartRingWindows; k++) begin
        logic [9:0] high = high_base | 10'(k);
        ring[k] = {base[VaW-1:25], high, 10'(ring_set) ^ high, 5'b0};
      end

      foreach (ring[k]) begin
        bkw_behaviour bias = new();
        vaddr_t next = ring[(k+1)%RestartRingWindows];
        bias.kind = OUTCOME_BIAS;
        bias.percent = 20;
        generator.cursor = ring[k];
        void'(generator.emit(BR_COND, 1'b1, ring[(k+2)%RestartRingWindows],
                             generator.add_behaviour(bias)));
        while (generator.cursor[4:1] != 4'd7) void'(generator.emit(BR_NONE, 1'b1));
        void'(generator.emit(BR_JUMP, 1'b1, next));
      end
      generator.image.boot_addr = ring[0];
      return 1;
    endfunction

    // BURST PLAN
    function br_type_e branch_at(bkw_backend backend, bkw_backend_block block, off_t off);
      vaddr_t pc = slot_pc(block.fetch.start_pc, off);
      if (!backend.image.has(pc)) return BR_NONE;
      return backend.image.insn[pc].br_type;
    endfunction

    // Wrong-path redirects are taken at branches of the program, towards other ring windows
    function bkw_resolve_item redirect(bkw_backend backend, bkw_backend_block block, off_t off,
                                       vaddr_t target);
      return backend.add_item(block, off, branch_at(backend, block, off), 1'b1, 1'b1, target,
                              1'b1, 1'b1);
    endfunction

    // Lowest branch of the block below its end, or the end itself for none
    function off_t low_branch(bkw_backend backend, bkw_backend_block block);
      for (int off = int'(block.fetch.start_pc[4:1]); off < int'(block.fetch.end_off); off++)
      if (branch_at(backend, block, off_t'(off)) != BR_NONE) return off_t'(off);
      return block.fetch.end_off;
    endfunction

    function vaddr_t other_window(vaddr_t avoid, int step);
      int k = 0;
      foreach (ring[j]) if (ring[j][VaW-1:5] == avoid[VaW-1:5]) k = j;
      return ring[(k+step)%RestartRingWindows];
    endfunction

    // Strings are chosen by if, because the coverage simulator pads the arms of a conditional
    // operator to one width
    function string describe(bkw_resolve_item item, int at);
      string kind = "other";
      string outcome = "not taken";
      if (item.resolve.br_type == BR_COND) kind = "BR_COND";
      if (item.resolve.br_type == BR_JUMP) kind = "BR_JUMP";
      if (item.resolve.taken) outcome = "taken";
      return $sformatf("%0d: entry %0d offset %0d %s %s target %h", at, item.resolve.ftq_idx,
                       item.resolve.off, kind, outcome, item.resolve.target);
    endfunction

    // Every redirect target lies in the ring, so S0 reads the set's bank in each cycle of the
    // burst.
    function void plan(bkw_backend backend, bkw_backend_block middle, bkw_backend_block youngest,
                       off_t low);
      int at = backend.cycle;
      vaddr_t restart = held.resolve.target;
      bkw_resolve_item outer = redirect(backend, youngest, youngest.fetch.end_off,
                                        other_window(restart, 3));
      bkw_resolve_item inner = redirect(backend, middle, middle.fetch.end_off,
                                        other_window(restart, 5));
      bkw_resolve_item beside = redirect(backend, youngest, low, other_window(restart, 6));
      bkw_restart_burst burst = new();

      // Other resolves wait, so that the middle cycle carries the pair on both ports
      foreach (backend.pending[k])
      if (backend.pending[k] != outer && backend.pending[k] != inner &&
          backend.pending[k] != beside && backend.pending[k] != held &&
          backend.pending[k].due < at + 3)
        backend.pending[k].due = at + 3;
      outer.due = at;
      inner.due = at + 1;
      beside.due = at + 1;
      inner.partner = beside;
      beside.partner = inner;
      held.due = at + 2;

      burst.first = at;
      burst.last = at + 2;
      burst.target = '{outer.resolve.target, inner.resolve.target, restart};
      burst.idx = ftq_idx_t'((int'(held.resolve.ftq_idx) + 1) % FtqEntries);
      burst.set = btb_set(restart);
      burst.stimulus = $sformatf("%s | %s and %s | %s", describe(outer, at), describe(inner, at + 1),
                                 describe(beside, at + 1), describe(held, at + 2));
      active.push_back(burst);
      planned++;
    endfunction

    // A burst waits for a training acceptance in the ring's set in the last few cycles, whose
    // record is then likely to be queued when the burst starts.
    function bit training_recent();
      foreach (accepts[k]) if (accepts[k].set == ring_set && accepts[k].cycle >= cycle - 3) return 1;
      return 0;
    endfunction

    function void follow_hold(bkw_sample_t seen, bkw_backend backend);
      bkw_backend_block younger[$];
      int pick = -1;
      if (held == null && !seen.sweeping)
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          if (!item.wrong && item.resolve.mispredict && !item.cancelled && !item.sent &&
              item != released) begin
            held = item;
            held_at = cycle;
            break;
          end
        end
      if (held == null) return;
      if (held.sent || held.cancelled) begin
        held = null;
        return;
      end

      // The youngest block needs two branches for its two redirects
      foreach (backend.blocks[k])
      if (backend.blocks[k].order > held.block.order) younger.push_back(backend.blocks[k]);
      for (int k = 1; k < younger.size(); k++)
      if (branch_at(backend, younger[k-1], younger[k-1].fetch.end_off) != BR_NONE &&
          branch_at(backend, younger[k], younger[k].fetch.end_off) != BR_NONE &&
          low_branch(backend, younger[k]) != younger[k].fetch.end_off) begin
        pick = k;
        break;
      end

      if (pick > 0 && !seen.sweeping && (training_recent() || cycle - held_at > RecentLimit)) begin
        plan(backend, younger[pick-1], younger[pick], low_branch(backend, younger[pick]));
        released = held;
        held = null;
      end else if (cycle - held_at > HoldLimit || seen.sweeping) begin
        held.due = backend.cycle;
        released = held;
        held = null;
        singles++;
      end else begin
        held.due = backend.cycle + 2;
      end
    endfunction

    // RECORDS
    // Writes of one table land in record order, so a write belongs to the oldest training
    // acceptance from two to eight cycles before it whose block has the written set and tag
    // and spans the written offsets. Every older acceptance formed no BTB record.
    function bit could_write(restart_accept_t accept, bkw_btb_wr_t write);
      if (accept.cycle > cycle - 2 || accept.set != write.set) return 0;
      for (int w = 0; w < BKW_CFG.btb_ways; w++)
      if (write.way_en[w] && (write.entry[w].tag != accept.tag ||
                              write.entry[w].off < accept.start_off ||
                              write.entry[w].off > accept.end_off))
        return 0;
      return 1;
    endfunction

    // Formation cycle of a landed BTB write, or -1 where no acceptance matches it. The matched
    // acceptance and every older one leave the list.
    function int match_btb_write(bkw_btb_wr_t write);
      int found = -1;
      int formed;
      foreach (accepts[k])
      if (could_write(accepts[k], write)) begin
        found = k;
        break;
      end
      if (found < 0) begin
        unmatched_writes++;
        return -1;
      end
      formed = accepts[found].cycle;
      repeat (found + 1) void'(accepts.pop_front());
      return formed;
    endfunction

    function void follow_records(bkw_sample_t seen);
      if (seen.btb_wr.valid) begin
        int formed = match_btb_write(seen.btb_wr);
        if (formed >= 0) records.push_back('{formed: formed, landed: cycle, set: seen.btb_wr.set});
      end
      while (accepts.size() != 0 && accepts[0].cycle < cycle - 8) void'(accepts.pop_front());
      while (records.size() > 64) void'(records.pop_front());

      if (seen.train_valid && seen.train_ready && !seen.train_entry.meta.btb.swept)
        accepts.push_back('{cycle: cycle, set: btb_set(seen.train_entry.block.start_pc),
                           tag: btb_tag(seen.train_entry.block.start_pc),
                           start_off: seen.train_entry.block.start_pc[4:1],
                           end_off: seen.train_entry.block.end_off});
    endfunction

    // Formed before the first redirect and not landed by then
    function int pending_at(bkw_restart_burst burst);
      int count = 0;
      foreach (records[k])
      if (records[k].set == burst.set && records[k].formed < burst.first &&
          records[k].landed >= burst.first)
        count++;
      return count;
    endfunction

    // BURST CHECKS
    // S0 reads a block two cycles before its FTQ write, and an entry written in cycle w is
    // offered from w+1. After a single redirect in cycle r the restart block is therefore read
    // in r+1, written in r+3 and offered in r+4. A forced write to a tagged table may hold the
    // block in S1, which moves its write and offer but not its read.
    function void follow_burst(bkw_restart_burst burst, bkw_sample_t seen, bkw_backend backend);
      int step = cycle - burst.first;
      if (step < 0) return;
      if (step <= 2) begin
        if (!seen.be_redirect.valid || seen.be_redirect.target != burst.target[step])
          burst.shaped = 0;
        if (step == 1 && (backend.sent.size() != 2 || !backend.sent[0].resolve.mispredict ||
                          !backend.sent[1].resolve.mispredict))
          burst.shaped = 0;
        return;
      end
      if (burst.offered < 0 && (seen.be_redirect.valid || seen.sweeping)) burst.interrupted = 1;

      // S0
      if (burst.fired < 0) begin
        if (seen.stall_early) begin
          burst.stalls_seen = {burst.stalls_seen, $sformatf(" %0d", cycle)};
          if (seen.btb_wr.valid && seen.btb_wr.set[0] == burst.set[0]) begin
            burst.forced_writes++;
            burst.stalls_seen = {burst.stalls_seen, $sformatf(" (btb_wr set %0d)",
                                                               seen.btb_wr.set)};
          end
        end
        if (seen.early_rd.valid) begin
          burst.fired = cycle;
          check(seen.early_rd.pc == burst.target[2], $sformatf(
                "first read after the burst at %0d is %h, not %h", burst.last, seen.early_rd.pc,
                burst.target[2]));
        end
        return;
      end

      // S1, S2 and the fetch port
      if (burst.written < 0) begin
        if (seen.ftq_wr.valid && seen.ftq_wr.idx == burst.idx) burst.written = cycle;
        else if (seen.stall_late) burst.late_stalls++;
      end
      if (burst.offered < 0 && seen.fetch_valid) begin
        burst.offered = cycle;
        check(seen.fetch.ftq_idx == burst.idx && seen.fetch.start_pc == burst.target[2],
              $sformatf("fetch port offers entry %0d at %h after the burst at %0d, not entry %0d at %h",
                        seen.fetch.ftq_idx, seen.fetch.start_pc, burst.last, burst.idx,
                        burst.target[2]));
      end
    endfunction

    function void judge(bkw_restart_burst burst);
      int pending = pending_at(burst);
      int read_expected = burst.last + 1;
      int offer_expected = burst.last + 4 + burst.late_stalls;
      bit read_ok = burst.fired == read_expected;
      bit offer_ok = burst.offered == offer_expected;
      if (!burst.shaped) begin
        unshaped++;
        return;
      end
      if (burst.interrupted) begin
        interruptions++;
        return;
      end

      bursts++;
      if (pending > 0) pending_bursts++;
      pending_records += longint'(pending);
      if (burst.late_stalls > 0) late_table_stalls++;
      forced_writes += longint'(burst.forced_writes);
      if (!read_ok) begin
        int lateness = burst.fired < 0 ? GiveUp : burst.fired - read_expected;
        late++;
        if (lateness > worst_late) worst_late = lateness;
      end
      if (!offer_ok) begin
        int lateness = burst.offered < 0 ? GiveUp : burst.offered - offer_expected;
        offer_late++;
        if (lateness > worst_offer_late) worst_offer_late = lateness;
      end
      check(read_ok, $sformatf("S0 fired the restart block of the burst at %0d in cycle %0d, not %0d",
                               burst.last, burst.fired, read_expected));
      check(offer_ok, $sformatf(
            "the fetch port offered the restart block of the burst at %0d in cycle %0d, not %0d",
            burst.last, burst.offered, offer_expected));

      if (!read_ok || !offer_ok) begin
        string stalls = burst.stalls_seen;
        string text;
        if (stalls == "") stalls = " no cycle";
        text = {
          $sformatf("RESTART BURST stimulus: %s\n", burst.stimulus),
          $sformatf("RESTART BURST records of set %0d pending at %0d: %0d\n", burst.set,
                    burst.first, pending),
          $sformatf("RESTART BURST expected: S0 fires %h in %0d, fetch offers entry %0d in %0d\n",
                    burst.target[2], read_expected, burst.idx, offer_expected),
          $sformatf("RESTART BURST seen: stall_early in%s, S0 fires in %0d, FTQ write in %0d, offer in %0d",
                    stalls, burst.fired, burst.written, burst.offered)
        };
        if (reported < ReportLimit) $display("%s", text);
        reported++;
        if (burst.fired - read_expected >= worst_late) worst_text = text;
      end
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      bkw_restart_burst keep[$];
      cycle = backend.cycle - 1;
      if (!seen.rst_n) return;
      follow_records(seen);

      foreach (active[k]) begin
        bkw_restart_burst burst = active[k];
        bit settled;
        follow_burst(burst, seen, backend);
        settled = burst.offered >= 0 || !burst.shaped || burst.interrupted;
        if ((cycle >= burst.last + Settle && settled) || cycle >= burst.last + GiveUp) judge(burst);
        else keep.push_back(burst);
      end
      active = keep;

      follow_hold(seen, backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC restart_bursts_planned %0d", planned);
      $display("METRIC restart_bursts %0d", bursts);
      $display("METRIC restart_bursts_unshaped %0d", unshaped);
      $display("METRIC restart_bursts_interrupted %0d", interruptions);
      $display("METRIC restart_bursts_pending %0d", pending_bursts);
      $display("METRIC restart_pending_records %0d", pending_records);
      $display("METRIC restart_single_redirects %0d", singles);
      $display("METRIC restart_late %0d", late);
      $display("METRIC restart_worst_late %0d", worst_late);
      $display("METRIC restart_offer_late %0d", offer_late);
      $display("METRIC restart_worst_offer_late %0d", worst_offer_late);
      $display("METRIC restart_late_table_stalls %0d", late_table_stalls);
      $display("METRIC restart_forced_writes %0d", forced_writes);
      $display("METRIC restart_unmatched_btb_writes %0d", unmatched_writes);
      if (worst_text != "") $display("latest burst with the worst lateness:\n%s", worst_text);
      check(bursts >= MinBursts, $sformatf("only %0d bursts, %0d needed", bursts, MinBursts));
      check(pending_bursts >= MinPending, $sformatf(
            "only %0d bursts had records of the restart's set pending, %0d needed",
            pending_bursts, MinPending));
      check(unshaped == 0, $sformatf("%0d bursts did not redirect as planned", unshaped));
      check(unmatched_writes == 0, $sformatf(
            "%0d BTB writes matched no training acceptance", unmatched_writes));
      check(late <= scoreboard.restores_late, $sformatf(
            "%0d late restarts after bursts, but the scoreboard counts %0d in all",
            late, scoreboard.restores_late));
    endfunction
  endclass

  // SPACED REDIRECTS
  // Groups of three back-end redirects three to seven cycles apart in a ring of windows of one
  // main-BTB set: two at branches of wrong-path blocks, back into the ring, and then the held
  // true mispredict. The restart after every redirect is measured and held to the update
  // engine's rule for early writes in restart cycles.
  localparam int SpacingMin = 3;
  localparam int SpacingMax = 7;

  typedef class bkw_spaced_group;

  class bkw_spaced_restart;
    int              redirect;  // cycle of the redirect
    vaddr_t          target;
    logic            btb_bank;
    logic            bim_bank;
    int              spacing;  // cycles since the redirect before it
    bkw_spaced_group group;
    int              place = 0;  // 1 to 3 within its group, 0 outside a group
    int              fired = -1;
    int              lateness = 0;
    bit              cut = 0;  // a redirect came before S0 fired
    bit              delay_ok = 1;
    bit              btb_held = 1;  // the first delay cycle has a BTB write in S0's bank
    string           delay_text = "";
  endclass

  class bkw_spaced_group;
    int                number;
    bkw_resolve_item   items[3];
    bkw_spaced_restart restarts[3];
    int                reached = 0;
    bit                shaped = 1;
    string             stimulus = "";
  endclass

  typedef struct {
    int                 cycle;
    logic [BimIdxW-1:0] row;
    off_t               start_off;
    off_t               end_off;
  } spaced_bim_accept_t;

  typedef struct {
    int   cycle;
    logic btb_bank;
    logic bim_bank;
  } spaced_restart_cycle_t;

  class bkw_test_spaced_redirects extends bkw_test_restart_burst;
    localparam int TakenPct = 5;
    localparam int HoldLimit = 12;
    localparam int Lead = 6;  // cycles of acceptances before the first redirect
    localparam int LeadLimit = 12;
    localparam int History = 600;
    localparam int LateLimit = 54;
    localparam int MinGroups = 300;
    localparam int MinLate = 20;

    bkw_spaced_group   group;  // group whose redirects are still to come
    bkw_spaced_restart pending;  // restart whose first read has not been seen
    int                last_redirect = -History;
    int                accept_run = 0;  // cycles in a row in which training took an entry

    // Formation cycles of the records that landed, with their bank
    spaced_bim_accept_t    bim_accepts[$];
    logic                  btb_formed[int];
    logic                  bim_formed[int];
    int                    btb_formed_now;
    int                    bim_formed_now;
    spaced_restart_cycle_t restart_cycles[$];

    // counts
    longint            groups_planned = 0;
    longint            groups_done = 0;
    longint            groups_unshaped = 0;
    longint            third_late = 0;  // first two restarts on time and the third late
    longint            restarts = 0;
    longint            restarts_cut = 0;
    longint            late_restarts = 0;
    longint            late_grouped = 0;
    longint            late_out_of_rule = 0;
    longint            late_by_spacing[SpacingMax+2];  // the last bucket holds other spacings
    longint            late_by_place[4];
    longint            delay_cycles = 0;
    longint            unmatched_bim = 0;
    int                worst = 0;

    function new(string name);
      super.new(name);
      cycles = 40000;
      foreach (late_by_spacing[k]) late_by_spacing[k] = 0;
      foreach (late_by_place[k]) late_by_place[k] = 0;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.latency_max = 32;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 0;
      backend.same_cycle_commit_pct = 100;
      backend.two_commit_pct = 100;
    endfunction

    // PROGRAM
    // Even windows hold a conditional branch at halfword 0 and a jump at halfword 7, which
    // replace way 2 of a full set, and odd windows hold them at halfwords 1 and 6, which replace
    // way 3. Both long ways keep changing, so nearly every trained entry writes the set. The two
    // windows after each ring window hold a jump back into the ring, so that a block that misses
    // its jump is followed by wrong-path blocks with branches.
    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      logic [9:0] high_base = {base[24:18], 3'b000};
      ring_set = btb_set(base);
      generator.image.base = base;
      for (int k = 0; k < RestartRingWindows; k++) begin
        logic [9:0] high = high_base | 10'(k);
        ring[k] = {base[VaW-1:25], high, 10'(ring_set) ^ high, 5'b0};
      end

      foreach (ring[k]) begin
        bkw_behaviour bias = new();
        int cond_off = k % 2;
        int jump_off = 7 - k % 2;
        bias.kind = OUTCOME_BIAS;
        bias.percent = TakenPct;
        generator.cursor = ring[k];
        while (int'(generator.cursor[4:1]) != cond_off) void'(generator.emit(BR_NONE, 1'b1));
        void'(generator.emit(BR_COND, 1'b1, ring[(k+2)%RestartRingWindows],
                             generator.add_behaviour(bias)));
        while (int'(generator.cursor[4:1]) != jump_off) void'(generator.emit(BR_NONE, 1'b1));
        void'(generator.emit(BR_JUMP, 1'b1, ring[(k+1)%RestartRingWindows]));

        generator.cursor = ring[k] + vaddr_t'(32);
        void'(generator.emit(BR_JUMP, 1'b1, ring[(k+3)%RestartRingWindows]));
        generator.cursor = ring[k] + vaddr_t'(64);
        void'(generator.emit(BR_JUMP, 1'b1, ring[(k+5)%RestartRingWindows]));
      end
      generator.image.boot_addr = ring[0];
      return 1;
    endfunction

    // RECORDS
    // Every write lands within eight cycles of its record, so older acceptances are dropped
    // before a write is matched. A bimodal write is matched like a BTB write, by its row and by
    // lanes that the accepted block spans. An acceptance of the same row that formed no bimodal
    // record can take the write of a later one, which then reads older than it is.
    function bit could_write_bim(spaced_bim_accept_t accept, bkw_bim_wr_t write);
      if (accept.cycle > cycle - 2 || accept.row != write.row) return 0;
      for (int lane = 0; lane < BimLanes; lane++)
      if (write.lane_en[lane] && (4 * lane + 3 < int'(accept.start_off) ||
                                  4 * lane > int'(accept.end_off)))
        return 0;
      return 1;
    endfunction

    function void follow_writes(bkw_sample_t seen);
      btb_formed_now = -1;
      bim_formed_now = -1;
      while (accepts.size() != 0 && accepts[0].cycle < cycle - 8) void'(accepts.pop_front());
      while (bim_accepts.size() != 0 && bim_accepts[0].cycle < cycle - 8)
        void'(bim_accepts.pop_front());

      if (seen.btb_wr.valid) begin
        btb_formed_now = match_btb_write(seen.btb_wr);
        if (btb_formed_now >= 0) btb_formed[btb_formed_now] = seen.btb_wr.set[0];
      end

      if (seen.bim_wr.valid) begin
        int found = -1;
        foreach (bim_accepts[k])
        if (could_write_bim(bim_accepts[k], seen.bim_wr)) begin
          found = k;
          break;
        end
        if (found < 0) begin
          unmatched_bim++;
        end else begin
          bim_formed_now = bim_accepts[found].cycle;
          bim_formed[bim_formed_now] = seen.bim_wr.row[0];
          repeat (found + 1) void'(bim_accepts.pop_front());
        end
      end

      if (seen.train_valid && seen.train_ready) begin
        vaddr_t start = seen.train_entry.block.start_pc;
        accept_run++;
        if (!seen.train_entry.meta.btb.swept)
          accepts.push_back('{cycle: cycle, set: btb_set(start), tag: btb_tag(start),
                             start_off: start[4:1], end_off: seen.train_entry.block.end_off});
        bim_accepts.push_back('{cycle: cycle, row: bim_row(start), start_off: start[4:1],
                               end_off: seen.train_entry.block.end_off});
      end else begin
        accept_run = 0;
      end

      if (btb_formed.exists(cycle - History)) btb_formed.delete(cycle - History);
      if (bim_formed.exists(cycle - History)) bim_formed.delete(cycle - History);
      while (restart_cycles.size() != 0 && restart_cycles[0].cycle < cycle - History)
        void'(restart_cycles.pop_front());
    endfunction

    function bit formed_in(bit btb, int at, logic bank);
      if (btb) return btb_formed.exists(at) && btb_formed[at] == bank;
      return bim_formed.exists(at) && bim_formed[at] == bank;
    endfunction

    // BACKLOG
    // The write that holds a late restart in its first cycle was formed eight cycles before.
    // Its backlog is the run of records of the same table and bank formed in consecutive cycles
    // up to that write. The test knows a record's formation cycle from the acceptance that its
    // landed write matched, so the run is unbroken back to the last cycle before it in which no
    // matched write of that table and bank was formed. Restarts after that cycle whose block
    // reads the same bank are counted.
    function int backlog_restarts(bkw_spaced_restart restart, output int gap);
      int   first = restart.redirect + 1;
      logic bank = restart.btb_held ? restart.btb_bank : restart.bim_bank;
      int   count = 0;
      gap = first - 8;
      while (gap > first - History && formed_in(restart.btb_held, gap, bank)) gap--;
      foreach (restart_cycles[k]) begin
        logic other_bank;
        if (restart.btb_held) other_bank = restart_cycles[k].btb_bank;
        else other_bank = restart_cycles[k].bim_bank;
        if (restart_cycles[k].cycle > gap && restart_cycles[k].cycle < first &&
            other_bank == bank)
          count++;
      end
      return count;
    endfunction

    // RESTARTS
    // In a cycle of the delay S0 must stall, and every early write in the bank of the restart
    // block must be at its bound of eight cycles.
    function void delay_cycle(bkw_spaced_restart restart, bkw_sample_t seen);
      bit    btb_in = seen.btb_wr.valid && seen.btb_wr.set[0] == restart.btb_bank;
      bit    bim_in = seen.bim_wr.valid && seen.bim_wr.row[0] == restart.bim_bank;
      string note = "";
      delay_cycles++;
      if (cycle == restart.redirect + 1) restart.btb_held = btb_in || !bim_in;
      if (!seen.stall_early) begin
        restart.delay_ok = 0;
        note = {note, " no stall"};
      end
      if (!btb_in && !bim_in) begin
        restart.delay_ok = 0;
        note = {note, " no write in the bank"};
      end
      if (btb_in) begin
        note = {note, $sformatf(" BTB set %0d formed in %0d", seen.btb_wr.set, btb_formed_now)};
        if (btb_formed_now != cycle - 8) restart.delay_ok = 0;
      end
      if (bim_in) begin
        note = {note, $sformatf(" bimodal row %0d formed in %0d", seen.bim_wr.row,
                                bim_formed_now)};
        if (bim_formed_now != cycle - 8) restart.delay_ok = 0;
      end
      restart.delay_text = {restart.delay_text, $sformatf("\n  %0d:%s", cycle, note)};
    endfunction

    function void judge(bkw_spaced_restart restart);
      int    gap = 0;
      int    earlier = 0;
      int    bucket = restart.spacing;
      bit    shaped = restart.group != null && restart.group.shaped;
      string where = "outside a group";
      if (restart.group != null)
        where = $sformatf("redirect %0d of group %0d", restart.place, restart.group.number);
      if (restart.cut) restarts_cut++;
      if (restart.place == 3 && shaped) groups_done++;
      if (restart.lateness == 0) return;

      if (bucket < SpacingMin || bucket > SpacingMax) bucket = SpacingMax + 1;
      late_restarts++;
      late_by_spacing[bucket]++;
      late_by_place[restart.place]++;
      if (restart.lateness > worst) worst = restart.lateness;
      if (shaped) late_grouped++;
      if (restart.place == 3 && shaped && restart.group.restarts[0].lateness == 0 &&
          restart.group.restarts[1].lateness == 0)
        third_late++;

      earlier = backlog_restarts(restart, gap);
      if (restart.cut || !restart.delay_ok || earlier < 2 || restart.lateness > LateLimit)
        late_out_of_rule++;
      check(!restart.cut, $sformatf(
            "the restart after the redirect at %0d (%s) was cut by a redirect %0d cycles late",
            restart.redirect, where, restart.lateness));
      check(restart.delay_ok, $sformatf(
            "the restart after the redirect at %0d (%s) is %0d cycles late, and not every cycle is stalled by a write at its bound in the bank of %h:%s",
            restart.redirect, where, restart.lateness, restart.target, restart.delay_text));
      check(earlier >= 2, $sformatf(
            "the restart after the redirect at %0d (%s) is %0d cycles late with %0d earlier restarts after cycle %0d, the last without a record of its bank",
            restart.redirect, where, restart.lateness, earlier, gap));
      check(restart.lateness <= LateLimit, $sformatf(
            "the restart after the redirect at %0d (%s) is %0d cycles late", restart.redirect,
            where, restart.lateness));
      if (late_restarts <= ReportLimit) begin
        string stimulus = "";
        if (restart.group != null) stimulus = {"\n  stimulus: ", restart.group.stimulus};
        $display("SPACED REDIRECTS late restart: %s at %0d to %h, spacing %0d, S0 fires in %0d, %0d earlier restarts after %0d%s%s",
                 where, restart.redirect, restart.target, restart.spacing, restart.fired, earlier,
                 gap, stimulus, restart.delay_text);
      end
    endfunction

    // A restart is the cycle after a redirect with no redirect in it. Its lateness is the
    // number of cycles from there to S0's first read.
    function void follow_restart(bkw_sample_t seen, bkw_backend backend);
      if (seen.sweeping) begin
        pending = null;
        return;
      end

      if (seen.be_redirect.valid) begin
        bkw_spaced_restart  restart = new();
        logic [BtbSetW-1:0] set = btb_set(seen.be_redirect.target);
        logic [BimIdxW-1:0] row = bim_row(seen.be_redirect.target);
        if (pending != null && cycle > pending.redirect + 1) begin
          pending.cut = 1;
          pending.lateness = cycle - pending.redirect - 1;
          judge(pending);
        end
        restart.redirect = cycle;
        restart.target = seen.be_redirect.target;
        restart.btb_bank = set[0];
        restart.bim_bank = row[0];
        restart.spacing = cycle - last_redirect;
        last_redirect = cycle;
        if (group != null) begin
          int place = -1;
          foreach (group.items[k]) if (backend.winner == group.items[k]) place = k;
          if (place != group.reached) begin
            group.shaped = 0;
            groups_unshaped++;
            group = null;
          end else begin
            restart.group = group;
            restart.place = place + 1;
            group.restarts[place] = restart;
            group.reached++;
            if (group.reached == 3) group = null;
          end
        end
        pending = restart;
        return;
      end

      if (pending == null) return;
      if (cycle == pending.redirect + 1) begin
        restart_cycles.push_back('{cycle: cycle, btb_bank: pending.btb_bank,
                                   bim_bank: pending.bim_bank});
        restarts++;
      end
      if (seen.early_rd.valid) begin
        check(seen.early_rd.pc == pending.target, $sformatf(
              "first read after the redirect at %0d is %h, not %h", pending.redirect,
              seen.early_rd.pc, pending.target));
        pending.fired = cycle;
        pending.lateness = cycle - pending.redirect - 1;
        judge(pending);
        pending = null;
        return;
      end
      delay_cycle(pending, seen);
      if (cycle > pending.redirect + 1 + LateLimit) begin
        pending.lateness = cycle - pending.redirect;
        judge(pending);
        pending = null;
      end
    endfunction

    // GROUPS
    // A redirect of the group waits while a restart is overdue, so that every late restart is
    // measured to its end. In the cycle of a redirect the other resolves wait one cycle, which
    // keeps both ports free for it.
    function void follow_group(bkw_backend backend);
      bit due_now = 0;
      if (group == null) return;
      foreach (group.items[k])
      if (group.items[k].cancelled) begin
        group.shaped = 0;
        groups_unshaped++;
        group = null;
        return;
      end
      foreach (group.items[k])
      if (!group.items[k].sent && group.items[k].due <= backend.cycle) due_now = 1;
      if (!due_now) return;

      if (pending != null && cycle > pending.redirect) begin
        foreach (group.items[k]) if (!group.items[k].sent) group.items[k].due++;
        return;
      end
      foreach (backend.pending[k]) begin
        bkw_resolve_item item = backend.pending[k];
        bit mine = 0;
        foreach (group.items[j]) if (item == group.items[j]) mine = 1;
        if (!mine && !item.sent && item.due <= backend.cycle) item.due = backend.cycle + 1;
      end
    endfunction

    function off_t redirect_offset(bkw_backend backend, bkw_backend_block block);
      if (branch_at(backend, block, block.fetch.end_off) != BR_NONE) return block.fetch.end_off;
      return low_branch(backend, block);
    endfunction

    function vaddr_t any_window();
      return ring[$urandom_range(RestartRingWindows - 1, 0)];
    endfunction

    function void plan_group(bkw_backend backend, bkw_backend_block middle,
                             bkw_backend_block youngest);
      int at = backend.cycle;
      int first_gap = $urandom_range(SpacingMax, SpacingMin);
      int second_gap = $urandom_range(SpacingMax, SpacingMin);
      bkw_resolve_item outer = redirect(backend, youngest, redirect_offset(backend, youngest),
                                        any_window());
      bkw_resolve_item inner = redirect(backend, middle, redirect_offset(backend, middle),
                                        any_window());
      group = new();
      group.number = int'(groups_planned);
      group.items = '{outer, inner, held};
      outer.due = at;
      inner.due = at + first_gap;
      held.due = at + first_gap + second_gap;
      group.stimulus = $sformatf("%s | %s | %s", describe(outer, at),
                                 describe(inner, at + first_gap),
                                 describe(held, at + first_gap + second_gap));
      groups_planned++;
    endfunction

    // The resolves before a held mispredict are sent at once, oldest first, so that their
    // entries commit in order and training takes one in every cycle while the group runs.
    function void resolve_older(bkw_backend backend);
      bkw_resolve_item older[$];
      foreach (backend.pending[k]) begin
        bkw_resolve_item item = backend.pending[k];
        if (!item.wrong && !item.sent && !item.cancelled && item != held &&
            item.block.order <= held.block.order)
          older.push_back(item);
      end
      older.sort(item) with (item.block.order * 16 + longint'(item.resolve.off));
      foreach (older[k]) older[k].due = backend.cycle + k / 2;
    endfunction

    // A true mispredict is held until two wrong-path blocks with a branch have been fetched and
    // training has taken an entry in each of the last six cycles, so that the write of an entry
    // taken six cycles before the first restart is due in it.
    function void start_group(bkw_sample_t seen, bkw_backend backend);
      bkw_backend_block chosen[$];
      if (group != null) return;
      if (held == null && !seen.sweeping)
        foreach (backend.pending[k]) begin
          bkw_resolve_item item = backend.pending[k];
          if (!item.wrong && item.resolve.mispredict && !item.cancelled && !item.sent &&
              item != released) begin
            held = item;
            held_at = cycle;
            resolve_older(backend);
            break;
          end
        end
      if (held == null) return;
      if (held.sent || held.cancelled) begin
        held = null;
        return;
      end

      foreach (backend.blocks[k]) begin
        bkw_backend_block block = backend.blocks[k];
        if (block.order > held.block.order &&
            branch_at(backend, block, redirect_offset(backend, block)) != BR_NONE)
          chosen.push_back(block);
      end

      if (chosen.size() >= 2 && !seen.sweeping &&
          (accept_run >= Lead || cycle - held_at > LeadLimit)) begin
        plan_group(backend, chosen[chosen.size()-2], chosen[chosen.size()-1]);
        released = held;
        held = null;
      end else if (cycle - held_at > HoldLimit || seen.sweeping) begin
        held.due = backend.cycle;
        released = held;
        held = null;
        singles++;
      end else begin
        held.due = backend.cycle + 2;
      end
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      cycle = backend.cycle - 1;
      if (!seen.rst_n) return;
      follow_writes(seen);
      follow_restart(seen, backend);
      follow_group(backend);
      start_group(seen, backend);
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC spaced_groups_planned %0d", groups_planned);
      $display("METRIC spaced_groups %0d", groups_done);
      $display("METRIC spaced_groups_unshaped %0d", groups_unshaped);
      $display("METRIC spaced_groups_third_late %0d", third_late);
      $display("METRIC spaced_single_redirects %0d", singles);
      $display("METRIC spaced_restarts %0d", restarts);
      $display("METRIC spaced_restarts_cut %0d", restarts_cut);
      $display("METRIC spaced_late_restarts %0d", late_restarts);
      $display("METRIC spaced_late_in_groups %0d", late_grouped);
      $display("METRIC spaced_late_out_of_rule %0d", late_out_of_rule);
      $display("METRIC spaced_worst_lateness %0d", worst);
      for (int k = SpacingMin; k <= SpacingMax; k++)
      $display("METRIC spaced_late_by_spacing %0d %0d", k, late_by_spacing[k]);
      $display("METRIC spaced_late_by_spacing other %0d", late_by_spacing[SpacingMax+1]);
      $display("METRIC spaced_late_by_place none %0d", late_by_place[0]);
      for (int k = 1; k <= 3; k++)
      $display("METRIC spaced_late_by_place %0d %0d", k, late_by_place[k]);
      $display("METRIC spaced_delay_cycles %0d", delay_cycles);
      $display("METRIC spaced_unmatched_btb_writes %0d", unmatched_writes);
      $display("METRIC spaced_unmatched_bim_writes %0d", unmatched_bim);
      check(groups_done >= MinGroups, $sformatf("only %0d groups, %0d needed", groups_done,
                                                MinGroups));
      check(groups_unshaped == 0, $sformatf("%0d groups did not redirect as planned",
                                            groups_unshaped));
      check(late_grouped >= MinLate, $sformatf(
            "only %0d late restarts in groups, %0d needed", late_grouped, MinLate));
      check(third_late >= 1, "no group had its first two restarts on time and the third late");
      check(unmatched_writes == 0, $sformatf(
            "%0d BTB writes matched no training acceptance", unmatched_writes));
    endfunction
  endclass

  function automatic bkw_test create_restart_test(string name);
    bkw_test test;
    case (name)
      "restart_burst": test = bkw_test_restart_burst::new(name);
      "spaced_redirects": test = bkw_test_spaced_redirects::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
