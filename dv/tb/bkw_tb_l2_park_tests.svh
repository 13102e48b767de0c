  // L2 PARK TESTS
  // PARK AT A VICTIM'S BOUND
  // Three copies, each an entry window and a run of windows that jump to the next one, the
  // last one jumping to the next copy's entry. The entry windows share one BTB set and hold a
  // jump at one offset that fits a long way only, so two of them take turns in one way and each
  // lap gives two victims, a run apart, into an empty queue. Every window falls into one L2
  // bank and a lap fits the micro-BTB, so S0 reads that bank in nearly every cycle, and each
  // victim step waits for its third due cycle and the write lands exactly at the bound.
  // When S0 has read the head victim's bank in each of the last three cycles and the victim
  // reaches its bound four cycles on, the power request rises in the next cycle, and the L2
  // group parks from the bound cycle itself.
  class bkw_test_l2_park_victim_bound extends bkw_test_l2;
    localparam int ParkDelay = 3;  // first cycle of the request to the first parked cycle
    int run_windows = 8;
    int next_try = 0;
    int trials = 0;
    int parks = 0;
    int hits = 0;  // parks in the bound cycle of an unwritten head victim
    int hits_empty = 0;  // of them, victims taken into an empty queue
    int written_early = 0;  // planned parks that found the head already written
    int written_at_bound = 0;  // head victims written in their bound cycle
    int request_seen = -1;  // first cycle of the present request
    bit parked_before = 0;
    bit request_before = 0;
    bit ack_before = 0;
    bit quiet = 0;  // from a hit until the next victim is offered
    logic [2:0] bank_seen[$];  // valid and L2 bank of S0's block in the last three cycles

    // Head of the queue before the watch took this cycle
    bit queued_before = 0;
    l2_queued_t head_before;

    function new(string name);
      super.new(name);
      copies = 3;
      cycles = 30000;
    endfunction

    // Even windows step the set by four, odd ones also flip set bit 0 and tag bit 2, which
    // changes the BTB bank and keeps the L2 bank
    function vaddr_t run_window(vaddr_t start, int window);
      vaddr_t pc = start + vaddr_t'(window / 2) * vaddr_t'(39'h80);
      if (window % 2) pc = (pc ^ vaddr_t'(39'h2_0000)) + vaddr_t'(39'h20);
      return pc;
    endfunction

    virtual function bit build_program(bkw_program_generator generator, vaddr_t base);
      vaddr_t ends[$];
      generator.image.base = base;
      for (int k = 0; k < copies; k++) begin
        vaddr_t entry = copy_base(base, k) + vaddr_t'(39'h100);
        vaddr_t start = entry + vaddr_t'(k + 1) * vaddr_t'(39'h2000);
        entries.push_back(entry);
        generator.cursor = entry;
        generator.fill_to(1);
        void'(generator.emit(BR_JUMP, 1'b0, start));
        generator.fill_to(15);
        for (int window = 0; window < run_windows - 1; window++) begin
          generator.cursor = run_window(start, window);
          generator.fill_to(4);
          void'(generator.emit(BR_JUMP, 1'b0, run_window(start, window + 1)));
          generator.fill_to(15);
        end
        ends.push_back(run_window(start, run_windows - 1));
      end
      foreach (ends[k]) begin
        generator.cursor = ends[k];
        generator.fill_to(4);
        void'(generator.emit(BR_IND, 1'b0, '0, one_target(generator, entries[(k+1)%copies])));
        generator.fill_to(15);
      end
      generator.image.boot_addr = entries[0];
      return 1;
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      fetch.ready_pct = 100;
      backend.latency_max = 2;
      backend.commit_delay_min = 0;
      backend.commit_delay_max = 0;
      backend.two_commit_pct = 100;
      backend.wrong_mispredict_pct = 0;
    endfunction

    virtual function void observe_cycle(bkw_sample_t seen, bkw_backend backend);
      queued_before = watch.queue.size() > 0;
      if (queued_before) head_before = watch.queue[0];
      super.observe_cycle(seen, backend);
    endfunction

    function bit unit_idle(bkw_sample_t seen);
      return !env.pwr.busy() && !env.maint.busy() && seen.maint_ready && !seen.pwr_req &&
          !seen.pwr_ack && seen.sweep.active == '0 && seen.sweep.off == '0;
    endfunction

    function bit bank_busy(l2_set_t set);
      if (bank_seen.size() < 3) return 0;
      foreach (bank_seen[k]) if (bank_seen[k] != {1'b1, set[1:0]}) return 0;
      return 1;
    endfunction

    virtual function void observe_l2(bkw_sample_t seen, bkw_backend backend);
      int now = watch.cycle;
      bit parked = seen.sweep.off[GRP_L2];
      super.observe_l2(seen, backend);

      if (seen.pwr_req && !request_before) request_seen = now;
      if (!seen.pwr_ack && ack_before) next_try = now + $urandom_range(200, 0);
      request_before = seen.pwr_req;
      ack_before = seen.pwr_ack;

      if (seen.l2_wr.valid && queued_before && l2_victim_deadline(head_before) == now)
        written_at_bound++;

      // First parked cycle
      if (parked && !parked_before) begin
        parks++;
        check(now == request_seen + ParkDelay, $sformatf(
              "L2 parked in cycle %0d, %0d cycles after the request rose", now, now - request_seen));
        check(!seen.l2_wr.valid, "L2 victim written in the first parked cycle");
        if (queued_before && l2_victim_deadline(head_before) == now) begin
          hits++;
          if (head_before.ahead == 0) hits_empty++;
          quiet = 1;
        end else begin
          written_early++;
        end
      end
      parked_before = parked;

      // The park cleared the queue, so nothing is written before a new victim
      if (seen.l2_vic.valid != '0) quiet = 0;
      if (quiet)
        check(!seen.l2_wr.valid, $sformatf(
              "L2 write of set %0d offset %0d after a park cleared the queue", seen.l2_wr.set,
              seen.l2_wr.entry.off));

      // Every victim still queued at the end of an open cycle is written by its bound
      foreach (watch.queue[k])
      check(l2_victim_deadline(watch.queue[k]) != now, $sformatf(
            "victim of set %0d offset %0d taken in cycle %0d with %0d ahead not written by cycle %0d",
            watch.queue[k].set, watch.queue[k].entry.off, watch.queue[k].cycle,
            watch.queue[k].ahead, now));

      // L2 bank of S0's block, read or given up to a victim step
      if (seen.early_rd.valid && (seen.l2_rd.valid || seen.l2_rd.yield)) begin
        l2_set_t set = l2_home_set(btb_set(seen.early_rd.pc), btb_tag(seen.early_rd.pc));
        bank_seen.push_back({1'b1, set[1:0]});
      end else begin
        bank_seen.push_back(3'b000);
      end
      if (bank_seen.size() > 3) void'(bank_seen.pop_front());

      // Request in the next cycle when the head reaches its bound in the first parked cycle
      if (now < next_try || now >= cycles || !unit_idle(seen) || watch.queue.size() == 0) return;
      if (l2_victim_deadline(watch.queue[0]) != now + 1 + ParkDelay) return;
      if (!bank_busy(watch.queue[0].set)) return;
      env.pwr.hold_low = 5;
      env.pwr.hold_high = 150;
      env.pwr.raise_now();
      trials++;
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      super.final_checks(backend, scoreboard);
      $display("METRIC l2_park_victim_bound %0d", hits);
      $display("METRIC l2_park_victim_bound_empty %0d", hits_empty);
      $display("METRIC l2_park_trials %0d parks %0d written_early %0d wakes %0d", trials, parks,
               written_early, env.pwr.wakes);
      $display("METRIC l2_park_written_at_bound %0d", written_at_bound);
      check(hits > 0, "no park landed in the bound cycle of a queued victim");
      check(parks == trials, $sformatf("%0d power requests and %0d parks", trials, parks));
    endfunction
  endclass

  function automatic bkw_test create_l2_park_test(string name);
    bkw_test test;
    case (name)
      "l2_park_victim_bound": test = bkw_test_l2_park_victim_bound::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
