  // TRAP AFTER RESOLVE
  // Random programs in which the back end resolves a correct conditional branch and then takes
  // an interrupt at the same instruction before the entry commits. The branch keeps its recorded
  // outcome but lies at the trap offset, so its entry must not train it.
  class bkw_test_trap_after_resolve extends bkw_test;
    localparam int MinReached = 100;
    int reached = 0;  // trained entries with a recorded conditional outcome at the trap offset
    int trapped = 0;  // trained entries with the trap flag

    function new(string name);
      super.new(name);
    endfunction

    virtual function void configure(bkw_backend backend, bkw_fetch_model fetch);
      super.configure(backend, fetch);
      backend.resolve_trap_pct = 20;
    endfunction

    // Entries trained while every group is open and keeps its writes
    virtual function void on_cycle(bkw_env env_now, bkw_sample_t seen);
      bkw_ftq_entry_t entry = seen.train_entry;
      if (!seen.rst_n || !seen.train_valid || !seen.train_ready || !entry.outcome.trap) return;
      if (seen.sweep.active != '0 || seen.sweep.off != '0 || seen.sweep.drop != '0) return;
      trapped++;
      for (int s = 0; s < 2; s++)
      if (entry.block.slot[s].valid && entry.block.slot[s].br_type == BR_COND &&
          entry.block.slot[s].off == entry.block.end_off && entry.outcome.slot[s].valid) begin
        reached++;
        break;
      end
    endfunction

    virtual function void final_checks(bkw_backend backend, bkw_scoreboard scoreboard);
      $display("METRIC trap_after_resolve sent %0d trained %0d reached %0d",
               backend.resolve_traps, trapped, reached);
      check(reached >= MinReached, $sformatf(
            "only %0d trained entries held an outcome at their trap offset, %0d needed", reached,
            MinReached));
    endfunction
  endclass

  function automatic bkw_test create_trap_test(string name);
    bkw_test test;
    case (name)
      "trap_after_resolve": test = bkw_test_trap_after_resolve::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
