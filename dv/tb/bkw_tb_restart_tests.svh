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

    function void follow_records(bkw_sample_t seen);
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
          records.push_back('{formed: accepts[found].cycle, landed: cycle, set: seen.btb_wr.set});
          repeat (found + 1) void'(accepts.pop_front());
        end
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

  function automatic bkw_test create_restart_test(string name);
    bkw_test test;
    case (name)
      "restart_burst": test = bkw_test_restart_burst::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
