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

  function automatic bkw_test create_sweep_test(string name);
    bkw_test test;
    case (name)
      "btb_tag_alias": test = bkw_test_btb_tag_alias::new(name);
      default: test = null;
    endcase
    return test;
  endfunction
