module tb_bpu_smoke;
  import bkw_pkg::vaddr_t, bkw_pkg::off_t, bkw_pkg::ftq_idx_t, bkw_pkg::bkw_fetch_t,
      bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t, bkw_pkg::bkw_ctx_t, bkw_pkg::BR_NONE,
      bkw_pkg::BR_COND, bkw_pkg::GRP_L2, bkw_pkg::L2WindowW, bkw_pkg::BKW_CFG;
  import bkw_ref_rules_pkg::*;

  localparam int unsigned Watchdog = 4000;
  localparam int unsigned RunCycles = 2200;
  localparam vaddr_t BootAddr = 39'h00_8000_0000;
  localparam vaddr_t LoopHead = BootAddr + 39'h100;  // first window of the loop
  localparam vaddr_t LoopBranch = LoopHead + 39'h5c;  // offset 14 of the third window
  localparam off_t LoopOff = 4'd14;
  localparam int unsigned SteadyCycles = 200;  // tail that must run without bubbles

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic               fetch_valid;
  bkw_fetch_t         fetch;
  logic         [1:0] resolve_valid;
  bkw_resolve_t [1:0] resolve;
  logic         [1:0] commit_valid;
  bkw_commit_t  [1:0] commit;
  logic               maint_ready;
  logic               maint_done;
  logic               pwr_ack;
  bkw_ctx_t           ctx;

  assign ctx = '{boot_addr: BootAddr, priv: 2'd0, asid: 16'h1234};

  bkw_bpu u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .fetch_valid_o  (fetch_valid),
      .fetch_ready_i  (1'b1),
      .fetch_o        (fetch),
      .resolve_valid_i(resolve_valid),
      .resolve_i      (resolve),
      .commit_valid_i (commit_valid),
      .commit_i       (commit),
      .maint_valid_i  (1'b0),
      .maint_ready_o  (maint_ready),
      .maint_i        ('0),
      .maint_done_o   (maint_done),
      .ctx_i          (ctx),
      .pwr_req_i      (1'b0),
      .pwr_ack_o      (pwr_ack)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // PROGRAM
  // Every instruction is 4 bytes and only LoopBranch is a branch, always taken to LoopHead.
  function automatic bit holds_branch(vaddr_t start_pc);
    return window_base(start_pc) == window_base(LoopBranch) && start_pc <= LoopBranch;
  endfunction

  function automatic vaddr_t true_next(vaddr_t start_pc);
    return holds_branch(start_pc) ? LoopHead : next_window(start_pc);
  endfunction

  // BACK END
  bkw_fetch_t fetched              [$];
  ftq_idx_t   to_commit            [$];
  int         cycle = 0;
  int         trap_cycles          [$] = '{700, 900, 1100};
  int         expect_write_at = -1;
  vaddr_t     expect_write_pc;
  int         mispredicts = 0;
  int         traps = 0;
  bit         taken_redirect;  // a mispredict of the loop branch is applied in this cycle

  task automatic drive_back_end();
    bkw_fetch_t entry;
    resolve_valid = '0;
    resolve       = '0;
    commit_valid  = '0;
    commit        = '0;
    taken_redirect = 0;

    // Commit what was resolved in earlier cycles
    for (int port = 0; port < 2; port++) begin
      if (to_commit.size() > 0) begin
        commit_valid[port]   = 1'b1;
        commit[port].ftq_idx = to_commit.pop_front();
      end
    end

    if (fetched.size() == 0) return;
    entry = fetched.pop_front();

    if (trap_cycles.size() > 0 && cycle >= trap_cycles[0]) begin
      // Interrupt at the last instruction of the block, which is fetched again
      void'(trap_cycles.pop_front());
      resolve_valid[0] = 1'b1;
      resolve[0] = '{
          ftq_idx: entry.ftq_idx,
          off: entry.end_off & 4'b1110,
          br_type: BR_NONE,
          rvc: 1'b0,
          taken: 1'b0,
          target: slot_pc(entry.start_pc, entry.end_off & 4'b1110),
          mispredict: 1'b1
      };
      traps++;
    end else if (holds_branch(entry.start_pc)) begin
      resolve_valid[0] = 1'b1;
      resolve[0] = '{
          ftq_idx: entry.ftq_idx,
          off: LoopOff,
          br_type: BR_COND,
          rvc: 1'b0,
          taken: 1'b1,
          target: LoopHead,
          mispredict: entry.target != LoopHead || entry.end_off != LoopOff
      };
      if (resolve[0].mispredict) mispredicts++;
      taken_redirect = resolve[0].mispredict;
    end else begin
      check(entry.target == true_next(entry.start_pc) && entry.end_off == 4'd15, $sformatf(
            "block at %h predicted %h without a branch", entry.start_pc, entry.target));
    end

    // A redirect discards every younger entry the fetch unit holds
    if (resolve[0].mispredict) begin
      fetched.delete();
      expect_write_at = cycle + 3;
      expect_write_pc = resolve[0].target;
    end
    to_commit.push_back(entry.ftq_idx);
  endtask

  // MONITOR
  vaddr_t next_start;
  int     first_write = -1;
  int     sweep_end = -1;
  int     writes = 0;
  int     tail_writes = 0;
  int     tail_redirects = 0;
  int     ubtb_hits = 0;
  bit     taken_redirect_q;
  logic [L2WindowW-1:0] l2_count = '0;  // activity window
  int     l2_triggers = 0;
  int     l2_reads = 0;

  task automatic sample ();
    if (u_dut.be_redirect.valid) begin
      check(!u_dut.ftq_wr.valid, "FTQ write in the cycle of a back-end redirect");
      next_start = u_dut.be_redirect.target;
    end else if (u_dut.ftq_wr.valid) begin
      check(u_dut.ftq_wr.entry.block.start_pc == next_start, $sformatf(
            "write %h does not follow %h", u_dut.ftq_wr.entry.block.start_pc, next_start));
      next_start = u_dut.ftq_wr.entry.block.target;
      if (first_write < 0) first_write = cycle;
      writes++;
    end

    if (expect_write_at >= 0 && cycle > expect_write_at - 3) begin
      if (cycle < expect_write_at) begin
        check(!u_dut.ftq_wr.valid, "FTQ write before the redirected block");
      end else begin
        check(u_dut.ftq_wr.valid && u_dut.ftq_wr.entry.block.start_pc == expect_write_pc, $sformatf(
              "redirect target %h not written three cycles later", expect_write_pc));
        expect_write_at = -1;
      end
    end

    if (sweep_end < 0 && u_dut.sweep.active == '0 && cycle > 4) sweep_end = cycle;
    if (u_dut.ubtb_resp.hit && u_dut.early_rd.valid) ubtb_hits++;
    if (cycle >= RunCycles - SteadyCycles) begin
      tail_writes += int'(u_dut.ftq_wr.valid);
      tail_redirects += int'(u_dut.s1_redirect || u_dut.s2_redirect || u_dut.be_redirect.valid);
    end

    // L2 window. The program has a single branch, so the main BTB never evicts one, the L2
    // stays empty and no victim step ever takes a bank.
    begin
      bit l2_open;
      bit window;
      l2_open = !u_dut.sweep.active[GRP_L2] && !u_dut.sweep.off[GRP_L2];
      window = l2_count != '0 || u_dut.l2_trig;
      check(!u_dut.l2_trig || taken_redirect_q,
            "L2 trigger without a taken mispredict in the cycle before");
      check(!u_dut.l2_hold, "L2 hold without maintenance");
      check(!u_dut.l2_load, "L2 slot load from an empty L2");
      check(u_dut.l2_rd.valid == (u_dut.early_rd.valid && window && l2_open) &&
            !u_dut.l2_rd.yield, "L2 read in the activity window");
      if (u_dut.l2_rd.valid) begin
        check(u_dut.l2_rd.set == l2_set(btb_set(u_dut.early_rd.pc), btb_tag(u_dut.early_rd.pc)),
              "L2 read set");
        l2_reads++;
      end
      check(u_dut.l2_vic.valid == '0 && u_dut.vic_lost == '0 && u_dut.l2_vic_drop == '0 &&
            !u_dut.l2_wr.valid, "L2 victim from a program with one branch");
      if (u_dut.l2_trig) l2_triggers++;
      if (!l2_open) begin
        l2_count = '0;
      end else if (u_dut.l2_trig) begin
        l2_count = L2WindowW'(BKW_CFG.l2_window);
      end else if (u_dut.s0_fire && l2_count != '0) begin
        l2_count--;
      end
      taken_redirect_q = taken_redirect && u_dut.be_redirect.valid;
    end

    // Without requests the maintenance port is ready from the end of the post-reset sweep on
    check(!maint_done && !pwr_ack && maint_ready == (sweep_end >= 0),
          "maintenance port ready only after the post-reset sweep, done and acknowledge low");

    if (fetch_valid && !u_dut.be_redirect.valid) fetched.push_back(fetch);
  endtask

  // SEQUENCE
  initial begin
    resolve_valid = '0;
    resolve       = '0;
    commit_valid  = '0;
    commit        = '0;
    next_start    = BootAddr;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (cycle < RunCycles) begin
      @(negedge clk);
      drive_back_end();
      @(posedge clk);
      sample ();
      cycle++;
    end

    check(first_write >= 0 && first_write <= 5, $sformatf("first write in cycle %0d", first_write));
    check(sweep_end >= 512 && sweep_end < 560, $sformatf("sweep ended in cycle %0d", sweep_end));
    check(mispredicts >= 3, $sformatf("%0d loop mispredicts", mispredicts));
    check(traps == 3, $sformatf("%0d traps", traps));
    check(ubtb_hits > 100, $sformatf("%0d micro-BTB hits", ubtb_hits));
    check(tail_writes == SteadyCycles, $sformatf(
          "%0d writes in the last %0d cycles", tail_writes, SteadyCycles));
    check(tail_redirects == 0, $sformatf("%0d redirects in the steady loop", tail_redirects));
    check(l2_triggers > 0 && l2_reads > 0, $sformatf(
          "%0d L2 triggers, %0d L2 reads", l2_triggers, l2_reads));

    $display("%0d writes, %0d mispredicts, micro-BTB hits %0d, %0d L2 triggers, %0d L2 reads",
             writes, mispredicts, ubtb_hits, l2_triggers, l2_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("smoke test failed");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
